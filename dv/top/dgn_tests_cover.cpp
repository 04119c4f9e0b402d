// =============================================================================
// dgn_tests_cover.cpp : top-level tests aimed at the cover points
// =============================================================================
#include <cmath>
#include <cstdio>

#include "dgn_acq_harness.h"
#include "dgn_lockloop.h"
#include "dgn_testlib.h"

namespace dgn {
namespace {

constexpr int kOpUndefined = 9;

// Command kinds other than the one that moves the channel on, in an order
// that leaves its state alone
void side_commands(Env& e, const ChanSetup& c, bool with_nco) {
  expect(e.command(kCmdNop, c.ch) == kRespOkay, "NOP write refused at the port");
  expect(e.command(kOpUndefined, c.ch) == kRespOkay, "undefined opcode write refused at the port");
  expect(e.command(kCmdReadback, c.ch) == kRespOkay, "READBACK write refused at the port");
  if (with_nco) e.nco_write(c.ch, c.carr_rate, c.code_rate, 0);
}

void check_status(Env& e, int ch, uint32_t bits) {
  Bench& b = e.b();
  const uint32_t got = b.rd(kRegChStatus0 + 4 * ch);
  expect(got == b.model.ch_status(ch), "CH_STATUS of channel " + std::to_string(ch) + " reads " + hex(got) +
                                           ", the model gives " + hex(b.model.ch_status(ch)));
  expect((got & 3) == bits, "CH_STATUS of channel " + std::to_string(ch) + " reads " + hex(got));
}

// Every command kind for a channel that is idle, configured, active, in
// flight and stopping, with the records and status checked against the model
void t_cmd_states(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 141, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = gps_sat(5, 0, 11, 600.0, 120.0, 46.0);
  src.add(s.sig);
  ChanSetup& c = s.setup;
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();

  // Idle: all but CONFIGURE are refused
  check_status(e, c.ch, 0);
  side_commands(e, c, true);
  e.stop(c.ch);
  e.start(c);
  e.quiesce();
  check_status(e, c.ch, 0);
  e.configure(c);
  e.quiesce();
  check_status(e, c.ch, 2);

  // Configured: CONFIGURE again is accepted, the others refused
  side_commands(e, c, true);
  e.stop(c.ch);
  e.configure(c);
  e.quiesce();
  align(c, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024);
  e.start(c);
  e.quiesce();
  check_status(e, c.ch, 3);

  // Active with no block waiting
  side_commands(e, c, true);
  e.configure(c);
  e.start(c);
  e.quiesce();
  check_status(e, c.ch, 3);

  // In flight: each command written just after a block of the stream completes
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = b.pb_taken + 40 * 1024;
  auto after_block = [&] {
    const uint64_t block = b.model.stream_wblock(0);
    b.run_until([&] { return b.model.stream_wblock(0) != block; }, 200000, "a completed block");
    b.run(20);
  };
  after_block();
  expect(e.command(kCmdNop, c.ch) == kRespOkay, "NOP write refused at the port");
  after_block();
  expect(e.command(kOpUndefined, c.ch) == kRespOkay, "undefined opcode write refused at the port");
  after_block();
  expect(e.command(kCmdReadback, c.ch) == kRespOkay, "READBACK write refused at the port");
  after_block();
  e.nco_write(c.ch, c.carr_rate, c.code_rate, 0);
  after_block();
  e.configure(c);
  after_block();
  e.start(c);
  after_block();
  e.stop(c.ch);

  // Stopping: the STOP may still wait in the queue behind a block
  side_commands(e, c, true);
  e.stop(c.ch);
  e.configure(c);
  align(c, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024);
  e.start(c);
  e.feed(b.pb_limit - b.pb_taken);
  e.quiesce();
  e.stop(c.ch);
  e.start(c);
  e.quiesce();
  e.finish();
  expect(e.error_seen >= 20, "only " + std::to_string(e.error_seen) + " error records for the refused commands");
}

// =============================================================================
// BOC codes on a decimated stream
// =============================================================================
// Replica code phase of a channel less the signal's own, in chips. A
// decimated sample sums its instants, so the signal is taken at their middle.
double code_error(Env& e, const SignalSource& src, int sig, int ch, unsigned length) {
  Bench& b = e.b();
  const auto rb = e.readback(ch);
  const int s = int(b.model.channel_stream(ch));
  const unsigned decim = b.model.stream_decim(s);
  const uint64_t block = rb[8] | (uint64_t(rb[9]) << 32);
  const double n = double(b.model.stream_start(s) + (block * 1024 << decim)) + ((1u << decim) - 1) / 2.0;
  const double chip = double(rb[5] & 0x3fff) + double(rb[3]) / 4294967296.0;
  double error = std::fmod(chip - src.code_chips(sig, n), double(length));
  if (error > length / 2.0) error -= length;
  if (error < -(length / 2.0)) error += length;
  return error;
}

// BOC sine and cosine channels, single and pair, with LFSR and memory codes,
// on a stream decimated by four and tracked with the third-order PLL and the
// second-order DLL
void t_boc_codes(Env& e) {
  Bench& b = e.b();
  bringup(e);
  constexpr unsigned kDecim = 4;
  const double fs = kFs, fs_in = kFs * kDecim;
  SignalSource src(b.params, 151, 2.0);
  src.set_sample_rate(fs_in);
  b.source = &src;

  struct Kind {
    bool pair, cosine, memory[2];
  };
  const Kind kinds[6] = {{false, false, {false, false}}, {false, false, {true, false}}, {true, false, {false, true}},
                         {false, true, {false, false}},  {false, true, {true, false}},  {true, true, {false, true}}};
  std::vector<Sat> sats;
  for (int k = 0; k < 6; ++k) {
    const Kind& kind = kinds[k];
    const int prn = 11 + 2 * k;
    Sat s = gps_sat(k, 0, prn, -1500.0 + 600.0 * k, 100.0 + 150.0 * k, 47.0, 0.0, fs);
    SignalSpec& g = s.sig;
    ChanSetup& c = s.setup;
    g.chips_per_sample /= kDecim;
    g.doppler /= kDecim;
    g.boc_k = 2;
    g.boc_cos = kind.cosine;
    g.pair = kind.pair;
    c.pair = kind.pair;
    c.boc = true;
    c.boc_cos = kind.cosine;
    c.boc_ratio = 2;
    c.d1 = 128;
    c.d2 = 256;
    if (kind.pair) {
      g.primary[1] = gps_ca_code(prn + 1);
      c.lfsr[1] = gps_ca_program(prn + 1);
    }
    for (int m = 0; m < (kind.pair ? 2 : 1); ++m) {
      if (!kind.memory[m]) continue;
      g.primary[m] = random_code(1023, 700 + 2 * k + m);
      c.memory[m] = true;
      c.mem_base[m] = 4000 + 64 * k + 32 * m;
      e.load_bits(c.mem_base[m], g.primary[m]);
    }
    c.loop_lock = gps_loop(4092, true, 3, 5, 0, 20);
    c.loop_lock[3] |= 3u;                  // PLL3, DLL2
    if (kind.pair) c.loop_lock[3] |= 4u;   // PILOT
    src.add(g);
    sats.push_back(s);
  }

  e.ticks(65536, 524288);
  e.stream_enable(0, false, 2, 2);
  e.feed(2048 * kDecim);
  e.quiesce();
  const uint64_t start = b.model.stream_start(0) + b.model.stream_wblock(0) * 1024 * kDecim;
  for (int k = 0; k < 6; ++k) {
    align(sats[k].setup, src, k, start, 0.05);
    start_sat(e, sats[k]);
  }
  e.feed(uint64_t(0.040 * fs_in));
  e.quiesce();

  // Every channel past its FLL stage, so the third-order PLL ran
  const SpecLoop* loop = dynamic_cast<const SpecLoop*>(b.model.loop());
  expect(loop != nullptr, "the model has no loop processor");
  for (int k = 0; k < 6; ++k) {
    expect(loop->stage(k) >= 1, "channel " + std::to_string(k) + " still in stage 0 after 40 ms");
    e.check_readback(k);
    const double error = code_error(e, src, k, k, 1023);
    std::printf("channel %d: stage %u, code error %.3f chip\n", k, loop->stage(k), error);
    expect(std::fabs(error) < 0.1, "channel " + std::to_string(k) + " code phase " + std::to_string(error) +
                                       " chip from its signal");
  }
  e.finish();

  std::vector<unsigned> records(6, 0);
  for (const Record& r : ring_records(e, 0)) {
    if (r.type() == kRecMeas && r.channel() < 6) ++records[r.channel()];
  }
  for (int k = 0; k < 6; ++k) {
    expect(records[k] >= 2, "channel " + std::to_string(k) + " wrote " + std::to_string(records[k]) +
                                " measurement records for two ticks");
  }
}

// =============================================================================
// Symbol ring full and halted
// =============================================================================
void symbol_ring_state(Env& e, uint32_t pi, uint32_t status, uint32_t drops, const std::string& what) {
  Bench& b = e.b();
  const uint32_t got_pi = b.rd(r_reg(1, kRPi));
  const uint32_t got_status = b.rd(r_reg(1, kRStatus));
  const uint32_t got_drops = b.rd(r_reg(1, kRDrops));
  std::printf("%s: PI %u, R_STATUS %s, R_DROPS %u\n", what.c_str(), got_pi, hex(got_status).c_str(), got_drops);
  expect(got_pi == pi, what + ": symbol ring PI " + std::to_string(got_pi) + ", expected " + std::to_string(pi));
  expect((got_status & 0xf) == status,
         what + ": symbol ring R_STATUS " + hex(got_status) + ", expected " + hex(status));
  expect(got_drops == drops,
         what + ": symbol ring R_DROPS " + std::to_string(got_drops) + ", expected " + std::to_string(drops));
}

// A symbol ring of four entries fills and drops, then a DECERR on its PI
// write-back halts it, and enabling it again restarts it at zero
void t_sym_ring(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(r_reg(1, kRCtrl), 0);
  b.wr(r_reg(1, kRSize), 2);
  b.wr(r_reg(1, kRCi), 0);
  b.wr(r_reg(1, kRCtrl), 3);
  e.ring_log2[1] = 2;
  e.ci[1] = 0;
  SignalSource src(b.params, 161, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = gps_sat(3, 0, 9, 800.0, 300.0, 46.0);
  s.setup.loop_lock = gps_loop(4092, true, 30, 20, 0, 1);   // one symbol per dump
  src.add(s.sig);
  const int ch = s.setup.ch;
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  align(s.setup, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024);
  start_sat(e, s);

  // Full: the first four symbols are kept and the rest counted as drops
  e.feed(10 * 4092);
  e.quiesce();
  auto& expected = b.model.symbols[ch];
  const uint32_t produced = uint32_t(expected.size());
  expect(produced > 6, "only " + std::to_string(produced) + " symbols in 10 ms");
  symbol_ring_state(e, 4, 0x2, produced - 4, "ring full");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqRingDrop), "IRQ_RING_DROP not set by the drops");
  e.drain();
  expect(e.symbol_seen == 4, std::to_string(e.symbol_seen) + " symbol records read from a ring of four");
  expect(expected.size() == produced - 4, "records of the full ring not taken from the model's");
  expected.clear();

  // Write-back error: the record is written and PI advances once, then the ring halts
  b.wr(kRegIrqStatus, 1u << kIrqRingError);
  b.axi.error_at[e.ring_wb[1]] = kRespDecerr;
  e.feed(4 * 4092);
  e.quiesce();
  const uint32_t later = uint32_t(expected.size());
  expect(later >= 3, "only " + std::to_string(later) + " symbols in 4 ms");
  symbol_ring_state(e, 5, 0x1 | (kRespDecerr << 2), produced - 4 + later - 1, "write-back DECERR");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqRingError), "IRQ_RING_ERROR not set by the write-back DECERR");
  e.drain();
  expect(e.symbol_seen == 5, "the record before the halt was not read");
  expected.clear();

  // Enabled again: PI restarts at zero, the last error stays
  b.axi.error_at.clear();
  b.wr(r_reg(1, kRCtrl), 0);
  b.wr(r_reg(1, kRCi), 0);
  b.wr(r_reg(1, kRCtrl), 3);
  e.ci[1] = 0;
  symbol_ring_state(e, 0, kRespDecerr << 2, produced - 4 + later - 1, "enabled again");
  e.feed(3 * 4092);
  e.finish();
  expect(e.symbol_seen >= 7, "no symbol records after the ring was enabled again");
}

// =============================================================================
// Acquisition ring
// =============================================================================
// A DECERR on the second search record halts the acquisition ring. The job
// runs on and its later records are dropped, and after the ring is enabled
// again the same job writes every record.
void t_acq_ring_error(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  acq_bringup(e, a);
  SignalSource src(b.params, 171, 2.0);
  src.set_sample_rate(kFs8);
  src.add(gps_signal(3, kFs8, 1500.0, 48.0, 400.0));
  b.source = &src;
  a.stream(0);
  e.feed(12000);

  JobSpec j;
  j.size = 0;
  j.k = 1;
  j.bins = 3;
  j.bin0 = -1;
  j.ratio = ratio_for(1024, kFs8);
  for (int prn = 1; prn <= 6; ++prn) j.codes.push_back(gps_code(prn, prn));
  a.program(j);
  b.wr(kRegIrqStatus, 1u << kIrqRingError);
  b.axi.error_at[kAcqRingBase + 64] = kRespDecerr;
  expect(a.go() & kStBusy, "GO not accepted");
  uint32_t st = a.wait_end(2000000);
  expect((st & kStDone) && !(st & (kStBusy | kStRefused | kStOverrun | kStAborted | kStStopped)),
         "halted ring: ACQ_STATUS " + hex(st) + " after the job, expected DONE alone");

  // One record before the error. The error response comes back within a few
  // clocks, and every later record is produced a whole code search after the
  // previous one, so each of them meets the halted ring and is dropped.
  const auto exp = a.expected(a.search_start());
  const uint32_t status = b.rd(r_reg(kAcqRing, kRStatus));
  const uint32_t drops = b.rd(r_reg(kAcqRing, kRDrops));
  std::printf("halted ring: PI %u, R_STATUS %s, R_DROPS %u, %zu records in the model\n",
              b.rd(r_reg(kAcqRing, kRPi)), hex(status).c_str(), drops, exp.size());
  expect(b.rd(r_reg(kAcqRing, kRPi)) == 1, "acquisition ring PI moved past the record with DECERR");
  expect((status & 1) && ((status >> 2) & 3) == uint32_t(kRespDecerr),
         "R_STATUS " + hex(status) + " not halted with DECERR");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqRingError), "IRQ_RING_ERROR not set by the DECERR");
  expect(exp.size() == 6 && drops == exp.size() - 2,
         "R_DROPS " + std::to_string(drops) + " for " + std::to_string(exp.size()) + " records");
  expect(a.got().size() == 1, std::to_string(a.got().size()) + " records read from the halted ring");
  a.compare(exp, a.got(), true);
  a.clear_got();
  b.wr(kAcq + kAcqStatus, kStEnds);
  b.wr(kRegIrqStatus, 1u << kIrqAcq);

  // Enabled again, the same job writes every record
  b.axi.error_at.clear();
  a.ring(10);
  expect((b.rd(r_reg(kAcqRing, kRStatus)) & 1) == 0, "R_CTRL.ENABLE did not clear the halt");
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted after the ring was enabled again");
  st = a.wait_end(2000000);
  a.finish_job(st, "ring enabled again");
  e.finish();
}

// 32 passing codes of a verifying job. Playback at one instant every 48
// clocks ends the search before the verification block is captured, so every
// candidate waits in the queue.
void t_acq_cand_full(Env& e) {
  Bench& b = e.b();
  Acq a(e);
  a.fs_ = kFs4;
  acq_bringup(e, a);
  SignalSource src(b.params, 181, 2.0);
  src.set_sample_rate(kFs4);
  src.add(gps_signal(7, kFs4, 500.0, 45.0, 200.0));
  b.source = &src;
  a.stream(0);
  e.feed(6000);

  JobSpec j;
  j.size = 0;
  j.k = 1;
  j.verify = true;
  j.vk = 1;
  j.bins = 1;
  j.ratio = ratio_for(1024, kFs4);
  j.thresh = 0;
  j.vthresh = 16 * 256;
  for (int prn = 1; prn <= 32; ++prn) j.codes.push_back(gps_code(prn, prn));
  a.program(j);
  expect(a.go() & kStBusy, "GO not accepted");
  a.feed_every = 48;
  const uint32_t st = a.wait_end(3000000, Acq::Feed::kPlaybackEvery, 20000);
  const auto recs = a.finish_job(st, "candidate queue");

  unsigned passed = 0, verified = 0, waiting = 0;
  for (const auto& r : recs) {
    if ((r[0] & 0xff) == dgn_acq::kRecSearch && ((r[0] >> 24) & 1)) ++passed;
    if ((r[0] & 0xff) == dgn_acq::kRecVerify) ++verified;
    waiting = std::max(waiting, passed - std::min(passed, verified));
  }
  std::printf("candidate queue: %u codes passed, %u verification records, up to %u waiting at once\n", passed,
              verified, waiting);
  expect(passed == 32 && verified == 32, "threshold 0 did not pass every code into verification");
  expect(waiting == 32, "only " + std::to_string(waiting) + " candidates waited at once");
  e.finish();
}

struct Register {
  Register() {
    extra_tests()["cmd_states"] = {t_cmd_states, 4000000};
    extra_tests()["boc_codes"] = {t_boc_codes, 8000000};
    extra_tests()["sym_ring"] = {t_sym_ring, 3000000};
    extra_tests()["acq_ring_error"] = {t_acq_ring_error, 5000000};
    extra_tests()["acq_cand_full"] = {t_acq_cand_full, 4000000};
  }
} register_cover_tests;

}  // namespace
}  // namespace dgn
