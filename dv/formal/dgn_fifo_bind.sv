// =============================================================================
// dgn_fifo_bind.sv : attaches dgn_fifo_check to every dgn_fifo
// =============================================================================

bind dgn_fifo dgn_fifo_check #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .OUT_REG(OUT_REG)
) u_fifo_check (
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
