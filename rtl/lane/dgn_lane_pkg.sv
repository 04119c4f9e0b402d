// =============================================================================
// dgn_lane_pkg.sv : correlator lane private context and pipeline records
// =============================================================================

package dgn_lane_pkg;

  import dgn_pkg::*;
  import dgn_codegen_pkg::*;

  localparam int SETS = 2;
  localparam int BEAT_W = 8;  // beat within a block
  localparam int EV_CREDITS = 4;  // events a lane holds, staged or queued
  localparam int EV_FIFO = EV_CREDITS - 1;  // lane event FIFO depth
  localparam int EV_CREDIT_W = 3;
  localparam int EV_GAP = 3;  // clocks between beats with events
  localparam int PART_W = 10;  // partial sum of one beat, up to 4 x 45
  localparam int WIPE_W = 7;  // wiped-off level, up to 3 x 15 in half LSBs
  localparam int WIPE_MAX = 3 * ((1 << RF_BITS) - 1);
  localparam int KPROD_W = 33;  // subcarrier product, modulo 2^33
  localparam int KOFFSET_LSB = 22;  // tap offsets are multiples of 2^22
  localparam int KHIGH_W = KPROD_W - KOFFSET_LSB;
  localparam int OFFSET_TAPS = 4;  // VE, E, L, VL
  localparam int RATE3_W = 34;  // three times a signed 32-bit rate
  localparam int SOFF_W = BEAT_W + 2;  // sample within a block

  typedef logic [SOFF_W-1:0] soff_t;

  localparam logic [NOISE_LFSR_W-1:0] NOISE_SEED = 15'h4000;

  // ---------------------------------------------------------------------------
  // Private context layout (ctx_priv_t)
  // ---------------------------------------------------------------------------
  localparam int PRIV_USED_W = TAPS * 64 + 2 * 2 * LFSR_W + NOISE_LFSR_W + 2 * INTEG_W + 1;
  localparam int PRIV_SPARE_W = CTX_PRIV_W - PRIV_USED_W;

  typedef struct packed {
    logic [PRIV_SPARE_W-1:0] spare;
    sum_t [TAPS-1:0]         sums;        // open integration sums
    lfsr_pair_t [1:0]        base_state;  // LFSR states at prompt chip - 1
    logic [NOISE_LFSR_W-1:0] noise;       // noise register at the prompt chip
    logic [1:0][INTEG_W-1:0] periods;     // epochs in the open integration
    logic                    data_first;  // data integration not yet closed
  } lane_priv_t;

  // ---------------------------------------------------------------------------
  // Dispatch fields a set holds for its whole block
  // ---------------------------------------------------------------------------
  // The rest of the dispatch record is read only in the clock of the take.
  typedef struct packed {
    ch_t                      channel;
    session_t                 session;
    gen_t                     gen;
    stream_t                  stream;
    blk_t                     block;
    logic                     pair;
    logic                     boc_en;
    logic                     boc_cos;
    logic [BOC_RATIO_W-1:0]   boc_ratio;
    logic [CHIP_W-1:0]        code_len;
    logic [INTEG_W-1:0]       integ;
    logic [INTEG_W-1:0]       data_integ;
    logic [SPACING_W-1:0]     spacing1;
    logic [SPACING_W-1:0]     spacing2;
    logic [1:0][SECLEN_W-1:0] sec_len;
    logic [31:0]              carr_rate;
    logic [31:0]              code_rate;    // as dispatched
    logic [1:0][2*LFSR_W-1:0] start_state;  // returned unchanged
  } lane_set_t;

  // ---------------------------------------------------------------------------
  // NCO state at one sample, for dumps and tick latches
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0][SEC_W-1:0]   sec;
    logic [1:0][INTEG_W-1:0] integ;
    logic [31:0]             epoch;
  } lane_count_t;

  typedef struct packed {
    logic [63:0]       carr;   // {cycles, phase}
    logic [31:0]       frac;
    logic [CHIP_W-1:0] chip;
    lane_count_t       count;
  } lane_snap_t;

  // ---------------------------------------------------------------------------
  // Event side of a beat
  // ---------------------------------------------------------------------------
  // The flags travel with every beat. The rest is held once per lane from the
  // per-sample stage to the accumulators, because beats with events are
  // EV_GAP clocks apart.
  typedef struct packed {
    logic dump0;
    logic dump1;
    logic tick;
  } lane_evflag_t;

  typedef struct packed {
    logic                    dump0;
    logic                    dump1;
    logic                    tick;
    logic                    tick_first;  // tick sample before the epoch
    logic [1:0]              partial;
    logic [1:0][INTEG_W-1:0] periods;
    logic                    dump_next;   // dump sample opens the next block
    soff_t                   dump_off;
    soff_t                   tick_off;
    logic [15:0]             tick_num;
    lane_snap_t              dump_snap;
    lane_snap_t              tick_snap;
  } lane_evinfo_t;

  // ---------------------------------------------------------------------------
  // Issue to per-sample NCO stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    set;
    logic                    last;
    logic                    discard;
    beat_t                   samples;
    logic [WIN_CHIPS-1:0]    win0;
    logic [WIN_CHIPS-1:0]    win1;
    logic [NOISE_BITS-1:0]   noise;
    logic [63:0]             carr;
    logic [31:0]             frac;
    logic [34:0]             sum4;
    logic [CHIP_W-1:0]       chip;
    logic [CHIP_W-1:0]       to_epoch;
    logic                    epoch;
    logic                    dump0;
    logic                    dump1;
    logic                    tick;
    lane_count_t             pre;
    lane_count_t             post;
    logic [1:0][INTEG_W-1:0] periods;
    logic [1:0]              partial;
    logic [BEAT_W-1:0]       beat;
    soff_t                   tick_off;
    logic [15:0]             tick_num;
  } lane_issue_t;

  // ---------------------------------------------------------------------------
  // Per-sample stage to tap stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                          set;
    logic                          last;
    logic                          discard;
    beat_t                         samples;
    logic [WIN_CHIPS-1:0]          win0;
    logic [WIN_CHIPS-1:0]          win1;
    logic [NOISE_BITS-1:0]         noise;
    logic [BEAT_SAMPLES-1:0][2:0]  phase;     // carrier phase[31:29]
    logic [BEAT_SAMPLES-1:0][31:0] frac;
    logic [BEAT_SAMPLES-1:0][1:0]  adv;       // prompt chips past sample 0
    logic [BEAT_SAMPLES-1:0]       pre_mask;  // sample closes the integration
    lane_evflag_t                  flags;
  } lane_samp_t;

  // ---------------------------------------------------------------------------
  // Tap stage to sum stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                     set;
    logic                                     last;
    logic                                     discard;
    logic [BEAT_SAMPLES-1:0][1:0][WIPE_W-1:0] wiped;     // [k][1]=I, [0]=Q
    logic [BEAT_SAMPLES-1:0][TAPS-1:0]        chip;
    logic [BEAT_SAMPLES-1:0][OFFSET_TAPS-1:0] odd_fix;
    logic [BEAT_SAMPLES-1:0][KHIGH_W-1:0]     kfrac;     // product bits from 2^22 up
    logic [BEAT_SAMPLES-1:0]                  pre_mask;
    lane_evflag_t                             flags;
  } lane_tap_t;

  // ---------------------------------------------------------------------------
  // Sum stage to accumulator stage
  // ---------------------------------------------------------------------------
  typedef logic signed [PART_W-1:0] part_t;

  typedef struct packed {
    logic                  set;
    logic                  last;
    logic                  discard;
    part_t [TAPS-1:0][1:0] pre;      // [tap][1]=I, [0]=Q
    part_t [TAPS-1:0][1:0] post;
    lane_evflag_t          flags;
  } lane_part_t;

  // Closing sums and event side of one beat, shared by its events
  typedef struct packed {
    logic            set;
    logic            pair;
    sum_t [TAPS-1:0] sums;
    lane_evinfo_t    ev;
  } lane_record_t;

  // Tick number and chip of a tick, which has no sums and queues them in the
  // low bits of its sums instead. A dump has chip 0 and tick number 0.
  typedef struct packed {
    logic [15:0]       tick_num;
    logic [CHIP_W-1:0] chip;
  } lane_tick_t;

  // Event as queued in the lane. Channel, session, generation, rates and
  // block are the owning set's and are added at the queue output.
  typedef struct packed {
    logic               set;
    ev_kind_e           kind;
    logic               next;     // sample opens the next block
    soff_t              offset;
    logic               partial;
    logic [INTEG_W-1:0] periods;
    sum_t [TAPS-1:0]    sums;     // lane_tick_t of a tick
    logic [63:0]        carr;
    logic [31:0]        frac;
    lane_count_t        count;
  } lane_event_t;

endpackage
