// =============================================================================
// dgn_timebase.sv : receiver ticks, measurement and marker records
// =============================================================================

module dgn_timebase
  import dgn_pkg::*;
#(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input tick_cfg_t i_tick_cfg,

    input logic  i_index_valid,
    input sidx_t i_index,

    output sidx_t        o_next_tick_index,
    output logic  [15:0] o_next_tick_num,
    output logic  [31:0] o_tick_period,

    input logic    [CHANNELS-1:0] i_active,
    input stream_t [CHANNELS-1:0] i_ch_stream,

    input logic  [STREAMS-1:0]      i_stream_running,
    input sidx_t [STREAMS-1:0]      i_stream_start_index,
    input logic  [STREAMS-1:0][1:0] i_stream_decim,
    input blk_t  [STREAMS-1:0]      i_wblock,

    input logic i_tick_push,
    input ch_t  i_tick_push_channel,

    input  logic        i_tick_valid,
    output logic        o_tick_ready,
    input  lock_event_t i_tick,

    output logic o_rec_valid,
    input  logic i_rec_ready,
    output rec_t o_rec,

    output sidx_t        o_marked_index,
    output logic  [15:0] o_marked_num
);

  // Four ticks wait at most. A fifth entry holds a forced tick until its
  // marker leaves, so an arrival never has to wait for the record output.
  localparam int SLOTS = 5;
  localparam int WAITING = 4;
  localparam int COUNT_W = 3;
  localparam int MASK_W = 128;
  localparam int BLOCK_SHIFT = 10;

  typedef struct packed {
    logic                valid;
    logic                forced;
    logic                prior;
    logic [15:0]         num;
    sidx_t               index;
    logic [15:0]         records;
    logic [CHANNELS-1:0] expected;
    logic [CHANNELS-1:0] missing;
    logic [CHANNELS-1:0] excluded;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Tick sequence
  // ---------------------------------------------------------------------------
  sidx_t                   next_index_r;
  logic  [           15:0] next_num_r;
  logic  [           31:0] period_r;
  logic                    arrive_r;
  sidx_t                   arrive_index_r;
  logic  [           15:0] arrive_num_r;
  logic  [   CHANNELS-1:0] arrive_set_r;

  logic                    arrive;
  logic                    enabled_r;
  logic                    enable_now;
  logic  [   CHANNELS-1:0] tick_set;
  logic  [    STREAMS-1:0] sampled;
  logic  [MAX_STREAMS-1:0] sampled_wide;

  // A tick behind the index at enable can arrive after a stream has started
  // past it. That stream has no sample at the tick, so its channels are left
  // out of the set.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      sampled[s] = i_stream_running[s] && (next_index_r >= i_stream_start_index[s]);
    end
  end

  assign sampled_wide = MAX_STREAMS'(sampled);

  // The sequence restarts from TICK_PHASE whenever ticks are enabled, and
  // after reset with ticks already enabled. The period is taken at the same
  // clock, because the lanes step their next ticks by it.
  assign enable_now = i_tick_cfg.enable && !enabled_r;
  assign arrive = enabled_r && i_tick_cfg.enable && i_index_valid && (i_index >= next_index_r);

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      tick_set[c] = i_active[c] && sampled_wide[i_ch_stream[c]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_index_r <= '0;
      next_num_r   <= '0;
      period_r     <= '0;
      arrive_r     <= 1'b0;
      enabled_r    <= 1'b0;
    end else begin
      arrive_r  <= arrive;
      enabled_r <= i_tick_cfg.enable;
      if (enable_now) begin
        period_r <= i_tick_cfg.period;
      end
      if (!i_tick_cfg.enable || !enabled_r) begin
        next_index_r <= i_tick_cfg.phase;
        next_num_r   <= '0;
      end else if (arrive) begin
        next_index_r <= next_index_r + sidx_t'(period_r);
        next_num_r   <= next_num_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      arrive_index_r <= next_index_r;
      arrive_num_r   <= next_num_r;
      arrive_set_r   <= tick_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Channels leaving and streams stopping
  // ---------------------------------------------------------------------------
  logic  [CHANNELS-1:0]               active_r;
  logic  [ STREAMS-1:0]               running_r;
  logic  [ STREAMS-1:0]               stop_r;
  sidx_t [ STREAMS-1:0]               bound_r;
  logic  [CHANNELS-1:0]               leaving;
  logic  [ STREAMS-1:0][CHANNELS-1:0] stream_mask;

  assign leaving = active_r & ~i_active;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        stream_mask[s][c] = (32'(i_ch_stream[c]) == s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      running_r <= '0;
      stop_r    <= '0;
    end else begin
      active_r  <= i_active;
      running_r <= i_stream_running;
      stop_r    <= running_r & ~i_stream_running;
    end
  end

  // first incomplete block of a stopping stream, in input samples
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (running_r[s] && !i_stream_running[s]) begin
        bound_r[s] <= i_stream_start_index[s] +
                      (sidx_t'(i_wblock[s]) << (BLOCK_SHIFT + int'(i_stream_decim[s])));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latches on their way
  // ---------------------------------------------------------------------------
  logic                              push_r;
  ch_t                               push_channel_r;
  logic [CHANNELS-1:0]               owed_r;
  logic [CHANNELS-1:0]               held_r;
  logic [CHANNELS-1:0]               stale_r;
  logic [CHANNELS-1:0]               push_bit;
  logic [CHANNELS-1:0]               landing;
  logic [CHANNELS-1:0]               waiting;
  logic [CHANNELS-1:0]               holding;
  logic [CHANNELS-1:0]               freed;
  logic [CHANNELS-1:0]               lost;
  logic [CHANNELS-1:0]               forced_lost;
  logic [CHANNELS-1:0]               owed_nxt;
  logic [CHANNELS-1:0]               held_nxt;
  logic [CHANNELS-1:0]               stale_nxt;
  logic [   SLOTS-1:0][CHANNELS-1:0] oldest;
  logic [   SLOTS-1:0][CHANNELS-1:0] cut_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r         <= 1'b0;
      push_channel_r <= '0;
    end else begin
      push_r         <= i_tick_push;
      push_channel_r <= i_tick_push_channel;
    end
  end

  assign push_bit = push_r ? CHANNELS'(1) << push_channel_r : '0;

  // ---------------------------------------------------------------------------
  // Waiting ticks
  // ---------------------------------------------------------------------------
  slot_t [   SLOTS-1:0] slot_r;
  slot_t [   SLOTS-1:0] slot_upd;
  slot_t [   SLOTS-1:0] slot_nxt;
  logic  [ COUNT_W-1:0] count_r;
  logic  [ COUNT_W-1:0] count_nxt;
  logic  [ COUNT_W-1:0] count_kept;
  logic                 run_r;
  logic                 rec_valid_r;
  rec_t                 rec_r;
  sidx_t                marked_index_r;
  logic  [        15:0] marked_num_r;

  logic                 out_free;
  logic                 marker_ready;
  logic                 take_marker;
  logic                 take_latch;
  logic  [   SLOTS-1:0] hit;
  logic                 latch_record;
  logic  [CHANNELS-1:0] latch_bit;
  sidx_t                hit_index;
  logic                 overflow;
  slot_t                arriving;

  // nothing is accepted in reset or in the first clock after it
  assign out_free     = i_rst_n && run_r && (!rec_valid_r || i_rec_ready);
  assign marker_ready = slot_r[0].valid && (slot_r[0].forced || slot_r[0].expected == '0);
  assign take_marker  = out_free && marker_ready;
  assign take_latch   = i_tick_valid && out_free && !marker_ready;
  assign latch_bit    = CHANNELS'(1) << i_tick.ev.channel;

  // Tick numbers restart at every enable, so a latch can only belong to a
  // tick of the current sequence. Latches of the channels that were owing one
  // at the enable are dropped instead.
  always_comb begin
    hit       = '0;
    hit_index = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_r[k].valid && !slot_r[k].prior && slot_r[k].num == i_tick.ev.tick_num) begin
        hit[k]    = 1'b1;
        hit_index = slot_r[k].index;
      end
    end
  end

  assign latch_record = take_latch && !(|(stale_r & latch_bit)) && |(hit & ~forced_bits());
  assign landing      = take_latch ? latch_bit : '0;

  // oldest waiting tick of each channel
  always_comb begin
    logic [CHANNELS-1:0] earlier;

    earlier = '0;
    for (int k = 0; k < SLOTS; k++) begin
      oldest[k] = slot_r[k].expected & ~earlier;
      earlier   = earlier | slot_r[k].expected;
    end
    waiting = earlier;
  end

  // A channel that stops while its latch is still in the event queue or the
  // lock unit keeps its oldest waiting tick until the latch lands. Its later
  // ticks go to the missing mask at once. If the latch lands on another tick,
  // the kept tick goes to the missing mask then.
  assign holding = held_r | (leaving & owed_r & waiting);
  assign freed   = holding & landing;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      cut_mask[k] = '0;
      for (int s = 0; s < STREAMS; s++) begin
        if (stop_r[s] && slot_r[k].index >= bound_r[s]) begin
          cut_mask[k] = cut_mask[k] | stream_mask[s];
        end
      end
    end
  end

  function automatic logic [SLOTS-1:0] forced_bits();
    logic [SLOTS-1:0] bits;
    for (int k = 0; k < SLOTS; k++) begin
      bits[k] = slot_r[k].forced;
    end
    return bits;
  endfunction

  // per-entry updates: latch, leaving channels, stopped streams
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic [CHANNELS-1:0] gone;

      slot_upd[k] = slot_r[k];
      gone        = '0;

      if (latch_record && hit[k]) begin
        slot_upd[k].expected = slot_upd[k].expected & ~latch_bit;
        slot_upd[k].missing  = slot_upd[k].missing & ~latch_bit;
        slot_upd[k].excluded = slot_upd[k].excluded & ~latch_bit;
        slot_upd[k].records  = slot_upd[k].records + 1'b1;
      end

      if (!slot_r[k].forced) begin
        gone = slot_upd[k].expected & ((leaving & ~(holding & oldest[k])) | cut_mask[k] |
                                       (freed & oldest[k]));
        slot_upd[k].missing = slot_upd[k].missing | gone;
        slot_upd[k].excluded = slot_upd[k].excluded | (slot_upd[k].expected & cut_mask[k]);
        slot_upd[k].expected = slot_upd[k].expected & ~gone;
      end
    end
  end

  // arrival snapshot, less channels that leave in the same clock
  always_comb begin
    logic [CHANNELS-1:0] cut;

    cut = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (stop_r[s] && arrive_index_r >= bound_r[s]) begin
        cut = cut | stream_mask[s];
      end
    end

    arriving          = '0;
    arriving.valid    = 1'b1;
    arriving.num      = arrive_num_r;
    arriving.index    = arrive_index_r;
    arriving.expected = arrive_set_r & ~leaving & ~cut;
    arriving.missing  = arrive_set_r & (leaving | cut);
    arriving.excluded = arrive_set_r & cut;
  end

  // pop the marked head, force the waiting ticks at an enable or the oldest
  // past four, append an arrival
  always_comb begin
    slot_nxt    = slot_upd;
    count_kept  = count_r;
    overflow    = 1'b0;
    forced_lost = '0;

    if (take_marker) begin
      for (int k = 0; k < SLOTS - 1; k++) begin
        slot_nxt[k] = slot_upd[k+1];
      end
      slot_nxt[SLOTS-1] = '0;
      count_kept = count_r - 1'b1;
    end

    if (enable_now) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (slot_nxt[k].valid) begin
          forced_lost          = forced_lost | slot_nxt[k].expected;
          slot_nxt[k].missing  = slot_nxt[k].missing | slot_nxt[k].expected;
          slot_nxt[k].expected = '0;
          slot_nxt[k].forced   = 1'b1;
          slot_nxt[k].prior    = 1'b1;
        end
      end
    end

    count_nxt = count_kept;
    if (arrive_r) begin
      if (count_kept >= COUNT_W'(WAITING)) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (slot_nxt[k].valid && !slot_nxt[k].forced &&
              32'(k) + 32'(WAITING) <= 32'(count_kept)) begin
            forced_lost          = forced_lost | slot_nxt[k].expected;
            slot_nxt[k].missing  = slot_nxt[k].missing | slot_nxt[k].expected;
            slot_nxt[k].expected = '0;
            slot_nxt[k].forced   = 1'b1;
          end
        end
      end
      if (count_kept == COUNT_W'(SLOTS)) begin
        overflow = 1'b1;
      end else begin
        slot_nxt[count_kept] = arriving;
        count_nxt = count_kept + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r  <= '0;
      count_r <= '0;
    end else begin
      slot_r  <= slot_nxt;
      count_r <= count_nxt;
    end
  end

  // held channels taken out of their kept tick by a fifth arrival or a cut
  always_comb begin
    lost = forced_lost;
    for (int k = 0; k < SLOTS; k++) begin
      lost = lost | (oldest[k] & cut_mask[k]);
    end
  end

  // A channel stays stale from an enable until it is in the sets again with
  // no latch on its way, so its latches of the earlier sequence are dropped.
  assign owed_nxt  = (owed_r | push_bit) & ~landing;
  assign held_nxt  = holding & ~landing & ~lost;
  assign stale_nxt = enable_now ? '1 : stale_r & ~(i_active & ~owed_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= '0;
      held_r  <= '0;
      stale_r <= '0;
    end else begin
      owed_r  <= owed_nxt;
      held_r  <= held_nxt;
      stale_r <= stale_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  rec_t measurement;
  rec_t marker;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // the record takes only the latched state
    event_t      ev;
    lock_state_t lock;
    /* verilator lint_on UNUSEDSIGNAL */

    ev = i_tick.ev;
    lock = i_tick.lock;

    measurement = '0;
    measurement[0] = {
      ev.tick_num,
      lock.cn0,
      1'b0,
      lock.lol,
      lock.pair,
      lock.cycle_slip,
      lock.sec_sync,
      lock.bit_sync,
      lock.fll_lock,
      lock.pll_lock,
      ev.session,
      8'(ev.channel),
      REC_MEAS
    };
    measurement[1] = 64'(hit_index);
    measurement[2] = {ev.carr_cycles, ev.carr_phase};
    measurement[3] = {ev.code_rate, ev.carr_rate};
    measurement[4] = {18'd0, ev.chip_idx, ev.code_frac};
    measurement[5] = {
      lock.pli,
      3'd0,
      ev.integ_cnt[1],
      3'd0,
      ev.integ_cnt[0],
      6'd0,
      ev.sec_idx[1],
      6'd0,
      ev.sec_idx[0]
    };
    measurement[6] = {32'd0, ev.epoch_cnt};
    measurement[7] = 64'(ev.sidx);
  end

  always_comb begin
    logic [MASK_W-1:0] missing_wide;
    logic [MASK_W-1:0] excluded_wide;

    missing_wide  = MASK_W'(slot_r[0].missing);
    excluded_wide = MASK_W'(slot_r[0].excluded);

    marker    = '0;
    marker[0] = {slot_r[0].num, slot_r[0].records, 24'd0, REC_MARKER};
    marker[1] = 64'(slot_r[0].index);
    marker[2] = missing_wide[63:0];
    marker[3] = missing_wide[127:64];
    marker[4] = excluded_wide[63:0];
    marker[5] = excluded_wide[127:64];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      rec_valid_r    <= 1'b0;
      marked_index_r <= '0;
      marked_num_r   <= '0;
    end else begin
      run_r <= 1'b1;
      if (take_marker || latch_record) begin
        rec_valid_r <= 1'b1;
      end else if (i_rec_ready) begin
        rec_valid_r <= 1'b0;
      end
      if (take_marker) begin
        marked_index_r <= slot_r[0].index;
        marked_num_r   <= slot_r[0].num;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_marker) begin
      rec_r <= marker;
    end else if (latch_record) begin
      rec_r <= measurement;
    end
  end

  assign o_next_tick_index = next_index_r;
  assign o_next_tick_num   = next_num_r;
  assign o_tick_period     = period_r;
  assign o_tick_ready      = out_free && !marker_ready;
  assign o_rec_valid       = rec_valid_r;
  assign o_rec             = rec_r;
  assign o_marked_index    = marked_index_r;
  assign o_marked_num      = marked_num_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  a_set_sampled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive |-> (tick_set & ~sampled_channels()) == '0)
  else $error("dgn_timebase: a tick's set holds a channel whose stream has no sample at the tick");

  function automatic logic [CHANNELS-1:0] sampled_channels();
    logic [CHANNELS-1:0] channels;
    for (int c = 0; c < CHANNELS; c++) begin
      channels[c] = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (32'(i_ch_stream[c]) == s && i_stream_running[s] &&
            i_stream_start_index[s] <= next_index_r) begin
          channels[c] = 1'b1;
        end
      end
    end
    return channels;
  endfunction

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow)
  else $error("dgn_timebase: a tick arrived while five markers were still unwritten");

  a_latch_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tick_valid |-> i_tick.ev.kind == EV_TICK);

  a_latch_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tick_valid |-> 32'(i_tick.ev.channel) < CHANNELS);

  a_single_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit));

  a_marker_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_marker && slot_r[1].valid && slot_r[1].prior == slot_r[0].prior |->
                   slot_r[1].num == slot_r[0].num + 1'b1);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == $countones(
      valid_bits()
  ));

  function automatic logic [SLOTS-1:0] valid_bits();
    logic [SLOTS-1:0] bits;
    for (int k = 0; k < SLOTS; k++) begin
      bits[k] = slot_r[k].valid;
    end
    return bits;
  endfunction

  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   enabled_r && i_tick_cfg.enable |-> period_r >= 32'd524288);

  a_prior_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (prior_bits() & ~forced_bits()) == '0)
  else $error("dgn_timebase: a tick of an earlier sequence still waits for latches");

  function automatic logic [SLOTS-1:0] prior_bits();
    logic [SLOTS-1:0] bits;
    for (int k = 0; k < SLOTS; k++) begin
      bits[k] = slot_r[k].valid && slot_r[k].prior;
    end
    return bits;
  endfunction

  a_latch_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick_valid |-> |(owed_r & latch_bit))
  else
    $error("dgn_timebase: tick latch of channel %0d arrived without its push", i_tick.ev.channel);

  a_one_latch_on_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_r & push_bit & ~landing) == '0)
  else
    $error(
        "dgn_timebase: second tick latch of channel %0d pushed before the first landed",
        push_channel_r
    );

  a_held_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & ~owed_r) == '0);

  a_held_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & ~waiting) == '0)
  else $error("dgn_timebase: a stopped channel holds no waiting tick");

  a_held_lands_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   latch_record && |(held_r & latch_bit) |-> |(hit & oldest_bits(
      latch_bit
  )))
  else
    $error(
        "dgn_timebase: latch of stopped channel %0d landed past its kept tick", i_tick.ev.channel
    );

  function automatic logic [SLOTS-1:0] oldest_bits(input logic [CHANNELS-1:0] channel);
    logic [SLOTS-1:0] bits;
    for (int k = 0; k < SLOTS; k++) begin
      bits[k] = |(oldest[k] & channel);
    end
    return bits;
  endfunction
`endif

endmodule
