// =============================================================================
// dgn_acq_model.cpp : bit-exact model of the acquisition path
// =============================================================================
#include "dgn_acq_model.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

namespace dgn_acq {

namespace {

// -----------------------------------------------------------------------------
// Twiddle tables
// -----------------------------------------------------------------------------
constexpr int kTurn    = 16384;
constexpr int kQuarter = 4096;
constexpr int kFftMax  = 32767;

struct Twiddles {
  int cos[kTurn];
  int sin[kTurn];

  Twiddles() {
    int quarter[kQuarter + 1];
    for (int k = 0; k <= kQuarter; ++k) {
      quarter[k] = int(std::lround(16384.0 * std::cos(2.0 * M_PI * k / kTurn)));
    }
    for (int k = 0; k < kTurn; ++k) {
      if (k <= 4096) {
        cos[k] = quarter[k];
      } else if (k <= 8192) {
        cos[k] = -quarter[8192 - k];
      } else if (k <= 12288) {
        cos[k] = -quarter[k - 8192];
      } else {
        cos[k] = quarter[kTurn - k];
      }
    }
    for (int k = 0; k < kTurn; ++k) sin[k] = cos[(k - kQuarter + kTurn) % kTurn];
  }
};

const Twiddles& twiddles() {
  static const Twiddles table;
  return table;
}

// -----------------------------------------------------------------------------
// Butterfly arithmetic
// -----------------------------------------------------------------------------

inline int half(int v) { return (v + 1) >> 1; }

inline int sat(int64_t v) {
  return int(v > kFftMax ? kFftMax : (v < -kFftMax ? -kFftMax : v));
}

inline Cplx twiddle(Cplx v, int k, bool inverse) {
  const Twiddles& t = twiddles();
  const int64_t c = t.cos[k];
  const int64_t s = inverse ? -t.sin[k] : t.sin[k];
  const int64_t re = int64_t(v.re) * c + int64_t(v.im) * s;
  const int64_t im = int64_t(v.im) * c - int64_t(v.re) * s;
  return {sat((re + 8192) >> 14), sat((im + 8192) >> 14)};
}

inline Cplx rotate(Cplx v, bool inverse) {
  return inverse ? Cplx{-v.im, v.re} : Cplx{v.im, -v.re};
}

// Second butterfly of a pair: halved in full scaling, saturated in half scaling
inline int second(int v, bool half_scale) { return half_scale ? sat(v) : half(v); }

// Radix-2^2 stages of one sub-array of length m at x, m a power of four
void stages(Cplx* x, int m, bool inverse, bool half_scale) {
  if (m < 4) return;

  // first butterfly
  for (int n = 0; n < m / 2; ++n) {
    const Cplx a = x[n], b = x[n + m / 2];
    x[n]         = {half(a.re + b.re), half(a.im + b.im)};
    x[n + m / 2] = {half(a.re - b.re), half(a.im - b.im)};
  }

  // second butterfly, rotation in half 1
  for (int q = 0; q < 2; ++q) {
    Cplx* y = x + q * m / 2;
    for (int n = 0; n < m / 4; ++n) {
      const Cplx a = y[n];
      const Cplx b = q ? rotate(y[n + m / 4], inverse) : y[n + m / 4];
      y[n]         = {second(a.re + b.re, half_scale), second(a.im + b.im, half_scale)};
      y[n + m / 4] = {second(a.re - b.re, half_scale), second(a.im - b.im, half_scale)};
    }
  }

  // twiddles
  if (m > 4) {
    for (int t = 0; t < 4; ++t) {
      const int mult = (t >> 1) + 2 * (t & 1);
      for (int n = 0; n < m / 4; ++n) {
        x[t * m / 4 + n] = twiddle(x[t * m / 4 + n], n * mult * (kTurn / m), inverse);
      }
    }
  }

  for (int t = 0; t < 4; ++t) stages(x + t * m / 4, m / 4, inverse, half_scale);
}

void pass(std::vector<Cplx>& x, int nu, bool inverse, bool half_scale) {
  const int n_points = 1 << nu;
  if (nu & 1) {
    const int h = n_points / 2;
    for (int n = 0; n < h; ++n) {
      const Cplx a = x[n], b = x[n + h];
      x[n]     = {half(a.re + b.re), half(a.im + b.im)};
      x[n + h] = twiddle({half(a.re - b.re), half(a.im - b.im)}, n * (kTurn / n_points), inverse);
    }
    stages(x.data(), h, inverse, half_scale);
    stages(x.data() + h, h, inverse, half_scale);
  } else {
    stages(x.data(), n_points, inverse, half_scale);
  }
}

}  // namespace

// =============================================================================
// Job settings
// =============================================================================
void Job::reg_write(uint32_t offset, uint32_t data) {
  if (offset >= 0x100 && offset < 0x300) {
    Code& c = code[(offset - 0x100) >> 4];
    switch (offset & 0xc) {
      case 0x0: c.cfg = data; break;
      case 0x4: c.lfsr = data; break;
      case 0x8: c.taps = data; break;
      default: c.init = data; break;
    }
    return;
  }
  switch (offset) {
    case 0x000: ctrl = data; break;
    case 0x004: kreg = data; break;
    case 0x008: codes_reg = data; break;
    case 0x00C: bins_reg = data; break;
    case 0x010: start_lo = data; break;
    case 0x014: start_hi = data; break;
    case 0x018: center = data; break;
    case 0x01C: ratio = data; break;
    case 0x020: thresh_reg = data; break;
    default: break;
  }
}

int Job::check(int fft_max) const {
  if (codes() == 0 || codes() > 32) return 1;
  if (bins() == 0 || bins() > 64 || bin0() < -127 || bin0() + int(bins()) - 1 > 126) return 2;
  if (points() > fft_max) return 3;
  if (k() == 0 || (verify() && vk() == 0)) return 4;
  if (ratio < 256) return 5;
  if (stream_verify() && uint64_t(group_passes(3, half())) * ratio > (uint64_t(1) << 35)) return 8;
  for (unsigned c = 0; c < codes(); ++c) {
    if (code[c].length() == 0 || (code[c].boc_en() && code[c].boc_ratio() == 0)) return 9;
  }
  return 0;
}

int group_passes(int n, bool half) { return (half ? 2 : 1) * ((n >= 2 ? 2 : 1) + n); }

// Largest group that three detector banks hold and whose passes take at most
// half of the shortest block duration
int Job::group(int fft_max) const {
  const int largest = std::min(3 * fft_max / points(), int(bins()));
  for (int n = largest; n > 1; --n) {
    if (uint64_t(group_passes(n, half())) * ratio <= (uint64_t(1) << 35)) return n;
  }
  return 1;
}

int Job::groups_per_code(int fft_max) const {
  const int g = group(fft_max);
  return (int(bins()) + g - 1) / g;
}

// =============================================================================
// FFT
// =============================================================================
int bit_reverse(int position, int nu) {
  int r = 0;
  for (int b = 0; b < nu; ++b) r |= ((position >> b) & 1) << (nu - 1 - b);
  return r;
}

int twiddle_cos(int k) { return twiddles().cos[((k % kTurn) + kTurn) % kTurn]; }

int twiddle_sin(int k) { return twiddles().sin[((k % kTurn) + kTurn) % kTurn]; }

void fft(std::vector<Cplx>& x, int nu, bool inverse, bool half_scale) {
  pass(x, nu, inverse, half_scale);
  std::vector<Cplx> y(x.size());
  for (size_t p = 0; p < x.size(); ++p) y[bit_reverse(int(p), nu)] = x[p];
  x.swap(y);
}

// =============================================================================
// Input chain
// =============================================================================
namespace {

// Sums in half-LSB units, so one bit more of shift
inline int requantize(int64_t v, int shift) {
  v = (v + (int64_t(1) << shift)) >> (shift + 1);
  return int(std::clamp<int64_t>(v, -127, 127));
}

const int kPhaseCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kPhaseSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};

}  // namespace

std::vector<Point> input_chain(const SampleFn& ring, uint64_t s0, int count, uint32_t center,
                               uint32_t ratio, int shift, std::vector<uint64_t>* first,
                               uint64_t sample_limit) {
  std::vector<Point> points;
  points.reserve(count);
  if (first) first->clear();
  uint32_t theta = 0, rho = 0;
  int64_t sum_i = 0, sum_q = 0;
  uint64_t m = 0, point_first = 0;
  while (int(points.size()) < count && m < sample_limit) {
    const Point x = ring(s0 + m);
    const int li = 2 * x.i + 1, lq = 2 * x.q + 1;
    const unsigned k = theta >> 29;
    sum_i += li * kPhaseCos[k] + lq * kPhaseSin[k];
    sum_q += lq * kPhaseCos[k] - li * kPhaseSin[k];
    const uint64_t next = uint64_t(rho) + ratio;
    if (next >> 32) {
      points.push_back({requantize(sum_i, shift), requantize(sum_q, shift)});
      if (first) first->push_back(point_first);
      point_first = m + 1;
      sum_i = sum_q = 0;
    }
    rho = uint32_t(next);
    theta += center;
    ++m;
  }
  if (first) first->push_back(m);   // one past the last sample used
  return points;
}

// =============================================================================
// Forward inputs
// =============================================================================
namespace {

inline uint32_t lfsr_step(uint32_t state, uint32_t taps, unsigned stages) {
  const uint32_t mask = (1u << stages) - 1;
  const uint32_t f = __builtin_parity(state & taps & mask);
  return ((state << 1) | f) & mask;
}

std::vector<int> code_chips(const Code& c, const std::vector<uint64_t>& codemem) {
  const unsigned length = c.length();
  std::vector<int> chips(length);
  if (c.memory()) {
    for (unsigned j = 0; j < length; ++j) {
      const uint64_t word = codemem[(c.mem_base() + j / 64) % codemem.size()];
      chips[j] = int((word >> (j % 64)) & 1);
    }
    return chips;
  }
  uint32_t a = c.a_init() & ((1u << c.a_len()) - 1), b = c.b_init() & ((1u << c.b_len()) - 1);
  for (unsigned j = 0; j < length; ++j) {
    chips[j] = int(((a >> (c.a_len() - 1)) ^ (b >> (c.b_len() - 1))) & 1);
    a = lfsr_step(a, c.a_taps(), c.a_len());
    b = lfsr_step(b, c.b_taps(), c.b_len());
  }
  return chips;
}

int subcarrier(const Code& c, uint32_t fraction) {
  if (!c.boc_en()) return 1;
  const uint64_t ratio = c.boc_ratio();
  if (!c.boc_cos()) return ((ratio * fraction) >> 32) & 1 ? -1 : 1;
  const unsigned q = unsigned(((2 * ratio * fraction) >> 32) & 3);
  return (q == 0 || q == 3) ? 1 : -1;
}

}  // namespace

int code_chip(const Code& c, const std::vector<uint64_t>& codemem, unsigned j) {
  return code_chips(c, codemem).at(j);
}

void code_input(const Code& c, const std::vector<uint64_t>& codemem, int nu, std::vector<Cplx>& u) {
  const uint64_t n_points = uint64_t(1) << nu;
  const uint64_t length = c.length();
  const std::vector<int> chips = code_chips(c, codemem);
  u.assign(n_points, Cplx{});
  for (uint64_t n = 0; n < n_points; ++n) {
    const uint64_t j = n * length / n_points;
    const uint32_t fraction = uint32_t(((n * length) % n_points) << (32 - nu));
    const int chip = chips[j] ? -1 : 1;
    u[n] = {16384 * chip * subcarrier(c, fraction), 0};
  }
}

void signal_input(const Point* block, int nu, bool premix, bool half_en, int half,
                  std::vector<Cplx>& u) {
  const int n_points = 1 << nu;
  u.assign(n_points, Cplx{});
  for (int n = 0; n < n_points; ++n) {
    if (half_en && (n >= n_points / 2) != (half != 0)) continue;
    const Point x = block[n];
    if (premix) {
      const int k = n << (13 - nu);
      const int c = twiddle_cos(k), s = twiddle_sin(k);
      u[n] = {(x.i * c + x.q * s + 64) >> 7, (x.q * c - x.i * s + 64) >> 7};
    } else {
      u[n] = {128 * x.i, 128 * x.q};
    }
  }
}

// =============================================================================
// Block floating point
// =============================================================================
int sigma_of(const std::vector<Cplx>& s) {
  int m = 0;
  for (const Cplx& v : s) m = std::max({m, std::abs(v.re), std::abs(v.im)});
  int sigma = 0;
  while (sigma < 15 && (int64_t(m) << (sigma + 1)) <= 32767) ++sigma;
  return sigma;
}

void scale(std::vector<Cplx>& s, int sigma) {
  for (Cplx& v : s) v = {v.re * (1 << sigma), v.im * (1 << sigma)};
}

int store_code(std::vector<Cplx>& x) {
  int m = 0;
  for (Cplx& v : x) {
    v = {std::clamp((v.re + 2) >> 2, -2047, 2047), std::clamp((v.im + 2) >> 2, -2047, 2047)};
    m = std::max({m, std::abs(v.re), std::abs(v.im)});
  }
  int sigma = 0;
  while (sigma < 11 && (int64_t(m) << (sigma + 1)) <= 2047) ++sigma;
  return sigma;
}

// =============================================================================
// Correlation
// =============================================================================
namespace {

inline int floor_div2(int h) { return h >= 0 ? h / 2 : -((-h + 1) / 2); }

}  // namespace

void inverse_pass(const std::vector<Cplx>& v, const std::vector<Cplx>& c_scaled, int nu, int h,
                  std::vector<Cplx>& z) {
  const int n_points = 1 << nu;
  const int d = floor_div2(h);
  z.assign(n_points, Cplx{});
  for (int k = 0; k < n_points; ++k) {
    const Cplx a = v[((k + d) % n_points + n_points) % n_points];
    const Cplx c = c_scaled[k];
    const int64_t re = int64_t(a.re) * c.re + int64_t(a.im) * c.im;
    const int64_t im = int64_t(a.im) * c.re - int64_t(a.re) * c.im;
    z[k] = {int((re + 2048) >> 12), int((im + 2048) >> 12)};
  }
  fft(z, nu, true, true);
}

// =============================================================================
// Detector arithmetic
// =============================================================================
namespace {

constexpr uint64_t kSat32 = 0xffffffffull;

inline uint64_t shr(uint64_t v, int bits) { return bits >= 64 ? 0 : v >> bits; }

inline uint32_t shr32(uint32_t v, int bits) { return bits >= 32 ? 0 : v >> bits; }

}  // namespace

void bin_result(const std::vector<uint32_t>& acc, int excl, BinResult& r) {
  const int n_points = int(acc.size());
  r.peak = 0;
  r.tau = 0;
  r.sum = 0;
  for (int t = 0; t < n_points; ++t) {
    r.sum += acc[t];
    if (acc[t] > r.peak) {
      r.peak = acc[t];
      r.tau = t;
    }
  }
  r.second = 0;
  for (int t = 0; t < n_points; ++t) {
    const int gap = std::abs(t - r.tau);
    if (std::min(gap, n_points - gap) > excl) r.second = std::max(r.second, acc[t]);
  }
}

bool passes(uint32_t peak, uint64_t sum, int nu, unsigned thresh) {
  const unsigned __int128 lhs = (unsigned __int128)peak << (nu + 8);
  const unsigned __int128 rhs = (unsigned __int128)sum * thresh;
  return lhs > rhs;
}

bool ratio_greater(uint32_t peak_a, uint64_t sum_a, uint32_t peak_b, uint64_t sum_b) {
  return (unsigned __int128)peak_a * sum_b > (unsigned __int128)peak_b * sum_a;
}

int interpolate(const BinResult r[3], uint32_t norm[3], int& e_min) {
  e_min = std::min({r[0].exponent, r[1].exponent, r[2].exponent});
  for (int i = 0; i < 3; ++i) norm[i] = shr32(r[i].peak, 2 * (r[i].exponent - e_min));
  const int64_t num = int64_t(norm[2]) - int64_t(norm[0]);
  const int64_t den = 2 * int64_t(norm[1]) - int64_t(norm[0]) - int64_t(norm[2]);
  if (den <= 0) return num > 0 ? 128 : (num < 0 ? -128 : 0);
  const int64_t delta = 128 * num / den;
  return int(std::clamp<int64_t>(delta, -128, 128));
}

// =============================================================================
// Detector
// =============================================================================
void Detector::start(const Job& job, uint64_t search_sidx, uint64_t verify_sidx) {
  job_ = job;
  search_sidx_ = search_sidx;
  verify_sidx_ = verify_sidx;
  records.clear();
  candidates.clear();
  acc_.assign(job.points(), 0);
  half_power_.clear();
  best_bin_ = -1;
}

void Detector::accumulate(const std::vector<uint32_t>& p, int e, bool first) {
  if (first) {
    acc_ = p;
    acc_e_ = e;
    return;
  }
  if (e >= acc_e_) {
    for (size_t t = 0; t < p.size(); ++t) {
      acc_[t] = uint32_t(std::min<uint64_t>(kSat32, uint64_t(acc_[t]) + shr(p[t], 2 * (e - acc_e_))));
    }
  } else {
    for (size_t t = 0; t < p.size(); ++t) {
      acc_[t] = uint32_t(std::min<uint64_t>(kSat32, shr(acc_[t], 2 * (acc_e_ - e)) + uint64_t(p[t])));
    }
    acc_e_ = e;
  }
}

void Detector::pass(const PassDesc& d, const std::vector<Cplx>& z) {
  std::vector<uint32_t> p(z.size());
  for (size_t t = 0; t < z.size(); ++t) {
    p[t] = uint32_t(int64_t(z[t].re) * z[t].re + int64_t(z[t].im) * z[t].im);
  }
  // Half-block mode: the larger power of the block's two passes
  if (job_.half()) {
    if (half_power_.empty()) {
      half_power_ = p;
      return;
    }
    for (size_t t = 0; t < p.size(); ++t) p[t] = std::max(p[t], half_power_[t]);
    half_power_.clear();
  }
  accumulate(p, d.exponent, d.first);
  if (!d.last) return;

  BinResult r;
  bin_result(acc_, int(job_.excl()), r);
  r.exponent = acc_e_;
  if (d.verify) {
    dwell_[d.vbin] = r;
    if (d.vbin == 2) verify_record(d.code, d.hbin - 1);
    return;
  }
  const int bin = d.hbin - job_.bin0();
  if (best_bin_ < 0 || ratio_greater(r.peak, r.sum, best_.peak, best_.sum)) {
    best_ = r;
    best_bin_ = bin;
    best_hbin_ = d.hbin;
  }
  if (bin == int(job_.bins()) - 1) {
    search_record(d.code);
    best_bin_ = -1;
  }
}

Record search_record(const Job& job, int code, const BinResult& best, int best_bin, int hbin,
                     uint64_t search_sidx) {
  const bool passed = passes(best.peak, best.sum, job.nu(), job.thresh());
  Record w{};
  w[0] = kRecSearch | uint64_t(code) << 8 | uint64_t(job.code[code].tag()) << 16 | uint64_t(passed) << 24 |
         uint64_t(job.half()) << 25 | uint64_t(best_bin & 0xff) << 32 | uint64_t(job.k()) << 40 |
         uint64_t(job.job & 0xff) << 56;
  w[1] = (search_sidx & kSidxMask) | uint64_t(job.stream()) << 48;
  w[2] = best.peak | uint64_t(best.tau & 0x1fff) << 32 | uint64_t(uint16_t(hbin)) << 48;
  w[3] = best.second;
  w[4] = (best.sum & ((uint64_t(1) << 45) - 1)) | uint64_t(best.exponent & 63) << 48;
  w[5] = uint64_t(job.nu() - 10);
  return w;
}

Record verify_record(const Job& job, int code, const BinResult dwell[3], int hbin, uint64_t verify_sidx) {
  int best = 0;
  for (int i = 1; i < 3; ++i) {
    if (ratio_greater(dwell[i].peak, dwell[i].sum, dwell[best].peak, dwell[best].sum)) best = i;
  }
  const BinResult& r = dwell[best];
  const bool verified = passes(r.peak, r.sum, job.nu(), job.vthresh());
  uint32_t norm[3];
  int e_min = 0;
  const int delta = interpolate(dwell, norm, e_min);
  const int doppler = 256 * hbin + delta;
  Record w{};
  w[0] = kRecVerify | uint64_t(code) << 8 | uint64_t(job.code[code].tag()) << 16 | uint64_t(verified) << 24 |
         uint64_t(job.half()) << 25 | uint64_t(best) << 32 | uint64_t(job.vk()) << 40 |
         uint64_t(job.job & 0xff) << 56;
  w[1] = (verify_sidx & kSidxMask) | uint64_t(job.stream()) << 48;
  w[2] = r.peak | uint64_t(r.tau & 0x1fff) << 32 | uint64_t(uint16_t(hbin)) << 48;
  w[3] = uint64_t(uint16_t(doppler)) | uint64_t(r.second) << 32;
  w[4] = (r.sum & ((uint64_t(1) << 45) - 1)) | uint64_t(r.exponent & 63) << 48;
  w[5] = norm[0] | uint64_t(norm[1]) << 32;
  w[6] = norm[2] | uint64_t(e_min & 63) << 32;
  return w;
}

void Detector::search_record(int code) {
  const Record w = dgn_acq::search_record(job_, code, best_, best_bin_, best_hbin_, search_sidx_);
  records.push_back(w);
  if (((w[0] >> 24) & 1) && job_.verify()) candidates.push_back({code, best_hbin_});
}

void Detector::verify_record(int code, int hbin) {
  records.push_back(dgn_acq::verify_record(job_, code, dwell_, hbin, verify_sidx_));
}

Record error_record(unsigned code, unsigned job, uint64_t block, uint64_t wblock) {
  Record w{};
  const uint64_t mask = (uint64_t(1) << 38) - 1;
  w[0] = kRecError | uint64_t(code & 0xff) << 24 | uint64_t(job & 0xff) << 56;
  w[1] = block & mask;
  w[2] = wblock & mask;
  return w;
}

// =============================================================================
// Whole job
// =============================================================================
namespace {

// Normalized spectra of one block and premix, two halves in half mode
struct BlockSpectrum {
  std::vector<Cplx> s[2];
  int sigma = 0;
};

BlockSpectrum block_spectrum(const Point* block, int nu, bool premix, bool half) {
  BlockSpectrum b;
  if (!half) {
    signal_input(block, nu, premix, false, 0, b.s[0]);
    fft(b.s[0], nu, false, true);
    b.sigma = sigma_of(b.s[0]);
    scale(b.s[0], b.sigma);
    return b;
  }
  for (int q = 0; q < 2; ++q) {
    signal_input(block, nu, premix, true, q, b.s[q]);
    fft(b.s[q], nu, false, true);
  }
  b.sigma = std::min(sigma_of(b.s[0]), sigma_of(b.s[1]));
  scale(b.s[0], b.sigma);
  scale(b.s[1], b.sigma);
  return b;
}

std::vector<Cplx> half_combine(const BlockSpectrum& b, bool difference) {
  std::vector<Cplx> v(b.s[0].size());
  for (size_t k = 0; k < v.size(); ++k) {
    const Cplx a = b.s[0][k], c = b.s[1][k];
    v[k] = difference ? Cplx{half(a.re - c.re), half(a.im - c.im)}
                      : Cplx{half(a.re + c.re), half(a.im + c.im)};
  }
  return v;
}

}  // namespace

std::vector<Record> JobModel::run(const Job& job, const SampleFn& ring,
                                  const std::vector<uint64_t>& codemem, uint64_t s0,
                                  uint64_t fresh_verify_sidx,
                                  const std::vector<uint64_t>& dwell_sidx) {
  const int nu = job.nu();
  const int n_points = job.points();
  const int k_blocks = int(job.k());
  const int vk_blocks = job.verify() ? int(job.vk()) : 0;
  const bool stream = job.stream_search();
  const bool vstream = job.stream_verify();
  const int group_bins = stream ? job.group(fft_max) : int(job.bins());
  const int per_code = stream ? job.groups_per_code(fft_max) : 1;
  const int groups = stream ? int(job.codes()) * per_code : 1;

  // Capture. A streamed search takes one point sequence from s0 in which
  // group g = c Q + q (code c, bins q G on) has blocks g K to g K + K - 1.
  std::vector<uint64_t> first;
  const bool contiguous = job.verify() && !job.fresh_verify();
  std::vector<Point> search =
      input_chain(ring, s0, int((size_t(groups) * k_blocks + (contiguous ? vk_blocks : 0)) * n_points),
                  job.center, job.ratio, job.shift(), &first);
  std::vector<Point> verify;
  search_samples = first[size_t(groups) * k_blocks * n_points];
  full_samples = first[size_t(stream ? 1 : k_blocks) * n_points];
  verify_samples = 0;
  code_sidx.clear();
  if (stream) {
    for (unsigned c = 0; c < job.codes(); ++c) {
      code_sidx.push_back(s0 + first[size_t(c) * per_code * k_blocks * n_points]);
    }
  }
  if (vstream) {
    verify_sidx = fresh_verify_sidx;
    input_chain(ring, fresh_verify_sidx, vk_blocks * n_points, job.center, job.ratio,
                job.shift(), &first);
    verify_samples = first.back();
  } else if (contiguous) {
    verify.assign(search.begin() + k_blocks * n_points, search.end());
    verify_sidx = s0 + first[k_blocks * n_points];
    verify_samples = first.back() - first[k_blocks * n_points];
  } else if (job.verify()) {
    verify = input_chain(ring, fresh_verify_sidx, vk_blocks * n_points, job.center, job.ratio,
                         job.shift(), &first);
    verify_sidx = fresh_verify_sidx;
    verify_samples = first.back();
  } else {
    verify_sidx = 0;
  }

  // Spectra of each block and premix, made when first used. Sets 0 and 1
  // hold the buffered search and verification blocks, and set 2 the blocks
  // of the streamed group or dwell in use, cleared for each one.
  std::vector<BlockSpectrum> spectra[3][2];
  std::vector<bool> made[3][2];
  const int set_blocks[3] = {k_blocks, vk_blocks, std::max(k_blocks, vk_blocks)};
  for (int set = 0; set < 3; ++set) {
    for (int p = 0; p < 2; ++p) {
      spectra[set][p].resize(set_blocks[set]);
      made[set][p].assign(set_blocks[set], false);
    }
  }
  const std::vector<Point>* group_points = nullptr;
  size_t group_first = 0;
  auto new_group = [&](const std::vector<Point>* points, size_t first_block) {
    group_points = points;
    group_first = first_block;
    for (int p = 0; p < 2; ++p) made[2][p].assign(set_blocks[2], false);
  };
  auto spectrum = [&](int set, int b, int p) -> const BlockSpectrum& {
    if (!made[set][p][b]) {
      const Point* block = set == 2 ? group_points->data() + (group_first + b) * n_points
                                    : (set ? verify.data() : search.data()) + size_t(b) * n_points;
      spectra[set][p][b] = block_spectrum(block, nu, p != 0, job.half());
      made[set][p][b] = true;
    }
    return spectra[set][p][b];
  };

  Detector det;
  det.start(job, s0, verify_sidx);
  std::vector<Cplx> z;

  // Passes of one bin over the blocks of one set. A streamed bin takes the
  // blocks of its group (set 2). Its result does not depend on how the
  // passes of the group's bins interleave, so the bins run one after another.
  auto run_bin = [&](int code, const std::vector<Cplx>& c_scaled, int sigma_c, int hbin, int set,
                     bool dwell, int vbin, bool streamed = false) {
    const int p = ((hbin % 2) + 2) % 2;
    const int blocks = set ? vk_blocks : k_blocks;
    for (int b = 0; b < blocks; ++b) {
      const BlockSpectrum& s = spectrum(streamed ? 2 : set, b, p);
      PassDesc d;
      d.code = code;
      d.hbin = hbin;
      d.verify = dwell;
      d.vbin = vbin;
      d.first = b == 0;
      d.last = b == blocks - 1;
      d.exponent = s.sigma + sigma_c;
      if (!job.half()) {
        inverse_pass(s.s[0], c_scaled, nu, hbin, z);
        det.pass(d, z);
        continue;
      }
      for (int q = 0; q < 2; ++q) {
        d.half_pass = q;
        inverse_pass(half_combine(s, q != 0), c_scaled, nu, hbin, z);
        det.pass(d, z);
      }
    }
  };

  // Code spectra
  std::vector<std::vector<Cplx>> c_scaled(job.codes());
  std::vector<int> sigma_c(job.codes());
  for (unsigned c = 0; c < job.codes(); ++c) {
    code_input(job.code[c], codemem, nu, c_scaled[c]);
    fft(c_scaled[c], nu, false, false);
    sigma_c[c] = store_code(c_scaled[c]);
    for (Cplx& v : c_scaled[c]) v = {v.re * (1 << sigma_c[c]), v.im * (1 << sigma_c[c])};
  }

  // Search, then a dwell for every candidate
  for (unsigned c = 0; c < job.codes(); ++c) {
    if (stream) det.set_search_sidx(code_sidx[c]);
    for (unsigned j = 0; j < job.bins(); ++j) {
      if (stream && j % group_bins == 0) {
        const size_t group = size_t(c) * per_code + j / group_bins;
        new_group(&search, group * k_blocks);
      }
      run_bin(int(c), c_scaled[c], sigma_c[c], job.bin0() + int(j), 0, false, 0, stream);
    }
  }
  std::vector<Record> out(det.records.begin(), det.records.end());
  det.records.clear();
  if (job.verify()) {
    // A streamed dwell captures VK blocks afresh, which its three bins share
    std::vector<Point> dwell_points;
    for (size_t d = 0; !det.candidates.empty(); ++d) {
      const Candidate cand = det.candidates.front();
      det.candidates.pop_front();
      if (vstream) {
        const uint64_t start = d < dwell_sidx.size() ? dwell_sidx[d] : fresh_verify_sidx;
        dwell_points = input_chain(ring, start, vk_blocks * n_points, job.center, job.ratio,
                                   job.shift());
        det.set_verify_sidx(start);
        new_group(&dwell_points, 0);
      }
      for (int v = 0; v < 3; ++v) {
        run_bin(cand.code, c_scaled[cand.code], sigma_c[cand.code], cand.hbin - 1 + v, 1, true, v, vstream);
      }
    }
    out.insert(out.end(), det.records.begin(), det.records.end());
  }
  return out;
}

}  // namespace dgn_acq

// =============================================================================
// DPI-C functions
// =============================================================================
using namespace dgn_acq;

namespace {

std::vector<uint64_t>& dpi_codemem() {
  static std::vector<uint64_t> mem(16384, 0);
  return mem;
}

Code code_of(int cfg, int lfsr, int taps, int init) {
  Code c;
  c.cfg = uint32_t(cfg);
  c.lfsr = uint32_t(lfsr);
  c.taps = uint32_t(taps);
  c.init = uint32_t(init);
  return c;
}

std::vector<Cplx> load(const short* re, const short* im, int n) {
  std::vector<Cplx> v(n);
  for (int k = 0; k < n; ++k) v[k] = {re[k], im[k]};
  return v;
}

void store(const std::vector<Cplx>& v, short* re, short* im) {
  for (size_t k = 0; k < v.size(); ++k) {
    re[k] = short(v[k].re);
    im[k] = short(v[k].im);
  }
}

struct DpiDetector {
  Job      job;
  Detector det;
};

DpiDetector& dpi_det() {
  static DpiDetector d;
  return d;
}

struct DpiJob {
  Job                  job;
  uint64_t             base = 0;
  std::vector<Point>   samples;
  std::vector<Record>  records;
  std::vector<uint64_t> dwell_sidx;
  int                  fft_max = 8192;
};

DpiJob& dpi_job() {
  static DpiJob j;
  return j;
}

}  // namespace

extern "C" {

int dgn_acq_twiddle_cos(int k) { return twiddle_cos(k); }

int dgn_acq_twiddle_sin(int k) { return twiddle_sin(k); }

int dgn_acq_bit_reverse(int position, int nu) { return bit_reverse(position, nu); }

void dgn_acq_fft(const short* re_in, const short* im_in, int nu, int inverse, int half_scale,
                 short* re_out, short* im_out) {
  std::vector<Cplx> x = load(re_in, im_in, 1 << nu);
  pass(x, nu, inverse != 0, half_scale != 0);
  store(x, re_out, im_out);
}

void dgn_acq_fft_natural(const short* re_in, const short* im_in, int nu, int inverse,
                         int half_scale, short* re_out, short* im_out) {
  std::vector<Cplx> x = load(re_in, im_in, 1 << nu);
  fft(x, nu, inverse != 0, half_scale != 0);
  store(x, re_out, im_out);
}

int dgn_acq_points(const int* x_i, const int* x_q, int count, int center, int ratio, int shift,
                   int max_points, int* p_i, int* p_q, int* first_sample) {
  std::vector<uint64_t> first;
  auto ring = [&](uint64_t s) { return Point{x_i[s], x_q[s]}; };
  const std::vector<Point> pts = input_chain(ring, 0, max_points, uint32_t(center), uint32_t(ratio),
                                             shift, &first, uint64_t(count));
  for (size_t p = 0; p < pts.size(); ++p) {
    p_i[p] = pts[p].i;
    p_q[p] = pts[p].q;
    first_sample[p] = int(first[p]);
  }
  return int(pts.size());
}

void dgn_acq_codemem_write(int word, long long value) {
  dpi_codemem()[uint32_t(word) % 16384] = uint64_t(value);
}

int dgn_acq_code_chip(int cfg, int lfsr, int taps, int init, int j) {
  return code_chip(code_of(cfg, lfsr, taps, init), dpi_codemem(), unsigned(j));
}

void dgn_acq_fwd_code(int cfg, int lfsr, int taps, int init, int nu, short* re, short* im) {
  std::vector<Cplx> u;
  code_input(code_of(cfg, lfsr, taps, init), dpi_codemem(), nu, u);
  store(u, re, im);
}

void dgn_acq_fwd_signal(const int* p_i, const int* p_q, int nu, int premix, int half_en,
                        int half, short* re, short* im) {
  std::vector<Point> block(1 << nu);
  for (int n = 0; n < (1 << nu); ++n) block[n] = {p_i[n], p_q[n]};
  std::vector<Cplx> u;
  signal_input(block.data(), nu, premix != 0, half_en != 0, half, u);
  store(u, re, im);
}

int dgn_acq_bfp_signal(short* re, short* im, int nu, int min_sigma) {
  std::vector<Cplx> s = load(re, im, 1 << nu);
  const int sigma = std::min(sigma_of(s), min_sigma);
  scale(s, sigma);
  store(s, re, im);
  return sigma;
}

int dgn_acq_bfp_code(short* re, short* im, int nu) {
  std::vector<Cplx> x = load(re, im, 1 << nu);
  const int sigma = store_code(x);
  store(x, re, im);
  return sigma;
}

int dgn_acq_code_spectrum_of(int cfg, int lfsr, int taps, int init, int nu, short* c_re, short* c_im) {
  std::vector<Cplx> x;
  code_input(code_of(cfg, lfsr, taps, init), dpi_codemem(), nu, x);
  fft(x, nu, false, false);
  const int sigma = store_code(x);
  store(x, c_re, c_im);
  return sigma;
}

void dgn_acq_spectrum(const short* re_in, const short* im_in, int nu, short* re, short* im, int* sigma) {
  std::vector<Cplx> x = load(re_in, im_in, 1 << nu);
  fft(x, nu, false, true);
  *sigma = sigma_of(x);
  store(x, re, im);
}

void dgn_acq_code_spectrum(const short* re_in, const short* im_in, int nu, short* c_re, short* c_im,
                           int* sigma_c) {
  std::vector<Cplx> x = load(re_in, im_in, 1 << nu);
  fft(x, nu, false, false);
  *sigma_c = store_code(x);
  store(x, c_re, c_im);
}

int dgn_acq_block_spectrum(const int* p_i, const int* p_q, int nu, int premix, int half_mode,
                           short* s0_re, short* s0_im, short* s1_re, short* s1_im) {
  std::vector<Point> block(1 << nu);
  for (int n = 0; n < (1 << nu); ++n) block[n] = {p_i[n], p_q[n]};
  const BlockSpectrum b = block_spectrum(block.data(), nu, premix != 0, half_mode != 0);
  store(b.s[0], s0_re, s0_im);
  if (half_mode) store(b.s[1], s1_re, s1_im);
  return b.sigma;
}

int dgn_acq_inverse_pass(const short* s0_re, const short* s0_im, const short* s1_re,
                         const short* s1_im, int sigma, const short* c_re, const short* c_im,
                         int sigma_c, int nu, int h, int half_pass, short* z_re, short* z_im) {
  const int n_points = 1 << nu;
  BlockSpectrum b;
  b.s[0] = load(s0_re, s0_im, n_points);
  if (half_pass) b.s[1] = load(s1_re, s1_im, n_points);
  const std::vector<Cplx> v = half_pass ? half_combine(b, half_pass == 2) : b.s[0];
  std::vector<Cplx> c = load(c_re, c_im, n_points);
  for (Cplx& x : c) x = {x.re * (1 << sigma_c), x.im * (1 << sigma_c)};
  std::vector<Cplx> z;
  inverse_pass(v, c, nu, h, z);
  store(z, z_re, z_im);
  return sigma + sigma_c;
}

void dgn_acq_corr_pass(const short* s0_re, const short* s0_im, int sigma0, const short* s1_re,
                       const short* s1_im, int sigma1, int half, int half_pass, const short* c_re,
                       const short* c_im, int sigma_c, int nu, int h, short* z_re, short* z_im,
                       int* exponent) {
  const int n_points = 1 << nu;
  BlockSpectrum b;
  b.s[0] = load(s0_re, s0_im, n_points);
  b.sigma = sigma0;
  if (half) {
    b.s[1] = load(s1_re, s1_im, n_points);
    b.sigma = std::min(sigma0, sigma1);
    scale(b.s[1], b.sigma);
  }
  scale(b.s[0], b.sigma);
  const std::vector<Cplx> v = half ? half_combine(b, half_pass != 0) : b.s[0];
  std::vector<Cplx> c = load(c_re, c_im, n_points);
  scale(c, sigma_c);
  std::vector<Cplx> z;
  inverse_pass(v, c, nu, h, z);
  store(z, z_re, z_im);
  *exponent = b.sigma + sigma_c;
}

void dgn_acq_power(const short* z_re, const short* z_im, int nu, int* power) {
  for (int t = 0; t < (1 << nu); ++t) power[t] = z_re[t] * z_re[t] + z_im[t] * z_im[t];
}

int dgn_acq_accumulate(int* acc, int e_acc, const int* power, int e, int nu, int first) {
  const int n_points = 1 << nu;
  if (first) {
    for (int t = 0; t < n_points; ++t) acc[t] = power[t];
    return e;
  }
  for (int t = 0; t < n_points; ++t) {
    const uint64_t a = uint32_t(acc[t]), p = uint32_t(power[t]);
    const uint64_t v = e >= e_acc ? a + shr(p, 2 * (e - e_acc)) : shr(a, 2 * (e_acc - e)) + p;
    acc[t] = int(uint32_t(std::min<uint64_t>(kSat32, v)));
  }
  return std::min(e, e_acc);
}

void dgn_acq_bin_result(const int* acc, int nu, int excl, int* peak, int* tau, int* second,
                        long long* sum) {
  std::vector<uint32_t> a(1 << nu);
  for (int t = 0; t < (1 << nu); ++t) a[t] = uint32_t(acc[t]);
  BinResult r;
  bin_result(a, excl, r);
  *peak = int(r.peak);
  *tau = r.tau;
  *second = int(r.second);
  *sum = (long long)r.sum;
}

int dgn_acq_passes(int peak, long long sum, int nu, int thresh) {
  return passes(uint32_t(peak), uint64_t(sum), nu, unsigned(thresh) & 0xffff);
}

int dgn_acq_ratio_greater(int peak_a, long long sum_a, int peak_b, long long sum_b) {
  return ratio_greater(uint32_t(peak_a), uint64_t(sum_a), uint32_t(peak_b), uint64_t(sum_b));
}

int dgn_acq_interpolate(int peak_m, int e_m, int peak_0, int e_0, int peak_p, int e_p,
                        int* p_norm) {
  BinResult r[3];
  r[0].peak = uint32_t(peak_m);
  r[0].exponent = e_m;
  r[1].peak = uint32_t(peak_0);
  r[1].exponent = e_0;
  r[2].peak = uint32_t(peak_p);
  r[2].exponent = e_p;
  uint32_t norm[3];
  int e_min = 0;
  const int delta = interpolate(r, norm, e_min);
  for (int i = 0; i < 3; ++i) p_norm[i] = int(norm[i]);
  p_norm[3] = e_min;
  return delta;
}

void dgn_acq_det_bin(int nu, int blocks, int half, int excl, const short* re, const short* im,
                     const int* exponent, unsigned int* peak, int* tau, unsigned long long* sum,
                     unsigned int* second, int* exp_a) {
  const int n_points = 1 << nu;
  Job job;
  job.ctrl = (uint32_t(nu - 10) << 4) | (uint32_t(half != 0) << 3);
  job.kreg = uint32_t(excl & 0xff) << 16;
  job.bins_reg = 1;
  Detector det;
  det.start(job, 0, 0);
  const int passes = blocks * (half ? 2 : 1);
  for (int p = 0; p < passes; ++p) {
    const int block = half ? p / 2 : p;
    PassDesc d;
    d.hbin = 0;
    d.verify = true;
    d.vbin = 0;
    d.first = block == 0;
    d.last = block == blocks - 1;
    d.half_pass = half ? p % 2 : 0;
    d.exponent = exponent[p];
    det.pass(d, load(re + size_t(p) * n_points, im + size_t(p) * n_points, n_points));
  }
  const BinResult r = det.dwell_result(0);
  *peak = r.peak;
  *tau = r.tau;
  *sum = r.sum;
  *second = r.second;
  *exp_a = r.exponent;
}

void dgn_acq_det_search_record(int bins, const unsigned int* peak, const int* tau,
                               const unsigned long long* sum, const unsigned int* second,
                               const int* exp_a, int code, int tag, int half, int k, int job,
                               long long s0, int stream, int nu, int bin0, int thresh,
                               unsigned long long* words, int* candidate, int* hbin) {
  Job j;
  j.ctrl = uint32_t(stream & 3) | (uint32_t(half != 0) << 3) | (uint32_t(nu - 10) << 4);
  j.kreg = uint32_t(k & 0xff);
  j.thresh_reg = uint32_t(thresh) & 0xffff;
  j.job = unsigned(job) & 0xff;
  j.code[code & 31].cfg = uint32_t(tag & 0xff) << 24;
  int best = 0;
  for (int b = 1; b < bins; ++b) {
    if (ratio_greater(peak[b], sum[b], peak[best], sum[best])) best = b;
  }
  BinResult r;
  r.peak = peak[best];
  r.tau = tau[best];
  r.sum = sum[best];
  r.second = second[best];
  r.exponent = exp_a[best];
  const Record w = search_record(j, code & 31, r, best, bin0 + best, uint64_t(s0));
  for (int i = 0; i < 8; ++i) words[i] = w[i];
  *candidate = int((w[0] >> 24) & 1);
  *hbin = bin0 + best;
}

void dgn_acq_det_verify_record(const unsigned int* peak, const int* tau, const unsigned long long* sum,
                               const unsigned int* second, const int* exp_a, int code, int tag,
                               int half, int vk, int job, long long verify_s0, int stream, int nu,
                               int hbin, int vthresh, unsigned long long* words) {
  Job j;
  j.ctrl = uint32_t(stream & 3) | (uint32_t(half != 0) << 3) | (uint32_t(nu - 10) << 4);
  j.kreg = uint32_t(vk & 0xff) << 8;
  j.thresh_reg = (uint32_t(vthresh) & 0xffff) << 16;
  j.job = unsigned(job) & 0xff;
  j.code[code & 31].cfg = uint32_t(tag & 0xff) << 24;
  BinResult r[3];
  for (int i = 0; i < 3; ++i) {
    r[i].peak = peak[i];
    r[i].tau = tau[i];
    r[i].sum = sum[i];
    r[i].second = second[i];
    r[i].exponent = exp_a[i];
  }
  const Record w = verify_record(j, code & 31, r, hbin, uint64_t(verify_s0));
  for (int i = 0; i < 8; ++i) words[i] = w[i];
}

void dgn_acq_det_start(int ctrl, int kreg, int codes, int bins, int thresh, int job,
                       long long search_sidx, long long verify_sidx) {
  DpiDetector& d = dpi_det();
  d.job.ctrl = uint32_t(ctrl);
  d.job.kreg = uint32_t(kreg);
  d.job.codes_reg = uint32_t(codes);
  d.job.bins_reg = uint32_t(bins);
  d.job.thresh_reg = uint32_t(thresh);
  d.job.job = unsigned(job) & 0xff;
  d.det.start(d.job, uint64_t(search_sidx), uint64_t(verify_sidx));
}

void dgn_acq_det_code(int c, int cfg) {
  DpiDetector& d = dpi_det();
  d.job.code[c & 31].cfg = uint32_t(cfg);
  d.det.set_code(c & 31, uint32_t(cfg));
}

void dgn_acq_det_pass(int code, int hbin, int verify, int vbin, int first, int last,
                      int half_pass, int exponent, const short* z_re, const short* z_im) {
  DpiDetector& d = dpi_det();
  PassDesc desc;
  desc.code = code;
  desc.hbin = hbin;
  desc.verify = verify != 0;
  desc.vbin = vbin;
  desc.first = first != 0;
  desc.last = last != 0;
  desc.half_pass = half_pass;
  desc.exponent = exponent;
  d.det.pass(desc, load(z_re, z_im, d.job.points()));
}

int dgn_acq_det_record(long long* words) {
  DpiDetector& d = dpi_det();
  if (d.det.records.empty()) return 0;
  for (int k = 0; k < 8; ++k) words[k] = (long long)d.det.records.front()[k];
  d.det.records.pop_front();
  return 1;
}

int dgn_acq_det_candidate(int* code, int* hbin) {
  DpiDetector& d = dpi_det();
  if (d.det.candidates.empty()) return 0;
  *code = d.det.candidates.front().code;
  *hbin = d.det.candidates.front().hbin;
  d.det.candidates.pop_front();
  return 1;
}

void dgn_acq_job_reg_write(int offset, int data) { dpi_job().job.reg_write(uint32_t(offset), uint32_t(data)); }

void dgn_acq_job_number(int job) { dpi_job().job.job = unsigned(job) & 0xff; }

void dgn_acq_job_clear_samples(void) {
  dpi_job().samples.clear();
  dpi_job().base = 0;
}

void dgn_acq_job_samples(long long base, const int* x_i, const int* x_q, int count) {
  DpiJob& j = dpi_job();
  if (j.samples.empty()) j.base = uint64_t(base);
  const uint64_t at = uint64_t(base) - j.base;
  if (j.samples.size() < at + count) j.samples.resize(at + count);
  for (int k = 0; k < count; ++k) j.samples[at + k] = {x_i[k], x_q[k]};
}

void dgn_acq_job_fft_max(int fft_max) { dpi_job().fft_max = fft_max; }

void dgn_acq_job_dwell_start(int dwell, long long sidx) {
  DpiJob& j = dpi_job();
  if (j.dwell_sidx.size() <= size_t(dwell)) j.dwell_sidx.resize(size_t(dwell) + 1);
  j.dwell_sidx[size_t(dwell)] = uint64_t(sidx);
}

void dgn_acq_job_clear_dwells(void) { dpi_job().dwell_sidx.clear(); }

int dgn_acq_job_run(long long s0, long long verify_sidx) {
  DpiJob& j = dpi_job();
  JobModel m;
  m.fft_max = j.fft_max;
  auto ring = [&](uint64_t s) {
    if (s < j.base || s - j.base >= j.samples.size()) return Point{};
    return j.samples[s - j.base];
  };
  j.records = m.run(j.job, ring, dpi_codemem(), uint64_t(s0), uint64_t(verify_sidx), j.dwell_sidx);
  return int(j.records.size());
}

void dgn_acq_job_record(int r, long long* words) {
  const Record& w = dpi_job().records.at(size_t(r));
  for (int k = 0; k < 8; ++k) words[k] = (long long)w[k];
}

}
