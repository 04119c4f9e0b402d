// =============================================================================
// dgn_ring_reader_bind.sv : attaches dgn_ring_reader_check to each reader
// =============================================================================

bind dgn_ring_reader dgn_ring_reader_check #(
    .STREAMS(STREAMS)
) u_reader_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req_valid (i_req_valid),
    .o_req_ready (o_req_ready),
    .i_req_block (i_req_block),
    .o_valid     (o_valid),
    .i_ready     (i_ready),
    .o_last      (o_last),
    .o_stale     (o_stale),
    .i_req_stream(i_req_stream),
    .i_wblock    (i_wblock)
);
