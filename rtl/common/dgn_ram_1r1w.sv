// =============================================================================
// dgn_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module dgn_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,

    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data,

    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // An enabled read returns the word one clock later and o_rd_data holds it
  // until the next enabled read. A read of the address written in the same
  // clock returns the old contents.
`ifdef DGN_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > dgn_ram_pkg::FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rdata_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rdata_r;
  end else begin : g_macros
`ifdef DGN_ASAP7_MACROS
    // -------------------------------------------------------------------------
    // Macro tiling
    // -------------------------------------------------------------------------
    localparam int MACRO = dgn_ram_pkg::rf_macro(DEPTH, WIDTH);
    localparam int M_DEPTH = dgn_ram_pkg::RF_DEPTH[MACRO];
    localparam int M_WIDTH = dgn_ram_pkg::RF_WIDTH[MACRO];
    localparam int M_AW = $clog2(M_DEPTH);
    localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_AW = M_AW + ROW_W;
    localparam int WIDE = COLS * M_WIDTH;

    logic [FULL_AW-1:0] wr_addr;
    logic [FULL_AW-1:0] rd_addr;
    logic [ROW_W-1:0]   wr_row;
    logic [ROW_W-1:0]   rd_row;
    logic [ROW_W-1:0]   rd_row_r;
    logic [WIDE-1:0]    wdata;
    logic [WIDE-1:0]    rdata   [ROWS];

    assign wr_addr = FULL_AW'(i_wr_addr);
    assign rd_addr = FULL_AW'(i_rd_addr);
    assign wr_row  = (ROWS > 1) ? wr_addr[FULL_AW-1:M_AW] : '0;
    assign rd_row  = (ROWS > 1) ? rd_addr[FULL_AW-1:M_AW] : '0;
    assign wdata   = WIDE'(i_wr_data);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = i_wr_en && (wr_row == ROW_W'(r));
      assign ren = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (wr_addr[M_AW-1:0]),
                .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (rd_addr[M_AW-1:0]),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (wr_addr[M_AW-1:0]),
                .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (rd_addr[M_AW-1:0]),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (wr_addr[M_AW-1:0]),
                .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
                .wmask_in ({M_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (rd_addr[M_AW-1:0]),
                .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
            );
          end
        endcase
      end
    end

    assign o_rd_data = rdata[rd_row_r][WIDTH-1:0];
`endif
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH)
  else $error("dgn_ram_1r1w: write address beyond DEPTH");

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> 32'(i_rd_addr) < DEPTH)
  else $error("dgn_ram_1r1w: read address beyond DEPTH");
`endif

endmodule
