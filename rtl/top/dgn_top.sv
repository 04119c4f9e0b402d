// =============================================================================
// dgn_top.sv : Didsbury-GNSS subsystem top level
// =============================================================================

module dgn_top
  import dgn_pkg::*;
#(
  parameter int CHANNELS    = 64,
  parameter int STREAMS     = 4,
  parameter int SAMPLE_BITS = 4,
  parameter int FFT_MAX     = 8192
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_sclk,
  input  logic                                i_srst_n,

  input  logic                                i_rf_valid,
  input  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_rf_i,
  input  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_rf_q,
  output logic                                o_pps,

  input  logic                                i_pb_valid,
  output logic                                o_pb_ready,
  input  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_pb_i,
  input  logic [STREAMS-1:0][SAMPLE_BITS-1:0] i_pb_q,

  input  logic                                i_axil_awvalid,
  output logic                                o_axil_awready,
  input  logic [19:0]                         i_axil_awaddr,
  input  logic                                i_axil_wvalid,
  output logic                                o_axil_wready,
  input  logic [31:0]                         i_axil_wdata,
  input  logic [3:0]                          i_axil_wstrb,
  output logic                                o_axil_bvalid,
  input  logic                                i_axil_bready,
  output logic [1:0]                          o_axil_bresp,
  input  logic                                i_axil_arvalid,
  output logic                                o_axil_arready,
  input  logic [19:0]                         i_axil_araddr,
  output logic                                o_axil_rvalid,
  input  logic                                i_axil_rready,
  output logic [31:0]                         o_axil_rdata,
  output logic [1:0]                          o_axil_rresp,

  output logic                                o_axi_awvalid,
  input  logic                                i_axi_awready,
  output logic [3:0]                          o_axi_awid,
  output logic [39:0]                         o_axi_awaddr,
  output logic [7:0]                          o_axi_awlen,
  output logic [2:0]                          o_axi_awsize,
  output logic [1:0]                          o_axi_awburst,
  output logic [3:0]                          o_axi_awcache,
  output logic [2:0]                          o_axi_awprot,
  output logic                                o_axi_wvalid,
  input  logic                                i_axi_wready,
  output logic [63:0]                         o_axi_wdata,
  output logic [7:0]                          o_axi_wstrb,
  output logic                                o_axi_wlast,
  input  logic                                i_axi_bvalid,
  output logic                                o_axi_bready,
  input  logic [3:0]                          i_axi_bid,
  input  logic [1:0]                          i_axi_bresp,

  output logic                                o_irq
);

  // ---------------------------------------------------------------------------
  // Host settings and status
  // ---------------------------------------------------------------------------
  logic                                    source;
  logic                                    backpressure;
  stream_cfg_t [STREAMS-1:0]               stream_cfg;
  blank_cfg_t [STREAMS-1:0]                blank_cfg;
  hist_cfg_t [STREAMS-1:0]                 hist_cfg;
  tick_cfg_t                               tick_cfg;
  pps_cfg_t                                pps_cfg;
  logic [STREAMS-1:0][1:0]                 stream_decim;

  for (genvar s = 0; s < STREAMS; s++) begin : g_decim
    assign stream_decim[s] = stream_cfg[s].decim_log2;
  end

  // ---------------------------------------------------------------------------
  // Port gating in core reset
  // ---------------------------------------------------------------------------
  // Registered readies can still be high in the first clock of a synchronous
  // reset, so every accepting handshake is gated by the reset itself.
  logic                                    fe_pb_ready;
  logic                                    host_axil_awready;
  logic                                    host_axil_wready;
  logic                                    host_axil_arready;
  logic                                    host_axi_awvalid;
  logic                                    host_axi_wvalid;

  assign o_pb_ready     = fe_pb_ready & i_rst_n;
  assign o_axil_awready = host_axil_awready & i_rst_n;
  assign o_axil_wready  = host_axil_wready & i_rst_n;
  assign o_axil_arready = host_axil_arready & i_rst_n;
  assign o_axi_awvalid  = host_axi_awvalid & i_rst_n;
  assign o_axi_wvalid   = host_axi_wvalid & i_rst_n;

  // ---------------------------------------------------------------------------
  // Sample path
  // ---------------------------------------------------------------------------
  logic [STREAMS-1:0]                      sample_valid;
  cplx4_t [STREAMS-1:0]                    sample;
  logic [STREAMS-1:0]                      stream_start_pulse;
  logic [STREAMS-1:0]                      stream_stop_pulse;
  logic [STREAMS-1:0]                      stream_running;
  sidx_t [STREAMS-1:0]                     stream_start_index;
  logic [STREAMS-1:0]                      stream_hold;
  logic                                    index_valid;
  sidx_t                                   index;
  sidx_t                                   instant_count;
  sidx_t                                   offset;
  logic                                    offset_valid;
  logic                                    offset_pulse;
  logic [STREAMS-1:0]                      gap_pulse;
  logic [STREAMS-1:0][31:0]                blank_count;
  hist_t [STREAMS-1:0]                     hist;
  logic [STREAMS-1:0]                      hist_done;
  logic                                    rf_write;
  sidx_t                                   rf_index;
  logic                                    rf_core_up;

  blk_t [STREAMS-1:0]                      wblock;
  blk_t [STREAMS-1:0]                      release_block;
  logic [STREAMS-1:0]                      release_valid;
  blk_t [STREAMS-1:0]                      sched_release;
  logic [STREAMS-1:0]                      sched_release_valid;

  // Lane ring ports
  logic [LANES-1:0]                        rd_req_valid;
  logic [LANES-1:0]                        rd_req_ready;
  stream_t [LANES-1:0]                     rd_req_stream;
  blk_t [LANES-1:0]                        rd_req_block;
  logic [LANES-1:0]                        rd_valid;
  logic [LANES-1:0]                        rd_ready;
  ring_word_t [LANES-1:0]                  rd_word;
  logic [LANES-1:0]                        rd_last;
  logic [LANES-1:0]                        rd_stale;

  // Acquisition ring port and release hold
  logic                                    acq_req_valid;
  logic                                    acq_req_ready;
  stream_t                                 acq_req_stream;
  blk_t                                    acq_req_block;
  logic                                    acq_valid;
  logic                                    acq_ready;
  ring_word_t                              acq_word;
  logic                                    acq_last;
  logic                                    acq_stale;
  logic                                    acq_hold_valid;
  stream_t                                 acq_hold_stream;
  blk_t                                    acq_hold_block;

  dgn_fe #(
    .STREAMS     (STREAMS),
    .SAMPLE_BITS (SAMPLE_BITS)
  ) u_fe (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_sclk               (i_sclk),
    .i_srst_n             (i_srst_n),
    .i_rf_valid           (i_rf_valid),
    .i_rf_i               (i_rf_i),
    .i_rf_q               (i_rf_q),
    .i_pb_valid           (i_pb_valid),
    .o_pb_ready           (fe_pb_ready),
    .i_pb_i               (i_pb_i),
    .i_pb_q               (i_pb_q),
    .i_source             (source),
    .i_backpressure       (backpressure),
    .i_stream_cfg         (stream_cfg),
    .i_blank_cfg          (blank_cfg),
    .i_hist_cfg           (hist_cfg),
    .i_stream_hold        (stream_hold),
    .o_sample_valid       (sample_valid),
    .o_sample             (sample),
    .o_stream_start_pulse (stream_start_pulse),
    .o_stream_stop_pulse  (stream_stop_pulse),
    .o_stream_running     (stream_running),
    .o_stream_start_index (stream_start_index),
    .o_blank_count        (blank_count),
    .o_hist               (hist),
    .o_hist_done          (hist_done),
    .o_index_valid        (index_valid),
    .o_index              (index),
    .o_instant_count      (instant_count),
    .o_offset             (offset),
    .o_offset_valid       (offset_valid),
    .o_offset_pulse       (offset_pulse),
    .o_gap_pulse          (gap_pulse),
    .o_rf_write           (rf_write),
    .o_rf_index           (rf_index),
    .o_rf_core_up         (rf_core_up)
  );

  dgn_ring #(
    .STREAMS     (STREAMS),
    .SAMPLE_BITS (SAMPLE_BITS)
  ) u_ring (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_sample_valid       (sample_valid),
    .i_sample             (sample),
    .i_stream_start_pulse (stream_start_pulse),
    .i_stream_stop_pulse  (stream_stop_pulse),
    .o_wblock             (wblock),
    .i_release            (release_block),
    .i_release_valid      (release_valid),
    .o_stream_hold        (stream_hold),
    .i_rd_req_valid       (rd_req_valid),
    .o_rd_req_ready       (rd_req_ready),
    .i_rd_req_stream      (rd_req_stream),
    .i_rd_req_block       (rd_req_block),
    .o_rd_valid           (rd_valid),
    .i_rd_ready           (rd_ready),
    .o_rd_word            (rd_word),
    .o_rd_last            (rd_last),
    .o_rd_stale           (rd_stale),
    .i_acq_req_valid      (acq_req_valid),
    .o_acq_req_ready      (acq_req_ready),
    .i_acq_req_stream     (acq_req_stream),
    .i_acq_req_block      (acq_req_block),
    .o_acq_valid          (acq_valid),
    .i_acq_ready          (acq_ready),
    .o_acq_word           (acq_word),
    .o_acq_last           (acq_last),
    .o_acq_stale          (acq_stale)
  );

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]                        disp_valid;
  logic [LANES-1:0]                        disp_ready;
  dispatch_t [LANES-1:0]                   disp;
  logic [LANES-1:0]                        wb_valid;
  logic [LANES-1:0]                        wb_ready;
  writeback_t [LANES-1:0]                  wb;
  logic [LANES-1:0]                        lane_busy;

  logic [LANES-1:0]                        cm_req;
  logic [LANES-1:0][CODEMEM_AW-1:0]        cm_addr;
  logic [LANES-1:0]                        cm_rvalid;
  logic [LANES-1:0][CODEMEM_DW-1:0]        cm_rdata;

  logic [LANES-1:0]                        lane_ev_valid;
  logic [LANES-1:0]                        lane_ev_ready;
  event_t [LANES-1:0]                      lane_ev;
  logic                                    ev_valid;
  logic                                    ev_ready;
  event_t                                  ev;
  logic                                    tick_push;
  ch_t                                     tick_push_channel;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    dgn_lane #(
      .LANE_ID (l)
    ) u_lane (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_disp_valid   (disp_valid[l]),
      .o_disp_ready   (disp_ready[l]),
      .i_disp         (disp[l]),
      .o_rd_req_valid (rd_req_valid[l]),
      .i_rd_req_ready (rd_req_ready[l]),
      .o_rd_req_stream(rd_req_stream[l]),
      .o_rd_req_block (rd_req_block[l]),
      .i_rd_valid     (rd_valid[l]),
      .o_rd_ready     (rd_ready[l]),
      .i_rd_word      (rd_word[l]),
      .i_rd_last      (rd_last[l]),
      .i_rd_stale     (rd_stale[l]),
      .o_cm_req       (cm_req[l]),
      .o_cm_addr      (cm_addr[l]),
      .i_cm_rvalid    (cm_rvalid[l]),
      .i_cm_rdata     (cm_rdata[l]),
      .o_ev_valid     (lane_ev_valid[l]),
      .i_ev_ready     (lane_ev_ready[l]),
      .o_ev           (lane_ev[l]),
      .o_wb_valid     (wb_valid[l]),
      .i_wb_ready     (wb_ready[l]),
      .o_wb           (wb[l]),
      .o_busy         (lane_busy[l])
    );
  end

  // Code memory
  logic                                    lock_cm_req;
  logic [CODEMEM_AW-1:0]                   lock_cm_addr;
  logic                                    lock_cm_rvalid;
  logic [CODEMEM_DW-1:0]                   lock_cm_rdata;
  logic                                    acq_cm_req;
  logic [CODEMEM_AW-1:0]                   acq_cm_addr;
  logic                                    acq_cm_rvalid;
  logic [CODEMEM_DW-1:0]                   acq_cm_rdata;
  logic                                    aux_req;
  logic [CODEMEM_AW-1:0]                   aux_addr;
  logic                                    aux_rvalid;
  logic [CODEMEM_DW-1:0]                   aux_rdata;
  logic                                    host_cm_valid;
  logic                                    host_cm_ready;
  logic                                    host_cm_we;
  logic [CODEMEM_AW-1:0]                   host_cm_addr;
  logic [CODEMEM_DW-1:0]                   host_cm_wdata;
  logic                                    host_cm_rvalid;
  logic [CODEMEM_DW-1:0]                   host_cm_rdata;

  dgn_codemem u_codemem (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cm_req      (cm_req),
    .i_cm_addr     (cm_addr),
    .o_cm_rvalid   (cm_rvalid),
    .o_cm_rdata    (cm_rdata),
    .i_aux_req     (aux_req),
    .i_aux_addr    (aux_addr),
    .o_aux_rvalid  (aux_rvalid),
    .o_aux_rdata   (aux_rdata),
    .i_host_valid  (host_cm_valid),
    .o_host_ready  (host_cm_ready),
    .i_host_we     (host_cm_we),
    .i_host_addr   (host_cm_addr),
    .i_host_wdata  (host_cm_wdata),
    .o_host_rvalid (host_cm_rvalid),
    .o_host_rdata  (host_cm_rdata)
  );

  dgn_codemem_arb u_codemem_arb (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_lock_req    (lock_cm_req),
    .i_lock_addr   (lock_cm_addr),
    .o_lock_rvalid (lock_cm_rvalid),
    .o_lock_rdata  (lock_cm_rdata),
    .i_acq_req     (acq_cm_req),
    .i_acq_addr    (acq_cm_addr),
    .o_acq_rvalid  (acq_cm_rvalid),
    .o_acq_rdata   (acq_cm_rdata),
    .o_aux_req     (aux_req),
    .o_aux_addr    (aux_addr),
    .i_aux_rvalid  (aux_rvalid),
    .i_aux_rdata   (aux_rdata)
  );

  dgn_evq u_evq (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_ev_valid          (lane_ev_valid),
    .o_ev_ready          (lane_ev_ready),
    .i_ev                (lane_ev),
    .o_ev_valid          (ev_valid),
    .i_ev_ready          (ev_ready),
    .o_ev                (ev),
    .o_tick_push         (tick_push),
    .o_tick_push_channel (tick_push_channel)
  );

  // Scheduler
  logic                                    cmd_valid;
  logic                                    cmd_ready;
  cmd_t                                    cmd;
  logic                                    cmd_refused;
  /* verilator lint_off UNUSEDSIGNAL */
  // The refused opcode reaches the host in the error record, not as a port
  cmd_op_e                                 cmd_refused_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    rb_valid;
  ch_t                                     rb_channel;
  logic [15:0][31:0]                       rb_words;
  logic                                    chctl_valid;
  logic                                    chctl_ready;
  logic                                    lock_chctl_ready;
  logic                                    loop_chctl_ready;
  chctl_t                                  chctl;
  logic                                    sync_done_valid;
  ch_t                                     sync_done_channel;
  logic                                    upd_valid;
  logic                                    upd_ready;
  loop_update_t                            upd;
  sidx_t                                   next_tick_index;
  logic [15:0]                             next_tick_num;
  logic [31:0]                             tick_period;
  logic [CHANNELS-1:0]                     active;
  stream_t [CHANNELS-1:0]                  ch_stream;
  logic                                    err_valid;
  logic                                    err_ready;
  rec_t                                    err_rec;
  ch_status_t [CHANNELS-1:0]               ch_status;
  logic [CHANNELS-1:0]                     overrun_pulse;
  logic [47:0]                             util_busy;
  logic [47:0]                             util_elapsed;
  logic                                    util_clear;
  logic                                    irq_overrun;
  logic                                    irq_readback;

  // Control broadcast fork: each branch holds its valid until it has taken
  // the word, and the scheduler sees ready once both have.
  logic                                    lock_chctl_taken_r;
  logic                                    loop_chctl_taken_r;
  logic                                    lock_chctl_valid;
  logic                                    loop_chctl_valid;

  assign lock_chctl_valid = chctl_valid & ~lock_chctl_taken_r;
  assign loop_chctl_valid = chctl_valid & ~loop_chctl_taken_r;
  assign chctl_ready      = (lock_chctl_ready | lock_chctl_taken_r) &
                            (loop_chctl_ready | loop_chctl_taken_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (chctl_valid && chctl_ready)) begin
      lock_chctl_taken_r <= 1'b0;
      loop_chctl_taken_r <= 1'b0;
    end else begin
      if (lock_chctl_valid && lock_chctl_ready) lock_chctl_taken_r <= 1'b1;
      if (loop_chctl_valid && loop_chctl_ready) loop_chctl_taken_r <= 1'b1;
    end
  end

  dgn_sched #(
    .CHANNELS (CHANNELS),
    .STREAMS  (STREAMS)
  ) u_sched (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_cmd_valid          (cmd_valid),
    .o_cmd_ready          (cmd_ready),
    .i_cmd                (cmd),
    .o_cmd_refused        (cmd_refused),
    .o_cmd_refused_op     (cmd_refused_op),
    .o_rb_valid           (rb_valid),
    .o_rb_channel         (rb_channel),
    .o_rb_words           (rb_words),
    .o_chctl_valid        (chctl_valid),
    .i_chctl_ready        (chctl_ready),
    .o_chctl              (chctl),
    .o_disp_valid         (disp_valid),
    .i_disp_ready         (disp_ready),
    .o_disp               (disp),
    .i_wb_valid           (wb_valid),
    .o_wb_ready           (wb_ready),
    .i_wb                 (wb),
    .i_upd_valid          (upd_valid),
    .o_upd_ready          (upd_ready),
    .i_upd                (upd),
    .i_wblock             (wblock),
    .o_release            (sched_release),
    .o_release_valid      (sched_release_valid),
    .i_stream_running     (stream_running),
    .i_stream_start_index (stream_start_index),
    .i_stream_decim       (stream_decim),
    .i_next_tick_index    (next_tick_index),
    .i_next_tick_num      (next_tick_num),
    .i_tick_enable        (tick_cfg.enable),
    .i_tick_period        (tick_period),
    .o_active             (active),
    .o_ch_stream          (ch_stream),
    .o_err_valid          (err_valid),
    .i_err_ready          (err_ready),
    .o_err                (err_rec),
    .o_ch_status          (ch_status),
    .o_overrun_pulse      (overrun_pulse),
    .o_util_busy          (util_busy),
    .o_util_elapsed       (util_elapsed),
    .i_util_clear         (util_clear),
    .i_lane_busy          (lane_busy),
    .o_irq_overrun        (irq_overrun),
    .o_irq_readback       (irq_readback),
    .o_sync_done_valid    (sync_done_valid),
    .o_sync_done_channel  (sync_done_channel)
  );

  // ---------------------------------------------------------------------------
  // Loop closure and records
  // ---------------------------------------------------------------------------
  logic                                    dump_valid;
  logic                                    dump_ready;
  lock_event_t                             dump;
  logic                                    tick_valid;
  logic                                    tick_ready;
  lock_event_t                             tick;
  logic                                    sym_valid;
  logic                                    sym_ready;
  rec_t                                    sym_rec;
  logic [CHANNELS-1:0]                     ch_lol;
  logic                                    lol_event;
  logic                                    tb_rec_valid;
  logic                                    tb_rec_ready;
  rec_t                                    tb_rec;
  sidx_t                                   marked_index;
  logic [15:0]                             marked_num;
  sidx_t                                   pps_index;
  logic [15:0]                             pps_count;
  logic                                    pps_issued;
  logic                                    pps_missed;

  dgn_lock #(
    .CHANNELS (CHANNELS)
  ) u_lock (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ev_valid     (ev_valid),
    .o_ev_ready     (ev_ready),
    .i_ev           (ev),
    .i_chctl_valid  (lock_chctl_valid),
    .o_chctl_ready  (lock_chctl_ready),
    .i_chctl        (chctl),
    .i_sync_done_valid   (sync_done_valid),
    .i_sync_done_channel (sync_done_channel),
    .o_dump_valid   (dump_valid),
    .i_dump_ready   (dump_ready),
    .o_dump         (dump),
    .o_tick_valid   (tick_valid),
    .i_tick_ready   (tick_ready),
    .o_tick         (tick),
    .o_sym_valid    (sym_valid),
    .i_sym_ready    (sym_ready),
    .o_sym          (sym_rec),
    .o_ch_lol       (ch_lol),
    .o_lol_event    (lol_event),
    .o_cm_req       (lock_cm_req),
    .o_cm_addr      (lock_cm_addr),
    .i_cm_rvalid    (lock_cm_rvalid),
    .i_cm_rdata     (lock_cm_rdata)
  );

  dgn_loop #(
    .CHANNELS (CHANNELS)
  ) u_loop (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_dump_valid  (dump_valid),
    .o_dump_ready  (dump_ready),
    .i_dump        (dump),
    .i_chctl_valid (loop_chctl_valid),
    .o_chctl_ready (loop_chctl_ready),
    .i_chctl       (chctl),
    .o_upd_valid   (upd_valid),
    .i_upd_ready   (upd_ready),
    .o_upd         (upd)
  );

  dgn_timebase #(
    .CHANNELS (CHANNELS),
    .STREAMS  (STREAMS)
  ) u_timebase (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_tick_cfg           (tick_cfg),
    .i_index_valid        (index_valid),
    .i_index              (index),
    .o_next_tick_index    (next_tick_index),
    .o_next_tick_num      (next_tick_num),
    .o_tick_period        (tick_period),
    .i_active             (active),
    .i_ch_stream          (ch_stream),
    .i_stream_running     (stream_running),
    .i_stream_start_index (stream_start_index),
    .i_stream_decim       (stream_decim),
    .i_wblock             (wblock),
    .i_tick_push          (tick_push),
    .i_tick_push_channel  (tick_push_channel),
    .i_tick_valid         (tick_valid),
    .o_tick_ready         (tick_ready),
    .i_tick               (tick),
    .o_rec_valid          (tb_rec_valid),
    .i_rec_ready          (tb_rec_ready),
    .o_rec                (tb_rec),
    .o_marked_index       (marked_index),
    .o_marked_num         (marked_num)
  );

  dgn_pps u_pps (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_sclk         (i_sclk),
    .i_srst_n       (i_srst_n),
    .i_cfg          (pps_cfg),
    .i_offset       (offset),
    .i_offset_valid (offset_valid),
    .i_offset_pulse (offset_pulse),
    .i_rf_write     (rf_write),
    .i_rf_index     (rf_index),
    .i_rf_core_up   (rf_core_up),
    .o_pps          (o_pps),
    .o_index        (pps_index),
    .o_count        (pps_count),
    .o_issued       (pps_issued),
    .o_missed       (pps_missed)
  );

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  logic                                    acq_reg_valid;
  logic                                    acq_reg_write;
  logic [11:0]                             acq_reg_addr;
  logic [31:0]                             acq_reg_wdata;
  logic [3:0]                              acq_reg_wstrb;
  logic [31:0]                             acq_reg_rdata;
  logic [1:0]                              acq_reg_resp;
  logic                                    acq_irq_event;
  logic                                    acq_rec_valid;
  logic                                    acq_rec_ready;
  rec_t                                    acq_rec;
  logic                                    acq_rec_cancel;

  dgn_acq #(
    .STREAMS     (STREAMS),
    .SAMPLE_BITS (SAMPLE_BITS),
    .FFT_MAX     (FFT_MAX)
  ) u_acq (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_reg_valid       (acq_reg_valid),
    .i_reg_write       (acq_reg_write),
    .i_reg_addr        (acq_reg_addr),
    .i_reg_wdata       (acq_reg_wdata),
    .i_reg_wstrb       (acq_reg_wstrb),
    .o_reg_rdata       (acq_reg_rdata),
    .o_reg_resp        (acq_reg_resp),
    .o_irq_event       (acq_irq_event),
    .o_ring_req_valid  (acq_req_valid),
    .i_ring_req_ready  (acq_req_ready),
    .o_ring_req_stream (acq_req_stream),
    .o_ring_req_block  (acq_req_block),
    .i_ring_valid      (acq_valid),
    .o_ring_ready      (acq_ready),
    .i_ring_word       (acq_word),
    .i_ring_last       (acq_last),
    .i_ring_stale      (acq_stale),
    .i_wblock          (wblock),
    .i_running         (stream_running),
    .o_hold_valid      (acq_hold_valid),
    .o_hold_stream     (acq_hold_stream),
    .o_hold_block      (acq_hold_block),
    .o_cm_req          (acq_cm_req),
    .o_cm_addr         (acq_cm_addr),
    .i_cm_rvalid       (acq_cm_rvalid),
    .i_cm_rdata        (acq_cm_rdata),
    .o_rec_valid       (acq_rec_valid),
    .i_rec_ready       (acq_rec_ready),
    .o_rec             (acq_rec),
    .o_rec_cancel      (acq_rec_cancel)
  );

  // Release point: the older of the channels' release and the acquisition
  // hold of the same stream
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      release_block[s] = sched_release[s];
      release_valid[s] = sched_release_valid[s];
      if (acq_hold_valid && 32'(acq_hold_stream) == s) begin
        release_valid[s] = 1'b1;
        if (!sched_release_valid[s] || acq_hold_block < sched_release[s]) begin
          release_block[s] = acq_hold_block;
        end
      end
    end
  end

  dgn_host #(
    .CHANNELS    (CHANNELS),
    .STREAMS     (STREAMS),
    .SAMPLE_BITS (SAMPLE_BITS),
    .FFT_MAX     (FFT_MAX)
  ) u_host (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_axil_awvalid       (i_axil_awvalid),
    .o_axil_awready       (host_axil_awready),
    .i_axil_awaddr        (i_axil_awaddr),
    .i_axil_wvalid        (i_axil_wvalid),
    .o_axil_wready        (host_axil_wready),
    .i_axil_wdata         (i_axil_wdata),
    .i_axil_wstrb         (i_axil_wstrb),
    .o_axil_bvalid        (o_axil_bvalid),
    .i_axil_bready        (i_axil_bready),
    .o_axil_bresp         (o_axil_bresp),
    .i_axil_arvalid       (i_axil_arvalid),
    .o_axil_arready       (host_axil_arready),
    .i_axil_araddr        (i_axil_araddr),
    .o_axil_rvalid        (o_axil_rvalid),
    .i_axil_rready        (i_axil_rready),
    .o_axil_rdata         (o_axil_rdata),
    .o_axil_rresp         (o_axil_rresp),
    .o_axi_awvalid        (host_axi_awvalid),
    .i_axi_awready        (i_axi_awready),
    .o_axi_awid           (o_axi_awid),
    .o_axi_awaddr         (o_axi_awaddr),
    .o_axi_awlen          (o_axi_awlen),
    .o_axi_awsize         (o_axi_awsize),
    .o_axi_awburst        (o_axi_awburst),
    .o_axi_awcache        (o_axi_awcache),
    .o_axi_awprot         (o_axi_awprot),
    .o_axi_wvalid         (host_axi_wvalid),
    .i_axi_wready         (i_axi_wready),
    .o_axi_wdata          (o_axi_wdata),
    .o_axi_wstrb          (o_axi_wstrb),
    .o_axi_wlast          (o_axi_wlast),
    .i_axi_bvalid         (i_axi_bvalid),
    .o_axi_bready         (o_axi_bready),
    .i_axi_bid            (i_axi_bid),
    .i_axi_bresp          (i_axi_bresp),
    .o_irq                (o_irq),
    .o_acq_reg_valid      (acq_reg_valid),
    .o_acq_reg_write      (acq_reg_write),
    .o_acq_reg_addr       (acq_reg_addr),
    .o_acq_reg_wdata      (acq_reg_wdata),
    .o_acq_reg_wstrb      (acq_reg_wstrb),
    .i_acq_reg_rdata      (acq_reg_rdata),
    .i_acq_reg_resp       (acq_reg_resp),
    .o_source             (source),
    .o_backpressure       (backpressure),
    .o_stream_cfg         (stream_cfg),
    .o_blank_cfg          (blank_cfg),
    .o_hist_cfg           (hist_cfg),
    .o_tick_cfg           (tick_cfg),
    .o_pps_cfg            (pps_cfg),
    .i_index              (instant_count),
    .i_offset             (offset),
    .i_offset_valid       (offset_valid),
    .i_gap_pulse          (gap_pulse),
    .i_stream_running     (stream_running),
    .i_stream_start_index (stream_start_index),
    .i_wblock             (wblock),
    .i_blank_count        (blank_count),
    .i_hist               (hist),
    .i_hist_done          (hist_done),
    .i_pps_index          (pps_index),
    .i_pps_count          (pps_count),
    .i_pps_issued         (pps_issued),
    .i_pps_missed         (pps_missed),
    .o_cmd_valid          (cmd_valid),
    .i_cmd_ready          (cmd_ready),
    .o_cmd                (cmd),
    .i_cmd_refused        (cmd_refused),
    .i_rb_valid           (rb_valid),
    .i_rb_channel         (rb_channel),
    .i_rb_words           (rb_words),
    .i_ch_status          (ch_status),
    .i_overrun_pulse      (overrun_pulse),
    .i_ch_lol             (ch_lol),
    .i_util_busy          (util_busy),
    .i_util_elapsed       (util_elapsed),
    .o_util_clear         (util_clear),
    .i_marked_index       (marked_index),
    .i_marked_num         (marked_num),
    .i_irq_overrun        (irq_overrun),
    .i_irq_readback       (irq_readback),
    .i_lol_event          (lol_event),
    .i_tb_rec_valid       (tb_rec_valid),
    .o_tb_rec_ready       (tb_rec_ready),
    .i_tb_rec             (tb_rec),
    .i_err_rec_valid      (err_valid),
    .o_err_rec_ready      (err_ready),
    .i_err_rec            (err_rec),
    .i_sym_rec_valid      (sym_valid),
    .o_sym_rec_ready      (sym_ready),
    .i_sym_rec            (sym_rec),
    .i_acq_rec_valid      (acq_rec_valid),
    .o_acq_rec_ready      (acq_rec_ready),
    .i_acq_rec            (acq_rec),
    .i_acq_rec_cancel     (acq_rec_cancel),
    .i_acq_irq_event      (acq_irq_event),
    .o_cm_valid           (host_cm_valid),
    .i_cm_ready           (host_cm_ready),
    .o_cm_we              (host_cm_we),
    .o_cm_addr            (host_cm_addr),
    .o_cm_wdata           (host_cm_wdata),
    .i_cm_rvalid          (host_cm_rvalid),
    .i_cm_rdata           (host_cm_rdata)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (CHANNELS >= 8 && CHANNELS <= 128)
    else $fatal(1, "CHANNELS out of range");
    assert (STREAMS >= 1 && STREAMS <= 4)
    else $fatal(1, "STREAMS out of range");
    assert (SAMPLE_BITS >= 2 && SAMPLE_BITS <= 4)
    else $fatal(1, "SAMPLE_BITS out of range");
    assert (FFT_MAX >= 1024 && FFT_MAX <= 8192 && (FFT_MAX & (FFT_MAX - 1)) == 0)
    else $fatal(1, "FFT_MAX out of range");
  end
`endif

endmodule
