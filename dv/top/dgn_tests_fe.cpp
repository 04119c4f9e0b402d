// =============================================================================
// dgn_tests_fe.cpp : pulse blanking, bit histogram and 1PPS tests
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "dgn_testlib.h"

namespace dgn {

namespace {

// Lock flag of a channel's measurement records, by tick number
std::map<unsigned, bool> pll_by_tick(Env& e, int ch) {
  std::map<unsigned, bool> out;
  for (const Record& r : ring_records(e, 0)) {
    if (r.type() == kRecMeas && r.channel() == ch) out[unsigned(r.w[0] >> 48)] = (r.w[0] >> 24) & 1;
  }
  return out;
}

// =============================================================================
// Pulse blanking in playback: lock kept with blanking, lost without
// =============================================================================
void t_blank(Env& e) {
  Bench& b = e.b();
  if (b.params.streams < 2) throw SkipTest{"the comparison needs two streams, this build has one"};
  bringup(e);
  SignalSource src(b.params, 401, 1.0);
  src.set_sample_rate(kFs);
  b.source = &src;

  // One satellite on two streams, pulses a quarter of the time from 150 ms on
  Sat a = gps_sat(0, 0, 14, 900.0, 120.0, 45.0);
  Sat c = gps_sat(1, 1, 14, 900.0, 120.0, 45.0);
  src.add(a.sig);
  src.add(c.sig);
  PulseSpec pulse;
  pulse.period = 4000;
  pulse.width = 1000;
  pulse.amplitude = 20.0;
  pulse.random_sign = true;
  pulse.start = 614000;
  src.pulses(pulse);

  // Stream 0 blanks, stream 1 does not
  const unsigned thr = 8, pre = 4, post = 20;
  e.blanking(0, true, thr, pre, post);
  e.blanking(1, false, thr, pre, post);
  expect(b.rd(blank_reg(0, kBlankCtrl)) == (1u | (thr << 8)), "BLANK_CTRL of stream 0 reads back wrong");
  expect(b.rd(blank_reg(0, kBlankExt)) == (pre | (post << 16)), "BLANK_EXT of stream 0 reads back wrong");
  expect(b.rd(blank_reg(1, kBlankCtrl)) == (thr << 8), "BLANK_CTRL of stream 1 reads back wrong");

  // Blanked instants against the pulses, independent of the model's blanker
  uint64_t disagree = 0, blanked_seen = 0;
  b.model.on_datapath = [&](int s, uint64_t k, bool blanked) {
    if (s != 0) return;
    bool near = false;
    for (uint64_t j = k >= post ? k - post : 0; j <= k + pre && !near; ++j) near = src.in_pulse(j);
    disagree += near != blanked;
    blanked_seen += blanked;
  };

  e.stream_enable(0);
  e.stream_enable(1);
  e.feed(3000);
  e.quiesce();
  // Tick 0 before the pulses, ticks 1 and 2 in them
  e.ticks(580000, 524288);
  for (Sat* s : {&a, &c}) {
    const int st = s->setup.stream;
    align(s->setup, src, st, b.model.stream_start(st) + b.model.stream_wblock(st) * 1024, 0.05);
    s->setup.loop_lock = gps_loop(4092, true, 20, 10, 0, 1);
    start_sat(e, *s);
  }
  e.feed(1640000 - b.pb_taken, Bench::PbMode::kFull, 40000000);
  e.quiesce();
  const uint32_t count0 = b.rd(blank_reg(0, kBlankCount));
  const uint32_t count1 = b.rd(blank_reg(1, kBlankCount));
  std::printf("BLANK_COUNT %u and %u, model %u; %llu blanked instants seen, %llu disagree with the pulses\n", count0,
              count1, b.model.blank_count(0), (unsigned long long)blanked_seen, (unsigned long long)disagree);
  expect(count0 == b.model.blank_count(0), "BLANK_COUNT of stream 0 is " + std::to_string(count0) + ", model " +
                                               std::to_string(b.model.blank_count(0)));
  expect(count1 == 0, "BLANK_COUNT of stream 1 with blanking off is " + std::to_string(count1));
  expect(disagree == 0 && blanked_seen > 0, "the model's blanked set differs from the pulses widened by PRE and POST");
  e.finish();

  const auto with = pll_by_tick(e, 0), without = pll_by_tick(e, 1);
  expect(with.size() == 3 && without.size() == 3, "expected three measurement records per channel");
  expect(with.at(0) && without.at(0), "a channel was not in phase lock before the pulses");
  expect(with.at(1) && with.at(2), "the channel on the blanked stream lost phase lock in the pulses");
  expect(!without.at(1) || !without.at(2), "the pulse train did not break phase lock without blanking");
}

// =============================================================================
// Pulse blanking of single-instant pulses, one instant at a time
// =============================================================================
void t_blank_edge(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 451, 1.0);
  b.source = &src;
  PulseSpec pulse;
  pulse.period = 97;
  pulse.width = 1;
  pulse.amplitude = 20.0;
  pulse.random_sign = true;
  pulse.start = 50;
  src.pulses(pulse);

  // Only saturated I and Q reach THRESHOLD 14, so the detections are the pulses
  unsigned pre = 3, post = 5;
  e.blanking(0, true, 14, pre, post);
  e.stream_enable(0);
  const uint64_t n0 = b.model.stream_start(0);

  // Blanked instants that have reached the datapath, from the pulses alone
  uint32_t count = 0;
  uint64_t next = n0;
  auto expect_count = [&](const std::string& when) {
    const uint64_t taken = b.pb_taken;
    for (; next + 15 < taken; ++next) {
      bool near = false;
      for (uint64_t j = next >= post ? next - post : 0; j <= next + pre && !near; ++j) near = src.in_pulse(j);
      count += near;
    }
    b.run(20);
    const uint32_t got = b.rd(blank_reg(0, kBlankCount));
    expect(got == count && got == b.model.blank_count(0),
           "BLANK_COUNT " + when + " with " + std::to_string(taken) + " instants taken is " + std::to_string(got) +
               ", the pulses give " + std::to_string(count) + ", the model " +
               std::to_string(b.model.blank_count(0)));
  };

  // Step across two pulses one instant at a time, then change PRE and POST
  e.feed(1000);
  expect_count("after 1,000 instants");
  for (int k = 0; k < 2 * 97; ++k) {
    e.feed(1);
    expect_count("stepping");
  }
  pre = 15;
  post = 0;
  e.blanking(0, true, 14, pre, post);
  e.feed(15);
  expect_count("15 instants after PRE 15 and POST 0 were written");
  for (int k = 0; k < 97; ++k) {
    e.feed(1);
    expect_count("stepping with PRE 15");
  }
  e.feed(3000);
  expect_count("at the end");
  std::printf("BLANK_COUNT %u after %llu instants\n", count, (unsigned long long)b.pb_taken);
  e.stream_disable(0);
  e.finish();
}

// =============================================================================
// Pulse blanking on the RF port, with changes of its settings
// =============================================================================
void expect_count(Bench& b, const std::string& when) {
  const uint32_t got = b.rd(blank_reg(0, kBlankCount));
  expect(got == b.model.blank_count(0), "BLANK_COUNT " + when + " is " + std::to_string(got) + ", model " +
                                            std::to_string(b.model.blank_count(0)));
}

void t_blank_rf(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegCtrl, 0x2);
  SignalSource src(b.params, 411, 1.0);
  src.set_sample_rate(kFs);
  Sat a = gps_sat(0, 0, 19, -1300.0, 400.0, 46.0);
  src.add(a.sig);
  PulseSpec pulse;
  pulse.period = 2500;
  pulse.width = 180;
  pulse.amplitude = 20.0;
  pulse.random_sign = true;
  pulse.start = 3000;
  src.pulses(pulse);
  b.rf_source = &src;
  b.feed_model = false;

  // Strobes lost while the resets end are not instants
  size_t synced = rf_first_instants(b);

  e.blanking(0, true, 9, 15, 300);
  e.stream_enable(0);
  run_rf(b, 4 * 6000, synced);
  expect(b.rd(s_reg(0, kSStartLo)) == uint32_t(b.model.stream_start(0)),
         "S_START " + std::to_string(b.rd(s_reg(0, kSStartLo))) + " but the delay line gives " +
             std::to_string(b.model.stream_start(0)));
  expect_count(b, "after the first pulses");

  // A channel with one symbol per code period shows every blanked sample in its sums
  align(a.setup, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, 0.05);
  a.setup.loop_lock = gps_loop(4092, true, 10, 10, 0, 1);
  start_sat(e, a);
  run_rf(b, 4 * 40000, synced);
  expect_count(b, "with the channel running");

  // New settings while the stream runs: ENABLE stays, the rest changes
  e.blanking(0, false, 12, 0, 40);
  expect(b.rd(blank_reg(0, kBlankCtrl)) == (1u | (12u << 8)), "BLANK_CTRL.ENABLE changed while the stream runs");
  expect(b.rd(blank_reg(0, kBlankExt)) == (40u << 16), "BLANK_EXT reads back wrong");
  run_rf(b, 4 * 40000, synced);
  expect_count(b, "after the new settings");

  // Stop and start again: the count goes on across runs and not between them
  e.stop(0);
  e.stream_disable(0);
  run_rf(b, 4 * 5000, synced);
  const uint32_t stopped = b.rd(blank_reg(0, kBlankCount));
  expect(stopped == b.model.blank_count(0), "BLANK_COUNT counted while the stream was stopped");
  e.stream_enable(0);
  run_rf(b, 4 * 8000, synced);
  expect(b.rd(s_reg(0, kSStartLo)) == uint32_t(b.model.stream_start(0)), "S_START of the second run");
  const uint32_t total = b.rd(blank_reg(0, kBlankCount));
  std::printf("BLANK_COUNT %u (%u before the second run), model %u\n", total, stopped, b.model.blank_count(0));
  expect(total == b.model.blank_count(0) && total > stopped, "BLANK_COUNT of the second run");
  e.stream_disable(0);
  e.finish();
  expect(e.symbol_seen >= 15, "too few symbol records to show the blanked sums");
}

// =============================================================================
// Bit histograms, playback then RF
// =============================================================================
struct HistPlan {
  unsigned length;
  bool cyclic_exact;   // every window holds whole cycles of the code sequence
};

// Counts a window of the code sequence must hold, independent of the model
void check_cycle_counts(Bench& b, int s, const HistRead& h, unsigned length) {
  const unsigned codes = 1u << b.params.sample_bits;
  const unsigned half = codes / 2;
  for (unsigned w = 4; w < 12; ++w) {
    uint32_t exp = 0;
    for (unsigned k = 0; k < 2; ++k) {
      const unsigned m = 2 * ((w - 4) % 4) + k;
      if (m < half) exp |= uint32_t(length / half) << (16 * k);
    }
    expect(h.word[w] == exp, "stream " + std::to_string(s) + " word " + std::to_string(w) + " is " + hex(h.word[w]) +
                                 " but whole code cycles give " + hex(exp));
  }
  const uint32_t neg = (length / 2) | ((length / 2) << 16);
  expect(h.word[3] == neg, "stream " + std::to_string(s) + " HIST_NEG is " + hex(h.word[3]) + ", expected " + hex(neg));
}

// A window of one instant holds the code of the instant at HIST_START
void check_single_counts(Bench& b, int s, const HistRead& h) {
  const int codes = 1 << b.params.sample_bits, lo = -codes / 2;
  const uint64_t n = h.word[2];
  const int v[2] = {lo + int((n + 3 * uint64_t(s)) % codes), lo + int((5 * n + uint64_t(s)) % codes)};
  uint32_t exp[12] = {};
  for (int c = 0; c < 2; ++c) {
    if (v[c] < 0) exp[3] |= 1u << (16 * c);
    const unsigned m = unsigned(v[c] >= 0 ? v[c] : -1 - v[c]);
    exp[4 + 4 * c + m / 2] |= 1u << (16 * (m % 2));
  }
  for (unsigned w = 3; w < 12; ++w) {
    expect(h.word[w] == exp[w], "stream " + std::to_string(s) + " one-instant window at index " + std::to_string(n) +
                                    " word " + std::to_string(w) + " is " + hex(h.word[w]) + ", expected " +
                                    hex(exp[w]));
  }
}

void t_hist(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegIrqEnable, 1u << kIrqHist);
  const int streams = b.params.streams;
  const unsigned codes = 1u << b.params.sample_bits;

  // Register map edges
  uint32_t d = 0;
  for (int s = 0; s < 4; ++s) {
    const bool there = s < streams;
    for (uint32_t off : {0x00u, 0x04u, 0x08u, 0x0Cu, 0x10u, 0x2Cu}) {
      const int r = b.read(hist_reg(s, off), d);
      expect(there ? r == kRespOkay : r == kRespDecerr, "read of " + hex(hist_reg(s, off)) + " answered " +
                                                            std::to_string(r));
    }
    for (uint32_t off : {0x30u, 0x34u, 0x38u, 0x3Cu}) {
      expect(b.read(hist_reg(s, off), d) == kRespDecerr, "read of " + hex(hist_reg(s, off)) + " not DECERR");
    }
    expect(b.read(blank_reg(s, 0xC), d) == kRespDecerr, "read of " + hex(blank_reg(s, 0xC)) + " not DECERR");
    const int r = b.read(blank_reg(s, kBlankCount), d);
    expect(there ? r == kRespOkay : r == kRespDecerr, "read of BLANK_COUNT " + std::to_string(s) + " answered " +
                                                          std::to_string(r));
  }

  // Playback of every code in turn: whole cycles give exact counts
  SignalSource src(b.params, 421, 2.0);
  src.set_cycle(true);
  b.source = &src;
  const HistPlan plan[4] = {{100 * codes, true}, {250 * codes, true}, {0, false}, {65535, false}};
  for (int s = 0; s < streams; ++s) e.histogram(s, true, plan[s].length);
  for (int s = 0; s < streams; ++s) {
    expect(b.rd(hist_reg(s, kHistCtrl)) == (1u | (plan[s].length << 16)), "HIST_CTRL reads back wrong");
  }
  expect(b.rd(hist_reg(0, kHistStatus)) == 0, "HIST_STATUS not zero before the first window");
  // Every stream's first window and then some: 70,000 instants with the
  // 65,535-instant window of stream 3, fewer in a build without it
  unsigned longest = 0;
  for (int s = 0; s < streams; ++s) longest = std::max(longest, plan[s].length);
  e.feed(longest + 4465);
  b.run(50);

  // No window completes while no instant is taken, with the host idle or reading
  for (int s = 0; s < streams; ++s) {
    const uint32_t before = b.rd(hist_reg(s, kHistStatus));
    b.run(200);
    const uint32_t idle = b.rd(hist_reg(s, kHistStatus));
    for (unsigned w = 2; w < 12; ++w) b.rd(hist_reg(s, 4 * w));
    const uint32_t after = b.rd(hist_reg(s, kHistStatus));
    expect(before == idle && idle == after, "stream " + std::to_string(s) + " HIST_STATUS went from " + hex(before) +
                                                " to " + hex(idle) + " in 200 idle clocks and to " + hex(after) +
                                                " over reads of its counts, without instants (LENGTH " +
                                                std::to_string(plan[s].length) + ")");
  }
  expect(b.rd(kRegIrqStatus) & (1u << kIrqHist), "IRQ_HIST not set after completed windows");
  expect(b.top->o_irq, "o_irq low with IRQ_HIST pending and enabled");
  if (getenv("HISTDBG")) {
    for (int k = 0; k < 40; ++k) {
      const uint32_t st = b.rd(hist_reg(2, kHistStatus));
      std::printf("dbg cycle %llu status %s index %s taken %llu\n", (unsigned long long)b.cycle, hex(st).c_str(),
                  hex(b.rd(kRegIndexLo)).c_str(), (unsigned long long)b.pb_taken);
      if (k % 10 == 9) b.rd(hist_reg(2, kHistNeg));
    }
  }
  for (int s = 0; s < streams; ++s) {
    const HistRead h = e.hist_read(s);
    e.check_hist(s, h);
    if (plan[s].cyclic_exact) check_cycle_counts(b, s, h, plan[s].length);
    if (plan[s].length == 0) check_single_counts(b, s, h);
  }
  b.wr(kRegIrqStatus, 1u << kIrqHist);
  expect((b.rd(kRegIrqStatus) & (1u << kIrqHist)) == 0, "IRQ_HIST not cleared by writing 1");

  // The host reads while windows complete under it. A window of 320 instants
  // outlasts the twelve reads of the protocol at one instant per clock and
  // holds whole cycles of 4 or 16 codes.
  e.histogram(0, true, 320);
  e.feed(2000);
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = ~uint64_t(0);
  std::vector<std::pair<int, HistRead>> reads;
  unsigned retries = 0;
  // A window of one instant completes faster than the host can read it, so
  // the stream with LENGTH 0 is left out while instants flow. Ten reads a
  // stream.
  for (int k = 0; k < 10 * streams; ++k) {
    const int s = k % streams;
    if (s == 2) continue;
    reads.push_back({s, e.hist_read(s)});
    retries += reads.back().second.retries;
  }
  b.pb_mode = Bench::PbMode::kOff;
  b.run(50);
  for (auto& r : reads) {
    e.check_hist(r.first, r.second);
    if (r.first == 0) check_cycle_counts(b, 0, r.second, 320);
  }
  std::printf("%zu histogram reads during playback, %u repeated because a window completed\n", reads.size(), retries);
  expect(retries > 0, "no read met a completing window");

  // ENABLE = 0 keeps the held window, ENABLE = 1 clears it
  const HistRead held = e.hist_read(0);
  e.histogram(0, false, 320);
  e.feed(3000);
  b.run(50);
  const HistRead kept = e.hist_read(0);
  for (unsigned w = 1; w < 12; ++w) expect(kept.word[w] == held.word[w], "held window changed with ENABLE = 0");
  e.histogram(0, true, 320);
  expect(b.rd(hist_reg(0, kHistStatus)) == 0 && b.rd(hist_reg(0, kHistStart)) == 0,
         "HIST_STATUS and HIST_START not cleared by setting ENABLE");
  for (unsigned w = 3; w < 12; ++w) expect(b.rd(hist_reg(0, 4 * w)) == 0, "held counts not cleared by setting ENABLE");

  // RF input with the same counts
  b.wr(kRegCtrl, 0x2);
  SignalSource rf(b.params, 431, 2.0);
  rf.set_cycle(true);
  b.rf_source = &rf;
  b.feed_model = false;
  size_t synced = 0;
  for (int s = 0; s < streams; ++s) e.histogram(s, true, s == 0 ? 160 : plan[s].length);
  b.rf_mode = Bench::RfMode::kFull;
  reads.clear();
  retries = 0;
  for (int k = 0; k < 6 * streams; ++k) {
    b.run(3000);
    const int s = k % streams;
    if (s == 2) continue;
    reads.push_back({s, e.hist_read(s)});
    retries += reads.back().second.retries;
  }
  b.rf_mode = Bench::RfMode::kOff;
  sync_rf_model(b, synced);
  for (auto& r : reads) {
    e.check_hist(r.first, r.second);
    if (r.first == 0) check_cycle_counts(b, 0, r.second, 160);
  }
  std::printf("%zu histogram reads during RF input, %u repeated\n", reads.size(), retries);
  e.finish();
}

// =============================================================================
// 1PPS on the RF port across resets of either domain
// =============================================================================
class PpsCheck {
 public:
  explicit PpsCheck(Env& e) : e_(e), b_(e.b()) {}

  // Core index of every strobe, -1 when it never reached the core
  std::vector<int64_t> core;

  // Strobes since the last call all reached the core, the first of them at index first
  void taken_from(int64_t first) {
    for (int64_t c = first; core.size() < b_.rf_sent.size(); ++c) core.push_back(c);
  }
  // The first strobes since the last call were lost, the rest reached the core from index 0 on
  void lost_then_taken(uint64_t taken) {
    const size_t total = b_.rf_sent.size();
    expect(taken <= total - core.size(), "more instants than strobes");
    const size_t first = total - size_t(taken);
    while (core.size() < first) core.push_back(-1);
    taken_from(0);
  }
  int64_t last_core() const {
    for (size_t k = core.size(); k-- > 0;) {
      if (core[k] >= 0) return core[k];
    }
    return -1;
  }

  // Rise edge of the pulse at core input index t
  uint64_t rise_of(uint64_t t, size_t from) const {
    for (size_t k = from; k < core.size(); ++k) {
      if (core[k] == int64_t(t)) return b_.rf_edge[k] + 2;
    }
    fail("no strobe reached the core with input index " + std::to_string(t));
  }

  void enable(uint64_t phase, uint32_t period, uint32_t width) {
    b_.wr(kRegPpsPeriod, period);
    b_.wr(kRegPpsWidth, width);
    b_.wr(kRegPpsPhLo, uint32_t(phase));
    b_.wr(kRegPpsPhHi, uint32_t(phase >> 32));
    b_.wr(kRegPpsCtrl, 1);
  }

  // RF runs for the given core clocks; every new pulse is reported within 12
  // core clocks by IRQ_PPS and the interrupt is cleared for the next
  void run(uint64_t clocks) {
    const uint64_t end = b_.cycle + clocks;
    b_.rf_mode = Bench::RfMode::kFull;
    while (b_.cycle < end) step(500);
    b_.rf_mode = Bench::RfMode::kOff;
    b_.run(300);
  }

  // RF runs until a pulse after the first count has been high for the given sample clocks
  void run_into_pulse(size_t count, uint64_t high, uint64_t limit) {
    const uint64_t end = b_.cycle + limit;
    b_.rf_mode = Bench::RfMode::kFull;
    while (!(b_.pps.size() > count && b_.scycle >= b_.pps.back().rise_scycle + high)) {
      if (b_.cycle > end) fail("no pulse in progress after " + std::to_string(limit) + " clocks");
      step(40);
    }
  }

  void step(uint64_t clocks) {
    b_.run(clocks);
    // A pulse is checked once its report window of 12 core clocks has passed
    while (seen_ < b_.pps.size() && b_.pps[seen_].rise_cycle + 13 <= b_.cycle) {
      const uint64_t rise = b_.pps[seen_].rise_cycle;
      uint64_t first = ~uint64_t(0);
      for (uint64_t c : b_.irq_rises) {
        if (c >= rise) first = std::min(first, c);
      }
      expect(first <= rise + 12, "no IRQ_PPS within 12 core clocks of the pulse at sample cycle " +
                                     std::to_string(b_.pps[seen_].rise_scycle) +
                                     (first == ~uint64_t(0) ? std::string(", none since")
                                                            : ", first after " + std::to_string(first - rise)));
      ++seen_;
      b_.wr(kRegIrqStatus, 1u << kIrqPps);
    }
  }

  // Pulses observed since pulse index from against targets phase + k * period up to the last core index
  // Widths given in width_at, by pulse, replace the programmed one
  std::map<size_t, uint64_t> width_at;
  void expect_pulses(size_t from, uint64_t phase, uint32_t period, uint64_t width, size_t strobe_from,
                     const std::string& what, uint64_t first_k = 0) {
    std::vector<uint64_t> exp;
    for (uint64_t t = phase + first_k * period; int64_t(t) + 2 <= last_core(); t += period) {
      exp.push_back(rise_of(t, strobe_from));
    }
    const size_t seen = b_.pps.size() - from;
    std::printf("%s: %zu pulses expected, %zu seen\n", what.c_str(), exp.size(), seen);
    expect(seen == exp.size(), what + ": " + std::to_string(seen) + " pulses on o_pps, " +
                                   std::to_string(exp.size()) + " targets passed");
    for (size_t k = 0; k < exp.size(); ++k) {
      const auto& p = b_.pps[from + k];
      expect(p.rise_scycle == exp[k], what + ": pulse " + std::to_string(k) + " rose at sample cycle " +
                                          std::to_string(p.rise_scycle) + ", its strobe gives " +
                                          std::to_string(exp[k]));
      const uint64_t w = width_at.count(k) ? width_at.at(k) : width;
      if (p.width) {
        expect(p.width == w, what + ": pulse " + std::to_string(k) + " " + std::to_string(p.width) +
                                 " sample clocks wide, expected " + std::to_string(w));
      }
    }
    width_at.clear();
  }

  size_t seen_ = 0;

 private:
  Env& e_;
  Bench& b_;
};

void t_pps(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegCtrl, 0x2);
  b.wr(kRegIrqEnable, 1u << kIrqPps);
  SignalSource src(b.params, 441, 2.0);
  src.set_random_uniform(true);
  b.rf_source = &src;
  b.feed_model = false;
  PpsCheck pc(e);
  const uint32_t period = 4096;

  // Start-up: the strobes lost while the resets end are the first ones
  b.rf_mode = Bench::RfMode::kFull;
  b.run(2000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  pc.lost_then_taken(core_index(b));
  expect(b.rd(kRegStatus) & (1u << 8), "STATUS.OFFSET_VAL not set");
  expect(read48(b, kRegOffsetLo) == 0, "OFFSET not zero after both resets together");
  e.stream_enable(0);

  // Several periods of pulses 100 sample clocks wide
  size_t strobes = pc.core.size();
  uint64_t phase = uint64_t(pc.last_core()) + 3000;
  pc.enable(phase, period, 100);
  size_t first_pulse = b.pps.size();
  pc.run(4ull * period * 5 + 4000);
  pc.taken_from(pc.last_core() + 1);
  expect(core_index(b) == uint64_t(pc.last_core() + 1), "RF instants lost through the CDC");
  pc.expect_pulses(first_pulse, phase, period, 100, strobes, "steady pulses");
  const uint64_t issued = b.pps.size() - first_pulse;
  const uint32_t status = b.rd(kRegPpsStatus);
  expect((status & 0xffff) == issued && !(status >> 16 & 1), "PPS_STATUS " + hex(status) + " after " +
                                                                   std::to_string(issued) + " pulses");
  expect(read48(b, kRegPpsIdxLo) == phase + (issued - 1) * period, "PPS_INDEX is not the last pulse's target");

  // Sample-domain reset alone in mid-traffic, during a pulse 2,000 clocks wide.
  // The target already handed over keeps its width of 100.
  b.wr(kRegPpsWidth, 2000);
  const int64_t c_before = pc.last_core() + 1;
  strobes = pc.core.size();
  first_pulse = b.pps.size();
  pc.run_into_pulse(first_pulse + 1, 500, 4ull * period * 4);
  const uint64_t s_assert = b.scycle;
  b.sample_reset(true);
  b.run(40);
  b.sample_reset(false);
  const uint64_t s_release = b.scycle;
  expect(b.rd(kRegPpsCtrl) == 1, "PPS_CTRL read in the first clock after the sample-domain reset");
  pc.run(4ull * period * 4);
  const uint64_t offset = read48(b, kRegOffsetLo);
  const uint64_t index = core_index(b);
  const size_t total = b.rf_sent.size();
  expect(offset >= uint64_t(c_before) && index >= offset, "OFFSET " + std::to_string(offset) + " outside " +
                                                              std::to_string(c_before) + " to " + std::to_string(index));
  const size_t before = size_t(offset - uint64_t(c_before));
  const size_t after = size_t(index - offset);
  expect(before + after <= total - strobes, "more instants than strobes across the sample-domain reset");
  const size_t lost = total - strobes - before - after;
  for (size_t k = 0; k < before; ++k) pc.core.push_back(c_before + int64_t(k));
  for (size_t k = 0; k < lost; ++k) pc.core.push_back(-1);
  pc.taken_from(int64_t(offset));
  const uint64_t first_lost = b.rf_edge[strobes + before];
  const uint64_t first_after = b.rf_edge[strobes + before + lost];
  std::printf("sample-domain reset at sample cycles %llu to %llu: %zu strobes lost from %llu, OFFSET %llu\n",
              (unsigned long long)s_assert, (unsigned long long)s_release, lost, (unsigned long long)first_lost,
              (unsigned long long)offset);
  expect(first_lost <= s_assert && first_lost + 40 >= s_assert, "strobes lost from sample cycle " +
                                                                     std::to_string(first_lost) + ", reset at " +
                                                                     std::to_string(s_assert));
  expect(first_after >= s_release, "a strobe driven in the reset reached the core");
  expect(b.rd(kRegStatus) & (1u << 4), "STATUS.GAP of stream 0 not set by the sample-domain reset");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqStreamGap), "IRQ_STREAM_GAP not set");
  const uint64_t k0 = (uint64_t(c_before) - phase + period - 1) / period;
  pc.width_at[0] = 100;
  pc.width_at[1] = s_assert + 1 - b.pps[first_pulse + 1].rise_scycle;
  pc.expect_pulses(first_pulse, phase, period, 2000, strobes, "across the sample-domain reset", k0);

  // Core reset alone in mid-traffic, during a pulse, first access right after it
  const size_t strobes_core = b.rf_sent.size();
  const size_t p_core = b.pps.size();
  pc.run_into_pulse(p_core, 500, 4ull * period * 2);
  const uint64_t s_core = b.scycle;
  b.core_reset(true);
  b.run(10);
  b.core_reset(false);
  expect(b.rd(kRegId) == 0x44474E31, "ID read in the first clock after the core reset");
  expect(b.rd(kRegPpsCtrl) == 0, "core reset did not disable 1PPS");
  expect(b.rd(kRegPpsStatus) == 0 && read48(b, kRegPpsIdxLo) == 0, "PPS_STATUS or PPS_INDEX survived the core reset");
  b.model.reset();
  e.reset_checker();
  b.wr(kRegCtrl, 0x2);
  b.wr(kRegIrqEnable, 1u << kIrqPps);
  const size_t after_core = b.pps.size();
  pc.run(4ull * 3000);
  const auto& ended = b.pps[after_core - 1];
  expect(ended.width != 0 && ended.rise_scycle + ended.width <= s_core + 16,
         "the pulse in progress did not end within 16 sample clocks of the core reset");
  expect(b.pps.size() == after_core, "o_pps pulsed after a core reset before 1PPS was enabled again");

  // Strobes before the core reset belong to the old index range
  pc.core.resize(b.rf_sent.size(), -1);
  {
    const uint64_t taken = core_index(b);
    const size_t first = b.rf_sent.size() - size_t(taken);
    expect(first >= strobes_core, "more instants after the core reset than strobes");
    for (size_t k = first; k < pc.core.size(); ++k) pc.core[k] = int64_t(k - first);
  }
  expect(b.rd(kRegStatus) & (1u << 8), "STATUS.OFFSET_VAL not set again after the core reset");
  expect(read48(b, kRegOffsetLo) == 0, "OFFSET not zero after a core reset");
  phase = uint64_t(pc.last_core()) + 2000;
  strobes = pc.core.size();
  pc.enable(phase, period, 100);
  first_pulse = b.pps.size();
  pc.run(4ull * period * 4);
  pc.taken_from(pc.last_core() + 1);
  pc.expect_pulses(first_pulse, phase, period, 100, strobes, "after the core reset");

  // Targets in the past are missed, WIDTH 0 acts as 1
  b.wr(kRegPpsCtrl, 0);
  const uint64_t now = uint64_t(pc.last_core()) + 1;
  phase = now - 3 * uint64_t(period) - 100;
  strobes = pc.core.size();
  pc.enable(phase, period, 0);
  first_pulse = b.pps.size();
  pc.run(4ull * period * 3);
  pc.taken_from(pc.last_core() + 1);
  expect(b.rd(kRegPpsStatus) & (1u << 16), "PPS_STATUS.MISSED not set by targets in the past");
  pc.expect_pulses(first_pulse, phase, period, 1, strobes, "targets from the past", 4);
  b.wr(kRegPpsStatus, 1u << 16);
  expect((b.rd(kRegPpsStatus) & (1u << 16)) == 0, "PPS_STATUS.MISSED not cleared by writing 1");

  // A pulse that starts while o_pps is high restarts the width
  b.wr(kRegPpsCtrl, 0);
  phase = uint64_t(pc.last_core()) + 1500;
  strobes = pc.core.size();
  pc.enable(phase, 256, 300);
  first_pulse = b.pps.size();
  pc.run(4ull * 256 * 12);
  b.wr(kRegPpsCtrl, 0);
  pc.run(4ull * 600);
  pc.taken_from(pc.last_core() + 1);
  const uint64_t last = read48(b, kRegPpsIdxLo);
  const uint32_t count = b.rd(kRegPpsStatus) & 0xffff;
  expect(b.pps.size() == first_pulse + 1, "o_pps fell between pulses that overlap");
  expect(last >= phase && (last - phase) % 256 == 0 && count == (last - phase) / 256 + 1,
         "PPS_INDEX " + std::to_string(last) + " and COUNT " + std::to_string(count) + " disagree");
  const auto& joined = b.pps[first_pulse];
  expect(joined.rise_scycle == pc.rise_of(phase, strobes), "first of the overlapping pulses rose at the wrong edge");
  expect(joined.width && joined.rise_scycle + joined.width == pc.rise_of(last, strobes) + 300,
         "overlapping pulses did not end 300 sample clocks after the last one started");
  e.finish();
}

// =============================================================================
// 1PPS with the playback port selected
// =============================================================================
// The pulses keep the offset recorded on the RF port and fall on RF strobes,
// while the core input index counts played-back instants only.
void t_pps_playback(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegCtrl, 0x2);
  b.wr(kRegIrqEnable, 1u << kIrqPps);
  SignalSource rf(b.params, 441, 2.0);
  rf.set_random_uniform(true);
  SignalSource pb(b.params, 443, 2.0);
  pb.set_random_uniform(true);
  b.rf_source = &rf;
  b.source = &pb;
  b.feed_model = false;
  PpsCheck pc(e);
  const uint32_t period = 4096;
  const uint32_t width = 100;

  // Start-up on the RF port
  b.rf_mode = Bench::RfMode::kFull;
  b.run(2000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  e.stream_enable(0);

  // Sample-domain reset with the RF port idle. The first strobe after it is
  // the flagged instant, so OFFSET becomes the core index it is taken at.
  const uint64_t offset = core_index(b);
  b.sample_reset(true);
  b.run(40);
  b.sample_reset(false);
  b.run(400);
  const size_t restart = b.rf_sent.size();
  b.rf_mode = Bench::RfMode::kFull;
  b.run(2000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  expect(core_index(b) == offset + (b.rf_sent.size() - restart),
         "RF instants lost after the sample-domain reset");
  expect(b.rd(kRegStatus) & (1u << 8), "STATUS.OFFSET_VAL not set");
  expect(read48(b, kRegOffsetLo) == offset,
         "OFFSET " + std::to_string(read48(b, kRegOffsetLo)) + ", the first instant after the reset was taken at " +
             std::to_string(offset));
  expect(offset != 0, "no instant reached the core before the sample-domain reset");

  // Playback selected, both ports running. Pulse 0 lies 3,000 strobes ahead.
  // SOURCE changes only while every stream is disabled.
  e.stream_disable(0);
  b.wr(kRegCtrl, 0x3);
  expect(b.rd(kRegCtrl) == 0x3, "CTRL.SOURCE not set to playback");
  e.stream_enable(0);
  const uint64_t core_before = core_index(b);
  const uint64_t pb_before = b.pb_taken;
  const uint64_t phase = offset + (b.rf_sent.size() - restart) + 3000;
  pc.enable(phase, period, width);
  const size_t first_pulse = b.pps.size();
  b.pb_limit = ~uint64_t(0);
  b.pb_p = 0.5;
  b.pb_mode = Bench::PbMode::kRandom;
  pc.run(4ull * period * 5 + 4000);
  b.pb_mode = Bench::PbMode::kOff;
  b.run(300);

  const uint64_t core_after = core_index(b);
  const uint64_t played = b.pb_taken - pb_before;
  std::printf("playback selected: %llu instants played, core index %llu to %llu, %zu RF strobes\n",
              (unsigned long long)played, (unsigned long long)core_before, (unsigned long long)core_after,
              b.rf_sent.size() - restart);
  expect(played > 0, "no playback instant taken");
  expect(core_after == core_before + played, "core index advanced by " + std::to_string(core_after - core_before) +
                                                 " with " + std::to_string(played) + " instants played");

  // Target k falls on the strobe with sample-domain index phase + k * period - OFFSET
  const size_t strobes = b.rf_sent.size() - restart;
  std::vector<uint64_t> exp;
  for (uint64_t t = phase - offset; t < strobes; t += period) exp.push_back(b.rf_edge[restart + t] + 2);
  const size_t seen = b.pps.size() - first_pulse;
  std::printf("playback selected: %zu pulses expected, %zu seen\n", exp.size(), seen);
  expect(exp.size() >= 4, "fewer than four targets passed");
  expect(seen == exp.size(), std::to_string(seen) + " pulses on o_pps, " + std::to_string(exp.size()) +
                                 " targets passed");
  for (size_t k = 0; k < std::min(seen, exp.size()); ++k) {
    const auto& p = b.pps[first_pulse + k];
    expect(p.rise_scycle == exp[k], "pulse " + std::to_string(k) + " rose at sample cycle " +
                                        std::to_string(p.rise_scycle) + ", its strobe gives " +
                                        std::to_string(exp[k]));
    expect(p.width == width, "pulse " + std::to_string(k) + " " + std::to_string(p.width) +
                                 " sample clocks wide, expected " + std::to_string(width));
  }
  const uint32_t status = b.rd(kRegPpsStatus);
  expect((status & 0xffff) == exp.size() && !(status >> 16 & 1),
         "PPS_STATUS " + hex(status) + " after " + std::to_string(exp.size()) + " targets");
  if (!exp.empty()) {
    expect(read48(b, kRegPpsIdxLo) == phase + (exp.size() - 1) * period, "PPS_INDEX is not the last pulse's target");
  }
  expect(read48(b, kRegOffsetLo) == offset, "OFFSET changed with playback selected");
  e.finish();
}

}  // namespace

void add_fe_tests(TestMap& r) {
  r["blank"] = {t_blank, 45000000};
  r["blank_rf"] = {t_blank_rf, 3000000};
  r["blank_edge"] = {t_blank_edge, 2000000};
  r["hist"] = {t_hist, 2000000};
  r["pps"] = {t_pps, 3000000};
  r["pps_playback"] = {t_pps_playback, 1000000};
}

}  // namespace dgn
