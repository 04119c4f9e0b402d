// =============================================================================
// dgn_model.cpp : bit-exact transaction-level model of dgn_top
// =============================================================================
#include "dgn_model.h"

#include "dgn_lockloop.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace dgn {

namespace {

constexpr uint32_t kRegCtrl      = 0x00008;
constexpr uint32_t kRegStream0   = 0x00100;
constexpr uint32_t kRegRing0     = 0x00200;
constexpr uint32_t kRegBlank0    = 0x00C00;
constexpr uint32_t kRegHist0     = 0x00D00;
constexpr unsigned kBlankDelay   = 15;
constexpr uint64_t kPostMax      = 65535;
constexpr uint32_t kRegTbCtrl    = 0x00300;
constexpr uint32_t kRegTickPer   = 0x00304;
constexpr uint32_t kRegTickPhLo  = 0x00308;
constexpr uint32_t kRegTickPhHi  = 0x0030C;
constexpr uint32_t kRegShadow0   = 0x00400;
constexpr uint32_t kRegCmd       = 0x00480;
constexpr uint32_t kRegCodemem   = 0x80000;
constexpr uint32_t kCodememWords = 16384;

int32_t sat(int32_t v, int bits) {
  const int32_t hi = (1 << (bits - 1)) - 1;
  const int32_t lo = -(1 << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

// Magnitude of a raw code, sign apart
unsigned magnitude(int x) { return unsigned(x >= 0 ? x : -1 - x); }

}  // namespace

uint32_t lfsr_step(uint32_t state, uint32_t taps, int stages) {
  const uint32_t mask = (1u << stages) - 1;
  const uint32_t f = __builtin_parity(state & taps & mask);
  return ((state << 1) | f) & mask;
}

std::string Record::str() const {
  std::ostringstream os;
  char buf[32];
  for (int k = 0; k < 8; ++k) {
    std::snprintf(buf, sizeof buf, "%016llx", (unsigned long long)w[k]);
    os << (k ? " " : "") << buf;
  }
  return os.str();
}

// =============================================================================
// Construction and register writes
// =============================================================================
Model::Model(const Params& p) : p_(p) { reset(); }

void Model::reset() {
  index_ = 0;
  st_.assign(p_.streams, Stream{});
  ch_.assign(p_.channels, Chan{});
  shadow_.fill(0);
  codemem_.assign(kCodememWords, 0);
  codemem_low_ = 0;
  tick_en_ = false;
  tick_period_ = 0;
  tick_step_ = 0;
  tick_phase_ = 0;
  tick_next_ = 0;
  tick_next_num_ = 0;
  marked_valid_ = false;
  marked_index_ = 0;
  waits_.clear();
  ring_.fill(Ring{});
  idle_reads_.clear();
  write_log.clear();
  meas.clear();
  errors.clear();
  symbols.clear();
  markers.clear();
  meas_total = marker_total = error_total = symbol_total = 0;
  lock_own_ = std::make_unique<SpecLock>(p_.channels, &codemem_);
  loop_own_ = std::make_unique<SpecLoop>(p_.channels);
  lock_ = lock_own_.get();
  loop_ = loop_own_.get();
}

void Model::reg_write(uint32_t addr, uint32_t data) {
  write_log.push_back(WriteLogEntry{index_, addr, data});
  if (addr >= kRegCodemem && addr < kRegCodemem + 0x20000) {
    const uint32_t off = addr - kRegCodemem;
    const uint32_t word = off >> 3;
    if (off & 4) {
      codemem_[word] = (uint64_t(data) << 32) | codemem_low_;
    } else {
      codemem_low_ = data;
    }
    return;
  }
  if (addr >= kRegStream0 && addr < kRegStream0 + 0x20 * uint32_t(p_.streams)) {
    const int s = int((addr - kRegStream0) >> 5);
    const uint32_t reg = (addr - kRegStream0) & 0x1f;
    Stream& st = st_[s];
    if (reg == 0x0) {
      stream_ctrl_write(s, data);
    } else if (reg == 0x4) {
      st.mix_rate = data;
    } else if (reg == 0x8) {
      if (!st.enabled) st.mix_phase = data;
    }
    return;
  }
  if (addr >= kRegBlank0 && addr < kRegBlank0 + 0x10 * uint32_t(p_.streams)) {
    Stream& st = st_[(addr - kRegBlank0) >> 4];
    const uint32_t reg = addr & 0xf;
    if (reg == 0x0) {
      if (!st.enabled) st.blank_en = data & 1;
      st.threshold = (data >> 8) & 15;
    } else if (reg == 0x4) {
      st.pre = data & 15;
      st.post = data >> 16;
    }
    return;
  }
  if (addr >= kRegHist0 && addr < kRegHist0 + 0x40 * uint32_t(p_.streams) && (addr & 0x3f) == 0) {
    Stream& st = st_[(addr - kRegHist0) >> 6];
    const bool en = data & 1;
    if (en && !st.hist_en) {
      st.hist_held = Hist{};
      st.hist_valid = false;
      st.hist_log.clear();
    }
    // A window in progress runs on only while ENABLE stays 1
    if (!(en && st.hist_en)) st.hist_cur_n = 0;
    st.hist_en = en;
    st.hist_length = data >> 16;
    return;
  }
  if (addr >= kRegRing0 && addr < kRegRing0 + 0x40 * uint32_t(kRings)) {
    ring_write(int((addr - kRegRing0) >> 6), addr & 0x3f, data);
    return;
  }
  if (addr >= kRegShadow0 && addr < kRegShadow0 + 0x80) {
    shadow_[(addr - kRegShadow0) >> 2] = data;
    return;
  }
  switch (addr) {
    case kRegCmd:
      command(data);
      break;
    case kRegTbCtrl: {
      const bool en = data & 1;
      if (en && !tick_en_) {
        // Ticks still waiting are marked at once
        for (auto& w : waits_) {
          for (int m : w.set) {
            if (!w.latched[m]) w.missing[m] = true;
          }
          w.set.clear();
        }
        retire_markers();
        tick_step_ = tick_period_;
        tick_next_ = tick_phase_;
        tick_next_num_ = 0;
        marked_valid_ = false;
        tick_en_ = true;
        for (int c = 0; c < p_.channels; ++c) derive_tick(c);
      }
      tick_en_ = en;
      break;
    }
    case kRegTickPer:
      tick_period_ = data;
      break;
    case kRegTickPhLo:
      tick_phase_ = (tick_phase_ & ~uint64_t(0xffffffff)) | data;
      break;
    case kRegTickPhHi:
      tick_phase_ = (tick_phase_ & 0xffffffffull) | (uint64_t(data & 0xffff) << 32);
      break;
    default:
      break;
  }
}

// =============================================================================
// Front end and ring
// =============================================================================
void Model::stream_ctrl_write(int s, uint32_t data) {
  Stream& st = st_[s];
  const bool en = data & 1;
  if (!st.enabled) {
    st.mix_en = (data >> 1) & 1;
    st.decim = (data >> 2) & 3;
    st.shift = (data >> 4) & 15;
  }
  if (en && !st.enabled) {
    st.enabled = true;
    st.pending = true;
    st.started = false;
    // With blanking the start rule sees the instants as they leave the delay line
    const uint64_t next = st.blank_en ? (index_ >= kBlankDelay ? index_ - kBlankDelay : 0) : index_;
    st.n0 = (next + 7) & ~uint64_t(7);
  } else if (!en && st.enabled) {
    st.enabled = false;
    st.pending = false;
    // Channels of the stream leave ticks at or beyond the first incomplete block
    for (int c = 0; c < p_.channels; ++c) {
      if (ch_[c].active && ch_[c].cfg.stream == unsigned(s)) tick_leave(c, true);
    }
  }
}

void Model::instant(const Sample* raw) {
  const uint64_t n = index_;

  // Tick arrival comes first so START before this instant already sees it.
  // A tick arrives at the first instant at or beyond its index, so ticks
  // behind the index at enable all arrive with the next instant.
  while (tick_en_ && tick_step_ && n >= tick_next_) tick_arrival();

  for (int s = 0; s < p_.streams; ++s) {
    Stream& st = st_[s];
    hist_instant(s, n, raw[s]);
    if (magnitude(raw[s].i) + magnitude(raw[s].q) >= st.threshold) st.detections.push_back(n);
    st.delay.push_back(raw[s]);
    if (st.delay.size() > kBlankDelay + 1) st.delay.pop_front();
    if (!st.blank_en) {
      stream_datapath(s, n, raw[s]);
    } else if (n >= kBlankDelay) {
      stream_datapath(s, n - kBlankDelay, st.delay.front());
    }
  }
  index_ = n + 1;
}

void Model::stream_datapath(int s, uint64_t k, Sample raw) {
  Stream& st = st_[s];

  // Blanking: a detection within k - POST to k + PRE
  while (!st.detections.empty() && st.detections.front() + kPostMax + 1 < k) st.detections.pop_front();
  bool blanked = false;
  if (st.blank_en) {
    const uint64_t lo = k >= st.post ? k - st.post : 0;
    auto it = std::lower_bound(st.detections.begin(), st.detections.end(), lo);
    blanked = it != st.detections.end() && *it <= k + st.pre;
  }
  if (on_datapath) on_datapath(s, k, blanked);

  if (!st.enabled) return;
  if (st.pending) {
    if (k != st.n0) return;
    st.pending = false;
    st.started = true;
    st.p = st.mix_phase;
    st.acc_i = st.acc_q = st.acc_n = 0;
    st.produced = 0;
    st.samples.clear();
    // Channels of the stream take their next ticks from this run
    for (int c = 0; c < p_.channels; ++c) {
      if (ch_[c].active && ch_[c].cfg.stream == unsigned(s)) {
        tick_leave(c, false);
        derive_tick(c);
      }
    }
  }
  if (blanked) {
    ++st.blank_count;
    ++st.blanked_total;
  }
  // Levels in half-LSB units, zero when blanked
  int i = blanked ? 0 : 2 * raw.i + 1, q = blanked ? 0 : 2 * raw.q + 1;
  if (st.mix_en) {
    const unsigned ph = st.p >> 29;
    const int im = i * phase_cos(ph) + q * phase_sin(ph);
    const int qm = q * phase_cos(ph) - i * phase_sin(ph);
    i = im;
    q = qm;
    st.p += st.mix_rate;
  }
  st.acc_i += i;
  st.acc_q += q;
  if (++st.acc_n == (1 << st.decim)) {
    const int x = st.acc_i >> (st.shift + 1), y = st.acc_q >> (st.shift + 1);
    st.acc_i = st.acc_q = st.acc_n = 0;
    stream_sample(s, sat(x, p_.sample_bits), sat(y, p_.sample_bits));
  }
}

void Model::hist_instant(int s, uint64_t n, Sample raw) {
  Stream& st = st_[s];
  if (!st.hist_en) return;
  if (st.hist_cur_n == 0) {
    st.hist_cur = Hist{};
    st.hist_cur.start = n;
    st.hist_cur_len = st.hist_length ? st.hist_length : 1;
  }
  const int v[2] = {raw.i, raw.q};
  for (int c = 0; c < 2; ++c) {
    if (v[c] < 0) st.hist_cur.neg[c]++;
    st.hist_cur.mag[c][magnitude(v[c])]++;
  }
  if (++st.hist_cur_n == st.hist_cur_len) {
    const uint16_t windows = uint16_t(st.hist_held.windows + 1);
    st.hist_held = st.hist_cur;
    st.hist_held.windows = windows;
    st.hist_valid = true;
    st.hist_log[windows] = st.hist_held;
    st.hist_cur_n = 0;
  }
}

uint32_t Model::Hist::word(unsigned w) const {
  switch (w) {
    case 2:
      return uint32_t(start);
    case 3:
      return neg[0] | (uint32_t(neg[1]) << 16);
    default:
      break;
  }
  if (w >= 4 && w < 12) {
    const int c = w >= 8 ? 1 : 0;
    const unsigned m = 2 * ((w - 4) % 4);
    return mag[c][m] | (uint32_t(mag[c][m + 1]) << 16);
  }
  return 0;
}

void Model::stream_sample(int s, int i, int q) {
  Stream& st = st_[s];
  st.samples.push_back(Sample{int8_t(i), int8_t(q)});
  ++st.produced;
  if (st.produced % kBlockSamples == 0) block_complete(s);
}

void Model::block_complete(int s) {
  for (int c = 0; c < p_.channels; ++c) {
    if (ch_[c].active && ch_[c].cfg.stream == unsigned(s)) run_blocks(c);
  }
  retire_markers();
}

// =============================================================================
// Commands
// =============================================================================
bool Model::decode_cfg(const std::array<uint32_t, 32>& sh, ChanCfg& cfg) const {
  cfg.shadow = sh;
  cfg.stream = sh[0] & 3;
  cfg.pair = (sh[0] >> 2) & 1;
  cfg.comp[0].memory = (sh[0] >> 3) & 1;
  cfg.comp[1].memory = (sh[0] >> 4) & 1;
  cfg.boc_en = (sh[0] >> 5) & 1;
  cfg.boc_cos = (sh[0] >> 6) & 1;
  cfg.boc_ratio = (sh[0] >> 7) & 31;
  cfg.code_len = sh[1] & 0x3fff;
  cfg.integ = (sh[1] >> 16) & 31;
  cfg.data_integ = (sh[1] >> 24) & 31;
  cfg.spacing1 = sh[2] & 0x7ff;
  cfg.spacing2 = (sh[2] >> 16) & 0x7ff;
  for (int k = 0; k < 2; ++k) {
    CompCfg& cc = cfg.comp[k];
    const uint32_t lc = sh[3 + 3 * k], bt = sh[4 + 3 * k], in = sh[5 + 3 * k];
    cc.a_taps = lc & 0x3fff;
    cc.a_len = (lc >> 16) & 15;
    cc.b_len = (lc >> 20) & 15;
    cc.b_taps = bt & 0x3fff;
    cc.a_init = in & 0x3fff;
    cc.b_init = (in >> 16) & 0x3fff;
    cc.mem_base = (sh[9] >> (16 * k)) & 0x3fff;
    cc.sec_base = sh[10 + k] & 0x3fff;
    cc.sec_len = (sh[10 + k] >> 16) & 0x7ff;
  }
  bool ok = cfg.stream < unsigned(p_.streams) && cfg.code_len >= 5;
  ok = ok && cfg.integ >= 1 && cfg.integ <= 20;
  if (cfg.pair) ok = ok && cfg.data_integ >= 1 && cfg.data_integ <= 20;
  ok = ok && cfg.spacing1 >= 52 && cfg.spacing1 <= 1024;
  ok = ok && cfg.spacing2 >= 52 && cfg.spacing2 <= 1024;
  for (int k = 0; k < 2; ++k) {
    const CompCfg& cc = cfg.comp[k];
    ok = ok && cc.sec_len >= 1 && cc.sec_len <= 1024;
    if (!cc.memory) ok = ok && cc.a_len >= 1 && cc.a_len <= 14 && cc.b_len >= 1 && cc.b_len <= 14;
  }
  if (cfg.boc_en) ok = ok && cfg.boc_ratio != 0;
  return ok;
}

// Component 1 counts only in pair mode, where it advances
bool Model::start_in_range(const ChanCfg& cfg, const std::array<uint32_t, 32>& sh) {
  bool ok = (sh[16] & 0x3fff) < cfg.code_len;
  ok = ok && ((sh[16] >> 16) & 0x3ff) < cfg.comp[0].sec_len;
  ok = ok && ((sh[17] >> 16) & 31) < cfg.integ;
  if (cfg.pair) {
    ok = ok && (sh[17] & 0x3ff) < cfg.comp[1].sec_len;
    ok = ok && ((sh[17] >> 24) & 31) < cfg.data_integ;
  }

  // Code memory bound on the START code rate, with one word counted extra
  // for every period that ends inside a word
  const uint64_t memories = (cfg.comp[0].memory ? 1 : 0) + (cfg.pair && cfg.comp[1].memory ? 1 : 0);
  if (memories) {
    const uint64_t len = cfg.code_len;
    const uint64_t words = len % 64 == 0 ? len / 64 : len / 64 + 2;
    const uint64_t rate = sh[14];
    ok = ok && memories * words * rate <= (30 * len << 22) && rate < (uint64_t(31) << 27);
  }
  return ok;
}

void Model::refuse(int ch, int op) {
  Record r;
  const uint8_t session = ch < p_.channels ? ch_[ch].session : 0;
  r.w[0] = kRecError | (uint64_t(ch & 0xff) << 8) | (uint64_t(session) << 16) |
           (uint64_t(kErrCmdRefused) << 24) | (uint64_t(op & 15) << 32);
  errors[ch].push_back(r);
  ++error_total;
  notes.push_back("refused op " + std::to_string(op) + " ch " + std::to_string(ch));
}

void Model::build_codes(Chan& c) {
  const ChanCfg& cfg = c.cfg;
  for (int k = 0; k < 2; ++k) {
    const CompCfg& cc = cfg.comp[k];
    auto& pr = c.primary[k];
    pr.assign(cfg.code_len, 0);
    if (cc.memory) {
      for (unsigned j = 0; j < cfg.code_len; ++j) {
        pr[j] = (codemem_[(cc.mem_base + j / 64) % kCodememWords] >> (j % 64)) & 1;
      }
    } else {
      uint32_t a = cc.a_init, b = cc.b_init;
      for (unsigned j = 0; j < cfg.code_len; ++j) {
        pr[j] = uint8_t(lfsr_out(a, cc.a_len) ^ lfsr_out(b, cc.b_len));
        a = lfsr_step(a, cc.a_taps, cc.a_len);
        b = lfsr_step(b, cc.b_taps, cc.b_len);
      }
    }
    auto& se = c.secondary[k];
    se.assign(cc.sec_len ? cc.sec_len : 1, 0);
    for (unsigned t = 0; t < cc.sec_len; ++t) {
      se[t] = (codemem_[(cc.sec_base + t / 64) % kCodememWords] >> (t % 64)) & 1;
    }
  }
}

void Model::command(uint32_t data) {
  const int op = data & 15;
  const int chn = (data >> 8) & 0x7f;
  const bool at_block = (data >> 16) & 1;
  if (chn >= p_.channels) {
    refuse(chn, op);
    return;
  }
  Chan& c = ch_[chn];
  switch (op) {
    case kCmdConfigure: {
      ChanCfg cfg;
      if (c.active || !decode_cfg(shadow_, cfg)) {
        refuse(chn, op);
        return;
      }
      c.cfg = cfg;
      c.configured = true;
      lock_->control(op, chn, shadow_, c.session, c.gen);
      loop_->control(op, chn, shadow_, c.session, c.gen);
      break;
    }
    case kCmdStart: {
      if (!c.configured || c.active || !start_in_range(c.cfg, shadow_)) {
        refuse(chn, op);
        return;
      }
      const Stream& st = st_[c.cfg.stream];
      const uint64_t w = stream_wblock(c.cfg.stream);
      int64_t b = int64_t(w);
      if (at_block) b = int64_t(w) + int64_t(int32_t(shadow_[18] - uint32_t(w)));
      c.session++;
      c.gen++;
      c.active = true;
      c.overrun = false;
      c.slot = Slot{};
      Ctx& x = c.ctx;
      x = Ctx{};
      x.carr_rate = shadow_[12];
      x.carr_phase = shadow_[13];
      x.code_rate = shadow_[14];
      x.code_frac = shadow_[15];
      x.chip_idx = shadow_[16] & 0x3fff;
      x.sec_idx[0] = (shadow_[16] >> 16) & 0x3ff;
      x.sec_idx[1] = shadow_[17] & 0x3ff;
      x.integ_cnt[0] = (shadow_[17] >> 16) & 31;
      x.integ_cnt[1] = (shadow_[17] >> 24) & 31;
      x.next_block = b;
      x.noise = 0x4000 | uint32_t(chn);
      derive_tick(chn);
      c.start_sidx = uint64_t(b) * kBlockSamples;
      c.start_phase = x.carr_phase;
      c.start_chip = x.chip_idx;
      c.start_frac = x.code_frac;
      c.rate_log.clear();
      build_codes(c);
      lock_->control(op, chn, shadow_, c.session, c.gen);
      loop_->control(op, chn, shadow_, c.session, c.gen);
      if (st.started) run_blocks(chn);
      retire_markers();
      break;
    }
    case kCmdStop:
      if (!c.active) {
        refuse(chn, op);
        return;
      }
      stop_channel(chn, false);
      lock_->control(op, chn, shadow_, c.session, c.gen);
      loop_->control(op, chn, shadow_, c.session, c.gen);
      retire_markers();
      break;
    case kCmdNcoWrite:
      if (!c.active) {
        refuse(chn, op);
        return;
      }
      c.ctx.carr_rate = shadow_[12];
      c.ctx.code_rate = shadow_[14];
      c.ctx.code_step = shadow_[15];
      c.gen++;
      c.slot = Slot{};
      lock_->control(op, chn, shadow_, c.session, c.gen);
      loop_->control(op, chn, shadow_, c.session, c.gen);
      break;
    case kCmdReadback:
      break;
    default:
      refuse(chn, op);
      break;
  }
}

void Model::stop_channel(int chn, bool overrun) {
  Chan& c = ch_[chn];
  c.active = false;
  if (overrun) c.overrun = true;
  tick_leave(chn, false);
}

std::array<uint32_t, 16> Model::readback(int chn) const {
  const Chan& c = ch_[chn];
  const Ctx& x = c.ctx;
  std::array<uint32_t, 16> w{};
  w[0] = x.carr_phase;
  w[1] = x.carr_cycles;
  w[2] = x.carr_rate;
  w[3] = x.code_frac;
  w[4] = x.code_rate;
  w[5] = x.chip_idx | (x.sec_idx[0] << 16);
  w[6] = x.sec_idx[1] | (x.integ_cnt[0] << 16) | (x.integ_cnt[1] << 24);
  w[7] = x.epoch_cnt;
  w[8] = uint32_t(uint64_t(x.next_block));
  w[9] = uint32_t((uint64_t(x.next_block) & kBlkMask) >> 32);
  w[10] = (c.active ? 1 : 0) | (c.configured ? 2 : 0) | (c.overrun ? 4 : 0) |
          (uint32_t(c.session) << 8) | (uint32_t(c.gen) << 16);
  w[11] = x.code_step;
  w[12] = uint32_t(x.next_tick_sidx);
  w[13] = uint32_t(x.next_tick_sidx >> 32) & 0xffff;
  w[14] = x.next_tick_num;
  return w;
}

uint32_t Model::ch_status(int chn) const {
  return readback(chn)[10] | (lock_->lol_flag(chn) ? 8u : 0u);
}

// =============================================================================
// Lanes
// =============================================================================
void Model::run_blocks(int chn) {
  Chan& c = ch_[chn];
  while (c.active) {
    const Stream& st = st_[c.cfg.stream];
    if (!st.enabled || !st.started) return;
    const int64_t w = int64_t(st.produced / kBlockSamples);
    if (c.ctx.next_block >= w) return;
    if (w - c.ctx.next_block > kRingUsable) {
      Record r;
      r.w[0] = kRecError | (uint64_t(chn) << 8) | (uint64_t(c.session) << 16) |
               (uint64_t(kErrOverrunDispatch) << 24);
      r.w[1] = uint64_t(c.ctx.next_block) & kBlkMask;
      r.w[2] = uint64_t(w) & kBlkMask;
      errors[chn].push_back(r);
      ++error_total;
      stop_channel(chn, true);
      return;
    }
    run_block(chn);
  }
}

int Model::chip_at(const Chan& c, int comp, int64_t j, uint32_t t) const {
  const int64_t len = c.cfg.code_len;
  const uint32_t slen = c.cfg.comp[comp].sec_len;
  if (j >= len) {
    j -= len;
    t = (t + 1) % slen;
  } else if (j < 0) {
    j += len;
    t = (t + slen - 1) % slen;
  }
  return c.primary[comp][j] ^ c.secondary[comp][t];
}

void Model::emit_pending(Chan& c, int chn, uint64_t sidx) {
  Ctx& x = c.ctx;
  const ChanCfg& cfg = c.cfg;
  x.epoch_pending = false;
  if (x.pend_pilot) {
    Event ev;
    ev.kind = kEvDump;
    ev.partial = x.first_integ[0];
    ev.periods = x.periods[0];
    for (int k = 0; k < kTaps; ++k) {
      const bool keep = !(cfg.pair && k == kTapAux);
      ev.si[k] = keep ? x.si[k] : 0;
      ev.sq[k] = keep ? x.sq[k] : 0;
      if (keep) x.si[k] = x.sq[k] = 0;
    }
    x.first_integ[0] = false;
    x.periods[0] = 0;
    ev.sidx = sidx;
    emit(c, chn, ev);
  }
  if (x.pend_data) {
    Event ev;
    ev.kind = kEvDataDump;
    ev.partial = x.first_integ[1];
    ev.periods = x.periods[1];
    ev.si[kTapAux] = x.si[kTapAux];
    ev.sq[kTapAux] = x.sq[kTapAux];
    x.si[kTapAux] = x.sq[kTapAux] = 0;
    x.first_integ[1] = false;
    x.periods[1] = 0;
    ev.sidx = sidx;
    emit(c, chn, ev);
  }
  x.pend_pilot = x.pend_data = false;
}

void Model::run_block(int chn) {
  Chan& c = ch_[chn];
  Ctx& x = c.ctx;
  const ChanCfg& cfg = c.cfg;
  const Stream& st = st_[cfg.stream];
  const int64_t b = x.next_block;

  // Pending loop result applied at dispatch. The sync report reaches the
  // lock unit before any event of the block.
  uint64_t carr_step = 0;
  if (c.slot.valid) {
    if (c.slot.half_step) {
      carr_step = uint64_t(1) << 31;
      const uint64_t ph = ((uint64_t(x.carr_cycles) << 32) | x.carr_phase) + carr_step;
      x.carr_phase = uint32_t(ph);
      x.carr_cycles = uint32_t(ph >> 32);
    }
    if (c.slot.sync) lock_->sync_done(chn);
    x.carr_rate = c.slot.carr_rate;
    x.code_rate = c.slot.code_rate;
    x.code_step = c.slot.code_step;
    for (int k = 0; k < (cfg.pair ? 2 : 1); ++k) {
      x.sec_idx[k] = (x.sec_idx[k] + c.slot.sec_delta[k]) % cfg.comp[k].sec_len;
    }
    x.integ_cnt[0] = (x.integ_cnt[0] + c.slot.integ_delta[0]) % cfg.integ;
    if (cfg.pair) x.integ_cnt[1] = (x.integ_cnt[1] + c.slot.integ_delta[1]) % cfg.data_integ;
    c.slot = Slot{};
  }
  const uint32_t c_eff = x.code_rate + uint32_t(int32_t(x.code_step) >> 10);
  c.rate_log.push_back(RateLogEntry{uint64_t(b) * kBlockSamples, x.carr_rate, c_eff, carr_step});

  const int64_t off[kTaps] = {int64_t(cfg.spacing2), int64_t(cfg.spacing1), 0,
                              -int64_t(cfg.spacing1), -int64_t(cfg.spacing2), 0};
  const unsigned L = cfg.code_len;
  const uint64_t K = cfg.boc_ratio;
  auto subcarrier = [&](uint32_t u) -> int {
    if (!cfg.boc_en) return 1;
    if (!cfg.boc_cos) return ((K * u) >> 32) & 1 ? -1 : 1;
    const unsigned q = unsigned((2 * K * u) >> 32) & 3;
    return (q == 0 || q == 3) ? 1 : -1;
  };


  for (int n = 0; n < kBlockSamples; ++n) {
    const uint64_t sidx = uint64_t(b) * kBlockSamples + n;

    // Dumps closed by the epoch at this sample
    if (x.epoch_pending) emit_pending(c, chn, sidx);

    // Tick latch
    if (x.tick_valid && sidx == x.next_tick_sidx) {
      Event ev;
      ev.kind = kEvTick;
      ev.sidx = sidx;
      ev.tick_num = x.next_tick_num;
      emit(c, chn, ev);
      x.next_tick_sidx = (x.next_tick_sidx + (uint64_t(tick_step_) >> st.decim)) & kSidxMask;
      x.next_tick_num++;
    }

    // Wipe-off
    const Sample sm = st.samples[sidx];
    const unsigned k = x.carr_phase >> 29;
    const int li = 2 * sm.i + 1, lq = 2 * sm.q + 1;
    const int iw = li * phase_cos(k) + lq * phase_sin(k);
    const int qw = lq * phase_cos(k) - li * phase_sin(k);

    // Taps
    for (int tap = 0; tap < kTaps; ++tap) {
      int chip, sub;
      if (tap == kTapAux) {
        sub = subcarrier(x.code_frac);
        if (cfg.pair) {
          chip = chip_at(c, 1, x.chip_idx, x.sec_idx[1]);
        } else {
          chip = chip_at(c, 0, x.chip_idx, x.sec_idx[0]) ^ lfsr_out(x.noise, 15);
        }
      } else {
        const int64_t g = int64_t(x.code_frac) + off[tap] * (int64_t(1) << 22);
        const int64_t fl = g >> 32;
        sub = subcarrier(uint32_t(uint64_t(g)));
        chip = chip_at(c, 0, int64_t(x.chip_idx) + fl, x.sec_idx[0]);
      }
      const int rep = (chip ? -1 : 1) * sub;
      x.si[tap] = int32_t(uint32_t(x.si[tap]) + uint32_t(iw * rep));
      x.sq[tap] = int32_t(uint32_t(x.sq[tap]) + uint32_t(qw * rep));
    }

    // Carrier NCO
    uint64_t ph = (uint64_t(x.carr_cycles) << 32) | x.carr_phase;
    ph += uint64_t(int64_t(int32_t(x.carr_rate)));
    x.carr_phase = uint32_t(ph);
    x.carr_cycles = uint32_t(ph >> 32);

    // Code NCO
    const uint64_t s33 = uint64_t(x.code_frac) + c_eff;
    x.code_frac = uint32_t(s33);
    if (s33 >> 32) {
      x.noise = lfsr_step(x.noise, 0x6000, 15);
      if (++x.chip_idx == L) {
        x.chip_idx = 0;
        x.epoch_cnt++;
        // component 1 holds its START indices in single mode
        for (int comp = 0; comp < (cfg.pair ? 2 : 1); ++comp) {
          x.sec_idx[comp] = (x.sec_idx[comp] + 1) % cfg.comp[comp].sec_len;
        }
        x.periods[0]++;
        x.periods[1]++;
        x.epoch_pending = true;
        if (++x.integ_cnt[0] == cfg.integ) {
          x.integ_cnt[0] = 0;
          x.pend_pilot = true;
        }
        if (cfg.pair && ++x.integ_cnt[1] == cfg.data_integ) {
          x.integ_cnt[1] = 0;
          x.pend_data = true;
        }
      }
    }
    if (!c.active) break;
  }

  // A dump on the first sample of the next block closes an integration that
  // ended in this block, so it belongs to this block
  if (x.epoch_pending && c.active) emit_pending(c, chn, uint64_t(b + 1) * kBlockSamples);
  x.code_step = 0;
  x.next_block = b + 1;
}

void Model::emit(Chan& c, int chn, Event& ev) {
  const Ctx& x = c.ctx;
  ev.channel = chn;
  ev.session = c.session;
  ev.gen = c.gen;
  ev.carr_phase = x.carr_phase;
  ev.carr_cycles = x.carr_cycles;
  ev.carr_rate = x.carr_rate;
  ev.code_frac = x.code_frac;
  ev.code_rate = x.code_rate + uint32_t(int32_t(x.code_step) >> 10);
  ev.chip_idx = x.chip_idx;
  ev.sec_idx[0] = x.sec_idx[0];
  ev.sec_idx[1] = x.sec_idx[1];
  ev.integ_cnt[0] = x.integ_cnt[0];
  ev.integ_cnt[1] = x.integ_cnt[1];
  ev.epoch_cnt = x.epoch_cnt;
  if (on_event) on_event(ev);

  std::vector<Record> sym;
  const LockState ls = lock_->event(ev, c.cfg, sym);
  if (on_lock) on_lock(ev, ls);
  if (on_cover) on_cover(ev, ls);
  for (auto& r : sym) {
    symbols[chn].push_back(r);
    ++symbol_total;
  }
  if (ev.kind == kEvDump) {
    const LoopResult lr = loop_->dump(ev, ls, c.cfg);
    if (chn == trace_ch) {
      const SpecLoop* sl = dynamic_cast<const SpecLoop*>(loop_);
      std::printf("TRACE ch %d dump sidx %llu blk %llu part %d per %u P %d %d sec %u m %u | lock pll %d fll %d bs %d ss %d "
                  "cn0 %u sync %d/%u | stage %u apply %d carr %u code %u step %d half %d\n",
                  chn, (unsigned long long)ev.sidx, (unsigned long long)(ev.sidx / kBlockSamples), ev.partial,
                  ev.periods, ev.si[kTapP], ev.sq[kTapP], ev.sec_idx[0], ev.integ_cnt[0], ls.pll_lock, ls.fll_lock,
                  ls.bit_sync, ls.sec_sync, ls.cn0, ls.sync_valid, ls.sync_delta, sl ? sl->stage(chn) : 99u, lr.apply,
                  lr.carr_rate, lr.code_rate, int32_t(lr.code_step), lr.half_step);
    }
    if (lr.apply && ev.gen == c.gen) {
      Slot& s = c.slot;
      s.valid = true;
      s.carr_rate = lr.carr_rate;
      s.code_rate = lr.code_rate;
      s.code_step = lr.code_step;
      for (int k = 0; k < 2; ++k) {
        s.sec_delta[k] = (s.sec_delta[k] + lr.sec_delta[k]) % c.cfg.comp[k].sec_len;
        s.integ_delta[k] = s.integ_delta[k] + lr.integ_delta[k];
      }
      s.sync = s.sync || lr.sync;
      s.half_step = s.half_step || lr.half_step;
    }
  } else if (ev.kind == kEvTick) {
    tick_record(chn, ev, ls);
  }
}

// =============================================================================
// Time base
// =============================================================================
void Model::tick_record(int chn, const Event& ev, const LockState& ls) {
  const Chan& c = ch_[chn];
  const ChanCfg& cfg = c.cfg;
  const Stream& st = st_[cfg.stream];
  const uint64_t tidx = (st.n0 + (ev.sidx << st.decim)) & kSidxMask;

  // A latch of a tick already marked is dropped, with no record and no count
  if (marked_valid_ && tidx <= marked_index_) {
    bool waiting = false;
    for (const auto& w : waits_) waiting |= w.index == tidx;
    if (!waiting) return;
  }

  // Indices with the correction the lock unit applies to the latch
  uint32_t sec[2] = {ev.sec_idx[0], ev.sec_idx[1]};
  uint32_t integ[2] = {ev.integ_cnt[0], ev.integ_cnt[1]};
  if (ls.index_fix) {
    const uint32_t d = ls.index_delta;
    sec[0] = (sec[0] + d) % cfg.comp[0].sec_len;
    integ[0] = (integ[0] + d % cfg.integ) % cfg.integ;
    if (cfg.pair) {
      sec[1] = (sec[1] + d % cfg.comp[1].sec_len) % cfg.comp[1].sec_len;
      integ[1] = (integ[1] + d % cfg.data_integ) % cfg.data_integ;
    }
  }

  Record r;
  r.w[0] = kRecMeas | (uint64_t(chn) << 8) | (uint64_t(c.session) << 16) |
           (uint64_t(ls.pll_lock) << 24) | (uint64_t(ls.fll_lock) << 25) |
           (uint64_t(ls.bit_sync) << 26) | (uint64_t(ls.sec_sync) << 27) |
           (uint64_t(ls.cycle_slip) << 28) | (uint64_t(c.cfg.pair) << 29) | (uint64_t(ls.lol) << 30) |
           (uint64_t(ls.cn0) << 32) | (uint64_t(ev.tick_num) << 48);
  r.w[1] = tidx;
  r.w[2] = ev.carr_phase | (uint64_t(ev.carr_cycles) << 32);
  r.w[3] = ev.carr_rate | (uint64_t(ev.code_rate) << 32);
  r.w[4] = ev.code_frac | (uint64_t(ev.chip_idx) << 32);
  r.w[5] = sec[0] | (uint64_t(sec[1]) << 16) | (uint64_t(integ[0]) << 32) | (uint64_t(integ[1]) << 40) |
           (uint64_t(ls.pli) << 48);
  r.w[6] = ev.epoch_cnt;
  r.w[7] = ev.sidx & kSidxMask;
  meas[chn].push_back(r);
  ++meas_total;

  // The latch is counted and takes the channel out of both masks, also after
  // the channel has left the set
  for (auto& w : waits_) {
    if (w.index != tidx) continue;
    if (!w.latched[chn]) {
      w.latched[chn] = true;
      w.written++;
    }
    w.missing[chn] = false;
    w.excluded[chn] = false;
  }
}

// The first tick at or after the channel's next block that has not arrived,
// or none when ticks are disabled or the stream is not running. Disabling
// ticks or the stream keeps the next tick as it is.
void Model::derive_tick(int chn) {
  Chan& c = ch_[chn];
  Ctx& x = c.ctx;
  const Stream& st = st_[c.cfg.stream];
  x.tick_valid = false;
  x.next_tick_sidx = kSidxMask;
  x.next_tick_num = 0;
  if (!c.active || !tick_en_ || tick_step_ == 0 || !st.enabled || !st.started) return;
  const int64_t first = int64_t(st.n0) + (x.next_block * kBlockSamples) * (int64_t(1) << st.decim);
  uint64_t t = tick_next_;
  uint16_t num = tick_next_num_;
  if (first > int64_t(t)) {
    const uint64_t k = (uint64_t(first) - t + tick_step_ - 1) / tick_step_;
    t += k * tick_step_;
    num = uint16_t(num + k);
  }
  x.tick_valid = true;
  x.next_tick_sidx = ((t - st.n0) >> st.decim) & kSidxMask;
  x.next_tick_num = num;
}

void Model::tick_arrival() {
  TickWait w;
  w.index = tick_next_;
  w.num = tick_next_num_;
  w.latched.assign(p_.channels, false);
  w.missing.assign(p_.channels, false);
  w.excluded.assign(p_.channels, false);
  // Channels whose lanes will latch the tick
  for (int c = 0; c < p_.channels; ++c) {
    const Chan& ch = ch_[c];
    const Stream& st = st_[ch.cfg.stream];
    if (!ch.active || !ch.ctx.tick_valid || !st.started || st.n0 > w.index) continue;
    if (st.n0 + (ch.ctx.next_tick_sidx << st.decim) <= w.index) w.set.push_back(c);
  }
  tick_next_ += tick_step_;
  tick_next_num_++;
  // A fifth waiting tick forces the oldest out with its missing channels
  if (waits_.size() == 4) {
    TickWait& o = waits_.front();
    for (int m : o.set) {
      if (!o.latched[m]) o.missing[m] = true;
    }
    waits_.front().set.clear();
    retire_markers();
  }
  waits_.push_back(w);
  retire_markers();
}

void Model::tick_leave(int chn, bool excluded) {
  for (auto& w : waits_) {
    bool in_set = false;
    for (int m : w.set) in_set |= (m == chn);
    if (!in_set || w.latched[chn] || w.missing[chn]) continue;
    if (excluded) {
      // Only ticks at or beyond the first incomplete block of the stream
      const Stream& st = st_[ch_[chn].cfg.stream];
      const uint64_t sidx = (w.index - st.n0) >> st.decim;
      if (sidx / kBlockSamples < st.produced / kBlockSamples) continue;
      w.excluded[chn] = true;
    }
    w.missing[chn] = true;
  }
}

void Model::retire_markers() {
  while (!waits_.empty()) {
    TickWait& w = waits_.front();
    bool done = true;
    for (int m : w.set) done = done && (w.latched[m] || w.missing[m]);
    if (!done) return;
    Record r;
    r.w[0] = kRecMarker | (uint64_t(w.written) << 32) | (uint64_t(w.num) << 48);
    r.w[1] = w.index & kSidxMask;
    for (int c = 0; c < p_.channels; ++c) {
      if (w.missing[c]) r.w[2 + c / 64] |= uint64_t(1) << (c % 64);
      if (w.excluded[c]) r.w[4 + c / 64] |= uint64_t(1) << (c % 64);
    }
    markers.push_back(r);
    ++marker_total;
    marked_valid_ = true;
    marked_index_ = w.index;
    waits_.pop_front();
  }
}

// =============================================================================
// Record rings
// =============================================================================
void Model::ring_write(int r, uint32_t reg, uint32_t data) {
  Ring& g = ring_[r];
  switch (reg) {
    case 0x00:
      g.base = (g.base & ~uint64_t(0xffffffff)) | (data & ~uint32_t(63));
      break;
    case 0x04:
      g.base = (g.base & 0xffffffffull) | (uint64_t(data & 0xff) << 32);
      break;
    case 0x08:
      g.size_log2 = data & 31;
      break;
    case 0x0C:
      if ((data & 1) && !g.enable) ++g.epoch;
      g.enable = data & 1;
      break;
    case 0x18:
      g.wb = (g.wb & ~uint64_t(0xffffffff)) | (data & ~uint32_t(7));
      break;
    case 0x1C:
      g.wb = (g.wb & 0xffffffffull) | (uint64_t(data & 0xff) << 32);
      break;
    default:
      break;
  }
}

int Model::ring_owner(uint64_t addr, unsigned len) const {
  for (int r = 0; r < kRings; ++r) {
    const Ring& g = ring_[r];
    const unsigned size = std::min(16u, std::max(1u, g.size_log2));
    if (len == 0 && addr == g.wb) return r;
    if (len == 7 && addr >= g.base && addr < g.base + (uint64_t(64) << size)) return r;
  }
  return -1;
}

void Model::ring_burst(uint64_t cycle, uint64_t addr, unsigned len) {
  const int r = ring_owner(addr, len);
  if (r >= 0) ring_[r].events.push_back({cycle, ring_[r].epoch});
}

// IDLE is 0 while enabled. A disabled ring is idle once its last burst is
// answered, and a record it still held shows as a later burst of the same
// run. Bursts of later runs are left out, because an idle ring has none of
// its own left when it is enabled again.
int Model::ring_idle_read(const IdleRead& rd) const {
  if (rd.enable) return 0;
  bool after = false, near = false;
  for (const auto& ev : ring_[rd.ring].events) {
    if (ev.second != rd.epoch) continue;
    if (ev.first > rd.last) after = true;
    if (ev.first + kIdleDelay >= rd.first) near = true;
  }
  if (after) return 0;
  return near ? -1 : 1;
}

void Model::ring_status_read(int r, uint64_t first, uint64_t last, uint32_t value) {
  idle_reads_.push_back(IdleRead{r, ring_[r].epoch, ring_[r].enable, first, last, (value & kRStatusIdle) != 0});
}

std::vector<std::string> Model::ring_idle_problems() const {
  std::vector<std::string> problems;
  for (const IdleRead& rd : idle_reads_) {
    const int exp = ring_idle_read(rd);
    if (exp >= 0 && exp != int(rd.idle)) {
      problems.push_back("ring " + std::to_string(rd.ring) + " R_STATUS.IDLE read " + std::to_string(int(rd.idle)) +
                         " between clocks " + std::to_string(rd.first) + " and " + std::to_string(rd.last) +
                         ", expected " + std::to_string(exp));
    }
  }
  return problems;
}

}  // namespace dgn
