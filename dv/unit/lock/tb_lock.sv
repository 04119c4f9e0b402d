// =============================================================================
// tb_lock.sv : dgn_lock unit testbench
// =============================================================================

/* verilator lint_off UNUSEDSIGNAL */  // random payload fields are passed through unread
module tb_lock #(
    parameter int CHANNELS = 8
);

  import dgn_pkg::*;
  import dgn_tb_pkg::*;
  import tb_lock_model_pkg::*;

  localparam int HELD_MAX = 8;
  localparam int DEFER_MAX = 8;
  localparam longint SAMPLES_PER_MS = 4092;
  localparam real PI = 3.14159265358979;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  always #1.5275 clk = ~clk;

  logic                  ev_valid;
  logic                  ev_ready;
  event_t                ev;
  logic                  chctl_valid;
  logic                  chctl_ready;
  chctl_t                chctl;
  logic                  sync_done_valid;
  ch_t                   sync_done_channel;
  logic                  dump_valid;
  logic                  dump_ready;
  lock_event_t           dump;
  logic                  tick_valid;
  logic                  tick_ready;
  lock_event_t           tick;
  logic                  sym_valid;
  logic                  sym_ready;
  rec_t                  sym;
  logic [CHANNELS-1:0]   ch_lol;
  logic                  lol_event;
  logic                  cm_req;
  logic [CODEMEM_AW-1:0] cm_addr;
  logic                  cm_rvalid;
  logic [          63:0] cm_rdata;

  dgn_lock #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ev_valid   (ev_valid),
      .o_ev_ready   (ev_ready),
      .i_ev         (ev),
      .i_chctl_valid(chctl_valid),
      .o_chctl_ready(chctl_ready),
      .i_chctl      (chctl),
      .i_sync_done_valid  (sync_done_valid),
      .i_sync_done_channel(sync_done_channel),
      .o_dump_valid (dump_valid),
      .i_dump_ready (dump_ready),
      .o_dump       (dump),
      .o_tick_valid (tick_valid),
      .i_tick_ready (tick_ready),
      .o_tick       (tick),
      .o_sym_valid  (sym_valid),
      .i_sym_ready  (sym_ready),
      .o_sym        (sym),
      .o_ch_lol     (ch_lol),
      .o_lol_event  (lol_event),
      .o_cm_req     (cm_req),
      .o_cm_addr    (cm_addr),
      .i_cm_rvalid  (cm_rvalid),
      .i_cm_rdata   (cm_rdata)
  );

  dgn_tb_watchdog #(.CYCLES(8_000_000)) u_watchdog (.i_clk(clk));

  lock_model model;
  string     test_name;
  longint    cycle;

  longint search_clocks;
  longint search_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_dut.search_start) search_count <= search_count + 1;
    if (u_dut.search_busy) search_clocks <= search_clocks + 1;
  end

  // ---------------------------------------------------------------------------
  // Code memory aux slot: one slot every six clocks, data three clocks later
  // ---------------------------------------------------------------------------
  logic [63:0] codemem[16384];
  int          slot_phase;
  logic [ 2:0] return_pipe;
  logic [63:0] return_data[3];
  bit          taken;
  bit          cm_stall;

  always @(posedge clk) begin
    cm_rvalid <= return_pipe[2];
    cm_rdata  <= return_data[2];
    return_pipe    <= {return_pipe[1:0], 1'b0};
    return_data[2] <= return_data[1];
    return_data[1] <= return_data[0];
    if (cm_rvalid) taken = 0;
    if (rst_n && cm_req && !taken && !cm_stall && (cycle % 6) == longint'(slot_phase)) begin
      taken          = 1;
      return_pipe[0] <= 1'b1;
      return_data[0] <= codemem[cm_addr];
    end
  end

  // ---------------------------------------------------------------------------
  // Output scoreboards per channel with random backpressure
  // ---------------------------------------------------------------------------
  // Outputs of different channels may leave in another order than their
  // events came in, because a dump waiting for its search lets others pass.
  lock_event_t exp_dump[CHANNELS][$];
  lock_event_t exp_tick[CHANNELS][$];
  rec_t        exp_sym[CHANNELS][$];
  rec_t        got_sym[$];
  lock_event_t got_dump[$];
  lock_event_t got_tick[$];
  int          ready_percent;
  int          lol_pulses;
  int          held_most;

  function automatic int pending_outputs();
    int n = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      n += exp_dump[c].size() + exp_tick[c].size() + exp_sym[c].size();
    end
    return n;
  endfunction

  function automatic void clear_expected();
    for (int c = 0; c < CHANNELS; c++) begin
      exp_dump[c].delete();
      exp_tick[c].delete();
      exp_sym[c].delete();
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_ready) begin
      automatic int c = int'(dump.ev.channel);
      check(exp_dump[c].size() != 0, "dump output with none expected");
      if (exp_dump[c].size() != 0) begin
        automatic lock_event_t e = exp_dump[c].pop_front();
        check(dump == e, $sformatf("dump ch %0d sidx %0d: lock got %h exp %h",
                                   dump.ev.channel, dump.ev.sidx, dump.lock, e.lock));
      end
      got_dump.push_back(dump);
    end
    if (rst_n && tick_valid && tick_ready) begin
      automatic int c = int'(tick.ev.channel);
      check(exp_tick[c].size() != 0, "tick output with none expected");
      if (exp_tick[c].size() != 0) begin
        automatic lock_event_t e = exp_tick[c].pop_front();
        check(tick == e, $sformatf("tick ch %0d at %0d: lock got %h exp %h, indices got %h %h exp %h %h",
                                   tick.ev.channel, tick.ev.sidx, tick.lock, e.lock,
                                   tick.ev.sec_idx, tick.ev.integ_cnt, e.ev.sec_idx,
                                   e.ev.integ_cnt));
      end
      got_tick.push_back(tick);
    end
    if (rst_n && sym_valid && sym_ready) begin
      automatic int c = int'(sym[0][15:8]);
      check(exp_sym[c].size() != 0, "symbol record with none expected");
      if (exp_sym[c].size() != 0) begin
        automatic rec_t e = exp_sym[c].pop_front();
        check(sym == e, $sformatf("symbol record got %h exp %h", sym, e));
      end
      got_sym.push_back(sym);
    end
    if (rst_n && lol_event) lol_pulses <= lol_pulses + 1;
    if (rst_n && $countones(u_dut.searching_r) > held_most) held_most <= $countones(u_dut.searching_r);
    dump_ready <= ($urandom_range(99) < ready_percent);
    tick_ready <= ($urandom_range(99) < ready_percent);
    sym_ready  <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  int gap_max;

  task automatic send_chctl(input cmd_op_e op, input int channel, input int session,
                            input shadow_t shadow);
    chctl_t c;
    c.op      = op;
    c.channel = ch_t'(channel);
    c.session = session_t'(session);
    c.gen     = gen_t'($urandom);
    c.shadow  = shadow;
    @(posedge clk);
    chctl       <= c;
    chctl_valid <= 1'b1;
    do @(posedge clk); while (!chctl_ready);
    chctl_valid <= 1'b0;
    chctl       <= random_chctl();
    model.control(c);
  endtask

  lock_event_t last_out;
  lock_state_t last_lock[CHANNELS];

  task automatic send_event(input event_t e);
    repeat ($urandom_range(gap_max)) @(posedge clk);
    @(posedge clk);
    ev       <= e;
    ev_valid <= 1'b1;
    do @(posedge clk); while (!ev_ready);
    ev_valid <= 1'b0;
    expect_outputs(e);
  endtask

  function automatic void expect_outputs(input event_t e);
    bit          has_dump;
    bit          has_tick;
    bit          has_sym;
    lock_event_t out;
    rec_t        rec;
    model.step(e, has_dump, has_tick, out, has_sym, rec);
    if (has_dump) exp_dump[int'(e.channel)].push_back(out);
    if (has_tick) exp_tick[int'(e.channel)].push_back(out);
    if (has_sym) exp_sym[int'(e.channel)].push_back(rec);
    last_out = out;
    last_lock[int'(e.channel)] = out.lock;
  endfunction

  task automatic drain();
    int limit = 0;
    while ((pending_outputs() != 0 || int'(u_dut.state_r) != 0) && limit < 200000) begin
      @(posedge clk);
      limit++;
    end
    check(pending_outputs() == 0, "every expected output arrived");
  endtask

  // ---------------------------------------------------------------------------
  // Settings and event builders
  // ---------------------------------------------------------------------------
  function automatic shadow_t settings(input bit pair, input int sec_base, input int sec_len,
                                       input int threshold, input int filter, input int count,
                                       input int fshift, input int db, input int avg,
                                       input int shift, input int mode, input int bs_count,
                                       input int bs_margin, input int sym_periods);
    shadow_t s;
    for (int w = 0; w < SHADOW_WORDS; w++) s[w] = $urandom;
    s[0][2]      = pair;
    s[10][13:0]  = 14'(sec_base);
    s[10][26:16] = 11'(sec_len);
    s[28][14:0]  = 15'(threshold);
    s[28][19:16] = 4'(filter);
    s[28][23:20] = 4'(count);
    s[28][26:24] = 3'(fshift);
    s[29][15:0]  = 16'(db);
    s[29][19:16] = 4'(avg);
    s[29][28:24] = 5'(shift);
    s[30][1:0]   = 2'(mode);
    s[30][15:8]  = 8'(bs_count);
    s[30][23:16] = 8'(bs_margin);
    s[30][31:24] = 8'd0;
    s[31][4:0]   = 5'(sym_periods);
    return s;
  endfunction

  function automatic event_t random_event();
    logic [$bits(event_t)-1:0] bits;
    for (int b = 0; b < $bits(event_t); b++) bits[b] = 1'($urandom_range(1));
    return event_t'(bits);
  endfunction

  function automatic chctl_t random_chctl();
    logic [$bits(chctl_t)-1:0] bits;
    for (int b = 0; b < $bits(chctl_t); b++) bits[b] = 1'($urandom_range(1));
    return chctl_t'(bits);
  endfunction

  function automatic event_t make_event(input ev_kind_e kind, input int channel,
                                        input int session, input longint sidx,
                                        input int periods, input bit partial,
                                        input int sec0);
    event_t e;
    e         = random_event();
    e.kind    = kind;
    e.channel = ch_t'(channel);
    e.session = session_t'(session);
    e.sidx    = sidx_t'(sidx);
    e.periods = INTEG_W'(periods);
    e.partial = partial;
    e.sec_idx[0] = SEC_W'(sec0);
    return e;
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_001.0;
    real u2 = real'($urandom_range(1_000_000)) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int to_int(input real v);
    return int'($floor(v + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // Signal generator for one channel: 1 ms periods
  // ---------------------------------------------------------------------------
  /* verilator lint_off DECLFILENAME */  // the generator class belongs to this testbench only
  class signal;
    int     channel;
    int     session;
    int     gen;
    real    amplitude;
    real    sigma;
    real    phase;
    real    phase_step;
    int     sec_len;
    int     true_offset;    // true index = (local + true_offset) mod sec_len
    bit     code[];
    int     bit_periods;    // data bit length in periods, 0 for no data
    int     bit_offset;
    int     epoch;
    longint sidx;
    bit     data;
    bit     flip_each_period;
    real    last_i;
    real    last_q;

    function new(input int c, input int s);
      channel    = c;
      session    = s;
      gen        = 0;
      amplitude  = 4000.0;
      sigma      = 0.0;
      phase      = 0.0;
      phase_step = 0.0;
      sec_len    = 20;
      true_offset = 0;
      code       = new[20];
      bit_periods = 0;
      bit_offset = 0;
      epoch      = 0;
      sidx       = 1000;
      data       = 0;
      flip_each_period = 0;
    endfunction

    function int true_index(input int e);
      return (e + bit_offset) % sec_len;
    endfunction

    function int local_index(input int e);
      return (true_index(e) - true_offset + sec_len) % sec_len;
    endfunction

    // Dump closing period epoch, integration of one period
    function event_t next_dump(input ev_kind_e kind);
      event_t e;
      int     u = true_index(epoch);
      real    sign;
      real    i_value;
      real    q_value;
      if (bit_periods != 0 && ((epoch + bit_offset) % bit_periods) == 0) data = 1'($urandom_range(1));
      if (flip_each_period && u == 0) data = 1'($urandom_range(1));
      // the replica carries the secondary chip of the channel's own index
      sign    = ((code[u] ^ code[local_index(epoch)] ^ data) ? -1.0 : 1.0);
      i_value = amplitude * sign * $cos(phase) + sigma * gauss();
      q_value = amplitude * sign * $sin(phase) + sigma * gauss();
      last_i  = i_value;
      last_q  = q_value;
      sidx   += SAMPLES_PER_MS;
      e = make_event(kind, channel, session, sidx, 1, 1'b0, local_index(epoch + 1));
      e.gen = gen_t'(gen);
      e.sums[TAP_P].i = to_int(i_value);
      e.sums[TAP_P].q = to_int(q_value);
      phase += phase_step;
      epoch++;
      return e;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_pli();
    signal sg = new(1, 7);
    shadow_t sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 0);
    int locked_seen = 0;
    int unlocked_seen = 0;
    send_chctl(CMD_CONFIGURE, 1, 0, sh);
    send_chctl(CMD_START, 1, 7, sh);
    sg.sigma = 600.0;
    // locked with data bits: pli near 1
    sg.bit_periods = 20;
    for (int k = 0; k < 200; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      if (k > 100 && last_out.lock.pll_lock) locked_seen++;
    end
    check(locked_seen > 90, $sformatf("pll_lock held while locked (%0d of 99)", locked_seen));
    check($signed(last_out.lock.pli) > 14000, $sformatf("pli near one, %0d", $signed(last_out.lock.pli)));
    // rotating phase: lock lost
    sg.phase_step = 2.0 * PI * 0.05;
    for (int k = 0; k < 200; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      if (k > 100 && !last_out.lock.pll_lock) unlocked_seen++;
    end
    check(unlocked_seen > 90, $sformatf("pll_lock clear while rotating (%0d of 99)", unlocked_seen));
    check(!last_out.lock.fll_lock, "fll_lock clear at 50 Hz with f = 2");
    // phase at 60 degrees: pli negative, quadrature dominant
    sg.phase_step = 0.0;
    sg.phase = 70.0 * PI / 180.0;
    for (int k = 0; k < 100; k++) send_event(sg.next_dump(EV_DUMP));
    check($signed(last_out.lock.pli) < -6000, $sformatf("pli negative at 70 degrees, %0d",
                                                        $signed(last_out.lock.pli)));
    check(last_out.lock.fll_lock, "fll_lock set at constant phase");
    // partial dump and a foreign session pass through
    begin
      event_t e = sg.next_dump(EV_DUMP);
      e.partial = 1'b1;
      send_event(e);
      e = sg.next_dump(EV_DUMP);
      e.session = 8'd3;
      send_event(e);
      check(last_out.lock == '0, "other session gets zero lock fields");
    end
    drain();
  endtask

  task automatic test_cn0();
    real cn0_list[6] = '{25.0, 30.0, 35.0, 40.0, 45.0, 50.0};
    real worst = 0.0;
    for (int c = 0; c < 6; c++) begin
      signal sg = new(c, 20 + c);
      int avg = (c < 2) ? 10 : 8;
      int windows = 0;
      real m2 = 0.0;
      real m4 = 0.0;
      int n = 0;
      // sigma such that 2 sigma^2 = A^2 / (C/N0 * 1 ms)
      real snr = $pow(10.0, cn0_list[c] / 10.0) * 1.0e-3;
      shadow_t sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, avg, 2, 0, 0, 0, 0);
      sg.amplitude = 8000.0;
      sg.sigma = sg.amplitude / $sqrt(2.0 * snr);
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, 20 + c, sh);
      for (int k = 0; k < 2 * (1 << avg); k++) begin
        event_t e = sg.next_dump(EV_DUMP);
        real p;
        send_event(e);
        // double-precision M2M4 on the same prompts
        p = $pow(real'($signed(e.sums[TAP_P].i)), 2) + $pow(real'($signed(e.sums[TAP_P].q)), 2);
        m2 += p;
        m4 += p * p;
        n++;
        if (n == (1 << avg)) begin
          real pd = $sqrt(2.0 * (m2 / n) * (m2 / n) - m4 / n);
          real ref_db = 10.0 * $log10(pd / (m2 / n - pd) / 1.0e-3);
          real got_db = real'(last_out.lock.cn0) / 256.0;
          real err = got_db - ref_db;
          if (err < 0) err = -err;
          if (err > worst) worst = err;
          $display("cn0: true %5.1f dB-Hz, reference %7.3f, unit %7.3f, difference %6.3f dB",
                   cn0_list[c], ref_db, got_db, got_db - ref_db);
          check(err < 0.05, $sformatf("C/N0 within 0.05 dB of double precision at %0.1f dB-Hz",
                                      cn0_list[c]));
          m2 = 0.0;
          m4 = 0.0;
          n = 0;
          windows++;
        end
      end
      check(windows == 2, "two estimates");
    end
    $display("cn0: largest difference to double precision %0.4f dB", worst);
    drain();
  endtask

  task automatic test_bitsync(input int runs);
    for (int run = 0; run < runs; run++) begin
      int     c = run % CHANNELS;
      signal  sg = new(c, run);
      shadow_t sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 1, 12, 6, 20);
      int     declared = -1;
      int     symbols = 0;
      sg.bit_periods = 20;
      sg.bit_offset  = $urandom_range(19);
      sg.true_offset = $urandom_range(19);
      sg.sigma       = 1000.0;
      sg.amplitude   = 4000.0;
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, run, sh);
      got_sym.delete();
      for (int k = 0; k < 1500; k++) begin
        send_event(sg.next_dump(EV_DUMP));
        if (last_out.lock.sync_valid) begin
          check(declared < 0, "bit sync declared once");
          declared = k;
          check(int'(last_out.lock.sync_delta) == sg.true_offset,
                $sformatf("bit sync delta %0d, expected %0d", last_out.lock.sync_delta,
                          sg.true_offset));
        end
        if (k % 97 == 0) begin
          event_t t = make_event(EV_TICK, c, run, sg.sidx, 0, 0, 0);
          send_event(t);
        end
      end
      check(declared >= 0, "bit sync declared");
      drain();
      // every symbol starts at a data bit edge, and its sign is the bit's
      foreach (got_sym[k]) begin
        longint start = longint'(got_sym[k][1][47:0]);
        int e = int'((start - 1000) / SAMPLES_PER_MS);
        check(got_sym[k][3][9:0] == 20, "symbol of 20 periods");
        check(sg.true_index(e) == 0, $sformatf("symbol %0d starts at true index 0", k));
        symbols++;
      end
      check(symbols > 10, $sformatf("symbol records after bit sync (%0d)", symbols));
      $display("bitsync run %0d: edge offset %0d, declared at dump %0d, %0d symbols", run,
               sg.true_offset, declared, symbols);
    end
  endtask

  task automatic load_code(input int base, input bit code[]);
    for (int w = 0; w < (code.size() + 63) / 64; w++) begin
      logic [63:0] word = {$urandom, $urandom};
      for (int b = 0; b < 64; b++) begin
        if (w * 64 + b < code.size()) word[b] = code[w*64+b];
      end
      codemem[base+w] = word;
      model.code_word(base + w, word);
    end
  endtask

  // Secondary sync. Kind 0: random code, 1: code 00010 with data in every
  // period, 2: the same with sign errors, 3: code 01 without data, where both
  // rotations always match and sync must never be declared. The replica's
  // index is off from the true one by offset, or by a random amount for -1.
  task automatic test_secsync(input int sec_len, input int kind, input int runs,
                              input int offset = -1);
    for (int run = 0; run < runs; run++) begin
      int      c = run % CHANNELS;
      signal   sg = new(c, 100 + run);
      int      base = 100 + 20 * run;
      shadow_t sh;
      int      declared = -1;
      int      dumps = (kind == 2) ? 2000 : 400;
      sg.sec_len = sec_len;
      sg.code = new[sec_len];
      foreach (sg.code[i]) begin
        case (kind)
          0:       sg.code[i] = 1'($urandom_range(1));
          3:       sg.code[i] = (i == 1);
          default: sg.code[i] = (i == 3);
        endcase
      end
      sg.flip_each_period = (kind == 1 || kind == 2);
      sg.true_offset = (offset < 0) ? $urandom_range(sec_len - 1) : offset;
      sg.bit_offset  = $urandom_range(sec_len - 1);
      load_code(base, sg.code);
      sh = settings(0, base, sec_len, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, 100 + run, sh);
      for (int k = 0; k < dumps; k++) begin
        event_t e;
        // a clean first window with one sign error, noisy windows after it
        sg.sigma = (kind == 2 && k >= 32) ? 2100.0 : 200.0;
        e = sg.next_dump(EV_DUMP);
        if (kind == 2 && k == 5) begin
          e.sums[TAP_P].i = -e.sums[TAP_P].i;
          e.sums[TAP_P].q = -e.sums[TAP_P].q;
        end
        send_event(e);
        if (last_out.lock.sync_valid) begin
          check(declared < 0, "secondary sync declared once");
          declared = k;
          check(int'(last_out.lock.sync_delta) == sg.true_offset,
                $sformatf("secondary sync rotation %0d, expected %0d",
                          last_out.lock.sync_delta, sg.true_offset));
        end
      end
      if (kind == 3) begin
        check(declared < 0, "ambiguous code never declares sync");
      end else begin
        check(declared >= 0, "secondary sync declared");
      end
      if (kind == 2) check(declared > 31, "a window with sign errors keeps collecting");
      $display("secsync S=%0d kind %0d run %0d: rotation %0d declared at dump %0d", sec_len,
               kind, run, sg.true_offset, declared);
      drain();
    end
    $display("secsync S=%0d: %0.1f clocks per search", sec_len,
             real'(search_clocks) / real'(search_count));
  endtask

  task automatic test_slip();
    signal   sg = new(2, 9);
    shadow_t sh = settings(0, 0, 20, 13107, 1, 3, 2, 7680, 4, 0, 0, 0, 0, 0);
    send_chctl(CMD_CONFIGURE, 2, 0, sh);
    send_chctl(CMD_START, 2, 9, sh);
    sg.sigma = 100.0;
    for (int k = 0; k < 50; k++) send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.pll_lock && !last_out.lock.cycle_slip, "locked, no slip");
    send_event(make_event(EV_TICK, 2, 9, sg.sidx, 0, 0, 0));
    check(!last_out.lock.cycle_slip, "tick without slip");
    sg.phase += PI / 2.0;
    send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.cycle_slip, "quarter-cycle jump sets cycle_slip");
    for (int k = 0; k < 5; k++) send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.cycle_slip, "cycle_slip sticky");
    send_event(make_event(EV_TICK, 2, 9, sg.sidx, 0, 0, 0));
    check(last_out.lock.cycle_slip, "tick carries the slip");
    send_event(sg.next_dump(EV_DUMP));
    check(!last_out.lock.cycle_slip, "cleared after the tick");
    // exactly 45 degrees between dumps is not a slip, a little more is
    sg.sigma = 0.0;
    sg.phase = 0.0;
    for (int k = 0; k < 20; k++) send_event(sg.next_dump(EV_DUMP));
    send_event(make_event(EV_TICK, 2, 9, sg.sidx, 0, 0, 0));
    check(last_out.lock.pll_lock, "locked again");
    sg.phase = PI / 4.0;
    send_event(sg.next_dump(EV_DUMP));
    check(!last_out.lock.cycle_slip, "a jump of exactly 45 degrees is no slip");
    sg.phase = PI / 4.0 + PI / 4.0 + 0.01;
    send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.cycle_slip, "a jump past 45 degrees is a slip");
    drain();
  endtask

  // A CONFIGURE that lowers LOCK_COUNT below the lock counters of the session
  task automatic test_recount();
    signal   sg = new(4, 11);
    shadow_t sh = settings(0, 0, 20, 13107, 0, 15, 2, 7680, 4, 0, 0, 0, 0, 0);
    send_chctl(CMD_CONFIGURE, 4, 0, sh);
    send_chctl(CMD_START, 4, 11, sh);
    for (int k = 0; k < 20; k++) send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.pll_lock && last_out.lock.fll_lock, "locked with LOCK_COUNT 15");

    // counters at 15, limit now 3
    sh = settings(0, 0, 20, 13107, 0, 3, 2, 7680, 4, 0, 0, 0, 0, 0);
    send_chctl(CMD_CONFIGURE, 4, 0, sh);
    send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.pll_lock, "pll_lock kept at the counter limit");
    check(last_out.lock.fll_lock, "fll_lock kept at the counter limit");

    // quadrature prompt: three dumps below threshold clear the lock
    sg.phase = PI / 2.0;
    send_event(sg.next_dump(EV_DUMP));
    send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.pll_lock, "pll_lock held one step above zero");
    send_event(sg.next_dump(EV_DUMP));
    check(!last_out.lock.pll_lock, "pll_lock cleared three dumps below threshold");
    drain();
  endtask

  // Pair mode: data dumps make symbols, pilot dumps do not
  task automatic test_pair();
    signal   sg = new(3, 40);
    shadow_t sh = settings(1, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 4);
    int      data_dumps = 0;
    send_chctl(CMD_CONFIGURE, 3, 0, sh);
    send_chctl(CMD_START, 3, 40, sh);
    got_sym.delete();
    for (int k = 0; k < 120; k++) begin
      event_t e = sg.next_dump(EV_DUMP);
      send_event(e);
      if (k % 2 == 1) begin
        event_t d = make_event(EV_DATA_DUMP, 3, 40, sg.sidx, 2, (k == 1), 0);
        send_event(d);
        data_dumps++;
      end
    end
    drain();
    check(got_sym.size() == (data_dumps - 1) / 2, $sformatf("pair symbols %0d", got_sym.size()));
  endtask

  // Random mix over all channels with interleaved ticks and restarts
  task automatic test_mix(input int events);
    signal sg[CHANNELS];
    for (int c = 0; c < CHANNELS; c++) begin
      int mode = $urandom_range(2);
      int len = (mode == 2) ? $urandom_range(1, 40) : 20;
      shadow_t sh;
      sg[c] = new(c, 60 + c);
      sg[c].sec_len = len;
      sg[c].code = new[len];
      foreach (sg[c].code[i]) sg[c].code[i] = 1'($urandom_range(1));
      sg[c].sigma = 1500.0;
      sg[c].bit_periods = (mode == 1) ? 20 : 0;
      sg[c].true_offset = $urandom_range(len - 1);
      sg[c].phase_step = 0.02 * real'(c);
      load_code(2000 + 20 * c, sg[c].code);
      sh = settings(1'($urandom_range(1)), 2000 + 20 * c, len, $urandom_range(16383),
                    $urandom_range(6), $urandom_range(15), $urandom_range(7), 7680,
                    $urandom_range(1, 4), $urandom_range(3), mode, $urandom_range(3, 10),
                    $urandom_range(3), $urandom_range(0, 20));
      sh[30][31:24] = ($urandom_range(2) == 0) ? 8'd0 : 8'($urandom_range(1, 12));
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, sg[c].session, sh);
    end
    for (int k = 0; k < events; k++) begin
      int c = $urandom_range(CHANNELS - 1);
      int pick = $urandom_range(99);
      if (pick < 70) begin
        event_t e = sg[c].next_dump(EV_DUMP);
        if ($urandom_range(9) == 0) e.periods = INTEG_W'($urandom_range(1, 4));
        if ($urandom_range(30) == 0) e.partial = 1'b1;
        send_event(e);
      end else if (pick < 85) begin
        event_t d = make_event(EV_DATA_DUMP, c, sg[c].session, sg[c].sidx,
                               $urandom_range(1, 4), 0, 0);
        send_event(d);
      end else if (pick < 97) begin
        send_event(make_event(EV_TICK, c, sg[c].session, sg[c].sidx, 0, 0, 0));
      end else if (pick < 98) begin
        shadow_t sh = settings(1'($urandom_range(1)), 2000 + 20 * c, sg[c].sec_len,
                               $urandom_range(16383), $urandom_range(6), $urandom_range(15),
                               $urandom_range(7), 7680, $urandom_range(1, 4), 3,
                               $urandom_range(2), 5, 1, $urandom_range(1, 20));
        sg[c].session = (sg[c].session + 1) % 256;
        send_chctl(CMD_CONFIGURE, c, 0, sh);
        send_chctl(CMD_START, c, sg[c].session, sh);
      end else begin
        send_chctl(($urandom_range(1) != 0) ? CMD_STOP : CMD_NCO_WRITE, c,
                   sg[c].session, '0);
        send_event(make_event(EV_TICK, c, sg[c].session ^ 1, sg[c].sidx, 0, 0, 0));
      end
    end
    drain();
  endtask

  // Reset with events queued and outputs stalled, a command held across it
  task automatic test_reset();
    chctl_t c;
    test_mix(1500);
    ready_percent = 0;
    begin
      signal sg = new(1, 60 + 1);
      send_event(sg.next_dump(EV_DUMP));
      send_event(sg.next_dump(EV_DUMP));
      @(posedge clk);
      ev       <= sg.next_dump(EV_DUMP);
      ev_valid <= 1'b1;
    end
    repeat (30) @(posedge clk);
    check(int'(u_dut.state_r) != 0 && dump_valid, "unit busy and stalled before reset");
    c        = random_chctl();
    c.op     = CMD_CONFIGURE;
    c.channel = ch_t'(5);
    c.shadow = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 20);
    rst_n       <= 1'b0;
    ev_valid    <= 1'b0;
    chctl       <= c;
    chctl_valid <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      check(!chctl_ready && !ev_ready, "no transfer accepted in reset");
    end
    clear_expected();
    model = new();
    ready_percent = 70;
    rst_n <= 1'b1;
    do @(posedge clk); while (!chctl_ready);
    chctl_valid <= 1'b0;
    model.control(c);
    check(!dump_valid && !tick_valid && !sym_valid, "outputs empty after reset");
    test_mix(1500);
  endtask

  // Four channels search 1,024-chip codes while four others run at full event
  // load. A channel's next dump follows only after its previous dump has left,
  // as the scheduler's wait for loop results makes it at the top level. Waits
  // count from the clock the dump is offered.
  longint offered_at[CHANNELS];
  bit     outstanding[CHANNELS];
  longint worst_free;
  int     free_during_search;

  // Dumps of the searching channels offered more than 64 clocks ago, not out
  function automatic int held_searches();
    int n = 0;
    for (int c = 0; c < 4; c++) begin
      if (outstanding[c] && cycle - offered_at[c] > 64) n++;
    end
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_ready) begin
      automatic int c = int'(dump.ev.channel);
      outstanding[c] <= 1'b0;
      if (test_name == "search_load" && c >= 4) begin
        if (cycle - offered_at[c] > worst_free) worst_free <= cycle - offered_at[c];
        if (held_searches() >= 2) free_during_search <= free_during_search + 1;
      end
    end
  end

  task automatic test_search_load();
    signal  sg[CHANNELS];
    int     sent[CHANNELS];
    int     declared[CHANNELS];
    int     next = 0;
    int     total = 0;
    longint start;
    gap_max = 0;
    ready_percent = 100;
    worst_free = 0;
    free_during_search = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      shadow_t sh;
      sg[c] = new(c, 90 + c);
      sent[c] = 0;
      declared[c] = -1;
      outstanding[c] = 1'b0;
      if (c < 4) begin
        sg[c].sec_len = 1024;
        sg[c].code = new[1024];
        foreach (sg[c].code[i]) sg[c].code[i] = 1'($urandom_range(1));
        sg[c].true_offset = $urandom_range(1023);
        sg[c].sigma = 300.0;
        load_code(5000 + 16 * c, sg[c].code);
        sh = settings(0, 5000 + 16 * c, 1024, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
      end else begin
        sg[c].sigma = 1500.0;
        sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 0);
      end
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, sg[c].session, sh);
    end
    start = cycle;
    while (total < 8 * 160) begin
      int c = next;
      next = (next + 1) % CHANNELS;
      if (outstanding[c] || sent[c] >= 160) begin
        @(posedge clk);
        continue;
      end
      outstanding[c] = 1'b1;
      offered_at[c] = cycle;
      send_event(sg[c].next_dump(EV_DUMP));
      if (last_out.lock.sync_valid && declared[c] < 0) begin
        declared[c] = sent[c];
        check(int'(last_out.lock.sync_delta) == sg[c].true_offset, "secondary sync rotation");
      end
      sent[c]++;
      total++;
    end
    drain();
    for (int c = 0; c < 4; c++) begin
      check(declared[c] >= 0, $sformatf("channel %0d found its secondary code phase", c));
    end
    $display("search_load: %0d events in %0d clocks, %0d searches, %0d dumps of the other channels left while two or more searching channels had a dump held, longest of their waits %0d clocks",
             total, cycle - start, model.searches, free_during_search, worst_free);
    check(free_during_search > 100, "other channels' dumps flow while several dumps wait for searches");
    check(worst_free <= 100, "no dump of another channel waits for a search");
  endtask

  // Nine channels fill their sign windows while the code memory grants no
  // slot, so no search can end. The first eight window-filling dumps fill the
  // queue of held dumps, and the ninth must then wait at the input until the
  // code memory runs again.
  task automatic test_held_full();
    localparam int FILLING = HELD_MAX + 1;
    signal  sg[FILLING];
    event_t last;
    int     waited;
    check(CHANNELS > HELD_MAX, "the build has more channels than held dumps");
    gap_max = 0;
    ready_percent = 100;
    for (int c = 0; c < FILLING; c++) begin
      shadow_t sh;
      sg[c] = new(c, 140 + c);
      foreach (sg[c].code[i]) sg[c].code[i] = 1'($urandom_range(1));
      sg[c].true_offset = $urandom_range(sg[c].sec_len - 1);
      sg[c].sigma = 200.0;
      load_code(6000 + 20 * c, sg[c].code);
      sh = settings(0, 6000 + 20 * c, sg[c].sec_len, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, sg[c].session, sh);
    end

    cm_stall = 1'b1;
    for (int k = 0; k < dgn_lock_pkg::WINDOW - 1; k++) begin
      for (int c = 0; c < FILLING; c++) send_event(sg[c].next_dump(EV_DUMP));
    end
    for (int c = 0; c < HELD_MAX; c++) send_event(sg[c].next_dump(EV_DUMP));
    repeat (50) @(posedge clk);
    check($countones(u_dut.searching_r) == HELD_MAX, "eight window-filling dumps are held");

    // ninth window-filling dump
    last = sg[HELD_MAX].next_dump(EV_DUMP);
    @(posedge clk);
    ev       <= last;
    ev_valid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!ev_ready && waited < 2000);
    check(waited >= 2000, $sformatf("ninth dump taken after %0d clocks with eight held", waited));

    cm_stall = 1'b0;
    while (!ev_ready) @(posedge clk);
    ev_valid <= 1'b0;
    expect_outputs(last);
    drain();
    for (int c = 0; c < FILLING; c++) begin
      check(last_lock[c].sec_sync, $sformatf("channel %0d found its secondary code phase", c));
    end
    $display("held_full: ninth dump waited %0d clocks, %0d dumps held at most", waited,
             held_most);
  endtask

  // Offers an event for up to limit clocks and reports whether it was taken.
  // An event not taken in time is then offered with the code memory running.
  task automatic offer_event(input event_t e, input int limit, output bit taken_in_time,
                             output int waited);
    @(posedge clk);
    ev       <= e;
    ev_valid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!ev_ready && waited < limit);
    taken_in_time = ev_ready;
    if (!taken_in_time) begin
      cm_stall = 1'b0;
      while (!ev_ready) @(posedge clk);
    end
    ev_valid <= 1'b0;
    expect_outputs(e);
  endtask

  // Channel 0 has a dump held for a search that cannot end while the code
  // memory grants no slot. Its tick and data dump are deferred, and the dumps
  // and ticks of channels 1 and 2 behind them leave meanwhile. The ninth
  // event of channel 0 finds the deferred queue full and waits at the input
  // until the search ends. Channel 0's outputs must then leave in order.
  task automatic test_defer();
    signal sg[3];
    bit    in_time;
    int    waited;
    int    passed = 0;
    gap_max = 0;
    ready_percent = 100;
    for (int c = 0; c < 3; c++) begin
      shadow_t sh;
      sg[c] = new(c, 170 + c);
      if (c == 0) begin
        sg[c].sec_len = 100;
        sg[c].code = new[100];
        foreach (sg[c].code[i]) sg[c].code[i] = 1'($urandom_range(1));
        sg[c].true_offset = 37;
        sg[c].sigma = 200.0;
        load_code(7000, sg[c].code);
        sh = settings(0, 7000, 100, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
      end else begin
        sg[c].sigma = 800.0;
        sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 0);
      end
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, sg[c].session, sh);
    end

    cm_stall = 1'b1;
    for (int k = 0; k < dgn_lock_pkg::WINDOW; k++) send_event(sg[0].next_dump(EV_DUMP));
    repeat (100) @(posedge clk);
    check(u_dut.searching_r[0], "channel 0 has its window-filling dump held");

    offer_event(make_event(EV_TICK, 0, sg[0].session, sg[0].sidx, 0, 0, 0), 50, in_time, waited);
    check(in_time, $sformatf("tick of the held channel waited %0d clocks at the input", waited));
    for (int k = 0; k < 2 && in_time; k++) begin
      send_event(make_event(EV_DATA_DUMP, 0, sg[0].session, sg[0].sidx, 1, 0, 0));
    end

    // the other channels pass while the search cannot end
    for (int k = 0; k < 40 && in_time; k++) begin
      send_event(sg[1 + k % 2].next_dump(EV_DUMP));
      if (k % 8 == 0) send_event(make_event(EV_TICK, 2, sg[2].session, sg[2].sidx, 0, 0, 0));
    end
    for (int k = 0; k < 400 && in_time; k++) begin
      if (exp_dump[1].size() + exp_dump[2].size() + exp_tick[2].size() == 0) break;
      @(posedge clk);
    end
    passed = 40 - exp_dump[1].size() - exp_dump[2].size();
    check(in_time && u_dut.searching_r[0] && passed == 40,
          $sformatf("%0d of 40 dumps of other channels left while channel 0 was held", passed));

    // five more deferred events fill the queue, the ninth waits
    for (int k = 0; k < DEFER_MAX - 3 && in_time; k++) begin
      send_event(make_event(EV_TICK, 0, sg[0].session, sg[0].sidx, 0, 0, 0));
    end
    if (in_time) begin
      fork
        begin
          repeat (300) @(posedge clk);
          cm_stall = 1'b0;
        end
      join_none
      offer_event(sg[0].next_dump(EV_DUMP), 200, in_time, waited);
      check(!in_time, $sformatf("event taken after %0d clocks with the deferred queue full",
                                waited));
    end
    cm_stall = 1'b0;
    drain();
    check(!u_dut.searching_r[0], "the held dump left");
    check(last_lock[0].sec_sync, "channel 0 found its secondary code phase");
    $display("defer: %0d dumps of other channels passed the held channel", passed);
  endtask

  // A correction whose loop result is lost to an NCO write is carried again by
  // the first dump of the new generation, and not by later dumps of it
  task automatic test_regen(input int mode);
    int      c = 4;
    signal   sg = new(c, 120 + mode);
    shadow_t sh;
    int      declared = -1;
    int      delta = -1;
    int      carried = 0;
    sg.sigma = 300.0;
    sg.gen = 9;
    if (mode == 1) begin
      sg.bit_periods = 20;
      sg.bit_offset  = 7;
      sg.true_offset = 7;
      sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 1, 8, 4, 20);
    end else begin
      sg.sec_len = 25;
      sg.code = new[25];
      foreach (sg.code[i]) sg.code[i] = 1'($urandom_range(1));
      sg.true_offset = 11;
      load_code(6000, sg.code);
      sh = settings(0, 6000, 25, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 25);
    end
    send_chctl(CMD_CONFIGURE, c, 0, sh);
    send_chctl(CMD_START, c, sg.session, sh);
    for (int k = 0; k < 600 && declared < 0; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      if (last_out.lock.sync_valid) begin
        declared = k;
        delta = int'(last_out.lock.sync_delta);
      end
    end
    check(declared >= 0, "sync declared");
    // two NCO writes before the correction reached the channel
    for (int w = 0; w < 2; w++) begin
      sg.gen++;
      send_chctl(CMD_NCO_WRITE, c, sg.session, '0);
      send_event(sg.next_dump(EV_DUMP));
      check(last_out.lock.sync_valid && int'(last_out.lock.sync_delta) == delta,
            "the first dump of a new generation carries the correction again");
      if (last_out.lock.sync_valid) carried++;
    end
    send_event(sg.next_dump(EV_DUMP));
    check(!last_out.lock.sync_valid, "a dump of the pending generation carries nothing");
    for (int k = 0; k < 40; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      check(!last_out.lock.sync_valid, "no further dump of the generation carries it");
    end
    check(mode == 1 ? last_out.lock.bit_sync : last_out.lock.sec_sync, "sync still declared");
    $display("regen mode %0d: declared at dump %0d with delta %0d, carried again by %0d dumps",
             mode, declared, delta, carried);
    drain();
  endtask

  // Tick latches around a sync declaration, each sent after a dump with
  // indices in range. A latch in the block of the dump that carried the
  // correction must hold the corrected indices, and a latch of the next block
  // those of the context, which the correction reached at its dispatch. Mode
  // 1 declares bit sync in single mode, mode 2 secondary sync in pair mode,
  // where all four indices move. With regen, an NCO write loses the
  // correction, so latches of the new generation are corrected until the
  // correction is carried again.
  localparam int TICK_M = 3;
  localparam int TICK_D = 4;
  localparam int TICK_S1 = 7;

  function automatic event_t corrected_tick(input event_t e, input int delta, input int sec_len,
                                            input bit pair);
    e.sec_idx[0]   = SEC_W'((int'(e.sec_idx[0]) + delta) % sec_len);
    e.integ_cnt[0] = INTEG_W'((int'(e.integ_cnt[0]) + delta % TICK_M) % TICK_M);
    if (pair) begin
      e.sec_idx[1]   = SEC_W'((int'(e.sec_idx[1]) + delta % TICK_S1) % TICK_S1);
      e.integ_cnt[1] = INTEG_W'((int'(e.integ_cnt[1]) + delta % TICK_D) % TICK_D);
    end
    return e;
  endfunction

  int tick_fixed;
  int tick_plain;

  task automatic send_tick_checked(input signal sg, input longint sidx, input int delta,
                                   input bit fix, input bit pair);
    event_t      e = make_event(EV_TICK, sg.channel, sg.session, sidx, 0, 0, 0);
    event_t      want;
    lock_event_t out;
    e.gen          = gen_t'(sg.gen);
    e.sec_idx[0]   = SEC_W'(sg.local_index(sg.epoch));
    e.sec_idx[1]   = SEC_W'($urandom_range(TICK_S1 - 1));
    e.integ_cnt[0] = INTEG_W'($urandom_range(TICK_M - 1));
    e.integ_cnt[1] = INTEG_W'($urandom_range(TICK_D - 1));
    want = fix ? corrected_tick(e, delta, sg.sec_len, pair) : e;
    got_tick.delete();
    send_event(e);
    drain();
    check(got_tick.size() == 1, "one tick latch left");
    if (got_tick.size() != 0) begin
      out = got_tick[0];
      check(out.ev.sec_idx == want.sec_idx && out.ev.integ_cnt == want.integ_cnt,
            $sformatf("tick at %0d, %s: indices %h %h, expected %h %h", sidx,
                      fix ? "corrected" : "as latched", out.ev.sec_idx, out.ev.integ_cnt,
                      want.sec_idx, want.integ_cnt));
      check(out.ev.sidx == e.sidx && out.ev.carr_phase == e.carr_phase &&
            out.ev.epoch_cnt == e.epoch_cnt && out.ev.chip_idx == e.chip_idx,
            "the other fields of the latch are unchanged");
    end
    if (fix) tick_fixed++;
    else tick_plain++;
  endtask

  task automatic test_tick_index(input int mode, input bit regen);
    int      c = 3;
    bit      pair = (mode == 2);
    signal   sg = new(c, 140 + 2 * mode + int'(regen));
    shadow_t sh;
    int      delta = -1;
    longint  next_block;
    tick_fixed = 0;
    tick_plain = 0;
    gap_max = 2;
    ready_percent = 80;
    sg.sigma = 300.0;
    sg.gen = 3;
    if (mode == 1) begin
      sg.bit_periods = 20;
      sg.bit_offset  = 7;
      sg.true_offset = 7;
      sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 1, 8, 4, 0);
    end else begin
      sg.sec_len = 25;
      sg.code = new[25];
      foreach (sg.code[i]) sg.code[i] = 1'($urandom_range(1));
      sg.true_offset = 11;
      load_code(6100, sg.code);
      sh = settings(1, 6100, 25, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
    end
    sh[1][20:16]  = 5'(TICK_M);
    sh[1][28:24]  = 5'(TICK_D);
    sh[11][26:16] = 11'(TICK_S1);
    send_chctl(CMD_CONFIGURE, c, 0, sh);
    send_chctl(CMD_START, c, sg.session, sh);

    // latches before sync are never corrected
    for (int k = 0; k < 600 && delta < 0; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      if (last_out.lock.sync_valid) begin
        delta = int'(last_out.lock.sync_delta);
      end else if (k % 16 == 0) begin
        send_tick_checked(sg, sg.sidx, 0, 0, pair);
      end
    end
    check(delta >= 0, "sync declared");
    if (delta < 0) return;

    // the declaring dump's block, then the next block
    check((sg.sidx - 1) >> 10 == sg.sidx >> 10, "the dump and the latch share a block");
    send_tick_checked(sg, sg.sidx, delta, 1, pair);
    check(last_lock[c].bit_sync || last_lock[c].sec_sync, "the latch says sync");
    next_block = ((sg.sidx >> 10) + 1) << 10;
    if (regen) begin
      sg.gen++;
      send_chctl(CMD_NCO_WRITE, c, sg.session, '0);
      send_tick_checked(sg, next_block, delta, 1, pair);
      send_event(sg.next_dump(EV_DUMP));
      check(last_out.lock.sync_valid && int'(last_out.lock.sync_delta) == delta,
            "the first dump of the new generation carries the correction again");
      send_tick_checked(sg, sg.sidx, delta, 1, pair);
      next_block = ((sg.sidx >> 10) + 1) << 10;
    end
    send_tick_checked(sg, next_block, delta, 0, pair);
    send_tick_checked(sg, next_block + 512, delta, 0, pair);
    for (int k = 0; k < 8; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      send_tick_checked(sg, sg.sidx, delta, 0, pair);
    end
    $display("tick_index mode %0d regen %0d: delta %0d, %0d latches corrected, %0d as latched",
             mode, regen, delta, tick_fixed, tick_plain);
  endtask

  // ---------------------------------------------------------------------------
  // Reports of applied corrections
  // ---------------------------------------------------------------------------
  task automatic send_sync_done(input int channel);
    @(posedge clk);
    sync_done_valid   <= 1'b1;
    sync_done_channel <= ch_t'(channel);
    @(posedge clk);
    sync_done_valid   <= 1'b0;
    sync_done_channel <= ch_t'($urandom);
    model.sync_done(channel);
  endtask

  // Settings of the tick index tests: mode 1 bit sync in single mode, mode 2
  // secondary sync in pair mode
  function automatic shadow_t sync_settings(input signal sg, input int mode, input int base);
    shadow_t sh;
    if (mode == 1) begin
      sg.bit_periods = 20;
      sg.bit_offset  = 7;
      sg.true_offset = 7;
      sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 1, 8, 4, 0);
    end else begin
      sg.sec_len = 25;
      sg.code = new[25];
      foreach (sg.code[i]) sg.code[i] = 1'($urandom_range(1));
      sg.true_offset = 11;
      sh = settings(1, base, 25, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
    end
    sh[1][20:16]  = 5'(TICK_M);
    sh[1][28:24]  = 5'(TICK_D);
    sh[11][26:16] = 11'(TICK_S1);
    return sh;
  endfunction

  task automatic start_sync(input signal sg, input int mode, input int base);
    shadow_t sh = sync_settings(sg, mode, base);
    if (mode == 2) load_code(base, sg.code);
    sg.sigma = 300.0;
    send_chctl(CMD_CONFIGURE, sg.channel, 0, sh);
    send_chctl(CMD_START, sg.channel, sg.session, sh);
  endtask

  // Dumps until the channel declares sync, then every output drained
  task automatic declare_sync(input signal sg, output int delta);
    delta = -1;
    for (int k = 0; k < 600 && delta < 0; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      if (last_out.lock.sync_valid) delta = int'(last_out.lock.sync_delta);
    end
    check(delta >= 0, $sformatf("channel %0d declared sync", sg.channel));
    drain();
  endtask

  // Variant 0: the scheduler reports the correction applied, and an NCO
  // write follows. Variant 1: the NCO write loses it. Variant 2: as 1, with a
  // second dump of the declaring generation in the declaring dump's block.
  // Latches and dumps of the new generation must be corrected exactly when
  // the correction was lost.
  task automatic test_report(input int mode, input int variant);
    int     c = 5;
    bit     pair = (mode == 2);
    bit     lost = (variant != 0);
    signal  sg = new(c, 200 + 3 * mode + variant);
    int     delta;
    longint declared_at;
    longint next_block;
    tick_fixed = 0;
    tick_plain = 0;
    gap_max = 2;
    ready_percent = 80;
    sg.gen = 21;
    start_sync(sg, mode, 6200);
    declare_sync(sg, delta);
    if (delta < 0) return;
    declared_at = sg.sidx;

    if (variant == 2) begin
      check(((declared_at - 1) >> 10) == ((declared_at + 1) >> 10),
            "room for a second dump in the declaring dump's block");
      sg.sidx = declared_at + 1 - SAMPLES_PER_MS;
      send_event(sg.next_dump(EV_DUMP));
      check(!last_out.lock.sync_valid, "a second dump of the declaring generation carries nothing");
      send_tick_checked(sg, sg.sidx, delta, 1, pair);
    end
    if (variant == 0) begin
      send_sync_done(c);
    end

    sg.gen++;
    send_chctl(CMD_NCO_WRITE, c, sg.session, '0);
    next_block = ((sg.sidx >> 10) + 1) << 10;
    send_tick_checked(sg, next_block, delta, lost, pair);
    send_tick_checked(sg, next_block + 700, delta, lost, pair);
    send_event(sg.next_dump(EV_DUMP));
    check(last_out.lock.sync_valid == lost,
          $sformatf("the first dump of the new generation %s the correction",
                    lost ? "carries" : "does not carry"));
    if (lost) begin
      check(int'(last_out.lock.sync_delta) == delta, "carried again with the same delta");
    end
    send_tick_checked(sg, sg.sidx, delta, lost, pair);
    if (lost) begin
      send_sync_done(c);
    end

    // applied once: nothing further is corrected or carried
    next_block = ((sg.sidx >> 10) + 1) << 10;
    send_tick_checked(sg, next_block, delta, 0, pair);
    for (int k = 0; k < 4; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      check(!last_out.lock.sync_valid, "no dump carries an applied correction");
      send_tick_checked(sg, sg.sidx, delta, 0, pair);
    end
    sg.gen++;
    send_chctl(CMD_NCO_WRITE, c, sg.session, '0);
    send_tick_checked(sg, ((sg.sidx >> 10) + 1) << 10, delta, 0, pair);
    send_event(sg.next_dump(EV_DUMP));
    check(!last_out.lock.sync_valid, "an NCO write after the report brings nothing back");
    drain();
    $display("report mode %0d variant %0d: delta %0d, %0d latches corrected, %0d as latched",
             mode, variant, delta, tick_fixed, tick_plain);
  endtask

  // Two channels declare, the report names only one of them
  task automatic test_report_other(input int mode);
    signal sg[2];
    int    delta[2];
    bit    pair = (mode == 2);
    gap_max = 2;
    ready_percent = 80;
    for (int n = 0; n < 2; n++) begin
      sg[n] = new(5 + n, 220 + 2 * mode + n);
      sg[n].gen = 40 + n;
      start_sync(sg[n], mode, 6300 + 10 * n);
    end
    for (int n = 0; n < 2; n++) declare_sync(sg[n], delta[n]);
    if (delta[0] < 0 || delta[1] < 0) return;
    send_sync_done(sg[1].channel);
    for (int n = 0; n < 2; n++) begin
      sg[n].gen++;
      send_chctl(CMD_NCO_WRITE, sg[n].channel, sg[n].session, '0);
    end
    for (int n = 0; n < 2; n++) begin
      send_tick_checked(sg[n], ((sg[n].sidx >> 10) + 1) << 10, delta[n], n == 0, pair);
      send_event(sg[n].next_dump(EV_DUMP));
      check(last_out.lock.sync_valid == (n == 0),
            $sformatf("channel %0d: the new generation %s the correction", sg[n].channel,
                      n == 0 ? "carries" : "does not carry"));
    end
    drain();
    $display("report_other mode %0d: deltas %0d and %0d", mode, delta[0], delta[1]);
  endtask

  // Reports driven at many offsets around one event of the reported channel,
  // on a fresh session each time. Race kind 0 to 3 is an event whose outputs
  // do not depend on the pending state: a latch in the declaring dump's
  // block, a latch and a dump of the declaring generation in a later block,
  // and a data dump. The report must never be lost to the event's write. Race
  // kind 4 is the declaring dump itself: a report up to the clock of its
  // write leaves the new correction pending, a later one drops it.
  int     watch_channel;
  bit     watch_on;
  longint report_at;
  longint declare_write_at;
  int     seen_same;
  int     seen_between;
  int     seen_apart;

  always @(posedge clk) begin
    if (rst_n && watch_on && u_dut.writing && u_dut.pend_write && u_dut.pend_after &&
        int'(u_dut.ev_r.channel) == watch_channel) begin
      declare_write_at <= cycle;
    end
    if (rst_n && watch_on && sync_done_valid && int'(sync_done_channel) == watch_channel) begin
      report_at <= cycle;
      if (u_dut.writing && int'(u_dut.ev_r.channel) == watch_channel) begin
        seen_same <= seen_same + 1;
      end else if (int'(u_dut.state_r) != 0 && int'(u_dut.ev_r.channel) == watch_channel) begin
        seen_between <= seen_between + 1;
      end else begin
        seen_apart <= seen_apart + 1;
      end
    end
  end

  task automatic pulse_report(input int channel, input int wait_clocks);
    repeat (wait_clocks) @(posedge clk);
    sync_done_valid   <= 1'b1;
    sync_done_channel <= ch_t'(channel);
    @(posedge clk);
    sync_done_valid   <= 1'b0;
    sync_done_channel <= ch_t'($urandom);
  endtask

  task automatic test_report_race();
    int c = 6;
    int trials = 0;
    int carried_back = 0;
    int declare_clocks = 0;
    int declare_kept = 0;
    int declare_dropped = 0;
    gap_max = 0;
    ready_percent = 100;
    watch_channel = c;
    watch_on = 1;
    seen_same = 0;
    seen_between = 0;
    seen_apart = 0;
    for (int kind = 0; kind < 5; kind++) begin
      for (int offset = -3; offset <= 22; offset++) begin
        signal  sg = new(c, (230 + 26 * kind + offset) % 256);
        int     delta = -1;
        longint declared_at;
        event_t e;
        bit     pending;
        sg.gen = 60;
        declare_write_at = -1;
        start_sync(sg, 2, 6400);
        if (kind == 4) begin
          // The declaring dump races the report. The first trial measures
          // the clocks from the offer to the write, which the others sweep.
          for (int k = 0; k < 600 && delta < 0; k++) begin
            e = sg.next_dump(EV_DUMP);
            if (k >= 31) begin
              report_at = -1;
              offered_at[c] = cycle;
              fork
                pulse_report(c, (offset == -3) ? 0 : declare_clocks + offset - 12);
                send_event(e);
              join
            end else begin
              send_event(e);
            end
            if (last_out.lock.sync_valid) delta = int'(last_out.lock.sync_delta);
            drain();
          end
          check(delta >= 0, "sync declared");
          repeat (2) @(posedge clk);
          if (offset == -3) declare_clocks = int'(declare_write_at - offered_at[c]);
          pending = (report_at <= declare_write_at);
          if (pending) declare_kept++;
          else declare_dropped++;
          if (!pending) model.sync_done(c);
        end else begin
          declare_sync(sg, delta);
          declared_at = sg.sidx;
          case (kind)
            0: begin
              e = make_event(EV_TICK, c, sg.session, declared_at, 0, 0, 0);
              check((declared_at - 1) >> 10 == declared_at >> 10, "latch in the declaring block");
            end
            1: e = make_event(EV_TICK, c, sg.session, declared_at + 2048, 0, 0, 0);
            2: e = sg.next_dump(EV_DUMP);
            default: e = make_event(EV_DATA_DUMP, c, sg.session, declared_at + 2048, 1, 0, 0);
          endcase
          e.gen = gen_t'(sg.gen);
          fork
            begin
              pulse_report(c, (offset > 0) ? offset : 0);
              model.sync_done(c);
            end
            begin
              repeat ((offset < 0) ? -offset : 0) @(posedge clk);
              send_event(e);
            end
          join
          drain();
          pending = 0;
        end
        if (delta < 0) break;

        // an NCO write shows whether the correction is still pending
        check(model.pending(c) == pending, "the model agrees on the pending state");
        sg.gen++;
        send_chctl(CMD_NCO_WRITE, c, sg.session, '0);
        e = make_event(EV_TICK, c, sg.session, ((sg.sidx >> 10) + 1) << 10, 0, 0, 0);
        e.gen = gen_t'(sg.gen);
        send_event(e);
        send_event(sg.next_dump(EV_DUMP));
        check(last_out.lock.sync_valid == pending,
              $sformatf("race kind %0d offset %0d: the next generation %s the correction", kind,
                        offset, pending ? "carries" : "does not carry"));
        if (last_out.lock.sync_valid) carried_back++;
        drain();
        trials++;
      end
    end
    watch_on = 0;
    check(seen_same > 0 && seen_between > 0 && seen_apart > 0,
          "reports met the write, the span between read and write, and neither");
    check(declare_kept > 0 && declare_dropped > 0,
          "reports came both up to and after the write of a declaration");
    $display("report_race: %0d trials, reports in the clock of the write %0d, between read and write %0d, apart %0d, %0d corrections carried after a report",
             trials, seen_same, seen_between, seen_apart, carried_back);
    $display("report_race: declaration written %0d clocks after its offer, kept %0d times, dropped by a later report %0d times",
             declare_clocks, declare_kept, declare_dropped);
  endtask

  // Channel 0 has a dump held for a search that cannot end and a deferred
  // tick. STOP, CONFIGURE and START for it must be taken at once, and the new
  // session's events are deferred behind them while channel 1 passes. Three
  // more CONFIGURE and START pairs fill the eight waiting places, so the
  // next CONFIGURE waits at the input. When the search ends, the old
  // session's held dump and tick leave with the old state and every later
  // event with the state of its own session.
  task automatic offer_chctl(input cmd_op_e op, input int channel, input int session,
                             input shadow_t shadow, input int limit, output bit taken_in_time);
    chctl_t c;
    int     waited = 0;
    c.op      = op;
    c.channel = ch_t'(channel);
    c.session = session_t'(session);
    c.gen     = gen_t'($urandom);
    c.shadow  = shadow;
    @(posedge clk);
    chctl       <= c;
    chctl_valid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!chctl_ready && waited < limit);
    taken_in_time = chctl_ready;
    if (!taken_in_time) begin
      cm_stall = 1'b0;
      while (!chctl_ready) @(posedge clk);
    end
    chctl_valid <= 1'b0;
    chctl       <= random_chctl();
    model.control(c);
  endtask

  task automatic test_blocked_start();
    signal   old_sg;
    signal   new_sg;
    signal   other;
    shadow_t sh_old;
    shadow_t sh_new;
    shadow_t sh_other;
    bit      in_time;
    bit      all_in_time = 1;
    int      passed;
    int      held_out = 0;
    gap_max = 0;
    ready_percent = 100;
    old_sg = new(0, 170);
    old_sg.sec_len = 100;
    old_sg.code = new[100];
    foreach (old_sg.code[i]) old_sg.code[i] = 1'($urandom_range(1));
    old_sg.true_offset = 37;
    old_sg.sigma = 200.0;
    load_code(7000, old_sg.code);
    sh_old = settings(0, 7000, 100, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
    sh_new = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 0);
    sh_other = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 0, 0, 0, 0);
    other = new(1, 171);
    other.sigma = 800.0;
    send_chctl(CMD_CONFIGURE, 0, 0, sh_old);
    send_chctl(CMD_START, 0, old_sg.session, sh_old);
    send_chctl(CMD_CONFIGURE, 1, 0, sh_other);
    send_chctl(CMD_START, 1, other.session, sh_other);

    cm_stall = 1'b1;
    for (int k = 0; k < dgn_lock_pkg::WINDOW; k++) send_event(old_sg.next_dump(EV_DUMP));
    repeat (100) @(posedge clk);
    check(u_dut.searching_r[0], "channel 0 has its window-filling dump held");
    send_event(make_event(EV_TICK, 0, old_sg.session, old_sg.sidx, 0, 0, 0));

    // STOP, CONFIGURE and START of the blocked channel
    offer_chctl(CMD_STOP, 0, old_sg.session, sh_old, 4, in_time);
    all_in_time &= in_time;
    offer_chctl(CMD_CONFIGURE, 0, 0, sh_new, 4, in_time);
    check(in_time, "CONFIGURE of a blocked channel taken at once");
    all_in_time &= in_time;
    new_sg = new(0, 180);
    new_sg.sigma = 800.0;
    new_sg.sidx = old_sg.sidx + 20000;
    offer_chctl(CMD_START, 0, new_sg.session, sh_new, 4, in_time);
    check(in_time, "START of a blocked channel taken at once");
    all_in_time &= in_time;

    // the new session's events wait, channel 1 passes
    for (int k = 0; k < 5; k++) send_event(new_sg.next_dump(EV_DUMP));
    send_event(make_event(EV_TICK, 0, new_sg.session, new_sg.sidx, 0, 0, 0));
    for (int k = 0; k < 20; k++) send_event(other.next_dump(EV_DUMP));
    for (int k = 0; k < 400 && exp_dump[1].size() != 0; k++) @(posedge clk);
    passed = 20 - exp_dump[1].size();
    check(all_in_time && u_dut.searching_r[0] && passed == 20,
          $sformatf("%0d of 20 dumps of channel 1 left while channel 0 was held", passed));
    check(exp_dump[0].size() == 6 && exp_tick[0].size() == 2,
          "channel 0's old and new events wait for the search");

    // three more pairs fill the waiting places and the next CONFIGURE waits
    for (int n = 0; n < 3 && all_in_time; n++) begin
      offer_chctl(CMD_STOP, 0, 180 + n, sh_new, 4, in_time);
      all_in_time &= in_time;
      offer_chctl(CMD_CONFIGURE, 0, 0, sh_new, 4, in_time);
      all_in_time &= in_time;
      offer_chctl(CMD_START, 0, 181 + n, sh_new, 4, in_time);
      all_in_time &= in_time;
    end
    check(all_in_time, "eight broadcasts of the blocked channel taken at once");
    if (all_in_time) begin
      offer_chctl(CMD_STOP, 0, 183, sh_new, 4, in_time);
      check(in_time, "STOP is never held");
      offer_chctl(CMD_CONFIGURE, 0, 0, sh_new, 200, in_time);
      check(!in_time, "a ninth waiting broadcast is held at the input");
    end
    cm_stall = 1'b0;
    send_chctl(CMD_START, 0, 184, sh_new);
    new_sg.session = 184;
    for (int k = 0; k < 4; k++) send_event(new_sg.next_dump(EV_DUMP));
    send_event(make_event(EV_TICK, 0, new_sg.session, new_sg.sidx, 0, 0, 0));
    drain();

    check(!u_dut.searching_r[0], "the held dump left");
    foreach (got_dump[i]) begin
      if (got_dump[i].ev.channel == 0 && got_dump[i].ev.session == 170 &&
          got_dump[i].lock.sync_valid) begin
        held_out++;
        check(got_dump[i].lock.sec_sync, "the held dump left with the old session's sync");
      end
    end
    check(held_out == 1, "the held dump left once with its correction");
    $display("blocked_start: %0d dumps of channel 1 passed, broadcasts taken at once: %0d",
             passed, all_in_time);
  endtask

  // Loss of lock after a fade and after a frequency step, and recovery
  task automatic test_lol();
    int      c = 6;
    signal   sg = new(c, 140);
    shadow_t sh;
    int      lol_seen = 0;
    int      syncs = 0;
    int      pulses_before;
    sg.bit_periods = 20;
    sg.bit_offset  = 3;
    sg.true_offset = 3;
    sg.sigma = 600.0;
    sh = settings(0, 0, 20, 13107, 3, 4, 2, 7680, 4, 0, 1, 8, 4, 20);
    sh[30][31:24] = 8'd20;
    send_chctl(CMD_CONFIGURE, c, 0, sh);
    send_chctl(CMD_START, c, sg.session, sh);
    pulses_before = lol_pulses;
    // never locked: no loss of lock however long the noise lasts
    sg.amplitude = 0.0;
    for (int k = 0; k < 100; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      check(!last_out.lock.lol_new, "no loss of lock before phase lock");
    end
    // lock, then a fade to noise, then recovery
    for (int phase = 0; phase < 2; phase++) begin
      int at = -1;
      sg.amplitude = 4000.0;
      sg.phase_step = 0.0;
      for (int k = 0; k < 400; k++) begin
        send_event(sg.next_dump(EV_DUMP));
        if (last_out.lock.sync_valid) syncs++;
      end
      check(last_out.lock.pll_lock && last_out.lock.bit_sync, "locked with bit sync");
      if (phase == 0) sg.amplitude = 0.0;
      else sg.phase_step = 2.0 * PI * 0.2;
      for (int k = 0; k < 100; k++) begin
        send_event(sg.next_dump(EV_DUMP));
        if (last_out.lock.lol_new) begin
          check(at < 0, "loss of lock declared once");
          at = k;
          lol_seen++;
          check(!last_out.lock.pll_lock && !last_out.lock.bit_sync && !last_out.lock.sync_valid,
                "loss of lock clears phase lock and sync");
        end
      end
      check(at >= 19 && at < 60, $sformatf("loss of lock after the programmed count (%0d)", at));
      check(last_out.lock.lol, "loss of lock kept in the lock state");
      $display("lol %s: declared %0d dumps after the change",
               phase == 0 ? "fade" : "frequency step", at);
    end
    // recovery finds bit sync again
    sg.amplitude = 4000.0;
    sg.phase_step = 0.0;
    for (int k = 0; k < 400; k++) begin
      send_event(sg.next_dump(EV_DUMP));
      if (last_out.lock.sync_valid) syncs++;
    end
    check(last_out.lock.pll_lock && last_out.lock.bit_sync && last_out.lock.lol,
          "lock and bit sync found again, loss of lock still reported");
    check(syncs == 3, $sformatf("bit sync declared after every recovery (%0d)", syncs));
    drain();
    repeat (4) @(posedge clk);
    check(lol_pulses - pulses_before == lol_seen, "one loss-of-lock pulse per declaration");
    check(ch_lol[c], "channel loss-of-lock status set");
    send_chctl(CMD_START, c, sg.session + 1, sh);
    @(posedge clk);
    check(!ch_lol[c], "START clears the loss-of-lock status");
  endtask

  // Back-to-back dumps with a 1,024-chip search per 32 signs on every channel
  task automatic test_rate();
    signal  sg[CHANNELS];
    longint start;
    int     events = 0;
    real    per_event;
    gap_max = 0;
    ready_percent = 100;
    for (int c = 0; c < CHANNELS; c++) begin
      shadow_t sh;
      sg[c] = new(c, 80 + c);
      sg[c].sec_len = 1024;
      sg[c].code = new[1024];
      foreach (sg[c].code[i]) sg[c].code[i] = 1'($urandom_range(1));
      sg[c].sigma = 20000.0;
      load_code(4000 + 16 * c, sg[c].code);
      sh = settings(0, 4000 + 16 * c, 1024, 13107, 3, 4, 2, 7680, 4, 0, 2, 0, 0, 0);
      send_chctl(CMD_CONFIGURE, c, 0, sh);
      send_chctl(CMD_START, c, sg[c].session, sh);
    end
    start = cycle;
    for (int k = 0; k < 32 * 4; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        send_event(sg[c].next_dump(EV_DUMP));
        events++;
      end
    end
    drain();
    per_event = real'(cycle - start) / real'(events);
    $display("rate: %0d events in %0d clocks, %0.1f clocks per event, %0d searches", events,
             cycle - start, per_event, model.searches);
    check(per_event <= 64.0, "sustained rate of one event every 64 clocks or better");
    $display("rate: %0.1f clocks per search of 1,024 chips",
             real'(search_clocks) / real'(search_count));
  endtask

  // ---------------------------------------------------------------------------
  // Table check against the defining formulas
  // ---------------------------------------------------------------------------
  task automatic test_tables();
    for (int m = 0; m < 256; m++) begin
      check(longint'(dgn_lock_table_pkg::log_entry(8'(m))) == log_table[m],
            $sformatf("LT[%0d]", m));
      check(longint'(dgn_lock_table_pkg::exp_entry(8'(m))) == exp_table[m],
            $sformatf("ET[%0d]", m));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    model       = new();
    clk         = 1'b0;
    cycle       = 0;
    search_clocks = 0;
    search_count = 0;
    rst_n       = 1'b0;
    ev_valid    = 1'b0;
    chctl_valid = 1'b0;
    sync_done_valid = 1'b0;
    sync_done_channel = '0;
    ev          = random_event();
    chctl       = random_chctl();
    return_pipe = '0;
    taken       = 0;
    slot_phase  = $urandom_range(5);
    gap_max     = 3;
    ready_percent = 70;
    lol_pulses  = 0;
    held_most   = 0;
    cm_stall    = 1'b0;
    foreach (codemem[i]) codemem[i] = {$urandom, $urandom};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mix";
    case (test_name)
      "pli": begin
        test_tables();
        test_pli();
      end
      "cn0":     test_cn0();
      "bitsync": test_bitsync(4);
      "secsync_long": test_secsync(300, 0, 3);
      "secsync_index": begin
        test_secsync(20, 0, 2, 0);
        test_secsync(20, 0, 2, 7);
        test_secsync(20, 0, 2, 13);
        for (int e = 0; e < 5; e++) test_secsync(5, 1, 2, e);
      end
      "secsync_short": begin
        test_secsync(5, 1, 8);
        test_secsync(5, 2, 4);
        test_secsync(2, 3, 2);
      end
      "slip":    test_slip();
      "recount": test_recount();
      "symbols": test_pair();
      "mix":     test_mix(6000);
      "rate":    test_rate();
      "search_load": test_search_load();
      "regen": begin
        test_regen(1);
        test_regen(2);
      end
      "lol":     test_lol();
      "reset":   test_reset();
      "held_full": test_held_full();
      "defer":   test_defer();
      "tick_index": begin
        test_tick_index(1, 0);
        test_tick_index(1, 1);
        test_tick_index(2, 0);
        test_tick_index(2, 1);
      end
      "blocked_start": test_blocked_start();
      "report_applied": begin
        test_report(1, 0);
        test_report(2, 0);
      end
      "report_lost": begin
        test_report(1, 1);
        test_report(2, 1);
      end
      "report_block": begin
        test_report(1, 2);
        test_report(2, 2);
      end
      "report_other": begin
        test_report_other(1);
        test_report_other(2);
      end
      "report_race": test_report_race();
      default:   $fatal(1, "unknown test %s", test_name);
    endcase
    check(held_most <= HELD_MAX, $sformatf("%0d dumps held at most, the queue holds eight",
                                           held_most));
    finish($sformatf("lock_%s", test_name));
  end

endmodule
