// =============================================================================
// dgn_tests_tick_join.cpp : tick assignment and record sync state
// =============================================================================
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "dgn_testlib.h"

namespace dgn {
namespace {

constexpr uint32_t kPeriod = 524288;

// -----------------------------------------------------------------------------
// Checks of the records read back from ring 0
// -----------------------------------------------------------------------------
struct Tally {
  unsigned failed = 0;
  void check(bool ok, const std::string& what) {
    if (ok) return;
    std::printf("CHECK FAILED %s\n", what.c_str());
    ++failed;
  }
};

const Record* find_meas(const std::vector<Record>& recs, int ch, uint16_t num) {
  for (const Record& r : recs) {
    if (r.type() == kRecMeas && r.channel() == ch && uint16_t(r.w[0] >> 48) == num) return &r;
  }
  return nullptr;
}

const Record* find_marker(const std::vector<Record>& recs, uint16_t num) {
  for (const Record& r : recs) {
    if (r.type() == kRecMarker && uint16_t(r.w[0] >> 48) == num) return &r;
  }
  return nullptr;
}

void print_records(const std::vector<Record>& recs) {
  for (const Record& r : recs) {
    if (r.type() == kRecMeas) {
      std::printf("record ch %d tick %u input index %llu stream index %llu sec %u flags %02x\n", r.channel(),
                  unsigned(r.w[0] >> 48), (unsigned long long)(r.w[1] & kSidxMask),
                  (unsigned long long)(r.w[7] & kSidxMask), unsigned(r.w[5] & 0x3ff),
                  unsigned((r.w[0] >> 24) & 0x7f));
    } else if (r.type() == kRecMarker) {
      std::printf("marker tick %u input index %llu written %u missing %llx excluded %llx\n", unsigned(r.w[0] >> 48),
                  (unsigned long long)(r.w[1] & kSidxMask), unsigned((r.w[0] >> 32) & 0xffff),
                  (unsigned long long)r.w[2], (unsigned long long)r.w[4]);
    }
  }
}

void expect_latch(Tally& t, const std::vector<Record>& recs, int ch, uint16_t num, uint64_t tick, uint64_t sidx) {
  const std::string what = "ch " + std::to_string(ch) + " tick " + std::to_string(num);
  const Record* r = find_meas(recs, ch, num);
  t.check(r != nullptr, what + ": no measurement record");
  if (!r) return;
  t.check((r->w[1] & kSidxMask) == tick,
          what + ": record names input index " + std::to_string(r->w[1] & kSidxMask) + ", expected " +
              std::to_string(tick));
  t.check((r->w[7] & kSidxMask) == sidx,
          what + ": record names stream index " + std::to_string(r->w[7] & kSidxMask) + ", expected " +
              std::to_string(sidx));
}

void expect_no_latch(Tally& t, const std::vector<Record>& recs, int ch, uint16_t num) {
  t.check(find_meas(recs, ch, num) == nullptr,
          "ch " + std::to_string(ch) + " wrote a record of tick " + std::to_string(num) + " outside its set");
}

// A marker present after the feed was written once its set had latched,
// because no later tick arrived in the meantime
void expect_marker(Tally& t, const std::vector<Record>& recs, uint16_t num, uint64_t tick, unsigned written,
                   uint64_t missing = 0, uint64_t excluded = 0) {
  const std::string what = "marker of tick " + std::to_string(num);
  const Record* r = find_marker(recs, num);
  t.check(r != nullptr, what + ": not written after its set latched");
  if (!r) return;
  t.check((r->w[1] & kSidxMask) == tick,
          what + ": names input index " + std::to_string(r->w[1] & kSidxMask) + ", expected " + std::to_string(tick));
  const unsigned got = unsigned((r->w[0] >> 32) & 0xffff);
  t.check(got == written, what + ": counts " + std::to_string(got) + " records, expected " + std::to_string(written));
  t.check(r->w[2] == missing && r->w[3] == 0,
          what + ": missing mask " + hex(r->w[2]) + ", expected " + hex(missing));
  t.check(r->w[4] == excluded && r->w[5] == 0,
          what + ": excluded mask " + hex(r->w[4]) + ", expected " + hex(excluded));
}

void expect_next_tick(Tally& t, Env& e, int ch, uint64_t sidx, uint16_t num) {
  const auto w = e.readback(ch);
  const uint64_t got = w[12] | (uint64_t(w[13]) << 32);
  t.check(got == sidx && w[14] == num,
          "ch " + std::to_string(ch) + " reads next tick " + std::to_string(got) + " number " + std::to_string(w[14]) +
              ", expected " + std::to_string(sidx) + " number " + std::to_string(num));
}

// Records against the model and every expectation met
void conclude(Env& e, Tally& t) {
  e.quiesce();
  e.drain();
  print_records(ring_records(e, 0));
  const unsigned before = t.failed;
  try {
    e.finish();
  } catch (const TestFailure& f) {
    t.check(false, f.what);
  }
  expect(t.failed == 0, std::to_string(t.failed) + " checks failed" +
                            (t.failed > before ? ", including the comparison with the model" : ""));
}

Sat tick_sat(int ch, int prn, double doppler_hz, double code_chips) {
  return gps_sat(ch, 0, prn, doppler_hz, code_chips, 45.0);
}

// =============================================================================
// Channel started at a block after the next tick
// =============================================================================
// Channel 1 starts at W + 8, so the sample of tick 0 lies before its first
// block. It is left out of tick 0, and tick 0's marker follows the record of
// channel 0 alone.
void t_tick_start_block(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 611, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat early = tick_sat(0, 5, 900.0, 120.0);
  Sat late = tick_sat(1, 12, -1300.0, 640.0);
  src.add(early.sig);
  src.add(late.sig);

  const uint64_t t0 = 3064;
  e.ticks(t0, kPeriod);
  e.stream_enable(0);
  e.feed(600);
  e.quiesce();
  const uint64_t w = b.model.stream_wblock(0);
  expect(b.model.stream_start(0) == 0 && w == 0, "stream 0 did not start at input index 0");
  align(early.setup, src, 0, 0, 0.05);
  late.setup.at_block = true;
  late.setup.start_block = uint32_t(w + 8);
  align(late.setup, src, 1, (w + 8) * 1024, 0.05);
  start_sat(e, early);
  start_sat(e, late);

  e.feed(24640 - b.pb_taken);
  e.quiesce();
  e.drain();
  Tally t;
  const auto recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0);
  expect_no_latch(t, recs, 1, 0);
  expect_marker(t, recs, 0, t0, 1);
  expect_next_tick(t, e, 0, t0 + kPeriod, 1);
  expect_next_tick(t, e, 1, t0 + kPeriod, 1);
  conclude(e, t);
}

// =============================================================================
// START between the stream's enable and its start index
// =============================================================================
// Playback stops at input index 2,273, so the stream starts at n0 = 2,280
// after START has taken effect. Tick 0 at 7,272 is stream sample 4,992.
void t_tick_start_before_n0(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 613, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = tick_sat(0, 7, 1400.0, 310.0);
  src.add(s.sig);

  const uint64_t t0 = 7272;
  e.ticks(t0, kPeriod);
  e.feed(2273);
  e.quiesce();
  e.stream_enable(0);
  const uint64_t n0 = b.model.stream_start(0);
  expect(n0 == 2280, "stream 0 starts at " + std::to_string(n0) + ", 2,280 expected of the stimulus");
  align(s.setup, src, 0, n0, 0.05);
  start_sat(e, s);
  e.quiesce();
  expect(b.pb_taken == 2273, "instants taken while START took effect");
  Tally t;
  expect_next_tick(t, e, 0, kSidxMask, 0);

  e.feed(4000 - b.pb_taken);
  e.quiesce();
  expect_next_tick(t, e, 0, t0 - n0, 0);
  e.feed(10600 - b.pb_taken);
  e.quiesce();
  e.drain();
  const auto recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0 - n0);
  expect_marker(t, recs, 0, t0, 1);
  expect_next_tick(t, e, 0, t0 + kPeriod - n0, 1);
  conclude(e, t);
}

// =============================================================================
// Ticks enabled again under an active channel
// =============================================================================
// The channel's next tick of the first sequence (12,064) has not arrived when
// ticks are disabled. The new tick 0 at 4,064 must be latched at its own
// sample.
void t_tick_reenable(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 617, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = tick_sat(0, 9, -600.0, 75.0);
  src.add(s.sig);

  e.ticks(12064, kPeriod);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  align(s.setup, src, 0, b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, s);
  e.feed(1000);
  e.quiesce();
  Tally t;
  expect_next_tick(t, e, 0, 12064, 0);

  const uint64_t t0 = 4064;
  b.wr(kRegTbCtrl, 0);
  e.ticks(t0, kPeriod);
  e.feed(17200 - b.pb_taken);
  e.quiesce();
  e.drain();
  const auto recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0);
  expect_marker(t, recs, 0, t0, 1);
  expect_next_tick(t, e, 0, t0 + kPeriod, 1);
  conclude(e, t);
}

// Tick 0 of the first sequence arrives at 3,040 while the block that holds
// it is incomplete, and ticks are disabled before the channel latches it. The
// enable marks it at once with the channel missing, and the channel latches
// tick 0 of the new sequence.
void t_tick_enable_waiting(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 641, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = tick_sat(0, 30, 1700.0, 45.0);
  src.add(s.sig);

  const uint64_t old_tick = 3040;
  e.ticks(old_tick, kPeriod);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  align(s.setup, src, 0, b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, s);
  e.feed(3048 - b.pb_taken);
  e.quiesce();
  expect(b.model.stream_wblock(0) == 2, "stimulus: block 2, which holds the first tick 0, must be incomplete");
  b.wr(kRegTbCtrl, 0);
  e.drain();
  Tally t;
  t.check(e.marker_seen == 0, "marker written while tick 0 waited for the channel");

  const uint64_t t0 = 4064;
  e.ticks(t0, kPeriod);
  e.quiesce();
  e.drain();
  auto recs = ring_records(e, 0);
  expect_no_latch(t, recs, 0, 0);
  expect_marker(t, recs, 0, old_tick, 0, 1);
  e.feed(7200 - b.pb_taken);
  e.quiesce();
  e.drain();
  recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0);
  t.check(e.marker_seen == 2, std::to_string(e.marker_seen) + " markers, expected those of both ticks 0");
  if (!recs.empty() && recs.back().type() == kRecMarker) {
    const Record& m = recs.back();
    t.check((m.w[1] & kSidxMask) == t0 && ((m.w[0] >> 32) & 0xffff) == 1 && m.w[2] == 0,
            "last marker is not that of the new tick 0 with the channel's record");
  } else {
    t.check(false, "no marker after the record of the new tick 0");
  }
  expect_next_tick(t, e, 0, t0 + kPeriod, 1);
  conclude(e, t);
}

// Channel 0 starts while ticks are disabled and channel 1 after they are
// enabled. Both latch tick 0 at 4,064.
void t_tick_enable_late(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 619, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat owed = tick_sat(0, 14, 300.0, 500.0);
  Sat later = tick_sat(1, 18, -2100.0, 880.0);
  src.add(owed.sig);
  src.add(later.sig);

  e.stream_enable(0);
  e.feed(1500);
  e.quiesce();
  align(owed.setup, src, 0, b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, owed);
  e.feed(500);
  e.quiesce();
  const auto w = e.readback(0);
  expect(w[12] == 0xffffffffu && w[13] == 0xffffu && w[14] == 0,
         "channel 0 started with ticks disabled reads next tick " + hex(w[13]) + " " + hex(w[12]) + " number " +
             hex(w[14]) + ", expected all ones and zero");

  const uint64_t t0 = 4064;
  e.ticks(t0, kPeriod);
  align(later.setup, src, 1, b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, later);
  e.quiesce();
  Tally t;
  expect_next_tick(t, e, 0, t0, 0);
  e.feed(10064 - b.pb_taken);
  e.quiesce();
  e.drain();
  const auto recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0);
  expect_latch(t, recs, 1, 0, t0, t0);
  expect_marker(t, recs, 0, t0, 2);
  expect_next_tick(t, e, 0, t0 + kPeriod, 1);
  expect_next_tick(t, e, 1, t0 + kPeriod, 1);
  conclude(e, t);
}

// =============================================================================
// TICK_PERIOD written while ticks are enabled
// =============================================================================
// The period of the enable, 524,288, holds for the time base and the lanes.
// TICK_PERIOD is written once before tick 0 and once after its arrival,
// while the block that holds it is still incomplete.
void t_tick_period_write(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 623, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = tick_sat(0, 22, 700.0, 260.0);
  src.add(s.sig);

  const uint64_t t0 = 2064;
  e.ticks(t0, kPeriod);
  e.stream_enable(0);
  e.feed(1024);
  e.quiesce();
  align(s.setup, src, 0, b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, s);
  b.wr(kRegTickPeriod, kPeriod + 8192);
  e.feed(t0 + 40 - b.pb_taken);
  e.quiesce();
  expect(b.model.stream_wblock(0) == 2, "stimulus: block 2, which holds tick 0, must be incomplete at the write");
  b.wr(kRegTickPeriod, kPeriod + 16384);

  e.feed(t0 + kPeriod + 2600 - b.pb_taken, Bench::PbMode::kFull, 4ull * kPeriod);
  e.quiesce();
  e.drain();
  Tally t;
  const auto recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0);
  expect_latch(t, recs, 0, 1, t0 + kPeriod, t0 + kPeriod);
  expect_marker(t, recs, 0, t0, 1);
  expect_marker(t, recs, 1, t0 + kPeriod, 1);
  expect_next_tick(t, e, 0, t0 + 2 * kPeriod, 2);
  conclude(e, t);
}

// =============================================================================
// Stream disabled and enabled again under an active channel
// =============================================================================
// Blocks 0 to 2 of the first run are complete when the stream stops at 4,000.
// The second run starts at 6,776, and the channel goes on at block 3 of it,
// so tick 0 at 20,064 is its stream sample 13,288.
void t_tick_stream_restart(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 637, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = tick_sat(0, 27, -400.0, 910.0);
  src.add(s.sig);

  const uint64_t t0 = 20064;
  e.ticks(t0, kPeriod);
  e.stream_enable(0);
  e.feed(600);
  e.quiesce();
  align(s.setup, src, 0, 0, 0.05);
  start_sat(e, s);
  e.feed(4000 - b.pb_taken);
  e.quiesce();
  Tally t;
  expect_next_tick(t, e, 0, t0, 0);
  e.stream_disable(0);
  e.feed(6770 - b.pb_taken);
  e.quiesce();
  expect_next_tick(t, e, 0, t0, 0);
  e.stream_enable(0);
  const uint64_t n0 = b.model.stream_start(0);
  expect(n0 == 6776, "stream 0 starts again at " + std::to_string(n0) + ", 6,776 expected of the stimulus");
  e.feed(7800 - b.pb_taken);
  e.quiesce();
  expect_next_tick(t, e, 0, t0 - n0, 0);

  e.feed(t0 + 8000 - b.pb_taken);
  e.quiesce();
  e.drain();
  const auto recs = ring_records(e, 0);
  expect_latch(t, recs, 0, 0, t0, t0 - n0);
  expect_marker(t, recs, 0, t0, 1);
  expect_next_tick(t, e, 0, t0 + kPeriod - n0, 1);
  conclude(e, t);
}

// =============================================================================
// Secondary sync declared in the block of a tick
// =============================================================================
// Two pilots with 260-chip memory codes at a quarter chip per sample (1,040
// samples a period) and 20-chip secondary codes start in block 2 with their
// secondary indices wrong. The 32nd full dump fills the sign window and
// declares sync: channel 0 at sample 35,968 (block 35) and channel 1 at
// 35,568 (block 34). Tick 0 at 36,352 follows both, so its records carry
// sec_sync and must hold the signal's secondary index.
constexpr unsigned kSyncL = 260, kSyncS = 20, kSyncPeriod = 4 * kSyncL;

Sat sync_pilot(int ch, unsigned chip, unsigned skew, uint64_t seed) {
  Sat s;
  SignalSpec& g = s.sig;
  g.primary[0] = random_code(kSyncL, seed);
  g.secondary[0] = random_code(kSyncS, seed + 1);
  g.cn0_dbhz = 55.0;
  g.chips_per_sample = 0.25;
  // Period 3 of the signal begins at chip `chip` of block 2
  g.code_phase = 3.0 * kSyncL + chip - 0.25 * 2048;
  g.carr_phase = 0.3;
  ChanSetup& c = s.setup;
  c.ch = ch;
  c.L = kSyncL;
  c.M = 1;
  c.memory[0] = c.memory[1] = true;
  c.mem_base[0] = c.mem_base[1] = 4000 + 16 * ch;
  c.sec_base[0] = c.sec_base[1] = 4100 + 4 * ch;
  c.sec_len[0] = kSyncS;
  c.sec_len[1] = 1;
  c.code_rate = kCodeRate4;
  c.chip = chip;
  c.code_frac = 0;
  c.sec0 = (3 + skew) % kSyncS;
  // The table's phase k stands for (k + 1/2) * 45 degrees
  c.carr_phase = uint32_t(uint64_t((0.3 - 1.0 / 16) * 4294967296.0));
  // Loops held still, so the dumps stay on the sample the test plans
  std::array<uint32_t, 11>& w = c.loop_lock;
  w = gps_loop(kSyncPeriod, true, 255, 255, 2, 0);
  w[0] = w[1] = w[2] = 0;
  w[3] = 4u | 8u | (1u << 8) | (4u << 16);                 // PILOT, NO_SYNC
  w[6] = kSyncL | (255u << 16) | (255u << 24);
  return s;
}

void t_tick_sec_sync(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 631, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat x = sync_pilot(0, 100, 7, 6310);
  Sat z = sync_pilot(1, 200, 11, 6320);
  Sat* sats[2] = {&x, &z};
  for (Sat* s : sats) {
    src.add(s->sig);
    e.load_bits(s->setup.mem_base[0], s->sig.primary[0]);
    e.load_bits(s->setup.sec_base[0], s->sig.secondary[0]);
  }

  // Declarations as the model makes them
  uint64_t declared[2] = {0, 0};
  b.model.on_lock = [&](const Event& ev, const LockState& ls) {
    if (ev.kind == kEvDump && ev.channel < 2 && ls.sec_sync && !declared[ev.channel]) {
      declared[ev.channel] = ev.sidx;
    }
  };

  const uint64_t tick = 36352;
  e.ticks(tick, kPeriod);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  expect(b.model.stream_wblock(0) == 2, "stream 0 not at block 2 at START");
  for (Sat* s : sats) start_sat(e, *s);
  e.feed(tick + 1600 - b.pb_taken);
  e.quiesce();

  std::printf("secondary sync declared at samples %llu and %llu\n", (unsigned long long)declared[0],
              (unsigned long long)declared[1]);
  const uint64_t block = tick / 1024;
  expect(declared[0] / 1024 == block && declared[0] % 1024 >= 40 && declared[0] % 1024 <= 600 && declared[0] < tick,
         "stimulus: channel 0 did not declare sync early in the block of tick 0");
  expect(declared[1] / 1024 == block - 1, "stimulus: channel 1 did not declare sync in the block before tick 0");

  e.drain();
  Tally t;
  const auto recs = ring_records(e, 0);
  for (int k = 0; k < 2; ++k) {
    expect_latch(t, recs, k, 0, tick, tick);
    const Record* r = find_meas(recs, k, 0);
    if (!r) continue;
    const uint64_t period = uint64_t(std::floor(src.code_chips(k, double(tick)) / kSyncL));
    const unsigned got = unsigned(r->w[5] & 0x3ff);
    t.check((r->w[0] >> 27) & 1, "ch " + std::to_string(k) + " record of tick 0 without sec_sync");
    t.check(got == period % kSyncS, "ch " + std::to_string(k) + " record with sec_sync holds secondary index " +
                                        std::to_string(got) + ", the signal's is " + std::to_string(period % kSyncS));
  }
  expect_marker(t, recs, 0, tick, 2);
  conclude(e, t);
}

struct Register {
  Register() {
    extra_tests()["tick_start_block"] = {t_tick_start_block, 1000000};
    extra_tests()["tick_start_before_n0"] = {t_tick_start_before_n0, 1000000};
    extra_tests()["tick_reenable"] = {t_tick_reenable, 1000000};
    extra_tests()["tick_enable_waiting"] = {t_tick_enable_waiting, 1000000};
    extra_tests()["tick_enable_late"] = {t_tick_enable_late, 1000000};
    extra_tests()["tick_period_write"] = {t_tick_period_write, 3000000};
    extra_tests()["tick_stream_restart"] = {t_tick_stream_restart, 1000000};
    extra_tests()["tick_sec_sync"] = {t_tick_sec_sync, 1000000};
  }
} register_tick_join_tests;

}  // namespace
}  // namespace dgn
