// =============================================================================
// tb_dgn_ram.sv : RAM wrapper test at several sizes
// =============================================================================

module tb_dgn_ram;

  import dgn_tb_pkg::*;

  // Sizes chosen so the macro build maps onto every macro type, with
  // partial rows and columns, and keeps one array in flops
  localparam int SP_SIZES = 6;
  localparam int SP_DEPTH[SP_SIZES] = '{300, 64, 3000, 256, 200, 64};
  localparam int SP_WIDTH[SP_SIZES] = '{70, 16, 39, 30, 500, 250};
  localparam int RF_SIZES = 4;
  localparam int RF_DEPTH[RF_SIZES] = '{100, 40, 30, 16};
  localparam int RF_WIDTH[RF_SIZES] = '{50, 200, 150, 8};

  logic                clk;
  logic [SP_SIZES-1:0] sp_done;
  logic [RF_SIZES-1:0] rf_done;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  dgn_tb_watchdog #(.CYCLES(100_000)) u_watchdog (.i_clk(clk));

  for (genvar i = 0; i < SP_SIZES; i++) begin : g_sp
    tb_ram_sp_check #(
        .DEPTH(SP_DEPTH[i]),
        .WIDTH(SP_WIDTH[i])
    ) u_check (
        .i_clk (clk),
        .o_done(sp_done[i])
    );
  end

  for (genvar i = 0; i < RF_SIZES; i++) begin : g_rf
    tb_ram_1r1w_check #(
        .DEPTH(RF_DEPTH[i]),
        .WIDTH(RF_WIDTH[i])
    ) u_check (
        .i_clk (clk),
        .o_done(rf_done[i])
    );
  end

  initial begin
    wait (&sp_done && &rf_done);
`ifdef DGN_ASAP7_MACROS
    finish("tb_dgn_ram with ASAP7 macro models");
`else
    finish("tb_dgn_ram");
`endif
  end

endmodule
