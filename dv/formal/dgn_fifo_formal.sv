// =============================================================================
// dgn_fifo_formal.sv : proof harness for dgn_fifo
// =============================================================================

// Harness flags start from declared values, because a proof has no reset
// before its first clock.
/* verilator lint_off PROCASSINIT */

module dgn_fifo_formal #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 4,
    parameter  bit OUT_REG = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_wr_valid,
    input  logic [  WIDTH-1:0] i_wr_data,
    input  logic               i_rd_ready,
    output logic               o_wr_ready,
    output logic               o_rd_valid,
    output logic [  WIDTH-1:0] o_rd_data,
    output logic [COUNT_W-1:0] o_count
);

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  dgn_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(o_wr_ready),
      .i_wr_data (i_wr_data),
      .o_rd_valid(o_rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (o_rd_data),
      .o_count   (o_count)
  );

endmodule

/* verilator lint_on PROCASSINIT */
