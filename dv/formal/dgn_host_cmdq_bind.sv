// =============================================================================
// dgn_host_cmdq_bind.sv : attaches dgn_host_cmdq_check to dgn_host_cmdq
// =============================================================================

bind dgn_host_cmdq dgn_host_cmdq_check #(
    .WIDTH  ($bits(dgn_pkg::cmd_t)),
    .DEPTH  (dgn_pkg::CMDQ_DEPTH),
    .COUNT_W(dgn_host_pkg::CMDQ_COUNT_W)
) u_cmdq_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push     (i_push),
    .i_push_data(i_push_cmd),
    .o_count    (o_count),
    .o_cmd_valid(o_cmd_valid),
    .i_cmd_ready(i_cmd_ready),
    .o_cmd_data (o_cmd)
);
