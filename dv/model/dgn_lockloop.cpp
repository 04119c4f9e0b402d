// =============================================================================
// dgn_lockloop.cpp : lock unit and loop processor models
// =============================================================================
#include "dgn_lockloop.h"

#include <cmath>

namespace dgn {

namespace {

using i128 = __int128;
using u128 = unsigned __int128;

struct Tables {
  uint32_t lt[256], et[256];
  Tables() {
    for (int m = 0; m < 256; ++m) {
      lt[m] = uint32_t(std::floor(65536.0 * std::log2(1.0 + (m + 0.5) / 256.0) + 0.5));
      et[m] = uint32_t(std::floor(32768.0 * std::pow(2.0, (m + 0.5) / 256.0) + 0.5));
    }
  }
};
const Tables& tables() {
  static Tables t;
  return t;
}

int bitlen(u128 x) {
  int n = 0;
  while (x) {
    ++n;
    x >>= 1;
  }
  return n;
}

int64_t sat16(int64_t v) { return v > 32767 ? 32767 : (v < -32768 ? -32768 : v); }

i128 round_s(i128 v, int s) { return s == 0 ? v : ((v + (i128(1) << (s - 1))) >> s); }

uint64_t mulsh(uint64_t a, uint64_t b, int s) {
  const i128 r = round_s(i128(u128(a) * u128(b)), s);
  return r > i128(0xffffffffull) ? 0xffffffffull : uint64_t(r);
}

int64_t wrap(i128 v, int bits) {
  const u128 m = (u128(1) << bits) - 1;
  u128 u = u128(v) & m;
  if (u >> (bits - 1)) return int64_t(i128(u) - (i128(1) << bits));
  return int64_t(u);
}

int64_t iabs(int64_t v) { return v < 0 ? -v : v; }

const int64_t kCordicAngle[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                  652,    326,   163,   81,    41,    20,   10,   5};

}  // namespace

// =============================================================================
// Tables
// =============================================================================
uint64_t lock_lg(u128 x) {
  const int e = bitlen(x) - 1;
  unsigned m;
  if (e >= 8) {
    m = unsigned(x >> (e - 8)) & 0xff;
  } else {
    m = unsigned(x << (8 - e)) & 0xff;
  }
  return uint64_t(e) * 65536 + tables().lt[m];
}

uint64_t lock_ex(int64_t y) {
  const int64_t j = y >> 16;
  const unsigned m = unsigned(y >> 8) & 0xff;
  return uint64_t((u128(tables().et[m]) << j) >> 15);
}

CordicOut loop_cordic(int64_t x, int64_t y, bool four_quadrant) {
  int64_t z0 = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z0 = four_quadrant ? (1 << 19) : 0;
  }
  x = wrap(x, 26);
  y = wrap(y, 26);
  int64_t z = 0;
  for (int i = 0; i < 16; ++i) {
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += kCordicAngle[i];
    } else {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= kCordicAngle[i];
    }
    x = wrap(nx, 26);
    y = wrap(ny, 26);
  }
  const int64_t a = (z0 + z + 8) >> 4;
  return CordicOut{int16_t(uint16_t(uint64_t(a) & 0xffff)), x};
}

// =============================================================================
// Lock unit
// =============================================================================
SpecLock::SpecLock(int channels, const std::vector<uint64_t>* codemem) : ch_(channels), codemem_(codemem) {}

// Component 0 secondary chip from code memory
int SpecLock::sec_chip(const Chan& c, unsigned index) const {
  return int(((*codemem_)[(c.sec_base + index / 64) % codemem_->size()] >> (index % 64)) & 1);
}

void SpecLock::control(int op, int ch, const std::array<uint32_t, 32>& sh, uint8_t session, uint8_t) {
  Chan& c = ch_[ch];
  if (op == kCmdConfigure) {
    c.pli_thr = sh[28] & 0x7fff;
    c.pli_k = (sh[28] >> 16) & 15;
    c.lock_n = (sh[28] >> 20) & 15;
    if (c.lock_n == 0) c.lock_n = 1;
    c.fll_shift = (sh[28] >> 24) & 7;
    c.period_db = sh[29] & 0xffff;
    c.cn0_n = (sh[29] >> 16) & 15;
    if (c.cn0_n == 0) c.cn0_n = 1;
    if (c.cn0_n > 10) c.cn0_n = 10;
    c.prompt_shift = (sh[29] >> 24) & 31;
    c.sync_mode = sh[30] & 3;
    if (c.sync_mode == 3) c.sync_mode = 0;
    c.bs_count = (sh[30] >> 8) & 0xff;
    c.bs_margin = (sh[30] >> 16) & 0xff;
    c.lol_count = (sh[30] >> 24) & 0xff;
    c.sym_periods = sh[31] & 31;
    c.pair = (sh[0] >> 2) & 1;
    c.sec_base = sh[10] & 0x3fff;
    c.s0 = (sh[10] >> 16) & 0x7ff;
  } else if (op == kCmdStart) {
    Chan keep = c;
    c = Chan{};
    c.pli_thr = keep.pli_thr;
    c.pli_k = keep.pli_k;
    c.lock_n = keep.lock_n;
    c.fll_shift = keep.fll_shift;
    c.period_db = keep.period_db;
    c.cn0_n = keep.cn0_n;
    c.prompt_shift = keep.prompt_shift;
    c.sync_mode = keep.sync_mode;
    c.bs_count = keep.bs_count;
    c.bs_margin = keep.bs_margin;
    c.lol_count = keep.lol_count;
    c.sym_periods = keep.sym_periods;
    c.pair = keep.pair;
    c.sec_base = keep.sec_base;
    c.s0 = keep.s0;
    c.session = session;
  }
}

LockState SpecLock::state_of(const Chan& c) const {
  LockState s;
  s.pll_lock = c.pll;
  s.fll_lock = c.fll;
  s.bit_sync = c.bit_sync;
  s.sec_sync = c.sec_sync;
  s.cycle_slip = c.slip;
  s.lol = c.lol;
  s.cn0 = c.cn0;
  // Phase-lock indicator FD / FP in Q1.14
  int64_t pli = 0;
  if (c.fd != 0 && c.fp != 0) {
    const int64_t d = int64_t(lock_lg(c.fp)) - int64_t(lock_lg(u128(iabs(c.fd))));
    const int64_t y = 14 * 65536 - d;
    int64_t mag = 0;
    if (y >= 0) {
      const uint64_t e = lock_ex(y);
      mag = e > 16384 ? 16384 : int64_t(e);
    }
    pli = c.fd < 0 ? -mag : mag;
  }
  s.pli = uint16_t(pli);
  return s;
}

LockState SpecLock::event(const Event& ev, const ChanCfg&, std::vector<Record>& symbols) {
  Chan& c = ch_[ev.channel];
  if (ev.session != c.session) return LockState{};

  if (ev.kind == kEvTick) {
    LockState s = state_of(c);
    c.slip = false;
    // A latch processed before the correction reached the context: in the
    // block of the dump that carried it, or of a generation that lost it
    // while it is still pending
    const bool same_block = (ev.sidx >> 10) == c.carry_block;
    const bool dropped = c.pend_valid && ev.gen != c.pend_gen;
    if (c.carry_valid && (same_block || dropped)) {
      s.index_fix = true;
      s.index_delta = uint16_t(c.carry_delta);
    }
    return s;
  }
  if (ev.kind == kEvDataDump) {
    if (c.pair) symbol(c, ev.channel, ev, true, false, 0, symbols);
    return LockState{};
  }

  bool declared = false, carried = false, lost = false;
  uint32_t delta = 0;
  if (!ev.partial) {
    // A pending correction of another generation was lost to an NCO_WRITE,
    // so this dump carries it again
    if (c.pend_valid && ev.gen != c.pend_gen) {
      carried = true;
      delta = c.pend_delta;
      c.pend_gen = ev.gen;
    }

    const int64_t is = sat16(int64_t(ev.si[kTapP]) >> c.prompt_shift);
    const int64_t qs = sat16(int64_t(ev.sq[kTapP]) >> c.prompt_shift);
    const int64_t nbd = is * is - qs * qs;
    const uint64_t nbp = uint64_t(is * is + qs * qs);

    // Phase-lock indicator filters and counter
    if (!c.filt_init) {
      c.fd = nbd;
      c.fp = nbp;
      c.filt_init = true;
    } else {
      c.fd = c.fd + ((nbd - c.fd) >> c.pli_k);
      c.fp = uint64_t(int64_t(c.fp) + ((int64_t(nbp) - int64_t(c.fp)) >> c.pli_k));
    }
    const bool pll_before = c.pll;
    const bool above = i128(c.fd) * 16384 > i128(c.pli_thr) * i128(c.fp);
    c.c_pll = above ? std::min(c.c_pll + 1, c.lock_n) : (c.c_pll ? c.c_pll - 1 : 0);
    if (c.c_pll == c.lock_n) c.pll = true;
    if (c.c_pll == 0) c.pll = false;

    // Frequency lock and cycle slips
    auto run = [](unsigned r) { return std::min(r + 1, 255u); };
    c.run_hi = above ? run(c.run_hi) : 0;
    c.run_lo = above ? 0 : run(c.run_lo);
    if (c.have_prev) {
      const int64_t dot = c.ip * is + c.qp * qs;
      const int64_t cross = c.ip * qs - c.qp * is;
      const bool good = (u128(iabs(cross)) << c.fll_shift) < u128(iabs(dot));
      c.c_fll = good ? std::min(c.c_fll + 1, c.lock_n) : (c.c_fll ? c.c_fll - 1 : 0);
      if (c.c_fll == c.lock_n) c.fll = true;
      if (c.c_fll == 0) c.fll = false;
      if (iabs(cross) > iabs(dot) && pll_before) c.slip = true;
      c.run_fr = good ? 0 : run(c.run_fr);
    }

    // Loss of lock, armed by a high run of N and declared by a low or frequency run of N
    const unsigned n_lol = c.lol_count;
    if (n_lol && c.run_hi >= n_lol) c.armed = true;
    lost = n_lol && c.armed && (c.run_lo >= n_lol || c.run_fr >= n_lol);

    // C/N0, moments method
    if (c.win_count && ev.periods != c.win_periods) {
      c.win_count = 0;
      c.s2 = 0;
      c.s4 = 0;
    }
    if (c.win_count == 0) c.win_periods = ev.periods;
    c.s2 += nbp;
    c.s4 += u128(nbp) * nbp;
    if (++c.win_count == (1u << c.cn0_n)) {
      const i128 m2 = i128(c.s2 >> c.cn0_n);
      const i128 m4 = i128(c.s4 >> c.cn0_n);
      const i128 z = 2 * m2 * m2 - m4;
      const i128 d = m4 - m2 * m2;
      int64_t cn0;
      if (z <= 0) {
        cn0 = 0;
      } else if (d <= 0) {
        cn0 = 65535;
      } else {
        const int64_t lr = int64_t(lock_lg(u128(z)) >> 1);
        const uint64_t r = lock_ex(lr);
        const int64_t l = lr + int64_t(lock_lg(u128(m2) + r)) - int64_t(lock_lg(u128(d))) -
                          int64_t(lock_lg(c.win_periods ? c.win_periods : 1));
        cn0 = int64_t((i128(l) * 197283) >> 24) + int64_t(c.period_db);
        if (cn0 < 0) cn0 = 0;
        if (cn0 > 65535) cn0 = 65535;
      }
      c.cn0 = uint16_t(cn0);
      c.win_count = 0;
      c.s2 = 0;
      c.s4 = 0;
    }

    // Bit sync
    const unsigned s0 = c.s0 ? c.s0 : 1;
    const unsigned t = (ev.sec_idx[0] + s0 - 1) % s0;
    if (c.sync_mode == 1 && !c.bit_sync && ev.periods == 1) {
      if (c.have_prev && c.prev_periods == 1 && ((c.ip < 0) != (is < 0)) && t < 20) {
        if (c.hist[t] == 255) {
          for (auto& h : c.hist) h >>= 1;
        }
        c.hist[t]++;
      }
      if (t < 20) {
        bool win = c.hist[t] >= c.bs_count;
        for (unsigned k = 0; k < 20 && win; ++k) {
          if (k != t && int(c.hist[t]) - int(c.hist[k]) < int(c.bs_margin)) win = false;
        }
        if (win) {
          c.bit_sync = true;
          declared = true;
          delta = (s0 - t) % s0;
        }
      }
    }

    // Secondary-code sync
    if (c.sync_mode == 2 && !c.sec_sync) {
      if (ev.periods == 1) {
        if (!c.st.empty() && t != (c.st.back() + 1) % s0) {
          c.sg.clear();
          c.st.clear();
        }
        c.sg.push_back(is < 0);
        c.st.push_back(t);
        if (c.sg.size() == 32) {
          ++searches;
          unsigned matches = 0, found = 0;
          for (unsigned r = 0; r < s0; ++r) {
            bool ok = true;
            int xprev = 0;
            for (unsigned j = 0; j < 32 && ok; ++j) {
              const unsigned u = (c.st[j] + r) % s0;
              const int x = c.sg[j] ^ sec_chip(c, c.st[j]) ^ sec_chip(c, u);
              if (j > 0 && u != 0 && x != xprev) ok = false;
              xprev = x;
            }
            if (ok) {
              ++matches;
              found = r;
            }
          }
          if (matches == 1) {
            c.sec_sync = true;
            declared = true;
            delta = found;
          }
          c.sg.clear();
          c.st.clear();
        }
      } else {
        c.sg.clear();
        c.st.clear();
      }
    }

    c.ip = int32_t(is);
    c.qp = int32_t(qs);
    c.have_prev = true;
    c.prev_periods = ev.periods;

    if (declared) {
      c.pend_valid = true;
      c.pend_gen = ev.gen;
      c.pend_delta = delta;
    }
    if (lost) {
      // Lock and sync are cleared, and the dump carries no correction
      c.lol = true;
      c.pll = c.fll = false;
      c.c_pll = c.c_fll = 0;
      c.run_hi = c.run_lo = c.run_fr = 0;
      c.armed = false;
      c.bit_sync = c.sec_sync = false;
      for (auto& h : c.hist) h = 0;
      c.sg.clear();
      c.st.clear();
      c.pend_valid = false;
      declared = carried = false;
      delta = 0;
      ++lol_declared;
    }
  }

  if (declared || carried) {
    c.carry_valid = true;
    c.carry_delta = delta;
    c.carry_block = (ev.sidx - 1) >> 10;
  }

  LockState out = state_of(c);
  out.sync_valid = declared || carried;
  out.sync_delta = uint16_t(delta);
  out.lol_new = lost;
  if (lost && c.sync_mode != 0) {
    // The symbol buffer waits again and its partial symbol is dropped
    c.sym_state = Chan::kWait;
    c.sym_i = c.sym_q = 0;
    c.sym_periods_acc = 0;
  } else if (!c.pair) {
    symbol(c, ev.channel, ev, true, declared, delta, symbols);
  }
  return out;
}

void SpecLock::symbol(Chan& c, int ch, const Event& ev, bool, bool declared, uint32_t delta,
                      std::vector<Record>& out) {
  const int src_i = c.pair ? ev.si[kTapAux] : ev.si[kTapP];
  const int src_q = c.pair ? ev.sq[kTapAux] : ev.sq[kTapP];
  const bool with_sync = c.sync_mode == 1 || c.sync_mode == 2;
  const unsigned s0 = c.s0 ? c.s0 : 1;
  auto run = [&] {
    c.sym_state = Chan::kRun;
    c.sym_i = c.sym_q = 0;
    c.sym_periods_acc = 0;
    c.sym_start = ev.sidx;
  };
  switch (c.sym_state) {
    case Chan::kWait:
      if (c.pair) {
        if (!with_sync || c.bit_sync || c.sec_sync) run();
      } else if (!with_sync) {
        run();
      } else if (declared) {
        const unsigned u = (ev.sec_idx[0] + delta) % s0;
        if (u == 0) {
          run();
        } else {
          c.sym_state = Chan::kSkip;
          c.skip = int64_t(s0 - u);
        }
      }
      break;
    case Chan::kSkip:
      if (!ev.partial) {
        c.skip -= ev.periods;
        if (c.skip <= 0) run();
      }
      break;
    case Chan::kRun:
      if (ev.partial) break;
      c.sym_i += uint32_t(src_i);
      c.sym_q += uint32_t(src_q);
      c.sym_periods_acc += ev.periods;
      if (c.sym_periods && c.sym_periods_acc >= c.sym_periods) {
        Record r;
        r.w[0] = kRecSymbol | (uint64_t(ch) << 8) | (uint64_t(c.session) << 16) | (uint64_t(c.pair) << 24) |
                 (uint64_t(c.bit_sync) << 25) | (uint64_t(c.sec_sync) << 26) | (uint64_t(c.sym_count) << 32);
        r.w[1] = c.sym_start & kSidxMask;
        r.w[2] = c.sym_i | (uint64_t(c.sym_q) << 32);
        r.w[3] = c.sym_periods_acc & 0x3ff;
        out.push_back(r);
        c.sym_count++;
        c.sym_i = c.sym_q = 0;
        c.sym_periods_acc = 0;
        c.sym_start = ev.sidx;
      }
      break;
  }
}

// =============================================================================
// Loop processor
// =============================================================================
SpecLoop::SpecLoop(int channels) : ch_(channels) {}

void SpecLoop::reseed(Chan& c, const std::array<uint32_t, 32>& sh) {
  c.carr_seed = c.last_carr = sh[12];
  c.code_seed = c.last_code = sh[14];
  c.acc = c.vel = c.vel_c = 0;
  for (int k = 0; k < kTaps; ++k) c.sum_i[k] = c.sum_q[k] = 0;
  c.group = 0;
  c.bj = 0;
  c.ref_valid = false;
  c.pow_valid = false;
  c.waiting = true;
  c.half_skip = false;
}

void SpecLoop::stage_change(Chan& c, unsigned stage, bool fall_back) {
  // Leaving the two-quadrant pull-in, the first four-quadrant update checks the half cycle
  c.half_check = c.stage == 1 && !fall_back && (c.pair || c.pilot);
  c.stage = stage;
  c.u = 0;
  c.coef_valid = false;
  c.ref_valid = false;
  c.pow_valid = false;
  for (int k = 0; k < kTaps; ++k) c.sum_i[k] = c.sum_q[k] = 0;
  c.group = 0;
  c.waiting = true;
}

void SpecLoop::control(int op, int ch, const std::array<uint32_t, 32>& sh, uint8_t session, uint8_t gen) {
  Chan& c = ch_[ch];
  switch (op) {
    case kCmdConfigure:
      c.pll_bw_pull = sh[21] & 0xffff;
      c.pll_bw = sh[21] >> 16;
      c.fll_bw_pull = sh[22] & 0xffff;
      c.fll_bw_aid = sh[22] >> 16;
      c.dll_bw_pull = sh[23] & 0xffff;
      c.dll_bw = sh[23] >> 16;
      c.pll3 = sh[24] & 1;
      c.dll2 = (sh[24] >> 1) & 1;
      c.pilot = (sh[24] >> 2) & 1;
      c.no_sync = (sh[24] >> 3) & 1;
      c.lock_use = (sh[24] >> 4) & 1;
      c.bj_en = (sh[24] >> 5) & 1;
      c.track_acc = (sh[24] >> 8) & 31;
      c.bj_limit = (sh[24] >> 16) & 0xff;
      c.nc = sh[25] & 0xffffff;
      c.aid_scale = sh[26];
      c.tc = sh[27] & 0x3fff;
      c.fll_len = (sh[27] >> 16) & 0xff;
      c.pll_len = (sh[27] >> 24) & 0xff;
      c.pair = (sh[0] >> 2) & 1;
      c.boc_en = (sh[0] >> 5) & 1;
      c.boc_k = (sh[0] >> 7) & 31;
      c.m = (sh[1] >> 16) & 31;
      c.d = (sh[1] >> 24) & 31;
      c.d1 = sh[2] & 0x7ff;
      c.s0 = (sh[10] >> 16) & 0x7ff;
      c.s1 = (sh[11] >> 16) & 0x7ff;
      c.coef_valid = false;
      break;
    case kCmdStart:
      reseed(c, sh);
      c.half_check = false;
      c.active = true;
      c.stage = 0;
      c.u = 0;
      c.session = session;
      c.gen = gen;
      c.coef_valid = false;
      break;
    case kCmdNcoWrite:
      reseed(c, sh);
      c.gen = gen;
      break;
    case kCmdStop:
      c.active = false;
      break;
    default:
      break;
  }
}

void SpecLoop::coefficients(Chan& c) {
  const uint64_t as = c.stage >= 2 ? c.track_acc : 1;
  const uint64_t p = uint64_t(c.m) * as;
  const uint64_t n = (p * c.nc) & 0xffffffffull;
  const uint32_t pll_bn = c.stage == 0 ? 0 : (c.stage == 1 ? c.pll_bw_pull : c.pll_bw);
  const uint32_t fll_bn = c.stage == 0 ? c.fll_bw_pull : (c.stage == 3 ? 0 : c.fll_bw_aid);
  const uint32_t dll_bn = c.stage <= 1 ? c.dll_bw_pull : c.dll_bw;
  struct Pw {
    uint64_t x, x2, x3;
  };
  auto powers = [&](uint32_t b, uint64_t g) {
    u128 bt = u128(b) * c.tc * p;
    if (bt > 0xffffffffull) bt = 0xffffffffull;
    Pw w;
    w.x = mulsh(uint64_t(bt), g, 24);
    w.x2 = mulsh(w.x, w.x, 30);
    w.x3 = mulsh(w.x2, w.x, 30);
    return w;
  };
  auto coef = [&](uint64_t cst, uint64_t xn) -> uint64_t {
    if (n == 0) return 0;
    const u128 v = (u128(mulsh(cst, xn, 30)) << 26) / n;
    const u128 lim = (u128(1) << 48) - 1;
    return uint64_t(v > lim ? lim : v);
  };
  const uint64_t c1 = 1073741824, c1414 = 1518270939, c24 = 2576980378ull, c11 = 1181116006;
  c.kp1 = c.kp2 = c.kp3 = c.kf1 = c.kf2 = c.kd1 = c.kd2 = 0;
  if (c.pll3) {
    const Pw w = powers(pll_bn, 87682156);
    c.kp1 = coef(c24, w.x);
    c.kp2 = coef(c11, w.x2);
    c.kp3 = coef(c1, w.x3);
    const Pw f = powers(fll_bn, 129786134);
    c.kf1 = coef(c1414, f.x);
    c.kf2 = coef(c1, f.x2);
  } else {
    const Pw w = powers(pll_bn, 129786134);
    c.kp1 = coef(c1414, w.x);
    c.kp2 = coef(c1, w.x2);
    const Pw f = powers(fll_bn, 275146605);
    c.kf1 = coef(c1, f.x);
  }
  if (c.dll2) {
    const Pw d = powers(dll_bn, 129786134);
    c.kd1 = coef(c1414, d.x);
    c.kd2 = coef(c1, d.x2);
  } else {
    const Pw d = powers(dll_bn, 275146605);
    c.kd1 = coef(c1, d.x);
  }
  c.coef_valid = true;
}

LoopResult SpecLoop::dump(const Event& ev, const LockState& lock, const ChanCfg&) {
  LoopResult r;
  if (ev.kind != kEvDump) return r;
  Chan& c = ch_[ev.channel];
  if (!c.active || ev.session != c.session || ev.gen != c.gen) return r;

  // Tap sums of the update: VE, E, P, L, VL and AUX
  bool update = false;
  int64_t ti[kTaps], tq[kTaps];
  if (ev.partial) {
    c.waiting = true;
    c.group = 0;
    for (int k = 0; k < kTaps; ++k) c.sum_i[k] = c.sum_q[k] = 0;
    c.ref_valid = false;
    c.pow_valid = false;
  } else if (c.stage <= 1) {
    for (int k = 0; k < kTaps; ++k) {
      ti[k] = ev.si[k];
      tq[k] = ev.sq[k];
    }
    update = true;
  } else {
    const unsigned ma = c.m * c.track_acc;
    if (c.waiting) {
      if (ma && ev.sec_idx[0] % ma == 0) {
        c.waiting = false;
        c.group = 0;
        for (int k = 0; k < kTaps; ++k) c.sum_i[k] = c.sum_q[k] = 0;
      }
    } else {
      for (int k = 0; k < kTaps; ++k) {
        c.sum_i[k] = wrap(i128(c.sum_i[k]) + ev.si[k], 40);
        c.sum_q[k] = wrap(i128(c.sum_q[k]) + ev.sq[k], 40);
      }
      if (++c.group == c.track_acc) {
        for (int k = 0; k < kTaps; ++k) {
          ti[k] = c.sum_i[k];
          tq[k] = c.sum_q[k];
          c.sum_i[k] = c.sum_q[k] = 0;
        }
        c.group = 0;
        update = true;
      }
    }
  }

  int32_t step = 0;
  bool half = false;
  uint32_t carr = c.last_carr, code = c.last_code;
  if (update) {
    if (!c.coef_valid) coefficients(c);

    // Normalization of the six taps together
    u128 m = 0;
    for (int k = 0; k < kTaps; ++k) m |= u128(iabs(ti[k])) | u128(iabs(tq[k]));
    const int s = std::max(0, bitlen(m) - 22);
    for (int k = 0; k < kTaps; ++k) {
      ti[k] >>= s;
      tq[k] >>= s;
    }
    const bool q4 = c.pair || c.pilot;
    const bool four = c.stage >= 2 && q4;

    // Carrier discriminators. The half-cycle check keeps the two-quadrant
    // phase, and the update after a half-cycle step takes no phase error.
    half = c.half_check && ti[kTapP] < 0;
    const bool skip = c.half_skip;
    int64_t ep = loop_cordic(ti[kTapP], tq[kTapP], four && !c.half_check).angle;
    if (skip) ep = 0;
    c.half_skip = half;
    c.half_check = false;
    int64_t ef = 0;
    if (c.ref_valid) {
      const int64_t cross = c.ir * tq[kTapP] - c.qr * ti[kTapP];
      const int64_t dot = c.ir * ti[kTapP] + c.qr * tq[kTapP];
      const int fs = std::max(0, bitlen(u128(iabs(cross)) | u128(iabs(dot))) - 22);
      ef = loop_cordic(dot >> fs, cross >> fs, four).angle;
    }
    c.ir = ti[kTapP];
    c.qr = tq[kTapP];
    c.ref_valid = !half && !skip;

    // Code discriminator: early-minus-late power over the smoothed prompt
    // signal power, with the noise tap's power taken off
    auto power = [&](int k) { return i128(ti[k]) * ti[k] + i128(tq[k]) * tq[k]; };
    const i128 pe = power(kTapE), pl = power(kTapL);
    const i128 x = power(kTapP) - power(kTapAux);
    if (c.pow_valid) {
      const i128 lim = (i128(1) << 47) - 1;
      i128 sp;
      if (c.pow_r > s) {
        const int up = 2 * (c.pow_r - s);
        const i128 mag = c.pow_s < 0 ? -i128(c.pow_s) : i128(c.pow_s);
        sp = (up >= 47 || mag > (lim >> up)) ? (c.pow_s < 0 ? -lim : lim) : i128(c.pow_s) * (i128(1) << up);
        if (sp > lim) sp = lim;
        if (sp < -lim) sp = -lim;
      } else {
        const int down = 2 * (s - c.pow_r);
        sp = down >= 126 ? (c.pow_s < 0 ? -1 : 0) : (i128(c.pow_s) >> down);
      }
      c.pow_s = int64_t(sp + ((x - sp) >> 5));
    } else {
      c.pow_s = int64_t(x);
    }
    c.pow_r = s;
    c.pow_valid = true;
    int64_t ec = 0;
    if (c.pow_s > 0) {
      const i128 dd = round_s(i128(c.pow_s) * (1024 - int64_t(c.d1)), 10);
      if (dd != 0) {
        const i128 nn = pe - pl;
        const i128 q = ((nn < 0 ? -nn : nn) << 14) / dd;
        ec = int64_t(q > 131071 ? 131071 : q);
        if (nn < 0) ec = -ec;
      }
    }

    // Bump-jump
    if (c.bj_en && c.boc_en && c.stage >= 2) {
      const int64_t mve = loop_cordic(ti[kTapVE], tq[kTapVE], false).mag;
      const int64_t mp = loop_cordic(ti[kTapP], tq[kTapP], false).mag;
      const int64_t mvl = loop_cordic(ti[kTapVL], tq[kTapVL], false).mag;
      if (mve > mp && mve >= mvl) {
        c.bj++;
      } else if (mvl > mp) {
        c.bj--;
      } else if (c.bj > 0) {
        c.bj--;
      } else if (c.bj < 0) {
        c.bj++;
      }
      c.bj = int(wrap(c.bj, 9));
      const int64_t j = std::min<int64_t>(int64_t((u128(1) << 32) / (c.boc_k ? c.boc_k : 1)), 0x7fffffff);
      if (c.bj_limit && c.bj == int(c.bj_limit)) {
        step = int32_t(j);
        c.bj = 0;
      } else if (c.bj_limit && c.bj == -int(c.bj_limit)) {
        step = -int32_t(j);
        c.bj = 0;
      }
    }

    // Loop filters
    auto t = [](uint64_t k, int64_t e) { return round_s(i128(k) * e, 24); };
    c.acc = wrap(i128(c.acc) + t(c.kp3, ep) + t(c.kf2, ef), 48);
    c.vel = wrap(i128(c.vel) + c.acc + t(c.kp2, ep) + t(c.kf1, ef), 48);
    const int64_t out = wrap(i128(c.vel) + t(c.kp1, ep), 48);
    c.vel_c = wrap(i128(c.vel_c) + t(c.kd2, ec), 48);
    const int64_t out_c = wrap(i128(c.vel_c) + t(c.kd1, ec), 48);

    const int32_t dc = int32_t(uint32_t(uint64_t(int64_t(round_s(out, 16)))));
    carr = c.carr_seed + uint32_t(dc);
    const i128 aid = round_s(i128(c.aid_scale) * dc, 32);
    const i128 cr = i128(c.code_seed) + aid + round_s(out_c, 16);
    const i128 jj = i128(step >> 10);
    const i128 lo = jj < 0 ? -jj : 0;
    const i128 hi = i128(0xffffffffll) - (jj > 0 ? jj : 0);
    code = uint32_t(uint64_t(cr < lo ? lo : (cr > hi ? hi : cr)));
    c.last_carr = carr;
    c.last_code = code;
  }

  // Stage progress, or the fall back to pull-in on a loss of lock
  if (lock.lol_new && c.stage >= 1) {
    stage_change(c, 1, true);
  } else if (update) {
    const unsigned old = c.stage;
    unsigned next = old;
    if (old == 0) {
      if (c.u < 255) c.u++;
      if (c.u >= c.fll_len) next = 1;
    } else if (old == 1) {
      if (c.u < 255) c.u++;
      if (c.u >= c.pll_len && (c.no_sync || lock.bit_sync || lock.sec_sync)) next = c.lock_use ? 2 : 3;
    } else if (old == 2) {
      if (lock.pll_lock) next = 3;
    }
    if (next != old) stage_change(c, next, false);
  }

  // A correction moves the secondary index after this dump, so the group aligns again
  if (lock.sync_valid) {
    r.sec_delta[0] = c.s0 ? lock.sync_delta % c.s0 : 0;
    r.sec_delta[1] = c.pair && c.s1 ? lock.sync_delta % c.s1 : 0;
    r.integ_delta[0] = c.m ? lock.sync_delta % c.m : 0;
    r.integ_delta[1] = c.pair && c.d ? lock.sync_delta % c.d : 0;
    c.waiting = true;
    c.group = 0;
    for (int k = 0; k < kTaps; ++k) c.sum_i[k] = c.sum_q[k] = 0;
  }
  r.apply = update || lock.sync_valid || step != 0;
  if (r.apply) {
    r.carr_rate = carr;
    r.code_rate = code;
    r.code_step = uint32_t(step);
    r.sync = lock.sync_valid;
    r.half_step = half;
  }
  return r;
}

}  // namespace dgn
