// =============================================================================
// dgn_sched_bind.sv : attaches dgn_sched_check to dgn_sched
// =============================================================================

bind dgn_sched dgn_sched_check #(
    .CHANNELS(CHANNELS),
    .INDEX_W (INDEX_W)
) u_sched_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cmd_valid  (i_cmd_valid),
    .o_cmd_ready  (o_cmd_ready),
    .i_cmd        (i_cmd),
    .o_disp_valid (o_disp_valid),
    .i_disp_ready (i_disp_ready),
    .o_disp       (o_disp),
    .i_wb_valid   (i_wb_valid),
    .o_wb_ready   (o_wb_ready),
    .i_wb         (i_wb),
    .i_upd_valid  (i_upd_valid),
    .o_upd_ready  (o_upd_ready),
    .i_upd        (i_upd),
    .o_ch_status  (o_ch_status),
    .fire_dispatch(fire_dispatch),
    .check_index  (check_index)
);
