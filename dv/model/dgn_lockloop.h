// =============================================================================
// dgn_lockloop.h : lock unit and loop processor models
// =============================================================================
#pragma once

#include <vector>

#include "dgn_model.h"

namespace dgn {

// Logarithm and inverse of the lock unit tables
uint64_t lock_lg(unsigned __int128 x);
uint64_t lock_ex(int64_t y);

// CORDIC of the loop processor: angle in 2^-16 cycle, magnitude with gain
struct CordicOut {
  int16_t angle;
  int64_t mag;
};
CordicOut loop_cordic(int64_t x, int64_t y, bool four_quadrant);

class SpecLock : public LockModel {
 public:
  SpecLock(int channels, const std::vector<uint64_t>* codemem);
  void control(int op, int ch, const std::array<uint32_t, 32>& shadow, uint8_t session, uint8_t gen) override;
  LockState event(const Event& ev, const ChanCfg& cfg, std::vector<Record>& symbols) override;
  void sync_done(int ch) override { ch_[ch].pend_valid = false; }
  bool lol_flag(int ch) const override { return ch_[ch].lol; }

 private:
  struct Chan {
    // Settings
    uint32_t pli_thr = 0, pli_k = 0, lock_n = 1, fll_shift = 0;
    uint32_t period_db = 0, cn0_n = 1, prompt_shift = 0;
    uint32_t sync_mode = 0, bs_count = 0, bs_margin = 0, sym_periods = 0, lol_count = 0;
    bool     pair = false;
    uint32_t sec_base = 0, s0 = 1;
    // State
    uint8_t  session = 0;
    bool     have_prev = false;
    int32_t  ip = 0, qp = 0;
    unsigned prev_periods = 0;
    bool     filt_init = false;
    int64_t  fd = 0;
    uint64_t fp = 0;
    unsigned c_pll = 0, c_fll = 0;
    bool     pll = false, fll = false, slip = false, bit_sync = false, sec_sync = false;
    uint16_t cn0 = 0;
    uint64_t s2 = 0;
    unsigned __int128 s4 = 0;
    unsigned win_count = 0, win_periods = 0;
    uint8_t  hist[20]{};
    // Loss of lock
    unsigned run_hi = 0, run_lo = 0, run_fr = 0;
    bool     armed = false, lol = false;
    // Correction carried but not yet reported applied
    bool     pend_valid = false;
    uint8_t  pend_gen = 0;
    uint32_t pend_delta = 0;
    // Last correction a dump carried, for the indices of later tick latches
    bool     carry_valid = false;
    uint32_t carry_delta = 0;
    uint64_t carry_block = 0;
    std::vector<uint8_t> sg;        // secondary window signs
    std::vector<unsigned> st;       // and their local indices
    // Symbol buffer
    enum { kWait, kSkip, kRun } sym_state = kWait;
    int64_t  skip = 0;
    uint32_t sym_i = 0, sym_q = 0;
    unsigned sym_periods_acc = 0;
    uint64_t sym_start = 0;
    uint32_t sym_count = 0;
  };
  LockState state_of(const Chan& c) const;
  int sec_chip(const Chan& c, unsigned index) const;
  void symbol(Chan& c, int ch, const Event& ev, bool source_dump, bool declared_now, uint32_t sync_delta,
              std::vector<Record>& out);

  std::vector<Chan> ch_;
  const std::vector<uint64_t>* codemem_;
};

class SpecLoop : public LoopModel {
 public:
  explicit SpecLoop(int channels);
  void control(int op, int ch, const std::array<uint32_t, 32>& shadow, uint8_t session, uint8_t gen) override;
  LoopResult dump(const Event& ev, const LockState& lock, const ChanCfg& cfg) override;

  // Stage of a channel, for tests
  unsigned stage(int ch) const { return ch_[ch].stage; }

 private:
  struct Chan {
    // Settings
    uint32_t pll_bw_pull = 0, pll_bw = 0, fll_bw_pull = 0, fll_bw_aid = 0, dll_bw_pull = 0, dll_bw = 0;
    bool     pll3 = false, dll2 = false, pilot = false, no_sync = false, lock_use = false, bj_en = false;
    uint32_t track_acc = 1, bj_limit = 1, nc = 1024, aid_scale = 0, tc = 1023, fll_len = 0, pll_len = 0;
    bool     pair = false, boc_en = false;
    uint32_t boc_k = 1, m = 1, d = 1, d1 = 512, s0 = 1, s1 = 1;
    // State
    bool     active = false;
    uint8_t  session = 0, gen = 0;
    unsigned stage = 0, u = 0;
    bool     coef_valid = false;
    uint64_t kp1 = 0, kp2 = 0, kp3 = 0, kf1 = 0, kf2 = 0, kd1 = 0, kd2 = 0;
    bool     ref_valid = false;
    int64_t  ir = 0, qr = 0;
    int64_t  sum_i[6]{}, sum_q[6]{};
    int64_t  pow_s = 0;               // DLL prompt power estimate S
    int      pow_r = 0;               // normalization shift it was last written at
    bool     pow_valid = false;
    unsigned group = 0;
    bool     waiting = true;
    int64_t  acc = 0, vel = 0, vel_c = 0;
    uint32_t carr_seed = 0, code_seed = 0, last_carr = 0, last_code = 0;
    int      bj = 0;
    // Half-cycle check at the first four-quadrant update, and the update after a step
    bool     half_check = false, half_skip = false;
  };
  void coefficients(Chan& c);
  void reseed(Chan& c, const std::array<uint32_t, 32>& shadow);
  void stage_change(Chan& c, unsigned stage, bool fall_back);

  std::vector<Chan> ch_;
};

}  // namespace dgn
