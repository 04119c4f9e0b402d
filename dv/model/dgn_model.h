// =============================================================================
// dgn_model.h : bit-exact transaction-level model of dgn_top
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace dgn {

// -----------------------------------------------------------------------------
// Build parameters and constants
// -----------------------------------------------------------------------------
struct Params {
  int channels    = 64;
  int streams     = 4;
  int sample_bits = 4;
  int fft_max     = 8192;
};

constexpr int      kBlockSamples = 1024;
constexpr int      kRingUsable   = 160;
constexpr int      kTaps         = 6;
constexpr int      kTapVE        = 0;
constexpr int      kTapE         = 1;
constexpr int      kTapP         = 2;
constexpr int      kTapL         = 3;
constexpr int      kTapVL        = 4;
constexpr int      kTapAux       = 5;
constexpr uint64_t kSidxMask     = (uint64_t(1) << 48) - 1;
constexpr uint64_t kBlkMask      = (uint64_t(1) << 38) - 1;

enum RecType : uint8_t {
  kRecMeas   = 0x01,
  kRecMarker = 0x02,
  kRecSymbol = 0x03,
  kRecError  = 0x06,
};

enum ErrCode : uint8_t {
  kErrOverrunDispatch = 1,
  kErrOverrunRead     = 2,
  kErrCmdRefused      = 3,
};

enum CmdOp : uint8_t {
  kCmdNop       = 0,
  kCmdConfigure = 1,
  kCmdStart     = 2,
  kCmdStop      = 3,
  kCmdNcoWrite  = 4,
  kCmdReadback  = 5,
};

struct Record {
  std::array<uint64_t, 8> w{};
  uint8_t type() const { return uint8_t(w[0] & 0xff); }
  int channel() const { return int((w[0] >> 8) & 0xff); }
  std::string str() const;
};

// Phase table shared by the mixer and carrier wipe-off
inline int phase_cos(unsigned k) {
  static const int t[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  return t[k & 7];
}
inline int phase_sin(unsigned k) {
  static const int t[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  return t[k & 7];
}

// Fibonacci register as the specification defines it: bit k-1 holds stage k
uint32_t lfsr_step(uint32_t state, uint32_t taps, int stages);
inline int lfsr_out(uint32_t state, int stages) { return (state >> (stages - 1)) & 1; }

// -----------------------------------------------------------------------------
// Events passed from lanes to the lock unit, loop processor and time base
// -----------------------------------------------------------------------------
enum EvKind { kEvDump = 0, kEvDataDump = 1, kEvTick = 2 };

struct Event {
  EvKind   kind = kEvDump;
  int      channel = 0;
  uint8_t  session = 0;
  uint8_t  gen = 0;
  uint64_t sidx = 0;
  uint16_t tick_num = 0;
  bool     partial = false;
  unsigned periods = 0;
  int32_t  si[kTaps]{};
  int32_t  sq[kTaps]{};
  uint32_t carr_phase = 0, carr_cycles = 0, carr_rate = 0;
  uint32_t code_frac = 0, code_rate = 0;
  uint32_t chip_idx = 0;
  uint32_t sec_idx[2]{};
  uint32_t integ_cnt[2]{};
  uint32_t epoch_cnt = 0;
};

struct LockState {
  bool     pll_lock = false, fll_lock = false, bit_sync = false;
  bool     sec_sync = false, cycle_slip = false;
  uint16_t cn0 = 0;
  uint16_t pli = 0;
  uint16_t sync_delta = 0;
  bool     sync_valid = false;
  bool     lol = false;                // loss of lock declared in this session
  bool     lol_new = false;            // this dump declared it
  bool     index_fix = false;          // tick latch: indices still owe index_delta
  uint16_t index_delta = 0;
};

struct LoopResult {
  bool     apply = false;
  uint32_t carr_rate = 0, code_rate = 0, code_step = 0;
  uint32_t sec_delta[2]{};
  uint32_t integ_delta[2]{};
  bool     sync = false;                // the dump carried sync_valid
  bool     half_step = false;           // carrier phase + 2^31 at dispatch
};

// -----------------------------------------------------------------------------
// Channel configuration decoded from the shadow words
// -----------------------------------------------------------------------------
struct CompCfg {
  bool     memory = false;
  unsigned a_len = 0, b_len = 0;
  uint32_t a_taps = 0, b_taps = 0, a_init = 0, b_init = 0;
  uint32_t mem_base = 0, sec_base = 0, sec_len = 0;
};

struct ChanCfg {
  unsigned stream = 0;
  bool     pair = false, boc_en = false, boc_cos = false;
  unsigned boc_ratio = 0;
  unsigned code_len = 0, integ = 0, data_integ = 0;
  unsigned spacing1 = 0, spacing2 = 0;
  CompCfg  comp[2];
  std::array<uint32_t, 32> shadow{};
};

// Interfaces of the lock unit and loop processor models
class LockModel {
 public:
  virtual ~LockModel() = default;
  virtual void control(int, int, const std::array<uint32_t, 32>&, uint8_t, uint8_t) {}
  // Lock state after the event; symbol records are appended to the vector
  virtual LockState event(const Event&, const ChanCfg&, std::vector<Record>&) { return LockState{}; }
  // Report of a dispatch that applied a slot with sync set
  virtual void sync_done(int) {}
  // Loss-of-lock flag for CH_STATUS and the count of declarations
  virtual bool lol_flag(int) const { return false; }
  uint64_t lol_declared = 0;
  uint64_t searches = 0;               // full windows tested for secondary sync
};

class LoopModel {
 public:
  virtual ~LoopModel() = default;
  virtual void control(int, int, const std::array<uint32_t, 32>&, uint8_t, uint8_t) {}
  virtual LoopResult dump(const Event&, const LockState&, const ChanCfg&) { return LoopResult{}; }
};

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
struct Sample {
  int8_t i = 0, q = 0;
};

struct RateLogEntry {
  uint64_t first_sidx;   // first stream sample the rate applies to
  uint32_t carr_rate;
  uint32_t code_rate_eff;
  uint64_t carr_step = 0;   // added to (C, phi) before that sample, 0 or 2^31
};

class Model {
 public:
  explicit Model(const Params& p);
  void reset();                        // state after a core reset

  // Replaces the lock unit or loop processor model (open-loop checks)
  void set_lock_model(LockModel* m) { lock_ = m; }
  void set_loop_model(LoopModel* m) { loop_ = m; }
  const std::vector<uint64_t>& codemem() const { return codemem_; }
  LoopModel* loop_model() { return loop_; }
  LockModel* lock_model() { return lock_; }

  // Host side: every AXI4-Lite write that the DUT answered with OKAY
  void reg_write(uint32_t addr, uint32_t data);
  struct WriteLogEntry {
    uint64_t index;                    // instants taken before the write
    uint32_t addr, data;
  };
  std::vector<WriteLogEntry> write_log;   // every write since construction or reset

  // Record rings and R_STATUS.IDLE (Interface Specification, Record writer).
  // A read of IDLE is judged against the bus history up to the call of
  // ring_idle_problems, because a record taken before a disable shows only
  // when its burst completes. Cycles are core clocks of the harness.
  static constexpr int      kRings       = 3;
  static constexpr uint32_t kRStatusIdle = 1u << 4;
  static constexpr uint64_t kIdleDelay   = 3;   // clocks from a response to a read that must see it
  int  ring_owner(uint64_t addr, unsigned len) const;   // ring of a burst, or -1
  void ring_burst(uint64_t cycle, uint64_t addr, unsigned len);   // last beat or response of a burst
  void ring_status_read(int r, uint64_t first, uint64_t last, uint32_t value);
  std::vector<std::string> ring_idle_problems() const;
  bool ring_enabled(int r) const { return ring_[r].enable; }

  // One instant taken by the core: raw samples of every stream
  void instant(const Sample* raw);
  uint64_t index() const { return index_; }

  // Expected records
  std::map<int, std::deque<Record>> meas;      // measurement records by channel
  std::map<int, std::deque<Record>> errors;    // error records by channel
  std::map<int, std::deque<Record>> symbols;   // symbol records by channel
  std::deque<Record>                markers;
  uint64_t meas_total = 0, marker_total = 0, error_total = 0, symbol_total = 0;

  // Readback of a channel's architectural context at its block boundary
  std::array<uint32_t, 16> readback(int ch) const;
  uint32_t ch_status(int ch) const;    // readback word 10 with the loss-of-lock flag

  // Stream state for checks
  bool     stream_enabled(int s) const { return st_[s].enabled; }
  uint64_t stream_start(int s) const { return st_[s].n0; }
  uint64_t stream_wblock(int s) const { return st_[s].started ? st_[s].produced / kBlockSamples : 0; }
  bool     channel_active(int c) const { return ch_[c].active; }
  uint8_t  channel_session(int c) const { return ch_[c].session; }
  const std::vector<RateLogEntry>& rate_log(int c) const { return ch_[c].rate_log; }
  uint64_t channel_start_sidx(int c) const { return ch_[c].start_sidx; }
  uint32_t channel_start_phase(int c) const { return ch_[c].start_phase; }
  int64_t  channel_next_block(int c) const { return ch_[c].ctx.next_block; }
  unsigned channel_stream(int c) const { return ch_[c].cfg.stream; }
  bool     channel_pair(int c) const { return ch_[c].cfg.pair; }
  unsigned channel_code_len(int c) const { return ch_[c].cfg.code_len; }
  uint32_t channel_start_chip(int c) const { return ch_[c].start_chip; }
  uint32_t channel_start_frac(int c) const { return ch_[c].start_frac; }
  unsigned stream_decim(int s) const { return st_[s].decim; }
  const std::vector<Sample>& stream_samples(int s) const { return st_[s].samples; }
  uint32_t tick_period() const { return tick_step_; }

  // Pulse blanking and bit histograms
  struct Hist {
    uint16_t windows = 0;
    uint64_t start = 0;
    uint16_t neg[2]{};                 // I, Q
    uint16_t mag[2][8]{};              // I, Q by magnitude
    uint32_t word(unsigned w) const;   // register word at 0x00D00 + 4w
  };
  uint32_t blank_count(int s) const { return st_[s].blank_count; }
  uint64_t blanked_total(int s) const { return st_[s].blanked_total; }
  bool     hist_valid(int s) const { return st_[s].hist_valid; }
  uint16_t hist_windows(int s) const { return st_[s].hist_held.windows; }
  const Hist& hist_held(int s) const { return st_[s].hist_held; }
  // Every window completed since the last enable, by its WINDOWS count
  const std::map<uint16_t, Hist>& hist_log(int s) const { return st_[s].hist_log; }
  std::function<void(int stream, uint64_t index, bool blanked)> on_datapath;

  // Diagnostics
  std::vector<std::string> notes;
  int trace_ch = -1;                   // print events, lock state and loop results of one channel
  std::function<void(const Event&)> on_event;
  std::function<void(const Event&, const LockState&)> on_lock;   // every event with its lock state
  std::function<void(const Event&, const LockState&)> on_cover;  // the same, for the cover points
  const LoopModel* loop() const { return loop_; }

 private:
  struct Stream {
    bool     enabled = false, mix_en = false, started = false, pending = false;
    unsigned decim = 0, shift = 0;
    uint32_t mix_rate = 0, mix_phase = 0, p = 0;
    uint64_t n0 = 0;
    int      acc_i = 0, acc_q = 0, acc_n = 0;
    uint64_t produced = 0;             // stream samples written since start
    std::vector<Sample> samples;       // whole history since the start

    // Blanker, on every instant since core reset
    bool     blank_en = false;
    unsigned threshold = 0, pre = 0, post = 0;
    std::deque<Sample> delay;          // instants taken but not yet at the datapath
    std::deque<uint64_t> detections;   // input indices, oldest first
    uint32_t blank_count = 0;
    uint64_t blanked_total = 0;

    // Histogram
    bool     hist_en = false, hist_valid = false;
    unsigned hist_length = 0;          // HIST_CTRL.LENGTH as written
    unsigned hist_cur_len = 0, hist_cur_n = 0;
    Hist     hist_cur, hist_held;
    std::map<uint16_t, Hist> hist_log;
  };

  struct Ctx {
    uint32_t carr_phase = 0, carr_cycles = 0, carr_rate = 0;
    uint32_t code_frac = 0, code_rate = 0, code_step = 0;
    uint32_t chip_idx = 0;
    uint32_t sec_idx[2]{};
    uint32_t integ_cnt[2]{};
    uint32_t epoch_cnt = 0;
    int64_t  next_block = 0;
    bool     tick_valid = false;
    uint64_t next_tick_sidx = 0;
    uint16_t next_tick_num = 0;
    bool     first_integ[2] = {true, true};
    unsigned periods[2]{};
    uint32_t noise = 0;
    bool     epoch_pending = false;    // epoch before the next sample
    bool     pend_pilot = false, pend_data = false;
    int32_t  si[kTaps]{}, sq[kTaps]{};
  };

  struct Slot {
    bool     valid = false;
    uint32_t carr_rate = 0, code_rate = 0, code_step = 0;
    uint32_t sec_delta[2]{}, integ_delta[2]{};
    bool     sync = false, half_step = false;
  };

  struct Chan {
    bool     configured = false, active = false, overrun = false;
    uint8_t  session = 0, gen = 0;
    ChanCfg  cfg;
    Ctx      ctx;
    Slot     slot;
    std::vector<uint8_t> primary[2];
    std::vector<uint8_t> secondary[2];
    std::vector<RateLogEntry> rate_log;
    uint64_t start_sidx = 0;
    uint32_t start_phase = 0;
    uint32_t start_chip = 0, start_frac = 0;
  };

  struct Ring {
    bool     enable = false;
    unsigned epoch = 0;                // enables since reset
    uint64_t base = 0, wb = 0;
    unsigned size_log2 = 0;            // as written
    std::vector<std::pair<uint64_t, unsigned>> events;   // cycle and epoch of each burst event
  };

  struct IdleRead {
    int      ring;
    unsigned epoch;
    bool     enable;
    uint64_t first, last;
    bool     idle;
  };

  struct TickWait {
    uint64_t index;
    uint16_t num;
    std::vector<int> set;              // channels still owed
    std::vector<bool> latched;
    std::vector<bool> missing, excluded;
    unsigned written = 0;
  };

  // Front end and ring
  void stream_ctrl_write(int s, uint32_t data);
  void stream_datapath(int s, uint64_t n, Sample raw);
  void stream_sample(int s, int i, int q);
  void hist_instant(int s, uint64_t n, Sample raw);
  void block_complete(int s);

  // Commands
  void command(uint32_t data);
  void refuse(int ch, int op);
  bool decode_cfg(const std::array<uint32_t, 32>& sh, ChanCfg& cfg) const;
  static bool start_in_range(const ChanCfg& cfg, const std::array<uint32_t, 32>& sh);
  void build_codes(Chan& c);
  void stop_channel(int ch, bool overrun);

  // Lanes
  void run_blocks(int ch);
  void run_block(int ch);
  void emit_pending(Chan& c, int chn, uint64_t sidx);
  int  chip_at(const Chan& c, int comp, int64_t chip, uint32_t sec) const;
  void emit(Chan& c, int chn, Event& ev);
  void tick_record(int chn, const Event& ev, const LockState& ls);

  // Record rings
  void ring_write(int r, uint32_t reg, uint32_t data);
  // IDLE expected of a read: 0, 1, or -1 where the read falls within
  // kIdleDelay of a response and either value is allowed
  int  ring_idle_read(const IdleRead& rd) const;

  // Time base
  void derive_tick(int ch);
  void tick_arrival();
  void tick_leave(int ch, bool excluded);
  void retire_markers();

  Params p_;
  uint64_t index_ = 0;
  std::vector<Stream> st_;
  std::vector<Chan>   ch_;
  std::array<uint32_t, 32> shadow_{};
  std::vector<uint64_t> codemem_;
  uint32_t codemem_low_ = 0;

  bool     tick_en_ = false;
  uint32_t tick_period_ = 0;           // TICK_PERIOD as written
  uint32_t tick_step_ = 0;             // and as taken at the enable
  uint64_t tick_phase_ = 0;
  uint64_t tick_next_ = 0;             // input index of the next tick to arrive
  uint16_t tick_next_num_ = 0;
  bool     marked_valid_ = false;      // a tick was marked since the last enable
  uint64_t marked_index_ = 0;          // input index of the last marked tick
  std::deque<TickWait> waits_;

  std::array<Ring, kRings> ring_;
  std::vector<IdleRead> idle_reads_;

  std::unique_ptr<LockModel> lock_own_;
  std::unique_ptr<LoopModel> loop_own_;
  LockModel* lock_ = nullptr;
  LoopModel* loop_ = nullptr;
};

}  // namespace dgn
