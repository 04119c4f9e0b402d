// =============================================================================
// dgn_acq_harness.h : acquisition harness shared by the top-level tests
// =============================================================================
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "dgn_acq_model.h"
#include "dgn_env.h"
#include "dgn_testlib.h"

namespace dgn {

// =============================================================================
// Registers and constants
// =============================================================================
constexpr uint32_t kAcq        = 0x01000;
constexpr uint32_t kAcqCtrl    = 0x000;
constexpr uint32_t kAcqK       = 0x004;
constexpr uint32_t kAcqCodes   = 0x008;
constexpr uint32_t kAcqBins    = 0x00C;
constexpr uint32_t kAcqStartLo = 0x010;
constexpr uint32_t kAcqStartHi = 0x014;
constexpr uint32_t kAcqCenter  = 0x018;
constexpr uint32_t kAcqRatio   = 0x01C;
constexpr uint32_t kAcqThresh  = 0x020;
constexpr uint32_t kAcqCmd     = 0x024;
constexpr uint32_t kAcqStatus  = 0x028;
constexpr uint32_t kAcqCycles  = 0x02C;
constexpr uint32_t kAcqCode0   = 0x100;

constexpr uint32_t kCmdGo    = 1;
constexpr uint32_t kCmdAbort = 2;
constexpr uint32_t kCmdFlush = 4;

constexpr uint32_t kStBusy    = 1u << 0;
constexpr uint32_t kStDone    = 1u << 1;
constexpr uint32_t kStRefused = 1u << 2;
constexpr uint32_t kStOverrun = 1u << 3;
constexpr uint32_t kStAborted = 1u << 4;
constexpr uint32_t kStStopped = 1u << 5;
constexpr uint32_t kStEnds    = 0x3e;

constexpr int      kIrqAcq  = 2;
constexpr int      kAcqRing = 2;
constexpr uint64_t kAcqRingBase = 0x0400000000ull;
constexpr uint64_t kAcqRingWb   = 0x0300000080ull;

// Buffer full follows the instant that completes its ring block by at most
// kAcqInputLatency clocks. The last record's write response follows the end
// of the job by its burst and the response latency of the harness memory
// (ready probabilities 0.7 and 0.8, up to 8 clocks to respond), about 20
// clocks, and kAcqRecordLatency leaves room for a write-back ahead of it.
constexpr uint64_t kAcqInputLatency  = 1024;
constexpr uint64_t kAcqRecordLatency = 256;

constexpr double   kFs8 = 8.184e6;    // stream rate of the N = 4,096 tests
constexpr double   kFs4 = 4.092e6;    // stream rate of the tracking tests

// Resampling ratio for N points per block of the given duration
inline uint32_t ratio_for(int n_points, double fs, double block_s = 1e-3) {
  return uint32_t(std::llround(double(n_points) / (fs * block_s) * 4294967296.0));
}

inline uint32_t hz_rate(double hz, double fs) { return uint32_t(int32_t(std::lround(hz / fs * 4294967296.0))); }

// =============================================================================
// Job description
// =============================================================================
struct AcqCode {
  uint32_t cfg = 0, lfsr = 0, taps = 0, init = 0;
};

inline AcqCode gps_code(int prn, unsigned tag) {
  const LfsrProgram p = gps_ca_program(prn);
  AcqCode c;
  c.cfg = 1023u | (tag << 24);
  c.lfsr = p.a_len | (p.b_len << 4) | (p.a_taps << 8);
  c.taps = p.b_taps;
  c.init = p.a_init | (p.b_init << 16);
  return c;
}

inline AcqCode memory_code(unsigned length, uint32_t base, unsigned tag) {
  AcqCode c;
  c.cfg = length | (1u << 14) | (tag << 24);
  c.taps = base << 16;
  return c;
}

inline AcqCode boc_code(AcqCode c, unsigned ratio, bool cosine) {
  c.cfg |= (1u << 15) | (uint32_t(cosine) << 16) | (ratio << 17);
  return c;
}

struct JobSpec {
  unsigned stream = 0;
  bool     start_at = false;
  uint64_t start = 0;
  bool     half = false;
  unsigned size = 2;                   // N = 1,024 << size
  bool     verify = false;
  unsigned shift = 0;
  unsigned k = 1, vk = 1, excl = 8;
  std::vector<AcqCode> codes;
  unsigned bins = 1;
  int      bin0 = 0;
  uint32_t center = 0, ratio = 0;
  unsigned thresh = 16 * 256, vthresh = 16 * 256;
  // Written as given, for the job checks
  uint32_t codes_reg = 0xffffffff, bins_reg = 0xffffffff;

  int      points() const { return 1024 << size; }
  uint32_t ctrl() const {
    return stream | (uint32_t(start_at) << 2) | (uint32_t(half) << 3) | (size << 4) | (uint32_t(verify) << 6) |
           (shift << 8);
  }
};

// Truth of one signal for the checks of found cells
struct Truth {
  int      code = 0;                   // code index in the job
  double   doppler_hz = 0;
  double   code_phase = 0;             // chips at input index 0
  double   chips_per_instant = 0;
  unsigned length = 1023;
};

// =============================================================================
// Acquisition harness
// =============================================================================
class Acq {
 public:
  explicit Acq(Env& e) : e_(e), b_(e.b()) {
    raw_.resize(b_.params.streams);
    // Both hooks run before the bench counts the edge of the handshake
    b_.on_instant = [this](const Sample* s) {
      for (int k = 0; k < b_.params.streams; ++k) raw_[k].push_back(s[k]);
      edge_.push_back(b_.cycle + 1);
    };
    b_.axi.on_bresp = [this](uint64_t addr, unsigned len, int resp) {
      const uint64_t end = kAcqRingBase + (64ull << ring_log2_);
      if (len == 7 && resp == kRespOkay && addr >= kAcqRingBase && addr < end) record_b_.push_back(b_.cycle + 1);
    };
  }
  ~Acq() {
    b_.on_instant = nullptr;
    b_.axi.on_bresp = nullptr;
  }

  Env&   env() { return e_; }
  Bench& bench() { return b_; }

  // --- streams --------------------------------------------------------------
  void stream(int s, unsigned decim = 0, unsigned shift = 0) {
    e_.stream_enable(s, false, decim, shift);
    decim_[s] = decim;
    shift_[s] = shift;
  }
  uint64_t n0(int s) const { return b_.model.stream_start(s); }
  uint64_t wblock(int s) const { return b_.model.stream_wblock(s); }

  // RF strobes join the record of raw instants. Every RF test selects the RF
  // source before the first strobe and has no reset while RF runs, so every
  // strobe sent is an instant of the core, in order. The core index is read
  // at every pause, after the CDC has had 300 clocks to drain, and a count
  // short of the strobes sent is kept for rf_check at the end of the test,
  // so the records are still compared first.
  void rf_sync() {
    b_.rf_mode = Bench::RfMode::kOff;
    b_.run(300);
    const uint64_t index = read_index();
    for (; rf_used_ < b_.rf_sent.size(); ++rf_used_) {
      const auto& s = b_.rf_sent[rf_used_];
      b_.model.instant(s.data());
      for (int k = 0; k < b_.params.streams; ++k) raw_[k].push_back(s[k]);
      edge_.push_back(0);
    }
    if (index != raw_[0].size() && rf_short_.empty()) {
      rf_short_ = "core index " + std::to_string(index) + " after " + std::to_string(raw_[0].size()) +
                  " RF strobes and 300 clocks without RF";
      std::printf("NOTE %s\n", rf_short_.c_str());
    }
  }
  void rf_check() { expect(rf_short_.empty(), "RF instants not taken: " + rf_short_); }

  // Across a reset while RF runs, the test counts the strobes that reached
  // the core and those lost, and takes or skips them in order before rf_sync
  void rf_take(size_t count) {
    expect(rf_used_ + count <= b_.rf_sent.size(), "more RF instants taken than strobes sent");
    for (size_t k = 0; k < count; ++k, ++rf_used_) {
      const auto& s = b_.rf_sent[rf_used_];
      b_.model.instant(s.data());
      for (int c = 0; c < b_.params.streams; ++c) raw_[c].push_back(s[c]);
      edge_.push_back(0);
    }
  }
  void rf_skip(size_t count) {
    expect(rf_used_ + count <= b_.rf_sent.size(), "more RF strobes lost than sent");
    rf_used_ += count;
  }
  size_t rf_used() const { return rf_used_; }
  uint64_t read_index() {
    const uint64_t lo = b_.rd(kRegIndexLo);
    return lo | (uint64_t(b_.rd(kRegIndexHi)) << 32);
  }

  // Stream sample of a stream, from the raw instants, as the stream datapath
  // makes it with the mixer off
  dgn_acq::Point stream_sample(int s, uint64_t k) const {
    const unsigned d = 1u << decim_[s];
    const uint64_t first = n0(s) + k * d;
    if (first + d > raw_[s].size()) {
      ++const_cast<Acq*>(this)->missing_;
      return dgn_acq::Point{};
    }
    // Levels 2x + 1 summed, then floor by 2^(SHIFT + 1)
    int si = 0, sq = 0;
    for (unsigned i = 0; i < d; ++i) {
      si += 2 * raw_[s][first + i].i + 1;
      sq += 2 * raw_[s][first + i].q + 1;
    }
    const unsigned sh = shift_[s] + 1;
    si >>= sh;
    sq >>= sh;
    const int hi = (1 << (b_.params.sample_bits - 1)) - 1, lo = -hi - 1;
    return dgn_acq::Point{std::clamp(si, lo, hi), std::clamp(sq, lo, hi)};
  }

  // --- acquisition ring -----------------------------------------------------
  void ring(unsigned size_log2 = 10) {
    ring_log2_ = size_log2;
    b_.wr(r_reg(kAcqRing, kRCtrl), 0);
    b_.wr(r_reg(kAcqRing, kRBaseLo), uint32_t(kAcqRingBase));
    b_.wr(r_reg(kAcqRing, kRBaseHi), uint32_t(kAcqRingBase >> 32));
    b_.wr(r_reg(kAcqRing, kRSize), size_log2);
    b_.wr(r_reg(kAcqRing, kRCi), 0);
    b_.wr(r_reg(kAcqRing, kRWbLo), uint32_t(kAcqRingWb));
    b_.wr(r_reg(kAcqRing, kRWbHi), uint32_t(kAcqRingWb >> 32));
    b_.wr(r_reg(kAcqRing, kRCtrl), 3);
    ci_ = 0;
  }

  // Records written since the last call, CI advanced past them
  std::vector<dgn_acq::Record> drain(bool advance = true, unsigned limit = ~0u) {
    std::vector<dgn_acq::Record> out;
    const uint32_t pi = b_.rd(r_reg(kAcqRing, kRPi));
    const uint32_t size = 1u << ring_log2_;
    expect(pi - ci_ <= size, "acquisition ring PI " + std::to_string(pi) + " beyond CI plus size");
    uint32_t ci = ci_;
    while (ci != pi && out.size() < limit) {
      dgn_acq::Record r{};
      const uint64_t a = kAcqRingBase + 64ull * (ci & (size - 1));
      for (int k = 0; k < 8; ++k) r[k] = b_.axi.read64(a + 8 * k);
      out.push_back(r);
      ++ci;
    }
    if (advance && ci != ci_) {
      ci_ = ci;
      b_.wr(r_reg(kAcqRing, kRCi), ci_);
    }
    return out;
  }

  // --- jobs -----------------------------------------------------------------
  void acq_wr(uint32_t off, uint32_t data) {
    b_.wr(kAcq + off, data);
    job_.reg_write(off, data);
  }

  void program(const JobSpec& j) {
    acq_wr(kAcqCtrl, j.ctrl());
    acq_wr(kAcqK, j.k | (j.vk << 8) | (j.excl << 16));
    acq_wr(kAcqCodes, j.codes_reg != 0xffffffff ? j.codes_reg : uint32_t(j.codes.size()));
    acq_wr(kAcqBins, j.bins_reg != 0xffffffff ? j.bins_reg : (j.bins | (uint32_t(uint8_t(j.bin0)) << 16)));
    acq_wr(kAcqStartLo, uint32_t(j.start));
    acq_wr(kAcqStartHi, uint32_t(j.start >> 32));
    acq_wr(kAcqCenter, j.center);
    acq_wr(kAcqRatio, j.ratio);
    acq_wr(kAcqThresh, j.thresh | (j.vthresh << 16));
    for (size_t c = 0; c < j.codes.size() && c < 32; ++c) {
      const uint32_t base = kAcqCode0 + 0x10 * uint32_t(c);
      acq_wr(base + 0x0, j.codes[c].cfg);
      acq_wr(base + 0x4, j.codes[c].lfsr);
      acq_wr(base + 0x8, j.codes[c].taps);
      acq_wr(base + 0xC, j.codes[c].init);
    }
    spec_ = j;
  }

  uint32_t status() { return b_.rd(kAcq + kAcqStatus); }

  // GO with the stream's write block read on either side of it
  uint32_t go() {
    record_b_.clear();
    go_edge_ = b_.cycle + 1;
    w_before_ = wblock(spec_.stream);
    b_.wr(kAcq + kAcqCmd, kCmdGo);
    w_after_ = wblock(spec_.stream);
    const uint32_t st = status();
    if (!(st & kStRefused) || (st & kStBusy)) {
      ++jobs_;
      job_.job = jobs_ & 0xff;
    }
    return st;
  }

  // Refused GO: status, reason and interrupt, and nothing else
  void expect_refused(unsigned reason, const std::string& what) {
    b_.wr(kRegIrqStatus, 1u << kIrqAcq);
    b_.wr(kAcq + kAcqStatus, kStEnds);
    const uint32_t job_before = (status() >> 16) & 0xff;
    b_.wr(kAcq + kAcqCmd, kCmdGo);
    const uint32_t st = status();
    expect((st & kStRefused) && !(st & kStBusy) && ((st >> 8) & 0xff) == reason,
           what + ": ACQ_STATUS " + hex(st) + ", expected REFUSED with reason " + std::to_string(reason));
    expect(((st >> 16) & 0xff) == job_before, what + ": JOB changed on a refusal");
    expect(b_.rd(kRegIrqStatus) & (1u << kIrqAcq), what + ": IRQ_ACQ not raised by the refusal");
    b_.wr(kAcq + kAcqStatus, kStRefused);
  }

  // Input runs until the job ends; records are drained on the way
  // kPlaybackEvery offers one beat every feed_every clocks
  enum class Feed { kNone, kPlayback, kPlaybackEvery4, kPlaybackEvery, kRf };
  unsigned feed_every = 4;
  uint32_t wait_end(uint64_t limit, Feed feed = Feed::kPlayback, unsigned poll = 4000) {
    const uint64_t end = b_.cycle + limit;
    if (feed == Feed::kPlayback || feed == Feed::kPlaybackEvery4 || feed == Feed::kPlaybackEvery) {
      b_.pb_mode = feed == Feed::kPlayback ? Bench::PbMode::kFull : Bench::PbMode::kEvery;
      b_.pb_every = feed == Feed::kPlaybackEvery ? feed_every : 4;
      b_.pb_limit = ~uint64_t(0);
    }
    if (feed == Feed::kRf) b_.rf_mode = Bench::RfMode::kFull;
    uint32_t st = 0;
    for (;;) {
      b_.run(poll);
      st = status();
      if (drain_during_) append(drain());
      if (!(st & kStBusy)) break;
      if (b_.cycle > end) fail("acquisition job still BUSY after " + std::to_string(limit) + " cycles");
    }
    b_.pb_mode = Bench::PbMode::kOff;
    if (feed == Feed::kRf) rf_sync();
    b_.run(2000);
    append(drain());
    return st;
  }

  void append(const std::vector<dgn_acq::Record>& r) { got_.insert(got_.end(), r.begin(), r.end()); }
  std::vector<dgn_acq::Record>& got() { return got_; }
  void clear_got() { got_.clear(); }
  bool drain_during_ = true;

  // --- expected records -----------------------------------------------------
  // Start of the search blocks: ACQ_START, or the first sample of the write
  // block at GO, which lies between the blocks read before and after GO
  uint64_t search_start() {
    if (spec_.start_at) return spec_.start;
    for (const auto& r : got_) {
      if ((r[0] & 0xff) == dgn_acq::kRecSearch) {
        const uint64_t s0 = r[1] & dgn_acq::kSidxMask;
        expect(s0 % 1024 == 0 && s0 / 1024 >= w_before_ && s0 / 1024 <= w_after_ + 1,
               "search block 0 starts at " + std::to_string(s0) + ", not the write block at GO (" +
                   std::to_string(w_before_) + " to " + std::to_string(w_after_) + ")");
        return s0;
      }
    }
    return 1024 * w_before_;
  }

  // Fresh verification blocks start at a block boundary after the search capture
  uint64_t verify_start(uint64_t s0) {
    for (const auto& r : got_) {
      if ((r[0] & 0xff) == dgn_acq::kRecVerify) {
        const uint64_t v = r[1] & dgn_acq::kSidxMask;
        expect(v % 1024 == 0 && v >= s0 + model_.search_samples,
               "fresh verification block 0 at " + std::to_string(v) + " is not a block boundary after the search " +
                   "capture ending at " + std::to_string(s0 + model_.search_samples));
        return v;
      }
    }
    return 0;
  }

  std::vector<dgn_acq::Record> expected(uint64_t s0) {
    auto ring = [this](uint64_t sidx) { return stream_sample(int(spec_.stream), sidx); };
    missing_ = 0;
    auto first = model_.run(job_, ring, b_.model.codemem(), s0, 0);
    if (job_.fresh_verify()) {
      const uint64_t v = verify_start(s0);
      first = model_.run(job_, ring, b_.model.codemem(), s0, v);
    }
    expect(missing_ == 0, "the model needed " + std::to_string(missing_) + " stream samples never fed");
    return first;
  }

  // Every record bit for bit, in the order of its kind, and a code's
  // verification record after its search record. A prefix of each kind is
  // accepted when the job ended early.
  void compare(const std::vector<dgn_acq::Record>& exp, const std::vector<dgn_acq::Record>& got, bool prefix,
               const std::vector<dgn_acq::Record>& errors = {}) {
    std::vector<dgn_acq::Record> exp_kind[2], got_kind[2], got_err;
    std::vector<int> search_seen;
    unsigned bad = 0;
    auto report = [&](const std::string& s) {
      if (bad < 12) std::printf("MISMATCH %s\n", s.c_str());
      ++bad;
    };
    for (const auto& r : exp) exp_kind[(r[0] & 0xff) == dgn_acq::kRecVerify].push_back(r);
    for (const auto& r : got) {
      const unsigned type = unsigned(r[0] & 0xff);
      const int code = int((r[0] >> 8) & 0xff);
      if (type == dgn_acq::kRecSearch) {
        got_kind[0].push_back(r);
        search_seen.push_back(code);
      } else if (type == dgn_acq::kRecVerify) {
        got_kind[1].push_back(r);
        if (std::find(search_seen.begin(), search_seen.end(), code) == search_seen.end()) {
          report("verification record of code " + std::to_string(code) + " before its search record");
        }
      } else if (type == dgn_acq::kRecError) {
        got_err.push_back(r);
      } else {
        report("record of type " + std::to_string(type) + " in the acquisition ring");
      }
    }
    const char* names[2] = {"search", "verification"};
    for (int k = 0; k < 2; ++k) {
      if (got_kind[k].size() > exp_kind[k].size() ||
          (!prefix && got_kind[k].size() != exp_kind[k].size())) {
        report(std::to_string(got_kind[k].size()) + " " + names[k] + " records written, model has " +
               std::to_string(exp_kind[k].size()));
      }
      for (size_t i = 0; i < std::min(got_kind[k].size(), exp_kind[k].size()); ++i) {
        std::string d;
        for (int w = 0; w < 8; ++w) {
          if (got_kind[k][i][w] != exp_kind[k][i][w]) {
            d += " w" + std::to_string(w) + " exp " + hex(exp_kind[k][i][w]) + " got " + hex(got_kind[k][i][w]) + ";";
          }
        }
        if (!d.empty()) report(std::string(names[k]) + " record " + std::to_string(i) + ":" + d);
      }
    }
    if (got_err.size() != errors.size()) {
      report(std::to_string(got_err.size()) + " error records written, " + std::to_string(errors.size()) + " expected");
    }
    for (size_t i = 0; i < std::min(got_err.size(), errors.size()); ++i) {
      if (got_err[i] != errors[i]) {
        std::string d;
        for (int w = 0; w < 8; ++w) {
          if (got_err[i][w] != errors[i][w]) {
            d += " w" + std::to_string(w) + " exp " + hex(errors[i][w]) + " got " + hex(got_err[i][w]) + ";";
          }
        }
        report("error record " + std::to_string(i) + ":" + d);
      }
    }
    checked_ += got.size();
    expect(bad == 0, std::to_string(bad) + " acquisition record mismatches against the model");
  }

  // A whole job: end status, interrupt, JOB, and every record against the model
  std::vector<dgn_acq::Record> finish_job(uint32_t st, const std::string& what) {
    expect((st & kStDone) && !(st & (kStBusy | kStRefused | kStOverrun | kStAborted | kStStopped)),
           what + ": ACQ_STATUS " + hex(st) + " after the job, expected DONE alone");
    expect(((st >> 16) & 0xff) == (jobs_ & 0xff), what + ": ACQ_STATUS.JOB " + std::to_string((st >> 16) & 0xff) +
                                                      ", accepted jobs " + std::to_string(jobs_));
    expect(b_.rd(kRegIrqStatus) & (1u << kIrqAcq), what + ": IRQ_ACQ not raised at the end of the job");
    expect(b_.rd(kAcq + kAcqCycles) > 0, what + ": ACQ_CYCLES zero after a whole job");
    const uint64_t s0 = search_start();
    s0_ = s0;
    const auto exp = expected(s0);
    compare(exp, got_, false);
    b_.wr(kAcq + kAcqStatus, kStEnds);
    b_.wr(kRegIrqStatus, 1u << kIrqAcq);
    expect((status() & kStEnds) == 0, what + ": ACQ_STATUS end bits not cleared by writing ones");
    auto out = got_;
    got_.clear();
    return out;
  }

  // --- duration at the ports ------------------------------------------------
  // Clock edge at which the playback port took an instant, 0 for RF
  uint64_t instant_edge(uint64_t index) const { return index < edge_.size() ? edge_[index] : 0; }
  // First and last input instants of a stream sample of the job's stream
  uint64_t first_instant(uint64_t sidx) const { return n0(spec_.stream) + (sidx << decim_[spec_.stream]); }
  uint64_t last_instant(uint64_t sidx) const {
    const uint64_t d = 1u << decim_[spec_.stream];
    return n0(spec_.stream) + sidx * d + d - 1;
  }
  // Write responses of the records of the job since GO, in ring order
  const std::vector<uint64_t>& record_b() const { return record_b_; }

  struct Timing {
    uint64_t harness = 0;              // buffer full at the port to the last record's B
    uint64_t cycles = 0;               // ACQ_CYCLES
    uint64_t block_wait = 0;           // last instant of buffer full to the instant that completes its ring block
  };

  // Duration of the job just finished, counted at the ports from the last
  // instant of the points that make buffer full (full_samples from s0, as the
  // model ran them) to the write response of the job's last record, and
  // checked against ACQ_CYCLES within the latency of the specification
  Timing timing(uint64_t s0, uint64_t cycles, size_t records, const std::string& what) {
    Timing t;
    t.cycles = cycles;
    const uint64_t last = s0 + model_.full_samples - 1;
    const uint64_t block_end = (last / 1024) * 1024 + 1023;
    const uint64_t e_last = instant_edge(last_instant(last));
    const uint64_t e_block = instant_edge(last_instant(block_end));
    expect(e_last > 0 && e_block >= e_last,
           what + ": the playback port never took the last instant of buffer full or of its ring block");
    expect(record_b_.size() == records, what + ": " + std::to_string(record_b_.size()) +
                                            " record write responses for " + std::to_string(records) + " records");
    expect(!record_b_.empty() && record_b_.back() > e_last,
           what + ": no record written after the last instant of buffer full");
    if (record_b_.empty()) return t;
    t.harness = record_b_.back() - e_last;
    // Parts of the difference, when o_irq rose at the end of the job
    if (!b_.irq_rises.empty() && b_.irq_rises.back() > e_last && b_.irq_rises.back() <= record_b_.back() + 100) {
      const uint64_t irq = b_.irq_rises.back();
      std::printf("%s: buffer full, o_irq less ACQ_CYCLES, %lld clocks after its last instant, and o_irq %lld "
                  "clocks before the last record's write response\n",
                  what.c_str(), (long long)(irq - e_last) - (long long)cycles, (long long)(record_b_.back() - irq));
    }
    t.block_wait = e_block - e_last;
    const int64_t gap = int64_t(t.harness) - int64_t(cycles);
    std::printf("%s: %llu clocks from the last instant of buffer full to the last record's write response, "
                "ACQ_CYCLES %llu, difference %lld, ring block completed %llu clocks after that instant\n",
                what.c_str(), (unsigned long long)t.harness, (unsigned long long)cycles, (long long)gap,
                (unsigned long long)t.block_wait);
    expect(gap >= 0, what + ": ACQ_CYCLES exceeds the clocks counted at the ports by " + std::to_string(-gap));
    const uint64_t latency = kAcqInputLatency + kAcqRecordLatency;
    expect(uint64_t(gap) <= t.block_wait + latency,
           what + ": clocks counted at the ports exceed ACQ_CYCLES by " + std::to_string(gap) + ", more than the " +
               std::to_string(t.block_wait) + " clocks of the ring block's completion plus a latency of " +
               std::to_string(latency));
    return t;
  }

  // --- truth ------------------------------------------------------------------
  // Half-bin index of a Doppler and the point of chip 0 after a block start
  double true_hbin(double doppler_hz) const {
    const double fs_stream = fs_ / double(1u << decim_[spec_.stream]);
    const double points_per_s = fs_stream * double(spec_.ratio) / 4294967296.0;
    const double half_bin_hz = points_per_s / spec_.points() / 2.0;
    const double center_hz = double(int32_t(spec_.center)) / 4294967296.0 * fs_stream;
    return (doppler_hz - center_hz) / half_bin_hz;
  }
  double true_cell(const Truth& t, uint64_t block_sidx) const {
    const unsigned d = 1u << decim_[spec_.stream];
    const double n = double(n0(spec_.stream) + block_sidx * d);
    const double pos = t.code_phase + t.chips_per_instant * n;
    double ahead = std::fmod(double(t.length) - std::fmod(pos, double(t.length)), double(t.length));
    const double instants = ahead / t.chips_per_instant;
    const double points = instants / d * double(spec_.ratio) / 4294967296.0;
    return std::fmod(points, double(spec_.points()));
  }

  // The search record of a present signal passes in the right bin and cell
  void expect_found(const std::vector<dgn_acq::Record>& recs, const Truth& t, const std::string& what) {
    for (const auto& r : recs) {
      if ((r[0] & 0xff) != dgn_acq::kRecSearch || int((r[0] >> 8) & 0xff) != t.code) continue;
      const int h = int(int16_t(r[2] >> 48));
      const int tau = int((r[2] >> 32) & 0x1fff);
      const double h_true = true_hbin(t.doppler_hz);
      const double tau_true = true_cell(t, r[1] & dgn_acq::kSidxMask);
      double gap = std::fabs(tau - tau_true);
      gap = std::min(gap, spec_.points() - gap);
      char s[240];
      std::snprintf(s, sizeof s, "%s: code %d %s at h %d cell %d, true h %.2f cell %.1f", what.c_str(), t.code,
                    (r[0] >> 24) & 1 ? "passes" : "fails", h, tau, h_true, tau_true);
      std::printf("%s\n", s);
      expect(((r[0] >> 24) & 1) && std::fabs(h - h_true) < 1.0 && gap <= 2.0, s);
      return;
    }
    fail(what + ": no search record of code " + std::to_string(t.code));
  }
  void expect_absent(const std::vector<dgn_acq::Record>& recs, int code, const std::string& what) {
    for (const auto& r : recs) {
      if ((r[0] & 0xff) == dgn_acq::kRecSearch && int((r[0] >> 8) & 0xff) == code) {
        expect(!((r[0] >> 24) & 1), what + ": absent code " + std::to_string(code) + " passes");
      }
    }
  }

  Truth truth(const SignalSpec& g, int code) const {
    Truth t;
    t.code = code;
    t.doppler_hz = g.doppler * fs_;
    t.code_phase = g.code_phase;
    t.chips_per_instant = g.chips_per_sample;
    t.length = unsigned(g.primary[0].size());
    return t;
  }

  double   fs_ = kFs8;                 // raw instant rate
  JobSpec  spec_;
  dgn_acq::Job job_;
  dgn_acq::JobModel model_;
  unsigned jobs_ = 0;
  uint64_t checked_ = 0;
  uint64_t w_before_ = 0, w_after_ = 0;
  uint64_t s0_ = 0;                    // search start of the last finished job
  uint64_t go_edge_ = 0;               // first clock edge of the GO write

 private:
  Env&   e_;
  Bench& b_;
  std::vector<std::vector<Sample>> raw_;
  unsigned decim_[4] = {}, shift_[4] = {};
  unsigned ring_log2_ = 10;
  uint32_t ci_ = 0;
  std::vector<dgn_acq::Record> got_;
  uint64_t rf_used_ = 0;
  std::string rf_short_;
  uint64_t missing_ = 0;
  std::vector<uint64_t> edge_;
  std::vector<uint64_t> record_b_;
};

// =============================================================================
// Signals
// =============================================================================
// GPS C/A satellite with chip 0 of a period at the given stream sample
inline SignalSpec gps_signal(int prn, double fs, double doppler_hz, double cn0, double chip0_instant,
                      std::vector<int8_t> bits = {1, -1, 1, 1, -1, 1, -1, -1}, unsigned bit_periods = 20) {
  SignalSpec g;
  g.primary[0] = gps_ca_code(prn);
  g.cn0_dbhz = cn0;
  g.chips_per_sample = 1.023e6 / fs * (1.0 + doppler_hz / 1575.42e6);
  const double at = std::fmod(g.chips_per_sample * chip0_instant, 1023.0);
  g.code_phase = 1023.0 * 64 - at;     // chip 0 at the instant, period index positive
  g.doppler = doppler_hz / fs;
  g.carr_phase = 0.27 * prn;
  g.data_bits = bits;
  g.data_periods = bit_periods;
  return g;
}

// Common bring-up for the acquisition tests: rings, playback, interrupts and
// the acquisition window answering
inline void acq_bringup(Env& e, Acq& a, bool backpressure = true, unsigned ring_log2 = 10) {
  Bench& b = e.b();
  e.reset_all();
  e.setup_rings(12, true);
  e.playback_mode(backpressure);
  b.wr(kRegIrqEnable, 0x7ff);
  uint32_t v = 0;
  const int resp = b.read(kAcq + kAcqStatus, v);
  expect(resp == kRespOkay, "ACQ_STATUS answered " + std::to_string(resp) + ": no acquisition path in dgn_top");
  expect(((b.rd(kRegParams) >> 16) & 15) == uint32_t(std::lround(std::log2(b.params.fft_max))),
         "PARAMS.FFT_MAX field");
  a.ring(ring_log2);
  for (uint32_t w = 16000; w < 16016; ++w) e.codemem_write(w, 0);
}

// =============================================================================
// Jobs over the 32 GPS C/A codes
// =============================================================================
// Signal k of the given PRNs has its chip 0 at chip0 + step * k
inline std::vector<SignalSpec> add_gps_signals(SignalSource& src, double fs, const std::vector<int>& prns,
                                               const std::vector<double>& doppler_hz, double cn0, double chip0,
                                               double step) {
  std::vector<SignalSpec> sigs;
  for (size_t k = 0; k < prns.size(); ++k) {
    sigs.push_back(gps_signal(prns[k], fs, doppler_hz[k], cn0, chip0 + step * double(k)));
    src.add(sigs.back());
  }
  return sigs;
}

// Code c of the job is PRN c + 1: every signal found at its code, every other code absent
inline void expect_prns(Acq& a, const std::vector<dgn_acq::Record>& recs, const std::vector<SignalSpec>& sigs,
                        const std::vector<int>& prns, const std::string& what) {
  for (size_t k = 0; k < prns.size(); ++k) a.expect_found(recs, a.truth(sigs[k], prns[k] - 1), what);
  for (int prn = 1; prn <= 32; ++prn) {
    if (std::find(prns.begin(), prns.end(), prn) == prns.end()) a.expect_absent(recs, prn - 1, what);
  }
}

// The acquisition target of 32 codes, 21 bins and N = 4,096, timed at the ports
inline void expect_target_rate(Acq& a, uint32_t cycles, size_t records, const std::string& what,
                               const std::string& job, const std::string& target, const std::string& failure) {
  const auto t = a.timing(a.s0_, cycles, records, what);
  const double cells = 32.0 * 21.0 * 4096.0;
  const double rate = cells / double(t.harness);
  std::printf("acquisition rate %.3f cells per clock (target 3.6): 32 codes, 21 bins, N 4096, %s, "
              "%llu clocks at the ports, ACQ_CYCLES %u, make test T=%s\n", rate, job.c_str(),
              (unsigned long long)t.harness, cycles, target.c_str());
  expect(rate >= 3.6, failure);
}

}  // namespace dgn
