// =============================================================================
// dgn_loop_pkg.sv : loop processor types and constants
// =============================================================================

package dgn_loop_pkg;

  import dgn_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int BW_W = 16;  // bandwidth, Q8.8 Hz
  localparam int COEF_W = 48;  // coefficient, Q24.24
  localparam int STATE_W = 48;  // filter state, Q32.16
  localparam int ERR_W = 16;  // carrier discriminator output
  localparam int EC_W = 18;  // code discriminator output, 2^-16 chip
  localparam int EC_MAX = 131071;  // code error clamp, two chips
  localparam int TSUM_W = 40;  // tracking sum
  localparam int NORM_W = 24;  // normalized tap, signed
  localparam int NORM_LIM = 22;  // normalized magnitude bits
  localparam int CORD_W = 26;  // CORDIC x and y
  localparam int ANG_W = 21;  // CORDIC angle, 2^-20 cycle
  localparam int CORD_IT = 16;
  localparam int MAG_W = 25;
  localparam int BJ_W = 9;
  localparam int NC_W = 24;
  localparam int TC_W = 14;
  localparam int MAC_A_W = 49;
  localparam int MAC_B_W = 33;
  localparam int MAC_P_W = MAC_A_W + MAC_B_W;
  localparam int MAC_R_W = 64;
  localparam int DIV_N_W = 64;
  localparam int DIV_D_W = 48;
  localparam int DIV_Q_W = 64;
  localparam int TAP_SUMS = 6;  // VE, E, P, L, VL, AUX
  localparam int CORD_TAPS = 3;  // P, VE, VL
  localparam int POW_W = 46;  // tap power of the normalized taps
  localparam int SPOW_W = 48;  // smoothed prompt signal power
  localparam int SPOW_K = 5;  // its filter gain 2^-5
  localparam int SREF_W = 5;  // normalization shift of the smoothed power
  localparam int MAC_TAG_W = 4;
  localparam int MAC_SLOTS = 16;
  localparam int CORD_TAG_W = 3;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [31:0] G_PLL2 = 32'd129786134;  // 1/0.53
  localparam logic [31:0] G_PLL3 = 32'd87682156;  // 1/0.7845
  localparam logic [31:0] G_FOUR = 32'd275146605;  // 4
  localparam logic [31:0] C_A2 = 32'd1518270939;  // 1.414
  localparam logic [31:0] C_A3 = 32'd1181116006;  // 1.1
  localparam logic [31:0] C_B3 = 32'd2576980378;  // 2.4
  localparam logic [31:0] C_ONE = 32'd1073741824;  // 1.0

  localparam logic [ANG_W-1:0] ANG_HALF = ANG_W'(1 << 19);

  function automatic logic [ANG_W-1:0] cordic_angle(input int i);
    case (i)
      0:       cordic_angle = ANG_W'(131072);
      1:       cordic_angle = ANG_W'(77376);
      2:       cordic_angle = ANG_W'(40884);
      3:       cordic_angle = ANG_W'(20753);
      4:       cordic_angle = ANG_W'(10417);
      5:       cordic_angle = ANG_W'(5213);
      6:       cordic_angle = ANG_W'(2607);
      7:       cordic_angle = ANG_W'(1304);
      8:       cordic_angle = ANG_W'(652);
      9:       cordic_angle = ANG_W'(326);
      10:      cordic_angle = ANG_W'(163);
      11:      cordic_angle = ANG_W'(81);
      12:      cordic_angle = ANG_W'(41);
      13:      cordic_angle = ANG_W'(20);
      14:      cordic_angle = ANG_W'(10);
      default: cordic_angle = ANG_W'(5);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    STAGE_FLL   = 2'd0,
    STAGE_PULL  = 2'd1,
    STAGE_AIDED = 2'd2,
    STAGE_TRACK = 2'd3
  } stage_e;

  // ---------------------------------------------------------------------------
  // Per-channel settings, written by CONFIGURE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   pair;
    logic                   boc_en;
    logic [BOC_RATIO_W-1:0] boc_ratio;
    logic [INTEG_W-1:0]     integ;
    logic [INTEG_W-1:0]     data_integ;
    logic [SPACING_W-1:0]   spacing1;
    logic [SECLEN_W-1:0]    sec_len0;
    logic [SECLEN_W-1:0]    sec_len1;
    logic [BW_W-1:0]        pll_bw_pull;
    logic [BW_W-1:0]        pll_bw;
    logic [BW_W-1:0]        fll_bw_pull;
    logic [BW_W-1:0]        fll_bw_aid;
    logic [BW_W-1:0]        dll_bw_pull;
    logic [BW_W-1:0]        dll_bw;
    logic                   pll3;
    logic                   dll2;
    logic                   pilot;
    logic                   no_sync;
    logic                   lock_use;
    logic                   bj_en;
    logic [4:0]             track_acc;
    logic [7:0]             bj_limit;
    logic [NC_W-1:0]        nc;
    logic [31:0]            aid_scale;
    logic [TC_W-1:0]        tc;
    logic [7:0]             fll_len;
    logic [7:0]             pll_len;
  } loop_cfg_t;

  // ---------------------------------------------------------------------------
  // Per-channel loop state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COEF_W-1:0] kp1;
    logic [COEF_W-1:0] kp2;
    logic [COEF_W-1:0] kp3;
    logic [COEF_W-1:0] kf1;
    logic [COEF_W-1:0] kf2;
    logic [COEF_W-1:0] kd1;
    logic [COEF_W-1:0] kd2;
  } coef_t;

  typedef logic signed [TSUM_W-1:0] tsum_t;
  typedef tsum_t [2*TAP_SUMS-1:0] tsums_t;  // I at 2t, Q at 2t+1

  typedef struct packed {
    session_t                  session;
    gen_t                      gen;
    stage_e                    stage;
    logic [7:0]                updates;
    logic                      coef_valid;
    coef_t                     coef;
    logic signed [STATE_W-1:0] acc;
    logic signed [STATE_W-1:0] vel;
    logic signed [STATE_W-1:0] vel_c;
    logic [31:0]               carr_seed;
    logic [31:0]               code_seed;
    logic [31:0]               carr_last;
    logic [31:0]               code_last;
    logic                      ref_valid;
    logic signed [NORM_W-1:0]  ref_i;
    logic signed [NORM_W-1:0]  ref_q;
    logic                      wait_align;
    logic [4:0]                group;
    tsums_t                    sums;
    logic signed [BJ_W-1:0]    bj_cnt;
    logic                      spow_valid;
    logic [SREF_W-1:0]         spow_ref;
    logic signed [SPOW_W-1:0]  spow;
    logic                      half_check;
    logic                      half_skip;
  } loop_state_t;

  // ---------------------------------------------------------------------------
  // Dump sequencer states
  // ---------------------------------------------------------------------------
  typedef enum logic [5:0] {
    SQ_IDLE,
    SQ_CHECK,
    SQ_COEF_N,
    SQ_COEF_BT,
    SQ_COEF_X,
    SQ_COEF_X2,
    SQ_COEF_X3,
    SQ_COEF_CX,
    SQ_COEF_DIV,
    SQ_COEF_WAIT,
    SQ_GROUP,
    SQ_ALIGN,
    SQ_NORM_SCAN,
    SQ_NORM_SHIFT,
    SQ_CORD_ISSUE,
    SQ_POW_ISSUE,
    SQ_FLL_WAIT,
    SQ_FLL_SCAN,
    SQ_FLL_NORM,
    SQ_FLL_SHIFT,
    SQ_CORD_WAIT,
    SQ_DLL_PREP,
    SQ_DLL_POW,
    SQ_DLL_DIFF,
    SQ_DLL_FILT,
    SQ_DLL_MUL,
    SQ_DLL_DIV,
    SQ_DLL_WAIT,
    SQ_BJ_DIV,
    SQ_BJ_WAIT,
    SQ_FILT_ISSUE,
    SQ_FILT_WAIT,
    SQ_COMB1,
    SQ_COMB2,
    SQ_COMB3,
    SQ_COMB4,
    SQ_AID,
    SQ_CODE,
    SQ_CLAMP,
    SQ_SYNC_DIV,
    SQ_SYNC_WAIT,
    SQ_STAGE,
    SQ_DONE
  } seq_e;

  // ---------------------------------------------------------------------------
  // Shared MAC and divider requests
  // ---------------------------------------------------------------------------
  // Each requester drives zero outside its own sequencer states, so the core
  // merges the requests with a plain OR.
  typedef logic signed [MAC_R_W-1:0] mac_word_t;
  typedef mac_word_t [MAC_SLOTS-1:0] mac_bank_t;  // results by tag

  typedef struct packed {
    logic                      valid;
    logic signed [MAC_A_W-1:0] a;
    logic signed [MAC_B_W-1:0] b;
    logic [5:0]                shift;
    logic [MAC_TAG_W-1:0]      tag;
  } mac_req_t;

  typedef struct packed {
    logic               start;
    logic [DIV_N_W-1:0] dividend;
    logic [DIV_D_W-1:0] divisor;
    logic [6:0]         bits;
  } div_req_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic loop_cfg_t cfg_from_shadow(input shadow_t sh);
    loop_cfg_t c;
    c.pair        = sh[SH_CFG0][2];
    c.boc_en      = sh[SH_CFG0][5];
    c.boc_ratio   = sh[SH_CFG0][11:7];
    c.integ       = sh[SH_CFG1][20:16];
    c.data_integ  = sh[SH_CFG1][28:24];
    c.spacing1    = sh[SH_SPACING][10:0];
    c.sec_len0    = sh[SH_C0_SEC][26:16];
    c.sec_len1    = sh[SH_C1_SEC][26:16];
    c.pll_bw_pull = sh[SH_LOOP0][15:0];
    c.pll_bw      = sh[SH_LOOP0][31:16];
    c.fll_bw_pull = sh[SH_LOOP0+1][15:0];
    c.fll_bw_aid  = sh[SH_LOOP0+1][31:16];
    c.dll_bw_pull = sh[SH_LOOP0+2][15:0];
    c.dll_bw      = sh[SH_LOOP0+2][31:16];
    c.pll3        = sh[SH_LOOP0+3][0];
    c.dll2        = sh[SH_LOOP0+3][1];
    c.pilot       = sh[SH_LOOP0+3][2];
    c.no_sync     = sh[SH_LOOP0+3][3];
    c.lock_use    = sh[SH_LOOP0+3][4];
    c.bj_en       = sh[SH_LOOP0+3][5];
    c.track_acc   = sh[SH_LOOP0+3][12:8];
    c.bj_limit    = sh[SH_LOOP0+3][23:16];
    c.nc          = sh[SH_LOOP0+4][23:0];
    c.aid_scale   = sh[SH_LOOP0+5];
    c.tc          = sh[SH_LOOP0+6][13:0];
    c.fll_len     = sh[SH_LOOP0+6][23:16];
    c.pll_len     = sh[SH_LOOP0+6][31:24];
    return c;
  endfunction

  // Unsigned MAC operands
  function automatic logic signed [MAC_A_W-1:0] mac_ua(input logic [MAC_A_W-2:0] v);
    return {1'b0, v};
  endfunction

  function automatic logic signed [MAC_B_W-1:0] mac_ub(input logic [MAC_B_W-2:0] v);
    return {1'b0, v};
  endfunction

  // Number of bits of an unsigned value
  function automatic logic [6:0] bit_length(input logic [63:0] v);
    logic [6:0] n;
    n = '0;
    for (int b = 0; b < 64; b++) begin
      if (v[b]) n = 7'(b + 1);
    end
    return n;
  endfunction

endpackage
