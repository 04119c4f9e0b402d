// =============================================================================
// dgn_sched.sv : block scheduler and channel context store
// =============================================================================

module dgn_sched
  import dgn_pkg::*;
  import dgn_sched_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host command queue head
    input  logic                 i_cmd_valid,
    output logic                 o_cmd_ready,
    input  cmd_t                 i_cmd,
    output logic                 o_cmd_refused,
    output cmd_op_e              o_cmd_refused_op,
    output logic                 o_rb_valid,
    output ch_t                  o_rb_channel,
    output logic    [15:0][31:0] o_rb_words,

    // Channel control to lock and loop units
    output logic   o_chctl_valid,
    input  logic   i_chctl_ready,
    output chctl_t o_chctl,

    // Lanes
    output logic       [LANES-1:0] o_disp_valid,
    input  logic       [LANES-1:0] i_disp_ready,
    output dispatch_t  [LANES-1:0] o_disp,
    input  logic       [LANES-1:0] i_wb_valid,
    output logic       [LANES-1:0] o_wb_ready,
    input  writeback_t [LANES-1:0] i_wb,

    // Loop results
    input  logic         i_upd_valid,
    output logic         o_upd_ready,
    input  loop_update_t i_upd,

    // Sync corrections applied, to the lock unit
    output logic o_sync_done_valid,
    output ch_t  o_sync_done_channel,

    // Streams and ring
    input  blk_t  [STREAMS-1:0]      i_wblock,
    output blk_t  [STREAMS-1:0]      o_release,
    output logic  [STREAMS-1:0]      o_release_valid,
    input  logic  [STREAMS-1:0]      i_stream_running,
    input  sidx_t [STREAMS-1:0]      i_stream_start_index,
    input  logic  [STREAMS-1:0][1:0] i_stream_decim,

    // Time base
    input  sidx_t                  i_next_tick_index,
    input  logic    [        15:0] i_next_tick_num,
    input  logic                   i_tick_enable,
    input  logic    [        31:0] i_tick_period,
    output logic    [CHANNELS-1:0] o_active,
    output stream_t [CHANNELS-1:0] o_ch_stream,

    // Errors, status and utilization
    output logic                      o_err_valid,
    input  logic                      i_err_ready,
    output rec_t                      o_err,
    output ch_status_t [CHANNELS-1:0] o_ch_status,
    output logic       [CHANNELS-1:0] o_overrun_pulse,
    output logic       [        47:0] o_util_busy,
    output logic       [        47:0] o_util_elapsed,
    input  logic                      i_util_clear,
    input  logic       [   LANES-1:0] i_lane_busy,
    output logic                      o_irq_overrun,
    output logic                      o_irq_readback
);

  localparam int INDEX_W = $clog2(CHANNELS);

  typedef logic [INDEX_W-1:0] index_t;

  // ===========================================================================
  // Reset release and stream write blocks
  // ===========================================================================
  logic               run_r;
  blk_t [STREAMS-1:0] wblock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r    <= 1'b0;
      wblock_r <= '0;
    end else begin
      run_r    <= 1'b1;
      wblock_r <= i_wblock;
    end
  end

  function automatic blk_t wblock_of(input stream_t stream);
    blk_t wblock;
    wblock = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (32'(stream) == s) begin
        wblock = wblock_r[s];
      end
    end
    return wblock;
  endfunction

  // ===========================================================================
  // Channel state
  // ===========================================================================
  logic     [CHANNELS-1:0] active_r;
  logic     [CHANNELS-1:0] configured_r;
  logic     [CHANNELS-1:0] in_flight_r;
  logic     [CHANNELS-1:0] overrun_r;
  logic     [CHANNELS-1:0] started_r;
  session_t [CHANNELS-1:0] session_r;
  gen_t     [CHANNELS-1:0] gen_r;
  owed_t    [CHANNELS-1:0] owed_r;
  stream_t  [CHANNELS-1:0] stream_r;
  blk_t     [CHANNELS-1:0] next_block_r;
  lengths_t [CHANNELS-1:0] lengths_r;
  logic     [CHANNELS-1:0] slot_valid_r;
  deltas_t  [CHANNELS-1:0] slot_deltas_r;
  logic     [CHANNELS-1:0] slot_sync_r;
  logic     [CHANNELS-1:0] slot_half_step_r;

  logic     [CHANNELS-1:0] active_nxt;
  logic     [CHANNELS-1:0] configured_nxt;
  logic     [CHANNELS-1:0] in_flight_nxt;
  logic     [CHANNELS-1:0] overrun_nxt;
  logic     [CHANNELS-1:0] started_nxt;
  session_t [CHANNELS-1:0] session_nxt;
  gen_t     [CHANNELS-1:0] gen_nxt;
  owed_t    [CHANNELS-1:0] owed_nxt;
  stream_t  [CHANNELS-1:0] stream_nxt;
  blk_t     [CHANNELS-1:0] next_block_nxt;
  lengths_t [CHANNELS-1:0] lengths_nxt;
  logic     [CHANNELS-1:0] slot_valid_nxt;
  deltas_t  [CHANNELS-1:0] slot_deltas_nxt;
  logic     [CHANNELS-1:0] slot_sync_nxt;
  logic     [CHANNELS-1:0] slot_half_step_nxt;

  // Command hold
  logic                    cmd_wait_valid;
  ch_t                     cmd_wait_channel;
  logic     [CHANNELS-1:0] cmd_wait;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      cmd_wait[c] = cmd_wait_valid && (32'(cmd_wait_channel) == c);
    end
  end

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  logic       [CHANNELS-1:0] ready;
  logic                      fire_dispatch;
  logic                      fire_overrun;
  index_t                    check_index;
  blk_t                      check_block;
  blk_t                      check_wblock;
  logic                      read_valid;
  index_t                    read_index;
  logic                      hold_dispatch;
  logic                      err_disp_busy;
  ctx_t                      ctx_rdata;
  ch_cfg_t                   cfg_rdata;
  rates_t                    slot_rdata;

  logic       [CHANNELS-1:0] block_set;
  logic       [CHANNELS-1:0] tick_derived;
  logic       [CHANNELS-1:0] tick_fresh;
  tick_slot_t                tick_rdata;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ready[c] = active_r[c] && !in_flight_r[c] && tick_derived[c] &&
                 !cmd_wait[c] && (owed_r[c] <= 0);
    end
  end

  dgn_sched_disp #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_disp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (ready),
      .i_block_set     (block_set),
      .i_stream        (stream_r),
      .i_next_block    (next_block_r),
      .i_session       (session_r),
      .i_gen           (gen_r),
      .i_slot_valid    (slot_valid_r),
      .i_slot_deltas   (slot_deltas_r),
      .i_slot_sync     (slot_sync_r),
      .i_slot_half_step(slot_half_step_r),
      .i_wblock        (wblock_r),
      .i_hold          (hold_dispatch),
      .i_err_busy      (err_disp_busy),
      .o_dispatch      (fire_dispatch),
      .o_overrun       (fire_overrun),
      .o_index         (check_index),
      .o_block         (check_block),
      .o_wblock        (check_wblock),
      .o_read_valid    (read_valid),
      .o_read_index    (read_index),
      .i_ctx           (ctx_rdata),
      .i_cfg           (cfg_rdata),
      .i_rates         (slot_rdata),
      .i_tick_fresh    (tick_fresh),
      .i_tick          (tick_rdata),
      .i_tick_period   (i_tick_period),
      .i_stream_decim  (i_stream_decim),
      .o_disp_valid    (o_disp_valid),
      .i_disp_ready    (i_disp_ready),
      .o_disp          (o_disp),
      .o_sync_valid    (o_sync_done_valid),
      .o_sync_channel  (o_sync_done_channel)
  );

  // ===========================================================================
  // Write-back
  // ===========================================================================
  logic       [ LANES-1:0] wb_request;
  logic       [ LANES-1:0] wb_grant;
  logic       [LANE_W-1:0] wb_grant_index;
  logic                    wb_valid_r;
  logic       [LANE_W-1:0] wb_lane_r;
  writeback_t              wb_head;
  index_t                  wb_index;
  logic                    wb_commit;
  logic                    err_read_busy;
  logic                    cmd_ctx_req;
  blk_t                    wb_next_block;
  ctx_t                    wb_ctx;

  assign wb_request = (run_r && !wb_valid_r) ? i_wb_valid : '0;

  dgn_rr_arb #(
      .N(LANES)
  ) u_wb_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (wb_request),
      .i_advance    (1'b1),
      .o_grant      (wb_grant),
      .o_grant_index(wb_grant_index)
  );

  // The granted lane holds its write-back until the commit, so the record is
  // read in place rather than copied.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
      wb_lane_r  <= '0;
    end else if (wb_grant != '0) begin
      wb_valid_r <= 1'b1;
      wb_lane_r  <= wb_grant_index;
    end else if (wb_commit) begin
      wb_valid_r <= 1'b0;
    end
  end

  assign wb_head = i_wb[wb_lane_r];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_wb_ready[l] = wb_commit && (32'(wb_lane_r) == l);
    end
  end

  // The write-back takes the context RAM only when neither a dispatch read nor
  // a command needs it. A stale block is dropped, so the context stays at the
  // start of that block, as for an overrun at dispatch.
  assign wb_index = wb_head.channel[INDEX_W-1:0];
  assign wb_commit = wb_valid_r && !read_valid && !cmd_ctx_req && (!wb_head.stale || !err_read_busy);
  assign wb_next_block = next_block_r[wb_index] + 1'b1;

  always_comb begin
    wb_ctx                 = wb_head.ctx;
    wb_ctx.arch.next_block = wb_next_block;
    wb_ctx.arch.code_step  = '0;
  end

  // ===========================================================================
  // Loop results
  // ===========================================================================
  logic         upd_valid_r;
  loop_update_t upd_r;
  index_t       upd_index;
  logic         upd_in_range;
  logic         upd_count;
  logic         upd_apply;
  deltas_t      upd_deltas;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= i_upd_valid && run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_valid && run_r) begin
      upd_r <= i_upd;
    end
  end

  assign o_upd_ready      = run_r;
  assign upd_index        = upd_r.channel[INDEX_W-1:0];
  assign upd_in_range     = 32'(upd_r.channel) < CHANNELS;
  assign upd_count        = upd_valid_r && upd_in_range && (upd_r.session == session_r[upd_index]);
  assign upd_apply        = upd_count && upd_r.apply && (upd_r.gen == gen_r[upd_index]);
  assign upd_deltas.sec   = upd_r.sec_delta;
  assign upd_deltas.integ = upd_r.integ_delta;

  // ===========================================================================
  // Commands
  // ===========================================================================
  logic      cmd_ctx_we;
  ctx_t      cmd_ctx_wdata;
  logic      cmd_ctx_gnt;
  logic      cmd_cfg_req;
  ch_cfg_t   cmd_cfg_wdata;
  logic      cmd_cfg_gnt;
  logic      do_config;
  logic      do_start;
  logic      do_stop;
  logic      do_nco;
  /* verilator lint_off UNUSEDSIGNAL */  // range is checked in the command engine
  ch_t       do_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t    do_index;
  blk_t      start_block;
  logic      start_hold;
  stream_t   start_stream;
  ctx_t      cmd_ctx_rdata;
  logic      err_cmd_push;
  err_info_t err_cmd_info;
  logic      err_cmd_busy;

  dgn_sched_cmd #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_cmd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run_r),
      .i_cmd_valid    (i_cmd_valid),
      .o_cmd_ready    (o_cmd_ready),
      .i_cmd          (i_cmd),
      .o_wait_valid   (cmd_wait_valid),
      .o_wait_channel (cmd_wait_channel),
      .i_in_flight    (in_flight_r),
      .i_active       (active_r),
      .i_configured   (configured_r),
      .i_overrun      (overrun_r),
      .i_started      (started_r),
      .i_session      (session_r),
      .i_gen          (gen_r),
      .i_ch_stream    (stream_r),
      .i_lengths      (lengths_r),
      .i_wblock       (wblock_r),
      .o_ctx_req      (cmd_ctx_req),
      .o_ctx_we       (cmd_ctx_we),
      .o_ctx_wdata    (cmd_ctx_wdata),
      .i_ctx_gnt      (cmd_ctx_gnt),
      .i_ctx_rdata    (cmd_ctx_rdata),
      .o_hold_dispatch(hold_dispatch),
      .o_cfg_req      (cmd_cfg_req),
      .o_cfg_wdata    (cmd_cfg_wdata),
      .i_cfg_gnt      (cmd_cfg_gnt),
      .o_do_config    (do_config),
      .o_do_start     (do_start),
      .o_do_stop      (do_stop),
      .o_do_nco       (do_nco),
      .o_do_channel   (do_channel),
      .o_start_block  (start_block),
      .o_start_hold   (start_hold),
      .o_start_stream (start_stream),
      .o_chctl_valid  (o_chctl_valid),
      .i_chctl_ready  (i_chctl_ready),
      .o_chctl        (o_chctl),
      .o_rb_valid     (o_rb_valid),
      .o_rb_channel   (o_rb_channel),
      .o_rb_words     (o_rb_words),
      .o_refused      (o_cmd_refused),
      .o_refused_op   (o_cmd_refused_op),
      .o_err_push     (err_cmd_push),
      .o_err_info     (err_cmd_info),
      .i_err_free     (!err_cmd_busy)
  );

  assign do_index = do_channel[INDEX_W-1:0];

  // ===========================================================================
  // Next ticks
  // ===========================================================================
  logic       tick_write;
  index_t     tick_write_index;
  tick_slot_t tick_write_data;

  dgn_sched_tick #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_tick (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_active            (active_r),
      .i_in_flight         (in_flight_r),
      .i_stream            (stream_r),
      .i_next_block        (next_block_r),
      .i_start             (do_start),
      .i_start_index       (do_index),
      .i_take              (fire_dispatch),
      .i_take_index        (check_index),
      .i_stream_running    (i_stream_running),
      .i_stream_start_index(i_stream_start_index),
      .i_stream_decim      (i_stream_decim),
      .i_next_tick_index   (i_next_tick_index),
      .i_next_tick_num     (i_next_tick_num),
      .i_tick_enable       (i_tick_enable),
      .i_tick_period       (i_tick_period),
      .o_derived           (tick_derived),
      .o_fresh             (tick_fresh),
      .o_member            (o_active),
      .o_write             (tick_write),
      .o_write_index       (tick_write_index),
      .o_write_tick        (tick_write_data)
  );

  // ===========================================================================
  // Next block write
  // ===========================================================================
  // A START takes the context RAM, so it never meets a write-back commit and
  // the next block has one write port.
  logic   block_we;
  index_t block_index;
  blk_t   block_wdata;

  assign block_we    = (wb_commit && !wb_head.stale) || do_start;
  assign block_index = do_start ? do_index : wb_index;
  assign block_wdata = do_start ? start_block : wb_next_block;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      block_set[c] = block_we && (32'(block_index) == c);
    end
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================
  // One context RAM access per clock: the dispatch read first, then a command,
  // then a write-back.
  logic   ctx_en;
  logic   ctx_we;
  index_t ctx_addr;
  ctx_t   ctx_wdata;
  logic   ctx_wb_write;

  assign cmd_ctx_gnt  = cmd_ctx_req && !read_valid;
  assign ctx_wb_write = wb_commit && !wb_head.stale;
  assign ctx_en       = read_valid || cmd_ctx_gnt || ctx_wb_write;
  assign ctx_we       = cmd_ctx_gnt ? cmd_ctx_we : ctx_wb_write;
  assign ctx_addr     = read_valid ? read_index : (cmd_ctx_gnt ? do_index : wb_index);
  assign ctx_wdata    = cmd_ctx_gnt ? cmd_ctx_wdata : wb_ctx;

  dgn_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(ctx_t))
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   (ctx_en),
      .i_we   (ctx_we),
      .i_addr (ctx_addr),
      .i_wdata(ctx_wdata),
      .o_rdata(ctx_rdata)
  );

  assign cmd_cfg_gnt = cmd_cfg_req && !read_valid;

  dgn_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(ch_cfg_t))
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (read_valid || cmd_cfg_gnt),
      .i_we   (cmd_cfg_gnt),
      .i_addr (read_valid ? read_index : do_index),
      .i_wdata(cmd_cfg_wdata),
      .o_rdata(cfg_rdata)
  );

  // A derived tick is held here until the channel's next dispatch, and a
  // READBACK or NCO_WRITE in between reads it in place of the context's.
  logic cmd_fresh_r;

  dgn_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(tick_slot_t))
  ) u_tick_ram (
      .i_clk    (i_clk),
      .i_wr_en  (tick_write),
      .i_wr_addr(tick_write_index),
      .i_wr_data(tick_write_data),
      .i_rd_en  (read_valid || cmd_ctx_gnt),
      .i_rd_addr(read_valid ? read_index : do_index),
      .o_rd_data(tick_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_fresh_r <= 1'b0;
    end else if (cmd_ctx_gnt) begin
      cmd_fresh_r <= tick_fresh[do_index];
    end
  end

  always_comb begin
    cmd_ctx_rdata = ctx_rdata;
    if (cmd_fresh_r) begin
      cmd_ctx_rdata.arch.next_tick_sidx = tick_rdata.sidx;
      cmd_ctx_rdata.arch.next_tick_num  = tick_rdata.num;
    end
  end

  rates_t upd_rates;

  assign upd_rates.carr_rate = upd_r.carr_rate;
  assign upd_rates.code_rate = upd_r.code_rate;
  assign upd_rates.code_step = upd_r.code_step;

  dgn_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(rates_t))
  ) u_slot_ram (
      .i_clk    (i_clk),
      .i_wr_en  (upd_apply),
      .i_wr_addr(upd_index),
      .i_wr_data(upd_rates),
      .i_rd_en  (read_valid),
      .i_rd_addr(read_index),
      .o_rd_data(slot_rdata)
  );

  // ===========================================================================
  // Channel state update
  // ===========================================================================
  // Events on one channel are exclusive except for a loop result, which can
  // meet a write-back or a command. Later statements take priority.
  always_comb begin
    active_nxt         = active_r;
    configured_nxt     = configured_r;
    in_flight_nxt      = in_flight_r;
    overrun_nxt        = overrun_r;
    started_nxt        = started_r;
    session_nxt        = session_r;
    gen_nxt            = gen_r;
    owed_nxt           = owed_r;
    stream_nxt         = stream_r;
    lengths_nxt        = lengths_r;
    slot_valid_nxt     = slot_valid_r;
    slot_deltas_nxt    = slot_deltas_r;
    slot_sync_nxt      = slot_sync_r;
    slot_half_step_nxt = slot_half_step_r;

    // Loop result
    if (upd_count) begin
      owed_nxt[upd_index] = owed_r[upd_index] - owed_t'(1);
    end
    if (upd_apply) begin
      slot_valid_nxt[upd_index] = 1'b1;
      slot_deltas_nxt[upd_index] = slot_valid_r[upd_index] ?
          deltas_add(slot_deltas_r[upd_index], upd_deltas, lengths_r[upd_index]) : upd_deltas;
      slot_sync_nxt[upd_index]      = slot_sync_r[upd_index] || upd_r.sync;
      slot_half_step_nxt[upd_index] = slot_half_step_r[upd_index] || upd_r.half_step;
    end

    // Write-back commit
    if (wb_commit) begin
      in_flight_nxt[wb_index] = 1'b0;
      owed_nxt[wb_index]      = owed_nxt[wb_index] + owed_t'({1'b0, wb_head.pilot_dumps});
      if (wb_head.stale) begin
        active_nxt[wb_index]  = 1'b0;
        overrun_nxt[wb_index] = 1'b1;
      end
    end

    // Dispatch
    if (fire_dispatch) begin
      in_flight_nxt[check_index]      = 1'b1;
      slot_valid_nxt[check_index]     = 1'b0;
      slot_sync_nxt[check_index]      = 1'b0;
      slot_half_step_nxt[check_index] = 1'b0;
    end
    if (fire_overrun) begin
      active_nxt[check_index]  = 1'b0;
      overrun_nxt[check_index] = 1'b1;
    end

    // Commands
    if (do_config) begin
      configured_nxt[do_index] = 1'b1;
      stream_nxt[do_index]     = cmd_cfg_wdata.stream;
      lengths_nxt[do_index]    = lengths_of(cmd_cfg_wdata);
    end
    if (do_start) begin
      active_nxt[do_index]     = 1'b1;
      overrun_nxt[do_index]    = 1'b0;
      started_nxt[do_index]    = 1'b1;
      session_nxt[do_index]    = session_r[do_index] + 1'b1;
      owed_nxt[do_index]       = '0;
    end
    if (do_stop) begin
      active_nxt[do_index] = 1'b0;
    end
    if (do_start || do_nco) begin
      gen_nxt[do_index]            = gen_r[do_index] + 1'b1;
      slot_valid_nxt[do_index]     = 1'b0;
      slot_sync_nxt[do_index]      = 1'b0;
      slot_half_step_nxt[do_index] = 1'b0;
    end
  end

  always_comb begin
    next_block_nxt = next_block_r;
    if (block_we) begin
      next_block_nxt[block_index] = block_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r         <= '0;
      configured_r     <= '0;
      in_flight_r      <= '0;
      overrun_r        <= '0;
      started_r        <= '0;
      session_r        <= '0;
      gen_r            <= '0;
      owed_r           <= '0;
      stream_r         <= '0;
      slot_valid_r     <= '0;
      slot_sync_r      <= '0;
      slot_half_step_r <= '0;
    end else begin
      active_r         <= active_nxt;
      configured_r     <= configured_nxt;
      in_flight_r      <= in_flight_nxt;
      overrun_r        <= overrun_nxt;
      started_r        <= started_nxt;
      session_r        <= session_nxt;
      gen_r            <= gen_nxt;
      owed_r           <= owed_nxt;
      stream_r         <= stream_nxt;
      slot_valid_r     <= slot_valid_nxt;
      slot_sync_r      <= slot_sync_nxt;
      slot_half_step_r <= slot_half_step_nxt;
    end
  end

  // Values read only while their channel is started or its slot is valid
  always_ff @(posedge i_clk) begin
    next_block_r  <= next_block_nxt;
    lengths_r     <= lengths_nxt;
    slot_deltas_r <= slot_deltas_nxt;
  end

  // ===========================================================================
  // Error records
  // ===========================================================================
  err_info_t err_disp_info;
  err_info_t err_read_info;
  logic      err_read_push;

  assign err_disp_info.code    = ERR_OVERRUN_DISPATCH;
  assign err_disp_info.channel = ch_t'(check_index);
  assign err_disp_info.session = session_r[check_index];
  assign err_disp_info.op      = CMD_NOP;
  assign err_disp_info.block   = check_block;
  assign err_disp_info.wblock  = check_wblock;

  assign err_read_push         = wb_commit && wb_head.stale;
  assign err_read_info.code    = ERR_OVERRUN_READ;
  assign err_read_info.channel = wb_head.channel;
  assign err_read_info.session = session_r[wb_index];
  assign err_read_info.op      = CMD_NOP;
  assign err_read_info.block   = next_block_r[wb_index];
  assign err_read_info.wblock  = wblock_of(stream_r[wb_index]);

  dgn_sched_err u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_disp_push(fire_overrun),
      .i_disp_info(err_disp_info),
      .o_disp_busy(err_disp_busy),
      .i_read_push(err_read_push),
      .i_read_info(err_read_info),
      .o_read_busy(err_read_busy),
      .i_cmd_push (err_cmd_push),
      .i_cmd_info (err_cmd_info),
      .o_cmd_busy (err_cmd_busy),
      .o_err_valid(o_err_valid),
      .i_err_ready(i_err_ready),
      .o_err      (o_err)
  );

  // ===========================================================================
  // Overrun pulses
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_overrun_pulse <= '0;
      o_irq_overrun   <= 1'b0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        o_overrun_pulse[c] <= (fire_overrun && 32'(check_index) == c) ||
                              (wb_commit && wb_head.stale && 32'(wb_index) == c);
      end
      o_irq_overrun <= fire_overrun || (wb_commit && wb_head.stale);
    end
  end

  assign o_irq_readback = o_rb_valid;

  // ===========================================================================
  // Release point
  // ===========================================================================
  dgn_sched_release #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_release (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_active       (active_r),
      .i_stream       (stream_r),
      .i_next_block   (next_block_r),
      .i_wblock       (wblock_r),
      .i_start_valid  (start_hold),
      .i_start_stream (start_stream),
      .i_start_block  (start_block),
      .o_release      (o_release),
      .o_release_valid(o_release_valid)
  );

  // ===========================================================================
  // Utilization
  // ===========================================================================
  dgn_sched_util u_util (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lane_busy(i_lane_busy),
      .i_clear    (i_util_clear),
      .o_busy     (o_util_busy),
      .o_elapsed  (o_util_elapsed)
  );

  // ===========================================================================
  // Status outputs
  // ===========================================================================
  assign o_ch_stream = stream_r;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_ch_status[c].active     = active_r[c];
      o_ch_status[c].configured = configured_r[c];
      o_ch_status[c].overrun    = overrun_r[c];
      o_ch_status[c].session    = session_r[c];
      o_ch_status[c].gen        = gen_r[c];
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Block order per channel, tracked beside the design
  blk_t [CHANNELS-1:0] last_block_r;
  logic [CHANNELS-1:0] last_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
    end else begin
      if (fire_dispatch) begin
        last_block_r[check_index] <= check_block;
        last_valid_r[check_index] <= 1'b1;
      end
      if (do_start) begin
        last_valid_r[do_index] <= 1'b0;
      end
    end
  end

  a_dispatch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire_dispatch && last_valid_r[check_index] |->
      check_block == last_block_r[check_index] + 1'b1)
  else $error("dgn_sched: block dispatched out of order");

  a_dispatch_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire_dispatch |-> !in_flight_r[check_index])
  else $error("dgn_sched: dispatch of a channel in flight");

  a_dispatch_interlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire_dispatch |-> owed_r[check_index] <= 0 && !cmd_wait[check_index])
  else $error("dgn_sched: dispatch with a loop result owed or a command waiting");

  a_ctx_single_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {read_valid, cmd_ctx_gnt, ctx_wb_write}
  ))
  else $error("dgn_sched: two context RAM accesses in one clock");

  a_wb_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_commit |-> in_flight_r[wb_index] && wb_head.session == session_r[wb_index])
  else $error("dgn_sched: write-back for a channel not in flight");

  a_wb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid_r |-> i_wb_valid[wb_lane_r])
  else $error("dgn_sched: granted write-back dropped before its commit");

  a_block_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wb_commit && do_start))
  else $error("dgn_sched: START and write-back commit in one clock");

  a_dispatch_derived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire_dispatch |-> tick_derived[check_index])
  else $error("dgn_sched: dispatch of a channel whose next tick is not derived");

  a_tick_ram_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tick_write && read_valid |-> tick_write_index != read_index)
  else $error("dgn_sched: tick slot written and read for one channel in one clock");

  a_wb_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_valid_r |-> 32'(wb_head.channel) < CHANNELS)
  else $error("dgn_sched: write-back channel beyond CHANNELS");

  a_slot_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_apply && read_valid |-> upd_index != read_index)
  else $error("dgn_sched: loop result for a channel being dispatched");

  logic [CHANNELS-1:0] owed_idle_negative;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      owed_idle_negative[c] = active_r[c] && !in_flight_r[c] && (owed_r[c] < 0);
    end
  end

  a_sync_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sync_done_valid |-> 32'(o_sync_done_channel) < CHANNELS &&
      in_flight_r[o_sync_done_channel[INDEX_W-1:0]])
  else $error("dgn_sched: sync report for a channel not dispatched");

  a_slot_flags_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((slot_sync_r | slot_half_step_r) & ~slot_valid_r) == '0)
  else $error("dgn_sched: sync or half_step flag in an empty pending slot");

  a_owed_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_idle_negative == '0)
  else $error("dgn_sched: more loop results than dumps for an idle channel");
`endif

endmodule
