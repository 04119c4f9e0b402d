// =============================================================================
// dgn_tests_sync_once.cpp : secondary sync correction around an NCO write
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "dgn_testlib.h"

namespace dgn {
namespace {

constexpr uint32_t kTickPeriod = 524288;
constexpr uint64_t kStartBlock = 2;
constexpr uint64_t kSyncBlock  = 42;    // block of both declaring dumps
constexpr uint64_t kFirstStep  = 38;    // blocks read back one by one from here
constexpr uint64_t kLastStep   = 86;    // to here

// Ticks enabled again for each, so records come closer than TICK_PERIOD. The
// first lies in the block after the declarations.
constexpr uint64_t kTickAt[]   = {44400, 52000, 64000, 76000, 86000};
constexpr unsigned kTicks      = sizeof(kTickAt) / sizeof(kTickAt[0]);

// =============================================================================
// Pilots
// =============================================================================
// Memory codes at exact binary code rates, so the replica with its loops held
// still stays on the signal and every dump falls on a sample fixed by the
// code phase. The first dump after START is partial, and the 32nd full dump
// fills the sign window and declares sync. It closes period 35, because the
// replica starts in period 3.
struct PilotSpec {
  int      ch;
  unsigned L;
  unsigned S;
  unsigned skew;        // wrong secondary chips at START
  uint32_t code_rate;   // chips per sample, unsigned Q0.32
  double   doppler_hz;
  uint64_t seed;
};

constexpr PilotSpec kPilots[2] = {
    {0, 800, 25, 7, 0xA0000000u, 1200.0, 3610},    // 1.6 samples a chip, 1,280 a period
    {1, 966, 38, 11, 0xC0000000u, -2300.0, 3620},  // 1.333 samples a chip, 1,288 a period
};

double chips_per_sample(const PilotSpec& p) { return double(p.code_rate) / 4294967296.0; }
unsigned period_samples(const PilotSpec& p) { return unsigned(std::lround(p.L / chips_per_sample(p))); }

// Input index of the declaring dump's period end for a start chip
double declare_sample(const PilotSpec& p, unsigned chip) {
  return double(kStartBlock * 1024) + (33.0 * p.L - chip) / chips_per_sample(p);
}

Sat sync_pilot(const PilotSpec& p, unsigned chip) {
  Sat s;
  SignalSpec& g = s.sig;
  const double cps = chips_per_sample(p);
  const uint32_t carr_rate = hz_to_rate(p.doppler_hz);
  g.primary[0] = random_code(p.L, p.seed);
  g.secondary[0] = random_code(p.S, p.seed + 1);
  g.cn0_dbhz = 55.0;
  g.chips_per_sample = cps;
  g.code_phase = 3.0 * p.L + chip - cps * double(kStartBlock * 1024);
  g.doppler = double(int32_t(carr_rate)) / 4294967296.0;
  g.carr_phase = 0.3;

  ChanSetup& c = s.setup;
  c.ch = p.ch;
  c.L = p.L;
  c.M = 1;
  c.memory[0] = c.memory[1] = true;
  c.mem_base[0] = c.mem_base[1] = 5000 + 32 * p.ch;
  c.sec_base[0] = c.sec_base[1] = 5100 + 4 * p.ch;
  c.sec_len[0] = p.S;
  c.sec_len[1] = 1;
  c.carr_rate = carr_rate;
  c.code_rate = p.code_rate;
  c.chip = chip;
  c.code_frac = 0;
  c.sec0 = (3 + p.skew) % p.S;
  // The table's phase k stands for (k + 1/2) * 45 degrees
  const double start_phase = g.carr_phase + g.doppler * double(kStartBlock * 1024) - 1.0 / 16;
  c.carr_phase = uint32_t(uint64_t(std::floor((start_phase - std::floor(start_phase)) * 4294967296.0)));

  // Loops held still, sync search on, stage 1 waits for it
  const unsigned nc = period_samples(p);
  std::array<uint32_t, 11>& w = c.loop_lock;
  w = gps_loop(nc, false, 255, 255, 2, 0);
  w[0] = w[1] = w[2] = 0;
  w[3] = 4u | (1u << 8) | (4u << 16);            // PILOT, TRACK_ACC 1
  w[6] = (nc / 4) | (255u << 16) | (255u << 24);  // TC at 4.092 Msps
  return s;
}

// =============================================================================
// Run
// =============================================================================
enum class Case { kGap, kNoGap, kLost };

struct BlockSeen {
  uint64_t block;      // next block of the readback
  unsigned offset;     // secondary index less the signal's, modulo S
  uint32_t epochs;
};

class SyncOnceRun {
 public:
  SyncOnceRun(Env& e, Case c) : e_(e), b_(e.b()), case_(c), src_(e.b().params, 3601, 2.0) {}

  void run();

 private:
  void check(bool ok, const std::string& what);
  void step_to(uint64_t block);
  void read_back(uint64_t block);
  void check_channel(int k);
  void check_records();
  uint64_t signal_period(int k, uint64_t input_index, unsigned chip, uint32_t frac, const std::string& where);

  Env& e_;
  Bench& b_;
  Case case_;
  SignalSource src_;
  Sat sats_[2];
  uint64_t n0_ = 0;
  std::vector<BlockSeen> seen_[2];
  unsigned next_tick_ = 0;
  unsigned failed_ = 0;
};

void SyncOnceRun::check(bool ok, const std::string& what) {
  if (ok) return;
  std::printf("CHECK FAILED %s\n", what.c_str());
  ++failed_;
}

// Period of the signal that holds the replica's chip at an input index
uint64_t SyncOnceRun::signal_period(int k, uint64_t input_index, unsigned chip, uint32_t frac,
                                    const std::string& where) {
  const double L = kPilots[k].L;
  const double replica = double(chip) + double(frac) / 4294967296.0;
  const double pos = src_.code_chips(k, double(input_index));
  const double period = std::floor((pos - replica) / L + 0.5);
  const double error = pos - period * L - replica;
  check(std::fabs(error) < 1.0, where + ": replica " + std::to_string(error) + " chips from the signal");
  return uint64_t(period);
}

void SyncOnceRun::read_back(uint64_t block) {
  for (int k = 0; k < 2; ++k) {
    const PilotSpec& p = kPilots[k];
    const auto w = e_.readback(k);
    const uint64_t next = w[8] | (uint64_t(w[9] & 0x3f) << 32);
    const std::string where = "ch " + std::to_string(k) + " at block " + std::to_string(block);
    check(next == block, where + ": readback names next block " + std::to_string(next));
    const uint64_t n = n0_ + block * 1024;
    const uint64_t period = signal_period(k, n, w[5] & 0x3fff, w[3], where);
    const unsigned sec = (w[5] >> 16) & 0x3ff;
    const unsigned truth = unsigned(period % p.S);
    check(sec < p.S, where + ": secondary index " + std::to_string(sec) + " beyond the code");
    check(((w[6] >> 16) & 0x1f) == 0, where + ": m0 " + std::to_string((w[6] >> 16) & 0x1f) + " with M = 1");
    seen_[k].push_back({block, (sec + p.S - truth) % p.S, w[7]});
  }
}

// Playback one block at a time, with both contexts read back at every
// boundary once the lanes are idle
void SyncOnceRun::step_to(uint64_t block) {
  while (b_.pb_taken < n0_ + block * 1024) {
    const uint64_t target = std::min(n0_ + block * 1024, (b_.pb_taken / 1024 + 1) * 1024);
    e_.feed(target - b_.pb_taken);
    e_.quiesce();
    const uint64_t done = (b_.pb_taken - n0_) / 1024;
    read_back(done);

    // Next tick once the block of the last one is processed
    if (next_tick_ < kTicks && (kTickAt[next_tick_ - 1] >> 10) < done) {
      b_.wr(kRegTbCtrl, 0);
      e_.ticks(kTickAt[next_tick_], kTickPeriod);
      ++next_tick_;
    }
  }
}

void SyncOnceRun::run() {
  bringup(e_);
  src_.set_sample_rate(kFs);
  b_.source = &src_;

  // Declaring dumps late in block 42, or early enough that block 43 holds
  // the next dump
  const bool early = case_ == Case::kNoGap;
  const unsigned chips[2][2] = {{237, 520}, {675, 933}};
  for (int k = 0; k < 2; ++k) {
    sats_[k] = sync_pilot(kPilots[k], chips[early][k]);
    src_.add(sats_[k].sig);
    e_.load_bits(sats_[k].setup.mem_base[0], sats_[k].sig.primary[0]);
    e_.load_bits(sats_[k].setup.sec_base[0], sats_[k].sig.secondary[0]);
  }
  for (int k = 0; k < 2; ++k) {
    const PilotSpec& p = kPilots[k];
    const double t = declare_sample(p, chips[early][k]);
    const uint64_t block = uint64_t(std::ceil(t) - 1) / 1024;
    const double next = t + period_samples(p);
    const uint64_t next_block = uint64_t(std::ceil(next) - 1) / 1024;
    std::printf("ch %d: L %u, S %u, %u samples a period, declaration due at %.1f (block %llu), next dump %.1f "
                "(block %llu)\n",
                k, p.L, p.S, period_samples(p), t, (unsigned long long)block, next, (unsigned long long)next_block);
    expect(block == kSyncBlock, "stimulus: declaration of ch " + std::to_string(k) + " outside block 42");
    expect(early ? next_block == kSyncBlock + 1 : next_block == kSyncBlock + 2,
           "stimulus: next dump of ch " + std::to_string(k) + " in block " + std::to_string(next_block));
  }

  e_.ticks(kTickAt[0], kTickPeriod);
  next_tick_ = 1;
  e_.stream_enable(0);
  e_.feed(kStartBlock * 1024);
  e_.quiesce();
  n0_ = read48(b_, s_reg(0, kSStartLo));
  expect(n0_ == 0, "stream 0 starts at input index " + std::to_string(n0_));
  for (Sat& s : sats_) start_sat(e_, s);
  e_.quiesce();
  read_back(kStartBlock);
  e_.feed(kFirstStep * 1024 - b_.pb_taken);
  e_.quiesce();
  read_back(kFirstStep);

  // NCO write with rates a few ppm from the signal's, after block 43 or,
  // for the lost correction, before its dispatch
  const uint64_t write_at = case_ == Case::kLost ? kSyncBlock + 1 : kSyncBlock + 2;
  step_to(write_at);
  b_.run(5000);
  for (int k = 0; k < 2; ++k) {
    const ChanSetup& c = sats_[k].setup;
    const uint32_t carr = uint32_t(int32_t(std::lround(double(int32_t(c.carr_rate)) * (1.0 + 3e-6))));
    const uint32_t code = uint32_t(std::llround(double(c.code_rate) * (1.0 - 0.4e-6)));
    e_.nco_write(k, carr, code, 0);
  }
  step_to(kLastStep);
  e_.drain();

  for (int k = 0; k < 2; ++k) check_channel(k);
  check_records();
  std::printf("model comparison, not part of the verdict: %u mismatches\n", e_.mismatches);
  expect(failed_ == 0, std::to_string(failed_) + " checks failed");
}

// Every context from START on against the signal. The offset is the
// channel's skew until the correction reaches the context and zero after it,
// and one change of offset is one applied correction.
void SyncOnceRun::check_channel(int k) {
  const PilotSpec& p = kPilots[k];
  const std::vector<BlockSeen>& seen = seen_[k];
  const std::string name = "ch " + std::to_string(k);
  const uint64_t fixed = case_ == Case::kLost ? kSyncBlock + 4 : kSyncBlock + 2;

  unsigned changes = 0;
  std::string trail;
  for (size_t j = 0; j < seen.size(); ++j) {
    if (j && seen[j].offset != seen[j - 1].offset) {
      ++changes;
      trail += " block " + std::to_string(seen[j].block) + ": " + std::to_string(seen[j - 1].offset) + " to " +
               std::to_string(seen[j].offset) + ";";
    }
  }
  std::printf("%s: %zu contexts read back, %u corrections applied,%s\n", name.c_str(), seen.size(), changes,
              trail.empty() ? " none" : trail.c_str());
  check(changes == 1, name + ": " + std::to_string(changes) + " corrections applied, expected exactly one");

  uint32_t epoch0 = 0, epoch_sync = 0, epoch_after = 0, epoch_gap = 0;
  unsigned wrong = 0, wrong_after = 0;
  for (const BlockSeen& s : seen) {
    if (s.block == kStartBlock) epoch0 = s.epochs;
    if (s.block == kSyncBlock) epoch_sync = s.epochs;
    if (s.block == kSyncBlock + 1) epoch_after = s.epochs;
    if (s.block == kSyncBlock + 2) epoch_gap = s.epochs;
    const unsigned want = s.block < fixed ? p.skew : 0;
    if (s.offset != want) {
      if (s.block >= fixed) ++wrong_after;
      if (++wrong > 4) {
        ++failed_;
        continue;
      }
      check(false, name + " context at block " + std::to_string(s.block) + ": secondary index off by " +
                       std::to_string(s.offset) + " from the signal, expected " + std::to_string(want));
    }
  }
  std::printf("%s: %u contexts from block %llu on hold a wrong secondary index, %u in all\n", name.c_str(),
              wrong_after, (unsigned long long)fixed, wrong);

  // Stimulus: the 33rd period end since START, the declaring dump, lies in
  // block 42, and block 43 holds a dump only in the case without a gap
  const std::string where = name + " stimulus: ";
  check(epoch_sync - epoch0 == 32 && epoch_after - epoch0 == 33,
        where + "periods ended by blocks 42 and 43 are " + std::to_string(epoch_sync - epoch0) + " and " +
            std::to_string(epoch_after - epoch0) + ", expected 32 and 33");
  check(epoch_gap - epoch_after == (case_ == Case::kNoGap ? 1u : 0u),
        where + std::to_string(epoch_gap - epoch_after) + " dumps in block 43");
  check(seen.back().block >= kSyncBlock + 2 + 30 * period_samples(p) / 1024,
        where + "fewer than 30 dumps read back after the NCO write");
}

// Measurement records of every tick, all after the declarations, against the
// signal's secondary index at the record's sample
void SyncOnceRun::check_records() {
  unsigned count[2] = {0, 0};
  for (const Record& r : ring_records(e_, 0)) {
    if (r.type() != kRecMeas) continue;
    const int k = r.channel();
    if (k > 1) continue;
    const PilotSpec& p = kPilots[k];
    const uint64_t tick = r.w[1] & kSidxMask;
    const std::string where = "ch " + std::to_string(k) + " record of the tick at " + std::to_string(tick);
    check(count[k] < kTicks && tick == kTickAt[count[k]] && (r.w[0] >> 48) == 0,
          where + ": not the next tick of the run or not tick 0");
    ++count[k];
    check((r.w[0] >> 27) & 1, where + " without sec_sync");
    const uint64_t period =
        signal_period(k, tick, unsigned((r.w[4] >> 32) & 0x3fff), uint32_t(r.w[4]), where);
    const unsigned sec = unsigned(r.w[5] & 0x3ff);
    const unsigned truth = unsigned(period % p.S);
    std::printf("%s: secondary index %u, the signal's %u\n", where.c_str(), sec, truth);
    check(sec == truth, where + ": secondary index " + std::to_string(sec) + ", the signal's is " +
                            std::to_string(truth));
    check(((r.w[5] >> 32) & 0x1f) == 0, where + ": m0 not zero with M = 1");
  }
  for (int k = 0; k < 2; ++k) {
    check(count[k] == kTicks, "ch " + std::to_string(k) + " wrote " + std::to_string(count[k]) +
                                  " measurement records, expected " + std::to_string(kTicks));
  }
}

void t_sync_once_gap(Env& e) { SyncOnceRun(e, Case::kGap).run(); }
void t_sync_once_nogap(Env& e) { SyncOnceRun(e, Case::kNoGap).run(); }
void t_sync_once_lost(Env& e) { SyncOnceRun(e, Case::kLost).run(); }

struct Register {
  Register() {
    extra_tests()["sync_once_gap"] = {t_sync_once_gap, 12000000};
    extra_tests()["sync_once_nogap"] = {t_sync_once_nogap, 12000000};
    extra_tests()["sync_once_lost"] = {t_sync_once_lost, 12000000};
  }
} register_sync_once_tests;

}  // namespace
}  // namespace dgn
