// =============================================================================
// dgn_acq_tests.cpp : top-level acquisition tests against the model
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "dgn_acq_harness.h"

namespace dgn {
namespace {

// =============================================================================
// Tests
// =============================================================================

// Acquisition target: 32 codes, 21 bins, 1 ms, N = 4,096, K = 1
void t_acq_rate(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  SignalSource src(b.params, 301, 2.0);
  src.set_sample_rate(kFs8);
  const std::vector<int> prns = {3, 11, 24};
  const auto sigs = add_gps_signals(src, kFs8, prns, {-3260.0, 1240.0, 4410.0}, 48.0, 1000.0, 2222.0);
  b.source = &src;
  a.stream(0);
  e.feed(20000);

  JobSpec j;
  j.size = 2;
  j.k = 1;
  j.bins = 21;
  j.bin0 = -10;
  j.ratio = ratio_for(4096, kFs8);
  // Noise alone passes 16.0 in one of about 30 such jobs (86,016 cells per code)
  j.thresh = 20 * 256;
  for (int prn = 1; prn <= 32; ++prn) j.codes.push_back(gps_code(prn, prn));
  a.program(j);
  const uint32_t st0 = a.go();
  expect(st0 & kStBusy, "GO not accepted: ACQ_STATUS " + hex(st0));
  const uint32_t st = a.wait_end(3000000);
  const uint32_t cycles = b.rd(kAcq + kAcqCycles);
  const auto recs = a.finish_job(st, "acquisition target");
  expect_prns(a, recs, sigs, prns, "acquisition target");
  expect_target_rate(a, cycles, recs.size(), "acquisition target", "K 1", "top_acq_rate",
                     "acquisition rate below 3.6 cells per clock");
  e.finish();
}

// Several GPS C/A satellites at 45 and 38 dB-Hz, with verification
void t_acq_gps(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  SignalSource src(b.params, 311, 2.0);
  src.set_sample_rate(kFs8);
  struct Sv {
    int prn;
    double doppler, cn0, chip0;
  };
  const Sv svs[4] = {{5, -2250.0, 45.0, 700.0}, {17, 1240.0, 45.0, 5100.0}, {8, 740.0, 38.0, 3300.0},
                     {22, -1760.0, 38.0, 7900.0}};
  std::vector<SignalSpec> sigs;
  for (const Sv& s : svs) {
    sigs.push_back(gps_signal(s.prn, kFs8, s.doppler, s.cn0, s.chip0));
    src.add(sigs.back());
  }
  b.source = &src;
  a.stream(0);
  e.feed(12000);

  JobSpec j;
  j.size = 2;
  j.k = 8;
  j.verify = true;
  j.vk = 2;
  j.bins = 11;
  j.bin0 = -5;
  j.ratio = ratio_for(4096, kFs8);
  j.thresh = 4 * 256;
  j.vthresh = 4 * 256;
  const int prns[6] = {5, 17, 8, 22, 30, 31};
  for (int c = 0; c < 6; ++c) j.codes.push_back(gps_code(prns[c], 100 + c));
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  const uint32_t st = a.wait_end(3000000);
  const auto recs = a.finish_job(st, "GPS satellites");
  for (int k = 0; k < 4; ++k) a.expect_found(recs, a.truth(sigs[k], k), "GPS satellites");
  a.expect_absent(recs, 4, "GPS satellites");
  a.expect_absent(recs, 5, "GPS satellites");
  // Verification Doppler estimates of the strong satellites
  for (const auto& r : recs) {
    if ((r[0] & 0xff) != dgn_acq::kRecVerify) continue;
    const int code = int((r[0] >> 8) & 0xff);
    const double est = double(int16_t(r[3] & 0xffff)) / 256.0;
    const double h_true = a.true_hbin(svs[code].doppler);
    std::printf("verification code %d: %s, estimate %.3f half-bins, true %.3f\n", code,
                (r[0] >> 24) & 1 ? "verified" : "not verified", est, h_true);
    if (svs[code].cn0 >= 45.0) {
      expect(((r[0] >> 24) & 1) && std::fabs(est - h_true) < 0.3,
             "verification of code " + std::to_string(code) + " off by more than 0.3 half-bins (150 Hz)");
    }
  }
  e.finish();
}

// One random memory code and one BOC(1,1) code
void t_acq_codes(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  const auto mem_bits = random_code(1023, 3210);
  e.load_bits(2000, mem_bits);
  SignalSource src(b.params, 321, 2.0);
  src.set_sample_rate(kFs8);
  SignalSpec mem = gps_signal(1, kFs8, 830.0, 45.0, 2500.0, {}, 20);
  mem.primary[0] = mem_bits;
  SignalSpec boc = gps_signal(20, kFs8, -1420.0, 45.0, 6100.0, {}, 20);
  boc.boc_k = 2;
  src.add(mem);
  src.add(boc);
  b.source = &src;
  a.stream(0);
  e.feed(12000);

  JobSpec j;
  j.size = 2;
  j.k = 2;
  j.bins = 9;
  j.bin0 = -4;
  j.ratio = ratio_for(4096, kFs8);
  j.thresh = 8 * 256;
  j.codes = {memory_code(1023, 2000, 7), boc_code(gps_code(20, 8), 2, false), gps_code(20, 9),
             boc_code(gps_code(20, 10), 2, true)};
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  const uint32_t st = a.wait_end(2000000);
  const auto recs = a.finish_job(st, "memory and BOC codes");
  a.expect_found(recs, a.truth(mem, 0), "memory code");
  a.expect_found(recs, a.truth(boc, 1), "BOC(1,1) code");
  e.finish();
}

// Bit change in the middle of every block, signal a quarter bin above the
// center: the full-block search reports the wrong Doppler, half-block mode
// finds the right bin and cell
void t_acq_half(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  SignalSource src(b.params, 331, 2.0);
  src.set_sample_rate(kFs8);
  b.source = &src;
  a.stream(0);
  e.feed(3000);
  const uint64_t n0 = a.n0(0);
  const uint64_t start = 1024 * (a.wblock(0) + 4);
  std::vector<int8_t> bits;
  for (int k = 0; k < 64; ++k) bits.push_back(k & 1 ? -1 : 1);
  const SignalSpec sig = gps_signal(12, kFs8, 250.0, 48.0, double(n0 + start) + 4092.0, bits, 1);
  src.add(sig);

  bool right[2] = {};
  for (int half = 0; half < 2; ++half) {
    JobSpec j;
    j.start_at = true;
    j.start = start + uint64_t(half) * 8184 * 12;
    j.half = half != 0;
    j.size = 2;
    j.k = 1;
    j.bins = 9;
    j.bin0 = -4;
    j.ratio = ratio_for(4096, kFs8);
    j.thresh = 16 * 256;
    j.codes = {gps_code(12, 12)};
    a.program(j);
    expect(a.go() & kStBusy, "GO not accepted");
    const uint32_t st = a.wait_end(1000000);
    const auto recs = a.finish_job(st, half ? "half-block search" : "full-block search");
    const auto& r = recs.at(0);
    const int h = int(int16_t(r[2] >> 48));
    const int tau = int((r[2] >> 32) & 0x1fff);
    expect(((r[0] >> 25) & 1) == uint64_t(half), "half-block flag of the search record");
    const double tau_true = a.true_cell(a.truth(sig, 0), j.start);
    right[half] = ((r[0] >> 24) & 1) && std::fabs(h - a.true_hbin(250.0)) < 1.0 && std::fabs(tau - tau_true) <= 2.0;
    std::printf("%s: %s at h %d cell %d (true h %.2f cell %.1f)\n", half ? "half-block" : "full block",
                (r[0] >> 24) & 1 ? "passes" : "fails", h, tau, a.true_hbin(250.0), tau_true);
  }
  expect(!right[0], "the full-block search found the right bin and cell across a mid-block bit change");
  expect(right[1], "half-block mode missed the signal with a mid-block bit change");
  e.finish();
}

// Loop settings of a GPS C/A channel at 4.092 Msps, as the tracking tests use
std::array<uint32_t, 11> gps_loop_4092() {
  std::array<uint32_t, 11> w{};
  w[0] = (15u * 256) | ((10u * 256) << 16);
  w[1] = 8u * 256;
  w[2] = (2u * 256) | ((1u * 256) << 16);
  w[3] = 16u | (1u << 8) | (4u << 16);
  w[4] = 4092;
  w[5] = 2788943;
  w[6] = 1023u | (30u << 16) | (20u << 24);
  w[7] = 13107u | (3u << 16) | (4u << 20) | (2u << 24);
  w[8] = 0x1E00u | (4u << 16);
  w[9] = 1u | (2u << 8) | (1u << 16);
  w[10] = 20;
  return w;
}

// Channel of a GPS C/A satellite started from a verification record
ChanSetup handover_channel(int ch, int prn, const dgn_acq::Record& v, double fs, int n_points, uint64_t start_sidx) {
  ChanSetup c;
  c.ch = ch;
  c.stream = 0;
  c.L = 1023;
  c.lfsr[0] = gps_ca_program(prn);
  c.lfsr[1] = c.lfsr[0];
  c.sec_len[0] = c.sec_len[1] = 20;
  c.sec_base[0] = c.sec_base[1] = 16000;
  c.loop_lock = gps_loop_4092();
  // Doppler estimate in Q8.8 half-bins of 500 Hz, and chip 0 at point tau_p
  // of the verification block, half a point early for the resampler's dump
  const double block_s = 1e-3;
  const double est_hz = double(int16_t(v[3] & 0xffff)) / 256.0 / (2.0 * block_s);
  const double samples_per_point = fs * block_s / n_points;
  const double chip0 = double(v[1] & dgn_acq::kSidxMask) + (double((v[2] >> 32) & 0x1fff) + 0.5) * samples_per_point;
  const double cps = 1.023e6 / fs * (1.0 + est_hz / 1575.42e6);
  double pos = std::fmod((double(start_sidx) - chip0) * cps, 1023.0);
  if (pos < 0) pos += 1023.0;
  c.carr_rate = hz_rate(est_hz, fs);
  c.code_rate = uint32_t(std::lround(cps * 4294967296.0));
  c.chip = unsigned(pos);
  c.code_frac = uint32_t((pos - c.chip) * 4294967296.0);
  // Bit phase unknown: secondary index and integration count start at zero
  c.sec0 = c.sec1 = c.m0 = c.m1 = 0;
  return c;
}

// Handover: a verification record starts a channel that pulls in and locks,
// the true Doppler 240 Hz from a half-bin
void t_acq_handover(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  a.fs_ = kFs4;
  acq_bringup(e, a);
  SignalSource src(b.params, 341, 2.0);
  src.set_sample_rate(kFs4);
  const double doppler = 3 * 500.0 + 240.0;
  const SignalSpec sig = gps_signal(9, kFs4, doppler, 45.0, 5000.0, {1, -1, 1, 1, -1, 1, -1, -1, 1, -1}, 20);
  src.add(sig);
  b.source = &src;
  a.stream(0);
  e.feed(6000);

  JobSpec j;
  j.size = 1;
  j.k = 1;
  j.verify = true;
  j.vk = 1;
  j.bins = 21;
  j.bin0 = -10;
  j.ratio = ratio_for(2048, kFs4);
  j.thresh = 12 * 256;
  j.vthresh = 12 * 256;
  j.codes = {gps_code(9, 9), gps_code(10, 10)};
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  const uint32_t st = a.wait_end(1000000);
  const auto recs = a.finish_job(st, "handover search");
  a.expect_found(recs, a.truth(sig, 0), "handover search");
  const dgn_acq::Record* v = nullptr;
  for (const auto& r : recs) {
    if ((r[0] & 0xff) == dgn_acq::kRecVerify && ((r[0] >> 8) & 0xff) == 0) v = &r;
  }
  expect(v && ((*v)[0] >> 24) & 1, "no verified record of the satellite");
  const double est_hz = double(int16_t((*v)[3] & 0xffff)) / 256.0 * 500.0;
  std::printf("handover: Doppler estimate %.1f Hz, true %.1f Hz\n", est_hz, doppler);

  // Channel at the next block boundary from the estimate
  e.quiesce();
  const uint64_t w = a.wblock(0);
  ChanSetup c = handover_channel(0, 9, *v, kFs4, 2048, w * 1024);
  const uint64_t tick0 = (a.n0(0) + w * 1024 + 100000) & ~uint64_t(7);
  e.ticks(tick0, 524288);
  e.configure(c);
  e.start(c);
  // Past the third tick by eight blocks
  e.feed(tick0 + 2 * 524288 + 8192 - b.pb_taken);
  e.quiesce();
  e.check_readback(0);
  e.finish();

  // Lock in the last measurement record, carrier near the truth
  uint64_t last_w0 = 0, last_w3 = 0;
  unsigned seen = 0;
  const uint32_t size = 1u << e.ring_log2[0];
  for (uint32_t p = 0; p < e.ci[0]; ++p) {
    const uint64_t addr = e.ring_base[0] + 64ull * (p & (size - 1));
    const uint64_t w0 = b.axi.read64(addr);
    if ((w0 & 0xff) == kRecMeas && ((w0 >> 8) & 0xff) == 0) {
      last_w0 = w0;
      last_w3 = b.axi.read64(addr + 24);
      ++seen;
    }
  }
  const double rate_hz = double(int32_t(uint32_t(last_w3))) / 4294967296.0 * kFs4;
  std::printf("handover: %u measurement records, last lock flags %llx, carrier %.1f Hz\n", seen,
              (unsigned long long)((last_w0 >> 24) & 0x1f), rate_hz);
  expect(seen >= 3, "fewer than three measurement records after the handover");
  expect((last_w0 >> 24) & 1, "channel not in PLL lock at the last tick");
  expect(std::fabs(rate_hz - doppler) < 5.0, "carrier rate not within 5 Hz of the true Doppler");
}

// Case S5: N = 4,096, K = 16, verification K = 1 with fresh verification
// blocks, at 10.23 Msps. The default run takes live-rate playback (one
// instant every fourth clock, no backpressure) with 3 codes and 5 bins; the
// long run takes the RF port at 81.84 Msps, decimated by 8, with 32 codes
// and 21 bins.
void s5(Env& e, bool rf, int codes, int bins, uint64_t limit) {
  Bench& b = e.b();
  Acq a(e);
  const double fs_stream = 10.23e6;
  const unsigned decim = rf ? 3 : 0;
  a.fs_ = fs_stream * (1u << decim);
  acq_bringup(e, a, false);
  SignalSource src(b.params, 351, 2.0);
  src.set_sample_rate(a.fs_);
  const int prns[3] = {2, 13, 29};
  const double dopplers[3] = {-760.0, 320.0, 880.0};
  std::vector<SignalSpec> sigs;
  for (int k = 0; k < 3; ++k) {
    sigs.push_back(gps_signal(prns[k], a.fs_, dopplers[k], 44.0, (3000.0 + 3100.0 * k) * (1u << decim)));
    src.add(sigs.back());
  }
  if (rf) {
    b.wr(kRegCtrl, 0x2);
    b.rf_source = &src;
    b.feed_model = false;
    b.rf_mode = Bench::RfMode::kFull;
    b.run(2000);
    a.rf_sync();
    a.stream(0, decim, 2);
    b.rf_mode = Bench::RfMode::kFull;
    b.run(4 * 8 * 3000);
    a.rf_sync();
  } else {
    b.source = &src;
    a.stream(0);
    e.feed(3000, Bench::PbMode::kEvery);
  }

  JobSpec j;
  j.size = 2;
  j.k = 16;
  j.verify = true;
  j.vk = 1;
  j.bins = unsigned(bins);
  j.bin0 = -(bins / 2);
  j.ratio = ratio_for(4096, fs_stream);
  j.thresh = 3 * 256;
  j.vthresh = 5 * 256;
  std::vector<int> order = {2, 13, 29};
  for (int prn = 1; prn <= 32; ++prn) {
    if (prn != 2 && prn != 13 && prn != 29) order.push_back(prn);
  }
  for (int c = 0; c < codes; ++c) j.codes.push_back(gps_code(order[c], 200 + c));
  a.program(j);
  if (rf) a.rf_sync();
  expect(a.go() & kStBusy, "GO not accepted");
  const uint32_t st = a.wait_end(limit, rf ? Acq::Feed::kRf : Acq::Feed::kPlaybackEvery4, 20000);
  const uint32_t cycles = b.rd(kAcq + kAcqCycles);
  const auto recs = a.finish_job(st, "case S5");
  for (int k = 0; k < 3 && k < codes; ++k) a.expect_found(recs, a.truth(sigs[k], k), "case S5");
  std::printf("case S5 %s: %d codes, %d bins, N 4096, K 16, VK 1, ACQ_CYCLES %u\n", rf ? "live RF" : "playback",
              codes, bins, cycles);
  e.finish();
  a.rf_check();
}

void t_acq_s5(Env& e) { s5(e, false, 3, 5, 3000000); }
void t_acq_s5_live(Env& e) { s5(e, true, 32, 21, 40000000); }

// Acquisition beside tracking: channels on two streams, no overrun
void t_acq_track(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  a.fs_ = kFs4;
  acq_bringup(e, a);
  SignalSource src(b.params, 361, 2.0);
  src.set_sample_rate(kFs4);
  const int streams = std::min(2, b.params.streams);
  const int n = std::min(8, b.params.channels);
  std::vector<ChanSetup> chans;
  std::vector<SignalSpec> sigs;
  for (int k = 0; k < n; ++k) {
    const int prn = 1 + k;
    const double doppler = -2000.0 + 500.0 * k + 130.0;
    SignalSpec g = gps_signal(prn, kFs4, doppler, 45.0, 300.0 + 517.0 * k);
    g.stream = k % streams;
    src.add(g);
    sigs.push_back(g);
  }
  b.source = &src;
  for (int s = 0; s < streams; ++s) a.stream(s);
  e.ticks(40000, 524288);
  e.feed(6000);
  e.quiesce();
  for (int k = 0; k < n; ++k) {
    ChanSetup c;
    c.ch = k;
    c.stream = sigs[k].stream;
    c.L = 1023;
    c.lfsr[0] = gps_ca_program(1 + k);
    c.lfsr[1] = c.lfsr[0];
    c.sec_len[0] = c.sec_len[1] = 20;
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.loop_lock = gps_loop_4092();
    c.carr_rate = hz_rate(sigs[k].doppler * kFs4, kFs4);
    c.code_rate = uint32_t(std::lround(sigs[k].chips_per_sample * 4294967296.0));
    const double pos = std::fmod(src.code_chips(k, double(a.n0(c.stream) + a.wblock(c.stream) * 1024)), 1023.0);
    c.chip = unsigned(pos);
    c.code_frac = uint32_t((pos - c.chip) * 4294967296.0);
    e.configure(c);
    e.start(c);
  }

  JobSpec j;
  j.stream = 0;
  j.size = 1;
  j.k = 2;
  j.verify = true;
  j.vk = 1;
  j.bins = 17;
  j.bin0 = -8;
  j.ratio = ratio_for(2048, kFs4);
  j.thresh = 10 * 256;
  j.vthresh = 10 * 256;
  for (int k = 0; k < n; k += streams) j.codes.push_back(gps_code(1 + k, 1 + k));
  j.codes.push_back(gps_code(30, 30));
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  const uint32_t st = a.wait_end(4000000);
  const auto recs = a.finish_job(st, "acquisition beside tracking");
  for (size_t c = 0; c + 1 < j.codes.size(); ++c) {
    a.expect_found(recs, a.truth(sigs[c * streams], int(c)), "acquisition beside tracking");
  }
  e.feed(200000);
  e.quiesce();
  for (int k = 0; k < 4; ++k) expect(b.rd(kRegOverrun0 + 4 * k) == 0, "a tracking channel overran");
  e.finish();
  expect(e.error_seen == 0, "error records in the measurement ring");
}

// Abort while a record is in DMA, then a full acquisition ring
void t_acq_dma(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  SignalSource src(b.params, 371, 2.0);
  src.set_sample_rate(kFs8);
  b.source = &src;
  a.stream(0);
  e.feed(12000);

  // Abort: records held in DMA by slow write responses
  JobSpec j;
  j.size = 0;
  j.k = 1;
  j.bins = 1;
  j.ratio = ratio_for(1024, kFs8);
  for (int prn = 1; prn <= 24; ++prn) j.codes.push_back(gps_code(prn, prn));
  a.program(j);
  b.axi.b_lat_min = 30000;
  b.axi.b_lat_max = 30000;
  expect(a.go() & kStBusy, "GO not accepted");
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = ~uint64_t(0);
  b.run_until([&] { return b.axi.outstanding >= 2; }, 2000000, "two acquisition records in DMA");
  b.wr(kAcq + kAcqCmd, kCmdAbort);
  uint32_t st = a.status();
  expect((st & kStAborted) && !(st & kStBusy), "ABORT while BUSY: ACQ_STATUS " + hex(st));
  expect(b.rd(kRegIrqStatus) & (1u << kIrqAcq), "IRQ_ACQ not raised by the abort");
  b.run(40000);
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 8;
  b.run(5000);
  b.pb_mode = Bench::PbMode::kOff;
  a.append(a.drain());
  const auto written = a.got();
  expect(written.size() >= 2, "records in DMA at the abort were not written");
  a.compare(a.expected(a.search_start()), written, true);
  b.run(50000);
  expect(a.drain().empty(), "records written after the abort");
  std::printf("abort: %zu records written whole, none after\n", written.size());
  a.clear_got();
  b.wr(kAcq + kAcqStatus, kStEnds);
  b.wr(kRegIrqStatus, 1u << kIrqAcq);

  // Full ring: four records, the host frees one entry at a time
  a.ring(2);
  a.drain_during_ = false;
  j.codes.resize(12);
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted after the abort");
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = ~uint64_t(0);
  b.run(300000);
  b.pb_mode = Bench::PbMode::kOff;
  st = a.status();
  expect(st & kStBusy, "job ended with the acquisition ring full");
  expect(b.rd(r_reg(kAcqRing, kRStatus)) & 2, "R_STATUS.FULL not set with four records unread");
  expect(b.rd(r_reg(kAcqRing, kRPi)) == 4, "acquisition ring PI beyond its size");
  uint64_t waited = 0;
  while (a.status() & kStBusy) {
    a.append(a.drain(true, 1));
    b.run(3000);
    waited += 3000;
    expect(waited < 3000000, "job never ended as the ring drained");
  }
  b.run(2000);
  a.append(a.drain());
  expect(b.rd(r_reg(kAcqRing, kRDrops)) == 0, "acquisition records dropped by a full ring");
  a.finish_job(a.status(), "full ring");
  e.finish();
}

// Input overrun and stream stop end the job with an error record
void t_acq_errors(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a, false);
  SignalSource src(b.params, 381, 2.0);
  src.set_sample_rate(kFs8);
  b.source = &src;
  a.stream(0);
  a.stream(1);
  e.feed(170 * 1024);

  // Start 158 blocks behind is accepted, 159 is refused
  JobSpec j;
  j.start_at = true;
  j.size = 3;
  j.k = 1;
  j.bins = 1;
  j.codes = {gps_code(1, 1)};
  // About 120 blocks of samples per block of points, read behind playback at
  // one instant per clock with no backpressure
  j.ratio = ratio_for(8192, 1.0, 120.0 * 1024);
  uint64_t w = a.wblock(0);
  j.start = 1024 * (w - 159);
  a.program(j);
  a.expect_refused(7, "start 159 blocks behind");
  j.start = 1024 * (w - 158) + 17;
  a.program(j);
  uint32_t st = a.go();
  expect(st & kStBusy, "GO 158 blocks behind not accepted: ACQ_STATUS " + hex(st));
  st = a.wait_end(4000000);
  if (st & kStOverrun) {
    const auto& got = a.got();
    expect(got.size() == 1 && (got[0][0] & 0xff) == dgn_acq::kRecError && ((got[0][0] >> 24) & 0xff) == 4 &&
               (got[0][0] >> 56) == (a.jobs_ & 0xff),
           "input overrun: expected one error record with code 4 and the job number");
    const uint64_t blk = got[0][1], wb = got[0][2];
    std::printf("input overrun at block %llu with W %llu\n", (unsigned long long)blk, (unsigned long long)wb);
    expect(wb > blk + 160, "overrun error record names a block within the usable depth");
    expect(b.rd(kRegIrqStatus) & (1u << kIrqAcq), "IRQ_ACQ not raised by the overrun");
    a.clear_got();
  } else {
    std::printf("NOTE no input overrun: the input kept up with playback at one instant per clock from 158 "
                "blocks behind\n");
    a.finish_job(st, "158 blocks behind");
  }
  b.wr(kAcq + kAcqStatus, kStEnds);
  b.wr(kRegIrqStatus, 1u << kIrqAcq);

  // Stream disabled while the job reads the ring
  j.stream = 1;
  j.start_at = false;
  j.size = 2;
  j.ratio = ratio_for(4096, 1.0, 40.0 * 1024);
  a.program(j);
  expect(a.go() & kStBusy, "GO on stream 1 not accepted");
  e.feed(20 * 1024);
  const uint64_t w_stop = a.wblock(1);
  e.stream_disable(1);
  st = a.wait_end(200000, Acq::Feed::kNone);
  expect((st & kStStopped) && !(st & kStBusy), "stream stopped: ACQ_STATUS " + hex(st));
  const auto& got = a.got();
  expect(got.size() == 1 && (got[0][0] & 0xff) == dgn_acq::kRecError && ((got[0][0] >> 24) & 0xff) == 5,
         "stream stopped: expected one error record with code 5");
  std::printf("stream stop: error record block %llu, W %llu (W at the disable %llu)\n",
              (unsigned long long)got[0][1], (unsigned long long)got[0][2], (unsigned long long)w_stop);
  expect(got[0][2] == w_stop && got[0][1] <= w_stop, "stream stopped: block and W of the error record");
  expect((got[0][0] >> 56) == (a.jobs_ & 0xff), "stream stopped: job number of the error record");
  a.clear_got();
  e.finish();
}

// Each reset alone in mid-job, with an access in the first cycle after it
void t_acq_resets(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  const double fs_rf = 81.84e6;
  a.fs_ = fs_rf;
  acq_bringup(e, a);
  b.wr(kRegCtrl, 0x2);
  SignalSource src(b.params, 391, 2.0);
  src.set_sample_rate(fs_rf);
  src.add(gps_signal(6, fs_rf, 910.0, 48.0, 20000.0));
  b.rf_source = &src;
  b.feed_model = false;
  b.rf_mode = Bench::RfMode::kFull;
  b.run(2000);
  a.rf_sync();
  a.stream(0, 3, 2);
  b.rf_mode = Bench::RfMode::kFull;
  b.run(4 * 8 * 3000);
  a.rf_sync();

  // Sample-domain reset in mid-capture: RF pauses around it, the job goes on.
  // Blocks of 4,096 points from about 4,551 stream samples keep the capture
  // short, and the check is the records against the model.
  JobSpec j;
  j.size = 2;
  j.k = 2;
  j.bins = 5;
  j.bin0 = -2;
  j.ratio = 0xE6666666u;
  j.thresh = 8 * 256;
  j.codes = {gps_code(6, 6), gps_code(7, 7)};
  a.program(j);
  a.rf_sync();
  expect(a.go() & kStBusy, "GO not accepted");
  b.rf_mode = Bench::RfMode::kFull;
  b.run(150000);
  a.rf_sync();
  b.sample_reset(true);
  b.run(50);
  b.sample_reset(false);
  expect(a.status() & kStBusy, "job ended by the sample-domain reset");
  b.run(400);
  uint32_t st = a.wait_end(3000000, Acq::Feed::kRf, 20000);
  a.finish_job(st, "sample-domain reset");

  // Core reset in mid-search, after the capture of about 290,000 clocks
  j.bins = 31;
  j.bin0 = -15;
  a.program(j);
  a.rf_sync();
  expect(a.go() & kStBusy, "GO not accepted");
  b.rf_mode = Bench::RfMode::kFull;
  b.run(380000);
  expect(a.status() & kStBusy, "job ended before the core reset");
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  b.core_reset(true);
  b.run(10);
  b.core_reset(false);
  // First cycle after the reset
  uint32_t v = 0xffffffff;
  const int resp = b.read(kAcq + kAcqStatus, v);
  expect(resp == kRespOkay && v == 0, "ACQ_STATUS right after core reset: response " + std::to_string(resp) +
                                          ", value " + hex(v));
  const uint32_t regs[] = {kAcqCtrl, kAcqK, kAcqCodes, kAcqBins, kAcqStartLo, kAcqStartHi, kAcqCenter,
                           kAcqRatio, kAcqThresh, kAcqCycles, kAcqCode0, kAcqCode0 + 4, kAcqCode0 + 8,
                           kAcqCode0 + 12};
  for (uint32_t r : regs) expect(b.rd(kAcq + r) == 0, "acquisition register " + hex(r) + " not zero after core reset");
  const auto mem_before = b.axi.mem;
  b.run(100000);
  expect(b.axi.mem == mem_before, "host memory written after the core reset");
  b.model.reset();
  e.reset_checker();
  e.finish();
  a.rf_check();
}

// Register window, job checks and BUSY rules
void t_acq_regs(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  // Reset values and read-write fields
  const uint32_t regs[] = {kAcqCtrl, kAcqK, kAcqCodes, kAcqBins, kAcqStartLo, kAcqStartHi, kAcqCenter,
                           kAcqRatio, kAcqThresh, kAcqStatus, kAcqCycles};
  for (uint32_t r : regs) expect(b.rd(kAcq + r) == 0, "acquisition register " + hex(r) + " not zero after reset");
  struct Field {
    uint32_t off, mask;
  };
  const Field fields[] = {{kAcqCtrl, 0xf7f},       {kAcqK, 0xffffff},      {kAcqCodes, 0x3f},
                          {kAcqBins, 0xff007f},    {kAcqStartLo, ~0u},     {kAcqStartHi, 0xffff},
                          {kAcqCenter, ~0u},       {kAcqRatio, ~0u},       {kAcqThresh, ~0u},
                          {kAcqCode0 + 0x1f0, 0xff3fffff}, {kAcqCode0 + 0x1f4, 0x3fffff},
                          {kAcqCode0 + 0x1f8, 0x3fff3fff}, {kAcqCode0 + 0x1fc, 0x3fff3fff}};
  for (const Field& f : fields) {
    for (uint32_t pattern : {0xa5a5a5a5u, 0x5a5a5a5au}) {
      b.wr(kAcq + f.off, pattern);
      const uint32_t got = b.rd(kAcq + f.off) & f.mask;
      expect(got == (pattern & f.mask), "acquisition register " + hex(f.off) + " reads " + hex(got) +
                                            " after writing " + hex(pattern));
    }
    b.wr(kAcq + f.off, 0);
  }
  // Unmapped offsets of the window
  for (uint32_t off : {0x030u, 0x0FCu, 0x300u, 0x800u, 0xFFCu}) {
    uint32_t v = 0;
    expect(b.read(kAcq + off, v) == kRespDecerr, "read of acquisition offset " + hex(off) + " not DECERR");
    expect(b.write(kAcq + off, 1) == kRespDecerr, "write of acquisition offset " + hex(off) + " not DECERR");
  }

  SignalSource src(b.params, 399, 2.0);
  src.set_sample_rate(kFs8);
  b.source = &src;
  a.stream(0);
  e.feed(170 * 1024);

  // Job checks, one failing at a time
  JobSpec ok;
  ok.size = 2;
  ok.k = 1;
  ok.bins = 3;
  ok.bin0 = -1;
  ok.ratio = ratio_for(4096, kFs8);
  ok.codes = {gps_code(1, 1), gps_code(2, 2)};
  auto refused = [&](JobSpec j, unsigned reason, const std::string& what) {
    a.program(j);
    a.expect_refused(reason, what);
  };
  JobSpec j = ok;
  j.codes_reg = 0;
  refused(j, 1, "no codes");
  j.codes_reg = 33;
  refused(j, 1, "33 codes");
  j = ok;
  j.bins_reg = 0;
  refused(j, 2, "no bins");
  j.bins_reg = 65;
  refused(j, 2, "65 bins");
  j.bins_reg = 1 | (0x80u << 16);
  refused(j, 2, "BIN0 of -128");
  j.bins_reg = 8 | (120u << 16);
  refused(j, 2, "last half-bin index 127");
  if (b.params.fft_max < 8192) {
    j = ok;
    j.size = 3;
    refused(j, 3, "N above FFT_MAX");
  }
  j = ok;
  j.k = 0;
  refused(j, 4, "K of 0");
  j = ok;
  j.verify = true;
  j.vk = 0;
  refused(j, 4, "VERIFY with VK of 0");
  j = ok;
  j.ratio = 255;
  refused(j, 5, "ratio below 256");
  j = ok;
  j.stream = 2;
  refused(j, 6, "stream not running");
  j = ok;
  j.start_at = true;
  j.start = 1024 * (a.wblock(0) - 159);
  refused(j, 7, "start 159 blocks behind");
  j = ok;
  j.codes[1].cfg &= ~0x3fffu;
  refused(j, 9, "code of length 0");
  j = ok;
  j.codes[1] = boc_code(j.codes[1], 0, false);
  refused(j, 9, "BOC with ratio 0");

  // Half-bin indices at both ends, and blocks above the snapshot (streamed,
  // never refused), are accepted; ABORT before buffer full leaves ACQ_CYCLES
  // at zero
  std::vector<std::pair<JobSpec, std::string>> accepted;
  for (uint32_t bins_reg : {2u | (0x81u << 16), 7u | (120u << 16)}) {
    j = ok;
    j.bins_reg = bins_reg;
    accepted.push_back({j, "ACQ_BINS " + hex(bins_reg)});
  }
  if (b.params.fft_max >= 8192) {
    j = ok;
    j.size = 3;
    j.k = 9;
    accepted.push_back({j, "K N above 65,536"});
  }
  j = ok;
  j.size = 0;
  j.verify = true;
  j.k = 64;
  j.vk = 65;
  accepted.push_back({j, "VK N above 65,536"});
  for (auto& [job, what] : accepted) {
    j = job;
    j.start_at = true;
    j.start = 1024 * (a.wblock(0) + 50);
    a.program(j);
    expect(a.go() & kStBusy, "GO with " + what + " not accepted");
    b.wr(kAcq + kAcqCmd, kCmdAbort);
    const uint32_t st = a.status();
    expect((st & kStAborted) && !(st & kStBusy), "ABORT before buffer full (" + what + "): ACQ_STATUS " + hex(st));
    expect(b.rd(kAcq + kAcqCycles) == 0, "ACQ_CYCLES not zero for a job ended before buffer full");
    b.run(20000);
    a.append(a.drain());
    expect(a.got().empty(), "records of a job aborted before buffer full");
    b.wr(kAcq + kAcqStatus, kStEnds);
    b.wr(kRegIrqStatus, 1u << kIrqAcq);
  }

  // A running job: writes ignored, GO refused with reason 10, the job intact
  j = ok;
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  b.wr(kAcq + kAcqBins, 7);
  b.wr(kAcq + kAcqCode0, 5);
  expect(b.rd(kAcq + kAcqBins) == (3u | (0xffu << 16)), "ACQ_BINS written while BUSY");
  expect(b.rd(kAcq + kAcqCode0) == j.codes[0].cfg, "CODE_CFG written while BUSY");
  b.wr(kAcq + kAcqCmd, kCmdGo);
  const uint32_t st = a.status();
  expect((st & kStBusy) && (st & kStRefused) && ((st >> 8) & 0xff) == 10, "GO while BUSY: ACQ_STATUS " + hex(st));
  b.wr(kAcq + kAcqStatus, kStRefused);
  b.wr(kRegIrqStatus, 1u << kIrqAcq);
  const uint32_t end = a.wait_end(1000000);
  a.finish_job(end, "job with writes while BUSY");
  // FLUSH between jobs, and the same job again from the empty cache
  b.wr(kAcq + kAcqCmd, kCmdFlush);
  a.program(j);
  expect(a.go() & kStBusy, "GO after FLUSH not accepted");
  a.finish_job(a.wait_end(1000000), "job after FLUSH");
  e.finish();
}

// FFT_MAX 1,024 build: an N = 1,024 search and the size check
void t_acq_small(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  a.fs_ = 2.046e6;
  acq_bringup(e, a);
  SignalSource src(b.params, 401, 1.0);
  src.set_sample_rate(2.046e6);
  const SignalSpec sig = gps_signal(14, 2.046e6, -1370.0, 50.0, 900.0);
  src.add(sig);
  b.source = &src;
  a.stream(0);
  e.feed(8000);
  JobSpec j;
  j.size = 0;
  j.k = 3;
  j.verify = true;
  j.vk = 1;
  j.bins = 11;
  j.bin0 = -5;
  j.ratio = ratio_for(1024, 2.046e6);
  j.thresh = 8 * 256;
  j.vthresh = 8 * 256;
  j.codes = {gps_code(14, 14), gps_code(15, 15)};
  if (b.params.fft_max < 2048) {
    JobSpec big = j;
    big.size = 1;
    a.program(big);
    a.expect_refused(3, "N of 2,048 above FFT_MAX");
  }
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  const auto recs = a.finish_job(a.wait_end(1000000), "N = 1,024 search");
  a.expect_found(recs, a.truth(sig, 0), "N = 1,024 search");
  e.finish();
}

// =============================================================================
// Registration
// =============================================================================
struct Register {
  Register() {
    auto& t = extra_tests();
    t["acq_rate"] = {t_acq_rate, 4000000};
    t["acq_gps"] = {t_acq_gps, 4000000};
    t["acq_codes"] = {t_acq_codes, 3000000};
    t["acq_half"] = {t_acq_half, 2000000};
    t["acq_handover"] = {t_acq_handover, 6000000};
    t["acq_s5"] = {t_acq_s5, 4000000};
    t["acq_s5_live"] = {t_acq_s5_live, 45000000};
    t["acq_track"] = {t_acq_track, 6000000};
    t["acq_dma"] = {t_acq_dma, 5000000};
    t["acq_errors"] = {t_acq_errors, 6000000};
    t["acq_resets"] = {t_acq_resets, 5000000};
    t["acq_regs"] = {t_acq_regs, 4000000};
    t["acq_small"] = {t_acq_small, 2000000};
  }
} register_acq_tests;

}  // namespace
}  // namespace dgn
