// =============================================================================
// dgn_acq_model_test.cpp : self-test of the acquisition model
// =============================================================================
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "dgn_acq_model.h"
#include "dgn_signal.h"

namespace {

using cplx = std::complex<double>;

int failures = 0;

void check(bool ok, const std::string& what) {
  std::printf("%s %s\n", ok ? "ok  " : "FAIL", what.c_str());
  if (!ok) ++failures;
}

// -----------------------------------------------------------------------------
// Double-precision reference
// -----------------------------------------------------------------------------
// DFT scaled by 1/N, exp(-j) forward and exp(+j) inverse
std::vector<cplx> dft(const std::vector<cplx>& x, bool inverse) {
  const int n_points = int(x.size());
  std::vector<cplx> turn(n_points), y(n_points);
  for (int k = 0; k < n_points; ++k) {
    const double a = 2.0 * M_PI * k / n_points;
    turn[k]        = cplx(std::cos(a), inverse ? std::sin(a) : -std::sin(a));
  }
  for (int k = 0; k < n_points; ++k) {
    cplx acc = 0.0;
    for (int n = 0; n < n_points; ++n) acc += x[n] * turn[(int64_t(n) * k) % n_points];
    y[k] = acc / double(n_points);
  }
  return y;
}

// Halving levels of a pass: every level in full scaling; in half scaling the
// radix-2 step of an odd nu and the first butterfly of each pair
int halvings(int nu, bool half_scale) { return half_scale ? (nu + 1) / 2 : nu; }

// Worst-case distance of any output from the DFT scaled by 2^-halvings, in
// LSB, for inputs of modulus at most r. Each step is walked in pass order.
// A halving adds at most 0.5 per component, sqrt(2)/2 in modulus; a
// saturating butterfly adds nothing while no value reaches the limit, which
// the inputs of the half-scaled tests keep clear of. A twiddle multiply adds
// its rounding, sqrt(2)/2, and the table error of at most 0.5/16384 per
// component, r_step*sqrt(2)/2/16384 on a value of modulus r_step. An error
// after a step reaches one output through 2^u paths of gain 2^-u' each,
// where u counts the later butterfly levels and u' the later halvings, so
// it grows by 2^(later unhalved levels), and by the twiddle gain
// 1 + sqrt(2)/2/16384 of each later twiddle.
double fft_bound(int nu, double r, bool half_scale) {
  const double node = std::sqrt(0.5);
  struct Step {
    bool butterfly, halved, twiddle;
  };
  std::vector<Step> steps;
  if (nu & 1) {
    steps.push_back({true, true, false});
    steps.push_back({false, false, true});
  }
  for (int m = nu - (nu & 1); m >= 2; m -= 2) {
    steps.push_back({true, true, false});
    steps.push_back({true, !half_scale, false});
    if (m > 2) steps.push_back({false, false, true});
  }
  double bound = 0.0, growth = 1.0;
  for (size_t k = 0; k < steps.size(); ++k) {
    if (steps[k].butterfly && !steps[k].halved) growth *= 2.0;
    double e = 0.0;
    if (steps[k].butterfly && steps[k].halved) e = node;
    if (steps[k].twiddle) e = node + (r * growth + 64.0) * node / 16384.0;
    double later = 1.0;
    for (size_t j = k + 1; j < steps.size(); ++j) {
      if (steps[j].butterfly && !steps[j].halved) later *= 2.0;
      if (steps[j].twiddle) later *= 1.0 + node / 16384.0;
    }
    bound += e * later;
  }
  return bound;
}

// -----------------------------------------------------------------------------
// FFT pass against the DFT
// -----------------------------------------------------------------------------
enum Input { kCircle, kGauss, kTone };

// Inputs within a radius that no level of the pass can push past the range
std::vector<cplx> make_input(Input kind, int nu, double limit, std::mt19937_64& rng, double& radius) {
  const int n_points = 1 << nu;
  std::vector<cplx> x(n_points);
  std::uniform_real_distribution<double> uni(-1.0, 1.0);
  std::normal_distribution<double> gauss(0.0, limit / 4.5);
  radius = 0.0;
  for (int n = 0; n < n_points; ++n) {
    cplx v;
    if (kind == kCircle) {
      do v = cplx(uni(rng), uni(rng)); while (std::abs(v) > 1.0);
      v *= limit;
    } else if (kind == kGauss) {
      do v = cplx(gauss(rng), gauss(rng)); while (std::abs(v) > limit);
    } else {
      const double a = 2.0 * M_PI * (37.25 * n) / n_points;
      v              = 0.92 * limit * cplx(std::cos(a), std::sin(a));
    }
    v    = cplx(std::round(std::clamp(v.real(), -32767.0, 32767.0)),
                std::round(std::clamp(v.imag(), -32767.0, 32767.0)));
    x[n] = v;
    radius = std::max(radius, std::abs(v));
  }
  return x;
}

void fft_against_dft() {
  std::mt19937_64 rng(20240611);
  const char* names[] = {"circle", "gauss", "tone"};
  for (int half_scale = 0; half_scale < 2; ++half_scale) {
    for (int nu = 1; nu <= 13; ++nu) {
      const int n_points = 1 << nu;
      const int unhalved = nu - halvings(nu, half_scale);
      const double limit = 32000.0 / double(1 << unhalved);
      const double scale = std::ldexp(double(n_points), -halvings(nu, half_scale));
      for (int inverse = 0; inverse < 2; ++inverse) {
        for (Input kind : {kCircle, kGauss, kTone}) {
          double radius;
          const auto x = make_input(kind, nu, limit, rng, radius);
          std::vector<short> re(n_points), im(n_points), pre(n_points), pim(n_points),
              nre(n_points), nim(n_points);
          for (int n = 0; n < n_points; ++n) {
            re[n] = short(x[n].real());
            im[n] = short(x[n].imag());
          }
          dgn_acq_fft(re.data(), im.data(), nu, inverse, half_scale, pre.data(), pim.data());
          dgn_acq_fft_natural(re.data(), im.data(), nu, inverse, half_scale, nre.data(), nim.data());
          const auto y = dft(x, inverse);
          double worst = 0.0, power = 0.0;
          bool order_ok = true;
          for (int k = 0; k < n_points; ++k) {
            const int p = dgn_acq_bit_reverse(k, nu);
            if (pre[p] != nre[k] || pim[p] != nim[k]) order_ok = false;
            const double e = std::abs(cplx(nre[k], nim[k]) - y[k] * scale);
            worst          = std::max(worst, e);
            power += std::norm(cplx(nre[k], nim[k]) - y[k] * scale);
          }
          const double bound = fft_bound(nu, radius, half_scale);
          char what[200];
          std::snprintf(what, sizeof what,
                        "fft %s N=%5d %s %-6s worst %.2f LSB rms %.2f LSB bound %.2f LSB",
                        half_scale ? "half" : "full", n_points, inverse ? "inverse" : "forward",
                        names[kind], worst, std::sqrt(power / n_points), bound);
          check(worst <= bound && order_ok, what);
        }
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Exact cases
// -----------------------------------------------------------------------------
// An impulse at point 0 stays on offset 0 of every quarter, where the twiddle
// is one, so every output is the input halved once per halving level with
// rounding. A constant input collects in bin 0, doubled by every unhalved
// level, and leaves zeros elsewhere.
void exact_cases() {
  for (int half_scale = 0; half_scale < 2; ++half_scale) {
    for (int nu = 1; nu <= 13; ++nu) {
      const int n_points = 1 << nu;
      const std::string what = std::string(half_scale ? " half" : " full") + " N=" + std::to_string(n_points);
      for (int inverse = 0; inverse < 2; ++inverse) {
        std::vector<short> re(n_points, 0), im(n_points, 0), ore(n_points), oim(n_points);
        re[0] = 32767;
        im[0] = -32767;
        int want_re = 32767, want_im = -32767;
        for (int s = 0; s < halvings(nu, half_scale); ++s) {
          want_re = (want_re + 1) >> 1;
          want_im = (want_im + 1) >> 1;
        }
        dgn_acq_fft(re.data(), im.data(), nu, inverse, half_scale, ore.data(), oim.data());
        bool ok = true;
        for (int p = 0; p < n_points; ++p) ok &= ore[p] == want_re && oim[p] == want_im;
        check(ok, "impulse" + what + (inverse ? " inverse" : " forward"));

        std::fill(re.begin(), re.end(), short(-12));
        std::fill(im.begin(), im.end(), short(5));
        dgn_acq_fft_natural(re.data(), im.data(), nu, inverse, half_scale, ore.data(), oim.data());
        const int gain = 1 << (nu - halvings(nu, half_scale));
        ok = ore[0] == -12 * gain && oim[0] == 5 * gain;
        for (int k = 1; k < n_points; ++k) ok &= ore[k] == 0 && oim[k] == 0;
        check(ok, "constant" + what + (inverse ? " inverse" : " forward"));
      }
    }
  }

  // Half scaling saturates the second butterflies: a full-scale constant
  // clamps at 32,767 in bin 0 where full scaling keeps it
  const int n_points = 1 << 10;
  std::vector<short> re(n_points, 30000), im(n_points, -30000), ore(n_points), oim(n_points);
  dgn_acq_fft_natural(re.data(), im.data(), 10, 0, 1, ore.data(), oim.data());
  check(ore[0] == 32767 && oim[0] == -32767, "half scaling saturates the second butterflies");
  dgn_acq_fft_natural(re.data(), im.data(), 10, 0, 0, ore.data(), oim.data());
  check(ore[0] == 30000 && oim[0] == -30000, "full scaling keeps a full-scale constant");
}

void twiddle_tables() {
  bool ok = true;
  for (int k = 0; k < 16384; ++k) {
    const double a = 2.0 * M_PI * k / 16384.0;
    ok &= std::abs(dgn_acq_twiddle_cos(k) - 16384.0 * std::cos(a)) <= 0.5 + 1e-9;
    ok &= std::abs(dgn_acq_twiddle_sin(k) - 16384.0 * std::sin(a)) <= 0.5 + 1e-9;
  }
  check(ok, "twiddle tables within half an LSB of 16384 cos and sin");
  check(dgn_acq_twiddle_cos(0) == 16384 && dgn_acq_twiddle_sin(4096) == 16384 &&
            dgn_acq_twiddle_cos(8192) == -16384 && dgn_acq_twiddle_sin(12288) == -16384 &&
            dgn_acq_twiddle_cos(4096) == 0 && dgn_acq_twiddle_sin(0) == 0,
        "twiddle tables at the quarter turns");
  bool sym = true;
  for (int k = 1; k < 16384; ++k) {
    sym &= dgn_acq_twiddle_cos(k) == dgn_acq_twiddle_cos(16384 - k);
    sym &= dgn_acq_twiddle_sin(k) == -dgn_acq_twiddle_sin(16384 - k);
  }
  check(sym, "twiddle tables even and odd about the half turn");
}


// -----------------------------------------------------------------------------
// Code replica
// -----------------------------------------------------------------------------
dgn_acq::Code lfsr_code(const dgn::LfsrProgram& p, unsigned length, unsigned tag) {
  dgn_acq::Code c;
  c.cfg = length | (tag << 24);
  c.lfsr = p.a_len | (p.b_len << 4) | (p.a_taps << 8);
  c.taps = p.b_taps;
  c.init = p.a_init | (p.b_init << 16);
  return c;
}

void replica_cases() {
  std::vector<uint64_t> codemem(16384, 0);
  bool gold = true;
  for (int prn = 1; prn <= 32; ++prn) {
    const auto want = dgn::gps_ca_code(prn);
    const dgn_acq::Code c = lfsr_code(dgn::gps_ca_program(prn), 1023, prn);
    for (unsigned j = 0; j < 1023; ++j) gold &= dgn_acq::code_chip(c, codemem, j) == want[j];
  }
  check(gold, "LFSR Gold codes reproduce GPS C/A satellites 1 to 32");

  const auto bits = dgn::random_code(4092, 77);
  for (size_t j = 0; j < bits.size(); ++j) codemem[(16380 + j / 64) % 16384] |= uint64_t(bits[j]) << (j % 64);
  dgn_acq::Code m;
  m.cfg = 4092 | (1u << 14);
  m.taps = 16380u << 16;
  bool mem_ok = true;
  for (unsigned j = 0; j < 4092; ++j) mem_ok &= dgn_acq::code_chip(m, codemem, j) == bits[j];
  check(mem_ok, "memory code read across the end of code memory");

  // Replica at N = 1,024 of a 1,023-chip code: chip floor(n L / N)
  std::vector<dgn_acq::Cplx> u;
  const dgn_acq::Code ca = lfsr_code(dgn::gps_ca_program(7), 1023, 7);
  dgn_acq::code_input(ca, codemem, 10, u);
  const auto c7 = dgn::gps_ca_code(7);
  bool rep_ok = true;
  for (int n = 0; n < 1024; ++n) {
    const int want = c7[size_t(n) * 1023 / 1024] ? -16384 : 16384;
    rep_ok &= u[n].re == want && u[n].im == 0;
  }
  check(rep_ok, "BPSK replica of 1,023 chips over 1,024 points");

  // BOC(1,1) sine and cosine phases on a 4-chip code over 1,024 points:
  // 256 points per chip, halves of a chip for sine, quarters for cosine
  dgn_acq::Code boc;
  boc.cfg = 4 | (1u << 14) | (1u << 15) | (2u << 17);
  boc.taps = 100u << 16;
  codemem[100] = 0x5;   // chips 1, 0, 1, 0
  dgn_acq::code_input(boc, codemem, 10, u);
  bool sine_ok = true;
  for (int n = 0; n < 1024; ++n) {
    const int chip = ((n / 256) & 1) ? 1 : -1;
    const int sub = (n % 256) < 128 ? 1 : -1;
    sine_ok &= u[n].re == 16384 * chip * sub;
  }
  check(sine_ok, "BOC(1,1) sine replica");
  boc.cfg |= 1u << 16;
  dgn_acq::code_input(boc, codemem, 10, u);
  bool cos_ok = true;
  for (int n = 0; n < 1024; ++n) {
    const int chip = ((n / 256) & 1) ? 1 : -1;
    const int q = (n % 256) / 64;
    const int sub = (q == 0 || q == 3) ? 1 : -1;
    cos_ok &= u[n].re == 16384 * chip * sub;
  }
  check(cos_ok, "BOC(1,1) cosine replica");
}

// -----------------------------------------------------------------------------
// Input chain and forward signal input
// -----------------------------------------------------------------------------
void input_cases() {
  // Two samples per point, no center offset: phase index 0 (C 2, S 1)
  const int xi[8] = {1, -2, 3, 7, -8, 0, 5, 5}, xq[8] = {0, 1, -1, 2, 3, -3, 7, -7};
  auto ring = [&](uint64_t s) { return dgn_acq::Point{xi[s], xq[s]}; };
  std::vector<uint64_t> first;
  auto pts = dgn_acq::input_chain(ring, 0, 4, 0, 0x80000000u, 0, &first);
  auto level = [](int x) { return 2 * x + 1; };
  bool ok = pts.size() == 4;
  for (int p = 0; p < 4 && ok; ++p) {
    const int a = 2 * p, b = a + 1;
    const int si = 2 * level(xi[a]) + level(xq[a]) + 2 * level(xi[b]) + level(xq[b]);
    const int sq = 2 * level(xq[a]) - level(xi[a]) + 2 * level(xq[b]) - level(xi[b]);
    ok &= pts[p].i == (si + 1) >> 1 && pts[p].q == (sq + 1) >> 1;
    ok &= first[p] == uint64_t(a);
  }
  check(ok, "resampler sums two mixed samples per point at ratio 1/2");

  // Center of 1/8 cycle per sample steps the phase index by one each sample
  pts = dgn_acq::input_chain(ring, 0, 8, 0x20000000u, 0xffffffffu, 1, &first);
  static const int kc[8] = {2, 1, -1, -2, -2, -1, 1, 2}, ks[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  ok = pts.size() == 8 && first[0] == 0;
  // rho reaches 2^32 at the second sample first, then at every sample
  for (int p = 0; p < 8 && ok; ++p) {
    int si = 0, sq = 0;
    const int m_first = p == 0 ? 0 : p + 1, m_last = p + 1;
    if (m_last >= 8) break;
    for (int m = m_first; m <= m_last; ++m) {
      si += level(xi[m]) * kc[m & 7] + level(xq[m]) * ks[m & 7];
      sq += level(xq[m]) * kc[m & 7] - level(xi[m]) * ks[m & 7];
    }
    auto rq = [](int v) { return std::clamp((v + 2) >> 2, -127, 127); };
    ok &= pts[p].i == rq(si) && pts[p].q == rq(sq);
  }
  check(ok, "mixer phase steps and requantizer rounding at SHIFT 1");

  // Requantizer saturation
  const int big[4] = {7, 7, 7, 7};
  auto ring_big = [&](uint64_t s) { return dgn_acq::Point{big[s % 4], -big[s % 4]}; };
  pts = dgn_acq::input_chain(ring_big, 0, 1, 0, 0x01000000u, 0, &first);
  check(pts.size() == 1 && pts[0].i == 127 && pts[0].q == -127 && first[1] == 256,
        "requantizer clamps to 127 and -127");

  // Premix of a constant: u = 128 x e^(-j pi n / N) within the rounding and
  // the table error of 0.5 per twiddle component
  std::vector<dgn_acq::Point> block(1024, dgn_acq::Point{100, -50});
  std::vector<dgn_acq::Cplx> u;
  dgn_acq::signal_input(block.data(), 10, true, true, 1, u);
  bool pre_ok = true;
  for (int n = 0; n < 1024; ++n) {
    if (n < 512) {
      pre_ok &= u[n].re == 0 && u[n].im == 0;
      continue;
    }
    const cplx want = 128.0 * cplx(100, -50) * std::polar(1.0, -M_PI * n / 1024);
    const double bound = 0.5 + 150.0 * 0.5 / 128.0;
    pre_ok &= std::abs(u[n].re - want.real()) <= bound && std::abs(u[n].im - want.imag()) <= bound;
  }
  check(pre_ok, "half-bin premix of half 1 within 1.1 LSB, half 0 zero");
}

// -----------------------------------------------------------------------------
// Detector arithmetic
// -----------------------------------------------------------------------------
void detector_cases() {
  int acc[1024], pw[1024];
  for (int t = 0; t < 1024; ++t) pw[t] = t * 1000;
  int e = dgn_acq_accumulate(acc, 0, pw, 7, 10, 1);
  check(e == 7 && acc[5] == 5000, "first block sets A and E_A");
  e = dgn_acq_accumulate(acc, e, pw, 8, 10, 0);
  check(e == 7 && acc[5] == 5000 + 5000 / 4, "larger exponent shifts the new powers by 2(E - E_A)");
  e = dgn_acq_accumulate(acc, e, pw, 5, 10, 0);
  check(e == 5 && acc[5] == (6250 >> 4) + 5000, "smaller exponent shifts A and takes E");
  const int before = acc[1023];
  e = dgn_acq_accumulate(acc, e, pw, 21, 10, 0);
  check(e == 5 && acc[1023] == before, "shift of 32 or more adds zero");
  for (int t = 0; t < 1024; ++t) pw[t] = int(0x7fffffff);
  e = dgn_acq_accumulate(acc, e, pw, 5, 10, 0);
  e = dgn_acq_accumulate(acc, e, pw, 5, 10, 0);
  e = dgn_acq_accumulate(acc, e, pw, 5, 10, 0);
  check(uint32_t(acc[3]) == 0xffffffffu, "accumulation saturates at 2^32 - 1");

  // Peak, lowest of equal cells, second peak outside the exclusion, sum
  std::vector<uint32_t> a(1024, 10);
  a[100] = 500;
  a[900] = 500;
  a[103] = 400;
  a[1020] = 300;
  dgn_acq::BinResult r;
  dgn_acq::bin_result(a, 3, r);
  check(r.peak == 500 && r.tau == 100 && r.second == 500, "equal peaks: lowest cell, other one second");
  a[900] = 10;
  dgn_acq::bin_result(a, 3, r);
  check(r.second == 300, "cell at distance EXCL excluded");
  dgn_acq::bin_result(a, 2, r);
  check(r.second == 400, "cell beyond EXCL taken");
  a[100] = 10;
  a[103] = 10;
  a[2] = 600;
  dgn_acq::bin_result(a, 6, r);
  check(r.tau == 2 && r.second == 10, "exclusion wraps around the block");
  check(r.sum == 10ull * 1022 + 600 + 300, "sum over every cell");

  // Threshold: strict comparison
  check(!dgn_acq::passes(1000, uint64_t(1000) << 10, 10, 256), "peak equal to T times the mean fails");
  check(dgn_acq::passes(1001, uint64_t(1000) << 10, 10, 256), "peak above T times the mean passes");
  check(dgn_acq::passes(0xffffffffu, (uint64_t(1) << 45) - 1, 13, 0xffff) == false,
        "threshold product wider than 64 bits");
  check(!dgn_acq::ratio_greater(2, 20, 1, 10) && dgn_acq::ratio_greater(3, 20, 1, 10),
        "ratio comparison of equal and larger ratios");

  // Interpolation
  dgn_acq::BinResult d[3];
  uint32_t norm[3];
  int e_min = 0;
  d[0].peak = 100; d[1].peak = 400; d[2].peak = 300;
  d[0].exponent = d[1].exponent = d[2].exponent = 4;
  int delta = dgn_acq::interpolate(d, norm, e_min);
  check(delta == 128 * 200 / 400 && e_min == 4, "interpolation delta 128 num / den");
  d[2].peak = 100; d[0].peak = 300;
  delta = dgn_acq::interpolate(d, norm, e_min);
  check(delta == -64, "negative delta truncated toward zero");
  d[0].peak = 301;
  delta = dgn_acq::interpolate(d, norm, e_min);
  check(delta == -128 * 201 / 399, "truncation toward zero of a negative quotient");
  d[1].peak = 100; d[0].peak = 50; d[2].peak = 200;
  delta = dgn_acq::interpolate(d, norm, e_min);
  check(delta == 128, "den not positive gives 128 by the sign of num");
  d[0].peak = 200; d[2].peak = 200;
  delta = dgn_acq::interpolate(d, norm, e_min);
  check(delta == 0, "den not positive and num zero gives 0");
  d[0].peak = 400; d[1].peak = 400; d[2].peak = 400;
  d[0].exponent = 3; d[1].exponent = 4; d[2].exponent = 20;
  delta = dgn_acq::interpolate(d, norm, e_min);
  check(e_min == 3 && norm[0] == 400 && norm[1] == 100 && norm[2] == 0 && delta == -128,
        "peaks brought to the smallest exponent");
}

// -----------------------------------------------------------------------------
// Whole job on a synthetic GPS C/A signal
// -----------------------------------------------------------------------------
struct Synth {
  std::vector<dgn_acq::Point> x;
  dgn_acq::Point at(uint64_t s) const { return s < x.size() ? x[s] : dgn_acq::Point{}; }
};

// Stream samples at fs of one satellite, 4-bit, chip 0 at stream sample
// chip0 and Doppler in Hz above the center
Synth gps_samples(int prn, double fs, double doppler, double chip0, double cn0, uint64_t count,
                  uint64_t seed, const std::vector<int8_t>& bits = {}) {
  dgn::Params p;
  p.streams = 1;
  dgn::SignalSource src(p, seed, 2.0);
  src.set_converter_levels(true);
  src.set_sample_rate(fs);
  dgn::SignalSpec g;
  g.primary[0] = dgn::gps_ca_code(prn);
  g.cn0_dbhz = cn0;
  g.chips_per_sample = 1.023e6 / fs;
  g.code_phase = 1023.0 - chip0 * g.chips_per_sample;   // chip 0 of period 1 at chip0
  g.doppler = doppler / fs;
  g.carr_phase = 0.3;
  g.data_bits = std::vector<int8_t>(bits.begin(), bits.end());
  g.data_periods = 1;
  src.add(g);
  Synth s;
  s.x.resize(count);
  dgn::Sample out[1];
  for (uint64_t n = 0; n < count; ++n) {
    src.next(out);
    s.x[n] = {out[0].i, out[0].q};
  }
  return s;
}

void whole_job_cases() {
  const double fs = 8.184e6;
  const uint32_t ratio = uint32_t(std::llround(4096.0 / 8184.0 * 4294967296.0));
  // Satellite 5, Doppler 3.3 half-bins, chip 0 at 2,000 samples (1,001.0 points)
  const double doppler = 3.3 * 500.0;
  const Synth s = gps_samples(5, fs, doppler, 2000.0, 45.0, 40000, 5);
  dgn_acq::Job job;
  job.reg_write(0x000, (2u << 4) | (1u << 6) | (0u << 8));   // N 4,096, VERIFY
  job.reg_write(0x004, 1 | (2u << 8) | (8u << 16));
  job.reg_write(0x008, 3);
  job.reg_write(0x00C, 21 | (uint32_t(uint8_t(-10)) << 16));
  job.reg_write(0x01C, ratio);
  job.reg_write(0x020, (16u * 256) | ((16u * 256) << 16));
  for (int c = 0; c < 3; ++c) {
    const dgn_acq::Code code = lfsr_code(dgn::gps_ca_program(4 + c), 1023, 40 + c);
    job.code[c] = code;
  }
  job.job = 9;
  std::vector<uint64_t> codemem(16384, 0);
  dgn_acq::JobModel m;
  const auto recs = m.run(job, [&](uint64_t n) { return s.at(n); }, codemem, 0, 0);
  check(recs.size() == 4, "three search records and one verification record, got " + std::to_string(recs.size()));
  if (recs.size() != 4) return;
  const auto& w = recs[1];
  const int hbin = int16_t(w[2] >> 48);
  const int tau = int((w[2] >> 32) & 0x1fff);
  const double want_tau = 2000.0 * 4096.0 / 8184.0;
  char what[200];
  std::snprintf(what, sizeof what, "satellite 5 passes at h %d cell %d (expected 3 and %.1f), ratio %.1f", hbin, tau,
                want_tau, double(uint32_t(w[2])) * 4096.0 / double(w[4] & ((1ull << 45) - 1)));
  check(((w[0] >> 24) & 1) && hbin == 3 && std::abs(tau - want_tau) <= 1.5 && ((w[0] >> 32) & 0xff) == 13,
        what);
  check(!((recs[0][0] >> 24) & 1) && !((recs[2][0] >> 24) & 1), "satellites 4 and 6 absent do not pass");
  check((recs[0][0] & 0xff) == 4 && ((recs[1][0] >> 8) & 0xff) == 1 && ((recs[1][0] >> 16) & 0xff) == 41 &&
            (recs[1][0] >> 56) == 9 && ((recs[1][0] >> 40) & 0xff) == 1 && recs[1][5] == 2,
        "search record type, code index, tag, job, K and size");
  const auto& v = recs[3];
  const int doppler_q8 = int16_t(v[3] & 0xffff);
  std::snprintf(what, sizeof what, "verification of satellite 5: estimate %.3f half-bins (true 3.300)",
                doppler_q8 / 256.0);
  check((v[0] & 0xff) == 5 && ((v[0] >> 24) & 1) && std::abs(doppler_q8 - 3.3 * 256) <= 64, what);
  check(m.verify_sidx == (v[1] & dgn_acq::kSidxMask) && m.verify_sidx > 8180 && m.verify_sidx < 8190,
        "verification blocks follow the search blocks, block 0 at sample " + std::to_string(m.verify_sidx));
}

// Data bit change in the middle of every block, signal a quarter bin above
// the center. A full block spreads the signal to 0.75 bins either side, 2.8
// dB down, where the search reports the wrong Doppler. The difference pass
// of half-block mode undoes the change and finds the right bin and cell.
void half_block_cases() {
  const double fs = 8.184e6;
  const uint32_t ratio = uint32_t(std::llround(4096.0 / 8184.0 * 4294967296.0));
  std::vector<int8_t> bits;
  for (int k = 0; k < 40; ++k) bits.push_back(k & 1 ? -1 : 1);
  for (uint64_t seed = 1; seed <= 3; ++seed) {
    const Synth s = gps_samples(12, fs, 250.0, 4092.0, 48.0, 20000, seed, bits);
    bool right[2] = {};
    std::string seen;
    for (int half = 0; half < 2; ++half) {
      dgn_acq::Job job;
      job.reg_write(0x000, (2u << 4) | (uint32_t(half) << 3));
      job.reg_write(0x004, 1 | (8u << 16));
      job.reg_write(0x008, 1);
      job.reg_write(0x00C, 9 | (uint32_t(uint8_t(-4)) << 16));
      job.reg_write(0x01C, ratio);
      job.reg_write(0x020, 16u * 256);
      job.code[0] = lfsr_code(dgn::gps_ca_program(12), 1023, 12);
      std::vector<uint64_t> codemem(16384, 0);
      dgn_acq::JobModel m;
      const auto recs = m.run(job, [&](uint64_t n) { return s.at(n); }, codemem, 0, 0);
      const auto& w = recs.at(0);
      const int hbin = int16_t(w[2] >> 48);
      const int tau = int((w[2] >> 32) & 0x1fff);
      right[half] = ((w[0] >> 24) & 1) && (hbin == 0 || hbin == 1) && std::abs(tau - 2046) <= 2;
      seen += std::string(half ? ", half-block " : "full block ") + ((w[0] >> 24) & 1 ? "passes" : "fails") +
              " at h " + std::to_string(hbin) + " cell " + std::to_string(tau);
      check(((w[0] >> 25) & 1) == uint64_t(half), "half-block flag of the search record");
    }
    check(!right[0] && right[1], "bit change mid-block, seed " + std::to_string(seed) + ": " + seen);
  }
}

// -----------------------------------------------------------------------------
// Job checks
// -----------------------------------------------------------------------------
void job_checks() {
  dgn_acq::Job ok;
  ok.reg_write(0x000, 2u << 4);
  ok.reg_write(0x004, 1);
  ok.reg_write(0x008, 2);
  ok.reg_write(0x00C, 3);
  ok.reg_write(0x01C, 256);
  ok.reg_write(0x100, 1023);
  ok.reg_write(0x110, 1023);
  check(ok.check(8192) == 0, "job checks pass a plain job");
  struct Case {
    uint32_t offset, data;
    int fft_max, reason;
    const char* what;
  };
  const Case cases[] = {
      {0x008, 0, 8192, 1, "no codes"},           {0x008, 33, 8192, 1, "33 codes"},
      {0x00C, 0, 8192, 2, "no bins"},            {0x00C, 65, 8192, 2, "65 bins"},
      {0x00C, 1 | (0x80u << 16), 8192, 2, "BIN0 -128"}, {0x00C, 8 | (120u << 16), 8192, 2, "last index 127"},
      {0x00C, 2 | (0x81u << 16), 8192, 0, "BIN0 -127"}, {0x00C, 7 | (120u << 16), 8192, 0, "last index 126"},
      {0x000, 2u << 4, 2048, 3, "N above FFT_MAX"}, {0x004, 0, 8192, 4, "K of 0"},
      {0x000, (2u << 4) | (1u << 6), 8192, 4, "VK of 0"}, {0x01C, 255, 8192, 5, "ratio 255"},
      {0x004, 17, 8192, 0, "K N above 65,536 streamed"},  {0x110, 0, 8192, 9, "length 0"},
      {0x110, 1023 | (1u << 15), 8192, 9, "BOC ratio 0"}};
  for (const Case& c : cases) {
    dgn_acq::Job j = ok;
    j.reg_write(c.offset, c.data);
    check(j.check(c.fft_max) == c.reason, std::string("job check: ") + c.what);
  }

  // Streamed dwell that cannot keep up: 5 (1 + HALF) ACQ_RATIO above 2^35
  struct Dwell {
    bool half, verify;
    unsigned vk;
    uint32_t ratio;
    int reason;
    const char* what;
  };
  const uint32_t limit = uint32_t((uint64_t(1) << 35) / 10);
  const Dwell dwells[] = {{true, true, 17, limit, 0, "half-block dwell at 2^35 / 10"},
                          {true, true, 17, limit + 1, 8, "half-block dwell above 2^35 / 10"},
                          {true, true, 16, 0xffffffffu, 0, "half-block dwell that fits the snapshot"},
                          {true, false, 17, 0xffffffffu, 0, "VK ignored without VERIFY"},
                          {false, true, 17, 0xffffffffu, 0, "full-block dwell at the largest ratio"}};
  for (const Dwell& d : dwells) {
    dgn_acq::Job j = ok;
    j.reg_write(0x000, (2u << 4) | (uint32_t(d.half) << 3) | (uint32_t(d.verify) << 6));
    j.reg_write(0x004, 1 | (d.vk << 8));
    j.reg_write(0x01C, d.ratio);
    check(j.check(8192) == d.reason, std::string("job check: ") + d.what);
    j.reg_write(0x110, 0);
    check(j.check(8192) == (d.reason ? d.reason : 9), std::string("job check, length 0 too: ") + d.what);
  }
}

// -----------------------------------------------------------------------------
// Group size of a streamed search
// -----------------------------------------------------------------------------
// G_N = 3 FFT_MAX / N at a slow block, and the keep-up limits at N = 4,096
void group_sizes() {
  const int largest[4][4] = {{24, 12, 6, 3}, {12, 6, 3, 0}, {6, 3, 0, 0}, {3, 0, 0, 0}};
  for (int f = 0; f < 4; ++f) {
    for (int size = 0; size < 4; ++size) {
      const int fft_max = 8192 >> f;
      if ((1024 << size) > fft_max) continue;
      dgn_acq::Job j;
      j.reg_write(0x000, uint32_t(size) << 4);
      j.reg_write(0x00C, 64);
      j.reg_write(0x01C, 256);
      check(j.group(fft_max) == largest[f][size] && j.groups_per_code(fft_max) == (64 + largest[f][size] - 1) /
                                                                                   largest[f][size],
            "G_N at FFT_MAX " + std::to_string(fft_max) + ", N " + std::to_string(1024 << size));
    }
  }
  struct Case {
    bool half;
    uint64_t ratio;
    unsigned bins;
    int group;
  };
  const uint64_t r35 = uint64_t(1) << 35;
  const Case cases[] = {{false, 256, 64, 6},          {false, 0xffffffffu, 64, 6},  {false, 0xffffffffu, 4, 4},
                        {true, r35 / 16, 64, 6},      {true, r35 / 16 + 1, 64, 5},  {true, r35 / 14, 64, 5},
                        {true, r35 / 14 + 1, 64, 4},  {true, r35 / 12, 64, 4},      {true, r35 / 12 + 1, 64, 3},
                        {true, r35 / 10, 64, 3},      {true, r35 / 10 + 1, 64, 2},  {true, 0xffffffffu, 64, 2},
                        {true, 0xffffffffu, 1, 1}};
  for (const Case& c : cases) {
    dgn_acq::Job j;
    j.reg_write(0x000, (2u << 4) | (uint32_t(c.half) << 3));
    j.reg_write(0x00C, c.bins);
    j.reg_write(0x01C, uint32_t(c.ratio));
    check(j.group(8192) == c.group, "group of " + std::to_string(c.bins) + " bins at N 4096, half " +
                                        std::to_string(c.half) + ", ratio " + std::to_string(c.ratio) + ": " +
                                        std::to_string(j.group(8192)) + ", expected " + std::to_string(c.group));
  }
}

// -----------------------------------------------------------------------------
// Stage functions against the whole-job model
// -----------------------------------------------------------------------------
// The records of a job rebuilt from the DPI-C stage functions, in half-block
// mode and with verification, match the whole-job model word for word.
void stage_functions() {
  const double fs = 8.184e6;
  const uint32_t ratio = uint32_t(std::llround(2048.0 / 8184.0 * 4294967296.0));
  const Synth s = gps_samples(21, fs, 1130.0, 3000.0, 47.0, 60000, 21);
  dgn_acq::Job job;
  const int nu = 11, n = 1 << nu, k_blocks = 3, vk_blocks = 2, bins = 5, bin0 = 2;
  job.reg_write(0x000, (1u << 3) | (1u << 4) | (1u << 6) | (2u << 8));
  job.reg_write(0x004, k_blocks | (vk_blocks << 8) | (5u << 16));
  job.reg_write(0x008, 1);
  job.reg_write(0x00C, bins | (bin0 << 16));
  job.reg_write(0x018, uint32_t(int32_t(std::lround(-200.0 / fs * 4294967296.0))));
  job.reg_write(0x01C, ratio);
  job.reg_write(0x020, (6u * 256) | ((6u * 256) << 16));
  job.code[0] = lfsr_code(dgn::gps_ca_program(21), 1023, 77);
  job.job = 3;
  std::vector<uint64_t> codemem(16384, 0);
  dgn_acq::JobModel m;
  const auto recs = m.run(job, [&](uint64_t k) { return s.at(k); }, codemem, 100, 0);

  // Points from the input chain
  std::vector<int> xi(s.x.size()), xq(s.x.size());
  for (size_t k = 0; k + 100 < s.x.size(); ++k) {
    xi[k] = s.x[k + 100].i;
    xq[k] = s.x[k + 100].q;
  }
  const int total = (k_blocks + vk_blocks) * n;
  std::vector<int> pi(total), pq(total), first(total);
  const int made = dgn_acq_points(xi.data(), xq.data(), int(s.x.size() - 100), int(job.center), int(ratio), 2,
                                  total, pi.data(), pq.data(), first.data());
  check(made == total, "input chain points from the ring samples");

  // Code spectrum from the replica input
  std::vector<short> ure(n), uim(n), c_re(n), c_im(n), c2_re(n), c2_im(n);
  dgn_acq_codemem_write(0, 0);
  dgn_acq_fwd_code(int(job.code[0].cfg), int(job.code[0].lfsr), int(job.code[0].taps), int(job.code[0].init), nu,
                   ure.data(), uim.data());
  int sigma_c = 0;
  dgn_acq_code_spectrum(ure.data(), uim.data(), nu, c_re.data(), c_im.data(), &sigma_c);
  const int sigma_c2 = dgn_acq_code_spectrum_of(int(job.code[0].cfg), int(job.code[0].lfsr), int(job.code[0].taps),
                                                int(job.code[0].init), nu, c2_re.data(), c2_im.data());
  check(sigma_c == sigma_c2 && c_re == c2_re && c_im == c2_im, "code spectrum from the replica and from the fields");

  // One bin of blocks: unshifted half spectra, inverse passes, detector bin
  auto bin = [&](int first_block, int blocks, int hbin, unsigned& peak, int& tau, unsigned long long& sum,
                 unsigned& second, int& exp_a) {
    std::vector<short> zre(size_t(2) * blocks * n), zim(size_t(2) * blocks * n);
    std::vector<int> exps(2 * blocks);
    for (int b = 0; b < blocks; ++b) {
      std::vector<short> s_re[2], s_im[2];
      int sigma[2];
      for (int q = 0; q < 2; ++q) {
        s_re[q].resize(n);
        s_im[q].resize(n);
        std::vector<short> fre(n), fim(n);
        dgn_acq_fwd_signal(pi.data() + (first_block + b) * n, pq.data() + (first_block + b) * n, nu,
                           ((hbin % 2) + 2) % 2, 1, q, fre.data(), fim.data());
        dgn_acq_spectrum(fre.data(), fim.data(), nu, s_re[q].data(), s_im[q].data(), &sigma[q]);
      }
      for (int q = 0; q < 2; ++q) {
        dgn_acq_corr_pass(s_re[0].data(), s_im[0].data(), sigma[0], s_re[1].data(), s_im[1].data(), sigma[1], 1, q,
                          c_re.data(), c_im.data(), sigma_c, nu, hbin, zre.data() + (2 * b + q) * size_t(n),
                          zim.data() + (2 * b + q) * size_t(n), &exps[2 * b + q]);
      }
    }
    dgn_acq_det_bin(nu, blocks, 1, 5, zre.data(), zim.data(), exps.data(), &peak, &tau, &sum, &second, &exp_a);
  };
  unsigned peak[bins], second[bins];
  int tau[bins], exp_a[bins];
  unsigned long long sum[bins];
  for (int j = 0; j < bins; ++j) bin(0, k_blocks, bin0 + j, peak[j], tau[j], sum[j], second[j], exp_a[j]);
  unsigned long long words[8];
  int cand = 0, hstar = 0;
  dgn_acq_det_search_record(bins, peak, tau, sum, second, exp_a, 0, 77, 1, k_blocks, 3, 100, 0, nu, bin0, 6 * 256,
                            words, &cand, &hstar);
  bool same = recs.size() == 2;
  for (int w = 0; w < 8 && same; ++w) same = words[w] == recs[0][w];
  check(same && cand, "search record from the stage functions, h* " + std::to_string(hstar));

  unsigned vpeak[3], vsecond[3];
  int vtau[3], vexp[3];
  unsigned long long vsum[3];
  for (int v = 0; v < 3; ++v) bin(k_blocks, vk_blocks, hstar - 1 + v, vpeak[v], vtau[v], vsum[v], vsecond[v], vexp[v]);
  const long long vs0 = 100 + first[k_blocks * n];
  dgn_acq_det_verify_record(vpeak, vtau, vsum, vsecond, vexp, 0, 77, 1, vk_blocks, 3, vs0, 0, nu, hstar, 6 * 256,
                            words);
  same = recs.size() == 2;
  for (int w = 0; w < 8 && same; ++w) same = words[w] == recs[1][w];
  check(same, "verification record from the stage functions");
}

// -----------------------------------------------------------------------------
// Streamed search in groups against the stage functions
// -----------------------------------------------------------------------------
// A streamed job of two codes, rebuilt bin by bin from the stage functions.
// Bin j of code c accumulates blocks (c Q + floor(j / G)) K to that plus
// K - 1 of one point sequence, with G worked out by hand from the group rule,
// and the dwell's three bins share its VK blocks.
void streamed_groups(bool half, uint32_t ratio, int fft_max, int bins, int group) {
  const int nu = 10, n = 1 << nu, k_blocks = 65, vk_blocks = 65, bin0 = -2;
  const double fs = n / (ratio / 4294967296.0) * 1e3;   // 1 ms blocks
  const int per_code = (bins + group - 1) / group, codes = 2;
  const uint64_t s0 = 2048;
  const uint64_t count = s0 + uint64_t(double(codes * per_code * k_blocks + vk_blocks + 8) * n * 4294967296.0 /
                                       ratio) + 8192;
  const Synth s = gps_samples(9, fs, 1.3 * 500.0, 3000.0, 50.0, count, 77);
  dgn_acq::Job job;
  job.reg_write(0x000, (uint32_t(half) << 3) | (1u << 6) | (2u << 8));
  job.reg_write(0x004, k_blocks | (vk_blocks << 8) | (4u << 16));
  job.reg_write(0x008, codes);
  job.reg_write(0x00C, uint32_t(bins) | (uint32_t(uint8_t(bin0)) << 16));
  job.reg_write(0x01C, ratio);
  job.reg_write(0x020, (4u * 256) | ((4u * 256) << 16));
  job.code[0] = lfsr_code(dgn::gps_ca_program(3), 1023, 30);
  job.code[1] = lfsr_code(dgn::gps_ca_program(9), 1023, 31);
  job.job = 5;
  const std::string what = std::string(half ? "half-block" : "full-block") + " streamed search, FFT_MAX " +
                           std::to_string(fft_max) + ", G " + std::to_string(group);
  check(job.stream_search() && job.stream_verify() && job.group(fft_max) == group,
        what + ": job streams in groups of " + std::to_string(job.group(fft_max)));

  // Whole-job model, with the dwell at the first ring block after the search
  std::vector<uint64_t> codemem(16384, 0);
  dgn_acq::JobModel m;
  m.fft_max = fft_max;
  auto ring = [&](uint64_t k) { return s.at(k); };
  m.run(job, ring, codemem, s0, 0, {});
  const uint64_t dwell = (s0 + m.search_samples + 1023) / 1024 * 1024;
  const auto recs = m.run(job, ring, codemem, s0, 0, {dwell});

  // Points of the search and of the dwell
  auto points = [&](uint64_t from, int total, std::vector<int>& pi, std::vector<int>& pq, std::vector<int>& first) {
    std::vector<int> xi(count - from), xq(count - from);
    for (uint64_t k = from; k < count; ++k) {
      xi[k - from] = s.x[k].i;
      xq[k - from] = s.x[k].q;
    }
    pi.assign(total, 0);
    pq.assign(total, 0);
    first.assign(total, 0);
    const int made = dgn_acq_points(xi.data(), xq.data(), int(count - from), 0, int(ratio), 2, total, pi.data(),
                                    pq.data(), first.data());
    check(made == total, what + ": points of the capture");
  };
  std::vector<int> pi, pq, first, vi, vq, vfirst;
  points(s0, codes * per_code * k_blocks * n, pi, pq, first);
  points(dwell, vk_blocks * n, vi, vq, vfirst);

  // One bin of one code from blocks of a point sequence
  auto bin = [&](const std::vector<int>& xi, const std::vector<int>& xq, int first_block, int blocks, int hbin,
                 const short* c_re, const short* c_im, int sigma_c, unsigned& peak, int& tau,
                 unsigned long long& sum, unsigned& second, int& exp_a) {
    const int passes = half ? 2 : 1;
    std::vector<short> zre(size_t(passes) * blocks * n), zim(size_t(passes) * blocks * n);
    std::vector<int> exps(passes * blocks);
    for (int b = 0; b < blocks; ++b) {
      std::vector<short> s_re[2], s_im[2];
      int sigma[2] = {};
      for (int q = 0; q < passes; ++q) {
        s_re[q].resize(n);
        s_im[q].resize(n);
        std::vector<short> fre(n), fim(n);
        dgn_acq_fwd_signal(xi.data() + size_t(first_block + b) * n, xq.data() + size_t(first_block + b) * n, nu,
                           ((hbin % 2) + 2) % 2, half, q, fre.data(), fim.data());
        dgn_acq_spectrum(fre.data(), fim.data(), nu, s_re[q].data(), s_im[q].data(), &sigma[q]);
      }
      const int q1 = half ? 1 : 0;
      for (int q = 0; q < passes; ++q) {
        dgn_acq_corr_pass(s_re[0].data(), s_im[0].data(), sigma[0], s_re[q1].data(), s_im[q1].data(), sigma[q1],
                          half, q, c_re, c_im, sigma_c, nu, hbin, zre.data() + (size_t(passes) * b + q) * n,
                          zim.data() + (size_t(passes) * b + q) * n, &exps[passes * b + q]);
      }
    }
    dgn_acq_det_bin(nu, blocks, half, 4, zre.data(), zim.data(), exps.data(), &peak, &tau, &sum, &second, &exp_a);
  };

  std::vector<dgn_acq::Record> want;
  std::vector<int> cand_code, cand_h;
  for (int c = 0; c < codes; ++c) {
    std::vector<short> c_re(n), c_im(n);
    const dgn_acq::Code& code = job.code[c];
    const int sigma_c = dgn_acq_code_spectrum_of(int(code.cfg), int(code.lfsr), int(code.taps), int(code.init), nu,
                                                 c_re.data(), c_im.data());
    std::vector<unsigned> peak(bins), second(bins);
    std::vector<int> tau(bins), exp_a(bins);
    std::vector<unsigned long long> sum(bins);
    for (int j = 0; j < bins; ++j) {
      bin(pi, pq, (c * per_code + j / group) * k_blocks, k_blocks, bin0 + j, c_re.data(), c_im.data(), sigma_c,
          peak[j], tau[j], sum[j], second[j], exp_a[j]);
    }
    dgn_acq::Record w{};
    int cand = 0, hstar = 0;
    const long long code_s0 = (long long)(s0 + first[size_t(c) * per_code * k_blocks * n]);
    dgn_acq_det_search_record(bins, peak.data(), tau.data(), sum.data(), second.data(), exp_a.data(), c,
                              int(code.tag()), half, k_blocks, 5, code_s0, 0, nu, bin0, 4 * 256,
                              reinterpret_cast<unsigned long long*>(w.data()), &cand, &hstar);
    want.push_back(w);
    if (cand) {
      cand_code.push_back(c);
      cand_h.push_back(hstar);
    }
  }
  check(cand_code.size() == 1, what + ": " + std::to_string(cand_code.size()) + " candidates, expected one");
  for (size_t d = 0; d < cand_code.size() && d < 1; ++d) {
    std::vector<short> c_re(n), c_im(n);
    const dgn_acq::Code& code = job.code[cand_code[d]];
    const int sigma_c = dgn_acq_code_spectrum_of(int(code.cfg), int(code.lfsr), int(code.taps), int(code.init), nu,
                                                 c_re.data(), c_im.data());
    unsigned vpeak[3], vsecond[3];
    int vtau[3], vexp[3];
    unsigned long long vsum[3];
    for (int v = 0; v < 3; ++v) {
      bin(vi, vq, 0, vk_blocks, cand_h[d] - 1 + v, c_re.data(), c_im.data(), sigma_c, vpeak[v], vtau[v], vsum[v],
          vsecond[v], vexp[v]);
    }
    dgn_acq::Record w{};
    dgn_acq_det_verify_record(vpeak, vtau, vsum, vsecond, vexp, cand_code[d], int(code.tag()), half, vk_blocks, 5,
                              (long long)dwell, 0, nu, cand_h[d], 4 * 256,
                              reinterpret_cast<unsigned long long*>(w.data()));
    want.push_back(w);
  }
  bool same = recs.size() == want.size();
  for (size_t r = 0; r < want.size() && same; ++r) same = recs[r] == want[r];
  check(same, what + ": " + std::to_string(recs.size()) + " records of the model against " +
                  std::to_string(want.size()) + " from the stage functions");
}

// -----------------------------------------------------------------------------
// SQNR of the FFT correlation
// -----------------------------------------------------------------------------
// Points of complex Gaussian noise, 24 LSB per component, with a code 10 dB
// below at a random cell and phase. The fixed-point inverse pass is compared
// with the double-precision circular correlation of the same points, shifted
// by h half-bins, and the same replica, scaled by its least-squares gain.
double correlation_sqnr(int nu, int hbin, int half_pass, uint64_t seed) {
  const int n_points = 1 << nu;
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 24.0);
  std::vector<uint64_t> codemem(16384, 0);
  const dgn_acq::Code code = lfsr_code(dgn::gps_ca_program(int(1 + seed % 32)), 1023, 1);
  std::vector<dgn_acq::Cplx> rep;
  dgn_acq::code_input(code, codemem, nu, rep);

  const double amplitude = std::sqrt(0.1 * 2.0 * 24.0 * 24.0);
  const int delay = int(rng() % n_points);
  const cplx phase = std::polar(amplitude, 2.0 * M_PI * double(rng() % 1000) / 1000.0);
  std::vector<dgn_acq::Point> x(n_points);
  for (int n = 0; n < n_points; ++n) {
    const cplx v = cplx(gauss(rng), gauss(rng)) + phase * (rep[(n - delay + n_points) % n_points].re / 16384.0);
    x[n] = {int(std::clamp(std::lround(v.real()), -127l, 127l)), int(std::clamp(std::lround(v.imag()), -127l, 127l))};
  }

  // Fixed point
  const bool premix = (hbin % 2) != 0;
  std::vector<dgn_acq::Cplx> c = rep;
  dgn_acq::fft(c, nu, false, false);
  const int sigma_c = dgn_acq::store_code(c);
  for (auto& v : c) v = {v.re << sigma_c, v.im << sigma_c};
  std::vector<dgn_acq::Cplx> v, z;
  if (!half_pass) {
    dgn_acq::signal_input(x.data(), nu, premix, false, 0, v);
    dgn_acq::fft(v, nu, false, true);
    dgn_acq::scale(v, dgn_acq::sigma_of(v));
  } else {
    std::vector<dgn_acq::Cplx> s0, s1;
    dgn_acq::signal_input(x.data(), nu, premix, true, 0, s0);
    dgn_acq::signal_input(x.data(), nu, premix, true, 1, s1);
    dgn_acq::fft(s0, nu, false, true);
    dgn_acq::fft(s1, nu, false, true);
    const int sigma = std::min(dgn_acq::sigma_of(s0), dgn_acq::sigma_of(s1));
    dgn_acq::scale(s0, sigma);
    dgn_acq::scale(s1, sigma);
    v.resize(n_points);
    for (int k = 0; k < n_points; ++k) {
      const int sign = half_pass == 2 ? -1 : 1;
      v[k] = {(s0[k].re + sign * s1[k].re + 1) >> 1, (s0[k].im + sign * s1[k].im + 1) >> 1};
    }
  }
  dgn_acq::inverse_pass(v, c, nu, hbin, z);

  // Double precision
  std::vector<cplx> u(n_points), r(n_points);
  for (int n = 0; n < n_points; ++n) {
    const double sign = (half_pass == 2 && n >= n_points / 2) ? -1.0 : 1.0;
    u[n] = sign * cplx(x[n].i, x[n].q) * std::polar(1.0, -M_PI * hbin * n / n_points);
  }
  for (int tau = 0; tau < n_points; ++tau) {
    cplx acc = 0.0;
    for (int n = 0; n < n_points; ++n) acc += u[(n + tau) % n_points] * double(rep[n].re);
    r[tau] = acc;
  }
  cplx zr = 0.0;
  double rr = 0.0;
  for (int tau = 0; tau < n_points; ++tau) {
    zr += cplx(z[tau].re, z[tau].im) * std::conj(r[tau]);
    rr += std::norm(r[tau]);
  }
  const cplx gain = zr / rr;
  double sig = 0.0, err = 0.0;
  for (int tau = 0; tau < n_points; ++tau) {
    sig += std::norm(gain * r[tau]);
    err += std::norm(cplx(z[tau].re, z[tau].im) - gain * r[tau]);
  }
  return 10.0 * std::log10(sig / err);
}

void sqnr() {
  struct Case {
    int hbin, half_pass;
    const char* name;
  };
  const Case cases[] = {{0, 0, "h 0"}, {1, 0, "h 1 premix"}, {-7, 0, "h -7"},
                        {0, 1, "half sum"}, {3, 2, "half difference h 3"}};
  for (int nu = 10; nu <= 13; ++nu) {
    for (const Case& k : cases) {
      double worst = 1e9;
      for (uint64_t seed = 1; seed <= 3; ++seed) {
        worst = std::min(worst, correlation_sqnr(nu, k.hbin, k.half_pass, seed * 100 + nu));
      }
      char what[120];
      std::snprintf(what, sizeof what, "SQNR N=%d %-20s %.1f dB (at least 30 dB)", 1 << nu, k.name, worst);
      check(worst >= 30.0, what);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::string mode = argc > 1 ? argv[1] : "--selftest";
  if (mode == "--selftest") {
    twiddle_tables();
    exact_cases();
    fft_against_dft();
    replica_cases();
    input_cases();
    detector_cases();
    whole_job_cases();
    half_block_cases();
    job_checks();
    group_sizes();
    stage_functions();
    // G 6 of 8 bins at N 1,024 with FFT_MAX 2,048; G 3 of 5 half-block bins
    // at three stream samples per two points (T(4) = 12 passes too many)
    streamed_groups(false, 0x80000000u, 2048, 8, 6);
    streamed_groups(true, 0xaaaaaaabu, 8192, 5, 3);
  } else if (mode == "--sqnr") {
    sqnr();
  } else {
    std::printf("FAIL unknown mode %s\n", mode.c_str());
    return 2;
  }
  std::printf("%s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
