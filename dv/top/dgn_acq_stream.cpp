// =============================================================================
// dgn_acq_stream.cpp : streamed acquisition and input overrun at the top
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
// Constants
// =============================================================================
constexpr uint64_t kRingBlock   = 1024;     // stream samples per ring block
constexpr int      kLagLimit    = 160;      // usable depth of a ring block
constexpr double   kFsStream    = 4.3e6;    // 4,300 samples per 1 ms block of 4,096 points
constexpr uint32_t kRatioDense  = 0xf0000000u;  // 0.9375 points per sample

bool is_search(const dgn_acq::Record& r) { return (r[0] & 0xff) == dgn_acq::kRecSearch; }
bool is_verify(const dgn_acq::Record& r) { return (r[0] & 0xff) == dgn_acq::kRecVerify; }
bool is_error(const dgn_acq::Record& r) { return (r[0] & 0xff) == dgn_acq::kRecError; }
int  code_of(const dgn_acq::Record& r) { return int((r[0] >> 8) & 0xff); }
bool flag_of(const dgn_acq::Record& r) { return (r[0] >> 24) & 1; }

// =============================================================================
// Streamed job against the model
// =============================================================================
// The RTL picks every streamed dwell's start when the dwell is armed. Each
// start is taken from its verification record, checked against the capture
// rules, and given to the model, which must then match every other bit.
std::vector<dgn_acq::Record> expected_streamed(Acq& a, const std::vector<dgn_acq::Record>& got,
                                               const std::string& what) {
  Bench& b = a.bench();
  const int stream = int(a.spec_.stream);
  const uint64_t s0 = a.search_start();
  a.s0_ = s0;
  uint64_t missing = 0;
  auto ring = [&](uint64_t sidx) {
    if (a.n0(stream) + sidx + 1 > b.model.index()) ++missing;
    return a.stream_sample(stream, sidx);
  };

  std::vector<uint64_t> dwell_sidx;
  for (const auto& r : got) {
    if (is_verify(r)) dwell_sidx.push_back(r[1] & dgn_acq::kSidxMask);
  }
  auto exp = a.model_.run(a.job_, ring, b.model.codemem(), s0, 0, dwell_sidx);

  // Dwell starts
  const uint64_t w_now = a.wblock(stream);
  uint64_t earliest = s0 + a.model_.search_samples;
  for (size_t d = 0; d < dwell_sidx.size(); ++d) {
    const uint64_t v = dwell_sidx[d];
    std::printf("%s: dwell %zu captured from sample %llu (block %llu), earliest %llu\n", what.c_str(), d,
                (unsigned long long)v, (unsigned long long)(v / kRingBlock), (unsigned long long)earliest);
    expect(v % kRingBlock == 0, what + ": dwell " + std::to_string(d) + " starts inside a ring block");
    expect(v >= earliest, what + ": dwell " + std::to_string(d) + " starts at " + std::to_string(v) +
                              ", before the end of the capture ahead of it at " + std::to_string(earliest));
    expect(v / kRingBlock < w_now, what + ": dwell " + std::to_string(d) + " starts at or past the write block");
    earliest = v + a.model_.verify_samples;
  }
  expect(missing == 0, what + ": the model needed " + std::to_string(missing) + " stream samples never fed");
  return exp;
}

// End status, interrupt and JOB of a whole job, then every record bit for bit
std::vector<dgn_acq::Record> finish_streamed(Acq& a, uint32_t st, const std::string& what) {
  Bench& b = a.bench();
  expect((st & kStDone) && !(st & (kStBusy | kStRefused | kStOverrun | kStAborted | kStStopped)),
         what + ": ACQ_STATUS " + hex(st) + " after the job, expected DONE alone");
  expect(((st >> 16) & 0xff) == (a.jobs_ & 0xff), what + ": ACQ_STATUS.JOB " + std::to_string((st >> 16) & 0xff));
  expect(b.rd(kRegIrqStatus) & (1u << kIrqAcq), what + ": IRQ_ACQ not raised at the end of the job");
  expect(b.rd(kAcq + kAcqCycles) > 0, what + ": ACQ_CYCLES zero after a whole job");
  const auto got = a.got();
  a.compare(expected_streamed(a, got, what), got, false);
  b.wr(kAcq + kAcqStatus, kStEnds);
  b.wr(kRegIrqStatus, 1u << kIrqAcq);
  a.clear_got();
  return got;
}

// Verified candidate with its Doppler estimate within half a half-bin
void expect_dwell(Acq& a, const std::vector<dgn_acq::Record>& recs, int code, double doppler_hz,
                  const std::string& what) {
  int seen = 0;
  for (const auto& r : recs) {
    if (!is_verify(r) || code_of(r) != code) continue;
    ++seen;
    const double est = double(int16_t(r[3] & 0xffff)) / 256.0;
    const double h_true = a.true_hbin(doppler_hz);
    std::printf("%s: code %d %s, estimate %.3f half-bins, true %.3f\n", what.c_str(), code,
                flag_of(r) ? "verified" : "not verified", est, h_true);
    expect(flag_of(r), what + ": code " + std::to_string(code) + " not verified");
    expect(std::fabs(est - h_true) < 0.5, what + ": Doppler estimate of code " + std::to_string(code) +
                                              " off by half a half-bin or more");
  }
  expect(seen == 1, what + ": " + std::to_string(seen) + " verification records of code " + std::to_string(code));
}

// =============================================================================
// Tests
// =============================================================================

// Duration of a streamed search at the ports, from the first instant of s0
// or the GO write, whichever is later, to the write response of the last
// search record. The capture of its
// codes Q K blocks runs at the feed rate, and the search may end later by the
// wait for the ring block that holds the last search point, and then by one
// block duration, which holds the last block's passes (at most half a block
// by the keep-up rule), the peak scan of the last group and the record write.
void expect_search_duration(Acq& a, const std::vector<dgn_acq::Record>& recs, unsigned feed_period,
                            const std::string& what) {
  const dgn_acq::Job& job = a.job_;
  const int fft_max = a.bench().params.fft_max;
  const uint64_t s0 = a.s0_;
  const uint64_t blocks = uint64_t(job.codes()) * job.groups_per_code(fft_max) * job.k();
  const double block_clocks = double(job.points()) * 4294967296.0 / double(job.ratio) * feed_period;
  const uint64_t last = s0 + a.model_.search_samples - 1;
  const uint64_t block_end = last / kRingBlock * kRingBlock + kRingBlock - 1;
  const uint64_t e_first = std::max(a.instant_edge(a.first_instant(s0)), a.go_edge_);
  const uint64_t e_last = a.instant_edge(a.last_instant(last));
  const uint64_t e_block = a.instant_edge(a.last_instant(block_end));
  uint64_t e_search = 0;
  const auto& b_edges = a.record_b();
  expect(b_edges.size() == recs.size(), what + ": " + std::to_string(b_edges.size()) + " write responses for " +
                                            std::to_string(recs.size()) + " records");
  for (size_t r = 0; r < recs.size() && r < b_edges.size(); ++r) {
    if (is_search(recs[r])) e_search = b_edges[r];
  }
  expect(a.instant_edge(a.first_instant(s0)) > 0 && e_block >= e_last && e_search > e_last,
         what + ": first or last search instant, or the last search record, not seen at the ports");
  const double duration = double(e_search - e_first);
  const double nominal = double(blocks) * block_clocks;
  const double limit = nominal + double(e_block - e_last) + block_clocks;
  std::printf("%s: G %d, %llu blocks of %.0f clocks, search %.0f clocks from its first instant to the last search "
              "record's write response, nominal %.0f, limit %.0f (%.3f block durations)\n",
              what.c_str(), job.group(fft_max), (unsigned long long)blocks, block_clocks, duration, nominal, limit,
              duration / block_clocks);
  expect(duration <= limit, what + ": streamed search of " + std::to_string(blocks) + " blocks took " +
                                std::to_string(duration / block_clocks) + " block durations");
}

// Streamed search in groups of bins, with streamed dwells. K N and VK N are
// both 69,632 points. Seven bins at N = 4,096 make two groups per code (six
// bins and one). Two GPS signals at 45 dB-Hz, the first in the first group
// of code 0 and the second in the second group of code 1, give two
// candidates whose dwells follow each other. A half-block search of three
// bins follows, whose block allows groups of two, with its signal in the
// second group, and the same job with a dwell, which would fall behind its
// capture, is refused. Playback runs at the live rate of one instant every
// four clocks.
void t_acq_stream(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  a.fs_ = kFsStream;
  acq_bringup(e, a);
  SignalSource src(b.params, 461, 2.0);
  src.set_sample_rate(kFsStream);
  const int prns[2] = {5, 17};
  const double dopplers[2] = {150.0, 1400.0};
  std::vector<SignalSpec> sigs;
  for (int k = 0; k < 2; ++k) {
    sigs.push_back(gps_signal(prns[k], kFsStream, dopplers[k], 45.0, 400.0 + 1700.0 * k));
    src.add(sigs.back());
  }
  b.source = &src;
  a.stream(0);
  e.feed(3000);

  JobSpec j;
  j.size = 2;
  j.k = 17;
  j.verify = true;
  j.vk = 17;
  j.bins = 7;
  j.bin0 = -3;
  j.ratio = ratio_for(4096, kFsStream);
  j.thresh = 16 * 256;
  j.vthresh = 16 * 256;
  j.codes = {gps_code(prns[0], 80), gps_code(prns[1], 81)};
  b.wr(kAcq + kAcqCmd, kCmdFlush);
  a.program(j);
  const int fft_max = b.params.fft_max;
  expect(a.job_.stream_search() && a.job_.stream_verify(), "the job streams neither its search nor its dwells");
  expect(a.job_.group(fft_max) == 6 && a.job_.groups_per_code(fft_max) == 2,
         "the streamed job does not make two groups of up to six bins per code");
  const uint32_t go = a.go();
  expect((go & kStBusy) && !(go & kStRefused), "GO of the streamed job not accepted: ACQ_STATUS " + hex(go));

  const uint32_t st = a.wait_end(2400000, Acq::Feed::kPlaybackEvery4, 20000);
  const uint32_t cycles = b.rd(kAcq + kAcqCycles);
  const auto recs = finish_streamed(a, st, "streamed job");
  for (int k = 0; k < 2; ++k) a.expect_found(recs, a.truth(sigs[k], k), "streamed job");
  for (const auto& r : recs) {
    if (is_search(r) && code_of(r) == 1) {
      expect(int16_t(r[2] >> 48) == 3, "code 1 not found in bin 6, the second group of its code");
    }
  }
  for (int k = 0; k < 2; ++k) expect_dwell(a, recs, k, dopplers[k], "streamed job");
  expect_search_duration(a, recs, 4, "streamed job");
  a.timing(a.s0_, cycles, recs.size(), "streamed job");

  // Half-block search of three bins in groups of two
  JobSpec h = j;
  h.half = true;
  h.verify = false;
  h.bins = 3;
  h.bin0 = -2;
  h.codes = {gps_code(prns[0], 80)};
  a.program(h);
  expect(a.job_.group(fft_max) == 2 && a.job_.groups_per_code(fft_max) == 2,
         "the half-block streamed job does not make groups of two bins");
  const uint32_t go_half = a.go();
  expect((go_half & kStBusy) && !(go_half & kStRefused),
         "GO of the half-block streamed job not accepted: ACQ_STATUS " + hex(go_half));
  const uint32_t st_half = a.wait_end(900000, Acq::Feed::kPlaybackEvery4, 20000);
  const uint32_t cycles_half = b.rd(kAcq + kAcqCycles);
  const auto recs_half = finish_streamed(a, st_half, "half-block streamed job");
  a.expect_found(recs_half, a.truth(sigs[0], 0), "half-block streamed job");
  expect(recs_half.size() == 1 && int16_t(recs_half[0][2] >> 48) == 0,
         "half-block streamed job: code 0 not found in bin 2, the second group");
  expect_search_duration(a, recs_half, 4, "half-block streamed job");
  a.timing(a.s0_, cycles_half, recs_half.size(), "half-block streamed job");

  // A half-block dwell this short would fall behind its capture
  JobSpec slow = h;
  slow.verify = true;
  a.program(slow);
  expect(a.job_.check(fft_max) == 8, "the model accepts a half-block streamed dwell that cannot keep up");
  a.expect_refused(8, "half-block streamed dwell that cannot keep up");
  e.finish();
}

// Input overrun of a streamed search. A job of four codes fills a ring of four
// records, which the host then leaves full. The next job streams eight codes
// of 17 blocks of 4,096 points each. Its first record cannot be written, the
// search stalls, the snapshot fills and the input stops reading, while
// playback without backpressure goes on at one instant per clock. The writer
// then laps the reader. The host drains the ring only once W is past every point
// at which a reader held back after up to four codes would have been
// overrun.
void t_acq_overrun(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a, false, 2);
  SignalSource src(b.params, 451, 2.0);
  src.set_sample_rate(kFs8);
  src.add(gps_signal(8, kFs8, 500.0, 45.0, 900.0));
  b.source = &src;
  a.stream(0);
  e.feed(6000);

  // Ring left full
  JobSpec fill;
  fill.size = 0;
  fill.k = 1;
  fill.bins = 1;
  fill.ratio = ratio_for(1024, kFs8);
  for (int prn : {3, 8, 12, 17}) fill.codes.push_back(gps_code(prn, prn));
  a.program(fill);
  expect(a.go() & kStBusy, "GO of the job that fills the ring not accepted");
  b.pb_mode = Bench::PbMode::kEvery;
  b.pb_every = 4;
  b.pb_limit = ~uint64_t(0);
  uint32_t st = 0;
  const uint64_t fill_end = b.cycle + 300000;
  do {
    b.run(2000);
    st = a.status();
    expect(b.cycle < fill_end, "job that fills the ring still BUSY after 300,000 cycles");
  } while (st & kStBusy);
  a.append(a.drain(false));
  expect(a.got().size() == 4, std::to_string(a.got().size()) + " records in the ring of four, expected four");
  a.finish_job(st, "job that fills the ring");

  // Streamed job held back by the full ring
  JobSpec j;
  j.size = 2;
  j.k = 17;
  j.bins = 1;
  j.ratio = kRatioDense;
  for (int prn : {8, 1, 2, 3, 4, 6, 7, 9}) j.codes.push_back(gps_code(prn, 40 + prn));
  a.program(j);
  expect(a.job_.stream_search(), "the overrun job does not stream its search");
  const uint32_t st0 = a.go();
  expect((st0 & kStBusy) && !(st0 & kStRefused), "GO of the streamed job not accepted: ACQ_STATUS " + hex(st0));
  const uint64_t w_go = a.w_before_;
  const double blocks_per_code = double(j.k) * j.points() / (double(kRatioDense) / 4294967296.0) / kRingBlock;
  const double snap_blocks = 65536.0 / (double(kRatioDense) / 4294967296.0) / kRingBlock;
  const uint64_t hold_until = w_go + uint64_t(4 * blocks_per_code + snap_blocks) + kLagLimit + 8;

  // The four records of the first job, already checked, leave the ring first
  bool held = true;
  auto release = [&]() {
    if (!held) return;
    held = false;
    const auto old = a.drain(true, 4);
    expect(old.size() == 4, std::to_string(old.size()) + " records of the first job left in the ring, expected four");
  };
  // Playback goes on at one instant per clock, which laps the held reader
  // four times sooner than the live rate and checks the same records
  b.pb_mode = Bench::PbMode::kFull;
  const uint64_t watchdog = b.cycle + 3000000;
  for (;;) {
    b.run(10000);
    st = a.status();
    if (!(st & kStBusy)) break;
    if (a.wblock(0) > hold_until) {
      release();
      a.append(a.drain());
    }
    expect(b.cycle < watchdog, "streamed job still BUSY after 3,000,000 cycles");
  }
  b.pb_mode = Bench::PbMode::kOff;
  b.run(3000);
  release();
  a.append(a.drain());
  const uint64_t w_end = a.wblock(0);
  std::printf("overrun job: GO at W %llu, ring held until W %llu, ended at W %llu, ACQ_STATUS %s\n",
              (unsigned long long)w_go, (unsigned long long)hold_until, (unsigned long long)w_end, hex(st).c_str());

  if (!(st & kStOverrun)) {
    a.finish_job(st, "streamed job held back by a full ring");
    fail("no input overrun: the streamed job held back by a full acquisition ring until W " +
         std::to_string(hold_until) + " ended without OVERRUN");
  }

  // Status, interrupt and the error record
  expect(!(st & (kStBusy | kStDone | kStAborted | kStStopped | kStRefused)),
         "input overrun: ACQ_STATUS " + hex(st) + ", expected OVERRUN alone");
  expect(((st >> 16) & 0xff) == (a.jobs_ & 0xff), "input overrun: ACQ_STATUS.JOB " + std::to_string((st >> 16) & 0xff));
  expect(b.rd(kRegIrqStatus) & (1u << kIrqAcq), "IRQ_ACQ not raised by the overrun");
  expect(b.rd(kAcq + kAcqCycles) > 0, "ACQ_CYCLES zero for an overrun after the first streamed block");
  const auto got = a.got();
  std::vector<dgn_acq::Record> errors;
  size_t searches = 0;
  for (const auto& r : got) {
    if (is_error(r)) errors.push_back(r);
    if (is_search(r)) ++searches;
  }
  expect(errors.size() == 1, std::to_string(errors.size()) + " error records after the overrun, expected one");
  const uint64_t block = errors[0][1], wb = errors[0][2];
  std::printf("input overrun at block %llu with W %llu, %zu search records before it\n", (unsigned long long)block,
              (unsigned long long)wb, searches);
  // The lag check runs while the reader waits, so it fails at the first W
  // past the usable depth of the waiting block
  expect(wb == block + kLagLimit + 1, "the error record names W " + std::to_string(wb) + " for block " +
                                          std::to_string(block) + ", expected the first W past the usable depth");
  expect(block >= w_go && wb <= w_end, "block or W of the error record outside the job's reads");
  expect(wb <= hold_until + 2, "overrun reported at W " + std::to_string(wb) + ", after the ring was drained");
  expect(searches < j.codes.size(), "every search record written although the job was overrun");
  expect(is_error(got.back()), "a record of the job after its error record");

  // Records before the error against the model of the codes written. The
  // start in the records is checked after the comparison, so a wrong start
  // is reported together with the model's verdict on the records.
  std::vector<dgn_acq::Record> exp;
  uint64_t s0 = 1024 * a.w_before_;
  if (searches > 0) {
    for (const auto& r : got) {
      if (is_search(r)) {
        s0 = r[1] & dgn_acq::kSidxMask;
        break;
      }
    }
    a.job_.reg_write(kAcqCodes, uint32_t(searches));
    exp = a.expected(s0);
  }
  std::printf("overrun job: search records start at sample %llu (block %llu), W at GO %llu to %llu\n",
              (unsigned long long)s0, (unsigned long long)(s0 / 1024), (unsigned long long)a.w_before_,
              (unsigned long long)a.w_after_);
  const auto exp_err = dgn_acq::error_record(4, a.jobs_ & 0xff, block, wb);
  a.compare(exp, got, true, {exp_err});
  expect(s0 % 1024 == 0 && s0 / 1024 >= a.w_before_ && s0 / 1024 <= a.w_after_ + 1,
         "search block 0 of the job after a whole job starts at " + std::to_string(s0) +
             ", not the write block at GO (" + std::to_string(a.w_before_) + " to " + std::to_string(a.w_after_) + ")");
  b.run(50000);
  expect(a.drain().empty(), "records written after the overrun");
  a.clear_got();
  b.wr(kAcq + kAcqStatus, kStEnds);
  b.wr(kRegIrqStatus, 1u << kIrqAcq);

  // The next job runs whole
  JobSpec next;
  next.size = 0;
  next.k = 1;
  next.bins = 1;
  next.ratio = ratio_for(1024, kFs8);
  next.codes = {gps_code(3, 3)};
  a.program(next);
  expect(a.go() & kStBusy, "GO after the overrun not accepted");
  a.finish_job(a.wait_end(200000), "job after the overrun");
  e.finish();
}

// Streamed dwell of a search in one block: one code with K = 1 and VK = 65
// at N = 1,024, whose VK N of 66,560 points exceeds the snapshot, so the
// dwell takes its three bins in one group of 65 blocks streamed through it.
// The dwell's start is checked against the capture rules and every record
// against the model, as in the streamed job of top_acq_stream, at the live
// rate of one instant every four clocks.
void t_acq_dwell_streamed(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  const double fs = 1.1e6;
  a.fs_ = fs;
  acq_bringup(e, a);
  SignalSource src(b.params, 471, 2.0);
  src.set_sample_rate(fs);
  const double doppler = 700.0;
  const SignalSpec sig = gps_signal(11, fs, doppler, 48.0, 300.0);
  src.add(sig);
  b.source = &src;
  a.stream(0);
  e.feed(3000);

  JobSpec j;
  j.size = 0;
  j.k = 1;
  j.verify = true;
  j.vk = 65;
  j.bins = 5;
  j.bin0 = -2;
  j.ratio = ratio_for(1024, fs);
  j.thresh = 16 * 256;
  j.vthresh = 16 * 256;
  j.codes = {gps_code(11, 90)};
  b.wr(kAcq + kAcqCmd, kCmdFlush);
  a.program(j);
  expect(!a.job_.stream_search() && a.job_.stream_verify(), "the job does not stream its dwell alone");
  const uint32_t go = a.go();
  expect((go & kStBusy) && !(go & kStRefused), "GO of the streamed dwell not accepted: ACQ_STATUS " + hex(go));
  const uint32_t st = a.wait_end(2000000, Acq::Feed::kPlaybackEvery4, 20000);
  const auto recs = finish_streamed(a, st, "streamed dwell");
  a.expect_found(recs, a.truth(sig, 0), "streamed dwell");
  expect_dwell(a, recs, 0, doppler, "streamed dwell");
  e.finish();
}

// =============================================================================
// Registration
// =============================================================================
struct Register {
  Register() {
    auto& t = extra_tests();
    t["acq_stream"] = {t_acq_stream, 4000000};
    t["acq_overrun"] = {t_acq_overrun, 4000000};
    t["acq_dwell_streamed"] = {t_acq_dwell_streamed, 3000000};
  }
} register_stream_tests;

}  // namespace
}  // namespace dgn
