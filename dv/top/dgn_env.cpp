// =============================================================================
// dgn_env.cpp : test environment, channel setup and record checker
// =============================================================================
#include "dgn_env.h"

#include <cstdio>

namespace dgn {

static std::string hex(uint64_t v) {
  char b[32];
  std::snprintf(b, sizeof b, "0x%llx", (unsigned long long)v);
  return b;
}

std::array<uint32_t, 11> default_loop_lock(const ChanSetup&) { return std::array<uint32_t, 11>{}; }

// =============================================================================
// Bring-up
// =============================================================================
void Env::reset_all(uint64_t cycles) {
  b_.core_reset(true);
  b_.sample_reset(true);
  b_.run(cycles);
  b_.core_reset(false);
  b_.sample_reset(false);
  b_.run(20);
}

void Env::setup_rings(unsigned size_log2, bool writeback) {
  for (int r = 0; r < 2; ++r) {
    ring_log2[r] = size_log2;
    b_.wr(r_reg(r, kRCtrl), 0);
    b_.wr(r_reg(r, kRBaseLo), uint32_t(ring_base[r]));
    b_.wr(r_reg(r, kRBaseHi), uint32_t(ring_base[r] >> 32));
    b_.wr(r_reg(r, kRSize), size_log2);
    b_.wr(r_reg(r, kRCi), 0);
    b_.wr(r_reg(r, kRWbLo), uint32_t(ring_wb[r]));
    b_.wr(r_reg(r, kRWbHi), uint32_t(ring_wb[r] >> 32));
    b_.wr(r_reg(r, kRCtrl), 1u | (writeback ? 2u : 0u));
    ci[r] = 0;
  }
}

void Env::playback_mode(bool backpressure) { b_.wr(kRegCtrl, 1u | (backpressure ? 2u : 0u)); }

void Env::stream_enable(int s, bool mix, unsigned decim, unsigned shift, uint32_t mix_rate, uint32_t mix_phase) {
  b_.wr(s_reg(s, kSMixRate), mix_rate);
  b_.wr(s_reg(s, kSMixPhase), mix_phase);
  b_.wr(s_reg(s, kSCtrl), 1u | (mix ? 2u : 0u) | (decim << 2) | (shift << 4));
}

void Env::stream_disable(int s) { b_.wr(s_reg(s, kSCtrl), 0); }

void Env::ticks(uint64_t phase, uint32_t period) {
  b_.wr(kRegTickPeriod, period);
  b_.wr(kRegTickPhLo, uint32_t(phase));
  b_.wr(kRegTickPhHi, uint32_t(phase >> 32));
  b_.wr(kRegTbCtrl, 1);
}

void Env::blanking(int s, bool enable, unsigned threshold, unsigned pre, unsigned post) {
  b_.wr(blank_reg(s, kBlankExt), (pre & 15) | (post << 16));
  b_.wr(blank_reg(s, kBlankCtrl), (enable ? 1u : 0u) | ((threshold & 15) << 8));
}

void Env::histogram(int s, bool enable, unsigned length) {
  b_.wr(hist_reg(s, kHistCtrl), (enable ? 1u : 0u) | (length << 16));
}

HistRead Env::hist_read(int s, unsigned max_tries) {
  HistRead h;
  uint32_t before = 0, after = 0;
  for (unsigned k = 0; k < max_tries; ++k) {
    before = b_.rd(hist_reg(s, kHistStatus));
    for (unsigned w = 2; w < 12; ++w) h.word[w] = b_.rd(hist_reg(s, 4 * w));
    after = b_.rd(hist_reg(s, kHistStatus));
    if ((before & 0xffff) == (after & 0xffff)) {
      h.status = after;
      h.word[1] = after;
      return h;
    }
    ++h.retries;
  }
  fail("HIST_STATUS of stream " + std::to_string(s) + " changed across " + std::to_string(max_tries) +
       " reads in a row, last from " + hex(before) + " to " + hex(after) + ", INDEX_LO " + hex(b_.rd(kRegIndexLo)) +
       " with " + std::to_string(b_.pb_taken) + " beats taken");
}

void Env::check_hist(int s, const HistRead& h) {
  static const char* names[12] = {"HIST_CTRL", "HIST_STATUS", "HIST_START", "HIST_NEG", "HIST_I0", "HIST_I1",
                                  "HIST_I2",   "HIST_I3",     "HIST_Q0",    "HIST_Q1",  "HIST_Q2", "HIST_Q3"};
  const uint16_t windows = uint16_t(h.status);
  const auto& log = b_.model.hist_log(s);
  auto it = log.find(windows);
  if (it == log.end()) {
    mismatch("stream " + std::to_string(s) + " HIST_STATUS " + hex(h.status) + " names a window the model never completed");
    return;
  }
  if (((h.status >> 16) & 1) != 1) mismatch("stream " + std::to_string(s) + " HIST_STATUS.VALID clear with a held window");
  for (unsigned w = 2; w < 12; ++w) {
    const uint32_t exp = it->second.word(w);
    if (h.word[w] != exp) {
      mismatch("stream " + std::to_string(s) + " window " + std::to_string(windows) + " " + names[w] + " expected " +
               hex(exp) + " seen " + hex(h.word[w]));
    }
  }
}

// =============================================================================
// Code memory
// =============================================================================
void Env::codemem_write(uint32_t word, uint64_t value) {
  b_.wr(kRegCodemem + 8 * word, uint32_t(value));
  b_.wr(kRegCodemem + 8 * word + 4, uint32_t(value >> 32));
}

uint64_t Env::codemem_read(uint32_t word) {
  const uint64_t lo = b_.rd(kRegCodemem + 8 * word);
  const uint64_t hi = b_.rd(kRegCodemem + 8 * word + 4);
  return lo | (hi << 32);
}

void Env::load_bits(uint32_t base, const std::vector<uint8_t>& bits) {
  for (size_t w = 0; w * 64 < bits.size(); ++w) {
    uint64_t v = 0;
    for (size_t k = 0; k < 64 && w * 64 + k < bits.size(); ++k) v |= uint64_t(bits[w * 64 + k] & 1) << k;
    codemem_write(uint32_t(base + w), v);
  }
}

// =============================================================================
// Commands
// =============================================================================
int Env::command(int op, int ch, bool at_block) {
  const uint32_t v = uint32_t(op) | (uint32_t(ch) << 8) | (at_block ? 1u << 16 : 0u);
  const int r = b_.write(kRegCmd, v);
  if (r == kRespOkay) b_.model.reg_write(kRegCmd, v);
  return r;
}

void Env::configure(const ChanSetup& s) {
  uint32_t w[12];
  w[0] = uint32_t(s.stream) | (s.pair << 2) | (s.memory[0] << 3) | (s.memory[1] << 4) | (s.boc << 5) |
         (s.boc_cos << 6) | (s.boc_ratio << 7);
  w[1] = s.L | (s.M << 16) | (s.D << 24);
  w[2] = s.d1 | (s.d2 << 16);
  for (int k = 0; k < 2; ++k) {
    const LfsrProgram& p = s.lfsr[k];
    w[3 + 3 * k] = p.a_taps | (p.a_len << 16) | (p.b_len << 20);
    w[4 + 3 * k] = p.b_taps;
    w[5 + 3 * k] = p.a_init | (p.b_init << 16);
  }
  w[9] = s.mem_base[0] | (s.mem_base[1] << 16);
  w[10] = s.sec_base[0] | (s.sec_len[0] << 16);
  w[11] = s.sec_base[1] | (s.sec_len[1] << 16);
  for (int k = 0; k < 12; ++k) b_.wr(kRegShadow0 + 4 * k, w[k]);
  for (int k = 0; k < 11; ++k) b_.wr(kRegShadow0 + 4 * (21 + k), s.loop_lock[k]);
  const int r = command(kCmdConfigure, s.ch);
  expect(r == kRespOkay, "CONFIGURE write answered " + std::to_string(r));
}

void Env::start(const ChanSetup& s) {
  b_.wr(kRegShadow0 + 4 * 12, s.carr_rate);
  b_.wr(kRegShadow0 + 4 * 13, s.carr_phase);
  b_.wr(kRegShadow0 + 4 * 14, s.code_rate);
  b_.wr(kRegShadow0 + 4 * 15, s.code_frac);
  b_.wr(kRegShadow0 + 4 * 16, s.chip | (s.sec0 << 16));
  b_.wr(kRegShadow0 + 4 * 17, s.sec1 | (s.m0 << 16) | (s.m1 << 24));
  b_.wr(kRegShadow0 + 4 * 18, s.start_block);
  // Register states that produce chip i-1
  const unsigned steps = (s.chip + s.L - 1) % s.L;
  for (int k = 0; k < 2; ++k) {
    uint32_t v = 0;
    if (!s.memory[k]) {
      const LfsrProgram& p = s.lfsr[k];
      v = lfsr_advance(p.a_init, p.a_taps, p.a_len, steps) |
          (lfsr_advance(p.b_init, p.b_taps, p.b_len, steps) << 16);
    }
    b_.wr(kRegShadow0 + 4 * (19 + k), v);
  }
  const int r = command(kCmdStart, s.ch, s.at_block);
  expect(r == kRespOkay, "START write answered " + std::to_string(r));
}

void Env::stop(int ch) {
  const int r = command(kCmdStop, ch);
  expect(r == kRespOkay, "STOP write answered " + std::to_string(r));
}

void Env::nco_write(int ch, uint32_t carr_rate, uint32_t code_rate, uint32_t code_step) {
  b_.wr(kRegShadow0 + 4 * 12, carr_rate);
  b_.wr(kRegShadow0 + 4 * 14, code_rate);
  b_.wr(kRegShadow0 + 4 * 15, code_step);
  const int r = command(kCmdNcoWrite, ch);
  expect(r == kRespOkay, "NCO_WRITE write answered " + std::to_string(r));
}

std::array<uint32_t, 16> Env::readback(int ch) {
  b_.write(kRegIrqStatus, 1u << kIrqReadback);
  const int r = command(kCmdReadback, ch);
  expect(r == kRespOkay, "READBACK write answered " + std::to_string(r));
  uint32_t irq = 0;
  const uint64_t end = b_.cycle + 200000;
  do {
    irq = b_.rd(kRegIrqStatus);
    if (b_.cycle > end) fail("READBACK of channel " + std::to_string(ch) + " never completed");
  } while (!(irq & (1u << kIrqReadback)));
  const uint32_t st = b_.rd(kRegRbStatus);
  expect((st & 1) && ((st >> 8) & 0x7f) == uint32_t(ch),
         "RB_STATUS " + hex(st) + " after READBACK of channel " + std::to_string(ch));
  std::array<uint32_t, 16> w{};
  for (int k = 0; k < 16; ++k) w[k] = b_.rd(kRegRb0 + 4 * k);
  return w;
}

void Env::check_readback(int ch) {
  static const char* names[16] = {"carrier phase", "cycle count", "carrier rate", "chip fraction",
                                  "code rate", "chip/sec0", "sec1/m0/m1", "epoch count",
                                  "next block lo", "next block hi", "status", "code_step",
                                  "next tick lo", "next tick hi", "next tick num", "zero"};
  auto got = readback(ch);
  auto exp = b_.model.readback(ch);
  for (int k = 0; k < 16; ++k) {
    if (got[k] != exp[k]) {
      mismatch("readback ch " + std::to_string(ch) + " word " + std::to_string(k) + " (" + names[k] +
               ") expected " + hex(exp[k]) + " seen " + hex(got[k]));
    }
  }
}

// =============================================================================
// Traffic
// =============================================================================
void Env::feed(uint64_t instants, Bench::PbMode mode, uint64_t limit) {
  if (!step_channels.empty() && instants > 1024) {
    // Debug stepping: one block at a time, stop at the first readback mismatch
    const unsigned before = mismatches;
    uint64_t left = instants;
    while (left) {
      const uint64_t n = std::min<uint64_t>(left, 1024);
      std::vector<int> keep;
      keep.swap(step_channels);
      feed(n, mode, limit);
      quiesce();
      for (int c : keep) {
        if (b_.model.channel_active(c)) check_readback(c);
      }
      keep.swap(step_channels);
      left -= n;
      if (mismatches != before) {
        std::printf("STEP first divergence before input index %llu (model index %llu)\n",
                    (unsigned long long)b_.pb_taken, (unsigned long long)b_.model.index());
        fail("stepping stopped at the first divergence");
      }
    }
    return;
  }
  const uint64_t target = b_.pb_taken + instants;
  b_.pb_mode = mode;
  b_.pb_limit = target;
  b_.run_until([&] { return b_.pb_taken >= target; }, limit ? limit : instants * 64 + 200000,
               "playback of " + std::to_string(instants) + " instants");
  b_.pb_mode = Bench::PbMode::kOff;
}

void Env::quiesce(uint64_t limit) {
  b_.pb_mode = Bench::PbMode::kOff;
  b_.run(300);
  const uint64_t end = b_.cycle + limit;
  // Lanes idle and the command queue empty over a window
  uint32_t last = b_.rd(kRegUtilBusyLo);
  unsigned stable = 0;
  while (stable < 2) {
    b_.run(2000);
    const uint32_t now = b_.rd(kRegUtilBusyLo);
    const bool empty = (b_.rd(kRegCmdqStatus) >> 8) & 1;
    stable = (now == last && empty) ? stable + 1 : 0;
    last = now;
    if (b_.cycle > end) fail("quiesce: lanes never went idle");
  }
}

// =============================================================================
// Records
// =============================================================================
std::string Env::diff(const Record& exp, const Record& got) {
  std::string s;
  for (int k = 0; k < 8; ++k) {
    if (exp.w[k] != got.w[k]) {
      s += " w" + std::to_string(k) + " exp " + hex(exp.w[k]) + " got " + hex(got.w[k]) + ";";
    }
  }
  return s;
}

void Env::mismatch(const std::string& what) {
  if (mismatches < max_mismatch_report) std::printf("MISMATCH %s\n", what.c_str());
  ++mismatches;
}

void Env::check_record(int ring, const Record& r) {
  Model& m = b_.model;
  const int type = r.type();
  const int ch = r.channel();
  auto compare = [&](std::map<int, std::deque<Record>>& q, const char* kind) {
    auto& dq = q[ch];
    if (dq.empty()) {
      if (prefix_channels.count(ch)) return;
      mismatch(std::string("unexpected ") + kind + " record ch " + std::to_string(ch) + ": " + r.str());
      return;
    }
    Record exp = dq.front();
    dq.pop_front();
    const Record& got = r;
    if (exp.w != got.w) mismatch(std::string(kind) + " record ch " + std::to_string(ch) + ":" + diff(exp, got));
  };
  if (ring == 1) {
    if (type != kRecSymbol) {
      mismatch("record type " + std::to_string(type) + " in the symbol ring: " + r.str());
      return;
    }
    ++symbol_seen;
    symbol_log.push_back(r);
    compare(m.symbols, "symbol");
    return;
  }
  // Tick numbers start at zero again when ticks are enabled again, which a
  // marked number with another input index shows
  if (type == kRecMeas || type == kRecMarker) {
    const uint16_t num = uint16_t(r.w[0] >> 48);
    auto ti = tick_index_.find(num);
    if (ti != tick_index_.end() && ti->second != (r.w[1] & kSidxMask) && marked_.count(num)) {
      tick_index_.clear();
      tick_count_.clear();
      marked_.clear();
    }
  }
  switch (type) {
    case kRecMeas: {
      ++meas_seen;
      const uint16_t num = uint16_t(r.w[0] >> 48);
      if (marked_.count(num)) mismatch("measurement record of tick " + std::to_string(num) + " after its marker");
      tick_count_[num]++;
      if (check_invariants) invariants(r);
      compare(m.meas, "measurement");
      break;
    }
    case kRecMarker: {
      ++marker_seen;
      const uint16_t num = uint16_t(r.w[0] >> 48);
      const unsigned written = unsigned((r.w[0] >> 32) & 0xffff);
      if (written != tick_count_[num]) {
        mismatch("marker of tick " + std::to_string(num) + " counts " + std::to_string(written) +
                 " records but " + std::to_string(tick_count_[num]) + " preceded it");
      }
      if (!marked_.empty() && marked_.count(uint16_t(num - 1)) == 0) {
        mismatch("marker of tick " + std::to_string(num) + " out of order");
      }
      auto ti = tick_index_.find(num);
      if (ti != tick_index_.end() && ti->second != (r.w[1] & kSidxMask)) {
        mismatch("marker of tick " + std::to_string(num) + " names input index " + hex(r.w[1]) +
                 " but its records name " + hex(ti->second));
      }
      tick_index_.emplace(num, r.w[1] & kSidxMask);
      marked_.insert(num);
      if ((r.w[0] >> 8) & 0xffff) {
        std::printf("NOTE marker word 0 bits 23:8 are %s (channel and session of a marker are not defined)\n",
                    hex((r.w[0] >> 8) & 0xffff).c_str());
      }
      if (m.markers.empty()) {
        mismatch("unexpected marker record: " + r.str());
        return;
      }
      Record exp = m.markers.front();
      m.markers.pop_front();
      Record got = r;
      got.w[0] &= ~uint64_t(0xffff00);
      if (exp.w != got.w) mismatch("marker record:" + diff(exp, got));
      break;
    }
    case kRecError: {
      ++error_seen;
      const unsigned code = unsigned((r.w[0] >> 24) & 0xff);
      if (allow_overrun_errors && (code == kErrOverrunDispatch || code == kErrOverrunRead)) {
        ++overrun_errors_seen;
        break;
      }
      compare(m.errors, "error");
      break;
    }
    default:
      mismatch("record type " + std::to_string(type) + " in the measurement ring: " + r.str());
  }
}

void Env::reset_checker() {
  tick_index_.clear();
  tick_count_.clear();
  marked_.clear();
  ci[0] = ci[1] = 0;
  meas_seen = marker_seen = error_seen = symbol_seen = 0;
  symbol_log.clear();
}

void Env::invariants(const Record& r) {
  Model& m = b_.model;
  const int ch = r.channel();
  const uint16_t num = uint16_t(r.w[0] >> 48);
  const uint64_t tidx = r.w[1] & kSidxMask;

  // Every record of one tick names one input index
  auto ti = tick_index_.find(num);
  if (ti == tick_index_.end()) {
    tick_index_[num] = tidx;
  } else if (ti->second != tidx) {
    mismatch("tick " + std::to_string(num) + " records name input indices " + hex(ti->second) + " and " + hex(tidx));
  }
  if (ch >= b_.params.channels) return;
  if (uint8_t(r.w[0] >> 16) != m.channel_session(ch)) return;

  // Stream sample index of the tick
  const unsigned s = m.channel_stream(ch);
  const uint64_t sidx = r.w[7] & kSidxMask;
  const uint64_t exp_sidx = (tidx - m.stream_start(s)) >> m.stream_decim(s);
  if (sidx != exp_sidx) {
    mismatch("ch " + std::to_string(ch) + " tick " + std::to_string(num) + " stream index " + hex(sidx) +
             " but (T - n0) >> DECIM is " + hex(exp_sidx));
  }

  // NCO phases equal the start values plus the programmed increments and
  // the half-cycle steps. A step is added before the first sample of its
  // block, so a tick on that sample carries it.
  const auto& log = m.rate_log(ch);
  unsigned __int128 carr = m.channel_start_phase(ch);
  unsigned __int128 code = (unsigned __int128)m.channel_start_chip(ch) << 32 | m.channel_start_frac(ch);
  for (size_t k = 0; k < log.size(); ++k) {
    const uint64_t first = log[k].first_sidx;
    if (first > sidx) break;
    carr += log[k].carr_step;
    if (first == sidx) break;
    const uint64_t last = (k + 1 < log.size()) ? std::min<uint64_t>(log[k + 1].first_sidx, sidx) : sidx;
    const uint64_t n = last - first;
    carr += (unsigned __int128)(__int128(int32_t(log[k].carr_rate)) * __int128(n));
    code += (unsigned __int128)log[k].code_rate_eff * n;
  }
  const uint64_t carr64 = uint64_t(carr);
  const uint64_t got_carr = r.w[2];
  if (carr64 != got_carr) {
    mismatch("ch " + std::to_string(ch) + " tick " + std::to_string(num) + " carrier (C, phi) " + hex(got_carr) +
             " but start plus rates gives " + hex(carr64));
  }
  const unsigned L = m.channel_code_len(ch);
  const unsigned __int128 chips = code >> 32;
  const uint64_t exp_chip = uint64_t(chips % L);
  const uint32_t exp_epoch = uint32_t(uint64_t(chips / L));
  const uint32_t got_frac = uint32_t(r.w[4]);
  const uint64_t got_chip = (r.w[4] >> 32) & 0x3fff;
  const uint32_t got_epoch = uint32_t(r.w[6]);
  if (got_frac != uint32_t(code) || got_chip != exp_chip || got_epoch != exp_epoch) {
    mismatch("ch " + std::to_string(ch) + " tick " + std::to_string(num) + " code position (epoch " +
             std::to_string(got_epoch) + ", chip " + std::to_string(got_chip) + ", frac " + hex(got_frac) +
             ") but start plus rates gives (" + std::to_string(exp_epoch) + ", " + std::to_string(exp_chip) + ", " +
             hex(uint32_t(code)) + ")");
  }
}

void Env::drain(uint64_t settle) {
  b_.run(settle);
  for (int r = 0; r < 2; ++r) {
    const uint32_t pi = b_.rd(r_reg(r, kRPi));
    const uint32_t size = 1u << ring_log2[r];
    expect(pi - ci[r] <= size, "ring " + std::to_string(r) + " PI " + std::to_string(pi) + " beyond CI " +
                                   std::to_string(ci[r]) + " plus size");
    while (ci[r] != pi) {
      Record rec;
      const uint64_t a = ring_base[r] + 64ull * (ci[r] & (size - 1));
      for (int k = 0; k < 8; ++k) rec.w[k] = b_.axi.read64(a + 8 * k);
      check_record(r, rec);
      ++ci[r];
    }
    b_.write(r_reg(r, kRCi), ci[r]);
  }
}

void Env::finish(uint64_t settle) {
  quiesce();
  drain(settle);
  drain(settle);
  Model& m = b_.model;
  for (int r = 0; r < 2; ++r) {
    const uint64_t wb = b_.axi.read64(ring_wb[r]);
    if (uint32_t(wb) != ci[r] || (wb >> 32) != 0) {
      mismatch("ring " + std::to_string(r) + " PI write-back holds " + hex(wb) + " but PI is " + std::to_string(ci[r]));
    }
  }
  auto left = [&](std::map<int, std::deque<Record>>& q, const char* kind) {
    for (auto& kv : q) {
      if (kv.second.empty() || prefix_channels.count(kv.first)) continue;
      mismatch(std::to_string(kv.second.size()) + " expected " + kind + " records of ch " +
               std::to_string(kv.first) + " never written, first: " + kv.second.front().str());
    }
  };
  left(m.meas, "measurement");
  left(m.errors, "error");
  left(m.symbols, "symbol");
  if (!m.markers.empty()) {
    mismatch(std::to_string(m.markers.size()) + " expected markers never written, first: " +
             m.markers.front().str());
  }
  // Channel status and interrupt status against what was written
  if (prefix_channels.empty()) {
    uint32_t active[4] = {};
    for (int c = 0; c < b_.params.channels; ++c) {
      const uint32_t exp = m.ch_status(c);
      const uint32_t got = b_.rd(kRegChStatus0 + 4 * c);
      if (got != exp) mismatch("CH_STATUS of ch " + std::to_string(c) + " is " + hex(got) + " expected " + hex(exp));
      if (exp & 1) active[c / 32] |= 1u << (c % 32);
    }
    for (int k = 0; k < 4; ++k) {
      const uint32_t got = b_.rd(kRegActive0 + 4 * k);
      if (got != active[k]) mismatch("ACTIVE" + std::to_string(k) + " is " + hex(got) + " expected " + hex(active[k]));
    }
  }
  const uint32_t irq = b_.rd(kRegIrqStatus);
  if (meas_seen + error_seen + marker_seen && !(irq & (1u << kIrqMeas))) mismatch("IRQ_MEAS not set after records");
  if (symbol_seen && !(irq & (1u << kIrqSym))) mismatch("IRQ_SYM not set after symbol records");
  if (marker_seen && !(irq & (1u << kIrqMarker))) mismatch("IRQ_MARKER not set after markers");
  const uint32_t en = b_.rd(kRegIrqEnable);
  b_.run(2);
  if (bool(b_.top->o_irq) != bool(irq & en & b_.rd(kRegIrqStatus))) {
    mismatch("o_irq does not follow IRQ_STATUS & IRQ_ENABLE");
  }

  std::printf("records: %llu measurement, %llu marker, %llu error, %llu symbol; %llu bursts, max outstanding %u\n",
              (unsigned long long)meas_seen, (unsigned long long)marker_seen, (unsigned long long)error_seen,
              (unsigned long long)symbol_seen, (unsigned long long)b_.axi.bursts, b_.axi.max_outstanding);
  expect(mismatches == 0, std::to_string(mismatches) + " mismatches against the model");
}

std::map<std::string, ExtraTest>& extra_tests() {
  static std::map<std::string, ExtraTest> tests;
  return tests;
}

}  // namespace dgn
