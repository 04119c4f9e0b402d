// =============================================================================
// dgn_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module dgn_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // An enabled access returns the word at i_addr one clock later. On a write
  // the returned word is the old contents (read before write). o_rdata holds
  // its value until the next enabled access. There is no write mask.
`ifdef DGN_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > dgn_ram_pkg::FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
`ifdef DGN_ASAP7_MACROS
    // -------------------------------------------------------------------------
    // Macro tiling
    // -------------------------------------------------------------------------
    // Rows split the depth and columns the width. Every column of the
    // addressed row is enabled, and the row index is registered with the
    // access to select the read data.
    localparam int MACRO = dgn_ram_pkg::sp_macro(DEPTH, WIDTH);
    localparam int M_DEPTH = dgn_ram_pkg::SP_DEPTH[MACRO];
    localparam int M_WIDTH = dgn_ram_pkg::SP_WIDTH[MACRO];
    localparam int M_AW = $clog2(M_DEPTH);
    localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_AW = M_AW + ROW_W;
    localparam int WIDE = COLS * M_WIDTH;

    logic [FULL_AW-1:0] addr;
    logic [ROW_W-1:0]   row;
    logic [ROW_W-1:0]   row_r;
    logic [WIDE-1:0]    wdata;
    logic [WIDE-1:0]    rdata [ROWS];

    assign addr  = FULL_AW'(i_addr);
    assign row   = (ROWS > 1) ? addr[FULL_AW-1:M_AW] : '0;
    assign wdata = WIDE'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_r <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(addr[M_AW-1:0]),
                .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          1: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(addr[M_AW-1:0]),
                .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(addr[M_AW-1:0]),
                .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          3: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(addr[M_AW-1:0]),
                .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(addr[M_AW-1:0]),
                .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
                .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
        endcase
      end
    end

    assign o_rdata = rdata[row_r][WIDTH-1:0];
`endif
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH)
  else $error("dgn_ram_sp: address beyond DEPTH");
`endif

endmodule
