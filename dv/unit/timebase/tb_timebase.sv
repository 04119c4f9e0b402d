// =============================================================================
// tb_timebase.sv : dgn_timebase unit testbench
// =============================================================================

/* verilator lint_off UNUSEDSIGNAL */  // random payload fields are passed through unread
module tb_timebase #(
    parameter int CHANNELS = 8,
    parameter int STREAMS  = 2
);

  import dgn_pkg::*;
  import dgn_tb_pkg::*;

  localparam longint PERIOD = 524288;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  always #1.5275 clk = ~clk;

  tick_cfg_t                         tick_cfg;
  logic                              index_valid;
  sidx_t                             index;
  sidx_t                             next_index;
  logic      [               15:0]   next_num;
  logic      [               31:0]   tick_period;
  logic      [       CHANNELS-1:0]   active;
  stream_t   [       CHANNELS-1:0]   ch_stream;
  logic      [        STREAMS-1:0]   running;
  sidx_t     [        STREAMS-1:0]   start_index;
  logic      [        STREAMS-1:0][1:0] decim;
  blk_t      [        STREAMS-1:0]   wblock;
  logic                              tick_push;
  ch_t                               tick_push_channel;
  logic                              tick_valid;
  logic                              tick_ready;
  lock_event_t                       tick;
  logic                              rec_valid;
  logic                              rec_ready;
  rec_t                              rec;
  sidx_t                             marked_index;
  logic      [               15:0]   marked_num;

  dgn_timebase #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_tick_cfg          (tick_cfg),
      .i_index_valid       (index_valid),
      .i_index             (index),
      .o_next_tick_index   (next_index),
      .o_next_tick_num     (next_num),
      .o_tick_period       (tick_period),
      .i_active            (active),
      .i_ch_stream         (ch_stream),
      .i_stream_running    (running),
      .i_stream_start_index(start_index),
      .i_stream_decim      (decim),
      .i_wblock            (wblock),
      .i_tick_push         (tick_push),
      .i_tick_push_channel (tick_push_channel),
      .i_tick_valid        (tick_valid),
      .o_tick_ready        (tick_ready),
      .i_tick              (tick),
      .o_rec_valid         (rec_valid),
      .i_rec_ready         (rec_ready),
      .o_rec               (rec),
      .o_marked_index      (marked_index),
      .o_marked_num        (marked_num)
  );

  dgn_tb_watchdog #(.CYCLES(4_000_000)) u_watchdog (.i_clk(clk));

  // ---------------------------------------------------------------------------
  // Reference model of the time base section
  // ---------------------------------------------------------------------------
  typedef bit [CHANNELS-1:0] mask_t;

  // Ticks waiting for their marker, oldest first. Icarus Verilog has no
  // queue of structs, so every field has a queue of its own.
  int       wait_num[$];
  longint   wait_index[$];
  mask_t    wait_expected[$];
  mask_t    wait_missing[$];
  mask_t    wait_excluded[$];
  int       wait_records[$];
  rec_t     expect_rec[$];
  longint   model_next;
  int       model_num;
  longint   model_period;
  bit       model_stale[CHANNELS];
  bit       model_active[CHANNELS];
  bit       model_owed[CHANNELS];
  bit       model_held[CHANNELS];
  int       markers_seen;
  int       records_seen;
  int       dropped;
  int       held_stops;

  function automatic mask_t channel_mask(input int c);
    mask_t mask = '0;
    mask[c] = 1'b1;
    return mask;
  endfunction

  function automatic rec_t marker_record(input int k);
    rec_t r = '0;
    logic [127:0] missing = '0;
    logic [127:0] excluded = '0;
    missing[CHANNELS-1:0]  = wait_missing[k];
    excluded[CHANNELS-1:0] = wait_excluded[k];
    r[0][7:0]   = 8'h02;
    r[0][47:32] = 16'(wait_records[k]);
    r[0][63:48] = 16'(wait_num[k]);
    r[1]        = 64'(wait_index[k]);
    r[2]        = missing[63:0];
    r[3]        = missing[127:64];
    r[4]        = excluded[63:0];
    r[5]        = excluded[127:64];
    return r;
  endfunction

  function automatic void clear_waiting();
    wait_num.delete();
    wait_index.delete();
    wait_expected.delete();
    wait_missing.delete();
    wait_excluded.delete();
    wait_records.delete();
  endfunction

  // markers of completed ticks, oldest first, stopping at the first open one
  function automatic void flush_markers();
    while (wait_num.size() != 0 && wait_expected[0] == '0) begin
      expect_rec.push_back(marker_record(0));
      void'(wait_num.pop_front());
      void'(wait_index.pop_front());
      void'(wait_expected.pop_front());
      void'(wait_missing.pop_front());
      void'(wait_excluded.pop_front());
      void'(wait_records.pop_front());
    end
  endfunction

  function automatic void model_instant(input longint idx);
    mask_t expected;
    if (!tick_cfg.enable || idx < model_next) return;
    if (wait_num.size() == 4) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if ((wait_expected[0] & channel_mask(c)) != '0) model_held[c] = 0;
      end
      wait_missing[0]  = wait_missing[0] | wait_expected[0];
      wait_expected[0] = '0;
      flush_markers();
    end
    for (int c = 0; c < CHANNELS; c++) begin
      expected[c] = active[c] && running[int'(ch_stream[c])] &&
                    longint'(start_index[int'(ch_stream[c])]) <= model_next;
    end
    wait_num.push_back(model_num);
    wait_index.push_back(model_next);
    wait_expected.push_back(expected);
    wait_missing.push_back('0);
    wait_excluded.push_back('0);
    wait_records.push_back(0);
    model_next += model_period;
    model_num = (model_num + 1) % 65536;
    flush_markers();
  endfunction

  // oldest waiting tick that still expects channel c, or -1
  function automatic int oldest_expected(input int c);
    for (int k = 0; k < wait_num.size(); k++) begin
      if ((wait_expected[k] & channel_mask(c)) != '0) return k;
    end
    return -1;
  endfunction

  // A held channel's oldest tick goes missing if its latch lands elsewhere.
  function automatic void model_latch(input lock_event_t t);
    int c = int'(t.ev.channel);
    int kept = model_held[c] ? oldest_expected(c) : -1;
    model_owed[c] = 0;
    model_held[c] = 0;
    if (model_stale[c]) begin
      model_stale[c] = !active[c];
      dropped++;
      return;
    end
    model_record(t);
    if (kept >= 0 && kept < wait_num.size() && wait_num[kept] != int'(t.ev.tick_num)) begin
      wait_expected[kept] = wait_expected[kept] & ~channel_mask(c);
      wait_missing[kept]  = wait_missing[kept] | channel_mask(c);
    end
    flush_markers();
  endfunction

  function automatic void model_record(input lock_event_t t);
    int    c = int'(t.ev.channel);
    mask_t keep = ~channel_mask(c);
    // Icarus Verilog 13 crashes on a record declared inside the loop
    rec_t  r;
    for (int k = 0; k < wait_num.size(); k++) begin
      if (wait_num[k] == int'(t.ev.tick_num)) begin
        r = '0;
        r[0] = {t.ev.tick_num, t.lock.cn0, 1'b0, t.lock.lol, t.lock.pair, t.lock.cycle_slip, t.lock.sec_sync,
                t.lock.bit_sync, t.lock.fll_lock, t.lock.pll_lock, t.ev.session, 1'b0,
                t.ev.channel, 8'h01};
        r[1] = 64'(wait_index[k]);
        r[2] = {t.ev.carr_cycles, t.ev.carr_phase};
        r[3] = {t.ev.code_rate, t.ev.carr_rate};
        r[4] = {18'd0, t.ev.chip_idx, t.ev.code_frac};
        r[5][9:0]   = t.ev.sec_idx[0];
        r[5][25:16] = t.ev.sec_idx[1];
        r[5][36:32] = t.ev.integ_cnt[0];
        r[5][44:40] = t.ev.integ_cnt[1];
        r[5][63:48] = t.lock.pli;
        r[6] = 64'(t.ev.epoch_cnt);
        r[7] = 64'(t.ev.sidx);
        expect_rec.push_back(r);
        wait_expected[k] = wait_expected[k] & keep;
        wait_missing[k]  = wait_missing[k] & keep;
        wait_excluded[k] = wait_excluded[k] & keep;
        wait_records[k]  = wait_records[k] + 1;
        return;
      end
    end
    dropped++;
  endfunction

  // A channel whose latch is on its way stays expected at its oldest tick.
  function automatic void model_leave(input int c);
    mask_t left;
    int    kept = model_owed[c] ? oldest_expected(c) : -1;
    if (kept >= 0) begin
      model_held[c] = 1;
      held_stops++;
    end
    for (int k = 0; k < wait_num.size(); k++) begin
      left             = (k == kept) ? '0 : wait_expected[k] & channel_mask(c);
      wait_expected[k] = wait_expected[k] & ~left;
      wait_missing[k]  = wait_missing[k] | left;
    end
    flush_markers();
  endfunction

  // Enabling ticks marks every waiting tick, and the latches on their way
  // belong to the earlier sequence.
  function automatic void model_enable();
    for (int k = 0; k < wait_num.size(); k++) begin
      wait_missing[k]  = wait_missing[k] | wait_expected[k];
      wait_expected[k] = '0;
    end
    flush_markers();
    for (int c = 0; c < CHANNELS; c++) begin
      model_held[c]  = 0;
      model_stale[c] = model_owed[c] || !active[c];
    end
    model_next   = longint'(tick_cfg.phase);
    model_num    = 0;
    model_period = longint'(tick_cfg.period);
  endfunction

  function automatic void model_stream_stop(input int s);
    longint bound = longint'(start_index[s]) + (longint'(wblock[s]) << (10 + int'(decim[s])));
    mask_t  stream_channels = '0;
    mask_t  left;
    for (int c = 0; c < CHANNELS; c++) begin
      stream_channels[c] = (int'(ch_stream[c]) == s);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (model_held[c] && stream_channels[c] && oldest_expected(c) >= 0
          && wait_index[oldest_expected(c)] >= bound) begin
        model_held[c] = 0;
      end
    end
    for (int k = 0; k < wait_num.size(); k++) begin
      if (wait_index[k] >= bound) begin
        left             = wait_expected[k] & stream_channels;
        wait_expected[k] = wait_expected[k] & ~left;
        wait_missing[k]  = wait_missing[k] | left;
        wait_excluded[k] = wait_excluded[k] | left;
      end
    end
    flush_markers();
  endfunction

  // ---------------------------------------------------------------------------
  // Output scoreboard
  // ---------------------------------------------------------------------------
  int   ready_percent;
  rec_t next_rec;

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      check(expect_rec.size() != 0,
            $sformatf("record with none expected: type %0h num %0d missing %h", rec[0][7:0],
                      rec[0][63:48], rec[2]));
      if (expect_rec.size() != 0) begin
        next_rec = expect_rec.pop_front();
        check(rec == next_rec, $sformatf("record type %0h num %0d: got %h exp %h", rec[0][7:0],
                                         rec[0][63:48], rec, next_rec));
        if (rec[0][7:0] == 8'h02) markers_seen++;
        else records_seen++;
      end
    end
    rec_ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic settle();
    int limit = 0;
    repeat (4) @(posedge clk);
    while ((expect_rec.size() != 0 || rec_valid) && limit < 10000) begin
      @(posedge clk);
      limit++;
    end
    check(expect_rec.size() == 0, "every expected record written");
  endtask

  task automatic instant(input longint idx);
    @(posedge clk);
    index_valid <= 1'b1;
    index       <= sidx_t'(idx);
    @(posedge clk);
    index_valid <= 1'b0;
    index       <= sidx_t'($urandom);
    model_instant(idx);
    settle();
    check(longint'(next_index) == model_next && int'(next_num) == model_num,
          $sformatf("next tick %0d/%0d, model %0d/%0d", next_index, next_num, model_next,
                    model_num));
  endtask

  function automatic lock_event_t random_latch(input int c, input int num);
    logic [$bits(lock_event_t)-1:0] bits;
    lock_event_t t;
    for (int b = 0; b < $bits(lock_event_t); b++) bits[b] = 1'($urandom_range(1));
    t = lock_event_t'(bits);
    t.ev.kind     = EV_TICK;
    t.ev.channel  = ch_t'(c);
    t.ev.tick_num = 16'(num);
    return t;
  endfunction

  // a lane pushes a latch into the event queue
  task automatic push(input int c);
    @(posedge clk);
    tick_push         <= 1'b1;
    tick_push_channel <= ch_t'(c);
    @(posedge clk);
    tick_push <= 1'b0;
    model_owed[c] = 1;
  endtask

  // the latch reaches the time base
  task automatic land(input int c, input int num);
    lock_event_t t = random_latch(c, num);
    @(posedge clk);
    tick       <= t;
    tick_valid <= 1'b1;
    do @(posedge clk); while (!tick_ready);
    tick_valid <= 1'b0;
    model_latch(t);
    settle();
  endtask

  task automatic latch(input int c, input int num);
    push(c);
    land(c, num);
  endtask

  task automatic set_active(input int c, input bit value);
    @(posedge clk);
    active[c] <= value;
    @(posedge clk);
    if (!value && model_active[c]) model_leave(c);
    if (value && !model_owed[c]) model_stale[c] = 0;
    model_active[c] = value;
    settle();
  endtask

  task automatic stop_stream(input int s, input longint block);
    @(posedge clk);
    wblock[s] <= blk_t'(block);
    @(posedge clk);
    running[s] <= 1'b0;
    @(posedge clk);
    model_stream_stop(s);
    settle();
  endtask

  task automatic enable_ticks(input longint phase, input longint period);
    @(posedge clk);
    tick_cfg.enable <= 1'b0;
    repeat (2) @(posedge clk);
    tick_cfg.phase  <= sidx_t'(phase);
    tick_cfg.period <= 32'(period);
    @(posedge clk);
    tick_cfg.enable <= 1'b1;
    @(posedge clk);
    model_enable();
    settle();
  endtask

  function automatic longint tick_index(input int k);
    return longint'(tick_cfg.phase) + longint'(k) * model_period;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // arrival at exactly the tick index, two channels latching
  task automatic test_ticks();
    for (int c = 0; c < 2; c++) set_active(c, 1);
    for (int k = 0; k < 4; k++) begin
      instant(tick_index(k) - 1);
      check(int'(next_num) == k, "no arrival one instant early");
      instant(tick_index(k));
      check(int'(next_num) == k + 1, "arrival at the tick index");
      latch(1, k);
      latch(0, k);
      check(marked_num == 16'(k) && longint'(marked_index) == tick_index(k), "last marked tick");
    end
    // no channel active: marker at once, empty masks
    for (int c = 0; c < 2; c++) set_active(c, 0);
    instant(tick_index(4) + 5);
    check(int'(marked_num) == 4, "marker of a tick with no channels");
  endtask

  // channels of different lags: latches of a later tick come first
  task automatic test_lags();
    for (int c = 0; c < 4; c++) set_active(c, 1);
    instant(tick_index(0));
    latch(0, 0);
    instant(tick_index(1));
    latch(0, 1);
    latch(1, 1);
    latch(1, 0);
    latch(2, 0);
    instant(tick_index(2));
    latch(2, 1);
    latch(3, 1);
    check(markers_seen == 0, "marker 1 waits for tick 0");
    latch(3, 0);
    check(markers_seen == 2, "markers 0 and 1 after the slow channel");
    for (int c = 0; c < 4; c++) latch(c, 2);
    check(markers_seen == 3, "marker 2");
  endtask

  // a channel started after a tick arrived is not expected for it
  task automatic test_late_start();
    set_active(0, 1);
    instant(tick_index(0));
    set_active(1, 1);
    latch(0, 0);
    check(markers_seen == 1, "tick 0 marked without the late channel");
    instant(tick_index(1));
    latch(0, 1);
    check(markers_seen == 1, "tick 1 waits for the late channel");
    latch(1, 1);
    check(markers_seen == 2, "tick 1 marked");
  endtask

  // a stopped channel goes to the missing mask
  task automatic test_stop();
    for (int c = 0; c < 3; c++) set_active(c, 1);
    instant(tick_index(0));
    latch(0, 0);
    latch(2, 0);
    set_active(1, 0);
    check(markers_seen == 1, "marker after the channel stopped");
    instant(tick_index(1));
    latch(0, 1);
    latch(2, 1);
    check(markers_seen == 2, "stopped channel not expected later");
  endtask

  // channels that stop while their latch is on its way
  task automatic test_stop_in_flight();
    for (int c = 0; c < 4; c++) set_active(c, 1);
    instant(tick_index(0));
    push(1);
    latch(0, 0);
    set_active(1, 0);
    latch(2, 0);
    latch(3, 0);
    check(markers_seen == 0, "tick 0 waits for the latch of stopped channel 1");
    land(1, 0);
    check(records_seen == 4 && markers_seen == 1 && dropped == 0,
          "latch of stopped channel 1 written before marker 0");
    // stopped with two ticks waiting, then started again before the latch lands
    instant(tick_index(1));
    instant(tick_index(2));
    latch(0, 1);
    latch(3, 1);
    push(2);
    set_active(2, 0);
    check(markers_seen == 1, "tick 1 waits for the latch of stopped channel 2");
    set_active(2, 1);
    instant(tick_index(3));
    land(2, 1);
    check(markers_seen == 2, "marker 1 after the latch of channel 2");
    latch(0, 2);
    latch(3, 2);
    check(markers_seen == 3, "marker 2 names channel 2 missing");
    for (int c = 0; c < 4; c++) if (c != 1) latch(c, 3);
    check(markers_seen == 4 && dropped == 0, "marker 3 with restarted channel 2 latched");
  endtask

  // a disabled stream excludes its channels from ticks past its last block
  task automatic test_stream();
    ch_stream[2] = 2'd1;
    ch_stream[3] = 2'd1;
    for (int c = 0; c < 4; c++) set_active(c, 1);
    instant(tick_index(0));
    instant(tick_index(1));
    // stream 1 stops with its first incomplete block between ticks 0 and 1
    stop_stream(1, ((tick_index(0) + 16384 - longint'(start_index[1])) >> (10 + int'(decim[1]))));
    latch(2, 0);
    latch(3, 0);
    check(markers_seen == 0, "tick 0 still waits for channels 0 and 1");
    latch(0, 0);
    latch(1, 0);
    check(markers_seen == 1, "tick 0 marked with every channel latched");
    latch(0, 1);
    latch(1, 1);
    check(markers_seen == 2, "ticks 0 and 1 marked, stream 1 excluded from tick 1");
    instant(tick_index(2));
    latch(0, 2);
    latch(1, 2);
    check(markers_seen == 3, "stopped stream not expected at a later tick");
  endtask

  // a tick exactly at the first sample of the first incomplete block is
  // past the stream's last block, and one tick earlier is not
  task automatic test_stream_bound();
    longint block;
    block = longint'(1) << (10 + int'(decim[1]));
    start_index[1] = sidx_t'(tick_index(1) % block);
    ch_stream[2] = 2'd1;
    ch_stream[3] = 2'd1;
    for (int c = 0; c < 4; c++) set_active(c, 1);
    instant(tick_index(0));
    instant(tick_index(1));
    stop_stream(1, tick_index(1) / block);
    for (int c = 0; c < 4; c++) latch(c, 0);
    check(markers_seen == 1, "tick 0 before the bound marked with every channel latched");
    latch(0, 1);
    latch(1, 1);
    check(markers_seen == 2, "tick 1 at the bound marked without stream 1");
  endtask

  // a tick behind the index at enable arrives after stream 1 has started past
  // it, so the channels of stream 1 are left out of its set
  task automatic test_skipped_tick();
    ch_stream[1] = 2'd1;
    start_index[1] = sidx_t'(tick_index(1) - 8);
    for (int c = 0; c < 2; c++) set_active(c, 1);
    instant(tick_index(0));
    latch(0, 0);
    check(markers_seen == 1, "tick 0 marked without the channel of the later stream");
    instant(tick_index(1));
    latch(0, 1);
    check(markers_seen == 1, "tick 1 waits for the channel of the later stream");
    latch(1, 1);
    check(markers_seen == 2 && dropped == 0, "tick 1 marked");
  endtask

  // a period written while ticks are enabled waits for the next enable
  task automatic test_period_taken();
    longint taken = model_period;
    set_active(0, 1);
    @(posedge clk);
    tick_cfg.period <= 32'(taken + 8192);
    repeat (2) @(posedge clk);
    instant(tick_index(0));
    check(longint'(next_index) == longint'(tick_cfg.phase) + taken,
          "tick 1 one taken period after tick 0");
    check(longint'(tick_period) == taken, "period offered to the lanes is the taken one");
    latch(0, 0);
    instant(tick_index(1));
    latch(0, 1);
    enable_ticks(tick_index(2), taken + 8192);
    check(longint'(tick_period) == taken + 8192, "new period taken at the enable");
    instant(tick_index(0));
    check(longint'(next_index) == tick_index(1), "tick 1 of the new sequence");
    latch(0, 0);
    check(markers_seen == 3, "three markers");
  endtask

  // Enabling ticks again marks the waiting ticks, and a latch of the earlier
  // sequence that lands after a tick of the same number has arrived is dropped
  task automatic test_enable_again();
    for (int c = 0; c < 2; c++) set_active(c, 1);
    instant(tick_index(0));
    latch(0, 0);
    push(1);
    enable_ticks(tick_index(1), model_period);
    check(markers_seen == 1, "waiting tick marked at the enable");
    instant(tick_index(0));
    land(1, 0);
    check(dropped == 1 && records_seen == 1, "latch of the earlier sequence dropped");
    latch(1, 0);
    check(markers_seen == 1, "new tick 0 waits for channel 0");
    latch(0, 0);
    check(markers_seen == 2 && records_seen == 3, "new tick 0 marked with both latches");
  endtask

  // a fifth tick marks the oldest at once
  task automatic test_fifth();
    for (int c = 0; c < 2; c++) set_active(c, 1);
    for (int k = 0; k < 4; k++) begin
      instant(tick_index(k));
      latch(0, k);
    end
    check(markers_seen == 0, "four ticks wait for channel 1");
    instant(tick_index(4));
    check(markers_seen == 1, "fifth tick marks the oldest");
    latch(1, 0);
    check(dropped == 1, "a latch of a marked tick is dropped");
    latch(0, 4);
    for (int k = 1; k < 5; k++) latch(1, k);
    check(markers_seen == 5, "all ticks marked in order");
  endtask

  // channel 0 alone, then every channel but channel 0
  task automatic test_first_channel();
    set_active(0, 1);
    for (int k = 0; k < 2; k++) begin
      instant(tick_index(k));
      check(markers_seen == k, $sformatf("tick %0d waits for channel 0", k));
      latch(0, k);
      check(records_seen == k + 1 && markers_seen == k + 1,
            $sformatf("tick %0d: measurement of channel 0, then its marker", k));
    end
    set_active(1, 1);
    set_active(0, 0);
    instant(tick_index(2));
    latch(1, 2);
    check(markers_seen == 3, "tick 2 marked without channel 0");
    instant(tick_index(3));
    check(markers_seen == 3, "tick 3 waits for channel 1 only");
    latch(1, 3);
    check(markers_seen == 4 && records_seen == 4, "tick 3 marked without channel 0");
  endtask

  // Latches owed, as channel and tick, and latches pushed and not yet landed.
  // The queues are static because Icarus Verilog cannot run a task with a
  // queue of its own.
  int pend_channel[$];
  int pend_tick[$];
  int way_channel[$];
  int way_tick[$];

  function automatic bit on_way(input int c);
    for (int n = 0; n < way_channel.size(); n++) begin
      if (way_channel[n] == c) return 1;
    end
    return 0;
  endfunction

  // push the oldest owed latch of the channel of a random entry
  task automatic push_some();
    int pick = $urandom_range(pend_channel.size() - 1) / ($urandom_range(1) + 1);
    int c = pend_channel[pick];
    if (on_way(c)) return;
    for (int n = 0; n < pick; n++) begin
      if (pend_channel[n] == c) begin
        pick = n;
        break;
      end
    end
    push(c);
    way_channel.push_back(c);
    way_tick.push_back(pend_tick[pick]);
    pend_channel.delete(pick);
    pend_tick.delete(pick);
  endtask

  task automatic land_some();
    int pick = $urandom_range(way_channel.size() - 1);
    int c = way_channel[pick];
    int t = way_tick[pick];
    way_channel.delete(pick);
    way_tick.delete(pick);
    land(c, t);
  endtask

  // random arrivals, lags, stops and restarts, some stops with a latch on its way
  task automatic test_random(input int ticks);
    for (int c = 0; c < CHANNELS; c++) begin
      ch_stream[c] = stream_t'($urandom_range(STREAMS - 1));
      set_active(c, 1'($urandom_range(3) != 0));
    end
    for (int k = 0; k < ticks; k++) begin
      instant(tick_index(k) + 8 * $urandom_range(3));
      for (int c = 0; c < CHANNELS; c++) begin
        if (active[c] && running[int'(ch_stream[c])]) begin
          pend_channel.push_back(c);
          pend_tick.push_back(k);
        end
      end
      // push and land a random part of what is owed, landing most of it
      for (int n = $urandom_range(2 * pend_channel.size()); n > 0; n--) begin
        if (pend_channel.size() != 0 && (way_channel.size() == 0 || $urandom_range(1) == 0)) begin
          push_some();
        end else if (way_channel.size() != 0 && $urandom_range(3) != 0) begin
          land_some();
        end
      end
      // toggle a channel, half the time one with a latch on its way
      if ($urandom_range(3) == 0) begin
        int c = $urandom_range(CHANNELS - 1);
        if (way_channel.size() != 0 && $urandom_range(1) == 0) begin
          c = way_channel[$urandom_range(way_channel.size() - 1)];
        end
        set_active(c, !active[c]);
        // a stopped channel pushes no more latches, and those on their way land
        for (int n = pend_channel.size() - 1; n >= 0; n--) begin
          if (pend_channel[n] == c) begin
            pend_channel.delete(n);
            pend_tick.delete(n);
          end
        end
      end
    end
    // everything owed, then enough empty ticks to flush
    while (pend_channel.size() != 0 || way_channel.size() != 0) begin
      if (pend_channel.size() != 0) push_some();
      if (way_channel.size() != 0) land_some();
    end
    check(wait_num.size() == 0, "every tick marked");
    $display("random: %0d markers, %0d measurement records, %0d dropped latches, %0d stops with a latch on its way",
             markers_seen, records_seen, dropped, held_stops);
  endtask

  // reset with ticks waiting and a latch held across it
  task automatic test_reset();
    for (int c = 0; c < 4; c++) set_active(c, 1);
    instant(tick_index(0));
    instant(tick_index(1));
    latch(0, 0);
    check(markers_seen == 0, "two ticks waiting before reset");
    push(1);
    @(posedge clk);
    tick       <= random_latch(1, 0);
    tick_valid <= 1'b1;
    rst_n      <= 1'b0;
    ready_percent = 0;
    @(posedge clk);
    repeat (4) begin
      check(!tick_ready, "no latch accepted in reset");
      @(posedge clk);
      check(!rec_valid, "no record offered in reset");
    end
    // the event path is reset with the time base, so the latch goes too
    tick_valid <= 1'b0;
    clear_waiting();
    expect_rec.delete();
    model_next = longint'(tick_cfg.phase);
    model_num  = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      model_owed[c] = 0;
      model_held[c] = 0;
    end
    rst_n <= 1'b1;
    ready_percent = 60;
    settle();
    latch(1, 0);
    check(longint'(next_index) == longint'(tick_cfg.phase) && next_num == 0 && marked_num == 0,
          "tick sequence restarts after reset");
    for (int k = 0; k < 3; k++) begin
      instant(tick_index(k));
      for (int c = 0; c < 4; c++) latch(c, k);
    end
    check(markers_seen == 3, "three markers after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  string test_name;

  initial begin
    clk         = 1'b0;
    rst_n       = 1'b0;
    index_valid = 1'b0;
    index       = '0;
    tick_valid  = 1'b0;
    tick_push   = 1'b0;
    tick_push_channel = '0;
    tick        = random_latch(0, 0);
    active      = '0;
    running     = '1;
    model_next  = 0;
    model_num   = 0;
    dropped     = 0;
    held_stops  = 0;
    markers_seen = 0;
    records_seen = 0;
    ready_percent = 60;
    for (int c = 0; c < CHANNELS; c++) begin
      ch_stream[c]    = stream_t'(0);
      model_active[c] = 0;
      model_owed[c]   = 0;
      model_held[c]   = 0;
      model_stale[c]  = 0;
    end
    for (int s = 0; s < STREAMS; s++) begin
      start_index[s] = sidx_t'(8 * $urandom_range(1000));
      decim[s]       = 2'($urandom_range(3));
      wblock[s]      = '0;
    end
    tick_cfg.enable = 1'b0;
    tick_cfg.phase  = sidx_t'(8 * (1000 + longint'($urandom_range(1000))));
    tick_cfg.period = 32'(PERIOD + 8 * $urandom_range(100));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check(longint'(next_index) == longint'(tick_cfg.phase) && next_num == 0,
          "next tick is tick 0 while disabled");
    tick_cfg.enable = 1'b1;
    model_next = longint'(tick_cfg.phase);
    model_period = longint'(tick_cfg.period);
    repeat (2) @(posedge clk);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    // a case on a string is not supported by Icarus Verilog
    if (test_name == "ticks") test_ticks();
    else if (test_name == "lags") test_lags();
    else if (test_name == "late_start") test_late_start();
    else if (test_name == "stop") test_stop();
    else if (test_name == "stop_in_flight") test_stop_in_flight();
    else if (test_name == "stream") test_stream();
    else if (test_name == "stream_bound") test_stream_bound();
    else if (test_name == "skipped_tick") test_skipped_tick();
    else if (test_name == "fifth") test_fifth();
    else if (test_name == "period_taken") test_period_taken();
    else if (test_name == "enable_again") test_enable_again();
    else if (test_name == "random") test_random(60);
    else if (test_name == "first_channel") test_first_channel();
    else if (test_name == "reset") test_reset();
    else $fatal(1, "unknown test %s", test_name);
    settle();
    finish($sformatf("timebase_%s", test_name));
  end

endmodule
