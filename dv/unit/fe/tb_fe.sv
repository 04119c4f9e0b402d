// =============================================================================
// tb_fe.sv : self-checking testbench for dgn_fe
// =============================================================================

`timescale 1ps / 1ps

/* verilator lint_off WIDTHEXPAND */  // model arithmetic mixes int, longint and field widths
/* verilator lint_off WIDTHTRUNC */  // model results are cut to port widths on purpose
/* verilator lint_off UNUSEDSIGNAL */  // stream numbers are passed as int
/* verilator lint_off BLKSEQ */  // logs and counters are shared with the scenario tasks

module tb_fe #(
  parameter int SAMPLE_BITS = 4
);
  import dgn_pkg::*;

  localparam int STREAMS  = 4;
  localparam int CLK_PS   = 3055;    // 327.36 MHz
  localparam int SCLK_PS  = 12219;   // 81.84 MHz
  localparam int PROBE_HI = 2;       // pass-through streams that carry the RF strobe number
  localparam int PROBE_LO = 3;

  typedef logic [STREAMS-1:0][SAMPLE_BITS-1:0] parts_t;

  // ---------------------------------------------------------------------------
  // Clocks, resets and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   sclk;
  logic   rst_n;
  logic   srst_n;
  longint cycle;
  longint watchdog_limit;
  int     errors;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = ~clk;
  end

  initial begin
    sclk = 1'b0;
    #(1000);
    forever #(SCLK_PS / 2) sclk = ~sclk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("FAIL %s: watchdog expired at cycle %0d", test_name, cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       rf_valid;
  parts_t                     rf_i;
  parts_t                     rf_q;
  logic                       pb_valid;
  logic                       pb_ready;
  parts_t                     pb_i;
  parts_t                     pb_q;
  logic                       source;
  logic                       backpressure;
  stream_cfg_t [STREAMS-1:0]  cfg;
  blank_cfg_t [STREAMS-1:0]   blank_cfg;
  hist_cfg_t [STREAMS-1:0]    hist_cfg;
  logic [STREAMS-1:0]         hold;
  logic [STREAMS-1:0]         sample_valid;
  cplx4_t [STREAMS-1:0]       sample;
  logic [STREAMS-1:0]         start_pulse;
  logic [STREAMS-1:0]         stop_pulse;
  logic [STREAMS-1:0]         running;
  sidx_t [STREAMS-1:0]        start_index;
  logic                       index_valid;
  sidx_t                      index;
  sidx_t                      instant_count;
  sidx_t                      offset;
  logic                       offset_valid;
  logic                       offset_pulse;
  logic [STREAMS-1:0]         gap_pulse;
  logic [STREAMS-1:0][31:0]   blank_count;
  hist_t [STREAMS-1:0]        hist;
  logic [STREAMS-1:0]         hist_done;
  logic                       rf_write;
  sidx_t                      rf_index;
  logic                       rf_core_up;

  dgn_fe #(
    .STREAMS     (STREAMS),
    .SAMPLE_BITS (SAMPLE_BITS)
  ) u_dut (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .i_sclk               (sclk),
    .i_srst_n             (srst_n),
    .i_rf_valid           (rf_valid),
    .i_rf_i               (rf_i),
    .i_rf_q               (rf_q),
    .i_pb_valid           (pb_valid),
    .o_pb_ready           (pb_ready),
    .i_pb_i               (pb_i),
    .i_pb_q               (pb_q),
    .i_source             (source),
    .i_backpressure       (backpressure),
    .i_stream_cfg         (cfg),
    .i_blank_cfg          (blank_cfg),
    .i_hist_cfg           (hist_cfg),
    .i_stream_hold        (hold),
    .o_sample_valid       (sample_valid),
    .o_sample             (sample),
    .o_stream_start_pulse (start_pulse),
    .o_stream_stop_pulse  (stop_pulse),
    .o_stream_running     (running),
    .o_stream_start_index (start_index),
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

  // ---------------------------------------------------------------------------
  // RF source
  // ---------------------------------------------------------------------------
  // Strobe g carries its own number in the probe streams (16 bits) and a
  // pseudo-random value in the others. Strobes presented while the sample
  // reset is asserted are recorded as dropped.
  longint strobe_count;      // strobes presented so far
  int     rf_percent;

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 31);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x ^ (x >> 29);
  endfunction

  function automatic void rf_strobe_data(input longint g, output parts_t i_part,
                                         output parts_t q_part);
    logic [63:0] noise;
    noise = mix64(64'(g) + 64'h1234);
    for (int s = 0; s < STREAMS; s++) begin
      i_part[s] = noise[8*s+:SAMPLE_BITS];
      q_part[s] = noise[8*s+4+:SAMPLE_BITS];
    end
    if (SAMPLE_BITS == 4) begin
      i_part[PROBE_LO] = g[3:0];
      q_part[PROBE_LO] = g[7:4];
      i_part[PROBE_HI] = g[11:8];
      q_part[PROBE_HI] = g[15:12];
    end
  endfunction

  longint pending_strobe;

  always @(negedge sclk) begin
    parts_t i_part;
    parts_t q_part;
    if ($urandom_range(99) < rf_percent) begin
      rf_strobe_data(strobe_count, i_part, q_part);
      pending_strobe = strobe_count;
      strobe_count++;
      rf_valid <= 1'b1;
      rf_i     <= i_part;
      rf_q     <= q_part;
    end else begin
      rf_valid <= 1'b0;
      rf_i     <= parts_t'($urandom);
      rf_q     <= parts_t'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes written into the CDC FIFOs
  // ---------------------------------------------------------------------------
  // A strobe sampled on i_rf_valid at one edge is written at the next. The
  // writes after a restart carry sample-domain indices from zero and every
  // later strobe, without a hole, until the next reset.
  longint write_strobe[$];      // strobe of every write, in order
  int     epoch_start[$];       // first write of each restart
  longint epoch_cycle[$];       // core cycle of that write
  bit     sampled_valid;
  bit     sampled_in_reset;
  longint sampled_strobe;
  bit     sample_reset_seen;
  longint last_written;
  longint last_rf_index;

  always @(posedge sclk) begin
    if (rf_write) begin
      if (!sampled_valid) fail("strobe written with no strobe sampled at the edge before");
      if (sampled_valid && sampled_in_reset) begin
        fail($sformatf("strobe %0d sampled in a sample reset was written", sampled_strobe));
      end
      if (!srst_n) fail("strobe written in a sample reset");
      if (rf_index == '0) begin
        epoch_start.push_back(write_strobe.size());
        epoch_cycle.push_back(cycle);
      end else begin
        if (sample_reset_seen) begin
          fail($sformatf("first write after a sample reset at sample index %0d", rf_index));
        end
        if (epoch_start.size() == 0 || longint'(rf_index) != last_rf_index + 1) begin
          fail($sformatf("sample index %0d written after %0d", rf_index, last_rf_index));
        end
        if (sampled_valid && sampled_strobe != last_written + 1) begin
          fail($sformatf("strobe %0d written after strobe %0d in one restart", sampled_strobe,
                         last_written));
        end
      end
      write_strobe.push_back(sampled_valid ? sampled_strobe : -1);
      last_written      = sampled_strobe;
      last_rf_index     = longint'(rf_index);
      sample_reset_seen = 1'b0;
    end
    if (!srst_n) sample_reset_seen = 1'b1;
    sampled_valid    = rf_valid;
    sampled_strobe   = pending_strobe;
    sampled_in_reset = !srst_n;
  end

  // ---------------------------------------------------------------------------
  // Playback source
  // ---------------------------------------------------------------------------
  typedef struct packed {
    parts_t i;
    parts_t q;
  } beat_t;

  beat_t beats[$];           // accepted beats not yet seen at the index port
  int    pb_percent;
  longint beats_accepted;
  bit    pb_fixed;           // offer the constant beat below
  parts_t pb_fixed_i;
  parts_t pb_fixed_q;

  always @(posedge clk) begin
    if (!(pb_valid && !pb_ready)) begin
      if ($urandom_range(99) < pb_percent) begin
        pb_valid <= 1'b1;
        pb_i     <= pb_fixed ? pb_fixed_i : parts_t'($urandom);
        pb_q     <= pb_fixed ? pb_fixed_q : parts_t'($urandom);
      end else begin
        pb_valid <= 1'b0;
        pb_i     <= parts_t'($urandom);
        pb_q     <= parts_t'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ready rule
  // ---------------------------------------------------------------------------
  logic expect_ready_r;
  logic [STREAMS-1:0] enabled_now;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) enabled_now[s] = cfg[s].enable;
  end

  always @(posedge clk) begin
    if (cycle > 2 && pb_ready !== (expect_ready_r && rst_n)) begin
      fail($sformatf("o_pb_ready %b, expected %b", pb_ready, expect_ready_r && rst_n));
    end
    expect_ready_r <= rst_n && source && !(backpressure && ((hold & enabled_now) != '0));
  end

  // ---------------------------------------------------------------------------
  // Cycle log
  // ---------------------------------------------------------------------------
  // Every cycle with an instant, a settings change or a core reset is logged
  // and replayed through the model at the end of the test.
  typedef struct packed {
    logic [31:0]               cycle;
    logic [15:0]               segment;   // core resets so far
    logic                      reset;
    logic                      instant;
    logic                      playback;
    sidx_t                     index;
    parts_t                    i;
    parts_t                    q;
    stream_cfg_t [STREAMS-1:0] cfg;
    blank_cfg_t [STREAMS-1:0]  blank;
    hist_cfg_t [STREAMS-1:0]   hist;
  } log_t;

  log_t                       log_q[$];
  stream_cfg_t [STREAMS-1:0]  cfg_prev;
  blank_cfg_t [STREAMS-1:0]   blank_prev;
  hist_cfg_t [STREAMS-1:0]    hist_prev;
  longint                     expect_index;
  logic                       rst_n_prev;

  // DUT outputs, split into segments at core resets
  typedef struct packed {
    logic   marker;     // 1: core reset boundary
    cplx4_t value;
  } out_t;

  out_t   outputs[STREAMS][$];
  hist_t  held_seen[STREAMS][$];
  longint starts[STREAMS][$];
  int     stops[STREAMS];
  longint gap_events;
  longint gaps_expected;
  longint core_resets;
  longint sample_resets;
  logic [STREAMS-1:0] gap_expect_mask;

  // probe map: input index to RF strobe number
  longint idx_to_strobe[longint];   // key: segment and input index
  int     segment;

  function automatic longint strobe_key(input int seg, input sidx_t at);
    return (longint'(seg) << SIDX_W) | longint'(at);
  endfunction
  longint probe_base;
  longint probe_count;
  bit     probe_on;

  longint offsets_seen[$];
  bit     offset_keys[longint];     // key: segment and index of a flagged instant
  longint exact_strobe[longint];    // key: segment and input index, from the writes

  typedef struct packed {
    logic [15:0] segment;
    logic [1:0]  stream;
    sidx_t       index;
    cplx4_t      value;
  } pass_t;

  pass_t  pass_out[$];
  bit     pass_on[STREAMS];
  longint pass_base[STREAMS];
  longint pass_count[STREAMS];
  logic   offset_valid_prev;
  bit     been_up;

  always @(posedge clk) begin
    log_t rec;
    if (cycle < 2) begin
      rst_n_prev <= 1'b0;
    end else begin
    rec          = '0;
    rec.segment  = 16'(segment);
    rec.cycle    = 32'(cycle);
    rec.cfg      = cfg;
    rec.blank    = blank_cfg;
    rec.hist     = hist_cfg;
    rec.reset    = !rst_n;
    rec.instant  = index_valid;
    rec.index    = index;
    rst_n_prev  <= rst_n;

    if (!rst_n) begin
      // outputs are registers, so they settle one clock into the reset
      if (!rst_n_prev && (index_valid || (sample_valid != '0) || (start_pulse != '0))) begin
        fail("output activity during core reset");
      end
      expect_index = 0;
      if (rst_n_prev && been_up) begin
        segment++;
        for (int s = 0; s < STREAMS; s++) outputs[s].push_back('{marker: 1'b1, value: '0});
        probe_on = 1'b0;
        pass_on  = '{default: 1'b0};
      end
    end else if (!rst_n_prev && been_up) begin
      // first clock after a core reset: every output at its reset value
      if (sample_valid != '0 || start_pulse != '0 || stop_pulse != '0 || running != '0
          || start_index != '0 || index_valid || index != '0 || offset != '0
          || offset_valid || gap_pulse != '0) begin
        fail("outputs not at reset values after core reset");
      end
    end

    if (rst_n) been_up = 1'b1;
    if (pb_valid && pb_ready) begin
      beats.push_back('{i: pb_i, q: pb_q});
      beats_accepted++;
    end
    if (index_valid) begin
      if (rst_n && longint'(index) != expect_index) begin
        fail($sformatf("index %0d, expected %0d", index, expect_index));
      end
      if (rst_n) expect_index = longint'(index) + 1;
      rec.playback = source;
      if (source) begin
        if (beats.size() == 0) begin
          fail("instant with no accepted beat");
        end else begin
          rec.i = beats[0].i;
          rec.q = beats[0].q;
          void'(beats.pop_front());
        end
      end
    end

    // INDEX reads the number of instants taken, one past the last index shown
    if (rst_n && longint'(instant_count) != expect_index) begin
      fail($sformatf("instant count %0d after %0d instants", instant_count, expect_index));
    end

    if (rec.reset || rec.instant || cfg != cfg_prev || blank_cfg != blank_prev
        || hist_cfg != hist_prev || rst_n != rst_n_prev) begin
      log_q.push_back(rec);
    end
    cfg_prev   <= cfg;
    blank_prev <= blank_cfg;
    hist_prev  <= hist_cfg;

    for (int s = 0; s < STREAMS; s++) begin
      if (rst_n && hist_done[s]) held_seen[s].push_back(hist[s]);
    end

    // the consumer is in reset too, so outputs in a reset clock are dropped
    for (int s = 0; s < STREAMS; s++) begin
      if (rst_n && sample_valid[s]) outputs[s].push_back('{marker: 1'b0, value: sample[s]});
      if (rst_n && start_pulse[s]) starts[s].push_back(longint'(start_index[s]));
      if (rst_n && stop_pulse[s]) stops[s]++;
    end

    // probe streams give the strobe number of every instant after their start
    if (rst_n && SAMPLE_BITS == 4 && (test_name == "rf" || test_name == "reset_pairs")) begin
      if (start_pulse[PROBE_LO]) begin
        probe_on    = 1'b1;
        probe_base  = longint'(start_index[PROBE_LO]);
        probe_count = 0;
      end
      if (probe_on && sample_valid[PROBE_LO]) begin
        longint low;
        longint g;
        low = {sample[PROBE_HI].q[3:0], sample[PROBE_HI].i[3:0],
               sample[PROBE_LO].q[3:0], sample[PROBE_LO].i[3:0]};
        g = strobe_count - ((strobe_count - low) & 64'hFFFF);
        if (g > strobe_count || g < 0) fail("probe strobe out of range");
        idx_to_strobe[strobe_key(segment, sidx_t'(probe_base + probe_count))] = g;
        probe_count++;
      end
    end

    if (gap_pulse != '0) begin
      gap_events++;
      if (gap_pulse != gap_expect_mask) begin
        fail($sformatf("gap pulse %b, expected %b", gap_pulse, gap_expect_mask));
      end
    end

    if (rst_n && offset_pulse) offset_keys[strobe_key(segment, offset)] = 1'b1;

    // pass-through streams for the strobe test, indexed from their start
    if (rst_n && test_name == "strobes") begin
      for (int s = 0; s < STREAMS; s++) begin
        if (start_pulse[s]) begin
          pass_on[s]    = 1'b1;
          pass_base[s]  = longint'(start_index[s]);
          pass_count[s] = 0;
        end
        if (pass_on[s] && sample_valid[s]) begin
          pass_out.push_back('{segment: 16'(segment), stream: 2'(s),
                               index: sidx_t'(pass_base[s] + pass_count[s]), value: sample[s]});
          pass_count[s]++;
        end
      end
    end

    if (rst_n && offset_valid && (offsets_seen.size() == 0 || offsets_seen[$] != longint'(offset)
                                  || !offset_valid_prev)) begin
      offsets_seen.push_back(longint'(offset));
    end
    offset_valid_prev <= offset_valid && rst_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Written from the block specification: converter levels in half LSBs,
  // phase table, mixing, integrate and dump aligned to the start index, the
  // requantizer's floor shift and saturation.
  function automatic int table_c(input int k);
    int values[8] = '{2, 1, -1, -2, -2, -1, 1, 2};
    return values[k];
  endfunction

  function automatic int table_s(input int k);
    int values[8] = '{1, 2, 2, 1, -1, -2, -2, -1};
    return values[k];
  endfunction

  function automatic int to_signed(input int value, input int bits);
    return (value >= (1 << (bits - 1))) ? value - (1 << bits) : value;
  endfunction

  function automatic int requant(input int x, input int sh);
    int y;
    int limit;
    y = x >>> (sh + 1);
    limit = 1 << (SAMPLE_BITS - 1);
    if (y > limit - 1) y = limit - 1;
    if (y < -limit) y = -limit;
    return y;
  endfunction

  typedef struct {
    bit          running;
    longint      n0;
    logic [31:0] phase;
    bit          mix_en;
    int          decim;
    int          shift;
    int          acc_i;
    int          acc_q;
    int          pos;
  } model_t;

  int     model_errors;
  longint samples_compared;

  // An instant's outputs leave the pipeline three clocks after it reaches
  // the stream and are lost when a core reset starts before then.
  localparam int PIPE_CLOCKS = 3;

  function automatic bit reset_within(input longint at, input int from);
    for (int k = from; k < log_q.size(); k++) begin
      if (longint'(log_q[k].cycle) > at + PIPE_CLOCKS) return 1'b0;
      if (longint'(log_q[k].cycle) > at && log_q[k].reset) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Raw parts of a logged instant, from the beat or the RF probe map
  function automatic bit instant_data(input int n, output parts_t ip, output parts_t qp);
    ip = '0;
    qp = '0;
    if (log_q[n].playback) begin
      ip = log_q[n].i;
      qp = log_q[n].q;
      return 1'b1;
    end
    if (idx_to_strobe.exists(strobe_key(log_q[n].segment, log_q[n].index))) begin
      rf_strobe_data(idx_to_strobe[strobe_key(log_q[n].segment, log_q[n].index)], ip, qp);
      return 1'b1;
    end
    if (exact_strobe.exists(strobe_key(log_q[n].segment, log_q[n].index))) begin
      rf_strobe_data(exact_strobe[strobe_key(log_q[n].segment, log_q[n].index)], ip, qp);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int magnitude(input int code);
    return (code < 0) ? -1 - code : code;
  endfunction

  // Stream model state and expected outputs
  model_t state[STREAMS];
  out_t   expect_out[STREAMS][$];
  longint expect_starts[STREAMS][$];
  int     expect_stops[STREAMS];
  longint expect_blanked[STREAMS];

  // One instant reaching stream s in the clock at of log record from
  task automatic arrive(input int s, input stream_cfg_t c, input longint at, input int from,
                        input longint idx, input bit known, input parts_t ip, input parts_t qp,
                        input bit blanked);
    bit lost;
    lost = reset_within(at, from);
    if (!state[s].running && c.enable && (idx % 8 == 0)) begin
      state[s].running = 1'b1;
      state[s].n0      = idx;
      state[s].phase   = c.mix_phase;
      state[s].mix_en  = c.mix_en;
      state[s].decim   = 1 << c.decim_log2;
      state[s].shift   = c.shift;
      state[s].pos     = 0;
      if (!lost) expect_starts[s].push_back(idx);
    end
    if (!state[s].running) return;
    if (blanked) expect_blanked[s]++;
    if (!known) begin
      if (!lost) begin
        model_errors++;
        if (model_errors < 5) $display("ERROR model: no data for RF index %0d", idx);
      end
      return;
    end
    begin
      int raw_i;
      int raw_q;
      int mi;
      int mq;
      raw_i = blanked ? 0 : 2 * to_signed(int'(ip[s]), SAMPLE_BITS) + 1;
      raw_q = blanked ? 0 : 2 * to_signed(int'(qp[s]), SAMPLE_BITS) + 1;
      if (state[s].mix_en) begin
        int k;
        k  = int'(state[s].phase[31:29]);
        mi = raw_i * table_c(k) + raw_q * table_s(k);
        mq = raw_q * table_c(k) - raw_i * table_s(k);
      end else begin
        mi = raw_i;
        mq = raw_q;
      end
      state[s].phase = state[s].phase + c.mix_rate;
      if (state[s].pos == 0) begin
        state[s].acc_i = mi;
        state[s].acc_q = mq;
      end else begin
        state[s].acc_i += mi;
        state[s].acc_q += mq;
      end
      state[s].pos++;
      if (state[s].pos == state[s].decim) begin
        cplx4_t v;
        v.i = 4'(requant(state[s].acc_i, state[s].shift));
        v.q = 4'(requant(state[s].acc_q, state[s].shift));
        if (!lost) expect_out[s].push_back('{marker: 1'b0, value: v});
        state[s].pos = 0;
      end
    end
  endtask

  // The blanker runs on every instant since core reset. An instant leaves
  // its delay line when the instant 15 later is taken and reaches the
  // stream in the next clock if blanking is enabled then.
  typedef struct {
    longint index;
    bit     known;
    parts_t i;
    parts_t q;
    bit     detect;
  } line_t;

  task automatic run_model();
    foreach (expect_stops[s]) begin
      expect_stops[s]   = 0;
      expect_blanked[s] = 0;
      state[s]          = '{default: 0};
    end

    for (int s = 0; s < STREAMS; s++) begin
      line_t  line[$];
      int     post_left;
      bit     late_pending;
      longint late_cycle;
      line_t  late;
      bit     late_blanked;
      bit     was_up;
      post_left    = 0;
      late_pending = 1'b0;
      was_up       = 1'b0;

      foreach (log_q[n]) begin
        log_t rec;
        rec = log_q[n];
        if (n > 0 && !log_q[n-1].reset) was_up = 1'b1;

        // a late arrival in a clock with no record of its own
        if (late_pending && late_cycle < longint'(rec.cycle)) begin
          if (log_q[n-1].blank[s].enable) begin
            arrive(s, log_q[n-1].cfg[s], late_cycle, n, late.index, late.known, late.i, late.q,
                   late_blanked);
          end
          late_pending = 1'b0;
        end

        if (rec.reset) begin
          if (was_up && !log_q[n-1].reset) expect_out[s].push_back('{marker: 1'b1, value: '0});
          state[s].running  = 1'b0;
          expect_blanked[s] = 0;
          line.delete();
          post_left    = 0;
          late_pending = 1'b0;
          continue;
        end

        if (state[s].running && !rec.cfg[s].enable) begin
          state[s].running = 1'b0;
          if (!reset_within(longint'(rec.cycle), n + 1)) expect_stops[s]++;
        end

        if (late_pending && late_cycle == longint'(rec.cycle)) begin
          if (rec.blank[s].enable) begin
            arrive(s, rec.cfg[s], late_cycle, n + 1, late.index, late.known, late.i, late.q,
                   late_blanked);
          end
          late_pending = 1'b0;
        end

        if (!rec.instant) continue;
        begin
          line_t now;
          int    level;
          now.index  = longint'(rec.index);
          now.known  = instant_data(n, now.i, now.q);
          level      = magnitude(to_signed(int'(now.i[s]), SAMPLE_BITS))
                     + magnitude(to_signed(int'(now.q[s]), SAMPLE_BITS));
          now.detect = now.known && level >= int'(rec.blank[s].threshold);
          line.push_back(now);
          if (line.size() > BLANK_DELAY) begin
            bit pre_hit;
            pre_hit = 1'b0;
            for (int p = 0; p <= int'(rec.blank[s].pre); p++) pre_hit |= line[p].detect;
            late         = line[0];
            late_blanked = pre_hit || post_left != 0;
            if (line[0].detect) post_left = int'(rec.blank[s].post);
            else if (post_left != 0) post_left--;
            void'(line.pop_front());
            late_pending = 1'b1;
            late_cycle   = longint'(rec.cycle) + 1;
          end
          if (!rec.blank[s].enable) begin
            arrive(s, rec.cfg[s], longint'(rec.cycle), n + 1, now.index, now.known, now.i, now.q,
                   1'b0);
          end
        end
      end
      if (late_pending && log_q.size() != 0 && log_q[$].blank[s].enable) begin
        arrive(s, log_q[$].cfg[s], late_cycle, log_q.size(), late.index, late.known, late.i,
               late.q, late_blanked);
      end
    end

    // compare segment by segment
    for (int s = 0; s < STREAMS; s++) begin
      int a;
      int b;
      a = 0;
      b = 0;
      while (a < expect_out[s].size() || b < outputs[s].size()) begin
        if (a < expect_out[s].size() && b < outputs[s].size()
            && !expect_out[s][a].marker && !outputs[s][b].marker) begin
          if (expect_out[s][a].value !== outputs[s][b].value) begin
            model_errors++;
            if (model_errors < 10) begin
              $display("ERROR model: stream %0d sample %0d is %h, expected %h", s, b,
                       outputs[s][b].value, expect_out[s][a].value);
            end
          end
          samples_compared++;
          a++;
          b++;
        end else if (b < outputs[s].size() && outputs[s][b].marker) begin
          int lost;
          lost = 0;
          while (a < expect_out[s].size() && !expect_out[s][a].marker) begin
            a++;
            lost++;
          end
          if (lost != 0) begin
            model_errors++;
            $display("ERROR model: stream %0d lost %0d samples at a core reset", s, lost);
          end
          if (a < expect_out[s].size()) a++;
          b++;
        end else if (a < expect_out[s].size() && expect_out[s][a].marker) begin
          model_errors++;
          $display("ERROR model: stream %0d missing reset boundary at output %0d", s, b);
          a++;
        end else begin
          model_errors++;
          $display("ERROR model: stream %0d has %0d expected and %0d output samples", s,
                   expect_out[s].size(), outputs[s].size());
          break;
        end
      end
      if (expect_stops[s] != stops[s]) begin
        model_errors++;
        $display("ERROR model: stream %0d %0d stops, expected %0d", s, stops[s],
                 expect_stops[s]);
      end
      if (expect_starts[s].size() != starts[s].size()) begin
        model_errors++;
        $display("ERROR model: stream %0d %0d starts, expected %0d", s, starts[s].size(),
                 expect_starts[s].size());
      end else begin
        foreach (starts[s][n]) begin
          if (starts[s][n] != expect_starts[s][n]) begin
            model_errors++;
            $display("ERROR model: stream %0d start %0d at %0d, expected %0d", s, n,
                     starts[s][n], expect_starts[s][n]);
          end
        end
      end
      if (longint'(blank_count[s]) != expect_blanked[s]) begin
        model_errors++;
        $display("ERROR model: stream %0d BLANK_COUNT %0d, expected %0d", s, blank_count[s],
                 expect_blanked[s]);
      end
    end
    errors += model_errors;
  endtask

  // ---------------------------------------------------------------------------
  // Histogram model
  // ---------------------------------------------------------------------------
  // Windows of LENGTH instants from the first instant after ENABLE rises,
  // with magnitude and negative counts of the raw codes.
  longint windows_compared;

  task automatic run_hist_model();
    for (int s = 0; s < STREAMS; s++) begin
      hist_t  expect_held[$];
      bit     enabled;
      int     position;
      int     length;
      hist_t  fill;
      int     windows;
      enabled  = 1'b0;
      position = 0;
      length   = 0;
      windows  = 0;
      fill     = '0;
      foreach (log_q[n]) begin
        log_t rec;
        bit   en;
        rec = log_q[n];
        if (rec.reset) begin
          enabled  = 1'b0;
          position = 0;
          windows  = 0;
          continue;
        end
        en = rec.hist[s].enable;
        if (en && !enabled) begin
          position = 0;
          windows  = 0;
          fill     = '0;
        end else if (!en) begin
          position = 0;
        end
        if (rec.instant && en && enabled) begin
          parts_t ip;
          parts_t qp;
          int     codes[2];
          if (!instant_data(n, ip, qp)) begin
            model_errors++;
            $display("ERROR hist model: no data for index %0d", rec.index);
          end
          if (position == 0) begin
            fill       = '0;
            fill.start = rec.index[31:0];
            length     = (rec.hist[s].length == 0) ? 1 : int'(rec.hist[s].length);
          end
          codes[0] = to_signed(int'(ip[s]), SAMPLE_BITS);
          codes[1] = to_signed(int'(qp[s]), SAMPLE_BITS);
          for (int c = 0; c < 2; c++) begin
            fill.mag[c][magnitude(codes[c])] = fill.mag[c][magnitude(codes[c])] + 1'b1;
            if (codes[c] < 0) fill.neg[c] = fill.neg[c] + 1'b1;
          end
          position++;
          if (position == length) begin
            windows++;
            fill.windows = 16'(windows);
            fill.valid   = 1'b1;
            expect_held.push_back(fill);
            position = 0;
          end
        end
        enabled = en;
      end

      if (expect_held.size() != held_seen[s].size()) begin
        model_errors++;
        $display("ERROR hist model: stream %0d %0d windows, expected %0d", s,
                 held_seen[s].size(), expect_held.size());
      end
      foreach (expect_held[w]) begin
        if (w < held_seen[s].size()) begin
          windows_compared++;
          if (held_seen[s][w] !== expect_held[w]) begin
            model_errors++;
            if (model_errors < 10) begin
              $display("ERROR hist model: stream %0d window %0d is %h, expected %h", s, w,
                       held_seen[s][w], expect_held[w]);
            end
          end
        end
      end
    end
    errors += model_errors;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic stream_cfg_t random_cfg();
    stream_cfg_t c;
    c.enable     = 1'b1;
    c.mix_en     = $urandom_range(1);
    c.decim_log2 = $urandom_range(3);
    c.shift      = ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'($urandom_range(3));
    c.mix_rate   = $urandom;
    c.mix_phase  = $urandom;
    return c;
  endfunction

  function automatic stream_cfg_t probe_cfg();
    stream_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    return c;
  endfunction

  task automatic clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic core_reset(input int length);
    core_resets++;
    clocks(10);
    rst_n     <= 1'b0;
    cfg       <= '0;
    blank_cfg <= '0;
    hist_cfg  <= '0;
    clocks(length);
    rst_n <= 1'b1;
  endtask

  task automatic sample_reset(input int length, input bit alone);
    @(posedge sclk);
    gap_expect_mask = enabled_now;
    if (enabled_now != '0) gaps_expected++;
    srst_n <= 1'b0;
    repeat (length) @(posedge sclk);
    srst_n <= 1'b1;
    if (alone) sample_resets++;
  endtask

  // random stream activity on the streams in mask
  task automatic churn(input int loops, input logic [STREAMS-1:0] mask);
    for (int n = 0; n < loops; n++) begin
      int s;
      s = $urandom_range(STREAMS - 1);
      clocks($urandom_range(400, 40));
      if (!mask[s]) continue;
      case ($urandom_range(3))
        0: cfg[s].enable <= 1'b0;
        1: cfg[s] <= random_cfg();
        2: cfg[s].mix_rate <= $urandom;
        default: if (!cfg[s].enable) cfg[s] <= random_cfg();
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Constant codes 0 and -1 (levels +1/2 and -1/2) mixed with one phase step
  // per instant, d = 1 and SHIFT = 0. The stream sample y is then the mixed
  // level exactly, so the levels 2y + 1 of every eight consecutive samples
  // sum to zero.
  localparam logic [31:0] LEVELS_RATE = 32'h2000_0000;

  task automatic run_levels();
    source       <= 1'b1;
    backpressure <= 1'b0;
    pb_fixed   = 1'b1;
    pb_percent = 70;
    for (int s = 0; s < STREAMS; s++) begin
      pb_fixed_i[s] = s[0] ? '1 : '0;
      pb_fixed_q[s] = s[1] ? '1 : '0;
    end
    clocks(10);
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg_t c;
      c           = '0;
      c.enable    = 1'b1;
      c.mix_en    = 1'b1;
      c.mix_rate  = LEVELS_RATE;
      c.mix_phase = $urandom;
      cfg[s] <= c;
    end
    clocks(3000);
  endtask

  task automatic check_levels();
    for (int s = 0; s < STREAMS; s++) begin
      int level_i[$];
      int level_q[$];
      int windows;
      foreach (outputs[s][n]) begin
        if (outputs[s][n].marker) fail($sformatf("stream %0d reset in the levels test", s));
        level_i.push_back(2 * int'(signed'(outputs[s][n].value.i)) + 1);
        level_q.push_back(2 * int'(signed'(outputs[s][n].value.q)) + 1);
      end
      windows = 0;
      for (int n = 0; n + 8 <= level_i.size(); n++) begin
        int sum_i;
        int sum_q;
        sum_i = 0;
        sum_q = 0;
        for (int k = 0; k < 8; k++) begin
          sum_i += level_i[n+k];
          sum_q += level_q[n+k];
        end
        if (sum_i != 0 || sum_q != 0) begin
          fail($sformatf("stream %0d samples %0d to %0d: level sums %0d, %0d over a phase cycle",
                         s, n, n + 7, sum_i, sum_q));
        end
        windows++;
      end
      if (windows < 1000) fail($sformatf("stream %0d: only %0d phase cycles checked", s, windows));
    end
  endtask

  task automatic run_playback();
    source       <= 1'b1;
    backpressure <= 1'b0;
    pb_percent = 100;
    clocks(10);
    for (int s = 0; s < STREAMS; s++) cfg[s] <= random_cfg();
    clocks(200);
    // one beat per clock
    begin
      longint earlier;
      earlier = beats_accepted;
      clocks(1000);
      if (beats_accepted - earlier != 1000) begin
        fail($sformatf("%0d beats in 1000 clocks", beats_accepted - earlier));
      end
    end
    churn(30, '1);

    // backpressure from held streams
    backpressure <= 1'b1;
    pb_percent = 80;
    for (int n = 0; n < 200; n++) begin
      hold <= STREAMS'($urandom) & STREAMS'($urandom);
      clocks($urandom_range(20, 1));
    end
    hold <= '0;
    backpressure <= 1'b0;
    churn(10, '1);

    // core reset in mid-traffic, beat offered in the first clock after it
    pb_percent = 100;
    for (int n = 0; n < 3; n++) begin
      core_reset(3 + n);
      source <= 1'b1;
      clocks($urandom_range(30, 5));
      for (int s = 0; s < STREAMS; s++) cfg[s] <= random_cfg();
      churn(8, '1);
    end
    pb_percent = 60;
    churn(20, '1);
  endtask

  function automatic blank_cfg_t random_blank(input bit enable);
    blank_cfg_t b;
    b.enable    = enable;
    b.threshold = 4'($urandom_range(15, 9));
    b.pre       = 4'($urandom_range(15));
    b.post      = ($urandom_range(3) == 0) ? 16'($urandom_range(300)) : 16'($urandom_range(12));
    return b;
  endfunction

  // Blanking on three streams, the fourth straight, settings changed live
  task automatic run_blank();
    source       <= 1'b1;
    backpressure <= 1'b0;
    pb_percent = 100;
    clocks(10);
    for (int s = 0; s < STREAMS; s++) blank_cfg[s] <= random_blank(s != 3);
    blank_cfg[0].pre <= 4'd15;
    clocks(60);
    for (int s = 0; s < STREAMS; s++) cfg[s] <= random_cfg();
    for (int n = 0; n < 40; n++) begin
      int s;
      s = $urandom_range(STREAMS - 1);
      clocks($urandom_range(400, 40));
      pb_percent = $urandom_range(100, 30);
      case ($urandom_range(4))
        0: cfg[s].enable <= 1'b0;
        1: if (!cfg[s].enable) cfg[s] <= random_cfg();
        2: begin
          blank_cfg[s].threshold <= 4'($urandom_range(15, 8));
          blank_cfg[s].pre       <= 4'($urandom_range(15));
        end
        3: blank_cfg[s].post <= 16'($urandom_range(60));
        default: cfg[s].mix_rate <= $urandom;
      endcase
    end

    // blanking enables changed only with the streams stopped
    cfg <= '0;
    clocks(100);
    for (int s = 0; s < STREAMS; s++) blank_cfg[s] <= random_blank(s != 0);
    clocks(100);
    for (int s = 0; s < STREAMS; s++) cfg[s] <= random_cfg();
    churn(25, '1);
  endtask

  // Histograms with lengths from 0 up, restarts and live length changes
  task automatic run_hist();
    source       <= 1'b1;
    backpressure <= 1'b0;
    pb_percent = 90;
    clocks(10);
    for (int s = 0; s < STREAMS; s++) begin
      cfg[s]       <= random_cfg();
      blank_cfg[s] <= random_blank(s == 1);
    end
    hist_cfg[0] <= '{enable: 1'b1, length: 16'd0};
    hist_cfg[1] <= '{enable: 1'b1, length: 16'd1};
    hist_cfg[2] <= '{enable: 1'b1, length: 16'd250};
    hist_cfg[3] <= '{enable: 1'b1, length: 16'd37};
    clocks(2000);
    for (int n = 0; n < 40; n++) begin
      int s;
      s = $urandom_range(STREAMS - 1);
      clocks($urandom_range(700, 20));
      pb_percent = $urandom_range(100, 20);
      case ($urandom_range(3))
        0: hist_cfg[s].enable <= !hist_cfg[s].enable;
        1: hist_cfg[s].length <= 16'($urandom_range(400));
        2: hist_cfg[s] <= '{enable: 1'b1, length: 16'($urandom_range(3))};
        default: hist_cfg[s].enable <= 1'b0;
      endcase
    end
    hist_cfg[0] <= '{enable: 1'b1, length: 16'd65535};
    clocks(3000);
  endtask

  // Resets in quick pairs, so that the second one meets the end of the clear
  // handshake of the first
  task automatic pair_core_reset();
    core_resets++;
    @(posedge clk);
    rst_n     <= 1'b0;
    cfg       <= '0;
    blank_cfg <= '0;
    hist_cfg  <= '0;
    clocks($urandom_range(3, 1));
    rst_n <= 1'b1;
  endtask

  task automatic run_reset_pairs();
    source       <= 1'b0;
    backpressure <= 1'b1;
    pb_percent = 100;
    rf_percent = 100;
    clocks(50);
    for (int n = 0; n < 36; n++) begin
      int gap;
      cfg[PROBE_HI] <= probe_cfg();
      cfg[PROBE_LO] <= probe_cfg();
      clocks(40);
      cfg[0] <= random_cfg();
      cfg[1] <= random_cfg();
      churn(2, 4'b0011);
      gap = $urandom_range(80);
      case (n % 3)
        0: begin
          pair_core_reset();
          clocks(gap);
          pair_core_reset();
        end
        1: begin
          pair_core_reset();
          repeat (gap / 4) @(posedge sclk);
          sample_reset($urandom_range(3, 1), 1'b1);
        end
        default: begin
          sample_reset($urandom_range(3, 1), 1'b1);
          repeat (gap / 4) @(posedge sclk);
          sample_reset($urandom_range(3, 1), 1'b1);
        end
      endcase
      clocks(60);
    end
    cfg[PROBE_HI] <= probe_cfg();
    cfg[PROBE_LO] <= probe_cfg();
    clocks(60);
    cfg[0] <= random_cfg();
    cfg[1] <= random_cfg();
    churn(6, 4'b0011);
  endtask

  task automatic run_rf();
    source       <= 1'b0;
    backpressure <= 1'b1;
    pb_percent = 100;
    rf_percent = 100;
    clocks(50);
    cfg[PROBE_HI] <= probe_cfg();
    cfg[PROBE_LO] <= probe_cfg();
    clocks(100);
    cfg[0] <= random_cfg();
    cfg[1] <= random_cfg();
    churn(20, 4'b0011);

    // sample-domain reset alone, several lengths
    for (int n = 0; n < 3; n++) begin
      longint index_before;
      sample_reset(1 + 3 * n, 1'b1);
      index_before = expect_index;
      churn(6, 4'b0011);
      if (expect_index <= index_before) fail("core index did not continue after sample reset");
    end
    rf_percent = 70;
    churn(10, 4'b0011);

    // core reset alone, strobe in the first sample clock after it
    rf_percent = 100;
    for (int n = 0; n < 2; n++) begin
      core_reset(2 + 5 * n);
      clocks(20);
      cfg[PROBE_HI] <= probe_cfg();
      cfg[PROBE_LO] <= probe_cfg();
      clocks(60);
      cfg[0] <= random_cfg();
      cfg[1] <= random_cfg();
      churn(8, 4'b0011);
    end

    // both resets overlapping, host settings already cleared
    cfg <= '0;
    clocks(10);
    fork
      core_reset(6);
      sample_reset(2, 1'b0);
    join
    clocks(20);
    cfg[PROBE_HI] <= probe_cfg();
    cfg[PROBE_LO] <= probe_cfg();
    clocks(60);
    cfg[0] <= random_cfg();
    cfg[1] <= random_cfg();
    churn(8, 4'b0011);
  endtask

  // Pass-through streams that stay enabled across core resets, so the first
  // instant after every reset reaches a stream output
  task automatic keep_core_reset(input int length);
    core_resets++;
    @(posedge clk);
    rst_n <= 1'b0;
    clocks(length);
    rst_n <= 1'b1;
  endtask

  task automatic strobe_resets(input int rounds);
    for (int n = 0; n < rounds; n++) begin
      rf_percent = (n % 3 == 0) ? 100 : int'($urandom_range(90, 15));
      clocks($urandom_range(1500, 400));
      case ($urandom_range(4))
        0: sample_reset($urandom_range(4, 1), 1'b1);
        1: keep_core_reset($urandom_range(6, 1));
        2: fork
          keep_core_reset($urandom_range(8, 1));
          sample_reset($urandom_range(3, 1), 1'b0);
        join
        3: begin
          sample_reset($urandom_range(2, 1), 1'b1);
          repeat ($urandom_range(20, 2)) @(posedge sclk);
          sample_reset($urandom_range(2, 1), 1'b1);
        end
        default: begin
          keep_core_reset($urandom_range(3, 1));
          repeat ($urandom_range(20, 2)) @(posedge sclk);
          sample_reset($urandom_range(3, 1), 1'b1);
        end
      endcase
    end
  endtask

  // The blanker sees every instant, so its threshold is kept out of reach
  // from the start. The streams are enabled after the power-up gap flag.
  task automatic run_strobes();
    blank_cfg_t clear_path;
    source       <= 1'b0;
    backpressure <= 1'b1;
    pb_percent = 0;
    rf_percent = 100;
    clear_path           = '0;
    clear_path.threshold = '1;
    for (int s = 0; s < STREAMS; s++) blank_cfg[s] <= clear_path;
    clocks(50);
    for (int s = 0; s < STREAMS; s++) cfg[s] <= probe_cfg();
    clocks(400);
    strobe_resets(60);

    // The same through the blanker's delay line
    cfg <= '0;
    clocks(50);
    clear_path.enable = 1'b1;
    for (int s = 0; s < STREAMS; s++) blank_cfg[s] <= clear_path;
    clocks(50);
    for (int s = 0; s < STREAMS; s++) cfg[s] <= probe_cfg();
    clocks(400);
    strobe_resets(60);
    rf_percent = 100;
    clocks(400);
  endtask

  // ---------------------------------------------------------------------------
  // Strobe of every RF instant
  // ---------------------------------------------------------------------------
  // The flagged instant of a restart is sample-domain index zero, so an RF
  // instant with core index c carries the strobe written with index
  // c - OFFSET of its restart. The restart is the last one whose first write
  // precedes the flagged instant, because the FIFOs drop or deliver every
  // word of a restart before the next one writes.
  longint flagged_instants;
  longint flagged_checked;
  longint strobes_checked;
  bit     flagged_key[longint];

  task automatic map_strobes();
    int     epoch;
    int     last_epoch;
    longint base;
    bit     in_epoch;
    epoch      = -1;
    last_epoch = -1;
    base       = 0;
    in_epoch   = 1'b0;
    foreach (log_q[n]) begin
      log_t   rec;
      longint key;
      longint position;
      longint limit;
      rec = log_q[n];
      if (rec.reset) begin
        in_epoch = 1'b0;
        continue;
      end
      if (!rec.instant || rec.playback) continue;
      key = strobe_key(rec.segment, rec.index);
      if (offset_keys.exists(key)) begin
        int found;
        found = -1;
        foreach (epoch_cycle[e]) if (epoch_cycle[e] < longint'(rec.cycle)) found = e;
        if (found < 0 || found <= last_epoch) begin
          fail($sformatf("flagged instant %0d matches no new restart of the sample side",
                         rec.index));
          in_epoch = 1'b0;
          continue;
        end
        epoch      = found;
        last_epoch = found;
        base       = longint'(rec.index);
        in_epoch   = 1'b1;
        flagged_instants++;
        flagged_key[key] = 1'b1;
      end else if (!in_epoch || reset_within(longint'(rec.cycle), n + 1)) begin
        // a flag whose offset pulse a core reset cut short is not seen
        if (!reset_within(longint'(rec.cycle), n + 1)) begin
          fail($sformatf("RF instant %0d before any flagged instant", rec.index));
        end
        continue;
      end
      position = longint'(epoch_start[epoch]) + longint'(rec.index) - base;
      limit    = (epoch + 1 < epoch_start.size()) ? epoch_start[epoch+1] : write_strobe.size();
      if (position >= limit) begin
        fail($sformatf("RF instant %0d past the %0d strobes written in its restart", rec.index,
                       limit - epoch_start[epoch]));
      end else begin
        exact_strobe[key] = write_strobe[position];
      end
    end
  endtask

  // Stream outputs of pass-through streams against each strobe's I and Q
  task automatic check_strobe_outputs();
    foreach (pass_out[n]) begin
      longint key;
      parts_t ip;
      parts_t qp;
      cplx4_t want;
      int     s;
      s   = int'(pass_out[n].stream);
      key = strobe_key(int'(pass_out[n].segment), pass_out[n].index);
      if (!exact_strobe.exists(key)) begin
        fail($sformatf("stream %0d output for index %0d with no strobe written", s,
                       pass_out[n].index));
        continue;
      end
      rf_strobe_data(exact_strobe[key], ip, qp);
      want.i = 4'(to_signed(int'(ip[s]), SAMPLE_BITS));
      want.q = 4'(to_signed(int'(qp[s]), SAMPLE_BITS));
      if (pass_out[n].value !== want) begin
        fail($sformatf("stream %0d index %0d of segment %0d is %h, strobe %0d gives %h", s,
                       pass_out[n].index, pass_out[n].segment, pass_out[n].value,
                       exact_strobe[key], want));
      end
      strobes_checked++;
      if (s == 0 && flagged_key.exists(key)) flagged_checked++;
    end
  endtask

  // Probe streams against the strobe of each instant
  task automatic check_probe_strobes();
    foreach (idx_to_strobe[key]) begin
      if (!exact_strobe.exists(key)) begin
        fail($sformatf("probe instant %0d with no strobe written", key & ((64'd1 << SIDX_W) - 1)));
      end else if (exact_strobe[key] != idx_to_strobe[key]) begin
        fail($sformatf("instant %0d carries strobe %0d, expected strobe %0d",
                       key & ((64'd1 << SIDX_W) - 1), idx_to_strobe[key], exact_strobe[key]));
      end else begin
        strobes_checked++;
        if (flagged_key.exists(key)) flagged_checked++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RF sequence checks
  // ---------------------------------------------------------------------------
  // Consecutive RF instants carry consecutive strobes, except across a reset,
  // after which the first one is newer than every dropped strobe and carries
  // the recorded offset.
  task automatic check_rf_sequence(input bit pairs);
    longint prev_index;
    longint prev_strobe;
    longint segments;
    segments = 0;
    prev_index = -1;
    prev_strobe = -1;
    foreach (log_q[n]) begin
      if (log_q[n].reset) begin
        prev_index = -1;
        continue;
      end
      if (!log_q[n].instant || log_q[n].playback) continue;
      if (!idx_to_strobe.exists(strobe_key(log_q[n].segment, log_q[n].index))) begin
        prev_index = -1;
        continue;
      end
      begin
        longint g;
        g = idx_to_strobe[strobe_key(log_q[n].segment, log_q[n].index)];
        if (prev_index >= 0 && g != prev_strobe + 1) begin
          if (!restart_between(prev_strobe, g)) begin
            fail($sformatf("RF strobe %0d follows %0d with no reset", g, prev_strobe));
          end else begin
            segments++;
            if (!offset_recorded(longint'(log_q[n].index))) begin
              fail($sformatf("no offset recorded for restart at index %0d", log_q[n].index));
            end
          end
        end
        prev_index  = longint'(log_q[n].index);
        prev_strobe = g;
      end
    end
    if (pairs ? (segments > sample_resets || segments == 0) : (segments != sample_resets)) begin
      fail($sformatf("%0d restarts seen in the RF sequence, %0d sample resets", segments,
                     sample_resets));
    end
  endtask

  longint reset_drop[$];   // last strobe dropped in each sample reset
  logic   srst_n_prev;

  function automatic bit restart_between(input longint earlier, input longint later);
    foreach (reset_drop[n]) begin
      if (reset_drop[n] > earlier && reset_drop[n] < later) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit offset_recorded(input longint at);
    foreach (offsets_seen[n]) if (offsets_seen[n] == at) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge sclk) begin
    if (!srst_n) begin
      if (srst_n_prev) reset_drop.push_back(-1);
      if (rf_valid && reset_drop.size() != 0) reset_drop[$] = pending_strobe;
    end
    srst_n_prev <= srst_n;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "playback";
    watchdog_limit   = 2_000_000;
    errors           = 0;
    model_errors     = 0;
    cycle            = 0;
    strobe_count     = 0;
    gap_events       = 0;
    gaps_expected    = 0;
    core_resets      = 0;
    segment          = 0;
    been_up          = 1'b0;
    rst_n_prev       = 1'b0;
    srst_n_prev      = 1'b0;
    sample_resets    = 0;
    beats_accepted   = 0;
    pb_fixed         = 1'b0;
    samples_compared = 0;
    flagged_instants = 0;
    flagged_checked  = 0;
    strobes_checked  = 0;
    windows_compared = 0;
    expect_index     = 0;
    probe_on         = 1'b0;
    rf_percent       = 100;
    pb_percent       = 0;
    for (int s = 0; s < STREAMS; s++) stops[s] = 0;
    rst_n        = 1'b0;
    srst_n       = 1'b0;
    source       = 1'b0;
    backpressure = 1'b1;
    hold         = '0;
    cfg          = '0;
    blank_cfg    = '0;
    hist_cfg     = '0;
    pb_valid     = 1'b0;
    rf_valid     = 1'b0;
    repeat (6) @(posedge sclk);
    srst_n <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "playback": run_playback();
      "blank":    run_blank();
      "hist":     run_hist();
      "rf": begin
        if (SAMPLE_BITS != 4) fail("the RF test needs SAMPLE_BITS = 4 for its probes");
        run_rf();
      end
      "reset_pairs": begin
        if (SAMPLE_BITS != 4) fail("the RF test needs SAMPLE_BITS = 4 for its probes");
        run_reset_pairs();
      end
      "strobes":  run_strobes();
      "levels":   run_levels();
      default: fail({"unknown test ", test_name});
    endcase
    pb_percent = 0;
    rf_percent = 0;
    clocks(200);
    map_strobes();
    if (test_name == "rf" || test_name == "reset_pairs") begin
      check_probe_strobes();
      if (strobes_checked < 2000) fail($sformatf("only %0d probe strobes checked", strobes_checked));
    end
    if (test_name == "strobes") begin
      check_strobe_outputs();
      if (strobes_checked < 50000) fail($sformatf("only %0d strobe samples checked", strobes_checked));
      // the flagged instant of a restart a core reset cuts short is not output
      if (flagged_instants < 40 || flagged_checked + core_resets < flagged_instants) begin
        fail($sformatf("%0d of %0d flagged instants checked at the stream outputs",
                       flagged_checked, flagged_instants));
      end
    end
    if (test_name == "levels") check_levels();
    run_model();
    run_hist_model();
    if (test_name == "reset_pairs") begin
      // a reset that follows closely can come before the restart is seen
      check_rf_sequence(1'b1);
      if (offsets_seen.size() > 1 + sample_resets + core_resets || offsets_seen.size() < 10) begin
        fail($sformatf("%0d offsets recorded for %0d restarts", offsets_seen.size(),
                       1 + sample_resets + core_resets));
      end
    end
    if (test_name == "rf") begin
      check_rf_sequence(1'b0);
      // one offset after power-up and one after every later restart
      if (offsets_seen.size() != 1 + sample_resets + core_resets) begin
        fail($sformatf("%0d offsets recorded, expected %0d", offsets_seen.size(),
                       1 + sample_resets + core_resets));
      end
      if (gap_events != gaps_expected || gaps_expected == 0) begin
        fail($sformatf("%0d gap pulses, %0d expected", gap_events, gaps_expected));
      end
    end
    if (samples_compared < 1000) fail($sformatf("only %0d samples compared", samples_compared));
    if (test_name == "hist" && windows_compared < 100) begin
      fail($sformatf("only %0d histogram windows compared", windows_compared));
    end
    if (test_name == "blank") begin
      for (int s = 0; s < 3; s++) begin
        if (expect_blanked[s] < 20) fail($sformatf("stream %0d blanked only %0d instants", s,
                                                   expect_blanked[s]));
      end
    end
    if (errors == 0) begin
      $display("PASS %s: %0d samples compared, %0d instants logged, %0d offsets, %0d cycles",
               test_name, samples_compared, log_q.size(), offsets_seen.size(), cycle);
      $display("%0d strobe checks, %0d of %0d flagged instants checked, %0d writes", strobes_checked,
               flagged_checked, flagged_instants, write_strobe.size());
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
