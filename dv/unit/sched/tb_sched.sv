// =============================================================================
// tb_sched.sv : scheduler tests against a channel model
// =============================================================================

`define CHK(cond, msg) \
  if (cond) dgn_tb_pkg::checks++; \
  else dgn_tb_pkg::check(1'b0, msg);

// Model functions take whole records and read only some of their fields.
/* verilator lint_off UNUSEDSIGNAL */

module tb_sched #(
    parameter int CHANNELS = 64,
    parameter int STREAMS  = 4
);

  import dgn_pkg::*;
  import dgn_tb_pkg::*;

  localparam int     WATCHDOG = 8_000_000;
  localparam longint PROMPT   = 80;   // clocks allowed for a command on an idle channel
  localparam longint LATENCY  = 4;    // dispatch decision to lane register
  localparam longint NEVER    = 64'h7fff_ffff_ffff_ffff;
  localparam longint NO_TICK  = 64'h0000_ffff_ffff_ffff;  // next tick index of no tick

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  logic                              cmd_valid;
  logic                              cmd_ready;
  cmd_t                              cmd;
  logic                              cmd_refused;
  cmd_op_e                           cmd_refused_op;
  logic                              rb_valid;
  ch_t                               rb_channel;
  logic       [15:0][31:0]           rb_words;
  logic                              chctl_valid;
  logic                              chctl_ready;
  chctl_t                            chctl;
  logic       [   LANES-1:0]         disp_valid;
  logic       [   LANES-1:0]         disp_ready;
  dispatch_t  [   LANES-1:0]         disp;
  logic       [   LANES-1:0]         wb_valid;
  logic       [   LANES-1:0]         wb_ready;
  writeback_t [   LANES-1:0]         wb;
  logic                              upd_valid;
  logic                              upd_ready;
  loop_update_t                      upd;
  logic                              sync_done_valid;
  ch_t                               sync_done_channel;
  blk_t       [ STREAMS-1:0]         wblock;
  blk_t       [ STREAMS-1:0]         release_block;
  logic       [ STREAMS-1:0]         release_valid;
  logic       [ STREAMS-1:0]         stream_running;
  sidx_t      [ STREAMS-1:0]         stream_start;
  logic       [ STREAMS-1:0][1:0]    stream_decim;
  sidx_t                             tick_index;
  logic       [15:0]                 tick_num;
  logic                              tick_enable;
  logic       [31:0]                 tick_period;
  logic       [CHANNELS-1:0]         active;
  stream_t    [CHANNELS-1:0]         ch_stream;
  logic                              err_valid;
  logic                              err_ready;
  rec_t                              err;
  ch_status_t [CHANNELS-1:0]         ch_status;
  logic       [CHANNELS-1:0]         overrun_pulse;
  logic       [47:0]                 util_busy;
  logic       [47:0]                 util_elapsed;
  logic                              util_clear;
  logic       [   LANES-1:0]         lane_busy;
  logic                              irq_overrun;
  logic                              irq_readback;

  dgn_sched #(
      .CHANNELS(CHANNELS),
      .STREAMS (STREAMS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cmd_valid         (cmd_valid),
      .o_cmd_ready         (cmd_ready),
      .i_cmd               (cmd),
      .o_cmd_refused       (cmd_refused),
      .o_cmd_refused_op    (cmd_refused_op),
      .o_rb_valid          (rb_valid),
      .o_rb_channel        (rb_channel),
      .o_rb_words          (rb_words),
      .o_chctl_valid       (chctl_valid),
      .i_chctl_ready       (chctl_ready),
      .o_chctl             (chctl),
      .o_disp_valid        (disp_valid),
      .i_disp_ready        (disp_ready),
      .o_disp              (disp),
      .i_wb_valid          (wb_valid),
      .o_wb_ready          (wb_ready),
      .i_wb                (wb),
      .i_upd_valid         (upd_valid),
      .o_upd_ready         (upd_ready),
      .i_upd               (upd),
      .o_sync_done_valid   (sync_done_valid),
      .o_sync_done_channel (sync_done_channel),
      .i_wblock            (wblock),
      .o_release           (release_block),
      .o_release_valid     (release_valid),
      .i_stream_running    (stream_running),
      .i_stream_start_index(stream_start),
      .i_stream_decim      (stream_decim),
      .i_next_tick_index   (tick_index),
      .i_next_tick_num     (tick_num),
      .i_tick_enable       (tick_enable),
      .i_tick_period       (tick_period),
      .o_active            (active),
      .o_ch_stream         (ch_stream),
      .o_err_valid         (err_valid),
      .i_err_ready         (err_ready),
      .o_err               (err),
      .o_ch_status         (ch_status),
      .o_overrun_pulse     (overrun_pulse),
      .o_util_busy         (util_busy),
      .o_util_elapsed      (util_elapsed),
      .i_util_clear        (util_clear),
      .i_lane_busy         (lane_busy),
      .o_irq_overrun       (irq_overrun),
      .o_irq_readback      (irq_readback)
  );

  dgn_tb_watchdog #(
      .CYCLES(WATCHDOG)
  ) u_watchdog (
      .i_clk(clk)
  );

  // ===========================================================================
  // Channel model
  // ===========================================================================
  longint      now;
  bit          m_active     [CHANNELS];
  bit          m_configured [CHANNELS];
  bit          m_in_flight  [CHANNELS];
  bit          m_overrun    [CHANNELS];
  bit          m_started    [CHANNELS];
  bit          m_priv_known [CHANNELS];
  session_t    m_session    [CHANNELS];
  gen_t        m_gen        [CHANNELS];
  int          m_owed       [CHANNELS];
  blk_t        m_next_block [CHANNELS];
  ctx_t        m_ctx        [CHANNELS];
  ch_cfg_t     m_cfg        [CHANNELS];
  bit          m_slot_valid [CHANNELS];
  logic [31:0] m_slot_carr  [CHANNELS];
  logic [31:0] m_slot_code  [CHANNELS];
  logic [31:0] m_slot_step  [CHANNELS];
  int          m_slot_sec0  [CHANNELS];
  int          m_slot_sec1  [CHANNELS];
  int          m_slot_m0    [CHANNELS];
  int          m_slot_m1    [CHANNELS];
  bit          m_slot_sync  [CHANNELS];
  bit          m_slot_half  [CHANNELS];
  longint      m_report_at  [CHANNELS];
  int          m_blocks     [CHANNELS];
  int          m_dispatches [CHANNELS];
  bit          m_stale_due  [CHANNELS];
  longint      m_last_result[CHANNELS];
  longint      m_last_disp  [CHANNELS];

  // Expected error records
  typedef struct {
    err_code_e code;
    int        channel;
    session_t  session;
    cmd_op_e   op;
    blk_t      block;
  } exp_err_t;

  exp_err_t exp_errs[$];
  int       overruns_seen;
  int       reports_seen;
  int       refusals_seen;
  int       readbacks_seen;

  // ===========================================================================
  // Stimulus state
  // ===========================================================================
  // Ring
  blk_t   w_now     [STREAMS];
  int     w_period  [STREAMS];
  bit     w_hold    [STREAMS];
  longint w_next    [STREAMS];
  blk_t   w_hist    [STREAMS][8];

  // Lanes
  dispatch_t  lane_q      [LANES][$];
  writeback_t lane_wbq    [LANES][$];
  longint     lane_wb_at  [LANES][$];
  bit         lane_proc   [LANES];
  int         lane_left   [LANES];
  dispatch_t  lane_cur    [LANES];
  int         lane_dumps  [LANES];
  bit         lane_seen   [LANES];
  bit         lane_started[LANES];
  longint     lane_idle   [LANES];
  bit         lane_block  [LANES];
  int         lane_min;
  int         lane_max;
  int         drain_min;
  int         drain_max;
  int         dumps_min;
  int         dumps_max;
  bit         count_idle;

  // Loop processor
  typedef struct {
    longint       due;
    loop_update_t upd;
  } pending_t;

  pending_t     loop_q[$];
  loop_update_t upd_delay[2][$];
  int           lat_min;
  int           lat_max;
  int           apply_pct;
  int           oldgen_pct;
  int           flag_pct;

  // Planned blocks of a channel: the results its dumps give and the carrier
  // phase its write-back carries, taken in place of random values
  typedef struct packed {
    logic [2:0]  count;
    logic [3:0]  apply;
    logic [3:0]  old_gen;
    logic [3:0]  sync;
    logic [3:0]  half_step;
    logic [31:0] cycles;
    logic [31:0] phase;
  } plan_t;

  plan_t plan_q      [CHANNELS][$];
  plan_t lane_plan   [LANES];
  bit    lane_planned[LANES];

  // Dispatches of a channel: the carrier phase before and as dispatched,
  // and whether a sync report preceded it
  typedef struct packed {
    logic [63:0] stored;
    logic [63:0] sent;
    logic        report;
  } disp_log_t;

  disp_log_t disp_log[CHANNELS][$];

  // Stale write-back requested for a channel's next finished block
  bit     stale_mark[CHANNELS];

  // Tick arrivals placed around a derivation, with the channel's place in the
  // set. The time base leaves out a channel whose stream starts after the tick.
  typedef struct {
    int          at;
    sidx_t       index;
    logic [15:0] num;
    bit          member;
  } arrival_t;

  // Readback tick words taken as read rather than checked against the model
  bit                rb_tick_capture;
  logic [2:0][31:0]  rb_tick_words;

  // Commands
  cmd_t   cmd_q[$];
  bit     head_new;
  longint head_since;
  longint head_deadline;
  bit     head_effect;
  bit     chctl_seen;
  int     chctl_pct;
  int     err_pct;
  int     cmds_done;
  bit     trace;

  // ===========================================================================
  // Specification helpers
  // ===========================================================================
  function automatic ch_cfg_t decode_cfg(input shadow_t s);
    ch_cfg_t c;
    c.stream     = s[0][1:0];
    c.pair       = s[0][2];
    c.boc_en     = s[0][5];
    c.boc_cos    = s[0][6];
    c.boc_ratio  = s[0][11:7];
    c.code_len   = s[1][13:0];
    c.integ      = s[1][20:16];
    c.data_integ = s[1][28:24];
    c.spacing1   = s[2][10:0];
    c.spacing2   = s[2][26:16];
    for (int k = 0; k < 2; k++) begin
      c.comp[k].src      = code_src_e'(s[0][3+k]);
      c.comp[k].a_taps   = s[3+3*k][13:0];
      c.comp[k].a_len    = s[3+3*k][19:16];
      c.comp[k].b_len    = s[3+3*k][23:20];
      c.comp[k].b_taps   = s[4+3*k][13:0];
      c.comp[k].a_init   = s[5+3*k][13:0];
      c.comp[k].b_init   = s[5+3*k][29:16];
      c.comp[k].mem_base = (k == 0) ? s[9][13:0] : s[9][29:16];
      c.comp[k].sec_base = s[10+k][13:0];
      c.comp[k].sec_len  = s[10+k][26:16];
    end
    return c;
  endfunction

  function automatic bit bad_spacing(input int d);
    return d < 52 || d > 1024;
  endfunction

  function automatic bit cfg_refused(input shadow_t s);
    ch_cfg_t c;
    bit      bad;
    c   = decode_cfg(s);
    bad = int'(c.stream) >= STREAMS || c.code_len < 5;
    bad = bad || c.integ == 0 || c.integ > 20;
    bad = bad || (c.pair && (c.data_integ == 0 || c.data_integ > 20));
    bad = bad || bad_spacing(int'(c.spacing1)) || bad_spacing(int'(c.spacing2));
    for (int k = 0; k < 2; k++) begin
      bad = bad || c.comp[k].sec_len == 0 || c.comp[k].sec_len > 1024;
      if (c.comp[k].src == SRC_LFSR) begin
        bad = bad || c.comp[k].a_len == 0 || c.comp[k].a_len > 14;
        bad = bad || c.comp[k].b_len == 0 || c.comp[k].b_len > 14;
      end
    end
    bad = bad || (c.boc_en && c.boc_ratio == 0);
    return bad;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Lengths favour small values, so sums meet the modulus often
  function automatic int pick_length(input int high);
    case ($urandom_range(0, 3))
      0:       return rand_range(1, 4);
      1:       return (high >= 20) ? 20 : high;
      2:       return high;
      default: return rand_range(1, high);
    endcase
  endfunction

  function automatic int pick_delta(input int length);
    return ($urandom_range(0, 2) == 0) ? length - 1 : rand_range(0, length - 1);
  endfunction

  // A valid configuration on one stream
  function automatic shadow_t cfg_words(input int stream);
    shadow_t s;
    int      length;
    int      integ;
    int      data_integ;
    for (int i = 0; i < SHADOW_WORDS; i++) begin
      s[i] = $urandom();
    end
    length     = rand_range(1, 16383);
    integ      = pick_length(20);
    data_integ = pick_length(20);
    s[0]       = {20'd0, 5'(rand_range(1, 31)), 1'($urandom), 1'($urandom), 1'($urandom),
                  1'($urandom), 1'($urandom), 2'(stream)};
    s[1]       = {3'd0, 5'(data_integ), 3'd0, 5'(integ), 2'd0, 14'(length)};
    s[2]       = {5'd0, 11'(rand_range(52, 1024)), 5'd0, 11'(rand_range(52, 1024))};
    s[3]       = {8'd0, 4'(rand_range(1, 14)), 4'(rand_range(1, 14)), 2'd0, 14'($urandom)};
    s[6]       = {8'd0, 4'(rand_range(1, 14)), 4'(rand_range(1, 14)), 2'd0, 14'($urandom)};
    s[10]      = {5'd0, 11'(pick_length(1024)), 2'd0, 14'($urandom)};
    s[11]      = {5'd0, 11'(pick_length(1024)), 2'd0, 14'($urandom)};
    return s;
  endfunction

  // Highest code rate START accepts: n * P * c <= 30 * L * 2^22 and
  // c < 31 * 2^27 for n memory components of P words per code period
  function automatic longint rate_max(input ch_cfg_t c);
    longint length = longint'(c.code_len);
    longint words = length / 64 + ((length % 64 != 0) ? 2 : 0);
    longint n = longint'(c.comp[0].src == SRC_MEMORY) +
                longint'(c.pair && c.comp[1].src == SRC_MEMORY);
    longint limit = (longint'(31) << 27) - 1;
    if (n == 0) return 64'hFFFF_FFFF;
    if ((30 * length * (longint'(1) << 22)) / (n * words) < limit) begin
      limit = (30 * length * (longint'(1) << 22)) / (n * words);
    end
    return limit;
  endfunction

  // Start values that respect the channel's lengths and code memory bound
  function automatic shadow_t start_words(input ch_cfg_t c, input blk_t block);
    shadow_t s;
    for (int i = 0; i < SHADOW_WORDS; i++) begin
      s[i] = $urandom();
    end
    s[14] = 32'(longint'(s[14]) % (rate_max(c) + 1));
    s[16] = {6'd0, 10'(rand_range(0, int'(c.comp[0].sec_len) - 1)), 2'd0,
             14'(rand_range(0, int'(c.code_len) - 1))};
    s[17] = {3'd0, 5'(rand_range(0, int'(c.data_integ) - 1)), 3'd0,
             5'(rand_range(0, int'(c.integ) - 1)), 6'd0,
             10'(rand_range(0, int'(c.comp[1].sec_len) - 1))};
    s[18] = block[31:0];
    return s;
  endfunction

  function automatic cmd_t make_cmd(input cmd_op_e op, input int channel, input shadow_t s,
                                    input bit at_block);
    cmd_t c;
    c.op             = op;
    c.channel        = ch_t'(channel);
    c.start_at_block = at_block;
    c.shadow         = s;
    return c;
  endfunction

  function automatic blk_t w_of(input int stream);
    return w_now[stream];
  endfunction

  // Next tick of a channel of stream s at block b, derived from the time
  // base's next tick as it stands. A start sample more than a period beyond
  // it, ticks disabled or a stopped stream give the value of no tick.
  function automatic logic [63:0] derive_tick(input int s, input blk_t block);
    sidx_t       first;
    sidx_t       tick;
    logic [15:0] number;
    first  = stream_start[s] + (sidx_t'(block) << (10 + int'(stream_decim[s])));
    tick   = tick_index;
    number = tick_num;
    if (!tick_enable || !stream_running[s] || tick + sidx_t'(tick_period) < first) begin
      return {48'hffff_ffff_ffff, 16'd0};
    end
    if (tick < first) begin
      tick   = tick + sidx_t'(tick_period);
      number = number + 16'd1;
    end
    return {(tick - stream_start[s]) >> stream_decim[s], number};
  endfunction

  // Context at START, from the command words
  function automatic ctx_t start_ctx(input cmd_t c, input blk_t block);
    ctx_t        x;
    logic [63:0] tick;
    tick = derive_tick(int'(m_cfg[int'(c.channel)].stream), block);
    x                     = '0;
    x.arch.carr_rate      = c.shadow[12];
    x.arch.carr_phase     = c.shadow[13];
    x.arch.code_rate      = c.shadow[14];
    x.arch.code_frac      = c.shadow[15];
    x.arch.chip_idx       = c.shadow[16][13:0];
    x.arch.sec_idx[0]     = c.shadow[16][25:16];
    x.arch.sec_idx[1]     = c.shadow[17][9:0];
    x.arch.integ_cnt[0]   = c.shadow[17][20:16];
    x.arch.integ_cnt[1]   = c.shadow[17][28:24];
    x.arch.next_block     = block;
    x.arch.next_tick_sidx = tick[63:16];
    x.arch.next_tick_num  = tick[15:0];
    x.arch.first_integ    = 1'b1;
    x.arch.fresh          = 1'b1;
    x.arch.start_state[0] = {c.shadow[19][13:0], c.shadow[19][29:16]};
    x.arch.start_state[1] = {c.shadow[20][13:0], c.shadow[20][29:16]};
    return x;
  endfunction

  // Context the next dispatch must carry
  function automatic ctx_t expected_ctx(input int c);
    ctx_t x;
    x = m_ctx[c];
    if (m_slot_valid[c]) begin
      x.arch.carr_rate    = m_slot_carr[c];
      x.arch.code_rate    = m_slot_code[c];
      x.arch.code_step    = m_slot_step[c];
      x.arch.sec_idx[0]   = SEC_W'((int'(x.arch.sec_idx[0]) + m_slot_sec0[c]) %
                                   int'(m_cfg[c].comp[0].sec_len));
      x.arch.integ_cnt[0] = INTEG_W'((int'(x.arch.integ_cnt[0]) + m_slot_m0[c]) %
                                     int'(m_cfg[c].integ));
      if (m_cfg[c].pair) begin
        x.arch.sec_idx[1]   = SEC_W'((int'(x.arch.sec_idx[1]) + m_slot_sec1[c]) %
                                     int'(m_cfg[c].comp[1].sec_len));
        x.arch.integ_cnt[1] = INTEG_W'((int'(x.arch.integ_cnt[1]) + m_slot_m1[c]) %
                                       int'(m_cfg[c].data_integ));
      end
      if (m_slot_half[c]) begin
        {x.arch.carr_cycles, x.arch.carr_phase} =
            {x.arch.carr_cycles, x.arch.carr_phase} + 64'h8000_0000;
      end
    end
    x.arch.next_block = m_next_block[c];
    return x;
  endfunction

  // Behavioural lane: the context after one block
  function automatic ctx_t lane_advance(input dispatch_t d);
    ctx_t x;
    x                     = d.ctx;
    x.arch.carr_phase     = d.ctx.arch.carr_phase + d.ctx.arch.carr_rate * 32'd1024;
    x.arch.carr_cycles    = d.ctx.arch.carr_cycles + 32'd3;
    x.arch.code_frac      = d.ctx.arch.code_frac + d.ctx.arch.code_rate;
    x.arch.chip_idx       = CHIP_W'((int'(d.ctx.arch.chip_idx) + 5) % int'(d.cfg.code_len));
    x.arch.sec_idx[0]     = SEC_W'((int'(d.ctx.arch.sec_idx[0]) + 1) %
                                   int'(d.cfg.comp[0].sec_len));
    x.arch.sec_idx[1]     = SEC_W'((int'(d.ctx.arch.sec_idx[1]) + 1) %
                                   int'(d.cfg.comp[1].sec_len));
    x.arch.integ_cnt[0]   = INTEG_W'((int'(d.ctx.arch.integ_cnt[0]) + 1) % int'(d.cfg.integ));
    x.arch.integ_cnt[1]   = INTEG_W'((int'(d.ctx.arch.integ_cnt[1]) + 1) %
                                     int'(d.cfg.data_integ));
    x.arch.epoch_cnt      = d.ctx.arch.epoch_cnt + 32'd1;
    x.arch.next_block     = d.block + 1'b1;
    x.arch.code_step      = '0;
    x.arch.first_integ    = 1'b0;
    x.arch.fresh          = 1'b0;
    for (int i = 0; i < CTX_PRIV_W / 32; i++) begin
      x.priv[32*i+:32] = $urandom();
    end
    return x;
  endfunction

  function automatic logic [15:0][31:0] expected_words(input int c);
    logic [15:0][31:0] w;
    ctx_arch_t         a;
    a     = m_ctx[c].arch;
    w     = '0;
    w[0]  = a.carr_phase;
    w[1]  = a.carr_cycles;
    w[2]  = a.carr_rate;
    w[3]  = a.code_frac;
    w[4]  = a.code_rate;
    w[5]  = 32'(a.chip_idx) | (32'(a.sec_idx[0]) << 16);
    w[6]  = 32'(a.sec_idx[1]) | (32'(a.integ_cnt[0]) << 16) | (32'(a.integ_cnt[1]) << 24);
    w[7]  = a.epoch_cnt;
    w[8]  = a.next_block[31:0];
    w[9]  = 32'(a.next_block[37:32]);
    w[10] = 32'(m_active[c]) | (32'(m_configured[c]) << 1) | (32'(m_overrun[c]) << 2) |
            (32'(m_session[c]) << 8) | (32'(m_gen[c]) << 16);
    w[11] = a.code_step;
    w[12] = a.next_tick_sidx[31:0];
    w[13] = 32'(a.next_tick_sidx[47:32]);
    w[14] = 32'(a.next_tick_num);
    return w;
  endfunction

  // ===========================================================================
  // Model updates
  // ===========================================================================
  function automatic void apply_result(input loop_update_t u);
    int c;
    c = int'(u.channel);
    if (c >= CHANNELS || u.session != m_session[c]) begin
      return;
    end
    m_owed[c]--;
    m_last_result[c] = now;
    if (u.apply && u.gen == m_gen[c]) begin
      if (!m_slot_valid[c]) begin
        m_slot_sec0[c] = 0;
        m_slot_sec1[c] = 0;
        m_slot_m0[c]   = 0;
        m_slot_m1[c]   = 0;
        m_slot_sync[c] = 1'b0;
        m_slot_half[c] = 1'b0;
      end
      m_slot_sync[c]  = m_slot_sync[c] || u.sync;
      m_slot_half[c]  = m_slot_half[c] || u.half_step;
      m_slot_valid[c] = 1'b1;
      m_slot_carr[c]  = u.carr_rate;
      m_slot_code[c]  = u.code_rate;
      m_slot_step[c]  = u.code_step;
      m_slot_sec0[c] += int'(u.sec_delta[0]);
      m_slot_sec1[c] += int'(u.sec_delta[1]);
      m_slot_m0[c]   += int'(u.integ_delta[0]);
      m_slot_m1[c]   += int'(u.integ_delta[1]);
    end
  endfunction

  // START position outside the configured code, component 1 in pair mode only
  function automatic bit start_out_of_range(input int ch, input shadow_t s);
    ch_cfg_t c;
    bit      bad;
    c   = m_cfg[ch];
    bad = int'(s[16][13:0]) >= int'(c.code_len);
    bad = bad || int'(s[16][25:16]) >= int'(c.comp[0].sec_len);
    bad = bad || int'(s[17][20:16]) >= int'(c.integ);
    if (c.pair) begin
      bad = bad || int'(s[17][9:0]) >= int'(c.comp[1].sec_len);
      bad = bad || int'(s[17][28:24]) >= int'(c.data_integ);
    end
    return bad;
  endfunction

  function automatic bit head_refused(input cmd_t c);
    int ch;
    ch = int'(c.channel);
    if (ch >= CHANNELS) return 1'b1;
    case (c.op)
      CMD_CONFIGURE: return m_active[ch] || cfg_refused(c.shadow);
      CMD_START:
      return !m_configured[ch] || m_active[ch] || start_out_of_range(ch, c.shadow) ||
          longint'(c.shadow[14]) > rate_max(m_cfg[ch]);
      CMD_STOP:      return !m_active[ch];
      CMD_NCO_WRITE: return !m_active[ch];
      CMD_READBACK:  return 1'b0;
      default:       return 1'b1;
    endcase
  endfunction

  function automatic void apply_command(input cmd_t c);
    int   ch;
    blk_t w;
    blk_t block;
    ch = int'(c.channel);
    case (c.op)
      CMD_CONFIGURE: begin
        m_cfg[ch]        = decode_cfg(c.shadow);
        m_configured[ch] = 1'b1;
      end
      CMD_START: begin
        w = w_of(int'(m_cfg[ch].stream));
        if (c.start_at_block) begin
          block = w + blk_t'(signed'(c.shadow[18] - w[31:0]));
        end else begin
          block = w;
        end
        m_active[ch]     = 1'b1;
        m_overrun[ch]    = 1'b0;
        m_started[ch]    = 1'b1;
        m_priv_known[ch] = 1'b0;
        m_session[ch]    = m_session[ch] + 1'b1;
        m_gen[ch]        = m_gen[ch] + 1'b1;
        m_owed[ch]       = 0;
        m_slot_valid[ch] = 1'b0;
        m_next_block[ch] = block;
        m_ctx[ch]        = start_ctx(c, block);
      end
      CMD_STOP: m_active[ch] = 1'b0;
      CMD_NCO_WRITE: begin
        m_ctx[ch].arch.carr_rate = c.shadow[12];
        m_ctx[ch].arch.code_rate = c.shadow[14];
        m_ctx[ch].arch.code_step = c.shadow[15];
        m_gen[ch]                = m_gen[ch] + 1'b1;
        m_slot_valid[ch]         = 1'b0;
      end
      default: ;
    endcase
  endfunction

  function automatic void expect_err(input err_code_e code, input int channel,
                                     input session_t session, input cmd_op_e op,
                                     input blk_t block);
    exp_err_t e;
    e.code    = code;
    e.channel = channel;
    e.session = session;
    e.op      = op;
    e.block   = block;
    exp_errs.push_back(e);
  endfunction

  // ===========================================================================
  // Monitor and behavioural models
  // ===========================================================================
  always @(posedge clk) begin
    now = now + 1;
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        for (int h = 0; h < 8; h++) w_hist[s][h] = w_now[s];
      end
    end else begin
      monitor();
      models();
    end
  end

  task automatic monitor();
    // Loop results take effect one clock after they are taken
    foreach (upd_delay[0][i]) apply_result(upd_delay[0][i]);
    upd_delay[0] = upd_delay[1];
    upd_delay[1].delete();
    if (upd_valid && upd_ready) begin
      upd_delay[1].push_back(upd);
    end

    // Command effects
    if (chctl_valid && !chctl_seen) begin
      chctl_seen = 1'b1;
      `CHK(cmd_q.size() > 0 && chctl.op == cmd_q[0].op && chctl.channel == cmd_q[0].channel &&
           chctl.shadow == cmd_q[0].shadow, "channel control does not match the queue head")
      `CHK(chctl.op inside {CMD_CONFIGURE, CMD_START, CMD_STOP, CMD_NCO_WRITE},
           "channel control for a command that has none")
      if (cmd_q.size() > 0) begin
        `CHK(!head_refused(cmd_q[0]), $sformatf("command %s on channel %0d applied, not refused",
             cmd_q[0].op.name(), cmd_q[0].channel))
        `CHK(int'(cmd_q[0].channel) >= CHANNELS || !m_in_flight[int'(cmd_q[0].channel)],
             "command applied while the channel is in flight")
        `CHK(!head_effect, "second effect for one command")
        head_effect = 1'b1;
        apply_command(cmd_q[0]);
        `CHK(chctl.session == m_session[int'(chctl.channel)] &&
             chctl.gen == m_gen[int'(chctl.channel)],
             "channel control session or generation differs from the model")
      end
    end
    if (chctl_valid && chctl_ready) begin
      chctl_seen = 1'b0;
    end
    if (cmd_refused) begin
      refusals_seen++;
      `CHK(cmd_q.size() > 0 && cmd_refused_op == cmd_q[0].op, "refusal without a matching head")
      if (cmd_q.size() > 0) begin
        `CHK(head_refused(cmd_q[0]), $sformatf("command %s on channel %0d refused",
             cmd_q[0].op.name(), cmd_q[0].channel))
        `CHK(int'(cmd_q[0].channel) >= CHANNELS || !m_in_flight[int'(cmd_q[0].channel)],
             "command refused while the channel is in flight")
        `CHK(!head_effect, "second effect for one command")
        head_effect = 1'b1;
        expect_err(ERR_CMD_REFUSED, int'(cmd_q[0].channel),
                   int'(cmd_q[0].channel) < CHANNELS ? m_session[int'(cmd_q[0].channel)] : '0,
                   cmd_q[0].op, '0);
      end
    end
    `CHK(irq_readback == rb_valid, "IRQ_READBACK differs from the readback pulse")
    if (rb_valid) begin
      readbacks_seen++;
      `CHK(cmd_q.size() > 0 && cmd_q[0].op == CMD_READBACK && rb_channel == cmd_q[0].channel,
           "readback without a matching head")
      if (cmd_q.size() > 0 && int'(rb_channel) < CHANNELS) begin
        logic [15:0][31:0] expect_words;
        int                c;
        c = int'(rb_channel);
        `CHK(!m_in_flight[c], "readback while the channel is in flight")
        `CHK(!head_effect, "second effect for one command")
        head_effect  = 1'b1;
        expect_words = expected_words(c);
        `CHK(rb_words[10] == expect_words[10] && rb_words[15] == '0,
             $sformatf("readback status word %h, expected %h", rb_words[10], expect_words[10]))
        if (rb_tick_capture) begin
          rb_tick_words = rb_words[14:12];
          for (int i = 12; i < 15; i++) expect_words[i] = rb_words[i];
        end
        if (m_started[c]) begin
          for (int i = 0; i < 16; i++) begin
            `CHK(rb_words[i] == expect_words[i],
                 $sformatf("readback word %0d of channel %0d is %h, expected %h", i, c,
                           rb_words[i], expect_words[i]))
          end
        end
      end
    end

    // Command completion
    if (cmd_valid && cmd_ready) begin
      `CHK(head_effect, $sformatf("command %s on channel %0d taken without effect",
                                  cmd_q[0].op.name(), cmd_q[0].channel))
      `CHK(now <= head_deadline, $sformatf("command %s on channel %0d applied late (%0d clocks)",
                                           cmd_q[0].op.name(), cmd_q[0].channel,
                                           now - head_since))
      if (trace) $display("%0d taken %s ch %0d", now, cmd_q[0].op.name(), cmd_q[0].channel);
      void'(cmd_q.pop_front());
      head_effect = 1'b0;
      head_new    = 1'b1;
      cmds_done++;
    end
    if (cmd_q.size() > 0 && head_new) begin
      int c;
      c             = int'(cmd_q[0].channel);
      head_new      = 1'b0;
      head_since    = now + 1;
      head_deadline = (c >= CHANNELS || !m_in_flight[c]) ? now + 1 + PROMPT : NEVER;
      if (trace) $display("%0d head %s ch %0d", now + 1, cmd_q[0].op.name(), c);
    end

    // Write-backs
    for (int l = 0; l < LANES; l++) begin
      if (wb_valid[l] && wb_ready[l]) begin
        int c;
        c = int'(wb[l].channel);
        `CHK(m_in_flight[c], "write-back for a channel not in flight")
        m_in_flight[c] = 1'b0;
        m_owed[c] += int'(wb[l].pilot_dumps);
        if (wb[l].stale) begin
          m_active[c]    = 1'b0;
          m_overrun[c]   = 1'b1;
          m_stale_due[c] = 1'b1;
          expect_err(ERR_OVERRUN_READ, c, m_session[c], CMD_NOP, m_next_block[c]);
        end else begin
          m_ctx[c]                 = wb[l].ctx;
          m_ctx[c].arch.code_step  = '0;
          m_next_block[c]          = m_next_block[c] + 1'b1;
          m_ctx[c].arch.next_block = m_next_block[c];
          m_priv_known[c]          = 1'b1;
          m_blocks[c]++;
        end
        if (cmd_q.size() > 0 && int'(cmd_q[0].channel) == c && head_deadline == NEVER) begin
          head_deadline = now + PROMPT;
        end
      end
    end

    // Sync reports, a clock ahead of the dispatch they belong to
    if (sync_done_valid) begin
      int c;
      c = int'(sync_done_channel);
      reports_seen++;
      if (trace) $display("%0d sync report ch %0d", now, c);
      `CHK(c < CHANNELS && m_active[c] && !m_in_flight[c] && m_slot_valid[c] && m_slot_sync[c],
           $sformatf("sync report for channel %0d without a pending sync", c))
      if (c < CHANNELS) begin
        `CHK(m_report_at[c] < 0, $sformatf("second sync report for channel %0d", c))
        m_report_at[c] = now;
      end
    end

    // New dispatches
    for (int l = 0; l < LANES; l++) begin
      if (disp_valid[l] && !lane_seen[l]) begin
        int        c;
        int        s;
        ctx_t      expect_ctx;
        dispatch_t d;
        d = disp[l];
        c = int'(d.channel);
        s = int'(m_cfg[c].stream);
        lane_seen[l] = 1'b1;
        if (trace) $display("%0d dispatch ch %0d block %0d lane %0d", now, c, d.block, l);
        m_dispatches[c]++;
        m_last_disp[c] = now;
        `CHK(c < CHANNELS && m_active[c], $sformatf("dispatch of inactive channel %0d", c))
        `CHK(!m_in_flight[c], $sformatf("dispatch of channel %0d in flight", c))
        `CHK(m_owed[c] == 0, $sformatf("dispatch of channel %0d with %0d loop results owed", c,
                                       m_owed[c]))
        `CHK(!(cmd_q.size() > 0 && int'(cmd_q[0].channel) == c && now > head_since + LATENCY),
             $sformatf("dispatch of channel %0d while a command waits", c))
        `CHK(d.block == m_next_block[c], $sformatf("channel %0d dispatched block %0d, expected %0d",
                                                   c, d.block, m_next_block[c]))
        `CHK(w_now[s] > d.block && w_hist[s][7] - d.block <= blk_t'(160),
             $sformatf("channel %0d block %0d dispatched with W %0d", c, d.block, w_now[s]))
        `CHK(d.session == m_session[c] && d.gen == m_gen[c] && d.stream == m_cfg[c].stream,
             "dispatch session, generation or stream")
        `CHK(d.cfg == m_cfg[c], "dispatch configuration")
        `CHK(d.tick_step == sidx_t'(tick_period) >> stream_decim[s], "dispatch tick step")
        expect_ctx = expected_ctx(c);
        `CHK(d.ctx.arch == expect_ctx.arch,
             $sformatf("channel %0d block %0d context differs from the model", c, d.block))
        if (m_priv_known[c]) begin
          `CHK(d.ctx.priv == expect_ctx.priv, "dispatch private context")
        end
        if (m_slot_valid[c] && m_slot_sync[c]) begin
          `CHK(m_report_at[c] == now - 1,
               $sformatf("channel %0d block %0d applies a sync without a report a clock ahead",
                         c, d.block))
        end else begin
          `CHK(m_report_at[c] < 0,
               $sformatf("sync report for channel %0d block %0d without a sync", c, d.block))
        end
        disp_log[c].push_back('{stored: {m_ctx[c].arch.carr_cycles, m_ctx[c].arch.carr_phase},
                                sent: {d.ctx.arch.carr_cycles, d.ctx.arch.carr_phase},
                                report: m_report_at[c] >= 0});
        m_report_at[c]  = -1;
        m_in_flight[c]  = 1'b1;
        m_slot_valid[c] = 1'b0;
        if (cmd_q.size() > 0 && int'(cmd_q[0].channel) == c) begin
          head_deadline = NEVER;
        end
      end
      if (disp_valid[l] && disp_ready[l]) begin
        lane_seen[l] = 1'b0;
      end
    end

    // Overruns
    `CHK(irq_overrun == (overrun_pulse != '0), "IRQ_OVERRUN differs from the overrun pulses")
    for (int c = 0; c < CHANNELS; c++) begin
      if (overrun_pulse[c]) begin
        overruns_seen++;
        if (m_stale_due[c]) begin
          m_stale_due[c] = 1'b0;
        end else begin
          int s;
          s = int'(m_cfg[c].stream);
          `CHK(m_active[c] && !m_in_flight[c] && m_owed[c] == 0,
               $sformatf("overrun of channel %0d that could not be dispatched", c))
          `CHK(w_now[s] - m_next_block[c] > blk_t'(160),
               $sformatf("overrun of channel %0d at block %0d with W %0d", c, m_next_block[c],
                         w_now[s]))
          m_active[c]  = 1'b0;
          m_overrun[c] = 1'b1;
          expect_err(ERR_OVERRUN_DISPATCH, c, m_session[c], CMD_NOP, m_next_block[c]);
        end
      end
    end

    // Error records
    if (err_valid && err_ready) begin
      bit found;
      found = 1'b0;
      for (int i = 0; i < exp_errs.size(); i++) begin
        if (!found && err[0][31:24] == exp_errs[i].code &&
            int'(err[0][15:8]) == exp_errs[i].channel) begin
          exp_error_record_check(exp_errs[i]);
          exp_errs.delete(i);
          found = 1'b1;
        end
      end
      `CHK(found, $sformatf("unexpected error record %h", err[0]))
    end

    // Release point
    for (int s = 0; s < STREAMS; s++) begin
      bit   any;
      blk_t oldest;
      any    = 1'b0;
      oldest = '0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (m_active[c] && int'(m_cfg[c].stream) == s && (!any || m_next_block[c] < oldest)) begin
          any    = 1'b1;
          oldest = m_next_block[c];
        end
      end
      if (any) begin
        `CHK(release_valid[s] && release_block[s] <= oldest,
             $sformatf("stream %0d release %0d (valid %0d) above the oldest block %0d", s,
                       release_block[s], release_valid[s], oldest))
      end
    end
  endtask

  function automatic void exp_error_record_check(input exp_err_t e);
    `CHK(err[0][7:0] == REC_ERROR && err[0][23:16] == e.session && err[0][35:32] == e.op &&
         err[0][63:36] == '0, $sformatf("error record word 0 %h", err[0]))
    `CHK(err[1] == 64'(e.block), $sformatf("error record block %h, expected %h", err[1], e.block))
    if (e.code == ERR_CMD_REFUSED) begin
      `CHK(err[2] == '0, "refusal record W field")
    end else if (e.code == ERR_OVERRUN_DISPATCH) begin
      `CHK(err[2][63:38] == '0 && blk_t'(err[2]) - e.block > blk_t'(160),
           "overrun record W field")
    end
    `CHK(err[3] == '0 && err[4] == '0 && err[5] == '0 && err[6] == '0 && err[7] == '0,
         "error record words 3 to 7")
  endfunction

  task automatic models();
    // Ring write blocks
    for (int s = 0; s < STREAMS; s++) begin
      for (int h = 7; h > 0; h--) w_hist[s][h] = w_hist[s][h-1];
      w_hist[s][0] = w_now[s];
      if (w_period[s] != 0 && now >= w_next[s]) begin
        if (!(w_hold[s] && release_valid[s] && w_now[s] - release_block[s] >= blk_t'(160))) begin
          w_now[s]  = w_now[s] + 1'b1;
          w_next[s] = now + longint'(w_period[s]);
        end
      end
      wblock[s] <= w_now[s];
    end

    // Lanes
    for (int l = 0; l < LANES; l++) begin
      if (disp_valid[l] && disp_ready[l]) begin
        lane_q[l].push_back(disp[l]);
      end
      if (lane_proc[l]) begin
        lane_left[l]--;
        if (lane_left[l] == 0) begin
          writeback_t w;
          int         c;
          c             = int'(lane_cur[l].channel);
          w.channel     = lane_cur[l].channel;
          w.session     = lane_cur[l].session;
          w.stale       = m_stale_next(c);
          w.pilot_dumps = 8'(lane_dumps[l]);
          w.ctx         = lane_advance(lane_cur[l]);
          if (lane_planned[l]) begin
            w.ctx.arch.carr_cycles = lane_plan[l].cycles;
            w.ctx.arch.carr_phase  = lane_plan[l].phase;
          end
          lane_wbq[l].push_back(w);
          lane_wb_at[l].push_back(now + longint'(rand_range(drain_min, drain_max)));
          lane_proc[l] = 1'b0;
        end
      end
      if (!lane_proc[l] && lane_q[l].size() > 0) begin
        int dur;
        lane_cur[l]     = lane_q[l].pop_front();
        lane_proc[l]    = 1'b1;
        dur             = rand_range(lane_min, lane_max);
        lane_left[l]    = dur;
        lane_dumps[l]   = rand_range(dumps_min, dumps_max);
        lane_started[l] = 1'b1;
        lane_planned[l] = plan_q[int'(lane_cur[l].channel)].size() > 0;
        if (lane_planned[l]) begin
          lane_plan[l]  = plan_q[int'(lane_cur[l].channel)].pop_front();
          lane_dumps[l] = int'(lane_plan[l].count);
        end
        for (int i = 0; i < lane_dumps[l]; i++) begin
          pending_t p;
          p = make_result(lane_cur[l], now + longint'(rand_range(1, dur)) +
                          longint'(rand_range(lat_min, lat_max)));
          if (lane_planned[l]) begin
            p.upd.apply     = lane_plan[l].apply[i];
            p.upd.gen       = lane_plan[l].old_gen[i] ? lane_cur[l].gen - 1'b1 : lane_cur[l].gen;
            p.upd.sync      = lane_plan[l].sync[i];
            p.upd.half_step = lane_plan[l].half_step[i];
          end
          loop_q.push_back(p);
        end
      end
      if (count_idle && lane_started[l] && !lane_proc[l]) begin
        lane_idle[l]++;
      end
      if (wb_valid[l] && wb_ready[l]) begin
        void'(lane_wbq[l].pop_front());
        void'(lane_wb_at[l].pop_front());
      end
      wb_valid[l]   <= lane_wbq[l].size() > 0 && now + 1 >= lane_wb_at[l][0];
      wb[l]         <= lane_wbq[l].size() > 0 ? lane_wbq[l][0] : '0;
      disp_ready[l] <= !lane_block[l] && (lane_q[l].size() + int'(lane_proc[l])) < 2;
      lane_busy[l]  <= lane_proc[l];
    end

    // Loop processor, one result at a time in issue order
    if (upd_valid && upd_ready) begin
      void'(loop_q.pop_front());
    end
    upd_valid <= loop_q.size() > 0 && loop_q[0].due <= now + 1;
    upd       <= loop_q.size() > 0 ? loop_q[0].upd : '0;

    // Command queue head and sinks
    cmd_valid   <= cmd_q.size() > 0;
    cmd         <= cmd_q.size() > 0 ? cmd_q[0] : '0;
    chctl_ready <= int'($urandom_range(0, 99)) < chctl_pct;
    err_ready   <= int'($urandom_range(0, 99)) < err_pct;
  endtask

  function automatic bit m_stale_next(input int c);
    bit stale;
    stale         = stale_mark[c];
    stale_mark[c] = 1'b0;
    return stale;
  endfunction

  function automatic pending_t make_result(input dispatch_t d, input longint due);
    pending_t p;
    p.due                 = due;
    p.upd.channel         = d.channel;
    p.upd.session         = d.session;
    p.upd.gen             = (int'($urandom_range(0, 99)) < oldgen_pct) ? d.gen - 1'b1 : d.gen;
    p.upd.apply           = int'($urandom_range(0, 99)) < apply_pct;
    p.upd.carr_rate       = $urandom();
    p.upd.code_rate       = $urandom();
    p.upd.code_step       = $urandom();
    p.upd.sec_delta[0]    = SEC_W'(pick_delta(int'(d.cfg.comp[0].sec_len)));
    p.upd.sec_delta[1]    = SEC_W'(pick_delta(int'(d.cfg.comp[1].sec_len)));
    p.upd.integ_delta[0]  = INTEG_W'(pick_delta(int'(d.cfg.integ)));
    p.upd.integ_delta[1]  = INTEG_W'(pick_delta(int'(d.cfg.data_integ)));
    p.upd.sync            = int'($urandom_range(0, 99)) < flag_pct;
    p.upd.half_step       = int'($urandom_range(0, 99)) < flag_pct;
    return p;
  endfunction

  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic push(input cmd_t c);
    cmd_q.push_back(c);
  endtask

  task automatic drain_commands(input int limit);
    int waited;
    waited = 0;
    while (cmd_q.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "commands not drained after %0d clocks, head %s channel %0d", limit,
               cmd_q[0].op.name(), cmd_q[0].channel);
      end
    end
  endtask

  task automatic configure(input int c, input int stream);
    push(make_cmd(CMD_CONFIGURE, c, cfg_words(stream), 1'b0));
    drain_commands(2000);
  endtask

  // START at an absolute block, through the low 32 bits
  task automatic start_at(input int c, input blk_t block);
    push(make_cmd(CMD_START, c, start_words(m_cfg[c], block), 1'b1));
    drain_commands(2000);
  endtask

  task automatic wait_blocks(input int c, input int n, input int limit);
    int waited;
    waited = 0;
    while (m_blocks[c] < n) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "channel %0d did %0d of %0d blocks in %0d clocks", c, m_blocks[c], n, limit);
      end
    end
  endtask

  task automatic wait_until_idle(input int c, input int limit);
    int waited;
    waited = 0;
    while (m_in_flight[c] || dut.in_flight_r[c]) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "channel %0d still in flight", c);
    end
  endtask

  task automatic wait_overrun(input int c, input int limit);
    int waited;
    waited = 0;
    while (!m_overrun[c]) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "channel %0d never overran", c);
    end
  endtask

  task automatic wait_in_flight(input int c, input int limit);
    int waited;
    waited = 0;
    while (!m_in_flight[c]) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "channel %0d never dispatched", c);
    end
  endtask

  task automatic settle(input int limit);
    int waited;
    waited = 0;
    while (exp_errs.size() > 0 || cmd_q.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "%0d error records and %0d commands outstanding", exp_errs.size(),
               cmd_q.size());
      end
    end
  endtask

  task automatic set_ring(input int s, input blk_t w, input int period, input bit hold);
    w_now[s]    = w;
    w_period[s] = period;
    w_hold[s]   = hold;
    w_next[s]   = now + longint'(period);
  endtask

  // ---------------------------------------------------------------------------
  // R2: one and two channels on four lanes from a full ring
  // ---------------------------------------------------------------------------
  task automatic test_r2(input int count);
    int blocks;
    blocks = 120;
    set_ring(0, 38'd400, 0, 1'b0);
    for (int c = 0; c < count; c++) begin
      configure(c, 0);
    end
    for (int c = 0; c < count; c++) begin
      start_at(c, 38'd240 + blk_t'(c));
    end
    set_ring(0, 38'd400, 200, 1'b1);
    for (int c = 0; c < count; c++) begin
      wait_blocks(c, blocks, 400_000);
    end
    for (int c = 0; c < count; c++) begin
      `CHK(m_dispatches[c] >= blocks && !m_overrun[c], "R2 channel progress without overrun")
      push(make_cmd(CMD_READBACK, c, '0, 1'b0));
    end
    `CHK(w_now[0] + 38'd10 >= 38'd400 + blk_t'(blocks), "R2 ring advanced under backpressure")
    settle(20_000);
  endtask

  // ---------------------------------------------------------------------------
  // R7: commands to channels of a stalled stream
  // ---------------------------------------------------------------------------
  task automatic test_r7();
    int other;
    other = (STREAMS > 1) ? 1 : 0;
    set_ring(0, 38'd100, 600, 1'b0);
    set_ring(other, 38'd100, 600, 1'b0);
    for (int c = 0; c < 8; c++) configure(c, (c < 4) ? 0 : other);
    for (int c = 0; c < 8; c++) start_at(c, 38'd90);
    for (int c = 0; c < 8; c++) wait_blocks(c, 10, 200_000);
    w_period[0] = 0;
    cycles(3000);
    for (int c = 0; c < 4; c++) begin
      int waited;
      waited = 0;
      while (m_in_flight[c] || m_next_block[c] != w_now[0] || m_owed[c] != 0) begin
        @(posedge clk);
        waited++;
        if (waited > 50_000) $fatal(1, "channel %0d did not consume the stalled stream", c);
      end
    end
    push(make_cmd(CMD_STOP, 0, '0, 1'b0));
    push(make_cmd(CMD_CONFIGURE, 9, cfg_words(0), 1'b0));
    push(make_cmd(CMD_NCO_WRITE, 1, cfg_words(0), 1'b0));
    push(make_cmd(CMD_READBACK, 2, '0, 1'b0));
    push(make_cmd(CMD_STOP, 3, '0, 1'b0));
    push(make_cmd(CMD_CONFIGURE, 0, cfg_words(0), 1'b0));
    push(make_cmd(CMD_READBACK, 4, '0, 1'b0));
    push(make_cmd(CMD_NCO_WRITE, 5, cfg_words(0), 1'b0));
    push(make_cmd(CMD_STOP, 6, '0, 1'b0));
    push(make_cmd(CMD_READBACK, 7, '0, 1'b0));
    drain_commands(4000);

    // Commands that arrive as the channel's next block completes
    for (int k = 0; k < 16; k++) begin
      int waited;
      waited = 0;
      while (m_in_flight[1] || m_next_block[1] != w_now[0] || m_owed[1] != 0) begin
        @(posedge clk);
        waited++;
        if (waited > 50_000) $fatal(1, "channel 1 did not consume the stalled stream");
      end
      cycles(3);
      w_now[0] = w_now[0] + 1'b1;
      cycles(k);
      push(make_cmd((k % 2 == 0) ? CMD_READBACK : CMD_NCO_WRITE, 1, cfg_words(0), 1'b0));
      drain_commands(5000);
    end

    w_period[0] = 600;
    wait_blocks(1, m_blocks[1] + 5, 100_000);
    wait_blocks(2, m_blocks[2] + 5, 100_000);
    settle(20_000);
  endtask

  // ---------------------------------------------------------------------------
  // Interlock, old sessions and NCO write against a loop result
  // ---------------------------------------------------------------------------
  task automatic test_interlock();
    int waited;
    lat_min    = 400;
    lat_max    = 1500;
    dumps_min  = 1;
    dumps_max  = 3;
    oldgen_pct = 10;
    set_ring(0, 38'd200, 0, 1'b0);
    for (int c = 0; c < 6; c++) configure(c, 0);
    for (int c = 0; c < 6; c++) start_at(c, 38'd100 + blk_t'(c));
    set_ring(0, 38'd200, 2000, 1'b0);
    for (int c = 0; c < 6; c++) wait_blocks(c, 8, 400_000);

    // Results owed across STOP and START: the old session must not count
    waited = 0;
    while (!(!m_in_flight[0] && m_owed[0] > 0)) begin
      @(posedge clk);
      waited++;
      if (waited > 200_000) $fatal(1, "no owed results seen on channel 0");
    end
    push(make_cmd(CMD_STOP, 0, '0, 1'b0));
    push(make_cmd(CMD_START, 0, start_words(m_cfg[0], w_now[0] - 38'd20), 1'b1));
    drain_commands(2000);
    wait_blocks(0, m_blocks[0] + 6, 400_000);

    // NCO write while a loop result sits in the pending slot
    waited = 0;
    while (!(m_slot_valid[1] && !m_in_flight[1])) begin
      @(posedge clk);
      waited++;
      if (waited > 200_000) $fatal(1, "no pending loop result seen on channel 1");
    end
    push(make_cmd(CMD_NCO_WRITE, 1, cfg_words(0), 1'b0));
    drain_commands(2000);
    `CHK(!m_slot_valid[1], "NCO write empties the pending slot")
    wait_blocks(1, m_blocks[1] + 4, 400_000);

    // NCO write while the block is in flight, results of the old generation follow
    wait_in_flight(2, 100_000);
    push(make_cmd(CMD_NCO_WRITE, 2, cfg_words(0), 1'b0));
    drain_commands(20_000);
    wait_blocks(2, m_blocks[2] + 4, 400_000);

    settle(50_000);
  endtask

  // ---------------------------------------------------------------------------
  // Overrun at dispatch and at read
  // ---------------------------------------------------------------------------
  task automatic test_overrun();
    set_ring(0, 38'd1000, 0, 1'b0);
    for (int c = 0; c < 4; c++) configure(c, 0);
    start_at(0, 38'd1000 - 38'd160);
    start_at(1, 38'd1000 - 38'd161);
    cycles(2000);
    `CHK(m_dispatches[0] > 0 && m_active[0], "W - b = 160 is dispatched")
    `CHK(m_dispatches[1] == 0 && !m_active[1] && m_overrun[1], "W - b = 161 is stopped")
    `CHK(ch_status[1].overrun && !ch_status[1].active, "channel status after overrun")

    // Restart the stopped channel at the write block
    push(make_cmd(CMD_START, 1, start_words(m_cfg[1], '0), 1'b0));
    drain_commands(2000);
    set_ring(0, 38'd1000, 700, 1'b0);
    wait_blocks(1, 3, 100_000);

    // Stale write-back: the channel stops and keeps its context
    push(make_cmd(CMD_STOP, 0, '0, 1'b0));
    start_at(2, w_now[0]);
    wait_blocks(2, 2, 100_000);
    stale_mark[2] = 1'b1;
    wait_overrun(2, 100_000);
    cycles(20);
    push(make_cmd(CMD_READBACK, 2, '0, 1'b0));
    push(make_cmd(CMD_STOP, 2, '0, 1'b0));
    push(make_cmd(CMD_START, 2, start_words(m_cfg[2], '0), 1'b0));
    drain_commands(2000);
    wait_blocks(2, m_blocks[2] + 2, 100_000);

    // Oversubscribed lanes against a fast live ring show as overruns
    lane_min = 1500;
    lane_max = 1500;
    start_at(3, w_now[0]);
    set_ring(0, w_now[0], 50, 1'b0);
    for (int c = 1; c < 4; c++) wait_overrun(c, 60_000);
    `CHK(overruns_seen >= 5, "overrun pulses")
    w_period[0] = 0;
    settle(20_000);
  endtask

  // ---------------------------------------------------------------------------
  // START modes, refusals, readback and commands in flight
  // ---------------------------------------------------------------------------
  task automatic test_commands();
    shadow_t s;
    int      limit;
    limit = (CHANNELS < 12) ? CHANNELS : 12;
    for (int t = 0; t < STREAMS; t++) begin
      stream_decim[t] <= 2'(t);
      stream_start[t] <= 48'h1_0000_0000 + 48'(t * 8);
    end
    tick_period <= 32'd524288;
    set_ring(0, 38'h02_0000_0010, 0, 1'b0);
    cycles(2);

    // Refusals before configuration
    push(make_cmd(CMD_START, 0, '0, 1'b0));
    push(make_cmd(CMD_STOP, 0, '0, 1'b0));
    push(make_cmd(CMD_NCO_WRITE, 0, '0, 1'b0));
    push(make_cmd(CMD_READBACK, 0, '0, 1'b0));
    if (CHANNELS < 128) push(make_cmd(CMD_READBACK, CHANNELS, '0, 1'b0));

    // Every CONFIGURE range check, one field at a time
    for (int k = 0; k < 16; k++) begin
      s = cfg_words(0);
      case (k)
        0:  s[0][1:0] = 2'(STREAMS < 4 ? STREAMS : 3);
        1:  s[1][13:0] = '0;
        2:  s[1][20:16] = 5'd0;
        3:  s[1][20:16] = 5'd21;
        4:  begin s[0][2] = 1'b1; s[1][28:24] = 5'd0; end
        5:  begin s[0][2] = 1'b1; s[1][28:24] = 5'd21; end
        6:  s[2][10:0] = 11'd51;
        7:  s[2][26:16] = 11'd1025;
        8:  s[10][26:16] = 11'd0;
        9:  s[11][26:16] = 11'd1025;
        10: begin s[0][3] = 1'b0; s[3][19:16] = 4'd0; end
        11: begin s[0][4] = 1'b0; s[6][23:20] = 4'd15; end
        12: begin s[0][5] = 1'b1; s[0][11:7] = 5'd0; end
        13: begin s[0][2] = 1'b0; s[1][28:24] = 5'd0; s[3][19:16] = 4'd14; end
        14: begin s[0][3] = 1'b1; s[3][19:16] = 4'd0; s[2][10:0] = 11'd52; end
        default: begin s[2][26:16] = 11'd1024; s[10][26:16] = 11'd1024; end
      endcase
      if (k == 0 && STREAMS == 4) s[1][13:0] = '0;
      push(make_cmd(CMD_CONFIGURE, 0, s, 1'b0));
    end
    drain_commands(4000);
    `CHK(refusals_seen >= 16, "refusals counted")

    // START at a block in the past, across the 32-bit wrap of the start block
    for (int c = 1; c < limit; c++) configure(c, c % STREAMS);
    for (int t = 0; t < STREAMS; t++) set_ring(t, 38'h02_0000_0010 + blk_t'(t), 0, 1'b0);
    cycles(2);
    start_at(1, w_now[int'(m_cfg[1].stream)] - 38'd50);
    push(make_cmd(CMD_START, 2, start_words(m_cfg[2], '0), 1'b0));
    push(make_cmd(CMD_READBACK, 1, '0, 1'b0));
    push(make_cmd(CMD_READBACK, 2, '0, 1'b0));
    push(make_cmd(CMD_START, 1, start_words(m_cfg[1], '0), 1'b0));
    push(make_cmd(CMD_CONFIGURE, 1, cfg_words(0), 1'b0));
    drain_commands(2000);

    // START ahead of W
    start_at(3, w_now[int'(m_cfg[3].stream)] + 38'd2);
    push(make_cmd(CMD_READBACK, 3, '0, 1'b0));
    drain_commands(2000);

    // Run, then commands while in flight
    for (int t = 0; t < STREAMS; t++) set_ring(t, w_now[t], 900, 1'b0);
    for (int c = 4; c < limit; c++) start_at(c, w_now[int'(m_cfg[c].stream)] - 38'd3);
    wait_blocks(3, 3, 100_000);
    for (int c = 1; c < limit; c++) begin
      if (m_active[c]) begin
        wait_in_flight(c, 100_000);
        push(make_cmd(CMD_NCO_WRITE, c, cfg_words(0), 1'b0));
        push(make_cmd(CMD_READBACK, c, '0, 1'b0));
        drain_commands(20_000);
      end
    end
    for (int c = 1; c < limit; c++) begin
      if (m_active[c]) begin
        wait_in_flight(c, 100_000);
        push(make_cmd(CMD_STOP, c, '0, 1'b0));
        push(make_cmd(CMD_READBACK, c, '0, 1'b0));
        drain_commands(20_000);
        `CHK(!ch_status[c].active, "STOP in flight took effect")
      end
    end
    `CHK(readbacks_seen >= 2 * (limit - 2), "readbacks counted")
    settle(20_000);
  endtask

  // ---------------------------------------------------------------------------
  // START positions against the configured code
  // ---------------------------------------------------------------------------
  // Channel 1 is a pair with L = 10, S0 = 8, S1 = 3, M = 4 and D = 2. Channel 0
  // is single with S1 = 4 and D = 1, and its component 1 values must pass.
  function automatic shadow_t code_words(input bit pair, input int length, input int sec0,
                                         input int sec1, input int integ, input int data_integ);
    shadow_t s;
    s              = cfg_words(0);
    s[0][2]        = pair;
    s[0][4:3]      = 2'b00;
    s[1]           = {3'd0, 5'(data_integ), 3'd0, 5'(integ), 2'd0, 14'(length)};
    s[10][26:16]   = 11'(sec0);
    s[11][26:16]   = 11'(sec1);
    return s;
  endfunction

  function automatic shadow_t position_words(input int chip, input int sec0, input int sec1,
                                             input int m0, input int m1);
    shadow_t s;
    s     = start_words(m_cfg[1], '0);
    s[16] = {6'd0, 10'(sec0), 2'd0, 14'(chip)};
    s[17] = {3'd0, 5'(m1), 3'd0, 5'(m0), 6'd0, 10'(sec1)};
    return s;
  endfunction

  // Channel with the given memory components, S0 = S1 = 1 and M = D = 1
  function automatic shadow_t memory_words(input bit pair, input logic [1:0] memory,
                                           input int length);
    shadow_t s;
    s = code_words(pair, length, 1, 1, 1, 1);
    s[0][4:3] = memory;
    return s;
  endfunction

  function automatic shadow_t rate_words(input int c, input longint rate);
    shadow_t s;
    s     = start_words(m_cfg[c], '0);
    s[14] = 32'(rate);
    s[16] = {6'd0, 10'd0, 2'd0, 14'(int'(m_cfg[c].code_len) - 1)};
    s[17] = '0;
    return s;
  endfunction

  task automatic start_expect(input int c, input shadow_t s, input bit refused);
    int refusals;
    refusals = refusals_seen;
    push(make_cmd(CMD_START, c, s, 1'b0));
    drain_commands(2000);
    cycles(4);
    `CHK(refusals_seen == refusals + int'(refused),
         $sformatf("START on channel %0d %s", c, refused ? "not refused" : "refused"))
    `CHK(ch_status[c].active == !refused, $sformatf("channel %0d active after START", c))
  endtask

  task automatic test_start_checks();
    session_t session;
    set_ring(0, 38'h00_0000_0100, 900, 1'b0);
    push(make_cmd(CMD_CONFIGURE, 0, code_words(1'b0, 1023, 20, 4, 5, 1), 1'b0));
    push(make_cmd(CMD_CONFIGURE, 1, code_words(1'b1, 10, 8, 3, 4, 2), 1'b0));
    push(make_cmd(CMD_CONFIGURE, 2, code_words(1'b1, 10, 8, 3, 4, 2), 1'b0));
    drain_commands(2000);
    `CHK(m_configured[0] && m_configured[1] && m_configured[2], "channels configured")

    // Channel 2 runs while channel 1 is refused
    start_expect(2, position_words(3, 1, 1, 1, 1), 1'b0);
    session = ch_status[1].session;
    start_expect(1, position_words(10, 0, 0, 0, 0), 1'b1);
    start_expect(1, position_words(16383, 0, 0, 0, 0), 1'b1);
    start_expect(1, position_words(0, 8, 0, 0, 0), 1'b1);
    start_expect(1, position_words(0, 1023, 0, 0, 0), 1'b1);
    start_expect(1, position_words(0, 0, 3, 0, 0), 1'b1);
    start_expect(1, position_words(0, 0, 1023, 0, 0), 1'b1);
    start_expect(1, position_words(0, 0, 0, 4, 0), 1'b1);
    start_expect(1, position_words(0, 0, 0, 0, 2), 1'b1);
    `CHK(ch_status[1].session == session && m_dispatches[1] == 0,
         "refused STARTs leave channel 1 untouched")
    `CHK(ch_status[2].active && !ch_status[2].overrun, "channel 2 unaffected by the refusals")
    start_expect(1, position_words(9, 7, 2, 3, 1), 1'b0);

    // Single mode ignores component 1
    start_expect(0, position_words(1023, 0, 0, 0, 0), 1'b1);
    start_expect(0, position_words(0, 20, 0, 0, 0), 1'b1);
    start_expect(0, position_words(1022, 19, 1023, 4, 31), 1'b0);

    // Code memory bound: pairs and single channels of memory codes
    push(make_cmd(CMD_CONFIGURE, 3, memory_words(1'b1, 2'b11, 1023), 1'b0));
    push(make_cmd(CMD_CONFIGURE, 4, memory_words(1'b0, 2'b11, 5), 1'b0));
    push(make_cmd(CMD_CONFIGURE, 5, memory_words(1'b1, 2'b10, 64), 1'b0));
    push(make_cmd(CMD_CONFIGURE, 6, memory_words(1'b1, 2'b01, 16383), 1'b0));
    drain_commands(2000);
    for (int c = 3; c < 7; c++) begin
      longint limit = rate_max(m_cfg[c]);
      start_expect(c, rate_words(c, limit + 1), 1'b1);
      start_expect(c, rate_words(c, 64'hFFFF_FFFF), 1'b1);
      start_expect(c, rate_words(c, limit), 1'b0);
    end
    `CHK(rate_max(m_cfg[3]) == 64'd3785976169 && rate_max(m_cfg[4]) == 64'd314572800,
         "code memory bounds of the pair of 1,023 chips and the single code of 5 chips")

    wait_blocks(0, 3, 100_000);
    wait_blocks(1, 3, 100_000);
    wait_blocks(2, 3, 100_000);
    for (int c = 3; c < 7; c++) begin
      wait_in_flight(c, 100_000);
      push(make_cmd(CMD_STOP, c, '0, 1'b0));
      drain_commands(20_000);
    end
    for (int c = 0; c < 3; c++) begin
      wait_in_flight(c, 100_000);
      push(make_cmd(CMD_STOP, c, '0, 1'b0));
      drain_commands(20_000);
    end
    settle(20_000);
  endtask

  // ---------------------------------------------------------------------------
  // Round robin among equal lags
  // ---------------------------------------------------------------------------
  // Channel 0 is served alone, then both channels become ready with the same
  // lag in one clock. Channel 1 follows the last channel served, so it goes first.
  task automatic test_round_robin();
    int waited;
    lane_min  = 20;
    lane_max  = 20;
    dumps_min = 0;
    dumps_max = 0;
    set_ring(0, 38'd101, 0, 1'b0);
    configure(0, 0);
    configure(1, 0);
    start_at(0, 38'd100);
    start_at(1, 38'd101);
    wait_blocks(0, 1, 10_000);
    wait_until_idle(0, 10_000);
    cycles(20);
    `CHK(m_dispatches[0] == 1 && m_dispatches[1] == 0, "channel 0 served alone")

    w_now[0] = 38'd105;
    waited   = 0;
    while (m_dispatches[0] < 2 || m_dispatches[1] < 1) begin
      @(posedge clk);
      waited++;
      if (waited > 10_000) $fatal(1, "channels 0 and 1 not dispatched at equal lag");
    end
    `CHK(m_last_disp[1] < m_last_disp[0], "channel 1 goes before channel 0 at equal lag")
    wait_blocks(0, 5, 20_000);
    wait_blocks(1, 4, 20_000);
    settle(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Largest lag before round robin
  // ---------------------------------------------------------------------------
  // Channel 0 is served alone, then both channels become ready in one clock,
  // channel 0 with lag 4 and channel 1 with lag 3. Round robin alone would
  // take channel 1, so channel 0 going first shows that the lag decides.
  task automatic test_oldest_first();
    int waited;
    lane_min  = 20;
    lane_max  = 20;
    dumps_min = 0;
    dumps_max = 0;
    set_ring(0, 38'd101, 0, 1'b0);
    configure(0, 0);
    configure(1, 0);
    start_at(0, 38'd100);
    start_at(1, 38'd102);
    wait_blocks(0, 1, 10_000);
    wait_until_idle(0, 10_000);
    cycles(20);
    `CHK(m_dispatches[0] == 1 && m_dispatches[1] == 0, "channel 0 served alone")

    w_now[0] = 38'd105;
    waited   = 0;
    while (m_dispatches[0] < 2 && m_dispatches[1] < 1) begin
      @(posedge clk);
      waited++;
      if (waited > 10_000) $fatal(1, "neither channel dispatched after W moved");
    end
    `CHK(m_dispatches[0] == 2 && m_dispatches[1] == 0, "channel 0 with the larger lag goes first")
    wait_blocks(0, 5, 20_000);
    wait_blocks(1, 3, 20_000);
    settle(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Refusal held behind an error record
  // ---------------------------------------------------------------------------
  // The second refusal waits in its holding register while the queue head
  // moves on to other commands, so its record must keep the refused command.
  task automatic test_err_wait();
    err_pct = 0;
    cycles(4);
    push(make_cmd(CMD_START, 5, '0, 1'b0));
    push(make_cmd(CMD_STOP, 6, '0, 1'b0));
    push(make_cmd(CMD_CONFIGURE, 7, cfg_words(0), 1'b0));
    push(make_cmd(CMD_READBACK, 7, '0, 1'b0));
    drain_commands(2000);
    cycles(40);
    `CHK(err_valid && exp_errs.size() == 2, "both refusals wait for the error output")
    err_pct = 100;
    settle(2000);
  endtask

  // ---------------------------------------------------------------------------
  // R1: full load, 64 channels on four lanes
  // ---------------------------------------------------------------------------
  task automatic test_full_load(input int span);
    int     per_stream;
    longint busy_start;
    longint elapsed_start;
    longint busy_count;
    lane_min   = 256;
    lane_max   = 256;
    drain_min  = 4;
    drain_max  = 8;
    dumps_min  = 1;
    dumps_max  = 1;
    lat_min    = 20;
    lat_max    = 300;
    chctl_pct  = 100;
    per_stream = 64 / STREAMS;
    for (int t = 0; t < STREAMS; t++) set_ring(t, 38'd500, 0, 1'b0);
    for (int c = 0; c < 64; c++) configure(c, c / per_stream);
    for (int c = 0; c < 64; c++) start_at(c, 38'd400 + blk_t'(c) % 7);
    for (int t = 0; t < STREAMS; t++) set_ring(t, w_now[t], 4096, 1'b0);

    // Measure from the clock every lane holds its first block
    for (int l = 0; l < LANES; l++) begin
      while (!lane_started[l]) @(posedge clk);
    end
    count_idle <= 1'b1;
    util_clear <= 1'b1;
    @(posedge clk);
    util_clear <= 1'b0;
    @(posedge clk);
    busy_start    = longint'(util_busy);
    elapsed_start = longint'(util_elapsed);
    busy_count    = 0;
    for (int i = 0; i < span; i++) begin
      @(posedge clk);
      for (int l = 0; l < LANES; l++) busy_count += longint'(lane_busy[l]);
    end
    count_idle <= 1'b0;
    for (int l = 0; l < LANES; l++) begin
      `CHK(lane_idle[l] == 0, $sformatf("lane %0d idle for %0d clocks under full load", l,
                                        lane_idle[l]))
    end
    for (int c = 0; c < 64; c++) begin
      `CHK(m_active[c] && !m_overrun[c], $sformatf("channel %0d overrun under full load", c))
    end
    `CHK(longint'(util_elapsed) - elapsed_start == longint'(span),
         "UTIL_ELAPSED counts clocks")
    `CHK(longint'(util_busy) - busy_start >= busy_count - 8 &&
         longint'(util_busy) - busy_start <= busy_count + 8, "UTIL_BUSY counts busy lanes")
    $display("full load: %0d clocks, %0d busy lane clocks, utilization %0d%%", span, busy_count,
             busy_count * 100 / (4 * longint'(span)));
    for (int t = 0; t < STREAMS; t++) w_period[t] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Tick arrivals around START
  // ---------------------------------------------------------------------------
  // A tick arrives at each clock from before START takes effect to after its
  // next tick is derived. In kind 0 the next tick lies at or after the start
  // sample, in kind 1 just before it, and in kind 2 the tick after that one
  // arrives in the next clock as well. In the loaded trials the lanes are held
  // and let go near the context write, so dispatch reads delay it. Every
  // arrival must hold the channel in its set exactly when its number is the
  // derived one or later, and the derived tick must be the first at or after
  // the start sample that had not arrived.
  task automatic start_tick_trial(input int c, input int kind, input int offset,
                                  input int release_offset, ref int covered[3][16],
                                  ref int longest);
    arrival_t    arrivals[$];
    int          clock;
    int          derived;
    int          activation;
    int          window;
    logic [15:0] taken;
    logic [15:0] base_num;
    sidx_t       base_index;
    sidx_t       taken_index;
    sidx_t       first;
    sidx_t       n0;
    blk_t        block;
    bit          left_out;
    int          s;

    s     = int'(m_cfg[c].stream);
    n0    = stream_start[s];
    block = w_now[s] + 38'd50;
    first = n0 + (sidx_t'(block) << (10 + int'(stream_decim[s])));
    base_num   = ($urandom_range(0, 3) == 0) ? 16'hffff : 16'($urandom);
    base_index = (kind == 0) ? first + sidx_t'(8 * rand_range(0, 4000)) : first - 48'd8;
    tick_num   <= base_num;
    tick_index <= base_index;
    cycles(2);
    if (release_offset >= 0) begin
      for (int l = 0; l < LANES; l++) lane_block[l] = 1'b1;
      cycles(600);
    end

    // Clock n is the one that ends at the n-th edge after the START is queued
    clock      = 0;
    derived    = -1;
    activation = -1;
    push(make_cmd(CMD_START, c, start_words(m_cfg[c], block), 1'b1));
    while (cmd_q.size() > 0 || derived < 0 || clock < offset + 2) begin
      @(posedge clk);
      clock++;
      if (ch_status[c].active && activation < 0) activation = clock;
      if (dut.u_tick.commit && int'(dut.u_tick.s3_index_r) == c && derived < 0) derived = clock;
      if (clock == offset || (kind == 2 && clock == offset + 1)) begin
        arrival_t a;
        a.at       = clock;
        a.index    = tick_index;
        a.num      = tick_num;
        a.member   = active[c] && tick_index >= n0;
        arrivals.push_back(a);
        tick_index <= tick_index + sidx_t'(tick_period);
        tick_num   <= tick_num + 16'd1;
      end
      if (release_offset >= 0 && clock >= release_offset) begin
        for (int l = 0; l < LANES; l++) lane_block[l] = 1'b0;
      end
      if (clock > 4000) $fatal(1, "START trial did not finish");
    end
    for (int l = 0; l < LANES; l++) lane_block[l] = 1'b0;

    rb_tick_capture = 1'b1;
    push(make_cmd(CMD_READBACK, c, '0, 1'b0));
    drain_commands(4000);
    rb_tick_capture = 1'b0;
    `CHK(derived > 0 && activation > 0 && derived >= activation, "START and derivation seen")
    taken       = rb_tick_words[2][15:0];
    taken_index = base_index + sidx_t'(tick_period) * sidx_t'(16'(taken - base_num));
    window      = derived - activation;
    if (window > longest) longest = window;
    `CHK({rb_tick_words[1][15:0], rb_tick_words[0]} ==
         (taken_index - n0) >> stream_decim[s], "derived tick index and number disagree")
    left_out = 1'b0;
    foreach (arrivals[i]) left_out |= arrivals[i].num == taken - 16'd1;
    `CHK(taken_index >= first && (taken_index - sidx_t'(tick_period) < first || left_out),
         $sformatf("tick %0d at %0d derived for a start sample at %0d", taken, taken_index, first))
    foreach (arrivals[i]) begin
      bit member;
      int rel;
      member = signed'(arrivals[i].num - taken) >= 0;
      rel    = arrivals[i].at - derived;
      `CHK(arrivals[i].member == member,
           $sformatf({"tick %0d arrived %0d clocks after the derivation of tick %0d, ",
                      "%0d clocks after activation, with the channel %s its set"},
                     arrivals[i].num, rel, taken, window, arrivals[i].member ? "in" : "not in"))
      if (rel >= -8 && rel < 8) begin
        covered[kind][4'(rel+8)]++;
      end
    end

    push(make_cmd(CMD_STOP, c, '0, 1'b0));
    drain_commands(4000);
  endtask

  task automatic test_start_tick();
    int covered[3][16];
    int longest;
    int bg;

    bg = (STREAMS > 1) ? 1 : 0;
    for (int k = 0; k < 3; k++) begin
      for (int r = 0; r < 16; r++) covered[k][r] = 0;
    end
    longest         = 0;
    stream_start[0] <= 48'h0_0040_0000;
    stream_decim[0] <= 2'd1;
    tick_period     <= 32'd524288;
    tick_index      <= 48'h0_0100_0000;
    tick_enable     <= 1'b1;
    set_ring(0, 38'd400, 0, 1'b0);
    set_ring(bg, 38'd400, 0, 1'b0);
    for (int c = 0; c < 17; c++) configure(c, (c == 0) ? 0 : bg);

    // Idle scheduler: the derivation follows START at once
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 0; offset < 16; offset++) begin
        start_tick_trial(0, kind, offset, -1, covered, longest);
      end
    end
    `CHK(longest == 3, $sformatf("idle START derived %0d clocks after activation", longest))

    // Loaded scheduler: dispatch reads hold the context write
    for (int c = 1; c < 17; c++) start_at(c, 38'd300);
    set_ring(bg, 38'd400, 40, 1'b1);
    cycles(2000);
    for (int kind = 0; kind < 3; kind++) begin
      for (int release_offset = 0; release_offset < 8; release_offset++) begin
        for (int offset = 2; offset < 18; offset++) begin
          start_tick_trial(0, kind, offset, release_offset, covered, longest);
        end
      end
    end

    for (int kind = 0; kind < 3; kind++) begin
      for (int r = -4; r < 2; r++) begin
        `CHK(covered[kind][r+8] > 0,
             $sformatf("no arrival of kind %0d %0d clocks after the derivation", kind, r))
      end
      $display("start_tick kind %0d, arrivals by clocks after the derivation from -8: %p", kind,
               covered[kind]);
    end
    $display("start_tick longest activation to derivation: %0d clocks", longest);
    `CHK(longest <= CHANNELS + 4, "derivation later than the specification's bound")
    for (int t = 0; t < STREAMS; t++) w_period[t] = 0;
    settle(50_000);
  endtask

  // ---------------------------------------------------------------------------
  // Derivation of next ticks
  // ---------------------------------------------------------------------------
  // The expected ticks are the worked values of the time base section's rule,
  // checked through readback and the set membership offered to the time base.
  task automatic expect_tick(input int c, input longint sidx, input int num);
    m_ctx[c].arch.next_tick_sidx = sidx_t'(sidx);
    m_ctx[c].arch.next_tick_num  = 16'(num);
    push(make_cmd(CMD_READBACK, c, '0, 1'b0));
    drain_commands(2000);
  endtask

  task automatic tick_setup(input longint index, input bit running);
    stream_start[0]   <= '0;
    stream_decim[0]   <= '0;
    stream_running[0] <= running;
    tick_enable       <= 1'b1;
    tick_index        <= sidx_t'(index);
    tick_num          <= '0;
    tick_period       <= 32'd524288;
    set_ring(0, 38'd0, 0, 1'b0);
    cycles(2);
    for (int c = 0; c < 3; c++) configure(c, 0);
  endtask

  // A start block ahead of the next tick leaves that tick out, and one more
  // than a period ahead waits for the ticks to come within a period.
  task automatic test_tick_ahead();
    tick_setup(3064, 1'b1);
    push(make_cmd(CMD_START, 0, start_words(m_cfg[0], '0), 1'b0));
    start_at(1, 38'd8);
    start_at(2, 38'd600);
    cycles(20);
    `CHK(active[0] && !active[1] && !active[2], "set of tick 0 holds the channel started at W only")
    expect_tick(0, 3064, 0);
    expect_tick(1, 527352, 1);
    expect_tick(2, NO_TICK, 0);
    tick_index <= 48'd527352;
    tick_num   <= 16'd1;
    cycles(20);
    `CHK(active[0] && active[1] && !active[2], "set of tick 1 without the channel at block 600")
    expect_tick(2, 1051640, 2);
    tick_index <= 48'd1051640;
    tick_num   <= 16'd2;
    cycles(4);
    `CHK(active[0] && active[1] && active[2], "set of tick 2 holds every channel")
  endtask

  // START while the stream waits for its start index takes the n0 of the run
  task automatic test_tick_stream_start();
    tick_setup(7272, 1'b0);
    start_at(0, 38'd0);
    cycles(10);
    expect_tick(0, NO_TICK, 0);
    stream_start[0]   <= 48'd2280;
    stream_running[0] <= 1'b1;
    cycles(10);
    `CHK(active[0], "channel in the set once the stream runs")
    expect_tick(0, 4992, 0);
  endtask

  // Enabling ticks again derives every active channel's tick from the new
  // sequence, also for a channel started while ticks were disabled
  task automatic test_tick_enable();
    tick_setup(12064, 1'b1);
    start_at(0, 38'd0);
    cycles(10);
    expect_tick(0, 12064, 0);
    tick_enable <= 1'b0;
    tick_index  <= 48'd4064;
    cycles(4);
    start_at(1, 38'd0);
    cycles(10);
    expect_tick(1, NO_TICK, 0);
    `CHK(active[0] && active[1], "channels stay in the sets while ticks are disabled")
    tick_enable <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    `CHK(!active[0] && !active[1], "channels leave the sets when ticks are enabled")
    cycles(10);
    `CHK(active[0] && active[1], "channels join the sets of the new sequence")
    expect_tick(0, 4064, 0);
    expect_tick(1, 4064, 0);
  endtask

  // A stream enabled again derives its channels' ticks against the new n0
  task automatic test_tick_restart();
    tick_setup(20064, 1'b1);
    set_ring(0, 38'd3, 0, 1'b0);
    start_at(0, 38'd0);
    wait_blocks(0, 3, 20_000);
    wait_until_idle(0, 20_000);
    expect_tick(0, 20064, 0);
    stream_running[0] <= 1'b0;
    cycles(10);
    stream_start[0]   <= 48'd6776;
    stream_running[0] <= 1'b1;
    set_ring(0, 38'd0, 0, 1'b0);
    @(posedge clk);
    @(posedge clk);
    `CHK(!active[0], "channel leaves the sets when its stream starts again")
    cycles(10);
    `CHK(active[0], "channel joins the sets of the new run")
    expect_tick(0, 13288, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Half-cycle step and sync report of the pending slot
  // ---------------------------------------------------------------------------
  function automatic plan_t plan(input int count, input logic [3:0] apply,
                                 input logic [3:0] old_gen, input logic [3:0] sync,
                                 input logic [3:0] half_step, input logic [63:0] phase);
    plan_t p;
    p.count     = 3'(count);
    p.apply     = apply;
    p.old_gen   = old_gen;
    p.sync      = sync;
    p.half_step = half_step;
    p.cycles    = phase[63:32];
    p.phase     = phase[31:0];
    return p;
  endfunction

  // One more block on stream s, then wait until every active channel of the
  // stream has written it back and taken all its loop results
  task automatic next_block(input int s);
    int waited;
    bit busy;
    w_now[s] = w_now[s] + 1'b1;
    waited   = 0;
    busy     = 1'b1;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > 20_000) $fatal(1, "stream %0d block %0d not done", s, w_now[s] - 1'b1);
      busy = loop_q.size() > 0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (m_active[c] && int'(m_cfg[c].stream) == s) begin
          busy = busy || m_in_flight[c] || dut.in_flight_r[c] || m_owed[c] != 0 ||
                 m_next_block[c] != w_now[s];
        end
      end
    end
  endtask

  // The carrier phase and sync report of the channel's last dispatch
  task automatic expect_phase(input int c, input logic [63:0] phase, input string what);
    `CHK(disp_log[c].size() > 0 && disp_log[c][$].sent == phase,
         $sformatf("%s: carrier phase %h, expected %h (context %h)", what,
                   disp_log[c][$].sent, phase, disp_log[c][$].stored))
  endtask

  task automatic expect_report(input int c, input bit report, input string what);
    `CHK(disp_log[c].size() > 0 && disp_log[c][$].report == report,
         $sformatf("%s: sync report %0d, expected %0d", what, disp_log[c][$].report, report))
  endtask

  task automatic run_block(input int c, input plan_t p);
    plan_q[c].push_back(p);
    next_block(int'(m_cfg[c].stream));
  endtask

  task automatic nco_write(input int c);
    push(make_cmd(CMD_NCO_WRITE, c, cfg_words(0), 1'b0));
    drain_commands(2000);
    `CHK(!m_slot_valid[c], "NCO write empties the pending slot")
  endtask

  // Each block's results are applied at the next block's dispatch, so every
  // check follows the block after the one whose results it tests.
  task automatic test_phase_step();
    int c;
    c       = CHANNELS - 1;
    lat_min = 10;
    lat_max = 200;
    set_ring(0, 38'd100, 0, 1'b0);
    configure(c, 0);
    start_at(c, 38'd100);

    // phi[31] = 0
    run_block(c, plan(1, 4'b0001, 4'b0000, 4'b0000, 4'b0001, 64'h0000_0005_1234_5678));
    `CHK(disp_log[c].size() == 1 && disp_log[c][0].sent == disp_log[c][0].stored,
         "first dispatch keeps the START phase")
    run_block(c, plan(1, 4'b0001, 4'b0000, 4'b0000, 4'b0001, 64'hffff_ffff_f000_0001));
    expect_phase(c, 64'h0000_0005_9234_5678, "step with phi[31] = 0");

    // phi[31] = 1, with the carry out of 2^64 and into C
    run_block(c, plan(2, 4'b0011, 4'b0000, 4'b0000, 4'b0011, 64'h0000_0010_8000_0001));
    expect_phase(c, 64'h0000_0000_7000_0001, "step with phi[31] = 1 and C = 2^32 - 1");
    run_block(c, plan(2, 4'b0011, 4'b0000, 4'b0000, 4'b0001, 64'h0000_0007_4000_0000));
    expect_phase(c, 64'h0000_0011_0000_0001, "two results with half_step, phi[31] = 1");

    // A result without the flag after one with it
    run_block(c, plan(2, 4'b0011, 4'b0010, 4'b0000, 4'b0010, 64'h0000_0009_0000_0000));
    expect_phase(c, 64'h0000_0007_c000_0000, "half_step then a result without");

    // Another generation's half_step beside an applied result without it
    run_block(c, plan(1, 4'b0001, 4'b0000, 4'b0000, 4'b0001, 64'h0000_0020_8000_0000));
    expect_phase(c, 64'h0000_0009_0000_0000, "half_step of another generation");

    // NCO_WRITE empties the slot
    nco_write(c);
    run_block(c, plan(1, 4'b0000, 4'b0000, 4'b0000, 4'b0001, 64'h0000_0030_0000_0001));
    expect_phase(c, 64'h0000_0020_8000_0000, "half_step before NCO_WRITE");

    // apply = 0
    run_block(c, plan(0, 4'b0000, 4'b0000, 4'b0000, 4'b0000, 64'h0000_0040_0000_0000));
    expect_phase(c, 64'h0000_0030_0000_0001, "half_step with apply = 0");
    `CHK(disp_log[c].size() == 8, $sformatf("%0d dispatches, expected 8", disp_log[c].size()))
    `CHK(reports_seen == 0, "no sync report without sync")
    settle(20_000);
  endtask

  task automatic test_sync_report();
    int a;
    int b;
    int reports;
    a       = CHANNELS - 2;
    b       = 2;
    lat_min = 10;
    lat_max = 200;
    set_ring(0, 38'd100, 0, 1'b0);
    configure(a, 0);
    configure(b, 0);
    start_at(a, 38'd100);
    start_at(b, 38'd100);

    // The other channel applies results without sync on every block
    for (int k = 0; k < 8; k++) begin
      plan_q[b].push_back(plan(2, 4'b0011, 4'b0000, 4'b0000, 4'(k % 2), 64'(k) << 40));
    end

    // One result with sync, then a slot without
    run_block(a, plan(1, 4'b0001, 4'b0000, 4'b0001, 4'b0000, '0));
    expect_report(a, 1'b0, "first dispatch");
    run_block(a, plan(1, 4'b0001, 4'b0000, 4'b0000, 4'b0000, '0));
    expect_report(a, 1'b1, "sync applied");
    run_block(a, plan(1, 4'b0001, 4'b0000, 4'b0001, 4'b0000, '0));
    expect_report(a, 1'b0, "slot without sync");

    // NCO_WRITE empties the slot
    nco_write(a);
    run_block(a, plan(2, 4'b0011, 4'b0001, 4'b0001, 4'b0000, '0));
    expect_report(a, 1'b0, "sync before NCO_WRITE");

    // Another generation's sync beside an applied result without it
    run_block(a, plan(2, 4'b0011, 4'b0000, 4'b0011, 4'b0000, '0));
    expect_report(a, 1'b0, "sync of another generation");

    // Two results with sync, one report
    run_block(a, plan(1, 4'b0000, 4'b0000, 4'b0001, 4'b0000, '0));
    expect_report(a, 1'b1, "two results with sync");

    // apply = 0, then sync followed by a result without
    run_block(a, plan(2, 4'b0011, 4'b0000, 4'b0001, 4'b0000, '0));
    expect_report(a, 1'b0, "sync with apply = 0");
    run_block(a, plan(0, 4'b0000, 4'b0000, 4'b0000, 4'b0000, '0));
    expect_report(a, 1'b1, "sync then a result without");

    reports = 0;
    foreach (disp_log[a][i]) reports += int'(disp_log[a][i].report);
    `CHK(reports == 3 && reports_seen == 3,
         $sformatf("%0d reports for channel %0d and %0d in all, expected 3", reports, a,
                   reports_seen))
    foreach (disp_log[b][i]) begin
      `CHK(!disp_log[b][i].report, $sformatf("sync report for channel %0d", b))
    end
    `CHK(disp_log[a].size() == 8 && disp_log[b].size() == 8, "eight dispatches of each channel")
    settle(20_000);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    string name;
    int    span;
    if (!$value$plusargs("TEST=%s", name)) name = "r2_one";
    if (!$value$plusargs("SPAN=%d", span)) span = 60_000;
    trace = $test$plusargs("TRACE");

    now          = 0;
    lane_min     = 200;
    lane_max     = 300;
    drain_min    = 2;
    drain_max    = 20;
    dumps_min    = 0;
    dumps_max    = 2;
    lat_min      = 10;
    lat_max      = 400;
    apply_pct    = 70;
    oldgen_pct   = 0;
    flag_pct     = 20;
    chctl_pct    = 70;
    err_pct      = 80;
    head_new     = 1'b1;
    head_deadline = NEVER;
    for (int s = 0; s < STREAMS; s++) set_ring(s, '0, 0, 1'b0);
    for (int l = 0; l < LANES; l++) begin
      lane_proc[l]    = 1'b0;
      lane_seen[l]    = 1'b0;
      lane_started[l] = 1'b0;
      lane_idle[l]    = 0;
      lane_block[l]   = 1'b0;
      lane_planned[l] = 1'b0;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      m_active[c]      = 1'b0;
      m_configured[c]  = 1'b0;
      m_in_flight[c]   = 1'b0;
      m_overrun[c]     = 1'b0;
      m_started[c]     = 1'b0;
      m_priv_known[c]  = 1'b0;
      m_session[c]     = '0;
      m_gen[c]         = '0;
      m_owed[c]        = 0;
      m_next_block[c]  = '0;
      m_slot_valid[c]  = 1'b0;
      m_slot_sync[c]   = 1'b0;
      m_slot_half[c]   = 1'b0;
      m_report_at[c]   = -1;
      m_blocks[c]      = 0;
      m_dispatches[c]  = 0;
      m_stale_due[c]   = 1'b0;
      m_last_result[c] = 0;
      m_last_disp[c]   = 0;
      m_cfg[c]         = '0;
      stale_mark[c]    = 1'b0;
    end

    rst_n          = 1'b0;
    cmd_valid      = 1'b0;
    cmd            = '0;
    chctl_ready    = 1'b0;
    disp_ready     = '0;
    wb_valid       = '0;
    wb             = '0;
    upd_valid      = 1'b0;
    upd            = '0;
    wblock         = '0;
    stream_running = '1;
    stream_start   = '0;
    stream_decim   = '0;
    tick_index     = 48'd4096;
    tick_num       = '0;
    tick_enable    = 1'b0;
    tick_period    = 32'd1048576;
    rb_tick_capture = 1'b0;
    err_ready      = 1'b0;
    util_clear     = 1'b0;
    lane_busy      = '0;
    count_idle     = 1'b0;
    cycles(8);
    rst_n = 1'b1;
    cycles(4);

    case (name)
      "r2_one":      test_r2(1);
      "r2_two":      test_r2(2);
      "r7":          test_r7();
      "interlock":   test_interlock();
      "overrun":     test_overrun();
      "commands":    test_commands();
      "round_robin": test_round_robin();
      "oldest_first": test_oldest_first();
      "err_wait":    test_err_wait();
      "start_checks": test_start_checks();
      "start_tick":  test_start_tick();
      "tick_ahead":  test_tick_ahead();
      "tick_stream_start": test_tick_stream_start();
      "tick_enable": test_tick_enable();
      "tick_restart": test_tick_restart();
      "phase_step":  test_phase_step();
      "sync_report": test_sync_report();
      "full_load":   test_full_load(span);
      default:       $fatal(1, "unknown test %s", name);
    endcase

    `CHK(exp_errs.size() == 0, "every expected error record was written")
    `CHK(cmd_q.size() == 0, "every command was taken")
    finish($sformatf("sched_%s", name));
  end

endmodule
