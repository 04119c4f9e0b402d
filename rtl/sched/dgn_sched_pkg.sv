// =============================================================================
// dgn_sched_pkg.sv : scheduler command decode and record helpers
// =============================================================================

package dgn_sched_pkg;

  import dgn_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam int OWED_W = 10;  // signed, results can overtake the write-back
  localparam int LAG_W = 8;  // saturated W - b used for priority
  localparam int USABLE_LAG = 160;  // largest W - b still dispatched
  localparam int INTEG_MAX = 20;
  localparam int SPACING_MIN = 52;
  localparam int SPACING_MAX = 1024;
  localparam int SEC_MAX = 1024;
  localparam int LFSR_MAX = 14;

  // Code memory bound checked at START
  localparam int RATE_BLOCK_WORDS = 30;  // code memory words one channel may read per block
  localparam logic [31:0] CODE_RATE_LIMIT = 32'd31 << 27;  // 31/32 chip per sample
  localparam int PERIOD_WORDS_W = CHIP_W - 5;
  localparam int RATE_NEED_W = 32 + PERIOD_WORDS_W + 1;

  typedef logic signed [OWED_W-1:0] owed_t;

  // Per-channel lengths kept beside the pending slot and for START checks
  typedef struct packed {
    logic                     pair;
    logic [1:0]               memory;
    logic [CHIP_W-1:0]        code_len;
    logic [1:0][SECLEN_W-1:0] sec_len;
    logic [INTEG_W-1:0]       integ;
    logic [INTEG_W-1:0]       data_integ;
  } lengths_t;

  // Loop deltas held in the pending slot
  typedef struct packed {
    logic [1:0][SEC_W-1:0]   sec;
    logic [1:0][INTEG_W-1:0] integ;
  } deltas_t;

  // Replacement values held in the pending slot
  typedef struct packed {
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic [31:0] code_step;
  } rates_t;

  // Next tick of a channel, held from its derivation to its next dispatch
  typedef struct packed {
    sidx_t       sidx;
    logic [15:0] num;
  } tick_slot_t;

  // Compact error record before formatting
  typedef struct packed {
    err_code_e code;
    ch_t       channel;
    session_t  session;
    cmd_op_e   op;
    blk_t      block;
    blk_t      wblock;
  } err_info_t;

  // Functions take whole shadow words, records and contexts and read only
  // some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Configuration decode
  // ---------------------------------------------------------------------------
  function automatic comp_cfg_t comp_from_shadow(input shadow_t shadow, input int unsigned comp);
    comp_cfg_t cfg;
    logic [31:0] lfsr_word;
    logic [31:0] taps_word;
    logic [31:0] init_word;
    logic [31:0] sec_word;
    lfsr_word    = (comp == 0) ? shadow[SH_C0_LFSR_CFG] : shadow[SH_C1_LFSR_CFG];
    taps_word    = (comp == 0) ? shadow[SH_C0_B_TAPS] : shadow[SH_C1_B_TAPS];
    init_word    = (comp == 0) ? shadow[SH_C0_INIT] : shadow[SH_C1_INIT];
    sec_word     = (comp == 0) ? shadow[SH_C0_SEC] : shadow[SH_C1_SEC];
    cfg.src      = code_src_e'((comp == 0) ? shadow[SH_CFG0][3] : shadow[SH_CFG0][4]);
    cfg.a_taps   = lfsr_word[13:0];
    cfg.a_len    = lfsr_word[19:16];
    cfg.b_len    = lfsr_word[23:20];
    cfg.b_taps   = taps_word[13:0];
    cfg.a_init   = init_word[13:0];
    cfg.b_init   = init_word[29:16];
    cfg.mem_base = (comp == 0) ? shadow[SH_MEM_BASE][13:0] : shadow[SH_MEM_BASE][29:16];
    cfg.sec_base = sec_word[13:0];
    cfg.sec_len  = sec_word[26:16];
    return cfg;
  endfunction

  function automatic ch_cfg_t cfg_from_shadow(input shadow_t shadow);
    ch_cfg_t cfg;
    cfg.stream     = shadow[SH_CFG0][1:0];
    cfg.pair       = shadow[SH_CFG0][2];
    cfg.boc_en     = shadow[SH_CFG0][5];
    cfg.boc_cos    = shadow[SH_CFG0][6];
    cfg.boc_ratio  = shadow[SH_CFG0][11:7];
    cfg.code_len   = shadow[SH_CFG1][13:0];
    cfg.integ      = shadow[SH_CFG1][20:16];
    cfg.data_integ = shadow[SH_CFG1][28:24];
    cfg.spacing1   = shadow[SH_SPACING][10:0];
    cfg.spacing2   = shadow[SH_SPACING][26:16];
    cfg.comp[0]    = comp_from_shadow(shadow, 0);
    cfg.comp[1]    = comp_from_shadow(shadow, 1);
    return cfg;
  endfunction

  function automatic lengths_t lengths_of(input ch_cfg_t cfg);
    lengths_t lengths;
    lengths.pair       = cfg.pair;
    lengths.memory[0]  = cfg.comp[0].src == SRC_MEMORY;
    lengths.memory[1]  = cfg.comp[1].src == SRC_MEMORY;
    lengths.code_len   = cfg.code_len;
    lengths.sec_len[0] = cfg.comp[0].sec_len;
    lengths.sec_len[1] = cfg.comp[1].sec_len;
    lengths.integ      = cfg.integ;
    lengths.data_integ = cfg.data_integ;
    return lengths;
  endfunction

  // ---------------------------------------------------------------------------
  // CONFIGURE range checks
  // ---------------------------------------------------------------------------
  function automatic logic spacing_bad(input logic [SPACING_W-1:0] spacing);
    return (spacing < SPACING_W'(SPACING_MIN)) || (spacing > SPACING_W'(SPACING_MAX));
  endfunction

  function automatic logic integ_bad(input logic [INTEG_W-1:0] integ);
    return (integ == '0) || (integ > INTEG_W'(INTEG_MAX));
  endfunction

  function automatic logic lfsr_len_bad(input logic [LFSRLEN_W-1:0] len);
    return (len == '0) || (len > LFSRLEN_W'(LFSR_MAX));
  endfunction

  function automatic logic comp_bad(input comp_cfg_t comp);
    logic bad;
    bad = (comp.sec_len == '0) || (comp.sec_len > SECLEN_W'(SEC_MAX));
    if (comp.src == SRC_LFSR) begin
      bad = bad || lfsr_len_bad(comp.a_len) || lfsr_len_bad(comp.b_len);
    end
    return bad;
  endfunction

  function automatic logic cfg_bad(input ch_cfg_t cfg, input int unsigned streams);
    logic bad;
    bad = (32'(cfg.stream) >= streams);
    bad = bad || (cfg.code_len < CHIP_W'(5));
    bad = bad || integ_bad(cfg.integ);
    bad = bad || (cfg.pair && integ_bad(cfg.data_integ));
    bad = bad || spacing_bad(cfg.spacing1) || spacing_bad(cfg.spacing2);
    bad = bad || comp_bad(cfg.comp[0]) || comp_bad(cfg.comp[1]);
    bad = bad || (cfg.boc_en && cfg.boc_ratio == '0);
    return bad;
  endfunction

  // ---------------------------------------------------------------------------
  // START range checks
  // ---------------------------------------------------------------------------
  // Component 1 is checked in pair mode only, because single mode holds its
  // START values and does not check DATA_INTEG.
  function automatic logic start_bad(input shadow_t shadow, input lengths_t lengths);
    logic bad;
    bad = (shadow[SH_CODE_POS][13:0] >= lengths.code_len);
    bad = bad || (SECLEN_W'(shadow[SH_CODE_POS][25:16]) >= lengths.sec_len[0]);
    bad = bad || (shadow[SH_CODE_POS1][20:16] >= lengths.integ);
    if (lengths.pair) begin
      bad = bad || (SECLEN_W'(shadow[SH_CODE_POS1][9:0]) >= lengths.sec_len[1]);
      bad = bad || (shadow[SH_CODE_POS1][28:24] >= lengths.data_integ);
    end
    return bad;
  endfunction

  // Words a memory component reads per code period, one more when the period
  // ends inside a word
  function automatic logic [PERIOD_WORDS_W-1:0] period_words(input logic [CHIP_W-1:0] len);
    return PERIOD_WORDS_W'(len >> 6) + ((len[5:0] != '0) ? PERIOD_WORDS_W'(2) : '0);
  endfunction

  // n * P * c > RATE_BLOCK_WORDS * L * 2^22, or c at or above the limit, with n the
  // memory components in use
  function automatic logic rate_bad(input logic [1:0] memory, input logic [CHIP_W-1:0] len,
                                    input logic [31:0] code_rate);
    logic [RATE_NEED_W-1:0] need;
    logic [RATE_NEED_W-1:0] allowed;
    need    = RATE_NEED_W'(code_rate) * RATE_NEED_W'(period_words(len));
    need    = (memory == 2'b11) ? need << 1 : need;
    allowed = RATE_NEED_W'(RATE_BLOCK_WORDS) * RATE_NEED_W'(len) << 22;
    return (memory != '0) && (need > allowed || code_rate >= CODE_RATE_LIMIT);
  endfunction

  // ---------------------------------------------------------------------------
  // Modulo helpers
  // ---------------------------------------------------------------------------
  // Both operands are below the length, so one conditional subtract is enough.
  function automatic logic [SEC_W-1:0] sec_add(
      input logic [SEC_W-1:0] index, input logic [SEC_W-1:0] delta, input logic [SECLEN_W-1:0] len);
    logic [SECLEN_W-1:0] sum;
    sum = SECLEN_W'(index) + SECLEN_W'(delta);
    if (sum >= len) begin
      sum = sum - len;
    end
    return sum[SEC_W-1:0];
  endfunction

  function automatic logic [INTEG_W-1:0] integ_add(input logic [INTEG_W-1:0] count,
                                                   input logic [INTEG_W-1:0] delta,
                                                   input logic [INTEG_W-1:0] len);
    logic [INTEG_W:0] sum;
    sum = {1'b0, count} + {1'b0, delta};
    if (sum >= {1'b0, len}) begin
      sum = sum - {1'b0, len};
    end
    return sum[INTEG_W-1:0];
  endfunction

  function automatic deltas_t deltas_add(input deltas_t held, input deltas_t delta,
                                         input lengths_t lengths);
    deltas_t sum;
    sum.sec[0]   = sec_add(held.sec[0], delta.sec[0], lengths.sec_len[0]);
    sum.sec[1]   = sec_add(held.sec[1], delta.sec[1], lengths.sec_len[1]);
    sum.integ[0] = integ_add(held.integ[0], delta.integ[0], lengths.integ);
    sum.integ[1] = integ_add(held.integ[1], delta.integ[1], lengths.data_integ);
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic rec_t err_record(input err_info_t info);
    rec_t record;
    record    = '0;
    record[0] = {28'd0, info.op, info.code, info.session, 1'b0, info.channel, REC_ERROR};
    record[1] = 64'(info.block);
    record[2] = 64'(info.wblock);
    return record;
  endfunction

  function automatic logic [15:0][31:0] readback_words(input ctx_arch_t arch,
                                                       input ch_status_t status);
    logic [15:0][31:0] words;
    words = '0;
    words[0] = arch.carr_phase;
    words[1] = arch.carr_cycles;
    words[2] = arch.carr_rate;
    words[3] = arch.code_frac;
    words[4] = arch.code_rate;
    words[5] = {6'd0, arch.sec_idx[0], 2'd0, arch.chip_idx};
    words[6] = {3'd0, arch.integ_cnt[1], 3'd0, arch.integ_cnt[0], 6'd0, arch.sec_idx[1]};
    words[7] = arch.epoch_cnt;
    words[8] = arch.next_block[31:0];
    words[9] = 32'(arch.next_block[BLK_W-1:32]);
    words[10] = {
      8'd0, status.gen, status.session, 5'd0, status.overrun, status.configured, status.active
    };
    words[11] = arch.code_step;
    words[12] = arch.next_tick_sidx[31:0];
    words[13] = 32'(arch.next_tick_sidx[SIDX_W-1:32]);
    words[14] = {16'd0, arch.next_tick_num};
    return words;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
