// =============================================================================
// dgn_lock.sv : lock unit sequence, channel RAMs and outputs
// =============================================================================

module dgn_lock
  import dgn_pkg::*;
  import dgn_lock_pkg::*;
#(
    parameter int CHANNELS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_ev_valid,
    output logic   o_ev_ready,
    input  event_t i_ev,

    input  logic   i_chctl_valid,
    output logic   o_chctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the update generation is not used here
    input  chctl_t i_chctl,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic i_sync_done_valid,
    input ch_t  i_sync_done_channel,

    output logic        o_dump_valid,
    input  logic        i_dump_ready,
    output lock_event_t o_dump,

    output logic        o_tick_valid,
    input  logic        i_tick_ready,
    output lock_event_t o_tick,

    output logic o_sym_valid,
    input  logic i_sym_ready,
    output rec_t o_sym,

    output logic [CHANNELS-1:0] o_ch_lol,
    output logic                o_lol_event,

    output logic                  o_cm_req,
    output logic [CODEMEM_AW-1:0] o_cm_addr,
    input  logic                  i_cm_rvalid,
    input  logic [          63:0] i_cm_rdata
);

  localparam int ADDR_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int DEFER_CNT_W = $clog2(DEFER_SLOTS + 1);
  localparam int DEFER_LEVEL_W = $clog2(DEFER_SLOTS + 2);
  localparam int AHEAD_W = $clog2(DEFER_SLOTS + WAIT_SLOTS);
  localparam int WAIT_W = $clog2(WAIT_SLOTS);

  typedef logic [DEFER_CNT_W-1:0] count_t;

  // A START or CONFIGURE of a blocked channel waits here until the channel's
  // requests ahead of it, deferred events and earlier broadcasts, are handled
  typedef struct packed {
    logic               configure;
    ch_t                channel;
    session_t           session;
    lock_cfg_t          cfg;
    logic [AHEAD_W-1:0] ahead;
  } waiting_t;

  // A dump that fills a sign window waits here for its search
  typedef struct packed {
    event_t                ev;
    logic [WINDOW-1:0]     signs;
    logic [SEC_W-1:0]      first;
    logic [SECLEN_W-1:0]   len;
    logic [CODEMEM_AW-1:0] base;
  } park_t;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  step_e                                state_r;
  step_e                                state_nxt;
  logic                                 run_r;
  logic                                 dump_valid_r;
  logic                                 tick_valid_r;
  logic                                 sym_valid_r;
  logic      [            CHANNELS-1:0] searching_r;
  logic      [            CHANNELS-1:0] deferring;
  logic      [            CHANNELS-1:0] blocked;
  logic      [            CHANNELS-1:0] lol_r;
  logic                                 lol_event_r;
  logic                                 head_started_r;
  logic                                 result_valid_r;
  logic                                 resume_r;
  logic                                 match_r;
  logic                                 source_r;
  logic                                 emit_r;

  // ---------------------------------------------------------------------------
  // Request in hand
  // ---------------------------------------------------------------------------
  event_t                               ev_r;
  lock_cfg_t                            cfg_r;
  session_t                             session_r;
  sym_st_t                              sym_r;
  logic                                 found_r;
  logic      [               SEC_W-1:0] rot_r;
  logic                                 result_found_r;
  logic      [               SEC_W-1:0] result_rot_r;
  rec_t                                 record_r;

  // ---------------------------------------------------------------------------
  // Held dumps and the search engine
  // ---------------------------------------------------------------------------
  logic                                 park_push;
  logic                                 park_room;
  logic                                 park_store_room;
  park_t                                park_in;
  logic                                 park_valid;
  logic                                 park_pop;
  park_t                                park_head;
  logic      [$clog2(PARK_SLOTS+2)-1:0] park_count;
  logic                                 search_start;
  logic                                 search_busy;
  logic                                 search_done;
  logic                                 search_unique;
  logic      [               SEC_W-1:0] search_rotation;

  // ---------------------------------------------------------------------------
  // Deferred events
  // ---------------------------------------------------------------------------
  logic                                 defer_push;
  logic                                 defer_store_room;
  logic                                 defer_room;
  logic                                 defer_valid;
  logic                                 defer_pop;
  event_t                               defer_head;
  logic      [       DEFER_LEVEL_W-1:0] defer_count;
  count_t    [            CHANNELS-1:0] defer_cnt_r;

  // ---------------------------------------------------------------------------
  // Waiting broadcasts
  // ---------------------------------------------------------------------------
  logic      [          WAIT_SLOTS-1:0] wait_valid_r;
  waiting_t  [          WAIT_SLOTS-1:0] wait_r;
  logic      [          WAIT_SLOTS-1:0] wait_in_hit;
  logic      [          WAIT_SLOTS-1:0] wait_ev_hit;
  logic      [          WAIT_SLOTS-1:0] wait_head_hit;
  logic      [          WAIT_SLOTS-1:0] wait_due;
  logic      [             AHEAD_W-1:0] wait_in_count;
  logic      [              WAIT_W-1:0] wait_due_slot;
  logic      [              WAIT_W-1:0] wait_free_slot;
  logic                                 wait_room;
  logic                                 wait_any_due;
  logic                                 wait_head_first;
  /* verilator lint_off UNUSEDSIGNAL */  // the due entry has nothing ahead
  waiting_t                             wait_due_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    wait_in_count  = '0;
    wait_due_slot  = '0;
    wait_free_slot = '0;
    for (int k = WAIT_SLOTS - 1; k >= 0; k--) begin
      wait_in_hit[k] = wait_valid_r[k] && (wait_r[k].channel == i_chctl.channel);
      wait_ev_hit[k] = wait_valid_r[k] && (wait_r[k].channel == i_ev.channel);
      wait_head_hit[k] = wait_valid_r[k] && (wait_r[k].channel == defer_head.channel) &&
                         (wait_r[k].ahead == '0);
      wait_due[k]      = wait_valid_r[k] && (wait_r[k].ahead == '0) &&
                         !searching_r[ADDR_W'(wait_r[k].channel)];
      wait_in_count = wait_in_count + AHEAD_W'(wait_in_hit[k]);
      if (wait_due[k]) begin
        wait_due_slot = WAIT_W'(k);
      end
      if (!wait_valid_r[k]) begin
        wait_free_slot = WAIT_W'(k);
      end
    end
  end

  assign wait_room       = !(&wait_valid_r);
  assign wait_any_due    = |wait_due;
  assign wait_head_first = defer_valid && (|wait_head_hit);
  assign wait_due_entry  = wait_r[wait_due_slot];

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  // Control broadcasts at the input come first, then a waiting broadcast that
  // is due, then a finished search, then a deferred event, then the head of
  // the event queue. A channel with a held dump, a deferred event or a
  // waiting broadcast is blocked. Its events go to the deferred queue so that
  // the events behind them pass. Its START and CONFIGURE go to the waiting
  // store, because the held and deferred events still belong to the session
  // they end, and the command queue goes on. With the store full every START
  // and CONFIGURE waits at the input, so that the input's turn does not
  // depend on the channel lookup, which lies on the path to o_ev_ready.
  logic accepting;
  logic chctl_blocked;
  logic chctl_session_op;
  logic chctl_waits;
  logic chctl_in;
  logic take_chctl;
  logic take_store;
  logic take_wait;
  logic take_resume;
  logic take_deferred;
  logic take_event;
  logic deferred_ready;
  logic event_blocked;
  logic event_turn;
  logic later;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_blocked
    assign deferring[c] = defer_cnt_r[c] != '0;
    assign blocked[c]   = searching_r[c] || deferring[c];
  end

  // nothing is accepted in reset or in the first clock after it
  assign accepting = i_rst_n && run_r && (state_r == S_IDLE);
  assign chctl_blocked = blocked[ADDR_W'(i_chctl.channel)] || (|wait_in_hit);
  assign chctl_session_op = (i_chctl.op == CMD_START || i_chctl.op == CMD_CONFIGURE);
  assign chctl_waits = chctl_blocked && chctl_session_op;
  assign chctl_in = i_chctl_valid && (!chctl_session_op || wait_room);
  assign later = !chctl_in && !wait_any_due;
  assign deferred_ready = defer_valid && !searching_r[ADDR_W'(defer_head.channel)] &&
                          !wait_head_first && park_room;
  assign event_blocked = blocked[ADDR_W'(i_ev.channel)] || (|wait_ev_hit);
  assign event_turn = accepting && later && !result_valid_r && !deferred_ready && i_ev_valid;
  assign take_chctl = accepting && chctl_in && !chctl_waits;
  assign take_store = accepting && chctl_in && chctl_waits;
  assign take_wait = accepting && !chctl_in && wait_any_due;
  assign take_resume = accepting && later && result_valid_r;
  assign take_deferred = accepting && later && !result_valid_r && deferred_ready;
  assign take_event = event_turn && !event_blocked && park_room;
  assign defer_push = event_turn && event_blocked && defer_room;

  // ---------------------------------------------------------------------------
  // Broadcast in hand, from the input or the waiting store
  // ---------------------------------------------------------------------------
  logic                   ctl_apply;
  logic                   ctl_start;
  logic                   ctl_configure;
  logic      [ADDR_W-1:0] ctl_channel;
  session_t               ctl_session;
  lock_cfg_t              ctl_cfg;
  lock_cfg_t              in_cfg;

  assign in_cfg        = cfg_from_shadow(i_chctl.shadow);
  assign ctl_apply     = take_chctl || take_wait;
  assign ctl_start     = take_wait ? !wait_due_entry.configure : (i_chctl.op == CMD_START);
  assign ctl_configure = take_wait ? wait_due_entry.configure : (i_chctl.op == CMD_CONFIGURE);
  assign ctl_channel   = ADDR_W'(take_wait ? wait_due_entry.channel : i_chctl.channel);
  assign ctl_session   = take_wait ? wait_due_entry.session : i_chctl.session;
  assign ctl_cfg       = take_wait ? wait_due_entry.cfg : in_cfg;

  // Takes are one-hot, so an entry changes for one reason per clock. Every
  // entry behind a handled request of its channel moves one step forward.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
    end else begin
      if (take_store) begin
        wait_valid_r[wait_free_slot] <= 1'b1;
      end
      if (take_wait) begin
        wait_valid_r[wait_due_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WAIT_SLOTS; k++) begin
      if (take_wait && wait_valid_r[k] && wait_r[k].channel == wait_due_entry.channel &&
          WAIT_W'(k) != wait_due_slot) begin
        wait_r[k].ahead <= wait_r[k].ahead - 1'b1;
      end
      if (take_deferred && wait_valid_r[k] && wait_r[k].channel == defer_head.channel) begin
        wait_r[k].ahead <= wait_r[k].ahead - 1'b1;
      end
    end
    if (take_store) begin
      wait_r[wait_free_slot] <= '{
          configure: (i_chctl.op == CMD_CONFIGURE),
          channel: i_chctl.channel,
          session: i_chctl.session,
          cfg: in_cfg,
          ahead: AHEAD_W'(defer_cnt_r[ADDR_W'(i_chctl.channel)]) + wait_in_count
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Channel RAMs
  // ---------------------------------------------------------------------------
  logic                       cfg_en;
  logic                       cfg_we;
  logic          [ADDR_W-1:0] cfg_addr;
  lock_cfg_t                  cfg_wdata;
  lock_cfg_t                  cfg_rdata;
  logic                       st_en;
  logic                       st_we;
  logic          [ADDR_W-1:0] st_addr;
  lock_channel_t              st_wdata;
  lock_channel_t              st_rdata;
  lock_channel_t              st_init;
  lock_channel_t              st_final;
  logic          [ADDR_W-1:0] take_addr;
  logic                       writing;

  assign take_addr = take_resume ? ADDR_W'(park_head.ev.channel) :
                     take_deferred ? ADDR_W'(defer_head.channel) : ADDR_W'(i_ev.channel);
  assign writing = (state_r == S_PARK) || (state_r == S_OUT && state_nxt == S_IDLE && match_r);

  always_comb begin
    st_init           = '0;
    st_init.session   = ctl_session;
    st_init.sym.state = SYM_WAIT;
  end

  assign cfg_en = take_event || take_resume || take_deferred || (ctl_apply && ctl_configure);
  assign cfg_we = ctl_apply;
  assign cfg_addr = ctl_apply ? ctl_channel : take_addr;
  assign cfg_wdata = ctl_cfg;

  assign st_en = take_event || take_resume || take_deferred || (ctl_apply && ctl_start) || writing;
  assign st_we = (state_r == S_OUT) || (state_r == S_PARK) || ctl_apply;
  assign st_addr   = (state_r == S_OUT || state_r == S_PARK) ? ADDR_W'(ev_r.channel) :
                     ctl_apply ? ctl_channel : take_addr;
  assign st_wdata = (state_r == S_OUT || state_r == S_PARK) ? st_final : st_init;

  dgn_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(CFG_BITS)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (cfg_en),
      .i_we   (cfg_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .o_rdata(cfg_rdata)
  );

  dgn_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(STATE_BITS)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (st_en),
      .i_we   (st_we),
      .i_addr (st_addr),
      .i_wdata(st_wdata),
      .o_rdata(st_rdata)
  );

  // ---------------------------------------------------------------------------
  // Indicators and sync
  // ---------------------------------------------------------------------------
  logic                      one;
  logic                      sign;
  logic          [SEC_W-1:0] closing;
  logic                      cn0_go;
  logic                      cn0_done;
  logic                      lol;
  lock_channel_t             ind_state;
  logic                      sync_valid;
  logic          [SEC_W-1:0] delta;
  logic                      park;
  logic                      pend_read;
  logic                      pend_after;
  logic                      pend_write;
  /* verilator lint_off UNUSEDSIGNAL */  // the indicator fields come from the other module
  lock_channel_t             sync_state;
  /* verilator lint_on UNUSEDSIGNAL */

  dgn_lock_ind u_ind (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_step    (state_r),
      .i_state   (st_rdata),
      .i_cfg     (cfg_r),
      .i_ev      (ev_r),
      .o_one     (one),
      .o_sign    (sign),
      .o_closing (closing),
      .o_cn0_go  (cn0_go),
      .o_cn0_done(cn0_done),
      .o_lol     (lol),
      .o_state   (ind_state)
  );

  dgn_lock_sync u_sync (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_step      (state_r),
      .i_state     (st_rdata),
      .i_cfg       (cfg_r),
      .i_ev        (ev_r),
      .i_one       (one),
      .i_sign      (sign),
      .i_closing   (closing),
      .i_lol       (lol),
      .i_found     (found_r),
      .i_rotation  (rot_r),
      .i_pend      (pend_read),
      .o_sync_valid(sync_valid),
      .o_delta     (delta),
      .o_park      (park),
      .o_pend      (pend_after),
      .o_pend_write(pend_write),
      .o_state     (sync_state)
  );

  always_comb begin
    st_final            = ind_state;
    st_final.session    = session_r;
    st_final.hist       = sync_state.hist;
    st_final.bit_sync   = sync_state.bit_sync;
    st_final.sec_sync   = sync_state.sec_sync;
    st_final.sign_bits  = sync_state.sign_bits;
    st_final.sign_count = sync_state.sign_count;
    st_final.sign_first = sync_state.sign_first;
    st_final.sign_last  = sync_state.sign_last;
    st_final.pend_gen   = sync_state.pend_gen;
    st_final.pend_delta = sync_state.pend_delta;
    st_final.fix        = sync_state.fix;
    st_final.fix_block  = sync_state.fix_block;
    st_final.sym        = sym_r;
    if (ev_r.kind == EV_TICK) begin
      st_final.cycle_slip = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending corrections
  // ---------------------------------------------------------------------------
  // The pending flag is kept in registers rather than in the state word, so
  // that a report of the scheduler clears it in the clock it comes, whatever
  // the unit is doing. An event of the channel that is between its read and
  // its write then belongs to a block dispatched before the report and
  // rightly sees the correction pending. Its write leaves the flag alone
  // unless the event declares a correction or loses lock. A declaration wins
  // over a report in the same clock, because a report only covers
  // corrections carried by dumps whose state is already written. START
  // clears the flag, and a late report of the old session finds it clear,
  // since the new session declares nothing before dumps of its own blocks.
  logic [CHANNELS-1:0] pend_r;

  assign pend_read = pend_r[ADDR_W'(ev_r.channel)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      if (i_sync_done_valid) begin
        pend_r[ADDR_W'(i_sync_done_channel)] <= 1'b0;
      end
      if (ctl_apply && ctl_start) begin
        pend_r[ctl_channel] <= 1'b0;
      end
      if (writing && pend_write) begin
        pend_r[ADDR_W'(ev_r.channel)] <= pend_after;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held dumps and the secondary search
  // ---------------------------------------------------------------------------
  assign park_push = (state_r == S_PARK);
  assign park_pop = take_resume;
  assign park_in = '{
          ev: ev_r,
          signs: sync_state.sign_bits,
          first: sync_state.sign_first,
          len: cfg_r.sec_len,
          base: cfg_r.sec_base
      };

  // The output register of the FIFO holds the head of the queue, so room is
  // judged from the count of both and one word of the store stays unused.
  dgn_fifo #(
      .WIDTH  ($bits(park_t)),
      .DEPTH  (PARK_SLOTS),
      .OUT_REG(1'b1)
  ) u_park (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(park_push),
      .o_wr_ready(park_store_room),
      .i_wr_data (park_in),
      .o_rd_valid(park_valid),
      .i_rd_ready(park_pop),
      .o_rd_data (park_head),
      .o_count   (park_count)
  );

  assign park_room = (park_count < ($clog2(PARK_SLOTS + 2))'(PARK_SLOTS));

  assign search_start = park_valid && !head_started_r && !search_busy && !result_valid_r;

  dgn_lock_search u_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (search_start),
      .i_signs    (park_head.signs),
      .i_first    (park_head.first),
      .i_len      (park_head.len),
      .i_base     (park_head.base),
      .o_busy     (search_busy),
      .o_done     (search_done),
      .o_unique   (search_unique),
      .o_rotation (search_rotation),
      .o_cm_req   (o_cm_req),
      .o_cm_addr  (o_cm_addr),
      .i_cm_rvalid(i_cm_rvalid),
      .i_cm_rdata (i_cm_rdata)
  );

  // ---------------------------------------------------------------------------
  // Deferred queue and per-channel counts
  // ---------------------------------------------------------------------------
  assign defer_pop = take_deferred;

  // As for the held dumps, room is judged from the count of store and head
  dgn_fifo #(
      .WIDTH  ($bits(event_t)),
      .DEPTH  (DEFER_SLOTS),
      .OUT_REG(1'b1)
  ) u_defer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(defer_push),
      .o_wr_ready(defer_store_room),
      .i_wr_data (i_ev),
      .o_rd_valid(defer_valid),
      .i_rd_ready(defer_pop),
      .o_rd_data (defer_head),
      .o_count   (defer_count)
  );

  assign defer_room = (defer_count < DEFER_LEVEL_W'(DEFER_SLOTS));

  // a push and a pop never meet in one clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      defer_cnt_r <= '0;
    end else if (defer_push) begin
      defer_cnt_r[ADDR_W'(i_ev.channel)] <= defer_cnt_r[ADDR_W'(i_ev.channel)] + 1'b1;
    end else if (defer_pop) begin
      defer_cnt_r[ADDR_W'(defer_head.channel)] <= defer_cnt_r[ADDR_W'(defer_head.channel)] - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol buffer
  // ---------------------------------------------------------------------------
  sym_st_t sym_state;
  logic    sym_emit;
  rec_t    sym_record;

  dgn_lock_sym u_sym (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (state_r == S_SYM1),
      .i_source    (source_r),
      .i_cfg       (cfg_r),
      .i_ev        (ev_r),
      .i_bit_sync  (sync_state.bit_sync),
      .i_sec_sync  (sync_state.sec_sync),
      .i_sync_valid(sync_valid),
      .i_delta     (delta),
      .i_state     (sym_r),
      .o_state     (sym_state),
      .o_emit      (sym_emit),
      .o_record    (sym_record)
  );

  // ---------------------------------------------------------------------------
  // Event classification
  // ---------------------------------------------------------------------------
  logic match_now;
  logic qualify_now;
  logic source_now;

  assign match_now = (st_rdata.session == ev_r.session);
  assign qualify_now = match_now && (ev_r.kind == EV_DUMP) && !ev_r.partial;
  assign source_now  = match_now && (cfg_rdata.sym_periods != '0) &&
                       (cfg_rdata.pair ? (ev_r.kind == EV_DATA_DUMP) : (ev_r.kind == EV_DUMP));

  // ---------------------------------------------------------------------------
  // Index correction of tick latches
  // ---------------------------------------------------------------------------
  // A latch of the block of the last dump that carried a correction, or of a
  // generation that lost a pending correction, was taken before the
  // correction reached the context.
  blk_t                    tick_block;
  logic                    fix_now;
  logic                    fix_start;
  logic                    fix_done;
  logic [1:0][  SEC_W-1:0] fix_sec_idx;
  logic [1:0][INTEG_W-1:0] fix_integ_cnt;

  assign tick_block = BLK_W'(ev_r.sidx >> $clog2(BLOCK_SAMPLES));
  assign fix_now    = match_now && (ev_r.kind == EV_TICK) &&
                      ((st_rdata.fix && st_rdata.fix_block == tick_block) ||
                       (pend_read && st_rdata.pend_gen != ev_r.gen));
  assign fix_start = (state_r == S_READ) && !resume_r && fix_now;

  dgn_lock_fix u_fix (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (fix_start),
      .i_delta    (st_rdata.pend_delta),
      .i_cfg      (cfg_r),
      .i_sec_idx  (ev_r.sec_idx),
      .i_integ_cnt(ev_r.integ_cnt),
      .o_done     (fix_done),
      .o_sec_idx  (fix_sec_idx),
      .o_integ_cnt(fix_integ_cnt)
  );

  // ---------------------------------------------------------------------------
  // Output slots
  // ---------------------------------------------------------------------------
  logic need_dump;
  logic need_tick;
  logic slots_free;

  assign need_dump = (ev_r.kind == EV_DUMP);
  assign need_tick = (ev_r.kind == EV_TICK);
  assign slots_free = !(need_dump && dump_valid_r) && !(need_tick && tick_valid_r) &&
                      !(emit_r && sym_valid_r);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (take_event || take_resume || take_deferred) begin
          state_nxt = S_READ;
        end
      end
      S_READ: begin
        if (resume_r) begin
          state_nxt = match_now ? S_RESUME : S_OUT;
        end else if (fix_now) begin
          state_nxt = S_FIX;
        end else if (!match_now || ev_r.kind == EV_TICK) begin
          state_nxt = S_OUT;
        end else if (qualify_now) begin
          state_nxt = S_SCALE;
        end else begin
          state_nxt = S_SYM1;
        end
      end
      S_SCALE:  state_nxt = S_MULT;
      S_MULT:   state_nxt = S_ADD;
      S_ADD:    state_nxt = S_FILT1;
      S_FILT1:  state_nxt = S_FILT2;
      S_FILT2:  state_nxt = S_THR1;
      S_THR1:   state_nxt = S_THR2;
      S_THR2:   state_nxt = S_LOG;
      S_LOG:    state_nxt = S_PLI1;
      S_PLI1:   state_nxt = S_PLI2;
      S_PLI2:   state_nxt = cn0_go ? S_CN0 : S_LOL;
      S_CN0:    state_nxt = cn0_done ? S_LOL : S_CN0;
      S_LOL:    state_nxt = (park && !lol) ? S_PARK : S_SYM1;
      S_PARK:   state_nxt = S_IDLE;
      S_RESUME: state_nxt = S_SYM1;
      S_SYM1:   state_nxt = S_SYM2;
      S_SYM2:   state_nxt = S_OUT;
      S_FIX:    state_nxt = fix_done ? S_OUT : S_FIX;
      default: begin
        if (slots_free) begin
          state_nxt = S_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      state_r        <= S_IDLE;
      dump_valid_r   <= 1'b0;
      tick_valid_r   <= 1'b0;
      sym_valid_r    <= 1'b0;
      searching_r    <= '0;
      lol_r          <= '0;
      lol_event_r    <= 1'b0;
      head_started_r <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      run_r       <= 1'b1;
      state_r     <= state_nxt;
      lol_event_r <= (state_r == S_LOL) && lol;

      if (state_r == S_OUT && slots_free && need_dump) begin
        dump_valid_r <= 1'b1;
      end else if (i_dump_ready) begin
        dump_valid_r <= 1'b0;
      end

      if (state_r == S_OUT && slots_free && need_tick) begin
        tick_valid_r <= 1'b1;
      end else if (i_tick_ready) begin
        tick_valid_r <= 1'b0;
      end

      if (state_r == S_OUT && slots_free && emit_r) begin
        sym_valid_r <= 1'b1;
      end else if (i_sym_ready) begin
        sym_valid_r <= 1'b0;
      end

      // held dumps and search results
      if (state_r == S_PARK) begin
        searching_r[ADDR_W'(ev_r.channel)] <= 1'b1;
      end
      if (take_resume) begin
        searching_r[ADDR_W'(park_head.ev.channel)] <= 1'b0;
      end
      if (search_start) begin
        head_started_r <= 1'b1;
      end else if (take_resume) begin
        head_started_r <= 1'b0;
      end
      if (search_done) begin
        result_valid_r <= 1'b1;
      end else if (take_resume) begin
        result_valid_r <= 1'b0;
      end

      // loss-of-lock status, kept until START
      if (ctl_apply && ctl_start) begin
        lol_r[ctl_channel] <= 1'b0;
      end
      if (state_r == S_LOL && lol) begin
        lol_r[ADDR_W'(ev_r.channel)] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------
  // request flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resume_r <= 1'b0;
      match_r  <= 1'b0;
      source_r <= 1'b0;
      emit_r   <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE: begin
          emit_r <= 1'b0;
          if (take_resume) begin
            resume_r <= 1'b1;
          end else if (take_event || take_deferred) begin
            resume_r <= 1'b0;
          end
        end

        S_READ: begin
          match_r  <= match_now;
          source_r <= source_now;
        end

        S_SYM2: begin
          emit_r <= sym_emit;
        end

        default: ;
      endcase
    end
  end

  // search result flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_found_r <= 1'b0;
      found_r        <= 1'b0;
    end else begin
      if (search_done) begin
        result_found_r <= search_unique;
      end
      if (take_resume) begin
        found_r <= result_found_r;
      end else if (take_deferred || take_event) begin
        found_r <= 1'b0;
      end
    end
  end

  // request payload and search rotation
  always_ff @(posedge i_clk) begin
    if (search_done) begin
      result_rot_r <= search_rotation;
    end

    case (state_r)
      S_IDLE: begin
        if (take_resume) begin
          ev_r  <= park_head.ev;
          rot_r <= result_rot_r;
        end else if (take_deferred) begin
          ev_r  <= defer_head;
          rot_r <= '0;
        end else if (take_event) begin
          ev_r  <= i_ev;
          rot_r <= '0;
        end
      end

      S_READ: begin
        cfg_r     <= cfg_rdata;
        session_r <= st_rdata.session;
        sym_r     <= st_rdata.sym;
      end

      // a loss of lock realigns the symbols of a synchronized signal
      S_LOL: begin
        if (lol && cfg_r.sync_mode != SYNC_NONE) begin
          sym_r.state <= SYM_WAIT;
        end
      end

      S_SYM2: begin
        sym_r    <= sym_state;
        record_r <= sym_record;
      end

      S_FIX: begin
        if (fix_done) begin
          ev_r.sec_idx   <= fix_sec_idx;
          ev_r.integ_cnt <= fix_integ_cnt;
        end
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Output payloads
  // ---------------------------------------------------------------------------
  lock_state_t lock_fields;
  lock_event_t dump_r;
  lock_event_t tick_r;
  rec_t        sym_out_r;

  always_comb begin
    lock_fields = '0;
    if (match_r) begin
      lock_fields.pair       = cfg_r.pair;
      lock_fields.pll_lock   = ind_state.pll_lock;
      lock_fields.fll_lock   = ind_state.fll_lock;
      lock_fields.bit_sync   = sync_state.bit_sync;
      lock_fields.sec_sync   = sync_state.sec_sync;
      lock_fields.cycle_slip = ind_state.cycle_slip;
      lock_fields.cn0        = ind_state.cn0;
      lock_fields.pli        = ind_state.pli;
      lock_fields.sync_delta = sync_valid ? delta : '0;
      lock_fields.sync_valid = sync_valid;
      lock_fields.lol        = ind_state.lol;
      lock_fields.lol_new    = lol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_OUT && slots_free) begin
      if (need_dump) begin
        dump_r <= '{ev: ev_r, lock: lock_fields};
      end
      if (need_tick) begin
        tick_r <= '{ev: ev_r, lock: lock_fields};
      end
      if (emit_r) begin
        sym_out_r <= record_r;
      end
    end
  end

  assign o_ev_ready    = take_event || defer_push;
  assign o_chctl_ready = take_chctl || take_store;
  assign o_dump_valid  = dump_valid_r;
  assign o_dump        = dump_r;
  assign o_tick_valid  = tick_valid_r;
  assign o_tick        = tick_r;
  assign o_sym_valid   = sym_valid_r;
  assign o_sym         = sym_out_r;
  assign o_ch_lol      = lol_r;
  assign o_lol_event   = lol_event_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic int deferred_total(input count_t [CHANNELS-1:0] counts);
    int total = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      total += int'(counts[channel]);
    end
    return total;
  endfunction

  // entries of one channel with nothing ahead of them
  function automatic logic [WAIT_SLOTS-1:0] wait_in_order(input logic [WAIT_SLOTS-1:0] valid,
                                                          input waiting_t [WAIT_SLOTS-1:0] entries,
                                                          input ch_t channel);
    logic [WAIT_SLOTS-1:0] first;
    for (int k = 0; k < WAIT_SLOTS; k++) begin
      first[k] = valid[k] && entries[k].channel == channel && entries[k].ahead == '0;
    end
    return first;
  endfunction

  a_dump_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dump_valid && !i_dump_ready |=> o_dump_valid && $stable(
      o_dump
  ));

  a_tick_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tick_valid && !i_tick_ready |=> o_tick_valid && $stable(
      o_tick
  ));

  a_sym_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_sym_valid && !i_sym_ready |=> o_sym_valid && $stable(
      o_sym
  ));

  a_event_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ev_valid |-> 32'(i_ev.channel) < CHANNELS);

  a_chctl_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_chctl_valid |-> 32'(i_chctl.channel) < CHANNELS);

  a_sync_done_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sync_done_valid |-> 32'(i_sync_done_channel) < CHANNELS);

  a_pend_write_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   writing && pend_write |-> match_r && ev_r.kind == EV_DUMP);

  a_pend_set_declared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   writing && pend_write && pend_after |-> sync_valid &&
                   (sync_state.bit_sync || sync_state.sec_sync));

  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   park_push |-> park_room && park_store_room);

  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_count == ($clog2(
      PARK_SLOTS + 2
  ))'($countones(
      searching_r
  )));

  a_resume_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_resume |-> park_valid && searching_r[ADDR_W'(park_head.ev.channel)]);

  a_search_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_done |-> !result_valid_r);

  a_park_one_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   park_push |-> !searching_r[ADDR_W'(ev_r.channel)]);

  a_defer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer_push |-> defer_store_room);

  a_defer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(defer_count) == deferred_total(
      defer_cnt_r
  ));

  a_defer_head_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   defer_valid |-> deferring[ADDR_W'(defer_head.channel)]);

  a_event_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_event |-> !blocked[ADDR_W'(i_ev.channel)] && !(|wait_ev_hit));

  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_store |-> wait_room);

  a_wait_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_wait |-> !searching_r[ADDR_W'(wait_due_entry.channel)]);

  a_wait_behind_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_deferred |-> !(|wait_head_hit));

  a_wait_one_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_wait |-> $countones(
      wait_in_order(wait_valid_r, wait_r, wait_due_entry.channel)
  ) == 1);

  a_deferred_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_deferred |-> !searching_r[ADDR_W'(defer_head.channel)]);

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_chctl, take_store, take_wait, take_resume, take_deferred, take_event, defer_push}
  ));

  a_sync_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == S_OUT && sync_valid |-> need_dump);

  a_flags_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !found_r && !result_found_r);
`endif

endmodule
