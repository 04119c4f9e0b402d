// =============================================================================
// dgn_signal.h : synthetic GNSS signal and noise source
// =============================================================================
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "dgn_model.h"

namespace dgn {

// -----------------------------------------------------------------------------
// Codes
// -----------------------------------------------------------------------------
// GPS C/A code of one satellite from the G1 and G2 phase-selector definition
std::vector<uint8_t> gps_ca_code(int prn);

// LFSR programming that yields a GPS C/A satellite in the block's generator
struct LfsrProgram {
  uint32_t a_taps, b_taps, a_init, b_init;
  unsigned a_len, b_len;
};
LfsrProgram gps_ca_program(int prn);

// State of a register after a number of steps from its start state
uint32_t lfsr_advance(uint32_t state, uint32_t taps, int stages, unsigned steps);

std::vector<uint8_t> random_code(unsigned length, uint64_t seed);

// -----------------------------------------------------------------------------
// Signal description
// -----------------------------------------------------------------------------
struct SignalSpec {
  int                  stream = 0;
  std::vector<uint8_t> primary[2];       // 0 pilot or single, 1 data of a pair
  std::vector<uint8_t> secondary[2];
  bool                 pair = false;
  double               cn0_dbhz = 45.0;
  double               chips_per_sample = 0.25;
  double               code_phase = 0.0;    // chips at input index 0
  double               code_rate_offset = 0.0;  // divergence, chips per sample
  double               doppler = 0.0;       // cycles per sample
  double               doppler_rate = 0.0;  // cycles per sample squared
  double               carr_phase = 0.0;    // cycles at input index 0
  int                  boc_k = 0;           // 0 for BPSK
  bool                 boc_cos = false;
  std::vector<int8_t>  data_bits;          // one bit per data_periods code periods
  unsigned             data_periods = 20;
  unsigned             sec_phase[2] = {0, 0};  // secondary chip at code period 0
  uint64_t             fade_start = 0, fade_end = 0;  // input indices of a fade
  double               fade_db = 0.0;       // attenuation within the fade
  uint64_t             step_at = 0;         // input index of a Doppler step
  double               doppler_step = 0.0;  // carrier cycles per sample added there
  double               code_step = 0.0;     // chips per sample added there
};

struct PulseSpec {
  uint64_t period = 0;   // input samples, 0 for none
  uint64_t width = 0;
  double   amplitude = 0;
  uint64_t start = 0;    // input index of the first pulse
  bool     random_sign = false;  // each component +-amplitude at random, else (+a, -a)
};

// Source of raw instants for every stream
class SignalSource {
 public:
  SignalSource(const Params& p, uint64_t seed, double noise_sigma = 2.0);
  void add(const SignalSpec& s) { sig_.push_back(s); }
  void pulses(const PulseSpec& p) { pulse_ = p; }
  void set_zero(bool z) { zero_ = z; }
  void set_random_uniform(bool u) { uniform_ = u; }
  // Every code in turn: I steps by one and Q by five per instant, offset per stream
  void set_cycle(bool c) { cycle_ = c; }
  void set_sample_rate(double hz) { fs_ = hz; }
  // Codes of the specified converter (the default), whose code x stands for
  // the level x + 1/2, so a value v becomes code floor(v). Turned off, v is
  // rounded to the nearest code.
  void set_converter_levels(bool on) { levels_ = on; }

  // Next instant, input index advancing by one
  void next(Sample* out);
  uint64_t index() const { return n_; }
  const std::vector<SignalSpec>& signals() const { return sig_; }

  // True carrier phase (cycles) and code phase (chips) of a signal
  double carrier_cycles(int k, double n) const;
  double code_chips(int k, double n) const;
  double amplitude(int k) const;
  bool in_pulse(uint64_t n) const {
    return pulse_.period && n >= pulse_.start && (n - pulse_.start) % pulse_.period < pulse_.width;
  }

 private:
  Params p_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> norm_{0.0, 1.0};
  double sigma_;
  double fs_ = 4.092e6;
  std::vector<SignalSpec> sig_;
  PulseSpec pulse_;
  bool zero_ = false, uniform_ = false, cycle_ = false, levels_ = true;
  uint64_t n_ = 0;
};

// -----------------------------------------------------------------------------
// Double-precision bounds
// -----------------------------------------------------------------------------
// Thermal-noise PLL jitter, degrees, Costas-free form
double pll_jitter_deg(double bn_hz, double cn0_dbhz, double t_s);
// Thermal-noise DLL jitter, chips, normalized early-minus-late envelope
double dll_jitter_chips(double bn_hz, double cn0_dbhz, double t_s, double spacing_chips);

}  // namespace dgn
