// =============================================================================
// tb_lockloop.sv : lock unit and loop processor in closed loop
// =============================================================================

/* verilator lint_off PROCASSINIT */  // counters start at zero at time 0 and then run
/* verilator lint_off UNUSEDSIGNAL */  // model outputs are wider than their fields
module tb_lockloop
  import dgn_pkg::*;
  import dgn_tb_pkg::*;
#(
    parameter int CHANNELS = 8
);

  // ---------------------------------------------------------------------------
  // Loop model and signal harness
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
  import "DPI-C" function void sig_half_step();
  import "DPI-C" function real sig_phase_err();
  import "DPI-C" function real sig_freq_err();
  import "DPI-C" function void sig_set_cn0(input real dbhz);
  import "DPI-C" function void sig_freq_step(input real hz);

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1.527 i_clk = ~i_clk;

  dgn_tb_watchdog #(.CYCLES(6_000_000)) u_watchdog (.i_clk(i_clk));

  // ---------------------------------------------------------------------------
  // DUT: lock unit feeding the loop processor
  // ---------------------------------------------------------------------------
  logic                  ev_valid;
  logic                  ev_ready;
  event_t                ev;
  logic                  chctl_valid;
  logic                  lock_chctl_ready;
  logic                  loop_chctl_ready;
  chctl_t                chctl;
  logic                  dump_valid;
  logic                  dump_ready;
  lock_event_t           dump;
  logic                  tick_valid;
  lock_event_t           tick;
  logic                  sym_valid;
  rec_t                  sym;
  logic [CHANNELS-1:0]   ch_lol;
  logic                  lol_event;
  logic                  cm_req;
  logic [CODEMEM_AW-1:0] cm_addr;
  logic                  upd_valid;
  logic                  upd_ready;
  loop_update_t          upd;

  dgn_lock #(
      .CHANNELS(CHANNELS)
  ) u_lock (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ev_valid   (ev_valid),
      .o_ev_ready   (ev_ready),
      .i_ev         (ev),
      .i_chctl_valid(chctl_valid),
      .o_chctl_ready(lock_chctl_ready),
      .i_chctl      (chctl),
      .i_sync_done_valid  (1'b0),
      .i_sync_done_channel('0),
      .o_dump_valid (dump_valid),
      .i_dump_ready (dump_ready),
      .o_dump       (dump),
      .o_tick_valid (tick_valid),
      .i_tick_ready (1'b1),
      .o_tick       (tick),
      .o_sym_valid  (sym_valid),
      .i_sym_ready  (1'b1),
      .o_sym        (sym),
      .o_ch_lol     (ch_lol),
      .o_lol_event  (lol_event),
      .o_cm_req     (cm_req),
      .o_cm_addr    (cm_addr),
      .i_cm_rvalid  (1'b0),
      .i_cm_rdata   ('0)
  );

  dgn_loop #(
      .CHANNELS(CHANNELS)
  ) u_loop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dump_valid (dump_valid),
      .o_dump_ready (dump_ready),
      .i_dump       (dump),
      .i_chctl_valid(chctl_valid),
      .o_chctl_ready(loop_chctl_ready),
      .i_chctl      (chctl),
      .o_upd_valid  (upd_valid),
      .i_upd_ready  (upd_ready),
      .o_upd        (upd)
  );

  assign upd_ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Loop results against the model, on the lock state the lock unit appended
  // ---------------------------------------------------------------------------
  loop_update_t expected[$];
  loop_update_t last_upd;
  lock_state_t  last_lock;
  int           results = 0;
  int           lol_pulses = 0;

  function automatic bit [383:0] pack_sums(input lock_event_t d);
    bit [383:0] s;
    for (int t = 0; t < TAPS; t++) begin
      s[64*t+:32]    = d.ev.sums[t].i;
      s[64*t+32+:32] = d.ev.sums[t].q;
    end
    return s;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && dump_valid && dump_ready) begin
      int emit, apply, cr, kr, ks, s0, s1, m0, m1, sync, half_step, flags;
      loop_update_t e;
      model_dump(int'(dump.ev.kind), int'(dump.ev.channel), int'(dump.ev.session),
                 int'(dump.ev.gen), int'(dump.ev.partial), longint'(dump.ev.sidx),
                 int'(dump.ev.sec_idx[0]),
                 pack_sums(dump), int'(dump.lock.pll_lock), int'(dump.lock.bit_sync),
                 int'(dump.lock.sec_sync), int'(dump.lock.sync_valid),
                 int'(dump.lock.sync_delta), int'(dump.lock.lol_new), emit, apply, cr, kr, ks,
                 s0, s1, m0, m1, sync, half_step, flags);
      last_lock = dump.lock;
      if (emit != 0) begin
        e                = '0;
        e.channel        = dump.ev.channel;
        e.session        = dump.ev.session;
        e.gen            = dump.ev.gen;
        e.apply          = apply[0];
        e.carr_rate      = cr;
        e.code_rate      = kr;
        e.code_step      = ks;
        e.sec_delta[0]   = SEC_W'(s0);
        e.sec_delta[1]   = SEC_W'(s1);
        e.integ_delta[0] = INTEG_W'(m0);
        e.integ_delta[1] = INTEG_W'(m1);
        e.sync           = sync[0];
        e.half_step      = half_step[0];
        expected.push_back(e);
      end
    end
    if (i_rst_n && upd_valid && upd_ready) begin
      check(expected.size() != 0, "loop result without a dump");
      if (expected.size() != 0) begin
        check(upd == expected[0], $sformatf("loop result %0d differs from the model", results));
        void'(expected.pop_front());
      end
      last_upd = upd;
      results++;
    end
    if (i_rst_n && lol_event) lol_pulses++;
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  localparam int CH = 5;

  bit [1:0] chctl_taken;
  int       dumps_sent;
  session_t session;
  int       sec_offset;
  longint   sidx;

  task automatic send_chctl(input chctl_t c);
    @(negedge i_clk);
    chctl       = c;
    chctl_valid = 1'b1;
    chctl_taken = '0;
    while (chctl_taken != 2'b11) begin
      @(posedge i_clk);
      if (lock_chctl_ready) chctl_taken[0] = 1'b1;
      if (loop_chctl_ready) chctl_taken[1] = 1'b1;
      #0.2;
      if (chctl_taken != 2'b11) begin
        @(negedge i_clk);
      end
    end
    chctl_valid = 1'b0;
    model_chctl(int'(c.op), int'(c.channel), int'(c.session), int'(c.gen), c.shadow);
  endtask

  // One dump through both units, its result applied to the harness. The
  // secondary index follows the corrections the results carry.
  task automatic step();
    bit [383:0] sums;
    int         guard = 0;
    int         prior = results;
    sig_dump(sums);
    sidx += 4092;
    @(negedge i_clk);
    ev            = '0;
    ev.kind       = EV_DUMP;
    ev.channel    = ch_t'(CH);
    ev.session    = session;
    ev.gen        = 8'd3;
    ev.sidx       = sidx_t'(sidx);
    ev.periods    = 5'd1;
    ev.sec_idx[0] = SEC_W'((dumps_sent + sec_offset) % 20);
    for (int t = 0; t < TAPS; t++) begin
      ev.sums[t].i = sums[64*t+:32];
      ev.sums[t].q = sums[64*t+32+:32];
    end
    ev_valid = 1'b1;
    do @(posedge i_clk); while (!ev_ready);
    #0.2;
    ev_valid = 1'b0;
    while (results == prior && guard < 10000) begin
      @(posedge i_clk);
      guard++;
    end
    check(guard < 10000, "loop result for the dump");
    if (last_upd.apply) begin
      sig_apply(int'(last_upd.carr_rate), int'(last_upd.code_rate), int'(last_upd.code_step));
      if (last_upd.half_step) sig_half_step();
      sec_offset = (sec_offset + int'(last_upd.sec_delta[0])) % 20;
    end
  endtask

  task automatic run(input int n, output int lol_at, output int sync_at, output int stage3_at);
    lol_at = -1;
    sync_at = -1;
    stage3_at = -1;
    for (int k = 0; k < n; k++) begin
      dumps_sent++;
      step();
      if ($test$plusargs("trace") && (k % 25 == 0 || last_lock.lol_new || last_lock.sync_valid)) begin
        $display("trace %0d stage %0d pll %0d bit %0d lol %0d/%0d sync %0d pli %0d cn0 %0d ferr %0.2f perr %0.3f",
                 k, model_stage(CH), last_lock.pll_lock, last_lock.bit_sync, last_lock.lol,
                 last_lock.lol_new, last_lock.sync_valid, int'($signed(last_lock.pli)),
                 int'(last_lock.cn0[15:8]), sig_freq_err(), sig_phase_err());
      end
      // the first loss of lock, the first sync after it, the first tracking after that
      if (last_lock.lol_new && lol_at < 0) begin
        lol_at = k;
        sync_at = -1;
        stage3_at = -1;
      end
      if (last_lock.sync_valid && sync_at < 0) sync_at = k;
      if (model_stage(CH) == 3 && stage3_at < 0 && (sync_at >= 0 || lol_at < 0)) stage3_at = k;
    end
  endtask

  task automatic start_channel(input int seed);
    chctl_t c;
    sig_init(seed, 20.0, 0.05);
    sig_set_cn0(45.0);
    dumps_sent = 0;
    sec_offset = 7;
    sidx = 0;
    session = session + 1'b1;
    c = '0;
    c.channel = ch_t'(CH);
    c.op = CMD_CONFIGURE;
    c.shadow[SH_CFG1] = {11'b0, 5'd1, 16'd1023};
    c.shadow[SH_SPACING] = {5'b0, 11'd1024, 5'b0, 11'd512};
    c.shadow[SH_C0_SEC] = {5'b0, 11'd20, 16'd0};
    c.shadow[SH_LOOP0] = {16'd2560, 16'd3840};
    c.shadow[SH_LOOP0+1] = {16'd768, 16'd2560};
    c.shadow[SH_LOOP0+2] = {16'd256, 16'd512};
    c.shadow[SH_LOOP0+3] = {8'd0, 8'd4, 3'b0, 5'd1, 2'b0, 6'b010000};
    c.shadow[SH_LOOP0+4] = 32'd4092;
    c.shadow[SH_LOOP0+5] = 32'd2788943;
    c.shadow[SH_LOOP0+6] = {8'd100, 8'd150, 2'b0, 14'd1023};
    c.shadow[28] = {5'd0, 3'd2, 4'd4, 4'd3, 1'b0, 15'd13107};
    c.shadow[29] = {3'd0, 5'd0, 4'd0, 4'd6, 16'h1E00};
    c.shadow[30] = {8'd30, 8'd4, 8'd8, 6'd0, 2'd1};
    c.shadow[31] = 32'd0;
    send_chctl(c);
    c.op = CMD_START;
    c.session = session;
    c.gen = 8'd3;
    c.shadow[SH_CARR_RATE] = sig_carr_rate();
    c.shadow[SH_CODE_RATE] = sig_code_rate();
    send_chctl(c);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Fade from 45 dB-Hz to 15 dB-Hz for 300 ms and back
  task automatic run_fade();
    int lol_at, sync_at, stage3_at;
    int pulses;
    start_channel(31);
    run(1500, lol_at, sync_at, stage3_at);
    check(stage3_at >= 0 && lol_at < 0, "tracking stage reached without loss of lock");
    check(last_lock.pll_lock && last_lock.bit_sync, "phase lock and bit sync before the fade");
    pulses = lol_pulses;
    sig_set_cn0(15.0);
    run(300, lol_at, sync_at, stage3_at);
    $display("fade: loss of lock %0d dumps into the fade", lol_at);
    check(sync_at < 0, "no sync found in the fade");
    check(lol_at >= 0, "loss of lock declared in the fade");
    check(lol_pulses - pulses == 1, "one loss-of-lock interrupt pulse");
    check(ch_lol[CH], "channel loss-of-lock status set");
    check(model_stage(CH) <= 1, "loop back in FLL-assisted pull-in");
    sig_set_cn0(45.0);
    run(2500, lol_at, sync_at, stage3_at);
    $display("fade: recovery found bit sync after %0d dumps and the tracking stage after %0d",
             sync_at, stage3_at);
    check(sync_at >= 0, "bit sync found again after the fade");
    check(stage3_at > sync_at, "tracking stage entered again after sync");
    check(last_lock.pll_lock && last_lock.lol, "phase lock again, loss of lock still reported");
    check(sig_freq_err() < 2.0 && sig_freq_err() > -2.0, "frequency tracked after recovery");
  endtask

  // Doppler step of 60 Hz in the tracking stage, far beyond a 10 Hz PLL
  task automatic run_doppler();
    int lol_at, sync_at, stage3_at;
    start_channel(57);
    run(1500, lol_at, sync_at, stage3_at);
    check(stage3_at >= 0 && last_lock.pll_lock, "locked in the tracking stage");
    sig_freq_step(60.0);
    run(3000, lol_at, sync_at, stage3_at);
    $display("doppler: loss of lock %0d dumps after the step, bit sync again after %0d, tracking stage after %0d, frequency error %0.2f Hz",
             lol_at, sync_at, stage3_at, sig_freq_err());
    check(lol_at >= 0, "loss of lock declared after the step");
    check(sync_at > lol_at, "bit sync found again after the loss");
    check(stage3_at >= 0 && model_stage(CH) == 3, "tracking stage entered again");
    check(last_lock.pll_lock, "phase lock again after the step");
    check(sig_freq_err() < 2.0 && sig_freq_err() > -2.0, "new Doppler tracked");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "fade";
    model_reset();
    session     = 8'd40;
    i_rst_n     = 1'b0;
    ev_valid    = 1'b0;
    chctl_valid = 1'b0;
    ev          = '0;
    chctl       = '0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);
    case (test)
      "fade":    run_fade();
      "doppler": run_doppler();
      default:   $fatal(1, "unknown test %s", test);
    endcase
    check(expected.size() == 0, "every pilot dump answered");
    finish($sformatf("lockloop_%s", test));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
