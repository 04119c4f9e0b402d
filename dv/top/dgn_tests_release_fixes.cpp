// =============================================================================
// dgn_tests_release_fixes.cpp : halted ring, half-cycle step, blocked START
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "dgn_testlib.h"

namespace dgn {
namespace {

void restart_ring0(Env& e) {
  Bench& b = e.b();
  b.wr(r_reg(0, kRCtrl), 0);
  b.wr(r_reg(0, kRCi), 0);
  b.wr(r_reg(0, kRCtrl), 3);
  e.ci[0] = 0;
}

double wrap_cycles(double x) { return x - std::floor(x + 0.5); }

// =============================================================================
// Record burst after the error response that halts its ring
// =============================================================================
// Refused STOPs make an error record every few clocks, faster than the
// bursts drain, so a record is always taken and waiting when the halting
// response comes. The response goes to record kBadRecord or to the first
// write-back, at a latency swept so that it meets every phase of the burst
// that follows.
constexpr unsigned kBadRecord   = 3;
constexpr int      kHaltRecords = 12;
constexpr unsigned kLatencyMax  = 24;

struct AwStart {
  uint64_t edge, addr;
  unsigned len;
};

void t_ring_halt_edge(Env& e) {
  Bench& b = e.b();
  if (b.params.channels < kHaltRecords + 1) throw SkipTest{"the test needs 13 channels"};
  bringup(e);
  b.axil_ready_p = 1.0;
  b.axi.awready_p = b.axi.wready_p = 1.0;
  const uint64_t base = e.ring_base[0];
  const uint64_t span = 64ull << e.ring_log2[0];
  const uint64_t wb_addr = e.ring_wb[0];
  auto ours = [&](uint64_t addr, unsigned len) {
    return (len == 7 && addr >= base && addr < base + span) || (len == 0 && addr == wb_addr);
  };

  // Bursts of ring 0 by the edge after which their AWVALID is first seen
  std::vector<AwStart> issued;
  bool aw_before = false, aw_taken = false;
  b.on_core_edge = [&] {
    const bool aw = b.top->o_axi_awvalid;
    const uint64_t addr = b.top->o_axi_awaddr;
    const unsigned len = b.top->o_axi_awlen;
    if (aw && (!aw_before || aw_taken) && ours(addr, len)) issued.push_back({b.cycle, addr, len});
    aw_taken = aw && b.top->i_axi_awready;
    aw_before = aw;
  };
  uint64_t bad = 0, error_edge = 0;
  unsigned good_before = 0;
  b.axi.on_bresp = [&](uint64_t addr, unsigned len, int resp) {
    if (error_edge != 0 || !ours(addr, len)) return;
    if (addr == bad && resp == kRespSlverr) {
      error_edge = b.cycle + 1;
    } else if (len == 7 && resp == kRespOkay) {
      ++good_before;
    }
  };

  std::vector<std::string> problems;
  unsigned late_cases = 0, good_total = 0;
  for (int target = 0; target < 2; ++target) {
    const bool to_record = target == 0;
    bad = to_record ? base + 64ull * kBadRecord : wb_addr;
    for (unsigned latency = 1; latency <= kLatencyMax; ++latency) {
      restart_ring0(e);
      b.wr(kRegIrqStatus, kIrqAll);
      b.axi.b_lat_min = b.axi.b_lat_max = latency;
      b.axi.error_at.clear();
      b.axi.error_at[bad] = kRespSlverr;
      b.axi.mem.erase(wb_addr);
      issued.clear();
      error_edge = 0;
      good_before = 0;
      const uint32_t drops_before = b.rd(r_reg(0, kRDrops));

      unsigned records = 0;
      for (int ch = 0; ch < kHaltRecords; ++ch) {
        if (e.command(kCmdStop, ch) == kRespOkay) ++records;
      }
      b.run(200);
      b.run_until([&] { return b.axi.outstanding == 0 && b.axi.b_q.empty(); }, 20000, "the AXI4 master to go idle");
      b.run(50);

      // Bursts up to the edge that took the error, and any after it. The
      // write-back of the last good record may follow a record's error.
      unsigned in_time = 0;
      std::vector<AwStart> late;
      for (const AwStart& x : issued) {
        if (error_edge == 0 || x.edge <= error_edge) {
          if (x.len == 7) ++in_time;
        } else if (x.len == 7 || !to_record) {
          late.push_back(x);
        }
      }
      const uint32_t drops = b.rd(r_reg(0, kRDrops)) - drops_before;
      const uint32_t status = b.rd(r_reg(0, kRStatus));
      const uint32_t pi = b.rd(r_reg(0, kRPi));
      const bool irq = (b.rd(kRegIrqStatus) >> kIrqRingError) & 1;
      const std::string name = std::string(to_record ? "record " : "write-back ") + "error, latency " +
                               std::to_string(latency);
      std::printf("%-28s SLVERR taken at edge %llu, %u records issued by then, R_DROPS +%u, R_STATUS %s, PI %u",
                  name.c_str(), (unsigned long long)error_edge, in_time, drops, hex(status).c_str(), pi);
      for (const AwStart& x : late) {
        if (x.len == 7) {
          std::printf(", record %llu issued at edge %llu", (unsigned long long)((x.addr - base) / 64),
                      (unsigned long long)x.edge);
        } else {
          std::printf(", write-back issued at edge %llu", (unsigned long long)x.edge);
        }
      }
      std::printf("\n");

      if (error_edge == 0) problems.push_back(name + ": no SLVERR taken");
      if (!late.empty()) {
        ++late_cases;
        problems.push_back(name + ": " + std::to_string(late.size()) + " bursts of the halted ring issued after edge " +
                           std::to_string(error_edge) + " that took the SLVERR, the first at edge " +
                           std::to_string(late.front().edge));
      }
      if (drops != records - in_time) {
        problems.push_back(name + ": R_DROPS rose by " + std::to_string(drops) + ", " +
                           std::to_string(records - in_time) + " records were not issued by the halt");
      }
      if (status != (1u | (kRespSlverr << 2))) problems.push_back(name + ": R_STATUS " + hex(status));
      if (pi != good_before) {
        problems.push_back(name + ": R_PI " + std::to_string(pi) + ", " + std::to_string(good_before) +
                           " records answered OKAY before the error");
      }
      if (to_record && b.axi.read64(wb_addr) != good_before) {
        problems.push_back(name + ": write-back word " + hex(b.axi.read64(wb_addr)));
      }
      if (!irq) problems.push_back(name + ": IRQ_RING_ERROR not set");

      // The good records against the model, the rest taken out of it
      e.drain(100);
      good_total += pi;
      unsigned left = 0;
      for (auto& kv : b.model.errors) {
        left += unsigned(kv.second.size());
        kv.second.clear();
      }
      if (left != records - pi) {
        problems.push_back(name + ": the model holds " + std::to_string(left) + " records past PI, expected " +
                           std::to_string(records - pi));
      }
    }
  }

  // The ring enabled again writes records
  b.on_core_edge = nullptr;
  b.axi.on_bresp = nullptr;
  b.axi.error_at.clear();
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 8;
  restart_ring0(e);
  e.command(kCmdStop, kHaltRecords);
  e.finish();
  for (const std::string& p : problems) std::printf("PROBLEM %s\n", p.c_str());
  std::printf("%u of %u cases issued a burst after the halting response\n", late_cases, 2 * kLatencyMax);
  expect(e.error_seen == good_total + 1,
         std::to_string(e.error_seen) + " error records read, expected " + std::to_string(good_total + 1));
  expect(problems.empty(), std::to_string(problems.size()) + " halted rings against the Record writer section");
}

// =============================================================================
// Half-cycle step at 1.48 to 1.52 samples per chip
// =============================================================================
// Input at 12.276 Msps decimated by 8. Stream sample s sums the instants
// from n0 + 8 s, so its carrier and code phase are those of instant
// n0 + 8 s + 3.5.
constexpr double   kInputRate     = 12.276e6;
constexpr unsigned kDecim         = 3;
constexpr unsigned kBlockInstants = 1024u << kDecim;
constexpr double   kStepDegrees   = 10.0;      // carrier against the signal after the step
constexpr uint64_t kHalfCycle     = 1ull << 31;
constexpr int32_t  kRateOffsetMax = 1 << 18;   // carrier rate against the signal's, about 94 Hz
constexpr unsigned kStepBlocks    = 26;        // readbacks end three blocks before the tick

struct StepChan {
  Sat      sat;
  unsigned nc;
  unsigned steps = 0;
  int64_t  step_block = -1;       // block whose first sample took the step
  double   held = 0.0;            // phase against the signal before the step
  double   after = 0.0;           // and at the block boundary after it
  int32_t  rate_offset = 0;       // largest carrier rate offset from the signal's
  std::vector<std::string> jumps;
};

double stream_instant(uint64_t n0, uint64_t sample) { return double(n0 + (sample << kDecim)) + 3.5; }

void t_half_step(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 3113, 2.0);
  src.set_sample_rate(kInputRate);
  b.source = &src;
  const double fs = kInputRate / 8;

  std::vector<StepChan> chans;
  const unsigned ncs[3] = {1514, 1534, 1555};
  const double dopplers[3] = {1300.0, -900.0, 2100.0};
  for (int k = 0; k < 3; ++k) {
    StepChan c;
    c.nc = ncs[k];
    Sat& s = c.sat;
    s.sig.stream = 0;
    s.sig.primary[0] = gps_ca_code(3 + 5 * k);
    s.sig.cn0_dbhz = 45.0;
    s.sig.chips_per_sample = 1023.0 / (8.0 * c.nc);
    s.sig.code_phase = 97.0 + 211.0 * k;
    s.sig.doppler = dopplers[k] / kInputRate;
    s.sig.carr_phase = 0.2 + 0.25 * k;
    ChanSetup& st = s.setup;
    st.ch = k;
    st.L = 1023;
    st.lfsr[0] = st.lfsr[1] = gps_ca_program(3 + 5 * k);
    st.sec_len[0] = st.sec_len[1] = 1;
    st.sec_base[0] = st.sec_base[1] = 16000;
    st.carr_rate = hz_to_rate(dopplers[k], fs);
    st.code_rate = uint32_t(std::lround(1023.0 / c.nc * 4294967296.0));
    // Pilot, NO_SYNC, LOCK_USE = 0, no FLL, one update in stage 0 and two in stage 1
    st.loop_lock = gps_loop(c.nc, true, 1, 2, 0, 0);
    st.loop_lock[1] = 0;
    st.loop_lock[3] = (st.loop_lock[3] & ~16u) | 4u;
    src.add(s.sig);
    chans.push_back(c);
  }
  e.stream_enable(0, false, kDecim, 2);
  e.feed(3 * kBlockInstants);
  e.quiesce();

  // Started at the true rates with the carrier half a cycle off. The step
  // comes at the sixth dump, and the tick about nine dumps after it.
  const uint64_t n0 = b.model.stream_start(0);
  const uint64_t w = b.model.stream_wblock(0);
  const uint64_t tick = n0 + (w + 29) * kBlockInstants + 8;
  e.ticks(tick, 524288);
  for (size_t k = 0; k < chans.size(); ++k) {
    ChanSetup& st = chans[k].sat.setup;
    const double n = stream_instant(n0, w * 1024);
    const double pos = src.code_chips(int(k), n);
    const double in_period = std::fmod(pos, 1023.0);
    st.chip = unsigned(std::floor(in_period));
    st.code_frac = uint32_t(uint64_t(std::floor((in_period - st.chip) * 4294967296.0)));
    const double ph = src.carrier_cycles(int(k), n) + 0.5;
    st.carr_phase = uint32_t(uint64_t(std::floor((ph - std::floor(ph)) * 4294967296.0)));
    start_sat(e, chans[k].sat);
  }

  // One readback a block. The phase read at block boundary q must be the
  // one read at q - 1 plus 1,024 samples of the block's rate, and plus
  // exactly half a cycle when the dispatch of block q - 1 took the step.
  // The rate itself never carries a step.
  auto phase_error = [&](int k, const std::array<uint32_t, 16>& rb) {
    const uint64_t block = rb[8] | (uint64_t(rb[9]) << 32);
    const double nco = double(rb[1]) + double(rb[0]) / 4294967296.0;
    return wrap_cycles(src.carrier_cycles(k, stream_instant(n0, block * 1024)) - nco);
  };
  std::vector<std::array<uint32_t, 16>> last(chans.size());
  for (unsigned blk = 0; blk < kStepBlocks; ++blk) {
    e.feed(n0 + (w + blk + 1) * kBlockInstants - b.pb_taken);
    if (blk < 5) continue;
    b.run(1500);
    for (size_t k = 0; k < chans.size(); ++k) {
      StepChan& c = chans[k];
      const auto rb = e.readback(int(k));
      const int64_t block = int64_t(rb[8] | (uint64_t(rb[9]) << 32));
      const int32_t off = int32_t(rb[2] - c.sat.setup.carr_rate);
      if (std::abs(off) > std::abs(c.rate_offset)) c.rate_offset = off;
      if (blk > 5) {
        const auto& prev = last[k];
        const int64_t prev_block = int64_t(prev[8] | (uint64_t(prev[9]) << 32));
        const uint64_t phase = (uint64_t(rb[1]) << 32) | rb[0];
        const uint64_t prev_phase = (uint64_t(prev[1]) << 32) | prev[0];
        const uint64_t jump = phase - prev_phase - uint64_t(int64_t(int32_t(rb[2])) * 1024);
        if (block != prev_block + 1) {
          c.jumps.push_back("readbacks at blocks " + std::to_string(prev_block) + " and " + std::to_string(block));
        } else if (jump == kHalfCycle) {
          if (++c.steps == 1) {
            c.step_block = prev_block;
            c.held = phase_error(int(k), prev);
            c.after = phase_error(int(k), rb);
          }
        } else if (jump != 0) {
          c.jumps.push_back("phase jump " + hex(jump) + " at block " + std::to_string(prev_block));
        }
      }
      last[k] = rb;
    }
  }

  expect(b.pb_taken < tick, "the readbacks ran past the tick");
  e.feed(tick + 2 * kBlockInstants - b.pb_taken);
  e.quiesce();
  for (size_t k = 0; k < chans.size(); ++k) e.check_readback(int(k));
  e.drain(100);

  // Steps and the tick against the signal, shown before the records are
  // checked against the model
  std::vector<std::string> problems;
  for (size_t k = 0; k < chans.size(); ++k) {
    const StepChan& c = chans[k];
    const std::string name = "NC " + std::to_string(c.nc);
    const Record r = last_meas(e, int(k));
    const bool lock = (r.w[0] >> 24) & 1;
    const double pli = double(int16_t(uint16_t(r.w[5] >> 48))) / 16384.0;
    const double at_tick =
        wrap_cycles(src.carrier_cycles(int(k), stream_instant(n0, r.w[7] & kSidxMask)) -
                    (double(uint32_t(r.w[2] >> 32)) + double(uint32_t(r.w[2])) / 4294967296.0));
    std::printf("%s: %u half-cycle steps, the first at block %lld, %+.1f degrees before it, %+.1f degrees a block "
                "after it, largest rate offset %d, %+.1f degrees at the tick, pll_lock %d, PLI %.3f\n",
                name.c_str(), c.steps, (long long)c.step_block, 360.0 * c.held, 360.0 * c.after, c.rate_offset,
                360.0 * at_tick, lock, pli);
    for (const std::string& j : c.jumps) problems.push_back(name + ": " + j);
    if (std::abs(c.rate_offset) >= kRateOffsetMax) {
      problems.push_back(name + ": carrier rate " + std::to_string(c.rate_offset) + " from the signal's, so the "
                         "step was taken in the rate");
    }
    if (!lock) problems.push_back(name + ": pll_lock clear at the tick after the step");
    if (c.steps != 1) {
      problems.push_back(name + ": " + std::to_string(c.steps) + " half-cycle phase steps, expected one");
      continue;
    }
    if (std::fabs(c.held) < 0.45) problems.push_back(name + ": the carrier was not held half a cycle off in stage 1");
    if (std::fabs(360.0 * c.after) > kStepDegrees) {
      problems.push_back(name + ": carrier " + std::to_string(360.0 * c.after) + " degrees from the signal after the "
                         "half-cycle step");
    }
  }
  for (const std::string& p : problems) std::printf("PROBLEM %s\n", p.c_str());
  e.finish();
  expect(problems.empty(), std::to_string(problems.size()) + " problems against the Half-cycle step section");
}

// =============================================================================
// START and CONFIGURE of a channel blocked in the lock unit
// =============================================================================
// Eight pilot/data pairs of 512 chips at half a chip per sample on noise,
// with a 1,000-chip secondary code to search, so one dump a block and a sign
// window that fills every 32 blocks. Channels 0 to 4 start a block ahead of
// X and Y and two ahead of Z, so five searches of about 1,040 clocks run
// ahead of the held dumps of X and Y, and Z's search comes last.
constexpr int kHeldPilots = 8;
constexpr int kChanX      = 5;
constexpr int kChanY      = 6;
constexpr int kChanZ      = 7;
// Each command waits at most one block's processing (Commands), 256 clocks
// on a lane. Neither channel is in flight, and the bound allows twice that
// for each of the two commands.
constexpr uint64_t kCommandBound = 1024;

ChanSetup held_pilot(int ch, uint32_t start_block) {
  ChanSetup c;
  c.ch = ch;
  c.pair = true;
  c.L = 512;
  c.lfsr[0] = gps_ca_program(20 + ch);
  c.lfsr[1] = gps_ca_program(10 + ch);
  c.sec_base[0] = 5000;
  c.sec_len[0] = 1000;
  c.sec_base[1] = 16000;
  c.sec_len[1] = 1;
  c.code_rate = 0x80000000u;
  c.at_block = true;
  c.start_block = start_block;
  c.loop_lock = gps_loop(1024, false, 1, 1, 2, 0);
  c.loop_lock[0] = c.loop_lock[1] = c.loop_lock[2] = 0;
  c.loop_lock[3] |= 4u;
  return c;
}

struct HeldCase {
  std::string what;
  uint64_t    written = 0;        // edge of the READBACK's CMD write response
  uint64_t    valid = 0, empty = 0;
};

// The blocked channel's commands, then READBACK of another channel at once,
// with RB_STATUS and CMDQ_STATUS polled from the READBACK's write response
HeldCase blocked_commands(Env& e, const std::string& what, const std::function<void()>& commands, int reader) {
  Bench& b = e.b();
  HeldCase c;
  c.what = what;
  commands();
  b.wr(kRegIrqStatus, 1u << kIrqReadback);
  expect(e.command(kCmdReadback, reader) == kRespOkay, "READBACK write answered an error");
  c.written = b.cycle;
  while (c.valid == 0 || c.empty == 0) {
    const uint32_t rb = b.rd(kRegRbStatus);
    const uint32_t q = b.rd(kRegCmdqStatus);
    if (c.valid == 0 && (rb & 1) && ((rb >> 8) & 0x7f) == uint32_t(reader)) c.valid = b.cycle;
    if (c.empty == 0 && ((q >> 8) & 1)) c.empty = b.cycle;
    if (b.cycle > c.written + 40000) fail(what + ": READBACK never completed");
  }
  std::printf("%s: RB_STATUS valid %llu clocks and CMDQ_STATUS empty %llu clocks after the READBACK's CMD write\n",
              what.c_str(), (unsigned long long)(c.valid - c.written), (unsigned long long)(c.empty - c.written));
  return c;
}

void t_start_held(Env& e) {
  Bench& b = e.b();
  if (b.params.channels < kHeldPilots) throw SkipTest{"the test needs eight channels"};
  bringup(e);
  SignalSource src(b.params, 2029, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  e.load_bits(5000, random_code(1000, 613));
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t n0 = b.model.stream_start(0), w = b.model.stream_wblock(0);

  // Windows of channels 0 to 4 fill in block w + 33, those of X and Y in
  // w + 34 and Z's in w + 35. Tick 0 follows the restarts.
  e.ticks(n0 + (w + 44) * 1024 + 8, 524288);
  std::vector<ChanSetup> chans;
  for (int ch = 0; ch < kHeldPilots; ++ch) {
    const uint32_t start = uint32_t(w + (ch < kChanX ? 1 : (ch == kChanZ ? 3 : 2)));
    chans.push_back(held_pilot(ch, start));
    e.configure(chans.back());
    e.start(chans.back());
  }
  const uint64_t searches_before = b.model.lock_model()->searches;

  // Y's block after its held dump is complete, so its next block moves on
  // once the held dump has left
  e.feed(n0 + (w + 37) * 1024 - b.pb_taken);
  b.run(600);
  const auto before = e.readback(kChanY);
  const int64_t y_next = int64_t(before[8] | (uint64_t(before[9]) << 32));

  // STOP of X, then START of X and READBACK of Y back to back, and the same
  // with CONFIGURE of Z
  ChanSetup restart_x = chans[kChanX];
  restart_x.at_block = false;
  std::vector<HeldCase> cases;
  cases.push_back(blocked_commands(
      e, "START of held channel X",
      [&] {
        e.stop(kChanX);
        e.start(restart_x);
      },
      kChanY));
  cases.push_back(blocked_commands(
      e, "CONFIGURE of held channel Z",
      [&] {
        e.stop(kChanZ);
        e.configure(chans[kChanZ]);
      },
      kChanY));

  // Y's search runs after X's or just before it, and Z's after both
  uint64_t released = 0;
  while (released == 0) {
    const auto rb = e.readback(kChanY);
    if (int64_t(rb[8] | (uint64_t(rb[9]) << 32)) > y_next) released = b.cycle;
    if (b.cycle > cases[0].written + 40000) fail("channel Y's held dump never left the lock unit");
    b.run(100);
  }
  std::printf("Y's held dump gone within %llu clocks of the first READBACK's CMD write\n",
              (unsigned long long)(released - cases[0].written));
  ChanSetup restart_z = chans[kChanZ];
  restart_z.at_block = false;
  e.start(restart_z);

  // Later records of every channel against the model
  e.feed(n0 + (w + 48) * 1024 - b.pb_taken);
  e.quiesce();
  for (int ch = 0; ch < kHeldPilots; ++ch) e.check_readback(ch);
  for (int ch = 0; ch < kHeldPilots; ++ch) e.stop(ch);
  e.finish();
  const uint64_t searches = b.model.lock_model()->searches - searches_before;
  bool written[3] = {false, false, false};
  for (const Record& r : ring_records(e, 0)) {
    if (r.type() == kRecMeas && r.channel() >= kChanX) written[r.channel() - kChanX] = true;
  }
  std::printf("%llu windows searched\n", (unsigned long long)searches);
  expect(searches >= kHeldPilots, "fewer than eight windows searched, so the stimulus failed");
  expect(released - cases[0].written > 2000, "Y's held dump left within 2,000 clocks of the commands, so X's "
                                             "may not have been held at its START");
  expect(released > cases[1].written, "Y's held dump left before the CONFIGURE of Z, so Z's may not have been held");
  expect(written[0] && written[1] && written[2], "no measurement record of X, Y or Z after the commands");

  std::vector<std::string> problems;
  for (const HeldCase& c : cases) {
    if (c.valid - c.written > kCommandBound) {
      problems.push_back(c.what + ": RB_STATUS valid " + std::to_string(c.valid - c.written) +
                         " clocks after the READBACK's CMD write, bound " + std::to_string(kCommandBound));
    }
    if (c.empty - c.written > kCommandBound) {
      problems.push_back(c.what + ": CMDQ_STATUS empty " + std::to_string(c.empty - c.written) +
                         " clocks after the READBACK's CMD write, bound " + std::to_string(kCommandBound));
    }
  }
  for (const std::string& p : problems) std::printf("PROBLEM %s\n", p.c_str());
  expect(problems.empty(), std::to_string(problems.size()) + " commands against the Commands section's bound");
}

struct Register {
  Register() {
    extra_tests()["ring_halt_edge"] = {t_ring_halt_edge, 1500000};
    extra_tests()["half_step"] = {t_half_step, 3000000};
    extra_tests()["start_held"] = {t_start_held, 1000000};
  }
} register_release_fix_tests;

}  // namespace
}  // namespace dgn
