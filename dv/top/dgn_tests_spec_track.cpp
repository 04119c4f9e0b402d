// =============================================================================
// dgn_tests_spec_track.cpp : tracking and acquisition rules checked directly
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "dgn_acq_harness.h"
#include "dgn_testlib.h"

namespace dgn {
namespace {

// =============================================================================
// Shared helpers
// =============================================================================
uint64_t stream_start_reg(Bench& b, int s) {
  return b.rd(s_reg(s, kSStartLo)) | (uint64_t(b.rd(s_reg(s, kSStartHi)) & 0xffff) << 32);
}

// Channel with every field in range, for the tests that change one field
ChanSetup plain_channel(int ch) {
  ChanSetup c;
  c.ch = ch;
  c.lfsr[0] = c.lfsr[1] = gps_ca_program(1);
  c.sec_base[0] = c.sec_base[1] = 16000;
  c.sec_len[0] = c.sec_len[1] = 20;
  c.loop_lock = gps_loop();
  return c;
}

// Loop settings that leave both rates at their seeds: every bandwidth zero
// and stage 0 for longer than the test
std::array<uint32_t, 11> still_loop(unsigned symbol_periods) {
  auto w = gps_loop(1024, true, 255, 255, 0, symbol_periods);
  w[0] = w[1] = w[2] = 0;
  return w;
}

std::vector<Record> channel_records(const std::vector<Record>& all, int type, int ch) {
  std::vector<Record> out;
  for (const Record& r : all) {
    if (r.type() == type && r.channel() == ch) out.push_back(r);
  }
  return out;
}

// =============================================================================
// CONFIGURE field limits
// =============================================================================
struct CfgCase {
  const char* what;
  std::function<void(ChanSetup&)> edit;
  bool accepted;
};

// Each case on its own channel, so every refusal is told by its channel's
// status and its own error record
void t_spec_cfg_limits(Env& e) {
  Bench& b = e.b();
  bringup(e);
  auto lfsr0 = [](unsigned a, unsigned bl) { return [=](ChanSetup& c) { c.lfsr[0].a_len = a, c.lfsr[0].b_len = bl; }; };
  const std::vector<CfgCase> cases = {
      {"L of 4", [](ChanSetup& c) { c.L = 4; }, false},
      {"L of 5", [](ChanSetup& c) { c.L = 5; }, true},
      {"L of 16,383", [](ChanSetup& c) { c.L = 16383; }, true},
      {"INTEG of 0", [](ChanSetup& c) { c.M = 0; }, false},
      {"INTEG of 20", [](ChanSetup& c) { c.M = 20; }, true},
      {"INTEG of 21", [](ChanSetup& c) { c.M = 21; }, false},
      {"pair, DATA_INTEG of 0", [](ChanSetup& c) { c.pair = true, c.D = 0; }, false},
      {"pair, DATA_INTEG of 20", [](ChanSetup& c) { c.pair = true, c.D = 20; }, true},
      {"pair, DATA_INTEG of 21", [](ChanSetup& c) { c.pair = true, c.D = 21; }, false},
      {"single, DATA_INTEG of 0", [](ChanSetup& c) { c.D = 0; }, true},
      {"single, DATA_INTEG of 31", [](ChanSetup& c) { c.D = 31; }, true},
      {"d1 of 51", [](ChanSetup& c) { c.d1 = 51; }, false},
      {"d1 of 52", [](ChanSetup& c) { c.d1 = 52; }, true},
      {"d1 of 1,025", [](ChanSetup& c) { c.d1 = 1025; }, false},
      {"d2 of 51", [](ChanSetup& c) { c.d2 = 51; }, false},
      {"d1 and d2 of 1,024", [](ChanSetup& c) { c.d1 = c.d2 = 1024; }, true},
      {"d2 of 1,025", [](ChanSetup& c) { c.d2 = 1025; }, false},
      {"S0 of 0", [](ChanSetup& c) { c.sec_len[0] = 0; }, false},
      {"S0 of 1", [](ChanSetup& c) { c.sec_len[0] = 1; }, true},
      {"S0 of 1,024", [](ChanSetup& c) { c.sec_len[0] = 1024; }, true},
      {"S0 of 1,025", [](ChanSetup& c) { c.sec_len[0] = 1025; }, false},
      {"single, S1 of 0", [](ChanSetup& c) { c.sec_len[1] = 0; }, false},
      {"single, S1 of 1,025", [](ChanSetup& c) { c.sec_len[1] = 1025; }, false},
      {"NA of 0", lfsr0(0, 10), false},
      {"NA of 1 and NB of 14", lfsr0(1, 14), true},
      {"NA of 15", lfsr0(15, 10), false},
      {"NB of 0", lfsr0(10, 0), false},
      {"NB of 15", lfsr0(10, 15), false},
      {"memory component 0 with NA and NB of 0",
       [](ChanSetup& c) { c.memory[0] = true, c.lfsr[0].a_len = c.lfsr[0].b_len = 0; }, true},
      {"single, LFSR component 1 with NA of 0", [](ChanSetup& c) { c.lfsr[1].a_len = 0; }, false},
      {"single, LFSR component 1 with NB of 15", [](ChanSetup& c) { c.lfsr[1].b_len = 15; }, false},
      {"single, memory component 1 with NA of 0",
       [](ChanSetup& c) { c.memory[1] = true, c.lfsr[1].a_len = 0; }, true},
      {"BOC_EN with ratio 0", [](ChanSetup& c) { c.boc = true, c.boc_ratio = 0; }, false},
      {"BOC_EN with ratio 31", [](ChanSetup& c) { c.boc = true, c.boc_ratio = 31; }, true},
      {"BPSK with ratio 0", [](ChanSetup& c) { c.boc_ratio = 0; }, true},
  };
  std::vector<CfgCase> all = cases;
  if (b.params.streams < 4) {
    all.push_back({"STREAM of STREAMS", [&b](ChanSetup& c) { c.stream = b.params.streams; }, false});
  }
  const int active_ch = int(all.size()), opcode_ch = active_ch + 1;
  expect(b.params.channels > opcode_ch, "the build has too few channels for one per case");

  for (size_t k = 0; k < all.size(); ++k) {
    ChanSetup c = plain_channel(int(k));
    all[k].edit(c);
    e.configure(c);
  }

  // CONFIGURE of an active channel, then every undefined opcode
  SignalSource src(b.params, 501, 2.0);
  b.source = &src;
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  ChanSetup run = plain_channel(active_ch);
  run.loop_lock = still_loop(1);
  e.configure(run);
  e.start(run);
  ChanSetup changed = run;
  changed.L = 511;
  e.configure(changed);
  const std::vector<int> undefined = {0, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  e.configure(plain_channel(opcode_ch));
  for (int op : undefined) {
    expect(e.command(op, opcode_ch) == kRespOkay, "CMD write of opcode " + std::to_string(op));
    b.run(20);
  }
  e.quiesce();
  e.drain();

  // Status and error record of every case
  unsigned bad = 0;
  std::vector<Record> all_records = ring_records(e, 0);
  for (size_t k = 0; k < all.size(); ++k) {
    const uint32_t st = b.rd(kRegChStatus0 + 4 * uint32_t(k));
    const auto errs = channel_records(all_records, kRecError, int(k));
    const bool configured = (st >> 1) & 1;
    bool ok = configured == all[k].accepted && errs.size() == (all[k].accepted ? 0u : 1u);
    for (const Record& r : errs) {
      ok = ok && ((r.w[0] >> 24) & 0xff) == kErrCmdRefused && ((r.w[0] >> 32) & 0xf) == kCmdConfigure;
    }
    std::printf("ch %2zu %-42s CH_STATUS %s, %zu error records%s\n", k, all[k].what, hex(st).c_str(), errs.size(),
                ok ? "" : "  WRONG");
    if (!ok) ++bad;
  }
  expect(bad == 0, std::to_string(bad) + " CONFIGURE cases differ from the specification's limits");

  const uint32_t st = b.rd(kRegChStatus0 + 4 * uint32_t(active_ch));
  const auto run_errs = channel_records(all_records, kRecError, active_ch);
  expect((st & 3) == 3, "channel " + std::to_string(active_ch) + " CH_STATUS " + hex(st) +
                            " after a refused CONFIGURE while active");
  expect(run_errs.size() == 1 && ((run_errs[0].w[0] >> 32) & 0xf) == kCmdConfigure,
         "CONFIGURE of an active channel gave " + std::to_string(run_errs.size()) + " error records");
  e.check_readback(active_ch);

  auto op_errs = channel_records(all_records, kRecError, opcode_ch);
  expect(op_errs.size() == undefined.size(), std::to_string(op_errs.size()) + " error records for " +
                                                 std::to_string(undefined.size()) + " undefined opcodes");
  for (size_t k = 0; k < op_errs.size() && k < undefined.size(); ++k) {
    const unsigned code = unsigned((op_errs[k].w[0] >> 24) & 0xff), op = unsigned((op_errs[k].w[0] >> 32) & 0xf);
    expect(code == kErrCmdRefused && op == unsigned(undefined[k]),
           "opcode " + std::to_string(undefined[k]) + " refused with code " + std::to_string(code) + " and opcode " +
               std::to_string(op));
  }
  expect(b.rd(kRegStatus) & 4, "STATUS.CMD_REFUSED not set");
  e.stop(active_ch);
  e.finish();
}

// =============================================================================
// START rules: readback before START, start block, overrun cleared
// =============================================================================
void t_spec_start(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 511, 2.0);
  b.source = &src;

  // Never started: zeros apart from word 10
  for (int configured = 0; configured < 2; ++configured) {
    const int ch = 7;
    if (configured) e.configure(plain_channel(ch));
    const auto w = e.readback(ch);
    for (int k = 0; k < 16; ++k) {
      const uint32_t exp = k == 10 ? (configured ? 2u : 0u) : 0u;
      expect(w[k] == exp, std::string(configured ? "configured" : "unconfigured") + " channel never started: readback word " +
                              std::to_string(k) + " reads " + hex(w[k]) + ", expected " + hex(exp));
    }
  }

  e.stream_enable(0);
  e.feed(163 * 1024);
  e.quiesce();
  const uint64_t w = b.rd(s_reg(0, kSBlock));
  expect(w == b.model.stream_wblock(0) && w >= 161, "S_BLOCK differs from the model's write block");

  // Start blocks nearest to W, ahead and behind, W itself and an overrun
  ChanSetup ahead = plain_channel(8), behind = plain_channel(9), now = plain_channel(10), late = plain_channel(11);
  for (ChanSetup* c : {&ahead, &behind, &now, &late}) c->loop_lock = still_loop(1);
  ahead.at_block = behind.at_block = late.at_block = true;
  ahead.start_block = uint32_t(w) + 0x7fffffffu;
  behind.start_block = uint32_t(w) - 40u;
  late.start_block = uint32_t(w) - 161u;
  for (ChanSetup* c : {&ahead, &behind, &now, &late}) {
    e.configure(*c);
    e.start(*c);
  }
  e.quiesce();
  expect(b.rd(s_reg(0, kSBlock)) == w, "write block moved without playback");

  auto block_of = [](const std::array<uint32_t, 16>& r) { return r[8] | (uint64_t(r[9]) << 32); };
  const auto ra = e.readback(8), rb = e.readback(9), rn = e.readback(10);
  expect(block_of(ra) == w + 0x7fffffffull, "START_BLOCK W + 2^31 - 1 gave next block " + hex(block_of(ra)) +
                                               ", expected " + hex(w + 0x7fffffffull));
  expect(block_of(rb) == w, "START_BLOCK W - 40 gave next block " + hex(block_of(rb)) + " after the backlog, expected W " +
                                hex(w));
  expect(block_of(rn) == w, "START without START_AT_BLOCK gave next block " + hex(block_of(rn)) + ", expected W " +
                                hex(w));
  for (const auto* r : {&ra, &rb, &rn}) {
    expect(((*r)[10] & 7) == 3 && (((*r)[10] >> 8) & 0xff) == 1 && (((*r)[10] >> 16) & 0xff) == 1,
           "readback word 10 " + hex((*r)[10]) + " after one START, expected active, configured, session 1, "
           "generation 1");
  }

  // Overrun at the first dispatch, then START again clears the overrun bit
  uint32_t st = b.rd(kRegChStatus0 + 4 * 11);
  expect((st & 7) == 6, "channel started at W - 161 has CH_STATUS " + hex(st) + ", expected stopped by overrun");
  expect(b.rd(kRegOverrun0) & (1u << 11), "OVERRUN bit of channel 11 not set");
  e.drain();
  const auto errs = channel_records(ring_records(e, 0), kRecError, 11);
  expect(errs.size() == 1, std::to_string(errs.size()) + " error records of channel 11, expected one overrun");
  const Record& r = errs.front();
  expect(((r.w[0] >> 24) & 0xff) == kErrOverrunDispatch && (r.w[1] & kBlkMask) == w - 161 && (r.w[2] & kBlkMask) == w,
         "overrun record of channel 11: " + r.str() + ", expected code 1, block W - 161 and W");
  late.at_block = false;
  e.start(late);
  e.quiesce();
  st = b.rd(kRegChStatus0 + 4 * 11);
  const auto rl = e.readback(11);
  std::printf("after the second START: CH_STATUS %s, OVERRUN0 %s, readback word 10 %s\n", hex(st).c_str(),
              hex(b.rd(kRegOverrun0)).c_str(), hex(rl[10]).c_str());
  expect((st & 7) == 3 && (rl[10] & 7) == 3, "START after an overrun left CH_STATUS " + hex(st) +
                                                 " and readback word 10 " + hex(rl[10]));
  expect(((rl[10] >> 8) & 0xff) == 2 && ((rl[10] >> 16) & 0xff) == 2,
         "second START gave session and generation " + hex(rl[10] >> 8));
  expect(block_of(rl) == w, "second START gave next block " + hex(block_of(rl)) + ", expected W");
  for (int ch : {8, 9, 10, 11}) e.check_readback(ch);
  e.finish();
}

// =============================================================================
// Correlator reference from the code generation and correlation sections
// =============================================================================
constexpr int kPhaseC[8] = {2, 1, -1, -2, -2, -1, 1, 2};
constexpr int kPhaseS[8] = {1, 2, 2, 1, -1, -2, -2, -1};

// Fibonacci register of n stages with stage k in bit k-1, output stage n
uint32_t spec_lfsr_step(uint32_t r, uint32_t taps, unsigned n) {
  const uint32_t f = uint32_t(__builtin_parity(r & taps));
  return ((r << 1) | f) & ((1u << n) - 1);
}

std::vector<uint8_t> spec_lfsr_code(const LfsrProgram& p, unsigned length) {
  std::vector<uint8_t> chips(length);
  uint32_t a = p.a_init, b = p.b_init;
  for (unsigned j = 0; j < length; ++j) {
    chips[j] = uint8_t(((a >> (p.a_len - 1)) ^ (b >> (p.b_len - 1))) & 1);
    a = spec_lfsr_step(a, p.a_taps, p.a_len);
    b = spec_lfsr_step(b, p.b_taps, p.b_len);
  }
  return chips;
}

int spec_subcarrier(const ChanSetup& c, uint32_t u) {
  if (!c.boc) return 1;
  if (!c.boc_cos) return ((uint64_t(c.boc_ratio) * u) >> 32) & 1 ? -1 : 1;
  const unsigned q = unsigned((2 * uint64_t(c.boc_ratio) * u) >> 32) & 3;
  return (q == 0 || q == 3) ? 1 : -1;
}

struct RefChannel {
  ChanSetup c;
  std::vector<uint8_t> primary[2], secondary[2];
  unsigned symbol_periods = 1;
};

struct RefDump {
  uint64_t t;
  int32_t si, sq;
  unsigned periods;
  bool partial;
};

// Prompt sums of component 0 and component 1 (pair mode) from the start
// sample up to sample end, with the dumps whose epoch falls at end included
void spec_correlate(const RefChannel& r, const std::function<Sample(uint64_t)>& sample, uint64_t first, uint64_t end,
                    std::vector<RefDump> dumps[2]) {
  const ChanSetup& c = r.c;
  const int comps = c.pair ? 2 : 1;
  const unsigned length[2] = {c.M, c.D};
  uint32_t phi = c.carr_phase, frac = c.code_frac;
  unsigned chip = c.chip, sec[2] = {c.sec0, c.sec1}, m[2] = {c.m0, c.m1}, periods[2] = {0, 0};
  uint32_t si[2] = {0, 0}, sq[2] = {0, 0};
  bool opening[2] = {true, true}, epoch = false;
  for (uint64_t n = first; n <= end; ++n) {
    if (epoch) {
      epoch = false;
      for (int k = 0; k < comps; ++k) {
        sec[k] = (sec[k] + 1) % c.sec_len[k];
        ++periods[k];
        if (++m[k] == length[k]) {
          dumps[k].push_back({n, int32_t(si[k]), int32_t(sq[k]), periods[k], opening[k]});
          m[k] = 0;
          si[k] = sq[k] = 0;
          periods[k] = 0;
          opening[k] = false;
        }
      }
    }
    if (n == end) break;
    const Sample x = sample(n);
    const unsigned k = phi >> 29;
    const int li = 2 * x.i + 1, lq = 2 * x.q + 1;
    const int iw = li * kPhaseC[k] + lq * kPhaseS[k];
    const int qw = lq * kPhaseC[k] - li * kPhaseS[k];
    const int sub = spec_subcarrier(c, frac);
    for (int comp = 0; comp < comps; ++comp) {
      const int value = (r.primary[comp][chip] ^ r.secondary[comp][sec[comp]]) ? -1 : 1;
      si[comp] += uint32_t(iw * value * sub);
      sq[comp] += uint32_t(qw * value * sub);
    }
    phi += c.carr_rate;
    const uint64_t next = uint64_t(frac) + c.code_rate;
    frac = uint32_t(next);
    if (next >> 32 && ++chip == c.L) {
      chip = 0;
      epoch = true;
    }
  }
}

// Symbol records of a source whose buffer runs from its first dump
std::vector<Record> spec_symbols(const RefChannel& r, const std::vector<RefDump>& dumps, uint8_t session) {
  std::vector<Record> out;
  bool running = false;
  uint32_t si = 0, sq = 0, count = 0;
  unsigned periods = 0;
  uint64_t start = 0;
  for (const RefDump& d : dumps) {
    if (!running) {
      running = true;
      start = d.t;
      continue;
    }
    if (d.partial) continue;
    si += uint32_t(d.si);
    sq += uint32_t(d.sq);
    periods += d.periods;
    if (periods < r.symbol_periods) continue;
    Record rec;
    rec.w[0] = kRecSymbol | (uint64_t(r.c.ch) << 8) | (uint64_t(session) << 16) | (uint64_t(r.c.pair) << 24) |
               (uint64_t(count) << 32);
    rec.w[1] = start & kSidxMask;
    rec.w[2] = si | (uint64_t(sq) << 32);
    rec.w[3] = periods;
    out.push_back(rec);
    ++count;
    si = sq = 0;
    periods = 0;
    start = d.t;
  }
  return out;
}

// =============================================================================
// Prompt and data sums of every code family against the symbol records
// =============================================================================
void t_spec_prompt(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 521, 2.0);
  src.set_random_uniform(true);
  b.source = &src;
  std::vector<Sample> raw;
  b.on_instant = [&raw](const Sample* s) { raw.push_back(s[0]); };
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t n0 = stream_start_reg(b, 0);
  const uint64_t w = b.rd(s_reg(0, kSBlock));

  const LfsrProgram short_a = {0x60, 0x14, 0x55, 0x13, 7, 5};      // 7 and 5 stages
  const LfsrProgram short_b = {0x60, 0x14, 0x2a, 0x07, 7, 5};
  const LfsrProgram wide = {0x3802, 0x1, 0x1234, 0x1, 14, 1};      // 14 stages and a single stage
  uint32_t next_mem = 4000, next_sec = 15000;
  auto memory = [&](RefChannel& r, int comp, unsigned seed) {
    r.c.memory[comp] = true;
    r.c.mem_base[comp] = next_mem;
    r.primary[comp] = random_code(r.c.L, seed);
    e.load_bits(next_mem, r.primary[comp]);
    next_mem += (r.c.L + 63) / 64;
  };
  auto lfsr = [](RefChannel& r, int comp, const LfsrProgram& p) {
    r.c.memory[comp] = false;
    r.c.lfsr[comp] = p;
    r.primary[comp] = spec_lfsr_code(p, r.c.L);
  };
  auto secondary = [&](RefChannel& r, int comp, unsigned length, unsigned seed) {
    r.c.sec_len[comp] = length;
    r.c.sec_base[comp] = next_sec;
    r.secondary[comp] = random_code(length, seed);
    e.load_bits(next_sec, r.secondary[comp]);
    next_sec += (length + 63) / 64;
  };

  std::vector<RefChannel> refs(8);
  for (int k = 0; k < 8; ++k) {
    ChanSetup& c = refs[k].c;
    c.ch = k;
    c.at_block = true;
    c.start_block = uint32_t(w + 1);
    c.chip = 3 + 2 * k;
    c.code_frac = 0x9e3779b9u * uint32_t(k + 1);
    c.carr_phase = 0x61c88647u * uint32_t(k + 3);
    c.carr_rate = uint32_t(int32_t(0x01234567) * (k % 2 ? -1 : 1) / (k + 1));
    c.lfsr[0] = c.lfsr[1] = short_a;
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.sec_len[0] = c.sec_len[1] = 1;
    refs[k].secondary[0] = refs[k].secondary[1] = {0};
  }
  // GPS C/A of PRN 5 against its own generator, 20 zero secondary chips
  {
    RefChannel& r = refs[0];
    r.c.L = 1023;
    lfsr(r, 0, gps_ca_program(5));
    r.c.lfsr[1] = r.c.lfsr[0];
    r.c.sec_len[0] = 20;
    r.secondary[0].assign(20, 0);
    r.c.code_rate = 0x7fe01234u;
    r.c.carr_rate = hz_to_rate(1234.0);
  }
  // Short LFSR with a secondary code of seven chips
  refs[1].c.L = 100;
  lfsr(refs[1], 0, short_a);
  secondary(refs[1], 0, 7, 531);
  refs[1].c.sec0 = 3;
  refs[1].c.code_rate = 0x7a3c1235u;
  // Memory code across two words, two-period integrations
  refs[2].c.L = 100;
  memory(refs[2], 0, 532);
  secondary(refs[2], 0, 4, 533);
  refs[2].c.M = 2;
  refs[2].c.sec0 = 1;
  refs[2].c.m0 = 1;
  refs[2].c.code_rate = 0x60001111u;
  refs[2].symbol_periods = 2;
  // Sine BOC of ratio 2 on 14 and 1 stages, one inverting secondary chip
  refs[3].c.L = 61;
  lfsr(refs[3], 0, wide);
  refs[3].c.boc = true;
  refs[3].c.boc_ratio = 2;
  refs[3].c.sec_base[0] = next_sec;
  refs[3].secondary[0] = {1};
  e.load_bits(next_sec++, refs[3].secondary[0]);
  refs[3].c.code_rate = 0x41234567u;
  // Cosine BOC of ratio 3 on a memory code
  refs[4].c.L = 77;
  memory(refs[4], 0, 534);
  refs[4].c.boc = refs[4].c.boc_cos = true;
  refs[4].c.boc_ratio = 3;
  secondary(refs[4], 0, 5, 535);
  refs[4].c.code_rate = 0x55555555u;
  // Pair: LFSR pilot, memory data with its own secondary code and D = 2
  refs[5].c.L = 90;
  refs[5].c.pair = true;
  lfsr(refs[5], 0, short_a);
  memory(refs[5], 1, 536);
  secondary(refs[5], 0, 4, 537);
  secondary(refs[5], 1, 6, 538);
  refs[5].c.D = 2;
  refs[5].c.sec1 = 2;
  refs[5].c.m1 = 0;
  refs[5].c.code_rate = 0x80000001u;
  refs[5].symbol_periods = 2;
  // Pair with sine BOC of ratio 1: memory pilot, LFSR data
  refs[6].c.L = 64;
  refs[6].c.pair = true;
  refs[6].c.boc = true;
  refs[6].c.boc_ratio = 1;
  memory(refs[6], 0, 539);
  lfsr(refs[6], 1, short_b);
  secondary(refs[6], 0, 3, 540);
  refs[6].c.sec_base[1] = next_sec;
  refs[6].secondary[1] = {1};
  e.load_bits(next_sec++, refs[6].secondary[1]);
  refs[6].c.code_rate = 0x33333333u;
  // Shortest code with the longest secondary code and 16-period integrations
  refs[7].c.L = 5;
  lfsr(refs[7], 0, short_b);
  secondary(refs[7], 0, 1024, 541);
  refs[7].c.M = 16;
  refs[7].c.sec0 = 37;
  refs[7].c.m0 = 37 % 16;
  refs[7].c.code_rate = 0xf0000000u;
  refs[7].symbol_periods = 16;

  for (RefChannel& r : refs) {
    r.c.chip %= r.c.L;
    r.c.loop_lock = still_loop(r.symbol_periods);
    // SYNC_MODE 3 acts as 0, so this buffer too runs from the first dump
    if (r.c.ch == 1) r.c.loop_lock[9] |= 3;
    e.configure(r.c);
    e.start(r.c);
  }
  e.feed(16 * 1024);
  e.quiesce();
  const uint64_t end = b.rd(s_reg(0, kSBlock)) * 1024;
  e.finish();
  b.on_instant = nullptr;

  auto sample = [&](uint64_t s) {
    expect(n0 + s < raw.size(), "stream sample " + std::to_string(s) + " beyond the instants driven");
    return raw[n0 + s];
  };
  unsigned bad = 0;
  for (const RefChannel& r : refs) {
    std::vector<RefDump> dumps[2];
    spec_correlate(r, sample, (w + 1) * 1024, end, dumps);
    const auto exp = spec_symbols(r, dumps[r.c.pair ? 1 : 0], 1);
    const auto got = channel_records(e.symbol_log, kRecSymbol, r.c.ch);
    unsigned differ = 0;
    for (size_t k = 0; k < std::min(exp.size(), got.size()); ++k) {
      if (exp[k].w == got[k].w) continue;
      if (differ++ < 3) {
        std::printf("ch %d symbol %zu:%s\n", r.c.ch, k, Env::diff(exp[k], got[k]).c_str());
      }
    }
    std::printf("ch %d L %u %s: %zu symbol records, %zu from the specification, %u differ\n", r.c.ch, r.c.L,
                r.c.pair ? "pair" : "single", got.size(), exp.size(), differ);
    if (differ || exp.size() != got.size() || exp.size() < 3) ++bad;
  }
  expect(bad == 0, std::to_string(bad) + " channels' sums or dump samples differ from the specification");
}

// =============================================================================
// Lock detector reference from the lock unit section
// =============================================================================
struct LogTables {
  uint32_t lt[256], et[256];
  LogTables() {
    for (int m = 0; m < 256; ++m) {
      lt[m] = uint32_t(std::floor(65536.0 * std::log2(1.0 + (m + 0.5) / 256.0) + 0.5));
      et[m] = uint32_t(std::floor(32768.0 * std::pow(2.0, (m + 0.5) / 256.0) + 0.5));
    }
  }
  int64_t lg(unsigned __int128 x) const {
    int e = 127;
    while (!((x >> e) & 1)) --e;
    const unsigned m = e >= 8 ? unsigned(x >> (e - 8)) & 255 : unsigned(x << (8 - e)) & 255;
    return int64_t(e) * 65536 + lt[m];
  }
  unsigned __int128 ex(int64_t y) const {
    const int64_t j = y >> 16;
    const unsigned m = unsigned(y >> 8) & 255;
    return ((unsigned __int128)et[m] << j) >> 15;
  }
};

struct LockSettings {
  uint32_t threshold = 13107;
  unsigned filter = 3, count = 4, fll_shift = 2;
  uint32_t period_db = 0x1e00;
  unsigned avg = 3, prompt_shift = 2;
  uint32_t word(int k) const {
    if (k == 0) return threshold | (filter << 16) | (count << 20) | (fll_shift << 24);
    return period_db | (avg << 16) | (prompt_shift << 24);
  }
};

struct LockRef {
  LockSettings set;
  const LogTables* tab = nullptr;
  bool have_prev = false, filtered = false;
  int64_t ip = 0, qp = 0, fd = 0, fp = 0;
  unsigned phase_count = 0, freq_count = 0;
  bool pll = false, fll = false, slip = false;
  uint16_t cn0 = 0;
  int16_t pli = 0;
  unsigned window = 0, window_periods = 0;
  unsigned __int128 s2 = 0, s4 = 0;

  static int64_t sat16(int64_t v) { return std::clamp<int64_t>(v, -32768, 32767); }
  static unsigned step(unsigned c, bool up, unsigned n) { return up ? std::min(c + 1, n) : (c ? c - 1 : 0); }

  void dump(int32_t pi, int32_t pq, unsigned periods) {
    const unsigned n = set.count ? set.count : 1;
    const int64_t is = sat16(int64_t(pi) >> set.prompt_shift), qs = sat16(int64_t(pq) >> set.prompt_shift);
    const int64_t nbd = is * is - qs * qs, nbp = is * is + qs * qs;

    // Phase-lock indicator
    if (!filtered) {
      fd = nbd;
      fp = nbp;
      filtered = true;
    } else {
      fd += (nbd - fd) >> set.filter;
      fp += (nbp - fp) >> set.filter;
    }
    const bool above = (__int128)fd * 16384 > (__int128)set.threshold * fp;
    const bool pll_before = pll;
    phase_count = step(phase_count, above, n);
    if (phase_count == n) pll = true;
    if (phase_count == 0) pll = false;
    if (fd == 0 || fp == 0) {
      pli = 0;
    } else {
      const int64_t y = 14 * 65536 - (tab->lg(uint64_t(fp)) - tab->lg(uint64_t(fd < 0 ? -fd : fd)));
      const int64_t mag = y >= 0 ? int64_t(std::min<unsigned __int128>(tab->ex(y), 16384)) : 0;
      pli = int16_t(fd < 0 ? -mag : mag);
    }

    // Frequency lock and cycle slips
    if (have_prev) {
      const int64_t dot = ip * is + qp * qs, cross = ip * qs - qp * is;
      const int64_t adot = dot < 0 ? -dot : dot, across = cross < 0 ? -cross : cross;
      freq_count = step(freq_count, ((__int128)across << set.fll_shift) < adot, n);
      if (freq_count == n) fll = true;
      if (freq_count == 0) fll = false;
      if (across > adot && pll_before) slip = true;
    }
    have_prev = true;
    ip = is;
    qp = qs;

    // C/N0 over windows of equal periods
    const unsigned avg = std::clamp(set.avg, 1u, 10u);
    if (window && periods != window_periods) window = 0, s2 = s4 = 0;
    if (!window) window_periods = periods;
    s2 += uint64_t(nbp);
    s4 += (unsigned __int128)uint64_t(nbp) * uint64_t(nbp);
    if (++window < (1u << avg)) return;
    const __int128 m2 = __int128(s2 >> avg), m4 = __int128(s4 >> avg);
    const __int128 z = 2 * m2 * m2 - m4, d = m4 - m2 * m2;
    if (z <= 0) {
      cn0 = 0;
    } else if (d <= 0) {
      cn0 = 65535;
    } else {
      const int64_t lr = tab->lg((unsigned __int128)z) >> 1;
      const unsigned __int128 r = tab->ex(lr);
      const int64_t l = lr + tab->lg((unsigned __int128)m2 + r) - tab->lg((unsigned __int128)d) - tab->lg(window_periods);
      cn0 = uint16_t(std::clamp<int64_t>(((l * 197283) >> 24) + set.period_db, 0, 65535));
    }
    window = 0;
    s2 = s4 = 0;
  }

  // Lock fields of a measurement record: word 0 bits 63:24 less the tick
  // number, and the phase-lock indicator of word 5
  uint64_t word0() const {
    return (uint64_t(pll) << 24) | (uint64_t(fll) << 25) | (uint64_t(slip) << 28) | (uint64_t(cn0) << 32);
  }
};

// =============================================================================
// Lock detectors of open-loop channels against the measurement records
// =============================================================================
// Channels hold their rates, so each sees the signal's rotation that the
// test sets, and their prompts reach the test through symbol records of one
// dump each
void t_spec_lock(Env& e) {
  Bench& b = e.b();
  bringup(e);
  constexpr unsigned kL = 127, kM = 4;
  constexpr double kDumpSamples = 2.0 * kL * kM;
  SignalSource src(b.params, 551, 2.0);
  src.set_sample_rate(kFs);
  const uint32_t base_rate = 0x00123456u;
  std::vector<uint8_t> codes[3];
  for (int k = 0; k < 3; ++k) codes[k] = random_code(kL, 552 + k);
  auto signal = [&](int k, double cn0) {
    SignalSpec g;
    g.primary[0] = codes[k];
    g.cn0_dbhz = cn0;
    g.chips_per_sample = 0.5;
    g.code_phase = 17.25;
    g.doppler = base_rate / 4294967296.0;
    g.carr_phase = 0.3;
    g.data_bits.clear();
    return g;
  };
  b.source = &src;
  for (int k = 0; k < 3; ++k) e.load_bits(5000 + 2 * k, codes[k]);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t n0 = stream_start_reg(b, 0);
  const uint64_t w = b.rd(s_reg(0, kSBlock));
  const uint64_t start = n0 + (w + 1) * 1024;

  // Signal 1 turns by 0.15 cycle per dump from 30 dumps before the tick.
  // The signals join the noise once the channels' start is known.
  const uint64_t tick0 = (start + 150000) & ~uint64_t(7);
  SignalSpec stepped = signal(1, 52.0);
  stepped.step_at = tick0 - uint64_t(30 * kDumpSamples);
  stepped.doppler_step = 0.15 / kDumpSamples;
  src.add(signal(0, 52.0));
  src.add(stepped);
  src.add(signal(2, 41.0));
  e.ticks(tick0, 524288);

  struct LockCase {
    int signal;
    double cycles_per_dump, phase;
    LockSettings set;
  };
  std::vector<LockCase> cases(8);
  cases[1].cycles_per_dump = 0.04;
  cases[1].set.fll_shift = 1;
  cases[1].set.avg = 4;
  cases[2].cycles_per_dump = 0.04;
  cases[2].set.count = 2;
  cases[3].set = {13107, 0, 0, 0, 0x1e00, 0, 0};
  cases[3].phase = 0.1;
  cases[4].signal = 1;
  cases[4].set.filter = 2;
  cases[4].set.count = 3;
  cases[5].set.threshold = 16000;
  cases[5].set.filter = 1;
  cases[5].set.count = 2;
  cases[5].phase = 0.25;
  // Weak signal near the threshold, so the counters move both ways
  cases[6].signal = 2;
  cases[6].set = {11469, 1, 15, 7, 0x1f23, 2, 2};
  cases[7].signal = 2;
  cases[7].set = {8192, 0, 8, 3, 0x1e00, 5, 1};

  LogTables tables;
  std::vector<LockRef> refs(cases.size());
  for (size_t k = 0; k < cases.size(); ++k) {
    const LockCase& lc = cases[k];
    ChanSetup c;
    c.ch = int(k);
    c.L = kL;
    c.M = kM;
    c.memory[0] = true;
    c.mem_base[0] = 5000 + 2 * lc.signal;
    c.lfsr[1] = gps_ca_program(1);
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.sec_len[0] = c.sec_len[1] = 1;
    align(c, src, lc.signal, start);
    c.code_rate = 0x80000000u;
    c.carr_rate = base_rate + uint32_t(std::lround(lc.cycles_per_dump / kDumpSamples * 4294967296.0));
    const double phase = src.carrier_cycles(lc.signal, double(start)) + lc.phase;
    c.carr_phase = uint32_t(uint64_t(std::llround((phase - std::floor(phase)) * 4294967296.0)));
    c.at_block = true;
    c.start_block = uint32_t(w + 1);
    c.loop_lock = still_loop(kM);
    c.loop_lock[7] = lc.set.word(0);
    c.loop_lock[8] = lc.set.word(1);
    c.loop_lock[9] = 0;
    e.configure(c);
    e.start(c);
    refs[k].set = lc.set;
    refs[k].tab = &tables;
  }
  e.feed(tick0 + 10000 - b.pb_taken);
  e.finish();

  unsigned bad = 0, compared = 0, locked = 0, slips = 0, fll = 0;
  const std::vector<Record> meas = ring_records(e, 0);
  for (size_t k = 0; k < cases.size(); ++k) {
    const auto syms = channel_records(e.symbol_log, kRecSymbol, int(k));
    const auto ticks = channel_records(meas, kRecMeas, int(k));
    expect(syms.size() > 140 && ticks.size() == 1,
           "channel " + std::to_string(k) + " wrote " + std::to_string(syms.size()) + " symbol and " +
               std::to_string(ticks.size()) + " measurement records");
    LockRef& r = refs[k];
    size_t next = 0;
    for (const Record& m : ticks) {
      const uint64_t t = m.w[7] & kSidxMask;
      // Dump i closes symbol i at the first sample of symbol i + 1
      while (next + 1 < syms.size() && (syms[next + 1].w[1] & kSidxMask) <= t) {
        const Record& s = syms[next++];
        r.dump(int32_t(s.w[2]), int32_t(s.w[2] >> 32), unsigned(s.w[3] & 0x3ff));
      }
      expect(next + 1 < syms.size(), "channel " + std::to_string(k) + " has no symbol after its tick");
      const uint64_t exp0 = r.word0(), got0 = m.w[0] & 0x0000ffff7f000000ull;
      const uint16_t got_pli = uint16_t(m.w[5] >> 48);
      const bool ok = exp0 == got0 && got_pli == uint16_t(r.pli);
      std::printf("ch %zu tick %u: pll %d fll %d slip %d cn0 %5u pli %6d, record %s pli %6d%s\n", k,
                  unsigned(m.w[0] >> 48), r.pll, r.fll, r.slip, r.cn0, r.pli, hex(got0).c_str(), int16_t(got_pli),
                  ok ? "" : "  DIFFERS");
      ++compared;
      locked += r.pll;
      fll += r.fll;
      slips += r.slip;
      if (!ok) ++bad;
      r.slip = false;
    }
  }
  std::printf("%u measurement records compared: %u in phase lock, %u in frequency lock, %u with a cycle slip\n",
              compared, locked, fll, slips);
  expect(bad == 0, std::to_string(bad) + " measurement records' lock fields differ from the specification");
  expect(locked > 0 && locked < compared && fll > 0 && fll < compared && slips > 0 && compared == cases.size(),
         "the cases did not reach both states of pll_lock and fll_lock and a cycle slip");
}

// =============================================================================
// Loop filter reference for the FLL of stage 0 and the PLL of stage 1
// =============================================================================
constexpr int64_t kCordicAngle[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                      652,    326,   163,   81,    41,    20,   10,   5};

int16_t spec_cordic_angle(int64_t x, int64_t y, bool four_quadrant) {
  int64_t z0 = 0, z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z0 = four_quadrant ? (1 << 19) : 0;
  }
  for (int i = 0; i < 16; ++i) {
    const int64_t nx = y >= 0 ? x + (y >> i) : x - (y >> i);
    const int64_t ny = y >= 0 ? y - (x >> i) : y + (x >> i);
    z += y >= 0 ? kCordicAngle[i] : -kCordicAngle[i];
    x = nx;
    y = ny;
  }
  return int16_t(uint16_t(uint64_t((z0 + z + 8) >> 4)));
}

unsigned bit_length(uint64_t m) {
  unsigned n = 0;
  while (m >> n) ++n;
  return n;
}

uint64_t mulsh(uint64_t a, uint64_t b, unsigned s) {
  const unsigned __int128 v = ((unsigned __int128)a * b + ((unsigned __int128)1 << (s - 1))) >> s;
  return v > 0xffffffffu ? 0xffffffffu : uint64_t(v);
}

// Coefficient of one loop constant: C and the power of x already applied
uint64_t spec_coefficient(uint64_t cx, uint64_t n) {
  if (cx == 0) return 0;
  if (n == 0) return (uint64_t(1) << 48) - 1;
  return std::min<uint64_t>((uint64_t(1) << 48) - 1, (cx << 26) / n);
}

int64_t round_shift(__int128 v, unsigned s) { return int64_t((v + ((__int128)1 << (s - 1))) >> s); }

int64_t wrap48(int64_t v) { return int64_t(uint64_t(v) << 16) >> 16; }

struct LoopRef {
  // Settings: FLL_BW_PULL, and PLL_BW_PULL for a channel that leaves stage
  // 0 after one update
  unsigned M = 1, nc = 4092, tc = 1023, bandwidth = 0, pll_bandwidth = 0;
  bool third_order = false, pll_stage = false;
  uint32_t aid_scale = 0, carr_seed = 0, code_seed = 0;
  // State
  bool have_ref = false;
  unsigned updates = 0;
  int64_t ir = 0, qr = 0, acc = 0, vel = 0;

  // Carrier and code rate of the update made from one dump's prompt
  std::pair<uint32_t, uint32_t> update(int32_t pi, int32_t pq) {
    const bool stage1 = pll_stage && updates++ > 0;
    const uint64_t p = M, n = uint32_t(p * nc);
    auto scaled = [&](unsigned bw, uint64_t g) {
      return mulsh(std::min<uint64_t>(uint64_t(bw) * tc * p, 0xffffffffu), g, 24);
    };
    const uint64_t x = scaled(stage1 ? 0 : bandwidth, third_order ? 129786134u : 275146605u);
    const uint64_t x2 = mulsh(x, x, 30);
    const uint64_t kf1 = spec_coefficient(mulsh(third_order ? 1518270939u : 1073741824u, x, 30), n);
    const uint64_t kf2 = third_order ? spec_coefficient(mulsh(1073741824u, x2, 30), n) : 0;
    const uint64_t y = scaled(stage1 ? pll_bandwidth : 0, third_order ? 87682156u : 129786134u);
    const uint64_t y2 = mulsh(y, y, 30), y3 = mulsh(y2, y, 30);
    const uint64_t kp1 = spec_coefficient(mulsh(third_order ? 2576980378u : 1518270939u, y, 30), n);
    const uint64_t kp2 = spec_coefficient(mulsh(third_order ? 1181116006u : 1073741824u, y2, 30), n);
    const uint64_t kp3 = third_order ? spec_coefficient(mulsh(1073741824u, y3, 30), n) : 0;
    const int64_t ep = spec_cordic_angle(pi, pq, false);

    // Prompt taps stay below 2^22, so the update's own shift is zero
    expect(std::abs(int64_t(pi)) < (1 << 21) && std::abs(int64_t(pq)) < (1 << 21),
           "prompt " + std::to_string(pi) + ", " + std::to_string(pq) + " too large for an unshifted update");
    int64_t ef = 0;
    if (have_ref) {
      int64_t cross = ir * pq - qr * pi, dot = ir * pi + qr * pq;
      const unsigned s = std::max(0, int(bit_length(uint64_t(std::llabs(cross)) | uint64_t(std::llabs(dot)))) - 22);
      cross >>= s;
      dot >>= s;
      ef = spec_cordic_angle(dot, cross, false);
    }
    have_ref = true;
    ir = pi;
    qr = pq;

    acc = wrap48(acc + round_shift((__int128)kp3 * ep, 24) + round_shift((__int128)kf2 * ef, 24));
    vel = wrap48(vel + acc + round_shift((__int128)kp2 * ep, 24) + round_shift((__int128)kf1 * ef, 24));
    const int64_t out = wrap48(vel + round_shift((__int128)kp1 * ep, 24));
    const int32_t dc = int32_t(uint32_t(uint64_t(round_shift(out, 16))));
    const int64_t aid = round_shift((__int128)aid_scale * dc, 32);
    const int64_t c = int64_t(code_seed) + aid;
    return {carr_seed + uint32_t(dc), uint32_t(std::clamp<int64_t>(c, 0, 0xffffffffll))};
  }
};

// =============================================================================
// FLL and PLL pull-in: carrier and aided code rates against the loop arithmetic
// =============================================================================
// Three channels in stage 0 with the PLL and DLL off and two in stage 1 with
// the PLL alone, read back after every block. Their prompts come from symbol
// records of one dump each.
void t_spec_loop(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 571, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  struct LoopCase {
    int prn;
    double doppler, error;
    unsigned M, bandwidth;
    bool third_order, pll;
    uint32_t aid_scale;
  };
  constexpr int kChannels = 5;
  const LoopCase cases[kChannels] = {{7, 1200.0, 30.0, 1, 10 * 256, false, false, 2788943},
                                    {11, -800.0, -40.0, 2, 1664, false, false, 0x12345678u},
                                    {19, 300.0, 20.0, 1, 15 * 256, true, false, 2788943},
                                    {23, -1500.0, 4.0, 1, 15 * 256, false, true, 2788943},
                                    {29, 2500.0, -3.0, 1, 18 * 256, true, true, 2788943}};
  std::vector<Sat> sats;
  std::vector<LoopRef> refs(kChannels);
  for (int k = 0; k < kChannels; ++k) {
    Sat s = gps_sat(k, 0, cases[k].prn, cases[k].doppler, 100.0 + 300.0 * k, 50.0, cases[k].error);
    src.add(s.sig);
    sats.push_back(s);
  }
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t start = stream_start_reg(b, 0) + b.rd(s_reg(0, kSBlock)) * 1024;
  for (int k = 0; k < kChannels; ++k) {
    ChanSetup& c = sats[k].setup;
    const LoopCase& f = cases[k];
    c.M = f.M;
    align(c, src, k, start, 0.02);
    auto& w = c.loop_lock;
    w = gps_loop(4092, true, 255, 255, 0, f.M);
    w[0] = f.pll ? f.bandwidth : 0;
    w[1] = f.pll ? 0 : f.bandwidth;
    w[2] = 0;
    w[3] |= f.third_order ? 1u : 0u;
    w[5] = f.aid_scale;
    if (f.pll) w[6] = 1023u | (1u << 16) | (255u << 24);
    start_sat(e, sats[k]);
    LoopRef& r = refs[k];
    r.M = f.M;
    r.pll_stage = f.pll;
    r.bandwidth = f.pll ? 0 : f.bandwidth;
    r.pll_bandwidth = f.pll ? f.bandwidth : 0;
    r.third_order = f.third_order;
    r.aid_scale = f.aid_scale;
    r.carr_seed = c.carr_rate;
    r.code_seed = c.code_rate;
  }

  // Rates in the context after every block, repeats dropped
  std::vector<std::pair<uint32_t, uint32_t>> seen[kChannels];
  // 2,000 clocks take a block through the lanes and the loop processor
  for (int block = 0; block < 30; ++block) {
    e.feed(1024);
    b.run(2000);
    for (int k = 0; k < kChannels; ++k) {
      const auto rb = e.readback(k);
      const std::pair<uint32_t, uint32_t> rates{rb[2], rb[4]};
      if (seen[k].empty() || seen[k].back() != rates) seen[k].push_back(rates);
    }
  }
  e.finish();

  unsigned bad = 0;
  for (int k = 0; k < kChannels; ++k) {
    std::vector<std::pair<uint32_t, uint32_t>> exp{{refs[k].carr_seed, refs[k].code_seed}};
    for (const Record& s : channel_records(e.symbol_log, kRecSymbol, k)) {
      const auto rates = refs[k].update(int32_t(s.w[2]), int32_t(s.w[2] >> 32));
      if (exp.back() != rates) exp.push_back(rates);
    }
    bool ok = seen[k].size() >= 3 && seen[k].size() <= exp.size();
    for (size_t j = 0; ok && j < seen[k].size(); ++j) ok = seen[k][j] == exp[j];
    for (size_t j = 0; j < exp.size() && j < 12; ++j) {
      std::printf("ch %d update %2zu: carrier %08x code %08x, read back %s\n", k, j, exp[j].first, exp[j].second,
                  j < seen[k].size() ? (hex(seen[k][j].first) + " " + hex(seen[k][j].second)).c_str() : "-");
    }
    if (!ok) ++bad;
  }
  expect(bad == 0, std::to_string(bad) + " channels' loop rates differ from the loop filter arithmetic");
}

// =============================================================================
// NCO_WRITE: rates, code_step for one block and the pending result dropped
// =============================================================================
struct NcoState {
  unsigned __int128 code;              // epochs, chip and fraction in 2^-32 chip
  uint64_t carrier;                    // cycle count and phase
  uint32_t carr_rate, code_rate, code_step, status;
  uint64_t block;
};

NcoState nco_state(Env& e, int ch, unsigned length) {
  const auto r = e.readback(ch);
  NcoState s;
  s.code = (((unsigned __int128)r[7] * length + (r[5] & 0x3fff)) << 32) | r[3];
  s.carrier = (uint64_t(r[1]) << 32) | r[0];
  s.carr_rate = r[2];
  s.code_rate = r[4];
  s.code_step = r[11];
  s.status = r[10];
  s.block = r[8] | (uint64_t(r[9]) << 32);
  return s;
}

// A code period of one block, so each block ends with a loop result held
// for the next dispatch when the NCO write arrives
void t_spec_nco(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 581, 2.0);
  b.source = &src;
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  ChanSetup c = plain_channel(3);
  c.L = 255;
  c.chip = 200;
  c.code_rate = 0x3fc00000u;           // 255 chips in 1,024 samples
  c.carr_rate = 0x00345678u;
  c.loop_lock = still_loop(1);
  e.configure(c);
  e.start(c);
  e.feed(3 * 1024);
  e.quiesce();

  struct Write {
    uint32_t carr_rate, code_rate, code_step;
  };
  const Write writes[2] = {{0xffedcba9u, 0x3fc01234u, 0x00abcde3u}, {0x00012345u, 0x3fbfe000u, 0xff543210u}};
  for (const Write& w : writes) {
    const NcoState before = nco_state(e, 3, c.L);
    e.nco_write(3, w.carr_rate, w.code_rate, w.code_step);
    const NcoState written = nco_state(e, 3, c.L);
    expect(written.carr_rate == w.carr_rate && written.code_rate == w.code_rate && written.code_step == w.code_step,
           "NCO_WRITE read back rates " + hex(written.carr_rate) + ", " + hex(written.code_rate) + " and code_step " +
               hex(written.code_step));
    expect(((written.status >> 16) & 0xff) == (((before.status >> 16) + 1) & 0xff),
           "NCO_WRITE moved the generation from " + hex(before.status) + " to " + hex(written.status));

    // One block with the step, then one without
    const uint32_t step_rate = w.code_rate + uint32_t(int32_t(w.code_step) >> 10);
    e.feed(1024);
    e.quiesce();
    const NcoState one = nco_state(e, 3, c.L);
    e.feed(1024);
    e.quiesce();
    const NcoState two = nco_state(e, 3, c.L);
    const uint64_t carrier_step = uint64_t(int64_t(int32_t(w.carr_rate)) * 1024);
    std::printf("NCO_WRITE %s %s %s: code moved %s then %s, carrier %s then %s\n", hex(w.carr_rate).c_str(),
                hex(w.code_rate).c_str(), hex(w.code_step).c_str(), hex(uint64_t(one.code - before.code)).c_str(),
                hex(uint64_t(two.code - one.code)).c_str(), hex(one.carrier - before.carrier).c_str(),
                hex(two.carrier - one.carrier).c_str());
    expect(one.block == before.block + 1 && two.block == before.block + 2, "blocks did not follow the feed");
    expect(one.code - before.code == (unsigned __int128)step_rate * 1024,
           "code phase over the block after NCO_WRITE moved " + hex(uint64_t(one.code - before.code)) +
               ", expected 1,024 times c + (code_step >>> 10), " + hex(uint64_t(step_rate) * 1024));
    expect(one.code_step == 0 && one.code_rate == w.code_rate && one.carr_rate == w.carr_rate,
           "after the block: code_step " + hex(one.code_step) + ", rates " + hex(one.carr_rate) + " and " +
               hex(one.code_rate) + ", expected the written rates and no step");
    expect(two.code - one.code == (unsigned __int128)w.code_rate * 1024,
           "code phase of the next block moved " + hex(uint64_t(two.code - one.code)));
    expect(one.carrier - before.carrier == carrier_step && two.carrier - one.carrier == carrier_step,
           "carrier over the blocks after NCO_WRITE moved " + hex(one.carrier - before.carrier) + " and " +
               hex(two.carrier - one.carrier) + ", expected " + hex(carrier_step));
  }
  e.check_readback(3);
  e.finish();
  expect(e.symbol_seen >= 6, "only " + std::to_string(e.symbol_seen) + " dumps of the channel");
}

// =============================================================================
// Acquisition job checks: dwell speed, start lag and the order of reasons
// =============================================================================
void t_spec_acq_checks(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  SignalSource src(b.params, 561, 2.0);
  src.set_sample_rate(kFs8);
  b.source = &src;
  a.stream(0);
  e.feed(160 * 1024);
  b.run(500);
  const uint64_t w = b.rd(s_reg(0, kSBlock));
  expect(w == a.wblock(0) && w >= 159, "S_BLOCK " + std::to_string(w) + " but the model's write block is " +
                               std::to_string(a.wblock(0)));

  JobSpec ok;
  ok.size = 0;
  ok.k = 1;
  ok.bins = 3;
  ok.bin0 = -1;
  ok.ratio = ratio_for(1024, kFs8);
  ok.codes = {gps_code(1, 1), gps_code(2, 2)};

  // A streamed dwell keeps up when 5 (1 + HALF) ACQ_RATIO <= 2^35
  JobSpec dwell = ok;
  dwell.verify = true;
  dwell.half = true;
  dwell.vk = 65;
  dwell.ratio = 0xcccccccdu;
  JobSpec zero_code = dwell;
  zero_code.codes[1].cfg &= ~0x3fffu;

  struct Case {
    JobSpec job;
    unsigned reason;        // 0 when accepted
    std::string what;
  };
  std::vector<Case> cases;
  auto add = [&](JobSpec j, unsigned reason, const std::string& what) { cases.push_back({j, reason, what}); };
  add(dwell, 8, "half-block dwell of 65 blocks at ACQ_RATIO 0xCCCCCCCD");
  add(zero_code, 8, "reason 8 with a code of length 0");
  dwell.ratio = 0xccccccccu;
  add(dwell, 0, "half-block dwell of 65 blocks at ACQ_RATIO 0xCCCCCCCC");
  dwell.ratio = 0xffffffffu;
  dwell.vk = 64;
  add(dwell, 0, "half-block dwell of 64 blocks, VK N of 65,536");
  dwell.half = false;
  dwell.vk = 65;
  add(dwell, 0, "dwell of 65 blocks without HALF at ACQ_RATIO 0xFFFFFFFF");

  JobSpec j = ok;
  j.start_at = true;
  j.start = 1024 * (w - 158);
  add(j, 0, "start 158 blocks behind W");
  j.start = 1024 * (w - 158) - 1;
  add(j, 7, "start on the last sample of block W - 159");

  j = ok;
  j.codes_reg = 0;
  j.k = 0;
  j.ratio = 255;
  j.stream = 2;
  add(j, 1, "no codes, K of 0, ratio 255 and a stopped stream");
  j = ok;
  j.bins_reg = 0;
  j.ratio = 255;
  j.codes[0].cfg &= ~0x3fffu;
  add(j, 2, "no bins, ratio 255 and a code of length 0");
  j = ok;
  j.k = 0;
  j.ratio = 100;
  j.stream = 2;
  add(j, 4, "K of 0, ratio 100 and a stopped stream");
  j = ok;
  j.ratio = 255;
  j.stream = 2;
  add(j, 5, "ratio 255 and a stopped stream");
  j = ok;
  j.stream = 2;
  j.start_at = true;
  j.start = 0;
  j.codes[1] = boc_code(j.codes[1], 0, false);
  add(j, 6, "stopped stream, start far behind and BOC ratio 0");

  unsigned bad = 0;
  for (const Case& c : cases) {
    a.program(c.job);
    b.wr(kRegIrqStatus, 1u << kIrqAcq);
    b.wr(kAcq + kAcqStatus, kStEnds);
    const uint32_t job_before = (a.status() >> 16) & 0xff;
    const uint32_t st = a.go();
    const unsigned reason = (st & kStRefused) ? (st >> 8) & 0xff : 0;
    const bool busy = st & kStBusy;
    const uint32_t job_after = (st >> 16) & 0xff;
    bool good = c.reason ? (!busy && reason == c.reason && job_after == job_before)
                         : (busy && !(st & kStRefused) && job_after == ((job_before + 1) & 0xff));
    good = good && (b.rd(kRegIrqStatus) & (1u << kIrqAcq)) == (c.reason ? (1u << kIrqAcq) : 0u);
    std::printf("%-58s ACQ_STATUS %s, expected %s%s\n", c.what.c_str(), hex(st).c_str(),
                c.reason ? ("reason " + std::to_string(c.reason)).c_str() : "BUSY", good ? "" : "  WRONG");
    if (!good) ++bad;
    if (busy) {
      b.wr(kAcq + kAcqCmd, kCmdAbort);
      const uint32_t end = a.status();
      expect((end & kStAborted) && !(end & kStBusy), c.what + ": ABORT left ACQ_STATUS " + hex(end));
      b.run(3000);
      a.append(a.drain());
      expect(a.got().empty(), c.what + ": records of a job aborted before buffer full");
    }
  }
  expect(bad == 0, std::to_string(bad) + " job checks differ from the specification");
  e.finish();
}

// =============================================================================
// Registration
// =============================================================================
struct Register {
  Register() {
    auto& t = extra_tests();
    t["spec_cfg_limits"] = {t_spec_cfg_limits, 2000000};
    t["spec_start"] = {t_spec_start, 3000000};
    t["spec_prompt"] = {t_spec_prompt, 2000000};
    t["spec_lock"] = {t_spec_lock, 6000000};
    t["spec_loop"] = {t_spec_loop, 3000000};
    t["spec_nco"] = {t_spec_nco, 1000000};
    t["spec_acq_checks"] = {t_spec_acq_checks, 2000000};
  }
} register_spec_track_tests;

}  // namespace
}  // namespace dgn
