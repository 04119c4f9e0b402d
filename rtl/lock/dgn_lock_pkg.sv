// =============================================================================
// dgn_lock_pkg.sv : lock unit settings, channel state and helpers
// =============================================================================

package dgn_lock_pkg;

  import dgn_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int SCALED_W = 16;  // scaled prompt component
  localparam int POWER_W = 32;  // NBP, |prompt|^2 of the scaled prompt
  localparam int AVG_MAX = 10;  // largest CN0_AVG
  localparam int S2_W = POWER_W + AVG_MAX;  // 42
  localparam int S4_W = 2 * POWER_W - 1 + AVG_MAX;  // 73
  localparam int WIN_W = AVG_MAX + 1;
  localparam int LOG_W = 22;  // LG(x) of up to 64 bits, Q6.16
  localparam int BINS = 20;
  localparam int BIN_W = 8;
  localparam int WINDOW = 32;  // signs per secondary search
  localparam int WINDOW_CW = 6;
  localparam int SYM_PER_W = 10;
  localparam int SKIP_W = SEC_W + 1;
  localparam int CN0_DB_GAIN = 197283;  // round(65536 * 10 * log10(2))
  localparam int LOW_W = 8;  // loss-of-lock runs, saturating
  localparam int PARK_SLOTS = 8;  // dumps held for their secondary search
  localparam int DEFER_SLOTS = 8;  // events of blocked channels
  localparam int WAIT_SLOTS = 8;  // START and CONFIGURE of blocked channels

  // Shadow words of the lock unit
  localparam int SH_LOCK_PLI = 28;
  localparam int SH_LOCK_CN0 = 29;
  localparam int SH_LOCK_SYNC = 30;
  localparam int SH_LOCK_SYM = 31;

  typedef enum logic [1:0] {
    SYNC_NONE = 2'd0,
    SYNC_BIT  = 2'd1,
    SYNC_SEC  = 2'd2
  } sync_mode_e;

  typedef enum logic [1:0] {
    SYM_WAIT = 2'd0,
    SYM_SKIP = 2'd1,
    SYM_RUN  = 2'd2
  } sym_state_e;

  // ---------------------------------------------------------------------------
  // Request sequence of the unit
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    S_IDLE,
    S_READ,
    S_SCALE,
    S_MULT,
    S_ADD,
    S_FILT1,
    S_FILT2,
    S_THR1,
    S_THR2,
    S_LOG,
    S_PLI1,
    S_PLI2,
    S_CN0,
    S_LOL,
    S_PARK,
    S_RESUME,
    S_SYM1,
    S_SYM2,
    S_FIX,
    S_OUT
  } step_e;

  // ---------------------------------------------------------------------------
  // Per-channel settings, loaded by CONFIGURE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [14:0]           pli_threshold;
    logic [3:0]            pli_filter;
    logic [3:0]            lock_count;      // 1 to 15
    logic [2:0]            fll_shift;
    logic [15:0]           code_period_db;
    logic [3:0]            cn0_avg;         // 1 to 10
    logic [4:0]            prompt_shift;
    sync_mode_e            sync_mode;
    logic [BIN_W-1:0]      bs_count;
    logic [BIN_W-1:0]      bs_margin;
    logic [LOW_W-1:0]      lol_count;       // 0 disables the fallback
    logic [INTEG_W-1:0]    sym_periods;
    logic                  pair;
    logic [CODEMEM_AW-1:0] sec_base;
    logic [SECLEN_W-1:0]   sec_len;
    logic [SECLEN_W-1:0]   sec_len1;
    logic [INTEG_W-1:0]    integ;
    logic [INTEG_W-1:0]    data_integ;
  } lock_cfg_t;

  // ---------------------------------------------------------------------------
  // Symbol buffer, part of the channel state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sym_state_e           state;
    logic [SKIP_W-1:0]    skip;
    logic [SYM_PER_W-1:0] periods;
    logic [31:0]          i;
    logic [31:0]          q;
    logic [31:0]          count;
    sidx_t                sidx;
  } sym_st_t;

  // ---------------------------------------------------------------------------
  // Per-channel state, cleared by START
  // ---------------------------------------------------------------------------
  typedef struct packed {
    session_t                   session;
    // previous scaled prompt
    logic                       have_prev;
    logic                       prev_one;
    logic signed [SCALED_W-1:0] prev_i;
    logic signed [SCALED_W-1:0] prev_q;
    // phase and frequency lock
    logic signed [POWER_W-1:0]  fd;
    logic [POWER_W-1:0]         fp;
    logic [3:0]                 pll_count;
    logic                       pll_lock;
    logic [3:0]                 fll_count;
    logic                       fll_lock;
    logic                       cycle_slip;
    logic [15:0]                pli;
    // loss of lock
    logic [LOW_W-1:0]           pli_high;
    logic [LOW_W-1:0]           pli_low;
    logic [LOW_W-1:0]           freq_low;
    logic                       armed;
    logic                       lol;
    // C/N0 window
    logic [15:0]                cn0;
    logic [WIN_W-1:0]           win_count;
    logic [INTEG_W-1:0]         win_periods;
    logic [S2_W-1:0]            s2;
    logic [S4_W-1:0]            s4;
    // sync
    logic [BINS-1:0][BIN_W-1:0] hist;
    logic                       bit_sync;
    logic                       sec_sync;
    logic [WINDOW-1:0]          sign_bits;
    logic [WINDOW_CW-1:0]       sign_count;
    logic [SEC_W-1:0]           sign_first;
    logic [SEC_W-1:0]           sign_last;
    // pending correction, whose flag is held in a register per channel
    gen_t                       pend_gen;
    logic [SEC_W-1:0]           pend_delta;
    // block of the last dump that carried a correction
    logic                       fix;
    blk_t                       fix_block;
    sym_st_t                    sym;
  } lock_channel_t;

  localparam int CFG_BITS = $bits(lock_cfg_t);
  localparam int STATE_BITS = $bits(lock_channel_t);

  // ---------------------------------------------------------------------------
  // Settings from the shadow words
  // ---------------------------------------------------------------------------
  function automatic lock_cfg_t cfg_from_shadow(input shadow_t shadow);
    lock_cfg_t cfg;
    logic [3:0] count;
    logic [3:0] avg;

    count              = shadow[SH_LOCK_PLI][23:20];
    avg                = shadow[SH_LOCK_CN0][19:16];

    cfg.pli_threshold  = shadow[SH_LOCK_PLI][14:0];
    cfg.pli_filter     = shadow[SH_LOCK_PLI][19:16];
    cfg.lock_count     = (count == 4'd0) ? 4'd1 : count;
    cfg.fll_shift      = shadow[SH_LOCK_PLI][26:24];
    cfg.code_period_db = shadow[SH_LOCK_CN0][15:0];
    cfg.cn0_avg        = (avg == 4'd0) ? 4'd1 : (avg > 4'(AVG_MAX)) ? 4'(AVG_MAX) : avg;
    cfg.prompt_shift   = shadow[SH_LOCK_CN0][28:24];
    case (shadow[SH_LOCK_SYNC][1:0])
      2'd1:    cfg.sync_mode = SYNC_BIT;
      2'd2:    cfg.sync_mode = SYNC_SEC;
      default: cfg.sync_mode = SYNC_NONE;
    endcase
    cfg.bs_count    = shadow[SH_LOCK_SYNC][15:8];
    cfg.bs_margin   = shadow[SH_LOCK_SYNC][23:16];
    cfg.lol_count   = shadow[SH_LOCK_SYNC][31:24];
    cfg.sym_periods = shadow[SH_LOCK_SYM][INTEG_W-1:0];
    cfg.pair        = shadow[SH_CFG0][2];
    cfg.sec_base    = shadow[SH_C0_SEC][CODEMEM_AW-1:0];
    cfg.sec_len     = shadow[SH_C0_SEC][16+:SECLEN_W];
    cfg.sec_len1    = shadow[SH_C1_SEC][16+:SECLEN_W];
    cfg.integ       = shadow[SH_CFG1][16+:INTEG_W];
    cfg.data_integ  = shadow[SH_CFG1][24+:INTEG_W];
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Lock counter: up to the limit when good, down to zero otherwise
  // ---------------------------------------------------------------------------
  // A CONFIGURE can lower the limit below a running count, so a good dump
  // clamps to the limit rather than testing for it.
  function automatic logic [3:0] count_step(input logic [3:0] count, input logic good,
                                            input logic [3:0] limit);
    if (good) begin
      return (count >= limit) ? limit : count + 1'b1;
    end
    return (count == '0) ? count : count - 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Run of dumps: cleared by a dump that breaks it, saturating
  // ---------------------------------------------------------------------------
  function automatic logic [LOW_W-1:0] run_step(input logic [LOW_W-1:0] count, input logic broken);
    if (broken) begin
      return '0;
    end
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Leading one of a 64-bit word, by halving
  // ---------------------------------------------------------------------------
  function automatic logic [5:0] leading_one(input logic [63:0] x);
    logic [31:0] half32;
    logic [15:0] half16;
    /* verilator lint_off UNUSEDSIGNAL */  // bit 0 never decides the position
    logic [ 7:0] half8;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ 3:1] half4;
    logic [ 5:0] lead;

    lead[5] = |x[63:32];
    half32  = lead[5] ? x[63:32] : x[31:0];
    lead[4] = |half32[31:16];
    half16  = lead[4] ? half32[31:16] : half32[15:0];
    lead[3] = |half16[15:8];
    half8   = lead[3] ? half16[15:8] : half16[7:0];
    lead[2] = |half8[7:4];
    half4   = lead[2] ? half8[7:5] : half8[3:1];
    lead[1] = |half4[3:2];
    lead[0] = lead[1] ? half4[3] : half4[1];
    return lead;
  endfunction

  // ---------------------------------------------------------------------------
  // Largest of the histogram counts other than one, as a tree
  // ---------------------------------------------------------------------------
  function automatic logic [BIN_W-1:0] max_other(input logic [BINS-1:0][BIN_W-1:0] counts,
                                                 input logic [4:0] skip);
    logic [31:0][BIN_W-1:0] level;

    level = '0;
    for (int b = 0; b < BINS; b++) begin
      level[b] = (5'(b) == skip) ? '0 : counts[b];
    end
    for (int width = 16; width >= 1; width = width / 2) begin
      for (int b = 0; b < width; b++) begin
        level[b] = (level[2*b] > level[2*b+1]) ? level[2*b] : level[2*b+1];
      end
    end
    return level[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Base-2 logarithm, unsigned Q6.16, of x > 0
  // ---------------------------------------------------------------------------
  function automatic logic [LOG_W-1:0] log2_fix(input logic [63:0] x);
    logic [ 5:0] lead;
    /* verilator lint_off UNUSEDSIGNAL */  // only the bits below the leading one are kept
    logic [71:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ 7:0] index;

    lead  = leading_one(x);
    wide  = {x, 8'd0} << (6'd63 - lead);
    index = wide[70:63];
    return {lead, dgn_lock_table_pkg::log_entry(index)};
  endfunction

  // ---------------------------------------------------------------------------
  // Inverse logarithm, floor(ET[m] * 2^j / 32768), for j up to 47
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // the table index takes bits 15:8 of the fraction
  function automatic logic [47:0] exp2_fix(input logic [LOG_W-1:0] y);
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the low bits are the discarded fraction
    logic [62:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */

    wide = 63'(dgn_lock_table_pkg::exp_entry(y[15:8])) << y[LOG_W-1:16];
    return wide[62:15];
  endfunction

  // ---------------------------------------------------------------------------
  // Scaled prompt component
  // ---------------------------------------------------------------------------
  function automatic logic signed [SCALED_W-1:0] scale_prompt(input logic signed [31:0] sum,
                                                              input logic [4:0] shift);
    logic signed [31:0] shifted;

    shifted = sum >>> shift;
    if (shifted > 32'sd32767) begin
      return 16'sh7fff;
    end else if (shifted < -32'sd32768) begin
      return -16'sh8000;
    end
    return shifted[SCALED_W-1:0];
  endfunction

endpackage
