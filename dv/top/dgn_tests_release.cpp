// =============================================================================
// dgn_tests_release.cpp : tick latches at STOP, START rate refusals, event queue
// =============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "dgn_testlib.h"

namespace dgn {
namespace {

// Record checker started afresh where tick numbers restart, keeping the
// consumer indices of the rings
void restart_checker(Env& e) {
  const uint32_t keep[2] = {e.ci[0], e.ci[1]};
  e.reset_checker();
  e.ci[0] = keep[0];
  e.ci[1] = keep[1];
}

// =============================================================================
// STOP while a tick latch is in flight
// =============================================================================
struct StopCase {
  unsigned tick_sample;   // tick's sample within its block, a multiple of 8
  int      instants;      // STOP after this many instants past the block's end (negative: before)
  unsigned clocks;        // and this many idle clocks after them
  bool     restart;       // START again right after the STOP
};

// Lock fields of a measurement record: flags, C/N0 and the phase-lock indicator
constexpr uint64_t kMeasLockW0 = (uint64_t(0x5f) << 24) | (uint64_t(0xffff) << 32);
constexpr uint64_t kMeasLockW5 = uint64_t(0xffff) << 48;

void t_tick_stop_flight(Env& e) {
  Bench& b = e.b();
  if (b.params.channels < 6 || b.params.streams < 2) throw SkipTest{"the test needs six channels and two streams"};
  bringup(e);
  SignalSource src(b.params, 4711, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;

  // Channel 1 runs on stream 1, whose blocks end about 512 instants after
  // those of stream 0, so channels 0 and 2 have latched each tick before
  // channel 1's latch is pushed
  std::vector<Sat> sats = {gps_sat(0, 0, 5, 900.0, 120.0, 45.0), gps_sat(1, 1, 12, -1300.0, 610.0, 45.0),
                           gps_sat(2, 0, 24, 300.0, 870.0, 45.0)};
  for (Sat& s : sats) src.add(s.sig);
  const int victim = 1;
  e.stream_enable(0);
  e.feed(512);
  e.stream_enable(1);
  e.feed(2048);
  e.quiesce();
  for (Sat& s : sats) e.configure(s.setup);

  // Channels 3 to 5 start at channel 1's tick block, after the tick has
  // arrived, with 64-chip codes and eight dumps a block. Their dumps fill the
  // event queue and the loop processor ahead of channel 1's latch, and they
  // are not in the tick's set.
  std::vector<ChanSetup> load;
  for (int k = 0; k < 3; ++k) {
    ChanSetup c;
    c.ch = 3 + k;
    c.stream = 1;
    c.L = 64;
    c.lfsr[0] = c.lfsr[1] = gps_ca_program(7 + k);
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.sec_len[0] = c.sec_len[1] = 1;
    c.code_rate = 0x80000000u;
    c.code_frac = uint32_t(k) << 28;
    c.chip = 20 * unsigned(k);
    c.loop_lock = gps_loop(1024, true, 1, 1, 0, 1);
    c.loop_lock[0] = c.loop_lock[1] = c.loop_lock[2] = 0;
    c.at_block = true;
    e.configure(c);
    load.push_back(c);
  }

  // A block is dispatched a few clocks after its last instant, and a STOP
  // that reaches the command engine before the dispatch applies at once,
  // which the model cannot time. The STOPs past the block's end therefore
  // start 48 clocks after its last instant.
  std::vector<StopCase> cases;
  for (unsigned pos : {1016u, 504u, 0u}) {
    cases.push_back({pos, -int(1024 - pos) - 16, 0, false});
    if (pos > 0) cases.push_back({pos, -4, 0, false});
    for (unsigned d : {48u, 96u, 160u, 224u, 288u, 352u, 448u, 640u}) cases.push_back({pos, 0, d, false});
    if (pos > 0) {
      for (unsigned d : {64u, 80u, 112u, 128u}) cases.push_back({pos, 0, d, false});
    }
  }
  for (unsigned d : {48u, 160u, 288u}) cases.push_back({1016u, 0, d, true});

  std::vector<std::string> problems;
  unsigned owed_latches = 0, missing_named = 0;
  auto start = [&](int k) {
    const unsigned s = unsigned(sats[k].setup.stream);
    align(sats[k].setup, src, k, b.model.stream_start(s) + b.model.stream_wblock(s) * 1024, 0.02);
    e.start(sats[k].setup);
  };
  const uint64_t n1 = b.model.stream_start(1);
  std::printf("stream 1 starts %llu instants after stream 0\n",
              (unsigned long long)(n1 - b.model.stream_start(0)));
  for (const StopCase& c : cases) {
    // Tick 0 afresh, two blocks of stream 1 ahead of its write block
    b.wr(kRegTbCtrl, 0);
    restart_checker(e);
    const uint64_t block = b.model.stream_wblock(1) + 2;
    const uint64_t tick = n1 + block * 1024 + c.tick_sample;
    e.ticks(tick, 524288);
    for (int k = 0; k < 3; ++k) start(k);
    auto start_load = [&] {
      e.feed(tick + 1 - b.pb_taken);
      for (ChanSetup& l : load) {
        l.start_block = uint32_t(block);
        e.start(l);
      }
    };

    // Up to the STOP, then past the tick's block
    const uint64_t stop_at = uint64_t(int64_t(n1 + (block + 1) * 1024) + c.instants);
    const bool in_set = stop_at > tick;
    const std::string name = "tick at sample " + std::to_string(c.tick_sample) + ", STOP " +
                             std::to_string(c.instants) + " instants and " + std::to_string(c.clocks) +
                             " clocks past the block" + (c.restart ? ", START again" : "");
    if (stop_at > tick + 1) start_load();
    e.feed(stop_at - b.pb_taken);
    b.run(c.clocks);
    e.stop(victim);
    Record owed;
    bool compare_owed = false;
    if (c.restart) {
      start(victim);
      // The old session's latch can reach the lock unit after the new START
      // and then carries zero lock fields, so its record is compared here
      auto& q = b.model.meas[victim];
      if (!q.empty() && (q.front().w[1] & kSidxMask) == tick) {
        owed = q.front();
        q.pop_front();
        compare_owed = true;
        e.prefix_channels.insert(victim);
      }
    }
    if (stop_at <= tick + 1) start_load();
    e.feed(2048);
    e.quiesce();

    // The stopped channel's context shows whether the tick's block was
    // processed before the STOP, that is its next block and next tick
    bool pushed = c.restart;
    if (!c.restart) {
      e.check_readback(victim);
      pushed = e.readback(victim)[14] == 1;
    }
    for (int k = 0; k < 6; ++k) {
      if (b.model.channel_active(k)) e.stop(k);
    }
    e.quiesce();
    e.drain();
    e.prefix_channels.erase(victim);

    // A record the model owes for this tick and the ring never held is
    // reported here, so that later cases are compared from a clean queue
    for (int k = 0; k < 6; ++k) {
      auto& q = b.model.meas[k];
      while (!q.empty() && (q.front().w[1] & kSidxMask) == tick) {
        ++e.mismatches;
        std::printf("MISMATCH %s: channel %d never wrote the model's measurement record %s\n", name.c_str(), k,
                    q.front().str().c_str());
        q.pop_front();
      }
    }

    // Every channel of the set is written or named in the marker
    unsigned markers = 0;
    uint64_t missing = 0, excluded = 0, written = 0;
    std::vector<bool> latched(6, false);
    for (const Record& r : ring_records(e, 0)) {
      if ((r.w[1] & kSidxMask) != tick) continue;
      if (r.type() == kRecMeas && r.channel() < 6) latched[r.channel()] = true;
      if (compare_owed && r.type() == kRecMeas && r.channel() == victim) {
        Record zero = owed;
        zero.w[0] &= ~kMeasLockW0;
        zero.w[5] &= ~kMeasLockW5;
        if (r.w != owed.w && r.w != zero.w) {
          problems.push_back(name + ": restarted channel's record against the model:" + Env::diff(owed, r));
        }
        compare_owed = false;
      }
      if (r.type() == kRecMarker) {
        ++markers;
        written = (r.w[0] >> 32) & 0xffff;
        missing = r.w[2];
        excluded = r.w[4];
      }
    }
    unsigned count = 0;
    std::string flags;
    for (int k = 0; k < 6; ++k) {
      count += latched[k] ? 1 : 0;
      flags += latched[k] ? '1' : '0';
    }
    std::printf("%-78s records %s, marker counts %llu, missing %s\n", name.c_str(), flags.c_str(),
                (unsigned long long)written, hex(missing).c_str());
    if (markers != 1) problems.push_back(name + ": " + std::to_string(markers) + " markers of the tick");
    for (int k = 0; k < 3; ++k) {
      if (k == victim && !in_set) continue;
      const bool named = (missing >> k) & 1;
      if (latched[k] == named) {
        problems.push_back(name + ": channel " + std::to_string(k) +
                           (latched[k] ? " written and" : " neither written nor") + " named missing, missing mask " +
                           hex(missing));
      }
    }
    if (pushed && (!latched[victim] || ((missing >> victim) & 1))) {
      problems.push_back(name + ": channel 1 had pushed its latch (next tick number 1) but the marker " +
                         (latched[victim] ? "names it missing" : "went out without its record"));
    }
    if (excluded != 0) problems.push_back(name + ": excluded mask " + hex(excluded) + " with the stream enabled");
    if (written != count) {
      problems.push_back(name + ": marker counts " + std::to_string(written) + " records, " + std::to_string(count) +
                         " written");
    }
    if (compare_owed) problems.push_back(name + ": the model's record of the restarted channel was never written");
    if (in_set && !latched[victim]) ++missing_named;
    if (in_set && latched[victim]) ++owed_latches;
  }
  std::printf("%zu cases: channel 1 written in %u, named missing in %u\n", cases.size(), owed_latches, missing_named);
  for (const std::string& p : problems) std::printf("PROBLEM %s\n", p.c_str());
  e.finish();
  expect(owed_latches > 0 && missing_named > 0,
         "the cases never both latched and missed the tick, so the stimulus failed");
  expect(problems.empty(), std::to_string(problems.size()) + " markers or records against the tick set");
}

// =============================================================================
// START against the code memory bound
// =============================================================================
struct RateCase {
  const char* what;
  bool        pair, memory0, memory1;
  unsigned    length;
  uint32_t    rate;
  bool        accepted;
};

// Largest code rate that START accepts, from the bound in the START section
uint32_t memory_rate_limit(unsigned memories, unsigned length) {
  const uint64_t words = length % 64 == 0 ? length / 64 : length / 64 + 2;
  uint64_t most = (uint64_t(30) * length << 22) / (memories * words);
  most = std::min<uint64_t>(most, (uint64_t(31) << 27) - 1);
  return uint32_t(most);
}

void t_start_code_rate(Env& e) {
  Bench& b = e.b();
  if (b.params.channels < 10) throw SkipTest{"the test needs ten channels"};
  bringup(e);
  SignalSource src(b.params, 977, 2.0);
  b.source = &src;
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();

  const uint32_t pair1023 = memory_rate_limit(2, 1023), pair64 = memory_rate_limit(2, 64);
  const uint32_t one1023 = memory_rate_limit(1, 1023);
  std::printf("largest rates: pair of 1,023 chips %s (%.4f chip per sample), pair of 64 %s (%.4f), one code %s\n",
              hex(pair1023).c_str(), pair1023 / 4294967296.0, hex(pair64).c_str(), pair64 / 4294967296.0,
              hex(one1023).c_str());
  auto thousandths = [](uint32_t rate) { return unsigned(uint64_t(rate) * 1000 >> 32); };
  expect(thousandths(pair1023) == 881 && thousandths(pair64) == 937 && one1023 == (31u << 27) - 1,
         "the bound's arithmetic differs from the examples of the START section");

  // One channel a case, so that a wrong decision does not carry over
  const std::vector<RateCase> cases = {
      {"memory pair, L = 1,023, one above the bound", true, true, true, 1023, pair1023 + 1, false},
      {"memory pair, L = 1,023, at the bound", true, true, true, 1023, pair1023, true},
      {"memory pair, L = 64, one above the bound", true, true, true, 64, pair64 + 1, false},
      {"memory pair, L = 64, at the bound", true, true, true, 64, pair64, true},
      {"single memory code, 31/32 chip per sample", false, true, false, 1023, 31u << 27, false},
      {"single memory code, just below 31/32", false, true, false, 1023, one1023, true},
      {"pair with one memory code, 31/32", true, true, false, 1023, 31u << 27, false},
      {"pair with one memory code, just below 31/32", true, true, false, 1023, one1023, true},
      {"single LFSR code with a memory component 1", false, false, true, 1023, 0xFFFFFFF0u, true},
      {"single LFSR code, no memory code", false, false, false, 1023, 0xFFFFFFF0u, true},
  };
  unsigned bad = 0;
  for (size_t k = 0; k < cases.size(); ++k) {
    const RateCase& rc = cases[k];
    ChanSetup c;
    c.ch = int(k);
    c.pair = rc.pair;
    c.L = rc.length;
    c.memory[0] = rc.memory0;
    c.memory[1] = rc.memory1;
    c.lfsr[0] = gps_ca_program(10 + int(k));
    c.lfsr[1] = gps_ca_program(20 + int(k));
    c.mem_base[0] = 4000 + 64 * uint32_t(k);
    c.mem_base[1] = 4032 + 64 * uint32_t(k);
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.sec_len[0] = c.sec_len[1] = 1;
    c.loop_lock = gps_loop(1024, true, 1, 1, 0, 1);
    c.loop_lock[0] = c.loop_lock[1] = c.loop_lock[2] = 0;
    c.chip = 3 * unsigned(k);
    c.code_rate = rc.rate;
    for (int m = 0; m < 2; ++m) {
      if (c.memory[m]) e.load_bits(c.mem_base[m], random_code(rc.length, 300 + 10 * k + m));
    }
    e.configure(c);
    e.quiesce();

    const uint32_t before = b.rd(kRegChStatus0 + 4 * uint32_t(k));
    b.wr(kRegStatus, 4);
    b.wr(kRegIrqStatus, 1u << kIrqCmdError);
    e.start(c);
    e.quiesce();
    const uint32_t after = b.rd(kRegChStatus0 + 4 * uint32_t(k));
    const bool refused = (b.rd(kRegStatus) & 4) != 0;
    const bool irq = (b.rd(kRegIrqStatus) & (1u << kIrqCmdError)) != 0;
    bool ok = refused == !rc.accepted && irq == !rc.accepted;
    if (rc.accepted) {
      ok = ok && (after & 7) == 3 && ((after >> 8) & 0xff) == (((before >> 8) + 1) & 0xff);
    } else {
      ok = ok && after == before && (after & 3) == 2;
    }
    std::printf("%-50s rate %s: CH_STATUS %s to %s, CMD_REFUSED %d%s\n", rc.what, hex(rc.rate).c_str(),
                hex(before).c_str(), hex(after).c_str(), refused, ok ? "" : "  WRONG");
    if (!ok) ++bad;
  }

  // The accepted channels run against the model, then a code rate above the
  // bound from NCO_WRITE is taken without a check
  e.feed(6144);
  e.quiesce();
  for (size_t k = 0; k < cases.size(); ++k) e.check_readback(int(k));
  b.wr(kRegStatus, 4);
  e.nco_write(1, 0, pair1023 + (1u << 24), 0);
  e.feed(4096);
  e.quiesce();
  const bool nco_refused = (b.rd(kRegStatus) & 4) != 0;
  for (size_t k = 0; k < cases.size(); ++k) e.check_readback(int(k));
  for (size_t k = 0; k < cases.size(); ++k) {
    if (b.model.channel_active(int(k))) e.stop(int(k));
  }
  e.finish();
  expect(!nco_refused, "NCO_WRITE above the code memory bound was refused");
  expect(bad == 0, std::to_string(bad) + " of " + std::to_string(cases.size()) +
                       " START commands decided against the code memory bound");
}

// =============================================================================
// Event queue while pilot channels search their secondary codes
// =============================================================================
// Channels 0 to 6 are pilot/data pairs of 512 chips at half a chip per
// sample on noise, with a 1,000-chip secondary code to search. Their epochs
// coincide, so all seven fill a window of 32 signs in the same block every
// 32 blocks and hold seven dumps, whose searches of about 1,040 clocks each
// run one after another. None declares sync, so the held dumps and the data
// dumps behind them recur while channels 7 to 14 track GPS signals. The held
// and deferred queues never fill, so the events of channels 7 to 14 must
// pass and those channels keep up with the stream.
void t_evq_search(Env& e) {
  Bench& b = e.b();
  constexpr int kSearching = 7, kTracking = 8;
  if (b.params.channels < kSearching + kTracking) throw SkipTest{"the test needs 15 channels"};
  bringup(e);
  SignalSource src(b.params, 2024, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  std::vector<Sat> sats;
  for (int k = 0; k < kTracking; ++k) {
    Sat s = gps_sat(kSearching + k, 0, 1 + 3 * k, -2000.0 + 550.0 * k, 5.0 + 37.0 * k, 45.0);
    src.add(s.sig);
    sats.push_back(s);
  }
  e.load_bits(5000, random_code(1000, 611));
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t n0 = b.model.stream_start(0), w = b.model.stream_wblock(0);
  e.ticks(n0 + (w + 40) * 1024 + 8, 524288);
  for (int k = 0; k < kTracking; ++k) {
    align(sats[k].setup, src, k, n0 + w * 1024, 0.02);
    start_sat(e, sats[k]);
  }
  for (int k = 0; k < kSearching; ++k) {
    ChanSetup c;
    c.ch = k;
    c.pair = true;
    c.L = 512;
    c.lfsr[0] = gps_ca_program(20 + k);
    c.lfsr[1] = gps_ca_program(10 + k);
    c.sec_base[0] = 5000;
    c.sec_len[0] = 1000;
    c.sec_base[1] = 16000;
    c.sec_len[1] = 1;
    c.code_rate = 0x80000000u;
    c.at_block = true;
    c.start_block = uint32_t(w);
    c.loop_lock = gps_loop(1024, false, 1, 1, 2, 0);
    c.loop_lock[0] = c.loop_lock[1] = c.loop_lock[2] = 0;
    c.loop_lock[3] |= 4u;
    e.configure(c);
    e.start(c);
  }

  // Four rounds of searches or more, with the lag of a searching and a tracking
  // channel behind the write block read every four blocks
  const uint64_t searches_before = b.model.lock_model()->searches;
  int64_t worst_lag[2] = {0, 0};
  for (int k = 0; k < 36; ++k) {
    e.feed(4096);
    const int64_t wnow = int64_t(b.model.stream_wblock(0));
    for (int g = 0; g < 2; ++g) {
      const auto rb = e.readback(g == 0 ? 1 : kSearching + 1);
      const int64_t lag = wnow - int64_t(rb[8] | (uint64_t(rb[9]) << 32));
      worst_lag[g] = std::max(worst_lag[g], lag);
    }
    if (k % 4 == 3) e.drain();
  }
  e.quiesce();
  for (int ch = 0; ch < kSearching + kTracking; ++ch) e.check_readback(ch);
  const uint64_t searches = b.model.lock_model()->searches - searches_before;
  uint32_t overrun = 0;
  for (int k = 0; k < 4; ++k) overrun |= b.rd(kRegOverrun0 + 4 * uint32_t(k));
  std::printf("%llu windows searched, OVERRUN0 %s, largest lag behind the write block %lld blocks (searching) and "
              "%lld (tracking)\n", (unsigned long long)searches, hex(overrun).c_str(), (long long)worst_lag[0],
              (long long)worst_lag[1]);
  e.finish();
  expect(overrun == 0, "a channel overran while secondary-code searches ran");

  // A tracking channel waits only for its own loop result, once in four
  // blocks, behind at most the nine pilot dumps that a block brings to the
  // loop processor (128 clocks each at most). With one block in flight and
  // one for the readback's boundary that is under four blocks. Events held
  // behind the seven searches, about 7,300 clocks, would add seven.
  expect(worst_lag[1] <= 4, "tracking channel " + std::to_string(kSearching + 1) + " fell " +
                                std::to_string(worst_lag[1]) + " blocks behind the write block during the searches");
  expect(searches >= 3 * kSearching, "fewer than three windows searched a channel, so the stimulus failed");
}

struct Register {
  Register() {
    extra_tests()["tick_stop_flight"] = {t_tick_stop_flight, 4000000};
    extra_tests()["start_code_rate"] = {t_start_code_rate, 2000000};
    extra_tests()["evq_search"] = {t_evq_search, 3000000};
  }
} register_release_tests;

}  // namespace
}  // namespace dgn
