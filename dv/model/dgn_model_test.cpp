// =============================================================================
// dgn_model_test.cpp : self-test of the model and the accuracy target
// =============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include <sys/wait.h>
#include <unistd.h>

#include "dgn_lockloop.h"
#include "dgn_model.h"
#include "dgn_signal.h"

using namespace dgn;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  std::printf("%s %s\n", ok ? "ok  " : "FAIL", what.c_str());
  if (!ok) ++failures;
}

// First ten chips of satellites 1 to 10, octal, from the GPS signal definition
const unsigned kFirstChips[10] = {01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454, 01626, 01504};

void codes() {
  bool first_ok = true, prog_ok = true;
  for (int prn = 1; prn <= 32; ++prn) {
    const auto code = gps_ca_code(prn);
    if (prn <= 10) {
      unsigned v = 0;
      for (int j = 0; j < 10; ++j) v = (v << 1) | code[j];
      if (v != kFirstChips[prn - 1]) first_ok = false;
    }
    // The block's generator programmed from the derived start state
    const LfsrProgram p = gps_ca_program(prn);
    uint32_t a = p.a_init, b = p.b_init;
    for (int j = 0; j < 1023; ++j) {
      if ((lfsr_out(a, 10) ^ lfsr_out(b, 10)) != code[j]) prog_ok = false;
      a = lfsr_step(a, p.a_taps, 10);
      b = lfsr_step(b, p.b_taps, 10);
    }
  }
  check(first_ok, "GPS C/A first ten chips of satellites 1 to 10");
  check(prog_ok, "LFSR programming reproduces GPS C/A satellites 1 to 32");
}

void arithmetic() {
  bool lt_ok = true;
  for (unsigned m = 0; m < 256; ++m) {
    const uint64_t x = (uint64_t(256) + m) << 4;  // leading one at bit 12, index m
    const uint64_t lg = lock_lg(x);
    if (lg < 12 * 65536 + 184 || lg > 12 * 65536 + 65444) lt_ok = false;
  }
  check(lt_ok, "logarithm table within its stated range");
  check(lock_lg(1) == 0 + 184, "LG(1) uses index 0");
  check(lock_ex(0) == 1, "EX(0) is one");
  check(lock_ex(14 * 65536) >= 16384 && lock_ex(14 * 65536) <= 16410, "EX(14.0) is about 2^14");
  check(loop_cordic(1 << 20, 1 << 20, true).angle == 8192, "CORDIC 45 degrees is 8192");
  check(loop_cordic(-(1 << 20), 0, true).angle == -32768, "CORDIC four-quadrant 180 degrees wraps to -32768");
  check(loop_cordic(-(1 << 20), 0, false).angle == 0, "CORDIC two-quadrant folds 180 degrees to 0");
  const auto m = loop_cordic(3 << 18, 4 << 18, true);
  check(std::abs(double(m.mag) / double(5 << 18) - 1.6468) < 0.001, "CORDIC magnitude carries the gain");
}

// =============================================================================
// Tracking runs for the accuracy target
// =============================================================================
constexpr double kTwo32 = 4294967296.0;

// One stimulus and channel setting. The code Doppler is the carrier Doppler
// over 1540, and NC is the sample rate over 1,000.
struct Condition {
  double   fs = 4.092e6;
  double   doppler = 1000.0;
  unsigned d1 = 512;
  double   cn0 = 35.0;
  uint64_t first_seed = 1000;
  const char* name = "4.092 Msps";
};

// Windows open after the settling periods and hold the next 500 updates
constexpr uint64_t kSettlePeriods = 1000;
constexpr unsigned kWindowUpdates = 500;

// Errors at every full dump, carrier in cycles (whole cycles taken off) and
// code in chips, replica minus signal
struct Errors {
  std::vector<double> phase, code;
};

// The stimulus is drawn for stream 0 alone and with the specified converter
// levels, as the RTL accuracy run draws it
Errors track(const Condition& cond, uint64_t seed, uint64_t periods, Model** keep = nullptr, bool ticks = false) {
  Params p;
  p.streams = 1;
  static Model* held = nullptr;
  delete held;
  held = new Model(p);
  Model& m = *held;
  if (keep) *keep = held;
  const double fs = cond.fs;
  const uint32_t nc = uint32_t(std::lround(fs / 1000.0));
  SignalSource src(p, seed, 2.0);
  src.set_sample_rate(fs);
  src.set_converter_levels(true);
  SignalSpec g;
  g.stream = 0;
  g.primary[0] = gps_ca_code(1);
  g.cn0_dbhz = cond.cn0;
  g.chips_per_sample = 1.023e6 / fs * (1.0 + cond.doppler / 1575.42e6);
  g.doppler = cond.doppler / fs;
  g.carr_phase = 0.0;
  g.code_phase = 0.0;
  src.add(g);

  // Registers as the host writes them
  auto wr = [&](uint32_t a, uint32_t d) { m.reg_write(a, d); };
  const LfsrProgram lp = gps_ca_program(1);
  uint32_t sh[32] = {};
  sh[0] = 0;
  sh[1] = 1023 | (1u << 16) | (1u << 24);
  sh[2] = cond.d1 | (1024u << 16);
  sh[3] = lp.a_taps | (10u << 16) | (10u << 20);
  sh[4] = lp.b_taps;
  sh[5] = lp.a_init | (lp.b_init << 16);
  sh[6] = sh[3];
  sh[7] = sh[4];
  sh[8] = sh[5];
  sh[10] = 16000u | (1u << 16);
  sh[11] = 16000u | (1u << 16);
  sh[21] = (15u * 256) | ((10u * 256) << 16);
  sh[22] = (5u * 256) | (0u << 16);
  sh[23] = (1u * 256) | ((1u * 256) << 16);
  sh[24] = 4u | 8u | (1u << 8) | (1u << 16);   // PILOT, NO_SYNC, A = 1
  sh[25] = nc;
  sh[26] = 2788943;
  sh[27] = 1023u | (100u << 16) | (100u << 24);
  sh[28] = 13107u | (3u << 16) | (4u << 20) | (2u << 24);
  sh[29] = 0x1E00u | (6u << 16);
  if (ticks) {
    sh[31] = 20;
    wr(0x304, 524288);
    wr(0x308, 20000);
    wr(0x300, 1);
  }
  for (int k = 0; k < 32; ++k) wr(0x400 + 4 * k, sh[k]);
  wr(0x480, 1);
  wr(0x100, 1);
  std::vector<Sample> s(p.streams);
  for (int k = 0; k < 8; ++k) {
    src.next(s.data());
    m.instant(s.data());
  }

  // Start at block 0 with the true code phase and Doppler
  const uint64_t n0 = m.stream_start(0);
  const double pos = src.code_chips(0, double(n0));
  const uint32_t start_phase = uint32_t(int64_t(std::lround(src.carrier_cycles(0, double(n0)) * kTwo32)));
  wr(0x400 + 4 * 12, uint32_t(int32_t(std::lround(cond.doppler / fs * kTwo32))));
  wr(0x400 + 4 * 13, start_phase);
  wr(0x400 + 4 * 14, uint32_t(std::lround(g.chips_per_sample * kTwo32)));
  wr(0x400 + 4 * 15, uint32_t((pos - std::floor(pos)) * kTwo32));
  wr(0x400 + 4 * 16, uint32_t(std::floor(pos)));
  wr(0x400 + 4 * 17, 0);
  wr(0x400 + 4 * 18, 0);
  const uint32_t st = lfsr_advance(lp.a_init, lp.a_taps, 10, 1022) | (lfsr_advance(lp.b_init, lp.b_taps, 10, 1022) << 16);
  wr(0x400 + 4 * 19, st);
  wr(0x400 + 4 * 20, st);
  wr(0x480, 2 | (1u << 16));

  Errors err;
  m.on_event = [&](const Event& ev) {
    if (ev.kind != kEvDump || ev.partial) return;
    const double n = double(n0 + ev.sidx);
    const double nco = double(ev.carr_cycles) + double(ev.carr_phase) / kTwo32;
    const double truth = src.carrier_cycles(0, n) - src.carrier_cycles(0, double(n0));
    double e = (nco - double(start_phase) / kTwo32) - truth;
    // Whole-cycle slips are counted apart from the jitter
    e -= std::round(e);
    err.phase.push_back(e);
    const double code_nco = double(ev.epoch_cnt) * 1023.0 + ev.chip_idx + double(ev.code_frac) / kTwo32;
    // Replica position against the signal's, both counted from input index 0
    err.code.push_back(code_nco - src.code_chips(0, n));
  };
  const uint64_t total = nc * periods;
  for (uint64_t k = 0; k < total; ++k) {
    src.next(s.data());
    m.instant(s.data());
  }
  return err;
}

// Sums of one window of updates
struct Window {
  uint64_t seed = 0;
  unsigned updates = 0;
  double phase_sum = 0, phase_sq = 0, code_sum = 0, code_sq = 0;
};

Window window(const Condition& cond, uint64_t seed) {
  const Errors e = track(cond, seed, kSettlePeriods + kWindowUpdates);
  Window w;
  w.seed = seed;
  const size_t n = e.phase.size();
  const size_t from = n > kWindowUpdates ? n - kWindowUpdates : 0;
  for (size_t k = from; k < n; ++k) {
    w.phase_sum += e.phase[k];
    w.phase_sq += e.phase[k] * e.phase[k];
    w.code_sum += e.code[k];
    w.code_sq += e.code[k] * e.code[k];
  }
  w.updates = unsigned(n - from);
  return w;
}

// Bias over all windows, jitter about that bias, and their standard errors
// taken from the spread of the windows' own figures
struct Pooled {
  double bias = 0, bias_se = 0, jitter = 0, jitter_se = 0;
  size_t windows = 0, short_windows = 0;
};

Pooled pool(const std::vector<Window>& ws, bool code) {
  Pooled r;
  r.windows = ws.size();
  if (ws.empty()) return r;
  double sum = 0, count = 0;
  for (const Window& w : ws) {
    sum += code ? w.code_sum : w.phase_sum;
    count += w.updates;
    if (w.updates < kWindowUpdates) ++r.short_windows;
  }
  r.bias = sum / count;
  std::vector<double> mean(ws.size()), ms(ws.size());
  for (size_t k = 0; k < ws.size(); ++k) {
    const Window& w = ws[k];
    const double s1 = code ? w.code_sum : w.phase_sum, s2 = code ? w.code_sq : w.phase_sq;
    mean[k] = s1 / w.updates;
    ms[k] = (s2 - 2.0 * r.bias * s1) / w.updates + r.bias * r.bias;
  }
  auto spread = [](const std::vector<double>& v) {
    double a = 0, b = 0;
    for (double x : v) a += x;
    a /= double(v.size());
    for (double x : v) b += (x - a) * (x - a);
    return v.size() > 1 ? std::sqrt(b / double(v.size() - 1)) : 0.0;
  };
  double msum = 0;
  for (double x : ms) msum += x;
  r.jitter = std::sqrt(msum / double(ws.size()));
  r.bias_se = spread(mean) / std::sqrt(double(ws.size()));
  r.jitter_se = r.jitter > 0 ? spread(ms) / std::sqrt(double(ws.size())) / (2.0 * r.jitter) : 0.0;
  return r;
}

// Windows of consecutive seeds from first to first + count - 1, spread over
// up to three processes
std::vector<Window> windows(const Condition& cond, unsigned first, unsigned count, unsigned procs) {
  std::vector<Window> all;
  std::vector<int> fds;
  std::vector<pid_t> pids;
  bool failed = false;
  for (unsigned p = 0; p < procs; ++p) {
    int fd[2];
    if (pipe(fd) != 0) return {};
    const pid_t pid = fork();
    if (pid == 0) {
      close(fd[0]);
      for (unsigned k = p; k < count; k += procs) {
        const Window w = window(cond, cond.first_seed + first + k);
        if (write(fd[1], &w, sizeof w) != ssize_t(sizeof w)) _exit(1);
      }
      _exit(0);
    }
    close(fd[1]);
    fds.push_back(fd[0]);
    pids.push_back(pid);
  }
  for (size_t p = 0; p < fds.size(); ++p) {
    Window w;
    while (read(fds[p], &w, sizeof w) == ssize_t(sizeof w)) all.push_back(w);
    close(fds[p]);
    int status = 0;
    waitpid(pids[p], &status, 0);
    if (!WIFEXITED(status) || WEXITSTATUS(status) != 0) failed = true;
  }
  if (failed || all.size() != count) return {};
  std::sort(all.begin(), all.end(), [](const Window& a, const Window& b) { return a.seed < b.seed; });
  return all;
}

// Stream samples from the converter levels 2x + 1, or 0 when blanked, against
// the requantizer floor(L / 2^(SHIFT + 1)) written out here
void stream_levels() {
  struct Case {
    bool mix, blank;
    unsigned decim, shift;
    const char* name;
  };
  const Case cases[] = {{false, false, 0, 0, "MIX_EN 0, d 1, SHIFT 0"},
                        {false, false, 2, 2, "MIX_EN 0, d 4, SHIFT 2"},
                        {true, false, 1, 2, "MIX_EN 1, d 2, SHIFT 2"},
                        {true, true, 2, 1, "MIX_EN 1, d 4, SHIFT 1, blanking"},
                        {false, true, 0, 0, "MIX_EN 0, d 1, SHIFT 0, blanking"}};
  const uint32_t mix_rate = 0x2b3c4d5eu, mix_phase = 0x9e3779b9u;
  for (const Case& k : cases) {
    Params p;
    p.streams = 1;
    Model m(p);
    std::mt19937 rng(7);
    std::map<uint64_t, Sample> raw;
    std::map<uint64_t, bool> blanked;
    m.on_datapath = [&](int, uint64_t n, bool b) { blanked[n] = b; };
    m.reg_write(0x104, mix_rate);
    m.reg_write(0x108, mix_phase);
    if (k.blank) {
      m.reg_write(0xC04, 1u | (2u << 16));
      m.reg_write(0xC00, 1u | (13u << 8));
    }
    m.reg_write(0x100, 1u | (unsigned(k.mix) << 1) | (k.decim << 2) | (k.shift << 4));
    const uint64_t count = 4096;
    for (uint64_t n = 0; n < count; ++n) {
      Sample x;
      x.i = int8_t(int(rng() % 16) - 8);
      x.q = int8_t(int(rng() % 16) - 8);
      raw[n] = x;
      m.instant(&x);
    }

    const uint64_t n0 = m.stream_start(0), d = uint64_t(1) << k.decim;
    const std::vector<Sample>& y = m.stream_samples(0);
    bool ok = !y.empty();
    uint64_t hits = 0, exact = 0;
    for (size_t j = 0; j < y.size(); ++j) {
      int64_t li = 0, lq = 0, ci = 0, cq = 0;
      for (uint64_t t = 0; t < d; ++t) {
        const uint64_t n = n0 + j * d + t;
        const bool b = blanked.at(n);
        hits += b;
        const int ui = b ? 0 : 2 * raw.at(n).i + 1, uq = b ? 0 : 2 * raw.at(n).q + 1;
        ci += raw.at(n).i;
        cq += raw.at(n).q;
        if (k.mix) {
          const unsigned ph = unsigned((mix_phase + uint32_t(mix_rate * (j * d + t))) >> 29);
          li += ui * phase_cos(ph) + uq * phase_sin(ph);
          lq += uq * phase_cos(ph) - ui * phase_sin(ph);
        } else {
          li += ui;
          lq += uq;
        }
      }
      const double scale = double(int64_t(1) << (k.shift + 1));
      const int wi = std::clamp(int(std::floor(double(li) / scale)), -8, 7);
      const int wq = std::clamp(int(std::floor(double(lq) / scale)), -8, 7);
      ok &= y[j].i == wi && y[j].q == wq;
      if (!k.mix && !k.blank && k.shift == 0 && d == 1) ok &= y[j].i == ci && y[j].q == cq;
      if (!k.mix && !k.blank && k.shift == k.decim) {
        const int ri = std::clamp(int(std::floor(double(ci) / double(d) + 0.5)), -8, 7);
        const int rq = std::clamp(int(std::floor(double(cq) / double(d) + 0.5)), -8, 7);
        ok &= y[j].i == ri && y[j].q == rq;
      }
      exact += (y[j].i == wi && y[j].q == wq);
    }
    if (k.blank) ok &= hits > 0;
    char what[160];
    std::snprintf(what, sizeof what, "stream samples from levels, %s: %llu of %zu samples, %llu blanked instants", k.name,
                  (unsigned long long)exact, y.size(), (unsigned long long)hits);
    check(ok, what);
  }
}

void records() {
  Model* m = nullptr;
  Condition cond;
  cond.cn0 = 45.0;
  track(cond, 7, 140, &m, true);
  check(m->meas[0].size() == 2, "two measurement records after two ticks");
  check(m->markers.size() == 2, "two markers after two ticks");
  check(m->symbols[0].size() >= 6, "symbol records every 20 periods");
  if (m->meas[0].size() == 2) {
    const Record& r = m->meas[0][1];
    check((r.w[1] & kSidxMask) == 20000 + 524288, "second tick at its input index");
    check(((r.w[0] >> 32) & 0xffff) > 30 * 256, "C/N0 estimate above 30 dB-Hz at 45 dB-Hz");
    std::printf("     C/N0 %.2f dB-Hz, PLI %d, lock flags %llx\n", double((r.w[0] >> 32) & 0xffff) / 256.0,
                int(int16_t(r.w[5] >> 48)), (unsigned long long)((r.w[0] >> 24) & 0x3f));
  }
}

// Secondary-code sync of a replica started e periods ahead of the signal,
// with one data bit per code period. The correction must be (S0 - e) mod S0.
void secondary_sync() {
  std::vector<uint64_t> mem(16384, 0);
  const unsigned base = 100;
  const unsigned lengths[3] = {20, 25, 100};
  for (unsigned k = 0; k < 3; ++k) {
    const unsigned s0 = lengths[k];
    const auto code = random_code(s0, 603 + k);
    for (unsigned i = 0; i < 128; ++i) mem[base + i] = 0;
    for (unsigned i = 0; i < s0; ++i) mem[base + i / 64] |= uint64_t(code[i]) << (i % 64);
    for (unsigned e : {0u, 7u, 13u}) {
      SpecLock lock(1, &mem);
      std::array<uint32_t, 32> sh{};
      sh[10] = base | (s0 << 16);
      sh[28] = 13107u | (3u << 16) | (4u << 20);
      sh[30] = 2u;
      sh[31] = 1u;
      lock.control(kCmdConfigure, 0, sh, 0, 0);
      lock.control(kCmdStart, 0, sh, 1, 0);
      const auto data = random_code(64, 900 + e);
      const uint64_t first = 5 * s0 + 3;
      unsigned declared = 0, at = 0, delta = 0;
      std::vector<Record> symbols;
      for (uint64_t n = first; n < first + 96; ++n) {
        // Prompt sign: signal chip of period n against the replica's chip at index n + e
        const unsigned rep = unsigned((n + e) % s0);
        const int g = code[n % s0] ^ code[rep] ^ data[(n / s0) % 64];
        Event ev;
        ev.kind = kEvDump;
        ev.session = 1;
        ev.periods = 1;
        ev.sec_idx[0] = (rep + 1) % s0;
        ev.si[kTapP] = g ? -4000 : 4000;
        ev.sq[kTapP] = 300;
        const LockState ls = lock.event(ev, ChanCfg{}, symbols);
        if (ls.sync_valid && !declared++) {
          at = unsigned(n - first + 1);
          delta = ls.sync_delta;
        }
      }
      std::printf("     S0 %u, index %u ahead: %u declaration(s), at sign %u, correction %u\n", s0, e, declared, at,
                  delta);
      check(declared == 1 && delta == (s0 - e) % s0,
            "secondary sync on S0 = " + std::to_string(s0) + " corrects an index " + std::to_string(e) + " ahead");
    }
  }
}

// =============================================================================
// Half-cycle step and sync correction delivery
// =============================================================================
// Loop results of every dump, with the stage the loop processor had before it
class LoopLog : public LoopModel {
 public:
  explicit LoopLog(SpecLoop* inner) : inner_(inner) {}
  void control(int op, int ch, const std::array<uint32_t, 32>& sh, uint8_t session, uint8_t gen) override {
    inner_->control(op, ch, sh, session, gen);
  }
  LoopResult dump(const Event& ev, const LockState& ls, const ChanCfg& cfg) override {
    const unsigned stage = inner_->stage(ev.channel);
    const LoopResult r = inner_->dump(ev, ls, cfg);
    if (ev.kind == kEvDump) entries.push_back(Entry{ev.sidx, stage, r});
    return r;
  }
  struct Entry {
    uint64_t   sidx;
    unsigned   stage;
    LoopResult result;
  };
  std::vector<Entry> entries;

 private:
  SpecLoop* inner_;
};

// Code memory words written as the host writes them
void write_code(Model& m, unsigned base, const std::vector<uint8_t>& code) {
  for (unsigned w = 0; w < (code.size() + 63) / 64; ++w) {
    uint64_t v = 0;
    for (unsigned j = 0; j < 64 && 64 * w + j < code.size(); ++j) v |= uint64_t(code[64 * w + j]) << j;
    m.reg_write(0x80000 + 8 * (base + w), uint32_t(v));
    m.reg_write(0x80000 + 8 * (base + w) + 4, uint32_t(v >> 32));
  }
}

// A GPS C/A pilot at 1,545.5 or 1,544.5 samples per period, started half a
// cycle off, whose half-cycle step falls at t = 20,983 or 20,984. Its next
// dump lies one sample after or before the block boundary that
// t + M * NC predicts.
void half_step_boundary(bool late) {
  Params p;
  p.streams = 1;
  Model m(p);
  SpecLoop* spec = dynamic_cast<SpecLoop*>(m.loop_model());
  LoopLog log(spec);
  m.set_loop_model(&log);

  // Stimulus
  const double fs = 1.5455e6, period = late ? 1545.5 : 1544.5, doppler = 2.0e-4;
  const uint32_t nc = 1545;
  const double cps = 1023.0 / period * (1.0 + doppler * fs / 1575.42e6);
  const double first_epoch = late ? 891.25 : 904.75;   // stream samples
  SignalSource src(p, 36, 2.0);
  src.set_sample_rate(fs);
  SignalSpec g;
  g.primary[0] = gps_ca_code(1);
  g.cn0_dbhz = 55.14;   // 1.3 LSB against 2 LSB of noise
  g.chips_per_sample = cps;
  g.doppler = doppler;
  auto wr = [&](uint32_t a, uint32_t d) { m.reg_write(a, d); };
  std::vector<Sample> s(p.streams);
  wr(0x100, 1);
  for (int k = 0; k < 8; ++k) {
    src.next(s.data());
    m.instant(s.data());
  }
  const uint64_t n0 = m.stream_start(0);
  g.code_phase = 1023.0 * 4 - cps * (double(n0) + first_epoch);
  src.add(g);

  // One pilot: PLL 15 Hz in stage 1 and 10 Hz in stage 3, no FLL
  const LfsrProgram lp = gps_ca_program(1);
  uint32_t sh[32] = {};
  sh[1] = 1023 | (1u << 16) | (1u << 24);
  sh[2] = 512 | (1024u << 16);
  sh[3] = lp.a_taps | (10u << 16) | (10u << 20);
  sh[4] = lp.b_taps;
  sh[5] = lp.a_init | (lp.b_init << 16);
  sh[6] = sh[3];
  sh[7] = sh[4];
  sh[8] = sh[5];
  sh[10] = 16000u | (1u << 16);
  sh[11] = 16000u | (1u << 16);
  sh[21] = (15u * 256) | ((10u * 256) << 16);
  sh[23] = (1u * 256) | ((1u * 256) << 16);
  sh[24] = 4u | 8u | (1u << 8) | (1u << 16);   // PILOT, NO_SYNC, A = 1
  sh[25] = nc;
  sh[26] = 2788943;
  sh[27] = 1023u | (1u << 16) | (10u << 24);
  sh[28] = 13107u | (3u << 16) | (4u << 20) | (2u << 24);
  sh[29] = 0x1E00u | (6u << 16);
  for (int k = 0; k < 32; ++k) wr(0x400 + 4 * k, sh[k]);
  wr(0x480, 1);

  // START at block 0, carrier half a cycle off
  const double pos = src.code_chips(0, double(n0));
  const double carr0 = src.carrier_cycles(0, double(n0)) + 0.5;
  wr(0x400 + 4 * 12, uint32_t(int32_t(std::lround(doppler * kTwo32))));
  wr(0x400 + 4 * 13, uint32_t(int64_t(std::llround((carr0 - std::floor(carr0)) * kTwo32))));
  wr(0x400 + 4 * 14, uint32_t(std::lround(cps * kTwo32)));
  wr(0x400 + 4 * 15, uint32_t((pos - std::floor(pos)) * kTwo32));
  wr(0x400 + 4 * 16, uint32_t(std::floor(pos)) % 1023);
  wr(0x400 + 4 * 17, 0);
  wr(0x400 + 4 * 18, 0);
  wr(0x480, 2 | (1u << 16));
  const uint32_t start_phase = uint32_t(int64_t(std::llround((carr0 - std::floor(carr0)) * kTwo32)));

  // Full dumps: carrier (C, phi), context rate and error against the signal
  struct Dump {
    uint64_t sidx, carr;
    uint32_t rate;
    double   error;
  };
  std::vector<Dump> dumps;
  m.on_event = [&](const Event& ev) {
    if (ev.kind != kEvDump || ev.partial) return;
    const uint64_t carr = (uint64_t(ev.carr_cycles) << 32) | ev.carr_phase;
    const double nco = double(uint64_t(carr - start_phase)) / kTwo32;
    const double truth = src.carrier_cycles(0, double(n0 + ev.sidx)) - src.carrier_cycles(0, double(n0));
    double e = nco - truth - 0.5;
    e -= std::round(e);
    dumps.push_back(Dump{ev.sidx, carr, ev.carr_rate, e});
  };
  while (m.index() < n0 + 46000) {
    src.next(s.data());
    m.instant(s.data());
  }

  // The stepping update is the first update in stage 3
  size_t step_entry = log.entries.size();
  for (size_t k = 0; k < log.entries.size(); ++k) {
    if (log.entries[k].stage == 3 && log.entries[k].result.apply) {
      step_entry = k;
      break;
    }
  }
  const std::string name = late ? "next dump a sample after" : "next dump a sample before";
  size_t step_dump = dumps.size();
  for (size_t k = 0; k < dumps.size() && step_entry < log.entries.size(); ++k) {
    if (dumps[k].sidx == log.entries[step_entry].sidx) step_dump = k;
  }
  if (step_dump < 6 || step_dump + 7 > dumps.size()) {
    check(false, "half-cycle step, " + name + " the predicted block boundary: no step found");
    return;
  }

  // Placement: the next dump in the block after, or before, the one predicted
  const uint64_t t = dumps[step_dump].sidx, tn = dumps[step_dump + 1].sidx;
  const uint64_t predicted = (((t - 1) & 1023) + nc) >> 10;
  const uint64_t actual = ((tn - 1) >> 10) - ((t - 1) >> 10);
  std::printf("     stepping dump at %llu, next at %llu, %llu block(s) predicted and %llu taken\n",
              (unsigned long long)t, (unsigned long long)tn, (unsigned long long)predicted,
              (unsigned long long)actual);
  check(actual == (late ? predicted + 1 : predicted - 1) && t == (late ? 20983u : 20984u),
        "half-cycle step, " + name + " the predicted block boundary: placement");

  // Carrier at the next six dumps against the pre-step continuation, which
  // runs at the rates of the loop results in force at each block
  const uint64_t half = uint64_t(1) << 31;
  uint64_t cont = dumps[step_dump].carr;
  uint32_t rate = dumps[step_dump].rate;
  uint64_t at = t;
  bool exact = true;
  for (size_t k = step_dump + 1; k <= step_dump + 6; ++k) {
    while (at < dumps[k].sidx) {
      const uint64_t next = std::min<uint64_t>(dumps[k].sidx, (at / 1024 + 1) * 1024);
      cont += uint64_t(int64_t(int32_t(rate))) * (next - at);
      at = next;
      if (at % 1024 == 0) {
        for (const auto& e : log.entries) {
          if (e.sidx <= at && e.result.apply) rate = e.result.carr_rate;
        }
      }
    }
    const int64_t off = int64_t(dumps[k].carr - cont - half);
    if (off != 0) {
      std::printf("     dump at %llu: (C, phi) %+lld from the continuation plus 2^31\n",
                  (unsigned long long)dumps[k].sidx, (long long)off);
      exact = false;
    }
  }
  check(exact, "half-cycle step, " + name + " the predicted block boundary: carrier exactly 2^31 from the continuation");

  // Carrier against the signal before and after the step
  double before = 1.0, after = 0.0;
  for (size_t k = step_dump - 5; k <= step_dump; ++k) before = std::min(before, std::fabs(dumps[k].error));
  for (size_t k = step_dump + 1; k <= step_dump + 6; ++k) after = std::max(after, std::fabs(dumps[k].error));
  std::printf("     carrier from the signal: at least %.3f cycle before the step, at most %.3f cycle after it\n",
              before, after);
  check(before > 0.45 && after < 0.03,
        "half-cycle step, " + name + " the predicted block boundary: carrier within 0.03 cycle of the signal after it");
}

// A pilot with a memory code and a secondary code started 5 periods ahead,
// whose secondary sync is declared at dump D in block tb. The NCO_WRITE
// comes after the write-back of block tb + 1, which holds no dump, or before
// the dispatch of block tb + 1. With two_in_block, D is followed by another
// dump of its generation in block tb.
enum class NcoAt { kAfterNext, kBeforeNext };

void sync_after_nco_write(const std::string& name, unsigned L, double spc, unsigned S, double first_epoch,
                          NcoAt when, bool two_in_block, unsigned carried_expected) {
  Params p;
  p.streams = 1;
  Model m(p);
  const double fs = L * spc * 1000.0, doppler = 1.0e-4;
  const double cps = 1.0 / spc;
  const uint32_t nc = uint32_t(std::lround(L * spc));
  const auto primary = random_code(L, 361 + L);
  const auto secondary = random_code(S, 362 + S);
  SignalSource src(p, 37, 2.0);
  src.set_sample_rate(fs);
  SignalSpec g;
  g.primary[0] = primary;
  g.secondary[0] = secondary;
  g.cn0_dbhz = 50.0;
  g.chips_per_sample = cps;
  g.doppler = doppler;
  auto wr = [&](uint32_t a, uint32_t d) { m.reg_write(a, d); };
  std::vector<Sample> s(p.streams);
  write_code(m, 0, primary);
  write_code(m, 64, secondary);
  wr(0x304, 700);
  wr(0x308, 3000);
  wr(0x300, 1);
  wr(0x100, 1);
  for (int k = 0; k < 8; ++k) {
    src.next(s.data());
    m.instant(s.data());
  }
  const uint64_t n0 = m.stream_start(0);
  g.code_phase = double(L) * 3 - cps * (double(n0) + first_epoch);
  src.add(g);

  // Secondary index of the signal's period that holds the replica's chip
  auto true_sec = [&](uint64_t sidx, uint32_t chip, uint32_t frac) {
    const double c = src.code_chips(0, double(n0 + sidx));
    const int64_t k = std::llround((c - chip - frac / kTwo32) / L);
    return unsigned(((k % int64_t(S)) + S) % S);
  };

  uint32_t sh[32] = {};
  sh[0] = (1u << 3) | (1u << 4);
  sh[1] = L | (1u << 16) | (1u << 24);
  sh[2] = 512 | (1024u << 16);
  sh[10] = 64u | (S << 16);
  sh[11] = 64u | (1u << 16);
  sh[21] = (15u * 256) | ((10u * 256) << 16);
  sh[23] = (1u * 256) | ((1u * 256) << 16);
  sh[24] = 4u | (1u << 8) | (1u << 16);   // PILOT, A = 1
  sh[25] = nc;
  sh[26] = 2788943;
  sh[27] = L | (1u << 16) | (10u << 24);
  sh[28] = 13107u | (3u << 16) | (4u << 20) | (2u << 24);
  sh[29] = 0x1E00u | (6u << 16);
  sh[30] = 2;
  for (int k = 0; k < 32; ++k) wr(0x400 + 4 * k, sh[k]);
  wr(0x480, 1);

  // START at block 0 on the true code and carrier, secondary index 5 ahead
  const double pos = src.code_chips(0, double(n0));
  const uint32_t chip0 = uint32_t(std::floor(pos)) % L;
  const unsigned sec0 = (true_sec(0, chip0, uint32_t((pos - std::floor(pos)) * kTwo32)) + 5) % S;
  const double carr0 = src.carrier_cycles(0, double(n0));
  const uint32_t carr_rate = uint32_t(int32_t(std::lround(doppler * kTwo32)));
  const uint32_t code_rate = uint32_t(std::lround(cps * kTwo32));
  wr(0x400 + 4 * 12, carr_rate);
  wr(0x400 + 4 * 13, uint32_t(int64_t(std::llround((carr0 - std::floor(carr0)) * kTwo32))));
  wr(0x400 + 4 * 14, code_rate);
  wr(0x400 + 4 * 15, uint32_t((pos - std::floor(pos)) * kTwo32));
  wr(0x400 + 4 * 16, chip0 | (sec0 << 16));
  wr(0x400 + 4 * 17, 0);
  wr(0x400 + 4 * 18, 0);
  wr(0x480, 2 | (1u << 16));

  struct Dump {
    uint64_t sidx;
    uint8_t  gen;
    unsigned sec, truth;
    bool     sync;
    unsigned delta;
  };
  std::vector<Dump> dumps;
  m.on_lock = [&](const Event& ev, const LockState& ls) {
    if (ev.kind != kEvDump || ev.partial) return;
    dumps.push_back(Dump{ev.sidx, ev.gen, ev.sec_idx[0], true_sec(ev.sidx, ev.chip_idx, ev.code_frac), ls.sync_valid,
                         ls.sync_delta});
  };

  // NCO_WRITE with the signal's rates once the declaring block is known
  int64_t tb = -1, written_at = -1;
  const uint64_t total = n0 + uint64_t(60 * L * spc);
  while (m.index() < total) {
    src.next(s.data());
    m.instant(s.data());
    if (tb < 0) {
      for (const Dump& d : dumps) {
        if (d.sync) {
          tb = int64_t((d.sidx - 1) >> 10);
          break;
        }
      }
    }
    const int64_t due = when == NcoAt::kAfterNext ? tb + 2 : tb + 1;
    if (tb >= 0 && written_at < 0 && m.channel_next_block(0) >= due) {
      written_at = m.channel_next_block(0);
      wr(0x400 + 4 * 12, carr_rate);
      wr(0x400 + 4 * 14, code_rate);
      wr(0x400 + 4 * 15, 0);
      wr(0x480, 4);
    }
  }
  const std::string what = "sync correction, " + name;
  if (tb < 0 || written_at < 0) {
    check(false, what + ": no declaration");
    return;
  }

  // Placement of the declaring dump and the NCO_WRITE
  size_t d0 = 0;
  while (!dumps[d0].sync) ++d0;
  unsigned in_tb = 0, in_next = 0;
  for (size_t k = d0 + 1; k < dumps.size(); ++k) {
    const int64_t b = int64_t((dumps[k].sidx - 1) >> 10);
    in_tb += b == tb && dumps[k].gen == dumps[d0].gen;
    in_next += b == tb + 1;
  }
  std::printf("     declared at %llu in block %lld, NCO_WRITE before block %lld, %u later dump(s) in block %lld, "
              "%u in the next\n",
              (unsigned long long)dumps[d0].sidx, (long long)tb, (long long)written_at, in_tb, (long long)tb, in_next);
  const bool placed = written_at == (when == NcoAt::kAfterNext ? tb + 2 : tb + 1) &&
                      (two_in_block ? in_tb >= 1 : in_next == 0);
  check(placed, what + ": placement");

  // Corrections carried and the dumps after the last one's block
  unsigned carried = 0;
  bool deltas = true;
  int64_t last_block = tb;
  for (const Dump& d : dumps) {
    if (!d.sync) continue;
    ++carried;
    deltas &= d.delta == (S - 5) % S;
    last_block = int64_t((d.sidx - 1) >> 10);
  }
  unsigned checked = 0, wrong = 0;
  for (const Dump& d : dumps) {
    if (int64_t((d.sidx - 1) >> 10) <= last_block) continue;
    ++checked;
    wrong += d.sec != d.truth;
  }
  std::printf("     %u dump(s) with sync_valid, %u of %u later dumps off the signal's secondary index\n", carried, wrong,
              checked);
  check(carried == carried_expected && deltas,
        what + ": correction carried " + std::to_string(carried_expected) + " time(s) with delta S0 - 5");
  check(checked >= 20 && wrong == 0, what + ": secondary index of later dumps true to the signal");

  // Every record with sec_sync set holds the signal's secondary index
  unsigned records = 0, records_wrong = 0;
  for (const Record& r : m.meas[0]) {
    if (!((r.w[0] >> 27) & 1)) continue;
    ++records;
    const unsigned truth = true_sec(r.w[7] & kSidxMask, uint32_t(r.w[4] >> 32) & 0x3fff, uint32_t(r.w[4]));
    records_wrong += (r.w[5] & 0xffff) != truth;
  }
  std::printf("     %u of %u records with sec_sync off the signal's secondary index\n", records_wrong, records);
  check(records >= 20 && records_wrong == 0, what + ": secondary index of records true to the signal");
}

void sync_delivery() {
  sync_after_nco_write("NCO_WRITE after the write-back of a block without dump", 1000, 1.3, 25, 260.5,
                       NcoAt::kAfterNext, false, 1);
  sync_after_nco_write("NCO_WRITE before the dispatch of a block without dump", 1000, 1.3, 25, 260.5,
                       NcoAt::kBeforeNext, false, 2);
  sync_after_nco_write("second dump in the declaring block, then NCO_WRITE", 400, 1.5, 20, 456.0,
                       NcoAt::kBeforeNext, true, 2);
}

// Figures of one condition against the thermal-noise expressions
struct Figures {
  Pooled pll, dll;
  double pll_ref = 0, dll_ref = 0;
};

// Windows are added in batches until both jitters have a standard error
// below 5%, or until the most windows allowed
Figures figures(const Condition& cond, unsigned most, unsigned procs, unsigned batch = 0) {
  Figures f;
  std::vector<Window> ws;
  if (batch == 0) batch = most;
  while (ws.size() < most) {
    const unsigned count = std::min<unsigned>(batch, most - unsigned(ws.size()));
    const std::vector<Window> more = windows(cond, unsigned(ws.size()), count, procs);
    if (more.empty()) break;
    ws.insert(ws.end(), more.begin(), more.end());
    const Pooled pll = pool(ws, false), dll = pool(ws, true);
    std::printf("  %zu windows: PLL jitter SE %.1f%%, DLL jitter SE %.1f%%\n", ws.size(),
                100.0 * pll.jitter_se / pll.jitter, 100.0 * dll.jitter_se / dll.jitter);
    std::fflush(stdout);
    if (pll.jitter_se < 0.05 * pll.jitter && dll.jitter_se < 0.05 * dll.jitter) break;
  }
  f.pll = pool(ws, false);
  f.dll = pool(ws, true);
  f.pll_ref = pll_jitter_deg(10.0, cond.cn0, 1e-3);
  f.dll_ref = dll_jitter_chips(1.0, cond.cn0, 1e-3, 2.0 * cond.d1 / 1024.0);
  std::printf("%s, Doppler %.0f Hz, %.2f chip spacing, %.0f dB-Hz, seeds %llu up, %zu windows of %u updates "
              "opening %llu ms after START\n",
              cond.name, cond.doppler, 2.0 * cond.d1 / 1024.0, cond.cn0, (unsigned long long)cond.first_seed,
              ws.size(), kWindowUpdates, (unsigned long long)kSettlePeriods);
  std::printf("  PLL bias %+.3f deg (SE %.3f), jitter %.3f deg (SE %.3f), %.1f%% of %.3f deg (SE %.1f%%)\n",
              f.pll.bias * 360.0, f.pll.bias_se * 360.0, f.pll.jitter * 360.0, f.pll.jitter_se * 360.0,
              100.0 * f.pll.jitter * 360.0 / f.pll_ref, f.pll_ref, 100.0 * f.pll.jitter_se / f.pll.jitter);
  std::printf("  DLL bias %+.4f chip (SE %.4f), jitter %.4f chip (SE %.4f), %.1f%% of %.4f chip (SE %.1f%%)\n",
              f.dll.bias, f.dll.bias_se, f.dll.jitter, f.dll.jitter_se, 100.0 * f.dll.jitter / f.dll_ref, f.dll_ref,
              100.0 * f.dll.jitter_se / f.dll.jitter);
  std::fflush(stdout);
  return f;
}

// Short run of six windows at 4.092 Msps, the first two with the seeds of
// the RTL run. The pooled run decides the target, because six windows leave
// the DLL figure a standard error of about 20%. Each check is its own test
// (bias, PLL or DLL), so that a listed miss of one jitter hides no other
// check, and each test runs the same six windows.
void accuracy(const std::string& part) {
  Condition cond;
  const Figures f = figures(cond, 6, 1);
  check(f.pll.windows == 6 && f.pll.short_windows == 0, "six windows of 500 updates");
  if (part == "bias") {
    const double bound = 1.023e6 / (2.0 * cond.fs) + 3.0 * f.dll.bias_se;
    check(std::fabs(f.dll.bias) <= bound, "DLL bias within half a sample and three standard errors");
  } else if (part == "pll") {
    check(std::fabs(f.pll.jitter * 360.0 / f.pll_ref - 1.0) <= 0.25,
          "PLL jitter within 25% of the thermal-noise expression");
  } else {
    check(std::fabs(f.dll.jitter / f.dll_ref - 1.0) <= 0.25, "DLL jitter within 25% of the thermal-noise expression");
  }
}

// Code bias of one condition against the bound of the sampled replica: half
// a sample in chips at a rate commensurate with the chip rate, plus three
// standard errors
void swept(const Condition& cond, unsigned count, unsigned procs) {
  const Figures f = figures(cond, count, procs);
  check(f.dll.windows == count && f.dll.short_windows == 0, std::to_string(count) + " windows of 500 updates");
  const double bound = 1.023e6 / (2.0 * cond.fs) + 3.0 * f.dll.bias_se;
  check(std::fabs(f.dll.bias) <= bound, "DLL bias within " + std::to_string(bound) + " chip");
}

// Pooled figures of one condition, each decided only with a standard error below 5%
void pooled(const Condition& cond, unsigned most, unsigned procs) {
  const Figures f = figures(cond, most, procs, 30);
  check(f.pll.windows >= 30 && f.pll.short_windows == 0, "at least 30 windows of 500 updates");
  const double pll = f.pll.jitter * 360.0 / f.pll_ref, dll = f.dll.jitter / f.dll_ref;
  check(f.pll.jitter_se < 0.05 * f.pll.jitter, "PLL jitter standard error below 5%");
  check(f.dll.jitter_se < 0.05 * f.dll.jitter, "DLL jitter standard error below 5%");
  check(std::fabs(pll - 1.0) <= 0.25, "PLL jitter within 25% of the thermal-noise expression");
  check(std::fabs(dll - 1.0) <= 0.25, "DLL jitter within 25% of the thermal-noise expression");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string mode = argc > 1 ? argv[1] : "";
  if (mode == "--accuracy") {
    accuracy("bias");
  } else if (mode == "--accuracy-pll") {
    accuracy("pll");
  } else if (mode == "--accuracy-dll") {
    accuracy("dll");
  } else if ((mode == "--pooled" || mode == "--sweep") && argc >= 9 && (argc - 3) % 6 == 0) {
    // Conditions as NAME FS DOPPLER D1 FIRST_SEED WINDOWS, then the processes
    const unsigned procs = unsigned(std::max(1, std::min(3, std::atoi(argv[argc - 1]))));
    for (int k = 2; k + 6 < argc; k += 6) {
      Condition cond;
      cond.name = argv[k];
      cond.fs = std::atof(argv[k + 1]);
      cond.doppler = std::atof(argv[k + 2]);
      cond.d1 = unsigned(std::atoi(argv[k + 3]));
      cond.first_seed = std::strtoull(argv[k + 4], nullptr, 10);
      const unsigned count = unsigned(std::atoi(argv[k + 5]));
      if (mode == "--pooled") {
        pooled(cond, count, procs);
      } else {
        swept(cond, count, procs);
      }
    }
  } else if (mode.empty()) {
    codes();
    arithmetic();
    stream_levels();
    records();
    secondary_sync();
    half_step_boundary(true);
    half_step_boundary(false);
    sync_delivery();
  } else {
    std::printf("unknown arguments\n");
    ++failures;
  }
  std::printf("%s model %s, %d failure(s)\n", failures ? "FAIL" : "PASS", mode.empty() ? "self-test" : mode.c_str() + 2,
              failures);
  return failures ? 1 : 0;
}
