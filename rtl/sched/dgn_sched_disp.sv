// =============================================================================
// dgn_sched_disp.sv : block dispatch selection and lane registers
// =============================================================================

module dgn_sched_disp
  import dgn_pkg::*;
  import dgn_sched_pkg::*;
#(
    parameter  int CHANNELS = 64,
    parameter  int STREAMS  = 4,
    localparam int INDEX_W  = $clog2(CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Channel state
    input logic     [CHANNELS-1:0] i_ready,
    input logic     [CHANNELS-1:0] i_block_set,
    input stream_t  [CHANNELS-1:0] i_stream,
    input blk_t     [CHANNELS-1:0] i_next_block,
    input session_t [CHANNELS-1:0] i_session,
    input gen_t     [CHANNELS-1:0] i_gen,
    input logic     [CHANNELS-1:0] i_slot_valid,
    input deltas_t  [CHANNELS-1:0] i_slot_deltas,
    input logic     [CHANNELS-1:0] i_slot_sync,
    input logic     [CHANNELS-1:0] i_slot_half_step,
    input blk_t     [ STREAMS-1:0] i_wblock,
    input logic                    i_hold,
    input logic                    i_err_busy,

    // Decision
    output logic               o_dispatch,
    output logic               o_overrun,
    output logic [INDEX_W-1:0] o_index,
    output blk_t               o_block,
    output blk_t               o_wblock,

    // Context, configuration and pending slot reads
    output logic                           o_read_valid,
    output logic       [ INDEX_W-1:0]      o_read_index,
    input  ctx_t                           i_ctx,
    input  ch_cfg_t                        i_cfg,
    input  rates_t                         i_rates,
    input  logic       [CHANNELS-1:0]      i_tick_fresh,
    input  tick_slot_t                     i_tick,
    input  logic       [        31:0]      i_tick_period,
    input  logic       [ STREAMS-1:0][1:0] i_stream_decim,

    // Lanes
    output logic      [LANES-1:0] o_disp_valid,
    input  logic      [LANES-1:0] i_disp_ready,
    output dispatch_t [LANES-1:0] o_disp,

    // Sync correction applied
    output logic o_sync_valid,
    output ch_t  o_sync_channel
);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic blk_t wblock_of(input stream_t stream);
    blk_t wblock;
    wblock = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (32'(stream) == s) begin
        wblock = i_wblock[s];
      end
    end
    return wblock;
  endfunction

  // ===========================================================================
  // Candidate keys
  // ===========================================================================
  // The keys are computed by a sweep of SWEEP_LANES channels a clock against a
  // copy of W taken at its start, and all are published after its last step,
  // so the tree compares lags of one instant. A channel whose next block is
  // set after its key was read stays out of the tree until a later sweep.
  localparam int SWEEP_LANES = (CHANNELS < 8) ? CHANNELS : 8;
  localparam int STEPS = (CHANNELS + SWEEP_LANES - 1) / SWEEP_LANES;
  localparam int STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int LAST_STEP = STEPS - 1;

  typedef logic [STEP_W-1:0] step_t;

  step_t                              step_r;
  blk_t  [    STREAMS-1:0]            wsnap_r;
  logic  [SWEEP_LANES-1:0]            lane_complete;
  logic  [SWEEP_LANES-1:0][LAG_W-1:0] lane_lag;
  logic  [SWEEP_LANES-1:0]            lane_set;

  always_comb begin
    for (int j = 0; j < SWEEP_LANES; j++) begin
      blk_t    block;
      stream_t stream;
      blk_t    wblock;
      blk_t    distance;
      block       = '0;
      stream      = '0;
      lane_set[j] = 1'b0;
      for (int k = 0; k < STEPS; k++) begin
        if (step_r == step_t'(k) && k * SWEEP_LANES + j < CHANNELS) begin
          block       = i_next_block[k*SWEEP_LANES+j];
          stream      = i_stream[k*SWEEP_LANES+j];
          lane_set[j] = i_block_set[k*SWEEP_LANES+j];
        end
      end
      wblock = '0;
      for (int s = 0; s < STREAMS; s++) begin
        if (32'(stream) == s) begin
          wblock = wsnap_r[s];
        end
      end
      distance         = wblock - block;
      lane_complete[j] = !distance[BLK_W-1] && (distance != '0);
      lane_lag[j]      = (distance[BLK_W-2:LAG_W] != '0) ? '1 : distance[LAG_W-1:0];
    end
  end

  // Sweep results, registered by lane
  step_t                              found_step_r;
  logic  [SWEEP_LANES-1:0]            found_complete_r;
  logic  [SWEEP_LANES-1:0][LAG_W-1:0] found_lag_r;
  logic  [SWEEP_LANES-1:0]            found_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r           <= '0;
      wsnap_r          <= '0;
      found_step_r     <= '0;
      found_complete_r <= '0;
      found_lag_r      <= '0;
      found_ok_r       <= '0;
    end else begin
      step_r           <= (step_r == step_t'(LAST_STEP)) ? '0 : step_r + 1'b1;
      found_step_r     <= step_r;
      found_complete_r <= lane_complete;
      found_lag_r      <= lane_lag;
      found_ok_r       <= ~lane_set;
      if (step_r == step_t'(LAST_STEP)) begin
        wsnap_r <= i_wblock;
      end
    end
  end

  // Keys of the sweep in progress and of the last one published
  logic [CHANNELS-1:0]            sweep_ok_r;
  logic [CHANNELS-1:0]            sweep_complete_r;
  logic [CHANNELS-1:0][LAG_W-1:0] sweep_lag_r;
  logic [CHANNELS-1:0]            sweep_ok_nxt;
  logic [CHANNELS-1:0]            sweep_complete_nxt;
  logic [CHANNELS-1:0][LAG_W-1:0] sweep_lag_nxt;
  logic [CHANNELS-1:0]            key_ok_r;
  logic [CHANNELS-1:0]            key_complete_r;
  logic [CHANNELS-1:0][LAG_W-1:0] key_lag_r;
  logic                           publish;

  assign publish = (found_step_r == step_t'(LAST_STEP));

  always_comb begin
    sweep_ok_nxt = sweep_ok_r & ~i_block_set;
    sweep_complete_nxt = sweep_complete_r;
    sweep_lag_nxt = sweep_lag_r;
    for (int k = 0; k < STEPS; k++) begin
      for (int j = 0; j < SWEEP_LANES; j++) begin
        if (found_step_r == step_t'(k) && k * SWEEP_LANES + j < CHANNELS) begin
          sweep_ok_nxt[k*SWEEP_LANES+j] = found_ok_r[j] && !i_block_set[k*SWEEP_LANES+j];
          sweep_complete_nxt[k*SWEEP_LANES+j] = found_complete_r[j];
          sweep_lag_nxt[k*SWEEP_LANES+j] = found_lag_r[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_ok_r       <= '0;
      sweep_complete_r <= '0;
      sweep_lag_r      <= '0;
      key_ok_r         <= '0;
      key_complete_r   <= '0;
      key_lag_r        <= '0;
    end else begin
      sweep_ok_r <= sweep_ok_nxt;
      sweep_complete_r <= sweep_complete_nxt;
      sweep_lag_r <= sweep_lag_nxt;
      if (publish) begin
        key_ok_r <= sweep_ok_nxt;
        key_complete_r <= sweep_complete_nxt;
        key_lag_r <= sweep_lag_nxt;
      end else begin
        key_ok_r <= key_ok_r & ~i_block_set;
      end
    end
  end

  logic [CHANNELS-1:0] eligible;

  assign eligible = i_ready & key_ok_r & key_complete_r;

  logic pick_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // channel bits above the index width stay zero
  ch_t  pick_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  ch_t  last_served_r;

  dgn_sched_pick #(
      .CHANNELS(CHANNELS)
  ) u_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_eligible(eligible),
      .i_lag     (key_lag_r),
      .i_last    (last_served_r),
      .o_valid   (pick_valid),
      .o_channel (pick_channel)
  );

  // ===========================================================================
  // Dispatch decision
  // ===========================================================================
  // The tree works on state a few clocks old, so the winner is checked again
  // against the live flags and its block against the current W.
  logic   check_valid_r;
  index_t check_index_r;
  blk_t   check_block_r;
  blk_t   check_wblock_r;
  index_t pick_index;

  assign pick_index = pick_channel[INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r  <= 1'b0;
      check_index_r  <= '0;
      check_block_r  <= '0;
      check_wblock_r <= '0;
    end else begin
      check_valid_r  <= pick_valid;
      check_index_r  <= pick_index;
      check_block_r  <= i_next_block[pick_index];
      check_wblock_r <= wblock_of(i_stream[pick_index]);
    end
  end

  blk_t              check_distance;
  logic              check_complete;
  logic              check_overrun;
  logic              check_live;
  logic [ LANES-1:0] lane_reserved_r;
  logic [ LANES-1:0] disp_valid_r;
  logic [ LANES-1:0] lane_free;
  logic [LANE_W-1:0] lane_pick;
  logic              fire_dispatch;
  logic              fire_overrun;

  assign check_distance = check_wblock_r - check_block_r;
  assign check_complete = !check_distance[BLK_W-1] && (check_distance != '0);
  assign check_overrun  = check_complete && (check_distance > BLK_W'(USABLE_LAG));
  assign check_live     = i_ready[check_index_r];
  assign lane_free      = ~disp_valid_r & ~lane_reserved_r;

  always_comb begin
    lane_pick = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_free[l]) begin
        lane_pick = LANE_W'(l);
      end
    end
  end

  assign fire_dispatch = check_valid_r && check_live && check_complete && !check_overrun &&
                         (lane_free != '0) && !i_hold;
  assign fire_overrun = check_valid_r && check_live && check_overrun && !i_err_busy;

  // ===========================================================================
  // Context read and dispatch formation
  // ===========================================================================
  logic                  read_valid_r;
  index_t                read_index_r;
  logic     [LANE_W-1:0] read_lane_r;
  blk_t                  read_block_r;
  stream_t               read_stream_r;
  session_t              read_session_r;
  gen_t                  read_gen_r;
  logic                  read_slot_r;
  deltas_t               read_deltas_r;
  logic                  read_sync_r;
  logic                  read_step_r;
  logic                  read_fresh_r;

  logic                  form_valid_r;
  index_t                form_index_r;
  logic     [LANE_W-1:0] form_lane_r;
  blk_t                  form_block_r;
  stream_t               form_stream_r;
  session_t              form_session_r;
  gen_t                  form_gen_r;
  logic                  form_slot_r;
  deltas_t               form_deltas_r;
  logic                  form_step_r;
  logic                  form_fresh_r;
  logic                  sync_valid_r;
  ch_t                   sync_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      read_index_r   <= '0;
      read_lane_r    <= '0;
      read_block_r   <= '0;
      read_stream_r  <= '0;
      read_session_r <= '0;
      read_gen_r     <= '0;
      read_slot_r    <= 1'b0;
      read_deltas_r  <= '0;
      read_sync_r    <= 1'b0;
      read_step_r    <= 1'b0;
      read_fresh_r   <= 1'b0;
      form_valid_r   <= 1'b0;
      form_index_r   <= '0;
      form_lane_r    <= '0;
      form_block_r   <= '0;
      form_stream_r  <= '0;
      form_session_r <= '0;
      form_gen_r     <= '0;
      form_slot_r    <= 1'b0;
      form_deltas_r  <= '0;
      form_step_r    <= 1'b0;
      form_fresh_r   <= 1'b0;
      sync_valid_r   <= 1'b0;
      sync_channel_r <= '0;
    end else begin
      read_valid_r   <= fire_dispatch;
      read_index_r   <= check_index_r;
      read_lane_r    <= lane_pick;
      read_block_r   <= check_block_r;
      read_stream_r  <= i_stream[check_index_r];
      read_session_r <= i_session[check_index_r];
      read_gen_r     <= i_gen[check_index_r];
      read_slot_r    <= i_slot_valid[check_index_r];
      read_deltas_r  <= i_slot_deltas[check_index_r];
      read_sync_r    <= i_slot_sync[check_index_r];
      read_step_r    <= i_slot_half_step[check_index_r];
      read_fresh_r   <= i_tick_fresh[check_index_r];
      form_valid_r   <= read_valid_r;
      form_index_r   <= read_index_r;
      form_lane_r    <= read_lane_r;
      form_block_r   <= read_block_r;
      form_stream_r  <= read_stream_r;
      form_session_r <= read_session_r;
      form_gen_r     <= read_gen_r;
      form_slot_r    <= read_slot_r;
      form_deltas_r  <= read_deltas_r;
      form_step_r    <= read_step_r;
      form_fresh_r   <= read_fresh_r;
      sync_valid_r   <= read_valid_r && read_sync_r;
      sync_channel_r <= ch_t'(read_index_r);
    end
  end

  dispatch_t       formed;
  logic      [1:0] form_decim;

  always_comb begin
    form_decim = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (32'(form_stream_r) == s) begin
        form_decim = i_stream_decim[s];
      end
    end
  end

  always_comb begin
    formed           = '0;
    formed.channel   = ch_t'(form_index_r);
    formed.session   = form_session_r;
    formed.gen       = form_gen_r;
    formed.stream    = form_stream_r;
    formed.block     = form_block_r;
    formed.tick_step = SIDX_W'(i_tick_period) >> form_decim;
    formed.cfg       = i_cfg;
    formed.ctx       = i_ctx;
    if (form_slot_r) begin
      formed.ctx.arch.carr_rate = i_rates.carr_rate;
      formed.ctx.arch.code_rate = i_rates.code_rate;
      formed.ctx.arch.code_step = i_rates.code_step;
      formed.ctx.arch.sec_idx[0] =
          sec_add(i_ctx.arch.sec_idx[0], form_deltas_r.sec[0], i_cfg.comp[0].sec_len);
      formed.ctx.arch.integ_cnt[0] =
          integ_add(i_ctx.arch.integ_cnt[0], form_deltas_r.integ[0], i_cfg.integ);
    end

    // Single mode holds the component 1 values of START, which START does
    // not check, so the modulo helpers must not see them.
    if (form_slot_r && i_cfg.pair) begin
      formed.ctx.arch.sec_idx[1] =
          sec_add(i_ctx.arch.sec_idx[1], form_deltas_r.sec[1], i_cfg.comp[1].sec_len);
      formed.ctx.arch.integ_cnt[1] =
          integ_add(i_ctx.arch.integ_cnt[1], form_deltas_r.integ[1], i_cfg.data_integ);
    end

    // Half-cycle step, 2^31 added to the 64-bit carrier phase
    if (form_step_r) begin
      formed.ctx.arch.carr_phase[31] = !i_ctx.arch.carr_phase[31];
      formed.ctx.arch.carr_cycles    = i_ctx.arch.carr_cycles + 32'(i_ctx.arch.carr_phase[31]);
    end

    if (form_fresh_r) begin
      formed.ctx.arch.next_tick_sidx = i_tick.sidx;
      formed.ctx.arch.next_tick_num  = i_tick.num;
    end
    formed.ctx.arch.next_block = form_block_r;
  end

  // ===========================================================================
  // Lane registers
  // ===========================================================================
  dispatch_t [LANES-1:0] disp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_valid_r    <= '0;
      lane_reserved_r <= '0;
      last_served_r   <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (disp_valid_r[l] && i_disp_ready[l]) begin
          disp_valid_r[l] <= 1'b0;
        end
        if (form_valid_r && 32'(form_lane_r) == l) begin
          disp_valid_r[l]    <= 1'b1;
          lane_reserved_r[l] <= 1'b0;
        end
        if (fire_dispatch && 32'(lane_pick) == l) begin
          lane_reserved_r[l] <= 1'b1;
        end
      end
      if (fire_dispatch) begin
        last_served_r <= ch_t'(check_index_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (form_valid_r && 32'(form_lane_r) == l) begin
        disp_r[l] <= formed;
      end
    end
  end

  assign o_disp_valid = disp_valid_r;
  assign o_disp       = disp_r;

  // The report leaves with the formed dispatch, a clock before the lane
  // register, so the lock unit has it before any event of that block.
  assign o_sync_valid   = sync_valid_r;
  assign o_sync_channel = sync_channel_r;

  assign o_dispatch   = fire_dispatch;
  assign o_overrun    = fire_overrun;
  assign o_index      = check_index_r;
  assign o_block      = check_block_r;
  assign o_wblock     = check_wblock_r;
  assign o_read_valid = read_valid_r;
  assign o_read_index = read_index_r;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
    a_disp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_disp_valid[l] && !i_disp_ready[l] |=> o_disp_valid[l] && $stable(
        o_disp[l]
    ))
    else $error("dgn_sched_disp: dispatch changed before it was taken");

    for (genvar m = l + 1; m < LANES; m++) begin : g_pair
      a_one_lane :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_disp_valid[l] && o_disp_valid[m] |-> o_disp[l].channel != o_disp[m].channel)
      else $error("dgn_sched_disp: one channel offered to two lanes");
    end
  end

  a_sync_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sync_valid_r |-> form_valid_r && form_slot_r && sync_channel_r == ch_t'(form_index_r))
  else $error("dgn_sched_disp: sync report without an applied slot");

  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire_dispatch || fire_overrun |-> i_ready[check_index_r])
  else $error("dgn_sched_disp: decision for a channel that is not ready");
`endif

endmodule
