// =============================================================================
// dgn_tests_accuracy.cpp : accuracy runs of the RTL against the model
// =============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "dgn_lockloop.h"
#include "dgn_signal.h"
#include "dgn_testlib.h"
#include "verilated.h"

namespace dgn {
namespace {

// =============================================================================
// Settings
// =============================================================================
constexpr double   kAccFs         = 4.092e6;
constexpr double   kAccCn0        = 35.0;
constexpr double   kAccDoppler    = 1000.0;
constexpr double   kPllBandwidth  = 10.0;
constexpr double   kDllBandwidth  = 1.0;
constexpr double   kIntegration   = 1e-3;
constexpr double   kSpacing       = 1.0;
constexpr uint64_t kPeriods       = 1500;
constexpr size_t   kUpdates       = 500;
constexpr unsigned kRuns          = 2;
constexpr uint64_t kFirstSeed     = 1000;
constexpr uint64_t kReadbackEvery = 4096;   // instants, four blocks
constexpr uint64_t kSparseEvery   = 65536;  // before the measured updates
constexpr uint64_t kBlock         = 1024;
constexpr uint32_t kTickPhase     = 20000;
constexpr uint32_t kTickPeriod    = 524288;
constexpr uint32_t kSymPeriods    = 20;
constexpr double   kTwo32         = 4294967296.0;

// Carrier error in cycles and code error in chips, one entry per update
struct Series {
  std::vector<double> phase;
  std::vector<double> code;
};

// Sums of the last 500 updates of one run, taken as one window
struct Window {
  double phase_sum = 0.0, phase_sq = 0.0, code_sum = 0.0, code_sq = 0.0;
  size_t updates = 0;
};

Window window(const Series& s) {
  Window w;
  const size_t n = s.phase.size();
  const size_t from = n > kUpdates ? n - kUpdates : 0;
  for (size_t k = from; k < n; ++k) {
    w.phase_sum += s.phase[k];
    w.phase_sq += s.phase[k] * s.phase[k];
    w.code_sum += s.code[k];
    w.code_sq += s.code[k] * s.code[k];
  }
  w.updates = n - from;
  return w;
}

// =============================================================================
// Figures
// =============================================================================
// Bias over all windows and jitter about it, with the standard error of the
// jitter from the spread of the windows' mean-square errors
struct Figure {
  double bias = 0.0, jitter = 0.0, jitter_se = 0.0;
};

Figure pool(const std::vector<Window>& ws, bool code) {
  Figure f;
  double sum = 0.0, count = 0.0;
  for (const Window& w : ws) {
    sum += code ? w.code_sum : w.phase_sum;
    count += double(w.updates);
  }
  if (count == 0.0) return f;
  f.bias = sum / count;
  std::vector<double> ms;
  for (const Window& w : ws) {
    const double s1 = code ? w.code_sum : w.phase_sum, s2 = code ? w.code_sq : w.phase_sq;
    if (w.updates) ms.push_back((s2 - 2.0 * f.bias * s1) / double(w.updates) + f.bias * f.bias);
  }
  double mean = 0.0, spread = 0.0;
  for (double x : ms) mean += x;
  mean /= double(ms.size());
  for (double x : ms) spread += (x - mean) * (x - mean);
  f.jitter = std::sqrt(mean);
  if (ms.size() > 1 && f.jitter > 0.0) {
    f.jitter_se = std::sqrt(spread / double(ms.size() - 1) / double(ms.size())) / (2.0 * f.jitter);
  }
  return f;
}

// =============================================================================
// Channel 0 as the model's accuracy run programs it
// =============================================================================
std::array<uint32_t, 32> shadow_words() {
  const LfsrProgram lp = gps_ca_program(1);
  std::array<uint32_t, 32> sh{};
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
  sh[22] = (5u * 256) | (0u << 16);
  sh[23] = (1u * 256) | ((1u * 256) << 16);
  sh[24] = 4u | 8u | (1u << 8) | (1u << 16);
  sh[25] = 4092;
  sh[26] = 2788943;
  sh[27] = 1023u | (100u << 16) | (100u << 24);
  sh[28] = 13107u | (3u << 16) | (4u << 20) | (2u << 24);
  sh[29] = 0x1E00u | (6u << 16);
  sh[31] = kSymPeriods;
  return sh;
}

SignalSpec accuracy_signal() {
  SignalSpec g;
  g.stream = 0;
  g.primary[0] = gps_ca_code(1);
  g.cn0_dbhz = kAccCn0;
  g.chips_per_sample = 1.023e6 / kAccFs * (1.0 + kAccDoppler / 1575.42e6);
  g.doppler = kAccDoppler / kAccFs;
  g.carr_phase = 0.0;
  g.code_phase = 0.0;
  return g;
}

// Errors at a readback, from the context words and the signal's own phase
void add_readback(Series& s, const std::array<uint32_t, 16>& rb, const SignalSource& src, uint64_t n0,
                  double start_phase) {
  const uint64_t block = rb[8] | (uint64_t(rb[9]) << 32);
  const double n = double(n0 + block * kBlock);
  const double nco = double(rb[1]) + double(rb[0]) / kTwo32;
  const double truth = src.carrier_cycles(0, n) - src.carrier_cycles(0, double(n0));
  double error = (nco - start_phase) - truth;
  error -= std::round(error);
  s.phase.push_back(error);
  const double code_nco = double(rb[7]) * 1023.0 + double(rb[5] & 0x3fff) + double(rb[3]) / kTwo32;
  s.code.push_back(code_nco - src.code_chips(0, n));
}

// =============================================================================
// One run
// =============================================================================
struct RunResult {
  Window rtl;
  Window model_readback;
  Window model_dump;
  unsigned readbacks = 0;
  unsigned readback_mismatches = 0;
  unsigned boundary_misses = 0;
};

RunResult accuracy_run(Env& e, unsigned run, bool again) {
  Bench& b = e.b();
  if (again) {
    b.model.reset();
    e.reset_checker();
  }
  bringup(e);
  // Stream 0 alone, so the noise is that of the model's pooled windows
  Params one = b.params;
  one.streams = 1;
  SignalSource src(one, kFirstSeed + run, 2.0);
  src.set_sample_rate(kAccFs);
  src.set_converter_levels(true);
  const SignalSpec g = accuracy_signal();
  src.add(g);
  b.source = &src;

  // Configure, enable and take the first instants
  e.ticks(kTickPhase, kTickPeriod);
  const std::array<uint32_t, 32> sh = shadow_words();
  for (int k = 0; k < 32; ++k) b.wr(kRegShadow0 + 4 * k, sh[k]);
  expect(e.command(kCmdConfigure, 0) == kRespOkay, "CONFIGURE write refused");
  e.stream_enable(0);
  e.feed(8);
  e.quiesce();

  // Start at block 0 with the true code phase and Doppler
  const uint64_t n0 = b.model.stream_start(0);
  const double pos = src.code_chips(0, double(n0));
  const uint32_t start_phase = uint32_t(int64_t(std::lround(src.carrier_cycles(0, double(n0)) * kTwo32)));
  const LfsrProgram lp = gps_ca_program(1);
  b.wr(kRegShadow0 + 4 * 12, uint32_t(int32_t(std::lround(kAccDoppler / kAccFs * kTwo32))));
  b.wr(kRegShadow0 + 4 * 13, start_phase);
  b.wr(kRegShadow0 + 4 * 14, uint32_t(std::lround(g.chips_per_sample * kTwo32)));
  b.wr(kRegShadow0 + 4 * 15, uint32_t((pos - std::floor(pos)) * kTwo32));
  b.wr(kRegShadow0 + 4 * 16, uint32_t(std::floor(pos)));
  b.wr(kRegShadow0 + 4 * 17, 0);
  b.wr(kRegShadow0 + 4 * 18, 0);
  const uint32_t state = lfsr_advance(lp.a_init, lp.a_taps, 10, 1022) |
                         (lfsr_advance(lp.b_init, lp.b_taps, 10, 1022) << 16);
  b.wr(kRegShadow0 + 4 * 19, state);
  b.wr(kRegShadow0 + 4 * 20, state);
  expect(e.command(kCmdStart, 0, true) == kRespOkay, "START write refused");

  // Model dumps, taken exactly as the model's accuracy run takes them
  Series dumps;
  b.model.on_event = [&](const Event& ev) {
    if (ev.kind != kEvDump || ev.partial || ev.channel != 0) return;
    const double n = double(n0 + ev.sidx);
    const double nco = double(ev.carr_cycles) + double(ev.carr_phase) / kTwo32;
    const double truth = src.carrier_cycles(0, n) - src.carrier_cycles(0, double(n0));
    double error = (nco - double(start_phase) / kTwo32) - truth;
    error -= std::round(error);
    dumps.phase.push_back(error);
    const double code_nco = double(ev.epoch_cnt) * 1023.0 + ev.chip_idx + double(ev.code_frac) / kTwo32;
    dumps.code.push_back(code_nco - src.code_chips(0, n));
  };

  // Readback every fourth block over the measured updates and every 64th
  // block before them, each checked word for word against the model
  RunResult result;
  Series rtl, model;
  const uint64_t end = 8 + 4092ull * kPeriods;
  const uint64_t last = n0 + (end - n0) / kReadbackEvery * kReadbackEvery;
  const uint64_t dense = last - (kUpdates + 8) * kReadbackEvery;
  uint64_t next = n0 + kReadbackEvery;
  while (next <= last) {
    e.feed(next - b.model.index());
    e.quiesce();
    const auto got = e.readback(0);
    const auto exp = b.model.readback(0);
    for (int k = 0; k < 16; ++k) {
      if (got[k] == exp[k]) continue;
      if (result.readback_mismatches++ < 12) {
        std::printf("readback at input index %llu word %d expected %s seen %s\n", (unsigned long long)next, k,
                    hex(exp[k]).c_str(), hex(got[k]).c_str());
      }
    }
    const uint64_t block = got[8] | (uint64_t(got[9]) << 32);
    if (n0 + block * kBlock != next && result.boundary_misses++ < 4) {
      std::printf("readback at input index %llu shows next block %llu\n", (unsigned long long)next,
                  (unsigned long long)block);
    }
    add_readback(rtl, got, src, n0, double(start_phase) / kTwo32);
    add_readback(model, exp, src, n0, double(start_phase) / kTwo32);
    if (++result.readbacks % 64 == 0) {
      std::printf("run %u: %u readbacks, input index %llu, core cycle %llu\n", run, result.readbacks,
                  (unsigned long long)next, (unsigned long long)b.cycle);
      std::fflush(stdout);
    }
    if (next >= dense) {
      next += kReadbackEvery;
    } else {
      next = std::min(dense, next + kSparseEvery);
    }
  }
  e.feed(end - b.model.index());

  result.rtl = window(rtl);
  result.model_readback = window(model);
  result.model_dump = window(dumps);
  std::printf("run %u: %zu dumps, %u readbacks, %u readback word mismatches\n", run, dumps.phase.size(),
              result.readbacks, result.readback_mismatches);
  auto show = [&](const char* what, const Window& w) {
    const Figure p = pool({w}, false), c = pool({w}, true);
    std::printf("run %u: %s PLL mean %+.3f deg, RMS about it %.3f deg, DLL mean %+.4f chip, RMS about it %.4f chip\n",
                run, what, p.bias * 360.0, p.jitter * 360.0, c.bias, c.jitter);
  };
  show("RTL readbacks  ", result.rtl);
  show("model readbacks", result.model_readback);
  show("model dumps    ", result.model_dump);
  std::fflush(stdout);

  e.finish();
  b.model.on_event = nullptr;
  b.source = nullptr;
  expect(dumps.phase.size() >= kPeriods - 2, "run " + std::to_string(run) + " has only " +
                                                  std::to_string(dumps.phase.size()) + " dumps");
  expect(e.meas_seen >= 10 && e.marker_seen >= 10 && e.symbol_seen >= 70,
         "run " + std::to_string(run) + " wrote too few records to compare");
  return result;
}

// =============================================================================
// Test
// =============================================================================
// The RTL half of the accuracy target: the same seeds as the first windows
// of the pooled model run, checked word for word against the model. The
// target itself is decided on the pooled model run, because two windows
// leave the DLL figure a standard error of about 30%.
void t_accuracy(Env& e) {
  const double pll_ref = pll_jitter_deg(kPllBandwidth, kAccCn0, kIntegration);
  const double dll_ref = dll_jitter_chips(kDllBandwidth, kAccCn0, kIntegration, kSpacing);
  // +acc_runs=N runs N seeds and +acc_first=K starts at the seed of run K
  unsigned runs = kRuns, first = 0;
  const std::string arg = Verilated::commandArgsPlusMatch("acc_runs=");
  if (!arg.empty()) runs = std::max(1, std::atoi(arg.c_str() + std::strlen("+acc_runs=")));
  const std::string from = Verilated::commandArgsPlusMatch("acc_first=");
  if (!from.empty()) first = unsigned(std::max(0, std::atoi(from.c_str() + std::strlen("+acc_first="))));

  std::vector<Window> rtl, model_dump;
  unsigned mismatches = 0, misses = 0, short_runs = 0;
  for (unsigned r = first; r < first + runs; ++r) {
    const RunResult res = accuracy_run(e, r, r > first);
    rtl.push_back(res.rtl);
    model_dump.push_back(res.model_dump);
    mismatches += res.readback_mismatches;
    misses += res.boundary_misses;
    if (res.rtl.updates < kUpdates) ++short_runs;
    const bool same = res.rtl.phase_sum == res.model_readback.phase_sum &&
                      res.rtl.phase_sq == res.model_readback.phase_sq &&
                      res.rtl.code_sum == res.model_readback.code_sum && res.rtl.code_sq == res.model_readback.code_sq;
    if (!same) ++mismatches;
  }

  std::printf("%u windows of %zu updates, seeds %llu to %llu, expressions PLL %.3f deg, DLL %.4f chip\n", runs,
              kUpdates, (unsigned long long)(kFirstSeed + first), (unsigned long long)(kFirstSeed + first + runs - 1),
              pll_ref, dll_ref);
  auto show = [&](const char* what, const std::vector<Window>& ws) {
    const Figure p = pool(ws, false), c = pool(ws, true);
    std::printf("%s PLL bias %+.3f deg, jitter %.3f deg (%.0f%%, SE %.0f%%), DLL bias %+.4f chip, jitter %.4f chip "
                "(%.0f%%, SE %.0f%%)\n",
                what, p.bias * 360.0, p.jitter * 360.0, 100.0 * p.jitter * 360.0 / pll_ref,
                p.jitter > 0.0 ? 100.0 * p.jitter_se / p.jitter : 0.0, c.bias, c.jitter, 100.0 * c.jitter / dll_ref,
                c.jitter > 0.0 ? 100.0 * c.jitter_se / c.jitter : 0.0);
  };
  show("RTL readbacks:", rtl);
  show("model dumps:  ", model_dump);
  std::fflush(stdout);

  expect(mismatches == 0, std::to_string(mismatches) + " readback words or figures differ from the model");
  expect(misses == 0, std::to_string(misses) + " readbacks away from the expected block boundary");
  expect(short_runs == 0, std::to_string(short_runs) + " runs with fewer than 500 readbacks");
}

struct Register {
  Register() { extra_tests()["accuracy"] = {t_accuracy, 200000000}; }
} register_accuracy_tests;

}  // namespace
}  // namespace dgn
