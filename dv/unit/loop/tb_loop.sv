// =============================================================================
// tb_loop.sv : dgn_loop unit testbench
// =============================================================================

/* verilator lint_off PROCASSINIT */  // counters start at zero at time 0 and then run
/* verilator lint_off UNUSEDSIGNAL */  // model outputs and random words are wider than their fields
module tb_loop
  import dgn_pkg::*;
  import dgn_tb_pkg::*;
#(
    parameter int CHANNELS = 8
);

  // ---------------------------------------------------------------------------
  // Model and signal harness
  // ---------------------------------------------------------------------------
  import "DPI-C" function void model_reset();
  import "DPI-C" function void model_chctl(
    input int op,
    input int ch,
    input int session,
    input int gen,
    input bit [1023:0] shadow
  );
  import "DPI-C" function void model_dump(
    input int kind,
    input int ch,
    input int session,
    input int gen,
    input int partial,
    input longint sidx,
    input int sec_idx0,
    input bit [383:0] sums,
    input int pll_lock,
    input int bit_sync,
    input int sec_sync,
    input int sync_valid,
    input int sync_delta,
    input int lol_new,
    output int emit,
    output int apply,
    output int carr_rate,
    output int code_rate,
    output int code_step,
    output int sec0,
    output int sec1,
    output int int0,
    output int int1,
    output int sync,
    output int half_step,
    output int flags
  );
  import "DPI-C" function int model_stage(input int ch);
  import "DPI-C" function void sig_init(
    input int seed,
    input real f_err,
    input real code_err
  );
  import "DPI-C" function int sig_carr_rate();
  import "DPI-C" function int sig_code_rate();
  import "DPI-C" function void sig_dump(output bit [383:0] sums);
  import "DPI-C" function void sig_apply(
    input int carr_rate,
    input int code_rate,
    input int code_step
  );
  import "DPI-C" function real sig_phase_err();
  import "DPI-C" function real sig_code_err();
  import "DPI-C" function real sig_freq_err();
  import "DPI-C" function real sig_cn0();
  import "DPI-C" function void sig_set_cn0(input real dbhz);
  import "DPI-C" function void sig_hold_code(input real chips);
  import "DPI-C" function void sig_set_rate(input real hz_per_s);
  import "DPI-C" function void sig_pilot(input real phase);
  import "DPI-C" function void sig_half_step();
  import "DPI-C" function real sig_phase_full();

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1.527 i_clk = ~i_clk;

  dgn_tb_watchdog #(.CYCLES(16_000_000)) u_watchdog (.i_clk(i_clk));

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         dump_valid;
  logic         dump_ready;
  lock_event_t  dump;
  logic         chctl_valid;
  logic         chctl_ready;
  chctl_t       chctl;
  logic         upd_valid;
  logic         upd_ready;
  loop_update_t upd;

  dgn_loop #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dump_valid (dump_valid),
      .o_dump_ready (dump_ready),
      .i_dump       (dump),
      .i_chctl_valid(chctl_valid),
      .o_chctl_ready(chctl_ready),
      .i_chctl      (chctl),
      .o_upd_valid  (upd_valid),
      .i_upd_ready  (upd_ready),
      .o_upd        (upd)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    loop_update_t upd;
    int           flags;
    longint       accepted;
    bit           sync_valid;
  } expect_t;

  expect_t     expected[$];
  longint      cycle = 0;
  int          results = 0;
  int          applied = 0;
  int          jumps = 0;
  int          coef_runs = 0;
  int          syncs = 0;
  int          halves = 0;
  int          steps_seen = 0;
  int          sync_applied = 0;
  int          sync_refused = 0;
  int          worst_plain = 0;
  int          worst_any = 0;
  int          ready_pct = 100;
  logic        upd_valid_q = 1'b0;
  int          latency_seen = 0;
  int          dumps_taken = 0;
  loop_update_t last_upd;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    upd_valid_q <= upd_valid && !upd_ready;
  end

  function automatic bit [383:0] pack_sums(input lock_event_t d);
    bit [383:0] s;
    for (int t = 0; t < TAPS; t++) begin
      s[64*t+:32]    = d.ev.sums[t].i;
      s[64*t+32+:32] = d.ev.sums[t].q;
    end
    return s;
  endfunction

  // Model step at the accepting edge, then result check and latency
  always @(posedge i_clk) begin
    if (i_rst_n && chctl_valid && chctl_ready) begin
      model_chctl(int'(chctl.op), int'(chctl.channel), int'(chctl.session), int'(chctl.gen),
                  chctl.shadow);
    end else if (i_rst_n && dump_valid && dump_ready) begin
      int emit, apply, cr, kr, ks, s0, s1, m0, m1, sync, half_step, flags;
      expect_t e;
      model_dump(int'(dump.ev.kind), int'(dump.ev.channel), int'(dump.ev.session),
                 int'(dump.ev.gen), int'(dump.ev.partial), longint'(dump.ev.sidx),
                 int'(dump.ev.sec_idx[0]),
                 pack_sums(dump), int'(dump.lock.pll_lock), int'(dump.lock.bit_sync),
                 int'(dump.lock.sec_sync), int'(dump.lock.sync_valid),
                 int'(dump.lock.sync_delta), int'(dump.lock.lol_new), emit, apply, cr, kr, ks,
                 s0, s1, m0, m1, sync, half_step, flags);
      dumps_taken++;
      if (emit != 0) begin
        e.upd                = '0;
        e.upd.channel        = dump.ev.channel;
        e.upd.session        = dump.ev.session;
        e.upd.gen            = dump.ev.gen;
        e.upd.apply          = apply[0];
        e.upd.carr_rate      = cr;
        e.upd.code_rate      = kr;
        e.upd.code_step      = ks;
        e.upd.sec_delta[0]   = SEC_W'(s0);
        e.upd.sec_delta[1]   = SEC_W'(s1);
        e.upd.integ_delta[0] = INTEG_W'(m0);
        e.upd.integ_delta[1] = INTEG_W'(m1);
        e.upd.sync           = sync[0];
        e.upd.half_step      = half_step[0];
        e.flags              = flags;
        e.accepted           = cycle;
        e.sync_valid         = dump.lock.sync_valid;
        expected.push_back(e);
      end
    end
    if (i_rst_n && upd_valid && !upd_valid_q) begin
      if (expected.size() != 0) begin
        int lat;
        int limit;
        lat   = int'(cycle - expected[0].accepted);
        limit = 128 + ((expected[0].flags & 1) != 0 ? 600 : 0)
                + ((expected[0].flags & 2) != 0 ? 60 : 0) + ((expected[0].flags & 4) != 0 ? 40 : 0);
        check(lat <= limit, $sformatf("latency %0d above %0d (flags %0h)", lat, limit,
                                      expected[0].flags));
        if ((expected[0].flags & 7) == 0 && lat > worst_plain) worst_plain = lat;
        if (lat > worst_any) worst_any = lat;
        latency_seen++;
      end
    end
    if (i_rst_n && upd_valid && upd_ready) begin
      check(expected.size() != 0, "loop result without an outstanding pilot dump");
      if (expected.size() != 0) begin
        check(upd == expected[0].upd,
              $sformatf("result %0d: got ch %0d apply %0d carr %h code %h step %h sec %0d/%0d int %0d/%0d sync %0d half %0d, expected apply %0d carr %h code %h step %h sec %0d/%0d int %0d/%0d sync %0d half %0d",
                        results, upd.channel, upd.apply, upd.carr_rate, upd.code_rate,
                        upd.code_step, upd.sec_delta[0], upd.sec_delta[1], upd.integ_delta[0],
                        upd.integ_delta[1], upd.sync, upd.half_step, expected[0].upd.apply,
                        expected[0].upd.carr_rate, expected[0].upd.code_rate,
                        expected[0].upd.code_step, expected[0].upd.sec_delta[0],
                        expected[0].upd.sec_delta[1], expected[0].upd.integ_delta[0],
                        expected[0].upd.integ_delta[1], expected[0].upd.sync,
                        expected[0].upd.half_step));
        // sync follows the dump's sync_valid only through an applied result
        check(upd.sync == (upd.apply && expected[0].sync_valid),
              $sformatf("result %0d: sync %0d with apply %0d and sync_valid %0d", results,
                        upd.sync, upd.apply, expected[0].sync_valid));
        if (expected[0].sync_valid && upd.apply) sync_applied++;
        if (expected[0].sync_valid && !upd.apply) sync_refused++;
        if (upd.half_step) steps_seen++;
        if (expected[0].upd.apply) applied++;
        if (expected[0].upd.code_step != '0) jumps++;
        if ((expected[0].flags & 1) != 0) coef_runs++;
        if ((expected[0].flags & 2) != 0) syncs++;
        if ((expected[0].flags & 32) != 0) halves++;
        last_upd = upd;
        void'(expected.pop_front());
      end
      results++;
    end
  end

  // Result port backpressure
  always @(posedge i_clk) begin
    upd_ready <= ($urandom_range(99) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Inputs change just after a falling edge, so the ready seen there is the one
  // that the next rising edge uses.
  task automatic send_chctl(input chctl_t c);
    @(negedge i_clk);
    chctl       = c;
    chctl_valid = 1'b1;
    #0.2;
    while (!chctl_ready) begin
      @(negedge i_clk);
      #0.2;
    end
    @(posedge i_clk);
    #0.2;
    chctl_valid = 1'b0;
    chctl       = random_chctl();
  endtask

  task automatic send_dump(input lock_event_t d);
    @(negedge i_clk);
    dump       = d;
    dump_valid = 1'b1;
    #0.2;
    while (!dump_ready) begin
      @(negedge i_clk);
      #0.2;
    end
    @(posedge i_clk);
    #0.2;
    dump_valid = 1'b0;
    dump       = random_event();
  endtask

  task automatic drain();
    int guard = 0;
    while ((expected.size() != 0 || upd_valid) && guard < 100000) begin
      @(posedge i_clk);
      guard++;
    end
    check(guard < 100000, "results drained");
  endtask

  // ---------------------------------------------------------------------------
  // Random configuration
  // ---------------------------------------------------------------------------
  session_t  ch_session [CHANNELS];
  gen_t      ch_gen     [CHANNELS];
  bit        ch_active  [CHANNELS];
  bit        ch_config  [CHANNELS];
  int        ch_s0      [CHANNELS];
  int        ch_boc     [CHANNELS];

  function automatic shadow_t random_config(input int ch);
    shadow_t sh;
    int      m;
    for (int w = 0; w < SHADOW_WORDS; w++) sh[w] = $urandom();
    m = $urandom_range(3, 1);
    ch_s0[ch] = m * $urandom_range(10, 1);
    ch_boc[ch] = $urandom_range(1);
    sh[SH_CFG0]       = {20'($urandom()), 5'($urandom_range(12, 1)), 1'($urandom()), 1'(ch_boc[ch]),
                         2'($urandom()), 1'($urandom()), 2'($urandom())};
    sh[SH_CFG1]       = {3'b0, 5'($urandom_range(6, 1)), 3'b0, 5'(m), 16'($urandom())};
    sh[SH_SPACING]    = {5'b0, 11'($urandom_range(1024, 52)), 5'b0, 11'($urandom_range(1024, 52))};
    sh[SH_C0_SEC]     = {5'b0, 11'(ch_s0[ch]), 16'($urandom())};
    sh[SH_C1_SEC]     = {5'b0, 11'($urandom_range(40, 1)), 16'($urandom())};
    sh[SH_LOOP0]      = {16'($urandom_range(12800)), 16'($urandom_range(12800))};
    sh[SH_LOOP0+1]    = {16'($urandom_range(6400)), 16'($urandom_range(6400))};
    sh[SH_LOOP0+2]    = {16'($urandom_range(1280)), 16'($urandom_range(1280))};
    if ($urandom_range(4) == 0) sh[SH_LOOP0] = '0;
    sh[SH_LOOP0+3]    = {8'($urandom()), 8'($urandom_range(3, 1)), 3'b0, 5'($urandom_range(4, 1)),
                         2'b0, 6'($urandom())};
    sh[SH_LOOP0+4]    = {8'($urandom()), 24'($urandom_range(200000, 1024))};
    sh[SH_LOOP0+6]    = {8'($urandom_range(4)), 8'($urandom_range(4)), 2'b0,
                         14'($urandom_range(10230, 1023))};
    return sh;
  endfunction

  function automatic lock_event_t random_event();
    logic [$bits(lock_event_t)+31:0] raw;
    for (int b = 0; b < $bits(lock_event_t); b += 32) raw[b+:32] = $urandom();
    return lock_event_t'(raw[$bits(lock_event_t)-1:0]);
  endfunction

  function automatic chctl_t random_chctl();
    logic [$bits(chctl_t)+31:0] raw;
    for (int b = 0; b < $bits(chctl_t); b += 32) raw[b+:32] = $urandom();
    return chctl_t'(raw[$bits(chctl_t)-1:0]);
  endfunction

  function automatic lock_event_t random_dump(input int ch);
    lock_event_t d;
    int          mag;
    d = random_event();
    d.ev.channel = ch_t'(ch);
    d.ev.kind    = ($urandom_range(9) == 0) ? EV_DATA_DUMP : EV_DUMP;
    if ($urandom_range(49) == 0) d.ev.kind = EV_TICK;
    d.ev.session = ch_session[ch];
    d.ev.gen     = ch_gen[ch];
    if ($urandom_range(19) == 0) d.ev.session = d.ev.session - 1'b1;
    if ($urandom_range(19) == 0) d.ev.gen = d.ev.gen - 1'b1;
    d.ev.partial = ($urandom_range(24) == 0);
    d.ev.sec_idx[0] = SEC_W'($urandom_range(ch_s0[ch] - 1));
    mag = $urandom_range(31, 4);
    for (int t = 0; t < TAPS; t++) begin
      d.ev.sums[t].i = 32'(signed'($urandom()) >>> (31 - mag));
      d.ev.sums[t].q = 32'(signed'($urandom()) >>> (31 - mag));
    end
    // Prompt-heavy taps let the bump-jump counter move both ways
    if ($urandom_range(2) == 0) begin
      d.ev.sums[TAP_VE].i = d.ev.sums[TAP_P].i <<< 1;
      d.ev.sums[TAP_VE].q = d.ev.sums[TAP_P].q <<< 1;
    end
    d.lock.sync_valid = ($urandom_range(7) == 0);
    d.lock.sync_delta = SEC_W'($urandom_range(1023));
    d.lock.pll_lock   = ($urandom_range(2) == 0);
    d.lock.lol_new    = ($urandom_range(39) == 0);
    return d;
  endfunction

  task automatic random_command();
    chctl_t c;
    int     ch;
    ch = $urandom_range(CHANNELS - 1);
    c  = random_chctl();
    c.channel = ch_t'(ch);
    if (!ch_active[ch]) begin
      if (!ch_config[ch] || $urandom_range(2) == 0) begin
        c.op = CMD_CONFIGURE;
        c.shadow = random_config(ch);
        ch_config[ch] = 1'b1;
      end else begin
        c.op = CMD_START;
        ch_session[ch] = ch_session[ch] + 1'b1;
        ch_gen[ch] = ch_gen[ch] + 1'b1;
        ch_active[ch] = 1'b1;
      end
    end else if ($urandom_range(3) == 0) begin
      c.op = CMD_STOP;
      ch_active[ch] = 1'b0;
    end else if ($urandom_range(2) == 0) begin
      c.op = CMD_NCO_WRITE;
      ch_gen[ch] = ch_gen[ch] + 1'b1;
    end else begin
      c.op = CMD_READBACK;
    end
    c.session = ch_session[ch];
    c.gen     = ch_gen[ch];
    send_chctl(c);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic run_random();
    int n_dumps = 6000;
    ready_pct = 60;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      ch_session[ch] = session_t'($urandom());
      ch_gen[ch]     = gen_t'($urandom());
      ch_active[ch]  = 1'b0;
      ch_config[ch]  = 1'b0;
      ch_s0[ch]      = 1;
      ch_boc[ch]     = 0;
    end
    for (int k = 0; k < n_dumps; k++) begin
      int ch;
      if ($urandom_range(5) == 0) random_command();
      ch = $urandom_range(CHANNELS - 1);
      send_dump(random_dump(ch));
      if ($urandom_range(3) == 0) repeat ($urandom_range(40)) @(posedge i_clk);
    end
    drain();
    $display("random: %0d dumps taken", dumps_taken);
    $display("random: %0d results, %0d applied, %0d coefficient runs, %0d index corrections, %0d bump-jumps",
             results, applied, coef_runs, syncs, jumps);
    $display("random: worst latency %0d clocks without coefficients, sync or jump, %0d overall",
             worst_plain, worst_any);
    check(applied > 500, "enough loop updates applied");
    check(coef_runs > 20, "coefficient calculation exercised");
    $display("random: sync_valid on %0d applied and %0d refused results", sync_applied,
             sync_refused);
    check(syncs > 50, "index corrections exercised");
    check(sync_applied > 50, "sync flag set on applied results");
    check(sync_refused > 10, "sync flag clear on dumps that were not accepted");
    check(jumps > 5, "bump-jump steps exercised");
    check(worst_plain <= 128, "sustained dump time within 128 clocks");
  endtask

  // Back-to-back dumps on every channel with the result port always ready
  task automatic run_throughput();
    longint t0;
    int     n = 0;
    ready_pct = 100;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      ch_session[ch] = session_t'(ch);
      ch_gen[ch]     = gen_t'(ch + 7);
      ch_s0[ch]      = 1;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      chctl_t c;
      c = '0;
      c.channel = ch_t'(ch);
      c.op = CMD_CONFIGURE;
      c.shadow = random_config(ch);
      c.shadow[SH_LOOP0+3][5] = 1'b0;
      send_chctl(c);
      c.op = CMD_START;
      c.session = ch_session[ch];
      c.gen = ch_gen[ch];
      send_chctl(c);
    end
    // first dumps compute coefficients, then time the steady state
    for (int ch = 0; ch < CHANNELS; ch++) begin
      lock_event_t d;
      d = random_dump(ch);
      d.ev.kind = EV_DUMP;
      d.ev.session = ch_session[ch];
      d.ev.gen = ch_gen[ch];
      d.ev.partial = 1'b0;
      d.lock.sync_valid = 1'b0;
      d.lock.lol_new = 1'b0;
      d.lock.bit_sync = 1'b0;
      d.lock.sec_sync = 1'b0;
      send_dump(d);
    end
    drain();
    t0 = cycle;
    for (int k = 0; k < 40 * CHANNELS; k++) begin
      lock_event_t d;
      int ch = k % CHANNELS;
      d = random_dump(ch);
      d.ev.kind = EV_DUMP;
      d.ev.session = ch_session[ch];
      d.ev.gen = ch_gen[ch];
      d.ev.partial = 1'b0;
      d.lock.sync_valid = 1'b0;
      d.lock.lol_new = 1'b0;
      d.lock.bit_sync = 1'b0;
      d.lock.sec_sync = 1'b0;
      d.lock.pll_lock = 1'b0;
      send_dump(d);
      n++;
    end
    drain();
    $display("throughput: %0d dumps in %0d clocks, %0.1f clocks per dump (stage changes and %0d half-cycle steps included)",
             n, cycle - t0, real'(cycle - t0) / n, halves);
    check(worst_plain <= 128, "dump time within 128 clocks");
  endtask

  task automatic run_closed();
    chctl_t      c;
    lock_event_t d;
    real         sum = 0.0;
    real         sum2 = 0.0;
    real         csum = 0.0;
    real         csum2 = 0.0;
    real         pull_phase = 0.0;
    real         pull_freq = 0.0;
    real         sigma;
    real         expect_sigma;
    real         code_sigma;
    real         bn = 10.0;
    real         t = 1e-3;
    real         cn0;
    int          n = 0;
    int          total = 1400;
    int          first = 800;
    int          stage_at_sync = -1;
    bit          trace;

    trace = $test$plusargs("trace");

    ready_pct = 100;
    sig_init(20240, 200.0, 0.15);
    cn0 = sig_cn0();

    c = '0;
    c.channel = ch_t'(3);
    c.op = CMD_CONFIGURE;
    c.shadow[SH_CFG1] = {11'b0, 5'd1, 16'd1023};
    c.shadow[SH_SPACING] = {5'b0, 11'd1024, 5'b0, 11'd512};
    c.shadow[SH_C0_SEC] = {5'b0, 11'd20, 16'd0};
    c.shadow[SH_LOOP0] = {16'd2560, 16'd3840};
    c.shadow[SH_LOOP0+1] = {16'd768, 16'd2560};
    c.shadow[SH_LOOP0+2] = {16'd256, 16'd512};
    c.shadow[SH_LOOP0+3] = {8'd0, 8'd4, 3'b0, 5'd1, 2'b0, 6'b000000};
    c.shadow[SH_LOOP0+4] = 32'd4092;
    c.shadow[SH_LOOP0+5] = 32'd2788943;
    c.shadow[SH_LOOP0+6] = {8'd100, 8'd150, 2'b0, 14'd1023};
    send_chctl(c);
    c.op = CMD_START;
    c.session = 8'd5;
    c.gen = 8'd9;
    c.shadow[SH_CARR_RATE] = sig_carr_rate();
    c.shadow[SH_CODE_RATE] = sig_code_rate();
    send_chctl(c);

    for (int k = 0; k < total; k++) begin
      bit [383:0] sums;
      sig_dump(sums);
      d = '0;
      d.ev.kind = EV_DUMP;
      d.ev.channel = ch_t'(3);
      d.ev.session = 8'd5;
      d.ev.gen = 8'd9;
      d.ev.periods = 5'd1;
      d.ev.sec_idx[0] = SEC_W'((k + 1) % 20);
      for (int tp = 0; tp < TAPS; tp++) begin
        d.ev.sums[tp].i = sums[64*tp+:32];
        d.ev.sums[tp].q = sums[64*tp+32+:32];
      end
      d.lock.bit_sync = (k >= 250);
      d.lock.sync_valid = (k == 250);
      d.lock.pll_lock = (k >= 250);
      send_dump(d);
      drain();
      if (last_upd.apply) sig_apply(int'(last_upd.carr_rate), int'(last_upd.code_rate),
                                    int'(last_upd.code_step));
      if (last_upd.half_step) sig_half_step();
      if (trace) $display("trace %0d stage %0d ferr %0.2f perr %0.4f cerr %0.4f apply %0d carr %h",
                          k, model_stage(3), sig_freq_err(), sig_phase_err(), sig_code_err(),
                          last_upd.apply, last_upd.carr_rate);
      if (k >= 600 && k < 700) begin
        pull_phase += (sig_phase_err() < 0 ? -sig_phase_err() : sig_phase_err()) / 100.0;
        pull_freq += sig_freq_err() / 100.0;
      end
      if (k == 251) stage_at_sync = model_stage(3);
      if (k >= first && k < first + 500) begin
        sum += sig_phase_err();
        sum2 += sig_phase_err() * sig_phase_err();
        csum += sig_code_err();
        csum2 += sig_code_err() * sig_code_err();
        n++;
      end
    end
    sigma = $sqrt(sum2 / n - (sum / n) * (sum / n));
    code_sigma = $sqrt(csum2 / n - (csum / n) * (csum / n));
    expect_sigma = $sqrt(bn / cn0 * (1.0 + 1.0 / (2.0 * t * cn0))) / (2.0 * 3.14159265358979);
    $display("closed: pull-in from 200 Hz, mean |phase error| %0.4f cycle and mean frequency error %0.3f Hz over updates 600 to 699",
             pull_phase, pull_freq);
    $display("closed: stage after sync %0d", stage_at_sync);
    $display("closed: PLL jitter %0.3f deg over %0d updates, thermal-noise figure %0.3f deg, ratio %0.3f",
             sigma * 360.0, n, expect_sigma * 360.0, sigma / expect_sigma);
    $display("closed: DLL code error std %0.4f chip, mean %0.4f chip (not checked)", code_sigma,
             csum / n);
    check(pull_phase < 0.05, "phase locked after FLL and FLL-assisted PLL pull-in");
    check(pull_freq < 2.0 && pull_freq > -2.0, "frequency pulled in from 200 Hz");
    check(stage_at_sync == 3, "tracking stage entered at sync");
    check(sigma / expect_sigma > 0.75 && sigma / expect_sigma < 1.25,
          "PLL jitter within 25% of the thermal-noise figure");
  endtask

  // One channel in closed loop on the signal harness: single mode, M = 1,
  // Costas PLL, DLL spacing of one chip from early to late, 1 Hz DLL
  task automatic closed_start(input int seed, input real f_err, input real code_err);
    chctl_t c;
    sig_init(seed, f_err, code_err);
    c = '0;
    c.channel = ch_t'(2);
    c.op = CMD_CONFIGURE;
    c.shadow[SH_CFG1] = {11'b0, 5'd1, 16'd1023};
    c.shadow[SH_SPACING] = {5'b0, 11'd1024, 5'b0, 11'd512};
    c.shadow[SH_C0_SEC] = {5'b0, 11'd20, 16'd0};
    c.shadow[SH_LOOP0] = {16'd2560, 16'd3840};
    c.shadow[SH_LOOP0+1] = {16'd0, 16'd1280};
    c.shadow[SH_LOOP0+2] = {16'd256, 16'd256};
    c.shadow[SH_LOOP0+3] = {8'd0, 8'd4, 3'b0, 5'd1, 2'b0, 6'b001000};
    c.shadow[SH_LOOP0+4] = 32'd4092;
    c.shadow[SH_LOOP0+5] = 32'd2788943;
    c.shadow[SH_LOOP0+6] = {8'd100, 8'd50, 2'b0, 14'd1023};
    send_chctl(c);
    c.op = CMD_START;
    c.session = 8'd6;
    c.gen = 8'd2;
    c.shadow[SH_CARR_RATE] = sig_carr_rate();
    c.shadow[SH_CODE_RATE] = sig_code_rate();
    send_chctl(c);
  endtask

  task automatic closed_step(input int k, input bit locked = 1'b0);
    lock_event_t d;
    bit [383:0]  sums;
    sig_dump(sums);
    d = '0;
    d.ev.kind = EV_DUMP;
    d.ev.channel = ch_t'(2);
    d.ev.session = 8'd6;
    d.ev.gen = 8'd2;
    d.ev.periods = 5'd1;
    d.ev.sec_idx[0] = SEC_W'((k + 1) % 20);
    for (int tp = 0; tp < TAPS; tp++) begin
      d.ev.sums[tp].i = sums[64*tp+:32];
      d.ev.sums[tp].q = sums[64*tp+32+:32];
    end
    d.lock.pll_lock = locked;
    send_dump(d);
    drain();
    if (last_upd.apply) sig_apply(int'(last_upd.carr_rate), int'(last_upd.code_rate),
                                  int'(last_upd.code_step));
    if (last_upd.half_step) sig_half_step();
  endtask

  // Thermal-noise code jitter of the early-minus-late power discriminator
  function automatic real dll_figure(input real bn, input real cn0, input real t, input real d);
    return $sqrt(bn * d / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - d) * t * cn0)));
  endfunction

  // Code error against the truth over 25,000 updates in tracking at 35 dB-Hz
  task automatic run_dll_noise();
    real sum2 = 0.0;
    real sum = 0.0;
    int  n = 0;
    real rms;
    real figure;
    ready_pct = 100;
    closed_start(4711, 2.0, 0.0);
    for (int k = 0; k < 26000; k++) begin
      closed_step(k);
      if (k >= 1000) begin
        sum += sig_code_err();
        sum2 += sig_code_err() * sig_code_err();
        n++;
      end
    end
    rms = $sqrt(sum2 / n);
    figure = dll_figure(1.0, sig_cn0(), 1e-3, 1.0);
    $display("dll_noise: code error rms %0.5f chip over %0d updates (mean %0.5f), figure %0.5f chip, ratio %0.3f",
             rms, n, sum / n, figure, rms / figure);
    check(model_stage(2) == 3, "channel in the tracking stage");
    check(rms / figure > 0.75 && rms / figure < 1.25,
          "DLL jitter within 25% of the early-minus-late power figure");
  endtask

  // DLL discriminator gain at 35 dB-Hz against its gain at 60 dB-Hz, where
  // noise adds no bias. The loops are open: the code error is held at +0.1
  // and -0.1 chip and the carrier loops have zero bandwidth, so the code rate
  // of every result moves with the code error alone.
  task automatic dll_response(input real dbhz, input real tau, input int dumps,
                             output real mean);
    chctl_t c;
    real    sum = 0.0;
    int     n = 0;
    sig_init(77, 0.0, 0.0);
    sig_set_rate(0.0);
    sig_set_cn0(dbhz);
    c = '0;
    c.channel = ch_t'(4);
    c.op = CMD_CONFIGURE;
    c.shadow[SH_CFG1] = {11'b0, 5'd1, 16'd1023};
    c.shadow[SH_SPACING] = {5'b0, 11'd1024, 5'b0, 11'd512};
    c.shadow[SH_C0_SEC] = {5'b0, 11'd20, 16'd0};
    c.shadow[SH_LOOP0+2] = {16'd2560, 16'd2560};
    c.shadow[SH_LOOP0+3] = {8'd0, 8'd4, 3'b0, 5'd1, 2'b0, 6'b001000};
    c.shadow[SH_LOOP0+4] = 32'd4092;
    c.shadow[SH_LOOP0+6] = {8'd10, 8'd10, 2'b0, 14'd1023};
    send_chctl(c);
    c.op = CMD_START;
    c.session = 8'd1;
    c.gen = 8'd1;
    c.shadow[SH_CARR_RATE] = sig_carr_rate();
    c.shadow[SH_CODE_RATE] = sig_code_rate();
    send_chctl(c);
    for (int k = 0; k < dumps; k++) begin
      lock_event_t d;
      bit [383:0]  sums;
      sig_hold_code(tau);
      sig_dump(sums);
      d = '0;
      d.ev.kind = EV_DUMP;
      d.ev.channel = ch_t'(4);
      d.ev.session = 8'd1;
      d.ev.gen = 8'd1;
      d.ev.periods = 5'd1;
      d.ev.sec_idx[0] = SEC_W'((k + 1) % 20);
      for (int tp = 0; tp < TAPS; tp++) begin
        d.ev.sums[tp].i = sums[64*tp+:32];
        d.ev.sums[tp].q = sums[64*tp+32+:32];
      end
      send_dump(d);
      drain();
      if (k >= 200) begin
        sum += real'(int'(last_upd.code_rate - sig_code_rate()));
        n++;
      end
    end
    mean = sum / n;
  endtask

  task automatic run_dll_gain();
    real high;
    real low;
    real up;
    real down;
    ready_pct = 100;
    dll_response(60.0, 0.1, 2200, up);
    dll_response(60.0, -0.1, 2200, down);
    high = up - down;
    dll_response(35.0, 0.1, 20200, up);
    dll_response(35.0, -0.1, 20200, down);
    low = up - down;
    $display("dll_gain: code rate response to +-0.1 chip %0.2f at 60 dB-Hz and %0.2f at 35 dB-Hz, ratio %0.3f",
             high, low, low / high);
    check(low / high > 0.9 && low / high < 1.1,
          "DLL discriminator gain at 35 dB-Hz within 10% of its gain at 60 dB-Hz");
  endtask

  // ---------------------------------------------------------------------------
  // Half-cycle step at the switch to the four-quadrant discriminator
  // ---------------------------------------------------------------------------
  // A pilot channel starts half a cycle from the signal with no frequency
  // error, so its Costas loop holds that phase through stages 0 and 1. The
  // harness moves the replica by half a cycle on a result with half_step set.
  task automatic run_half();
    chctl_t      c;
    real         held = 0.0;
    real         worst = 0.0;
    real         err;
    real         step_hz = 0.0;
    int          total = 300;
    int          switch_at = -1;
    int          step_at = -1;
    int          n_before = 0;
    int          stage_was;
    logic [31:0] rate_before;

    ready_pct = 100;
    sig_init(7311, 0.0, 0.02);
    sig_pilot(0.5);
    c = '0;
    c.channel = ch_t'(2);
    c.op = CMD_CONFIGURE;
    c.shadow[SH_CFG1] = {11'b0, 5'd1, 16'd1023};
    c.shadow[SH_SPACING] = {5'b0, 11'd1024, 5'b0, 11'd512};
    c.shadow[SH_C0_SEC] = {5'b0, 11'd20, 16'd0};
    c.shadow[SH_LOOP0] = {16'd2560, 16'd3840};
    c.shadow[SH_LOOP0+1] = {16'd0, 16'd1280};
    c.shadow[SH_LOOP0+2] = {16'd256, 16'd512};
    c.shadow[SH_LOOP0+3] = {8'd0, 8'd4, 3'b0, 5'd1, 2'b0, 6'b011100};
    c.shadow[SH_LOOP0+4] = 32'd4092;
    c.shadow[SH_LOOP0+5] = 32'd2788943;
    c.shadow[SH_LOOP0+6] = {8'd60, 8'd5, 2'b0, 14'd1023};
    send_chctl(c);
    c.op = CMD_START;
    c.session = 8'd6;
    c.gen = 8'd2;
    c.shadow[SH_CARR_RATE] = sig_carr_rate();
    c.shadow[SH_CODE_RATE] = sig_code_rate();
    send_chctl(c);

    rate_before = sig_carr_rate();
    for (int k = 0; k < total; k++) begin
      stage_was = model_stage(2);
      closed_step(k, k >= 150);
      if (last_upd.half_step) begin
        step_at = k;
        step_hz = real'(signed'(last_upd.carr_rate - rate_before)) * 4.092e6 / 4294967296.0;
      end
      if (last_upd.apply) rate_before = last_upd.carr_rate;
      err = sig_phase_full();
      if (err < 0) err = -err;
      if (switch_at < 0 && stage_was == 1 && model_stage(2) >= 2) switch_at = k;
      if (switch_at < 0 && stage_was == 1) begin
        held += err;
        n_before++;
      end
      if (switch_at >= 0 && k >= switch_at + 4 && err > worst) worst = err;
    end
    held = (n_before > 0) ? held / n_before : 0.0;
    $display("half: stage 2 entered at update %0d, mean |phase| %0.3f cycle in stage 1, %0d steps at update %0d, rate change %0.2f Hz on the step, worst |phase| %0.3f cycle after the switch",
             switch_at, held, steps_seen, step_at, step_hz, worst);
    check(switch_at > 0 && model_stage(2) == 3, "stages 2 and 3 entered");
    check(held > 0.4, "Costas loop held half a cycle in stage 1");
    check(steps_seen == 1 && halves == 1, "one result with half_step set");
    check(step_hz < 5.0 && step_hz > -5.0, "the stepping result carries the loop rate alone");
    check(worst < 0.1, "phase within 0.1 cycle of the signal from the fourth update after the switch");
  endtask

  // ---------------------------------------------------------------------------
  // Half-cycle step against the block boundaries where results take effect
  // ---------------------------------------------------------------------------
  // The loops have zero bandwidth, so every result carries the seed rates and
  // only the step moves the carrier. A result applies from the block boundary
  // after its dump (the block holding t - 1) until the next applied result, and
  // half_step adds half a cycle at that boundary.
  localparam longint BLOCK = longint'(BLOCK_SAMPLES);

  function automatic longint boundary_after(input longint t);
    return ((t - 1) / BLOCK + 1) * BLOCK;
  endfunction

  // With TRACK_ACC = 2, dumps 1 and 2 are the updates of stages 0 and 1, dump
  // 3 aligns the group in stage 3, dump 5 steps, dump 6 is the first dump
  // after the step without an update and dump 7 is the update after the step.
  // Dumps from 6 on are moved by shift samples from the M * NC grid.
  task automatic half_span_case(input int nc, input int m, input longint t_step,
                                input int shift, output real err_deg);
    chctl_t      c;
    lock_event_t d;
    logic [31:0] seed;
    logic [31:0] code_seed;
    logic [31:0] rate;
    longint      t;
    longint      from;
    longint      excess;
    int          steps_before;
    string       name;

    name = $sformatf("NC %0d M %0d step at %0d next dump shifted %0d", nc, m, t_step, shift);
    seed = $urandom();
    code_seed = 32'h0400_0000;
    c = '0;
    c.channel = ch_t'(1);
    c.op = CMD_CONFIGURE;
    c.shadow[SH_CFG1] = {11'b0, 5'(m), 16'd1023};
    c.shadow[SH_SPACING] = {5'b0, 11'd1024, 5'b0, 11'd512};
    c.shadow[SH_C0_SEC] = {5'b0, 11'(20 * m), 16'd0};
    c.shadow[SH_LOOP0+3] = {8'd0, 8'd4, 3'b0, 5'd2, 2'b0, 6'b001100};
    c.shadow[SH_LOOP0+4] = 32'(nc);
    c.shadow[SH_LOOP0+5] = 32'd2788943;
    c.shadow[SH_LOOP0+6] = {8'd1, 8'd1, 2'b0, 14'd1023};
    send_chctl(c);
    ch_session[1] = ch_session[1] + 1'b1;
    c.op = CMD_START;
    c.session = ch_session[1];
    c.gen = 8'd3;
    c.shadow[SH_CARR_RATE] = seed;
    c.shadow[SH_CODE_RATE] = code_seed;
    send_chctl(c);

    steps_before = steps_seen;
    rate   = seed;
    from   = 0;
    excess = 0;
    for (longint k = 1; k <= 9; k++) begin
      t = t_step + (k - 5) * longint'(m) * longint'(nc) + ((k >= 6) ? longint'(shift) : 0);
      d = '0;
      d.ev.kind = EV_DUMP;
      d.ev.channel = ch_t'(1);
      d.ev.session = ch_session[1];
      d.ev.gen = 8'd3;
      d.ev.periods = 5'(m);
      d.ev.sidx = sidx_t'(t);
      d.ev.sums[TAP_P].i = -32'sd400000;
      d.ev.sums[TAP_P].q = 32'sd1000;
      d.ev.sums[TAP_E].i = -32'sd200000;
      d.ev.sums[TAP_L].i = -32'sd200000;
      d.lock.pll_lock = 1'b1;
      send_dump(d);
      drain();
      if (k == 5) begin
        check(last_upd.apply && last_upd.half_step, {name, ": the stepping update sets half_step"});
        check(last_upd.carr_rate == seed && last_upd.code_rate == code_seed,
              {name, ": the stepping update carries its own rates"});
      end else begin
        check(!last_upd.half_step, $sformatf("%s: half_step on dump %0d", name, k));
      end
      if (k == 6) check(!last_upd.apply, {name, ": no result applied for the dump after the step"});
      if (k == 7) begin
        check(last_upd.apply && last_upd.carr_rate == seed,
              {name, ": the update after the step carries the seed rate"});
      end
      if (last_upd.apply) begin
        excess += longint'(signed'(rate - seed)) * (boundary_after(t) - from);
        if (last_upd.half_step) excess += 64'sd2147483648;
        from = boundary_after(t);
        rate = last_upd.carr_rate;
      end
    end
    check(steps_seen - steps_before == 1,
          $sformatf("%s: one half-cycle step, %0d seen", name, steps_seen - steps_before));
    check(rate == seed, {name, ": carrier back on the seed rate"});
    err_deg = (real'(excess) / 4294967296.0 - 0.5) * 360.0;
  endtask

  // Stepping dumps whose t + M * NC falls on the first and last samples of a
  // block, at the start, middle and end of a block and at random offsets, each
  // with the next dump one sample early, on time and one sample late
  task automatic run_half_span();
    int     ncs[] = '{1024, 1514, 1534, 1545, 1555, 2046, 4092};
    int     offsets[] = '{0, 1, 512, 1023};
    int     shifts[] = '{-1, 0, 1};
    real    err;
    real    worst = 0.0;
    real    case_worst;
    int     cases = 0;
    longint span;
    longint t_step;
    ready_pct = 100;
    ch_session[1] = 8'd40;
    for (int m = 1; m <= 4; m++) begin
      foreach (ncs[n]) begin
        case_worst = 0.0;
        span = longint'(m) * longint'(ncs[n]);
        for (int r = 0; r < 8; r++) begin
          if (r == 0) t_step = 64'd409600 - span;
          else if (r == 1) t_step = 64'd409600 - span - 1;
          else if (r < 6) t_step = 64'd409600 + longint'(offsets[r-2]);
          else t_step = 64'd409600 + longint'($urandom_range(1023));
          foreach (shifts[h]) begin
            half_span_case(ncs[n], m, t_step, shifts[h], err);
            if ((err < 0 ? -err : err) > (case_worst < 0 ? -case_worst : case_worst)) begin
              case_worst = err;
            end
            check(err < 1.0e-6 && err > -1.0e-6,
                  $sformatf("NC %0d M %0d stepping dump at %0d, next dump shifted %0d: carrier %0.3f deg from half a cycle",
                            ncs[n], m, t_step, shifts[h], err));
            cases++;
          end
        end
        $display("half_span: NC %0d M %0d, worst carrier advance %0.4f deg from half a cycle",
                 ncs[n], m, case_worst);
        if ((case_worst < 0 ? -case_worst : case_worst) > (worst < 0 ? -worst : worst)) begin
          worst = case_worst;
        end
      end
    end
    $display("half_span: %0d cases, worst carrier advance %0.4f deg from half a cycle", cases,
             worst);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    model_reset();
    i_rst_n     = 1'b0;
    dump_valid  = 1'b0;
    chctl_valid = 1'b0;
    dump        = '0;
    chctl       = '0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    case (test)
      "random":     run_random();
      "throughput": run_throughput();
      "closed":     run_closed();
      "dll_noise":  run_dll_noise();
      "dll_gain":   run_dll_gain();
      "half":       run_half();
      "half_span":  run_half_span();
      default:      $fatal(1, "unknown test %s", test);
    endcase
    check(expected.size() == 0, "every pilot dump answered");
    finish($sformatf("loop_%s", test));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
