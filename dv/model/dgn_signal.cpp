// =============================================================================
// dgn_signal.cpp : synthetic GNSS signal and noise source
// =============================================================================
#include "dgn_signal.h"

#include <cmath>

namespace dgn {

// =============================================================================
// Codes
// =============================================================================
namespace {

// G2 phase-selector taps of satellites 1 to 32
const int kG2Select[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9},
    {3, 10}, {2, 3}, {3, 4}, {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10},
    {1, 4}, {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9}, {1, 3}, {4, 6},
    {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};

constexpr uint32_t kG1Taps = (1u << 2) | (1u << 9);
constexpr uint32_t kG2Taps = (1u << 1) | (1u << 2) | (1u << 5) | (1u << 7) | (1u << 8) | (1u << 9);

}  // namespace

std::vector<uint8_t> gps_ca_code(int prn) {
  // Registers as numbered in the signal definition, stage 1 first
  int g1[11], g2[11];
  for (int k = 1; k <= 10; ++k) g1[k] = g2[k] = 1;
  const int s1 = kG2Select[prn - 1][0], s2 = kG2Select[prn - 1][1];
  std::vector<uint8_t> code(1023);
  for (int j = 0; j < 1023; ++j) {
    code[j] = uint8_t(g1[10] ^ g2[s1] ^ g2[s2]);
    const int f1 = g1[3] ^ g1[10];
    const int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int k = 10; k > 1; --k) {
      g1[k] = g1[k - 1];
      g2[k] = g2[k - 1];
    }
    g1[1] = f1;
    g2[1] = f2;
  }
  return code;
}

LfsrProgram gps_ca_program(int prn) {
  // The delayed G2 sequence obeys the G2 recurrence, so the register that
  // outputs its first ten chips from stage 10 downwards reproduces it.
  int g2[11];
  for (int k = 1; k <= 10; ++k) g2[k] = 1;
  const int s1 = kG2Select[prn - 1][0], s2 = kG2Select[prn - 1][1];
  uint32_t b_init = 0;
  for (int j = 0; j < 10; ++j) {
    const int chip = g2[s1] ^ g2[s2];
    b_init |= uint32_t(chip) << (9 - j);
    const int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int k = 10; k > 1; --k) g2[k] = g2[k - 1];
    g2[1] = f2;
  }
  return LfsrProgram{kG1Taps, kG2Taps, 0x3ff, b_init, 10, 10};
}

uint32_t lfsr_advance(uint32_t state, uint32_t taps, int stages, unsigned steps) {
  for (unsigned k = 0; k < steps; ++k) state = lfsr_step(state, taps, stages);
  return state;
}

std::vector<uint8_t> random_code(unsigned length, uint64_t seed) {
  std::mt19937_64 r(seed);
  std::vector<uint8_t> c(length);
  for (auto& v : c) v = uint8_t(r() & 1);
  return c;
}

// =============================================================================
// Signal source
// =============================================================================
SignalSource::SignalSource(const Params& p, uint64_t seed, double noise_sigma)
    : p_(p), rng_(seed), sigma_(noise_sigma) {}

double SignalSource::carrier_cycles(int k, double n) const {
  const SignalSpec& s = sig_[k];
  const double after = n > double(s.step_at) ? n - double(s.step_at) : 0.0;
  return s.carr_phase + s.doppler * n + 0.5 * s.doppler_rate * n * n + s.doppler_step * after;
}

double SignalSource::code_chips(int k, double n) const {
  const SignalSpec& s = sig_[k];
  const double after = n > double(s.step_at) ? n - double(s.step_at) : 0.0;
  return s.code_phase + (s.chips_per_sample + s.code_rate_offset) * n + s.code_step * after;
}

double SignalSource::amplitude(int k) const {
  // C/N0 = A^2 fs / (2 sigma^2)
  return sigma_ * std::sqrt(2.0 * std::pow(10.0, sig_[k].cn0_dbhz / 10.0) / fs_);
}

void SignalSource::next(Sample* out) {
  const double n = double(n_);
  const int lo = -(1 << (p_.sample_bits - 1)), hi = (1 << (p_.sample_bits - 1)) - 1;
  for (int s = 0; s < p_.streams; ++s) {
    double x = 0, y = 0;
    if (cycle_) {
      const uint64_t codes = uint64_t(hi - lo + 1);
      out[s].i = int8_t(lo + int((n_ + 3 * uint64_t(s)) % codes));
      out[s].q = int8_t(lo + int((5 * n_ + uint64_t(s)) % codes));
      continue;
    }
    if (uniform_) {
      out[s].i = int8_t(lo + int(rng_() % uint64_t(hi - lo + 1)));
      out[s].q = int8_t(lo + int(rng_() % uint64_t(hi - lo + 1)));
      continue;
    }
    for (size_t k = 0; k < sig_.size(); ++k) {
      const SignalSpec& g = sig_[k];
      if (g.stream != s) continue;
      const double cp = code_chips(int(k), n);
      const double fl = std::floor(cp);
      const uint64_t chip_abs = uint64_t(int64_t(fl));
      const size_t len = g.primary[0].size();
      const uint64_t period = chip_abs / len;
      const size_t j = chip_abs % len;
      double sub = 1.0;
      if (g.boc_k) {
        const double u = cp - fl;
        if (!g.boc_cos) {
          sub = (int64_t(std::floor(g.boc_k * u)) & 1) ? -1.0 : 1.0;
        } else {
          const int q = int(int64_t(std::floor(2.0 * g.boc_k * u)) & 3);
          sub = (q == 0 || q == 3) ? 1.0 : -1.0;
        }
      }
      auto comp_value = [&](int c) {
        int chip = g.primary[c][j];
        if (!g.secondary[c].empty()) {
          chip ^= g.secondary[c][(period + g.sec_phase[c]) % g.secondary[c].size()];
        }
        return chip ? -1.0 : 1.0;
      };
      double v;
      if (g.pair) {
        double d = comp_value(1);
        if (!g.data_bits.empty()) d *= g.data_bits[(period / g.data_periods) % g.data_bits.size()];
        v = (comp_value(0) + d) * std::sqrt(0.5);
      } else {
        v = comp_value(0);
        if (!g.data_bits.empty()) v *= g.data_bits[(period / g.data_periods) % g.data_bits.size()];
      }
      const bool faded = n_ >= g.fade_start && n_ < g.fade_end;
      const double a = amplitude(int(k)) * (faded ? std::pow(10.0, -g.fade_db / 20.0) : 1.0) * v * sub;
      const double ph = 2.0 * M_PI * carrier_cycles(int(k), n);
      x += a * std::cos(ph);
      y += a * std::sin(ph);
    }
    if (in_pulse(n_)) {
      if (pulse_.random_sign) {
        x += (rng_() & 1) ? pulse_.amplitude : -pulse_.amplitude;
        y += (rng_() & 1) ? pulse_.amplitude : -pulse_.amplitude;
      } else {
        x += pulse_.amplitude;
        y -= pulse_.amplitude;
      }
    }
    if (!zero_) {
      x += sigma_ * norm_(rng_);
      y += sigma_ * norm_(rng_);
    }
    const long qi = levels_ ? long(std::floor(x)) : std::lround(x);
    const long qq = levels_ ? long(std::floor(y)) : std::lround(y);
    out[s].i = int8_t(qi < lo ? lo : (qi > hi ? hi : qi));
    out[s].q = int8_t(qq < lo ? lo : (qq > hi ? hi : qq));
  }
  ++n_;
}

// =============================================================================
// Bounds
// =============================================================================
double pll_jitter_deg(double bn_hz, double cn0_dbhz, double t_s) {
  const double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return 180.0 / M_PI * std::sqrt(bn_hz / cn0 * (1.0 + 1.0 / (2.0 * t_s * cn0)));
}

double dll_jitter_chips(double bn_hz, double cn0_dbhz, double t_s, double spacing_chips) {
  const double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  const double d = spacing_chips;
  return std::sqrt(bn_hz * d / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - d) * t_s * cn0)));
}

}  // namespace dgn
