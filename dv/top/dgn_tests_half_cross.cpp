// =============================================================================
// dgn_tests_half_cross.cpp : half-cycle step beside a block boundary
// =============================================================================
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "dgn_testlib.h"

namespace dgn {
namespace {

// =============================================================================
// Half-cycle step whose next dump crosses a block boundary
// =============================================================================
// A C/A pilot at about 1.51 samples per chip on raw samples without
// decimation, started at block 0 half a cycle off. Stage 1 holds the carrier
// there, and the fourteenth dump after START (the partial one included)
// takes the step at stream sample t in block 20.
constexpr unsigned kBlock          = 1024;
constexpr unsigned kNc             = 1545;
constexpr unsigned kStepDump       = 14;
constexpr unsigned kStepBlock      = 20;
constexpr double   kSignalLsb      = 1.3;
constexpr double   kNoiseLsb       = 2.0;
constexpr double   kHeldCycles     = 0.4;   // least offset from the signal before the step
constexpr double   kAfterDegrees   = 20.0;  // greatest offset from the signal after it
constexpr unsigned kBlocksBefore   = 4;
constexpr unsigned kBlocksAfter    = 12;

// The bound after the step: at about 55 dB-Hz (a dB less on 2-bit samples)
// the thermal jitter of the 10 Hz loop is about a third of a degree, so 20
// degrees leaves room for the loop's static offset and for the update with
// e_p = 0, and is far from the 90 or 180 degrees of a step rate held a block
// too short or too long.

struct CrossCase {
  const char* name;
  double      period;        // stream samples per code period
  double      doppler_hz;
  double      epoch_offset;  // samples from the signal's epoch to sample t
  uint64_t    t;             // stepping dump
  uint64_t    next;          // dump after it
};

// t + NC = 22,528 is the first sample of block 22, and the period of 1,545.5
// samples puts the next dump at 22,529, which belongs to block 22.
const CrossCase kLate = {"late", 1545.5, 420.0, 0.25, 20983, 22529};

// A period of 1,544.52 samples also rounds to NC = 1,545. The epoch at
// 20,984 - 0.76 puts the next one at 22,528 - 0.24, so that dump is at 22,528
// and belongs to block 21, while t + NC = 22,529 would belong to block 22.
const CrossCase kEarly = {"early", 1544.52, -350.0, 0.76, 20984, 22528};

double wrap_cycles(double x) { return x - std::floor(x + 0.5); }

struct BlockRead {
  double   error;        // signal minus carrier NCO, cycles
  int32_t  rate_offset;  // carrier rate less the START rate
  uint64_t last_epoch;   // first sample of the current code period
  uint32_t epochs;
};

void run_cross(Env& e, const CrossCase& c) {
  Bench& b = e.b();
  bringup(e);
  b.feed_model = false;
  const double fs = c.period * 1000.0;
  SignalSource src(b.params, 3607, kNoiseLsb);
  src.set_sample_rate(fs);
  b.source = &src;
  e.stream_enable(0);
  e.feed(64);
  const uint64_t n0 = b.rd(s_reg(0, kSStartLo)) | (uint64_t(b.rd(s_reg(0, kSStartHi)) & 0xffff) << 32);
  auto instant = [&](double sample) { return double(n0) + sample; };

  // Signal with its epoch a fraction of a sample before t
  SignalSpec s;
  s.stream = 0;
  s.primary[0] = gps_ca_code(7);
  s.cn0_dbhz = 10.0 * std::log10(kSignalLsb * kSignalLsb * fs / (2.0 * kNoiseLsb * kNoiseLsb));
  s.chips_per_sample = 1023.0 / c.period * (1.0 + c.doppler_hz / 1575.42e6);
  s.doppler = c.doppler_hz / fs;
  s.carr_phase = 0.37;
  const double at_epoch = s.chips_per_sample * instant(double(c.t) - c.epoch_offset);
  s.code_phase = 1023.0 * (std::floor(at_epoch / 1023.0) + 2.0) - at_epoch;
  src.add(s);

  // Epochs of the signal between samples: the fourteenth one after sample 0
  // falls just before t and the next just before the placed next dump
  auto epoch_sample = [&](uint64_t k) {
    const double chips = 1023.0 * (std::ceil(src.code_chips(0, instant(0.0)) / 1023.0) + double(k - 1));
    const double n = (chips - s.code_phase) / s.chips_per_sample;
    return uint64_t(std::ceil(n - double(n0)));
  };
  expect(epoch_sample(kStepDump) == c.t, "the signal's epoch " + std::to_string(kStepDump) + " after START is at " +
                                             std::to_string(epoch_sample(kStepDump)) + ", not at " +
                                             std::to_string(c.t));
  expect(epoch_sample(kStepDump + 1) == c.next, "the signal's next epoch is at " +
                                                    std::to_string(epoch_sample(kStepDump + 1)));

  // START at block 0 with the true code and carrier rates
  ChanSetup st;
  st.ch = 0;
  st.stream = 0;
  st.L = 1023;
  st.lfsr[0] = st.lfsr[1] = gps_ca_program(7);
  st.sec_len[0] = st.sec_len[1] = 1;
  st.sec_base[0] = st.sec_base[1] = 16000;
  st.carr_rate = hz_to_rate(c.doppler_hz, fs);
  st.code_rate = uint32_t(std::lround(s.chips_per_sample * 4294967296.0));
  st.at_block = true;
  st.start_block = 0;
  const double pos = std::fmod(src.code_chips(0, instant(0.0)), 1023.0);
  st.chip = unsigned(std::floor(pos));
  st.code_frac = uint32_t(uint64_t(std::floor((pos - st.chip) * 4294967296.0)));
  const double ph = src.carrier_cycles(0, instant(0.0)) + 0.5;
  st.carr_phase = uint32_t(uint64_t(std::floor((ph - std::floor(ph)) * 4294967296.0)));

  // Pilot, NO_SYNC, LOCK_USE = 0, no FLL, one update in stage 0, ten in stage 1
  st.loop_lock = gps_loop(kNc, true, 1, 10, 0, 0);
  st.loop_lock[1] = 0;
  st.loop_lock[3] = (st.loop_lock[3] & ~16u) | 4u;
  e.configure(st);
  e.start(st);

  // One readback a block, kept by the block it stands at
  const uint64_t first = kStepBlock - kBlocksBefore + 2;
  const uint64_t last = kStepBlock + 2 + kBlocksAfter;
  std::map<uint64_t, BlockRead> reads;
  for (uint64_t blk = 0; blk <= last; ++blk) {
    e.feed(n0 + (blk + 1) * kBlock - b.pb_taken);
    b.run(1500);
    if (blk + 4 < first) continue;
    const auto rb = e.readback(0);
    const uint64_t at = rb[8] | (uint64_t(rb[9] & 0x3f) << 32);
    const double nco = double(rb[1]) + double(rb[0]) / 4294967296.0;
    const uint64_t position = (uint64_t(rb[5] & 0x3fff) << 32) | rb[3];
    BlockRead r;
    r.error = wrap_cycles(src.carrier_cycles(0, instant(double(at * kBlock))) - nco);
    r.rate_offset = int32_t(rb[2] - st.carr_rate);
    r.last_epoch = at * kBlock - position / rb[4];
    r.epochs = rb[7];
    reads[at] = r;
  }

  std::vector<std::string> problems;
  for (const auto& kv : reads) {
    std::printf("block %3llu: %+7.1f degrees, rate %+9d, period from %llu, epoch count %u\n",
                (unsigned long long)kv.first, 360.0 * kv.second.error, kv.second.rate_offset,
                (unsigned long long)kv.second.last_epoch, kv.second.epochs);
  }
  auto read_at = [&](uint64_t block) -> const BlockRead* {
    auto it = reads.find(block);
    if (it == reads.end()) {
      problems.push_back("no readback at block " + std::to_string(block));
      return nullptr;
    }
    return &it->second;
  };

  // The stepping dump and the next one where they were placed
  const uint64_t step_at = kStepBlock + 1;
  const uint64_t next_read = (c.next + kBlock - 1) / kBlock;
  if (const BlockRead* r = read_at(step_at)) {
    if (r->last_epoch != c.t) {
      problems.push_back("the code period before block " + std::to_string(step_at) + " began at " +
                         std::to_string(r->last_epoch) + ", not at the placed dump " + std::to_string(c.t));
    }
  }
  if (const BlockRead* r = read_at(next_read)) {
    if (r->last_epoch != c.next) {
      problems.push_back("the code period before block " + std::to_string(next_read) + " began at " +
                         std::to_string(r->last_epoch) + ", not at the placed next dump " + std::to_string(c.next));
    }
  }

  // Half a cycle off up to the block after the stepping dump's block, on
  // the signal from the block after that
  double held = 0.0, worst = 0.0;
  for (uint64_t blk = first; blk <= step_at; ++blk) {
    const BlockRead* r = read_at(blk);
    if (!r) continue;
    held = r->error;
    if (std::fabs(r->error) < kHeldCycles) {
      problems.push_back("carrier " + std::to_string(360.0 * r->error) + " degrees from the signal at block " +
                         std::to_string(blk) + ", before the step");
    }
  }
  for (uint64_t blk = step_at + 1; blk <= last; ++blk) {
    const BlockRead* r = read_at(blk);
    if (!r) continue;
    if (std::fabs(r->error) > std::fabs(worst)) worst = r->error;
    if (std::fabs(360.0 * r->error) > kAfterDegrees) {
      problems.push_back("carrier " + std::to_string(360.0 * r->error) + " degrees from the signal at block " +
                         std::to_string(blk) + ", after the step");
    }
  }
  std::printf("%s: step at %llu, next dump at %llu, %.3f cycles off before the step, at most %.3f cycles after it\n",
              c.name, (unsigned long long)c.t, (unsigned long long)c.next, held, worst);
  for (const std::string& p : problems) std::printf("PROBLEM %s\n", p.c_str());
  expect(problems.empty(), std::to_string(problems.size()) + " readbacks against the Half-cycle step section");
}

void t_half_cross_late(Env& e) { run_cross(e, kLate); }
void t_half_cross_early(Env& e) { run_cross(e, kEarly); }

struct Register {
  Register() {
    extra_tests()["half_cross_late"] = {t_half_cross_late, 1000000};
    extra_tests()["half_cross_early"] = {t_half_cross_early, 1000000};
  }
} register_half_cross_tests;

}  // namespace
}  // namespace dgn
