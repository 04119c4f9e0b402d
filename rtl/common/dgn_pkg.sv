// =============================================================================
// dgn_pkg.sv : shared constants, types and inter-unit records
// =============================================================================

package dgn_pkg;

  // ---------------------------------------------------------------------------
  // Build limits
  // ---------------------------------------------------------------------------
  localparam int MAX_CHANNELS   = 128;
  localparam int MAX_STREAMS    = 4;
  localparam int LANES          = 4;
  localparam int CH_W           = 7;
  localparam int STREAM_W       = 2;
  localparam int LANE_W         = 2;
  localparam int RF_BITS        = 4;   // internal sample component width
  localparam int BEAT_SAMPLES   = 4;

  // ---------------------------------------------------------------------------
  // Sample ring geometry
  // ---------------------------------------------------------------------------
  localparam int BLOCK_SAMPLES  = 1024;
  localparam int WORD_SAMPLES   = 64;
  localparam int BLOCK_WORDS    = BLOCK_SAMPLES / WORD_SAMPLES;   // 16
  localparam int BEATS_PER_BLOCK = BLOCK_SAMPLES / BEAT_SAMPLES;  // 256
  localparam int RING_BLOCKS    = 163;
  localparam int RING_USABLE    = 160;
  localparam int RING_WORDS     = RING_BLOCKS * BLOCK_WORDS;      // 2608
  localparam int RING_ADDR_W    = 12;
  localparam int RING_SLOTS     = 6;
  localparam int SLOT_ACQ       = 4;
  localparam int SLOT_WRITER    = 5;

  // ---------------------------------------------------------------------------
  // Indices and counters
  // ---------------------------------------------------------------------------
  localparam int SIDX_W         = 48;   // input and stream sample indices
  localparam int BLK_W          = 38;   // stream block number, SIDX_W - 10
  localparam int SESSION_W      = 8;
  localparam int GEN_W          = 8;
  localparam int CHIP_W         = 14;
  localparam int SEC_W          = 10;
  localparam int SECLEN_W       = 11;
  localparam int LFSR_W         = 14;
  localparam int LFSRLEN_W      = 4;
  localparam int INTEG_W        = 5;
  localparam int SPACING_W      = 11;
  localparam int BOC_RATIO_W    = 5;
  localparam int NOISE_LFSR_W   = 15;
  localparam int CODEMEM_AW     = 14;   // 16,384 words of 64 bits
  localparam int CODEMEM_DW     = 64;

  typedef logic [SIDX_W-1:0]    sidx_t;
  typedef logic [BLK_W-1:0]     blk_t;
  typedef logic [CH_W-1:0]      ch_t;
  typedef logic [STREAM_W-1:0]  stream_t;
  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [GEN_W-1:0]     gen_t;

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  // One complex sample, components sign-extended to RF_BITS
  typedef struct packed {
    logic signed [RF_BITS-1:0] i;
    logic signed [RF_BITS-1:0] q;
  } cplx4_t;

  // One ring word as delivered to readers
  typedef cplx4_t [WORD_SAMPLES-1:0] ring_word_t;

  // One beat of a lane, sample 0 first
  typedef cplx4_t [BEAT_SAMPLES-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Host command queue
  // ---------------------------------------------------------------------------
  localparam int SHADOW_WORDS   = 32;
  localparam int CMDQ_DEPTH     = 8;

  typedef enum logic [3:0] {
    CMD_NOP       = 4'd0,
    CMD_CONFIGURE = 4'd1,
    CMD_START     = 4'd2,
    CMD_STOP      = 4'd3,
    CMD_NCO_WRITE = 4'd4,
    CMD_READBACK  = 4'd5
  } cmd_op_e;

  typedef logic [SHADOW_WORDS-1:0][31:0] shadow_t;

  typedef struct packed {
    cmd_op_e op;
    ch_t     channel;
    logic    start_at_block;   // START: use the block in the shadow words
    shadow_t shadow;
  } cmd_t;

  // Shadow word indices
  localparam int SH_CFG0        = 0;   // stream, modes, BOC
  localparam int SH_CFG1        = 1;   // code length, integration counts
  localparam int SH_SPACING     = 2;
  localparam int SH_C0_LFSR_CFG = 3;   // comp 0 A taps, lengths
  localparam int SH_C0_B_TAPS   = 4;
  localparam int SH_C0_INIT     = 5;   // comp 0 period-start states
  localparam int SH_C1_LFSR_CFG = 6;
  localparam int SH_C1_B_TAPS   = 7;
  localparam int SH_C1_INIT     = 8;
  localparam int SH_MEM_BASE    = 9;   // memory-code base words
  localparam int SH_C0_SEC      = 10;  // secondary base and length
  localparam int SH_C1_SEC      = 11;
  localparam int SH_CARR_RATE   = 12;
  localparam int SH_CARR_PHASE  = 13;
  localparam int SH_CODE_RATE   = 14;
  localparam int SH_CODE_FRAC   = 15;
  localparam int SH_CODE_POS    = 16;  // chip index, comp 0 secondary index
  localparam int SH_CODE_POS1   = 17;  // comp 1 secondary index, integration phases
  localparam int SH_START_BLOCK = 18;
  localparam int SH_C0_STATE    = 19;  // comp 0 LFSR states at chip i-1
  localparam int SH_C1_STATE    = 20;
  localparam int SH_LOOP0       = 21;  // words 21..31 belong to loop and lock
  localparam int SH_LOOP_LAST   = 31;

  // ---------------------------------------------------------------------------
  // Static channel configuration
  // ---------------------------------------------------------------------------
  typedef enum logic {
    SRC_LFSR   = 1'b0,
    SRC_MEMORY = 1'b1
  } code_src_e;

  typedef struct packed {
    code_src_e                src;
    logic [LFSRLEN_W-1:0]     a_len;     // stages 1..14
    logic [LFSRLEN_W-1:0]     b_len;
    logic [LFSR_W-1:0]        a_taps;    // bit k-1 set: stage k feeds back
    logic [LFSR_W-1:0]        b_taps;
    logic [LFSR_W-1:0]        a_init;    // state at chip 0 of every period
    logic [LFSR_W-1:0]        b_init;
    logic [CODEMEM_AW-1:0]    mem_base;  // first word of a memory code
    logic [CODEMEM_AW-1:0]    sec_base;  // first word of the secondary code
    logic [SECLEN_W-1:0]      sec_len;   // 1..1024
  } comp_cfg_t;

  typedef struct packed {
    stream_t                  stream;
    logic                     pair;      // data/pilot pair on one channel
    logic                     boc_en;
    logic                     boc_cos;
    logic [BOC_RATIO_W-1:0]   boc_ratio; // 2m/n, 1..31
    logic [CHIP_W-1:0]        code_len;  // L, 1..16,383
    logic [INTEG_W-1:0]       integ;     // M, pilot or single periods per dump
    logic [INTEG_W-1:0]       data_integ;// D, data periods per dump (pair)
    logic [SPACING_W-1:0]     spacing1;  // early/late, 1/1024 chip
    logic [SPACING_W-1:0]     spacing2;  // very early/very late
    comp_cfg_t [1:0]          comp;      // 0: pilot or single, 1: data
  } ch_cfg_t;

  // ---------------------------------------------------------------------------
  // Architectural channel context (scheduler-visible)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]              carr_phase;
    logic [31:0]              carr_cycles;
    logic [31:0]              carr_rate;     // signed
    logic [31:0]              code_frac;
    logic [31:0]              code_rate;     // unsigned, below 2^32
    logic [31:0]              code_step;     // signed, spread over next block
    logic [CHIP_W-1:0]        chip_idx;      // prompt chip of next sample
    logic [1:0][SEC_W-1:0]    sec_idx;       // per component
    logic [1:0][INTEG_W-1:0]  integ_cnt;     // periods into current dump
    logic [31:0]              epoch_cnt;     // primary periods since start
    blk_t                     next_block;
    sidx_t                    next_tick_sidx;// stream index of next tick
    logic [15:0]              next_tick_num;
    logic                     first_integ;   // first integration not yet closed
    logic                     fresh;         // private part not yet built
    logic [1:0][2*LFSR_W-1:0] start_state;   // {A,B} at chip i-1, fresh only
  } ctx_arch_t;

  // Lane- and generator-owned part, opaque to the scheduler
  localparam int CTX_PRIV_W = 640;
  typedef logic [CTX_PRIV_W-1:0] ctx_priv_t;

  typedef struct packed {
    ctx_arch_t arch;
    ctx_priv_t priv;
  } ctx_t;

  // ---------------------------------------------------------------------------
  // Scheduler to lane: one dispatched block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ch_t       channel;
    session_t  session;
    gen_t      gen;
    stream_t   stream;
    blk_t      block;
    sidx_t     tick_step;          // tick period in stream samples
    ch_cfg_t   cfg;
    ctx_t      ctx;
  } dispatch_t;

  // Lane to scheduler: one finished block
  typedef struct packed {
    ch_t       channel;
    session_t  session;
    logic      stale;              // ring reported overwrite during the block
    logic [7:0] pilot_dumps;       // dumps that need a loop result
    ctx_t      ctx;
  } writeback_t;

  // ---------------------------------------------------------------------------
  // Events: dumps and tick latches, in sample order per channel
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EV_DUMP      = 2'd0,   // pilot or single dump, six taps
    EV_DATA_DUMP = 2'd1,   // pair mode data prompt
    EV_TICK      = 2'd2
  } ev_kind_e;

  typedef struct packed {
    logic signed [31:0] i;
    logic signed [31:0] q;
  } sum_t;

  localparam int TAP_VE  = 0;
  localparam int TAP_E   = 1;
  localparam int TAP_P   = 2;
  localparam int TAP_L   = 3;
  localparam int TAP_VL  = 4;
  localparam int TAP_AUX = 5;
  localparam int TAPS    = 6;

  typedef struct packed {
    ev_kind_e                 kind;
    ch_t                      channel;
    session_t                 session;
    gen_t                     gen;
    sidx_t                    sidx;        // dump: first sample of new integration
                                           // tick: the tick sample
    logic [15:0]              tick_num;
    logic                     partial;     // integration shorter than programmed
    logic [INTEG_W-1:0]       periods;     // periods in the closed integration
    sum_t [TAPS-1:0]          sums;
    logic [31:0]              carr_phase;  // values at sidx
    logic [31:0]              carr_cycles;
    logic [31:0]              carr_rate;
    logic [31:0]              code_frac;
    logic [31:0]              code_rate;
    logic [CHIP_W-1:0]        chip_idx;
    logic [1:0][SEC_W-1:0]    sec_idx;
    logic [1:0][INTEG_W-1:0]  integ_cnt;
    logic [31:0]              epoch_cnt;
  } event_t;

  // Lock state appended by the lock unit
  typedef struct packed {
    logic        pair;           // channel runs a data/pilot pair
    logic        pll_lock;
    logic        fll_lock;
    logic        bit_sync;
    logic        sec_sync;
    logic        cycle_slip;
    logic [15:0] cn0;            // dB-Hz, unsigned Q8.8
    logic [15:0] pli;            // phase-lock indicator, signed Q1.14 in 16
    logic [SEC_W-1:0] sync_delta;// index correction found at this dump
    logic        sync_valid;     // sync_delta is new at this dump
    logic        lol;            // loss of lock since START (sticky)
    logic        lol_new;        // loss of lock declared at this dump
  } lock_state_t;

  typedef struct packed {
    event_t      ev;
    lock_state_t lock;
  } lock_event_t;

  // ---------------------------------------------------------------------------
  // Loop processor to scheduler: one result per pilot dump
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ch_t                      channel;
    session_t                 session;
    gen_t                     gen;
    logic                     apply;       // 0: acknowledge only
    logic [31:0]              carr_rate;
    logic [31:0]              code_rate;
    logic [31:0]              code_step;
    logic [1:0][SEC_W-1:0]    sec_delta;   // added modulo sec_len
    logic [1:0][INTEG_W-1:0]  integ_delta; // added modulo integ
    logic                     sync;        // the dump carried sync_valid
    logic                     half_step;   // carrier phase + 2^31 at dispatch
  } loop_update_t;

  // ---------------------------------------------------------------------------
  // Channel control broadcast from the scheduler to loop and lock units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cmd_op_e  op;          // CONFIGURE, START, STOP or NCO_WRITE
    ch_t      channel;
    session_t session;     // session after the command
    gen_t     gen;         // update generation after the command
    shadow_t  shadow;
  } chctl_t;

  // ---------------------------------------------------------------------------
  // Records written to host rings
  // ---------------------------------------------------------------------------
  localparam int REC_BYTES = 64;
  localparam int REC_BITS  = 512;

  typedef enum logic [1:0] {
    RING_MEAS = 2'd0,
    RING_SYM  = 2'd1,
    RING_ACQ  = 2'd2
  } ring_e;

  typedef enum logic [7:0] {
    REC_MEAS     = 8'h01,
    REC_MARKER   = 8'h02,
    REC_SYMBOL   = 8'h03,
    REC_SEARCH   = 8'h04,
    REC_VERIFY   = 8'h05,
    REC_ERROR    = 8'h06
  } rec_type_e;

  typedef enum logic [7:0] {
    ERR_OVERRUN_DISPATCH = 8'h01,
    ERR_OVERRUN_READ     = 8'h02,
    ERR_CMD_REFUSED      = 8'h03
  } err_code_e;

  // Record as eight little-endian 64-bit words, word 0 first
  typedef logic [7:0][63:0] rec_t;

  // ---------------------------------------------------------------------------
  // Front end and time base settings from registers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        enable;
    logic        mix_en;
    logic [1:0]  decim_log2;   // 1, 2, 4 or 8
    logic [3:0]  shift;        // requantizer right shift
    logic [31:0] mix_rate;
    logic [31:0] mix_phase;    // loaded when the stream is enabled
  } stream_cfg_t;

  typedef struct packed {
    logic        enable;
    sidx_t       phase;        // input index of tick 0
    logic [31:0] period;       // input samples
  } tick_cfg_t;

  // Pulse blanking, bit histograms and 1PPS
  localparam int BLANK_DELAY    = 15;  // instants of look-ahead
  localparam int BLANK_THRESH_W = 4;
  localparam int BLANK_PRE_W    = 4;
  localparam int BLANK_POST_W   = 16;
  localparam int HIST_COUNT_W   = 16;
  localparam int HIST_MAX_MAGS  = 8;   // magnitudes of a 4-bit code
  localparam int PPS_WIDTH_W    = 24;

  typedef struct packed {
    logic                      enable;
    logic [BLANK_THRESH_W-1:0] threshold;  // on m(I) + m(Q)
    logic [BLANK_PRE_W-1:0]    pre;
    logic [BLANK_POST_W-1:0]   post;
  } blank_cfg_t;

  typedef struct packed {
    logic                    enable;
    logic [HIST_COUNT_W-1:0] length;       // instants per window, 0 acts as 1
  } hist_cfg_t;

  // One held histogram window as host register words
  typedef struct packed {
    logic [HIST_COUNT_W-1:0]                      windows;
    logic                                         valid;
    logic [31:0]                                  start;   // input index, bits 31:0
    logic [1:0][HIST_COUNT_W-1:0]                 neg;     // Q, I
    logic [1:0][HIST_MAX_MAGS-1:0][HIST_COUNT_W-1:0] mag;  // Q, I by magnitude
  } hist_t;

  typedef struct packed {
    logic                   enable;
    sidx_t                  phase;   // core input index of pulse 0
    logic [31:0]            period;  // sample-domain indices
    logic [PPS_WIDTH_W-1:0] width;   // sample clocks, 0 acts as 1
  } pps_cfg_t;

  // Per-channel status for host registers
  typedef struct packed {
    logic     active;
    logic     configured;
    logic     overrun;
    session_t session;
    gen_t     gen;
  } ch_status_t;

  // Helpers for the carrier and mixer phase table
  function automatic logic signed [2:0] phase_cos(input logic [2:0] k);
    case (k)
      3'd0, 3'd7: phase_cos = 3'sd2;
      3'd1, 3'd6: phase_cos = 3'sd1;
      3'd2, 3'd5: phase_cos = -3'sd1;
      default:    phase_cos = -3'sd2;
    endcase
  endfunction

  function automatic logic signed [2:0] phase_sin(input logic [2:0] k);
    case (k)
      3'd1, 3'd2: phase_sin = 3'sd2;
      3'd0, 3'd3: phase_sin = 3'sd1;
      3'd4, 3'd7: phase_sin = -3'sd1;
      default:    phase_sin = -3'sd2;
    endcase
  endfunction

endpackage
