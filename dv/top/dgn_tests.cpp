// =============================================================================
// dgn_tests.cpp : top-level tests of dgn_top against the model
// =============================================================================
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "dgn_lockloop.h"
#include "dgn_testlib.h"
#include "verilated.h"

using namespace dgn;

namespace {

// =============================================================================
// Tests
// =============================================================================

// Register map, responses, code memory window and interrupt line
void t_regs(Env& e) {
  Bench& b = e.b();
  e.reset_all();
  expect(b.rd(kRegCtrl) == 0x2, "CTRL reset value is not BACKPRESSURE = 1");
  uint32_t d = 0xdead;
  expect(b.read(0x00034, d) == kRespDecerr && d == 0, "unmapped read not DECERR with zero data");
  expect(b.write(0x00034, 1) == kRespDecerr, "unmapped write not DECERR");
  expect(b.read(0x7FFFC, d) == kRespDecerr, "unmapped read at 0x7FFFC not DECERR");
  expect(b.write(kRegId, 0) == kRespOkay && b.rd(kRegId) == 0x44474E31, "write to ID not ignored with OKAY");

  // Byte strobes on a read-write register
  b.wr(kRegTickPeriod, 0);
  expect(b.write(kRegTickPeriod, 0x11223344, 0x3) == kRespOkay, "strobed write refused");
  expect(b.rd(kRegTickPeriod) == 0x00003344, "byte strobes not honoured on TICK_PERIOD");
  expect(b.write(kRegTickPeriod, 0xAABBCCDD, 0x8) == kRespOkay, "strobed write refused");
  expect(b.rd(kRegTickPeriod) == 0xAA003344, "byte strobes not honoured on TICK_PERIOD (lane 3)");
  b.wr(kRegTickPeriod, 0);

  // Code memory halves and strobe rule
  e.codemem_write(5, 0x0123456789ABCDEFull);
  e.codemem_write(16383, 0xFEDCBA9876543210ull);
  expect(e.codemem_read(5) == 0x0123456789ABCDEFull, "code memory word 5 read back wrong");
  expect(e.codemem_read(16383) == 0xFEDCBA9876543210ull, "code memory word 16383 read back wrong");
  expect(b.write(kRegCodemem + 8 * 5 + 4, 0x11111111, 0x7) == kRespSlverr, "partial code memory write not SLVERR");
  expect(e.codemem_read(5) == 0x0123456789ABCDEFull, "partial code memory write was not ignored");

  // Source change refused while a stream is enabled
  b.wr(kRegIrqEnable, 1u << kIrqSrcRefused);
  expect(!b.top->o_irq, "o_irq high with nothing pending");
  b.wr(s_reg(0, kSCtrl), 1);
  expect(b.write(kRegCtrl, 0x3) == kRespOkay, "CTRL write answered an error");
  expect((b.rd(kRegCtrl) & 1) == 0, "CTRL.SOURCE changed with a stream enabled");
  expect(b.rd(kRegStatus) & 1, "STATUS.SRC_REFUSED not set");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqSrcRefused), "IRQ_SRC_REFUSED not set");
  expect(b.top->o_irq, "o_irq low with an enabled interrupt pending");
  b.wr(kRegIrqStatus, 1u << kIrqSrcRefused);
  b.run(4);
  expect(!b.top->o_irq, "o_irq still high after W1C");
  expect(b.rd(kRegCtrl) & 2, "rest of the refused CTRL write did not take effect");
  b.wr(s_reg(0, kSCtrl), 0);
  b.wr(kRegStatus, 0x1);
  expect((b.rd(kRegStatus) & 1) == 0, "STATUS.SRC_REFUSED not cleared by W1C");

  // Refused commands make error records
  e.setup_rings();
  expect(e.command(kCmdStart, 0) == kRespOkay, "START write");
  expect(e.command(kCmdStop, 1) == kRespOkay, "STOP write");
  expect(e.command(kCmdNcoWrite, 2) == kRespOkay, "NCO_WRITE write");
  if (b.params.channels < 128) expect(e.command(kCmdStop, b.params.channels) == kRespOkay, "STOP write");
  ChanSetup bad;
  bad.ch = 3;
  bad.M = 0;
  e.configure(bad);
  b.run(200);
  expect(b.rd(kRegStatus) & 4, "STATUS.CMD_REFUSED not set");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqCmdError), "IRQ_CMD_ERROR not set");
  const uint32_t cs = b.rd(kRegChStatus0 + 4 * 3);
  expect((cs & 3) == 0, "CH_STATUS of a refused CONFIGURE shows configured");
  e.finish();
}

// One GPS L1 C/A channel end to end from the playback port
void t_gps_l1(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 11, 2.0);
  src.set_sample_rate(kFs);
  Sat s = gps_sat(b.params.channels - 1 < 5 ? 0 : 5, 0, 7, 1234.0, 100.0);
  src.add(s.sig);
  b.source = &src;
  e.load_bits(16000, std::vector<uint8_t>(64, 0));
  e.ticks(20000, 524288);
  e.stream_enable(0);
  e.feed(3000);
  e.quiesce();
  const uint64_t n0 = b.model.stream_start(0);
  expect(b.rd(s_reg(0, kSStartLo)) == uint32_t(n0), "S_START differs from the first multiple of 8 after enable");
  const uint64_t w = b.model.stream_wblock(0);
  expect(b.rd(s_reg(0, kSBlock)) == uint32_t(w), "S_BLOCK differs from the model's write block");
  align(s.setup, src, 0, n0 + w * 1024, 0.1);
  s.setup.carr_rate = hz_to_rate(1234.0 + 5.0);
  start_sat(e, s);
  e.feed(8192);
  e.quiesce();
  e.check_readback(s.setup.ch);
  e.drain();
  e.feed(560000 - 11192);
  e.quiesce();
  e.check_readback(s.setup.ch);
  e.finish();
  expect(e.meas_seen >= 2, "fewer than two measurement records");
  expect(e.symbol_seen >= 1, "no symbol record");
}

// Many channels on two streams with mixer, decimator and random playback
void t_multi(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 21, 2.0);
  src.set_sample_rate(kFs);
  const int streams = std::min(2, b.params.streams);
  const int n = std::min(16, b.params.channels);
  std::vector<Sat> sats;
  for (int k = 0; k < n; ++k) {
    const int st = k % streams;
    Sat s = gps_sat(k, st, 1 + k, -3000.0 + 400.0 * k, 37.0 * k + 3.5, 44.0 - (k % 5));
    src.add(s.sig);
    sats.push_back(s);
  }
  b.source = &src;
  e.ticks(16384, 524288);
  e.stream_enable(0);
  if (streams > 1) e.stream_enable(1, true, 1, 1, 0x01234567, 0x40000000);
  e.feed(5000, Bench::PbMode::kRandom);
  e.quiesce();
  for (auto& s : sats) {
    const int st = s.setup.stream;
    const unsigned d = b.model.stream_decim(st);
    const uint64_t n0 = b.model.stream_start(st);
    const uint64_t w = b.model.stream_wblock(st);
    if (d) {
      s.setup.code_rate *= 2;
      s.setup.carr_rate = uint32_t(int32_t(s.setup.carr_rate) * 2);
      s.setup.loop_lock = gps_loop(2046);
    }
    align(s.setup, src, s.setup.ch, n0 + ((w * 1024) << d), 0.05);
    start_sat(e, s);
  }
  b.pb_p = 0.6;
  e.feed(200000, Bench::PbMode::kRandom);
  e.quiesce();
  for (int k = 0; k < n; k += 5) e.check_readback(k);
  e.finish();
  expect(e.meas_seen >= unsigned(n), "too few measurement records");
}

// Pair mode with memory codes, secondary codes and data bits; BOC sine and cosine
void t_pair_boc(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 31, 2.0);
  const double fs = 8.184e6;
  src.set_sample_rate(fs);
  const unsigned L = 4092;
  std::vector<Sat> sats;
  for (int k = 0; k < 3; ++k) {
    Sat s;
    SignalSpec& g = s.sig;
    g.stream = 0;
    g.primary[0] = random_code(L, 100 + k);
    g.primary[1] = random_code(L, 200 + k);
    g.secondary[0] = random_code(25, 300 + k);
    g.secondary[1] = std::vector<uint8_t>(1, 0);
    g.pair = k != 2;
    g.cn0_dbhz = 48.0;
    g.chips_per_sample = 1.023e6 / fs;
    g.code_phase = 1000.0 * (k + 1);
    g.doppler = (500.0 - 700.0 * k) / fs;
    g.boc_k = k == 0 ? 2 : (k == 1 ? 2 : 0);
    g.boc_cos = k == 1;
    g.data_bits = {1, -1, 1, 1, -1, -1, 1, -1};
    // The single channel carries data, one bit per period of its secondary code
    g.data_periods = g.pair ? 1 : 25;
    ChanSetup& c = s.setup;
    c.ch = k;
    c.stream = 0;
    c.pair = g.pair;
    c.boc = g.boc_k != 0;
    c.boc_cos = g.boc_cos;
    c.boc_ratio = unsigned(g.boc_k);
    c.L = L;
    c.M = 1;
    c.D = 1;
    c.d1 = 128;
    c.d2 = 256;
    c.memory[0] = c.memory[1] = true;
    c.mem_base[0] = 1000 + 200 * k;
    c.mem_base[1] = 1100 + 200 * k;
    c.sec_base[0] = 2000 + 4 * k;
    c.sec_base[1] = 2002 + 4 * k;
    c.sec_len[0] = 25;
    c.sec_len[1] = 1;
    c.carr_rate = hz_to_rate(500.0 - 700.0 * k + 30.0, fs);
    c.code_rate = uint32_t(std::lround(g.chips_per_sample * 4294967296.0));
    // Pull-in for 4 ms periods: 12 FLL updates of 15 Hz take out the 30 Hz
    // start error, and 5 Hz of FLL assistance holds it while the PLL settles
    c.loop_lock = gps_loop(32736, true, 12, 10, 2, 1);
    c.loop_lock[1] = (15u * 256) | ((5u * 256) << 16);
    c.loop_lock[6] = 4092u | (12u << 16) | (10u << 24);
    c.loop_lock[8] = 6139u | (2u << 16);
    if (g.pair) c.loop_lock[3] |= 4u;     // PILOT
    if (k == 0) c.loop_lock[3] |= 32u;    // bump-jump
    // Pairs run their symbols from the first data dump, the single channel searches secondary sync
    if (g.pair) c.loop_lock[9] &= ~3u;
    src.add(g);
    sats.push_back(s);
    e.load_bits(c.mem_base[0], g.primary[0]);
    e.load_bits(c.mem_base[1], g.primary[1]);
    e.load_bits(c.sec_base[0], g.secondary[0]);
    e.load_bits(c.sec_base[1], g.secondary[1]);
  }
  b.source = &src;
  // The fifth tick, at 2,247,152, follows the secondary sync of channel 2
  e.ticks(150000, 524288);
  e.stream_enable(0);
  e.feed(2000);
  e.quiesce();
  for (int k = 0; k < 3; ++k) {
    Sat& s = sats[k];
    const uint64_t idx = b.model.stream_start(0) + b.model.stream_wblock(0) * 1024;
    align(s.setup, src, k, idx, 0.05);
    // Unknown secondary phase on the channel that searches for it. The pairs
    // run without sync, so their indices start aligned.
    if (k == 2) s.setup.sec0 = (s.setup.sec0 + 7) % 25;
    s.setup.m0 = 0;
    s.setup.m1 = 0;
    s.setup.sec1 = 0;
    start_sat(e, s);
  }

  // Corrections the model declares for the single channel, started 7 periods ahead
  std::vector<unsigned> deltas;
  b.model.on_lock = [&](const Event& ev, const LockState& ls) {
    if (ev.channel == 2 && ev.kind == kEvDump && ls.sync_valid) deltas.push_back(ls.sync_delta);
  };

  // Two windows of 32 signs: the first falls in the pull-in, the second declares
  e.feed(2300000);
  e.quiesce();
  for (int k = 0; k < 3; ++k) e.check_readback(k);
  const auto rb = e.readback(2);
  e.finish();
  expect(e.symbol_seen > 0, "no symbol records in pair mode");

  // Secondary sync of the single channel against the signal itself
  const Record last = last_meas(e, 2);
  const uint64_t period = true_period(b, src, 2, 2, rb, L);
  const unsigned sec0 = (rb[5] >> 16) & 0x3ff;
  std::printf("channel 2: flags %llx, corrections", (unsigned long long)((last.w[0] >> 24) & 0x3f));
  for (unsigned d : deltas) std::printf(" %u", d);
  std::printf(", secondary index %u, signal %llu\n", sec0, (unsigned long long)(period % 25));
  expect(!deltas.empty(), "model never declared secondary sync on channel 2");
  for (unsigned d : deltas) expect(d == 18, "channel 2 correction " + std::to_string(d) + ", 18 expected for an index 7 ahead");
  expect((last.w[0] >> 27) & 1, "channel 2 never declared secondary sync");
  expect(sec0 == period % 25, "channel 2 secondary index not aligned to the signal after secondary sync");
}

// Receiver tick across all channels, markers after all their records
void t_tick_all(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 41, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int n = b.params.channels;
  std::vector<Sat> sats;
  for (int k = 0; k < n; ++k) {
    Sat s = gps_sat(k, k % b.params.streams, 1 + k % 32, 200.0 * (k % 17) - 1500.0, 11.0 * k, 40.0);
    if (k < 32) src.add(s.sig);
    sats.push_back(s);
  }
  e.ticks(24576, 524288);
  for (int s = 0; s < b.params.streams; ++s) e.stream_enable(s);
  e.feed(3000);
  e.quiesce();
  for (int k = 0; k < n; ++k) {
    Sat& s = sats[k];
    const int st = s.setup.stream;
    align(s.setup, src, k < 32 ? k : 0, b.model.stream_start(st) + b.model.stream_wblock(st) * 1024, 0.02);
    start_sat(e, s);
  }
  e.feed(40000);
  e.quiesce();
  e.finish();
  expect(e.marker_seen >= 1, "no marker record");
  expect(e.meas_seen >= unsigned(n), "fewer measurement records than channels");
}

// Code epochs on the last sample of a block and on the first of the next, for
// the first (partial) dump and for a later one that makes a loop update
void t_epoch_swap(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 51, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat a = gps_sat(0, 0, 3, 0.0, 0.0, 45.0);
  src.add(a.sig);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t w = b.model.stream_wblock(0);
  // Tick on the first sample of block w + 2
  const uint64_t n0 = b.model.stream_start(0);
  e.ticks(n0 + (w + 2) * 1024, 524288);
  // Start positions in chips, one chip every four samples from block w + 1:
  // 767.25 and 767.0 put the first epoch on samples 1023 and 1024, 1022.25 and
  // 1022.0 put the second epoch (4,092 samples later) on 4095 and 4096
  const double starts[4] = {767.25, 767.0, 1022.25, 1022.0};
  for (int k = 0; k < 4 && k < b.params.channels; ++k) {
    Sat s = gps_sat(k, 0, 3 + k, 0.0, 0.0);
    s.setup.code_rate = kCodeRate4;
    s.setup.chip = unsigned(starts[k]);
    s.setup.code_frac = uint32_t((starts[k] - s.setup.chip) * 4294967296.0);
    s.setup.at_block = true;
    s.setup.start_block = uint32_t(w + 1);
    s.setup.sec0 = 19;
    s.setup.loop_lock = gps_loop(4092, true, 1, 1, 0, 1);
    start_sat(e, s);
  }
  e.feed(30000);
  e.quiesce();
  for (int k = 0; k < 4 && k < b.params.channels; ++k) e.check_readback(k);
  e.finish();
}

// Host NCO write racing the loop result of a dump, in stage 3
void t_nco_write(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 61, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = gps_sat(1, 0, 9, 800.0, 500.0, 47.0);
  s.setup.loop_lock = gps_loop(4092, true, 1, 1, 0, 1);
  s.setup.loop_lock[3] &= ~16u;     // straight to stage 3
  src.add(s.sig);
  e.ticks(300000, 524288);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  align(s.setup, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, 0.02);
  start_sat(e, s);
  e.feed(40000);
  e.quiesce();
  e.check_readback(1);

  // Quiet NCO write, then one issued as soon as a block with a dump completes
  e.nco_write(1, hz_to_rate(805.0), s.setup.code_rate + 100, 1 << 14);
  e.feed(8192);
  e.quiesce();
  e.check_readback(1);
  for (int k = 0; k < 6; ++k) {
    // Stop on a block boundary, let the lane take the block, then write
    const uint64_t n0 = b.model.stream_start(0);
    const uint64_t boundary = n0 + (b.model.stream_wblock(0) + 1 + k % 3) * 1024;
    e.feed(boundary - b.pb_taken);
    b.run(100);
    e.nco_write(1, hz_to_rate(800.0 - k), s.setup.code_rate - 50 * k, uint32_t(-(1 << 12)) * k);
    e.quiesce();
    e.check_readback(1);
  }
  e.feed(300000);
  e.finish();
}

// STOP while the channel's records wait for write responses
void t_abort_dma(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 71, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  std::vector<Sat> sats;
  for (int k = 0; k < 4; ++k) {
    Sat s = gps_sat(k, 0, 12 + k, 100.0 * k, 50.0 * k);
    src.add(s.sig);
    sats.push_back(s);
  }
  e.ticks(30000, 524288);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  for (auto& s : sats) {
    align(s.setup, src, s.setup.ch, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024);
    start_sat(e, s);
  }
  b.axi.b_lat_min = 40000;
  b.axi.b_lat_max = 50000;
  b.axi.awready_p = 0.3;
  e.feed(30000 + 2048 - b.pb_taken);
  e.quiesce(200000);
  expect(b.axi.outstanding > 0 || !b.axi.b_q.empty(), "no record in flight when STOP was issued");
  e.stop(0);
  e.stop(2);
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 20;
  b.axi.awready_p = 0.8;
  e.feed(4096);
  // Restart one of them in a new session
  e.quiesce();
  Sat& r = sats[2];
  align(r.setup, src, 2, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024);
  start_sat(e, r);
  e.feed(530000);
  e.finish();
}

// Overrun: dispatch boundary exactly at the usable depth, then oversubscription
void t_overrun(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 81, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  e.stream_enable(0);
  e.feed(170 * 1024);
  e.quiesce();
  const uint64_t w = b.model.stream_wblock(0);
  // W - b = 160 runs, W - b = 161 overruns at dispatch
  Sat ok = gps_sat(0, 0, 1, 0.0, 0.0);
  ok.setup.at_block = true;
  ok.setup.start_block = uint32_t(w - 160);
  Sat late = gps_sat(1, 0, 2, 0.0, 0.0);
  late.setup.at_block = true;
  late.setup.start_block = uint32_t(w - 161);
  start_sat(e, ok);
  start_sat(e, late);
  e.feed(4096);
  e.quiesce();
  expect(b.rd(kRegOverrun0) & 2, "OVERRUN bit of channel 1 not set");
  expect((b.rd(kRegOverrun0) & 1) == 0, "channel 0 at W - b = 160 overran");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqOverrun), "IRQ_OVERRUN not set");
  e.drain();
  expect(e.error_seen == 1, "expected one overrun error record");
  e.finish();
}

// Oversubscription without backpressure: every channel that falls behind stops with an overrun
void t_oversub(Env& e) {
  Bench& b = e.b();
  Opts o;
  o.backpressure = false;
  bringup(e, o);
  SignalSource src(b.params, 91, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int n = b.params.channels;
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  for (int k = 0; k < n; ++k) {
    Sat s = gps_sat(k, 0, 1 + k % 32, 0.0, 3.0 * k);
    start_sat(e, s);
    e.prefix_channels.insert(k);
  }
  // Every channel on one stream at one sample per clock asks for n channel-samples per clock.
  // At 64 they fall behind by about three blocks in four, past the usable
  // depth of 160 blocks after about 215 blocks.
  e.feed(300 * 1024);
  b.pb_mode = Bench::PbMode::kOff;
  b.run(200000);
  uint32_t overrun[4] = {};
  int stopped = 0;
  for (int k = 0; k < 4; ++k) overrun[k] = b.rd(kRegOverrun0 + 4 * k);
  for (int k = 0; k < n; ++k) {
    const uint32_t st = b.rd(kRegChStatus0 + 4 * k);
    const bool ov = (overrun[k / 32] >> (k % 32)) & 1;
    if (!(st & 1)) {
      expect(ov && (st & 4), "channel " + std::to_string(k) + " inactive without an overrun");
      ++stopped;
    }
  }
  expect(stopped > 0, "oversubscription at " + std::to_string(n) + " channel-samples per clock stopped no channel");
  // Error records of overruns are not predicted, so they are counted here
  std::printf("channels stopped by overrun: %d of %d\n", stopped, n);
  e.allow_overrun_errors = true;
  e.finish();
  expect(e.overrun_errors_seen == unsigned(stopped), "overrun error records " +
                                                         std::to_string(e.overrun_errors_seen) + " but " +
                                                         std::to_string(stopped) + " channels stopped");
}

// R2: one channel, then two, started from a full ring with backpressure
void t_r2(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 101, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat a = gps_sat(0, 0, 4, 1500.0, 200.0);
  Sat c = gps_sat(1, 0, 5, -900.0, 600.0);
  src.add(a.sig);
  src.add(c.sig);
  e.ticks(200000, 524288);
  e.stream_enable(0);
  e.feed(158 * 1024);
  e.quiesce();
  const uint64_t w = b.model.stream_wblock(0);
  a.setup.at_block = true;
  a.setup.start_block = uint32_t(w - 150);
  align(a.setup, src, 0, b.model.stream_start(0) + (w - 150) * 1024);
  start_sat(e, a);
  e.feed(60 * 1024);
  e.quiesce();
  e.check_readback(0);
  const uint64_t w2 = b.model.stream_wblock(0);
  c.setup.at_block = true;
  c.setup.start_block = uint32_t(w2 - 155);
  align(c.setup, src, 1, b.model.stream_start(0) + (w2 - 155) * 1024);
  start_sat(e, c);
  // Channel 1 catches up from 155 blocks behind, which the readbacks against
  // the model show, and both channels track on
  e.feed(120000);
  e.quiesce();
  e.check_readback(0);
  e.check_readback(1);
  e.finish();
}

// Sixteen channels started 24 blocks behind the write block, with a code
// period of exactly one block and the epoch just before the block boundary.
// Each block ends in a dump, so a channel's next block is complete while the
// loop result of that dump is still owed and dispatch waits on the interlock.
// The tick's records meet write responses held for 6,000 clocks.
void t_backlog(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 231, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int n = std::min(16, b.params.channels);
  const unsigned first = 1;
  const unsigned behind = 24;
  e.stream_enable(0);
  e.feed(64);
  e.quiesce();
  const uint64_t s0 = b.model.stream_start(0) + first * 1024ull;

  // Loop settings for a 256-chip code at 1.023 Mcps
  std::array<uint32_t, 11> loop = gps_loop(1024, true, 4, 4, 0, 0);
  loop[6] = 256u | (4u << 16) | (4u << 24);
  loop[8] = 0x2405u | (4u << 16);

  std::vector<ChanSetup> chans;
  for (int k = 0; k < n; ++k) {
    const double dop = -1800.0 + 240.0 * k;
    SignalSpec g;
    g.stream = 0;
    g.primary[0] = random_code(256, 900 + k);
    g.cn0_dbhz = 50.0;
    g.chips_per_sample = 0.25 * (1.0 + dop / 1575.42e6);
    g.code_phase = std::fmod(0.5 + 0.05 * k - g.chips_per_sample * double(s0), 256.0);
    if (g.code_phase < 0.0) g.code_phase += 256.0;
    g.doppler = dop / kFs;
    g.carr_phase = 0.1 * k;
    src.add(g);

    ChanSetup c;
    c.ch = k;
    c.L = 256;
    c.memory[0] = c.memory[1] = true;
    c.mem_base[0] = c.mem_base[1] = 3000 + 4 * k;
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.sec_len[0] = c.sec_len[1] = 1;
    c.code_rate = uint32_t(std::lround(g.chips_per_sample * 4294967296.0));
    c.carr_rate = hz_to_rate(dop + 25.0);
    c.at_block = true;
    c.start_block = first;
    c.loop_lock = loop;
    align(c, src, k, s0);
    e.load_bits(c.mem_base[0], g.primary[0]);
    chans.push_back(c);
  }

  // Backlog, then a tick two blocks past the write block
  e.feed((behind + 1) * 1024);
  e.quiesce();
  const uint64_t w = b.model.stream_wblock(0);
  expect(w >= first + behind, "write block " + std::to_string(w) + " short of the backlog");
  e.ticks(b.model.stream_start(0) + (w + 2) * 1024 + 520, 524288);

  unsigned dumps = 0, at_end = 0;
  b.model.on_lock = [&](const Event& ev, const LockState&) {
    if (ev.kind != kEvDump || ev.channel >= n) return;
    const uint64_t offset = ev.sidx % 1024;
    ++dumps;
    if (offset == 0 || offset >= 1024 - 16) ++at_end;
  };
  for (const ChanSetup& c : chans) {
    e.configure(c);
    e.start(c);
  }

  b.axi.b_lat_min = b.axi.b_lat_max = 6000;
  e.feed(6 * 1024);
  e.quiesce();
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 8;
  b.run_until([&] { return b.axi.outstanding == 0 && b.axi.b_q.empty(); }, 100000, "held write responses");

  for (int k = 0; k < n; ++k) e.check_readback(k);
  e.finish();
  std::printf("dumps of the started channels: %u, %u of them in the last 16 samples of their block\n", dumps,
              at_end);
  expect(dumps >= unsigned(n) * behind, "fewer dumps than blocks of backlog");
  expect(at_end == dumps, "a dump fell away from the end of its block");
  expect(e.meas_seen == unsigned(n) && e.marker_seen == 1,
         std::to_string(e.meas_seen) + " measurement and " + std::to_string(e.marker_seen) + " marker records at the tick");
}

// R6: dump 100 samples before the tick, with one channel or many
void r6(Env& e, int want) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 111, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int n = std::min(b.params.channels, want);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  const uint64_t w = b.model.stream_wblock(0);
  const uint64_t n0 = b.model.stream_start(0);
  const uint64_t tick0 = n0 + (w + 6) * 1024 + 512;
  e.ticks(tick0, 524288);
  for (int k = 0; k < n; ++k) {
    Sat s = gps_sat(k, 0, 1 + k % 32, 0.0, 0.0);
    s.setup.code_rate = kCodeRate4;
    s.setup.loop_lock = gps_loop(4092, true, 1, 1, 0, 1);
    // The epoch 100 samples before the tick sits 25 chips before it
    const uint64_t start = (w + 1) * 1024;
    const double chips_to_tick = double(tick0 - n0 - start) / 4.0;
    const double pos = std::fmod(1023.0 * 100 - chips_to_tick + 25.0, 1023.0);
    s.setup.chip = unsigned(pos);
    s.setup.code_frac = uint32_t((pos - s.setup.chip) * 4294967296.0) + uint32_t(k);
    s.setup.at_block = true;
    s.setup.start_block = uint32_t(w + 1);
    start_sat(e, s);
  }
  e.feed(16 * 1024);
  e.finish();
  expect(e.marker_seen == 1, "tick 0 not marked");
}
void t_r6_light(Env& e) { r6(e, 1); }
void t_r6_heavy(Env& e) { r6(e, 64); }

// R7: commands to channels on a stopped stream do not block the queue
void t_r7(Env& e) {
  Bench& b = e.b();
  if (b.params.streams < 2) throw SkipTest{"R7 needs two streams, this build has one"};
  bringup(e);
  SignalSource src(b.params, 121, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  e.ticks(60000, 524288);
  e.stream_enable(0);
  e.stream_enable(1);
  e.feed(2048);
  e.quiesce();
  Sat a = gps_sat(0, 1, 6, 0.0, 0.0);
  Sat c = gps_sat(1, 1, 7, 0.0, 0.0);
  Sat d = gps_sat(2, 0, 8, 0.0, 0.0);
  start_sat(e, a);
  start_sat(e, c);
  start_sat(e, d);
  e.feed(60000 + 100 - b.pb_taken);
  e.quiesce();
  // Tick 0 has arrived but lies in the incomplete block: both channels leave it excluded
  e.stream_disable(1);
  e.feed(4096);
  e.quiesce();
  // STOP and CONFIGURE on the stalled stream, then commands to the live one
  e.stop(0);
  e.configure(a.setup);
  e.nco_write(1, 0, kCodeRate4, 0);
  e.nco_write(2, hz_to_rate(10.0), kCodeRate4, 0);
  b.run(3000);
  expect((b.rd(kRegCmdqStatus) >> 8) & 1, "command queue not empty after commands to a stalled stream");
  expect((b.rd(kRegChStatus0) & 1) == 0, "STOP on the stalled stream not applied");
  e.check_readback(2);
  e.feed(520000);
  e.finish();
}

// R10: channel started at a block before an arrived tick
void t_r10(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 141, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  e.stream_enable(0);
  e.feed(1024);
  e.quiesce();
  const uint64_t n0 = b.model.stream_start(0);
  e.ticks(n0 + 20 * 1024, 524288);
  Sat a = gps_sat(0, 0, 1, 0.0, 0.0);
  start_sat(e, a);
  e.feed(40 * 1024);
  e.quiesce();
  Sat late = gps_sat(1, 0, 2, 0.0, 0.0);
  late.setup.at_block = true;
  late.setup.start_block = 10;
  start_sat(e, late);
  e.feed(530000);
  e.finish();
  expect(e.marker_seen >= 2, "fewer than two markers");
}

// Core reset alone in mid-traffic, first access right after it
void t_core_reset(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 151, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat a = gps_sat(0, 0, 1, 0.0, 0.0);
  src.add(a.sig);
  e.ticks(30000, 524288);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  start_sat(e, a);
  b.rf_source = &src;
  b.rf_mode = Bench::RfMode::kFull;
  b.axi.b_lat_min = 50;
  b.axi.b_lat_max = 300;
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = ~uint64_t(0);
  b.run(20000);
  b.core_reset(true);
  b.run(10);
  // RF stops before the core leaves reset, so the index must stay at zero
  b.rf_mode = Bench::RfMode::kOff;
  const uint64_t taken = b.pb_taken;
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = ~uint64_t(0);
  b.core_reset(false);
  // First cycle after the reset: a read and a playback beat are offered at once
  expect(b.rd(kRegId) == 0x44474E31, "ID read right after core reset");
  expect(b.rd(kRegCtrl) == 0x2, "CTRL not at reset value after core reset");
  expect(b.rd(kRegIndexLo) == 0, "core input index not zero after core reset");
  expect(b.pb_taken == taken, "playback beat accepted with CTRL.SOURCE at its reset value");
  expect((b.rd(kRegActive0) | b.rd(kRegChStatus0)) == 0, "channel state survived the core reset");
  b.pb_mode = Bench::PbMode::kOff;
  // A fresh model and the same channel again; a beat offered across the reset
  // is still pending and reaches the new model when playback is selected
  b.model.reset();
  e.reset_checker();
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 8;
  b.axi.mem.clear();
  e.setup_rings();
  e.playback_mode(true);
  for (uint32_t w = 16000; w < 16016; ++w) e.codemem_write(w, 0);
  e.ticks(30000, 524288);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  start_sat(e, a);
  e.feed(40000);
  e.finish();
}

// Sample-domain reset alone in RF mode: gap, offset and index
void t_sample_reset(Env& e) {
  Bench& b = e.b();
  Opts o;
  bringup(e, o);
  b.wr(kRegCtrl, 0x2);           // RF source
  SignalSource src(b.params, 161, 2.0);
  b.rf_source = &src;
  b.rf_mode = Bench::RfMode::kFull;
  b.feed_model = false;
  b.run(4000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(200);
  const uint64_t n1 = b.rd(kRegIndexLo) | (uint64_t(b.rd(kRegIndexHi)) << 32);
  expect(n1 > 0 && n1 <= b.rf_sent.size(), "core index after RF traffic out of range");
  expect(b.rd(kRegStatus) & (1u << 8), "OFFSET_VAL not set after the first RF instant");
  expect(b.rd(kRegOffsetLo) == 0, "OFFSET not zero after core and sample reset together");
  e.stream_enable(0);
  b.rf_mode = Bench::RfMode::kFull;
  b.run(2000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(200);
  const uint64_t n2 = b.rd(kRegIndexLo) | (uint64_t(b.rd(kRegIndexHi)) << 32);
  b.rf_mode = Bench::RfMode::kFull;
  b.run(100);
  b.sample_reset(true);
  b.run(40);
  b.sample_reset(false);
  // RF instants go on from the first sample cycle after the reset
  b.run(3000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(200);
  const uint32_t st = b.rd(kRegStatus);
  expect(st & (1u << 4), "STATUS.GAP of stream 0 not set by the sample-domain reset");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqStreamGap), "IRQ_STREAM_GAP not set");
  const uint64_t n3 = b.rd(kRegIndexLo) | (uint64_t(b.rd(kRegIndexHi)) << 32);
  const uint64_t off = b.rd(kRegOffsetLo) | (uint64_t(b.rd(kRegOffsetHi)) << 32);
  expect(n3 > n2, "core index did not continue after the sample-domain reset");
  expect(off > n2 && off < n3, "OFFSET " + std::to_string(off) + " outside the instants taken after the reset (" +
                                   std::to_string(n2) + " to " + std::to_string(n3) + ")");
  expect(b.rd(s_reg(0, kSStatus)) & 1, "stream stopped by the sample-domain reset");
  e.stream_disable(0);
  e.finish();
}

// Live RF through the CDC at 81.84 Msps
void t_rf_live(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegCtrl, 0x2);
  const double fs = 81.84e6;
  SignalSource src(b.params, 171, 2.0);
  src.set_sample_rate(fs);
  Sat a = gps_sat(0, 0, 10, 2000.0, 300.0, 48.0, 0.0, fs / 8);
  a.sig.chips_per_sample /= 8;
  a.sig.doppler /= 8;
  src.add(a.sig);
  b.rf_source = &src;
  b.feed_model = false;
  // Align the model with the instants that reach the core
  b.rf_mode = Bench::RfMode::kFull;
  b.run(2000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  const uint64_t taken = b.rd(kRegIndexLo);
  const uint64_t skipped = b.rf_sent.size() - taken;
  for (uint64_t k = skipped; k < b.rf_sent.size(); ++k) b.model.instant(b.rf_sent[k].data());
  e.ticks((taken + 80000 + 7) & ~uint64_t(7), 524288);
  e.stream_enable(0, false, 3, 3);
  const uint64_t sent_before = b.rf_sent.size();
  b.rf_mode = Bench::RfMode::kFull;
  b.run(4 * 20000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  for (uint64_t k = sent_before; k < b.rf_sent.size(); ++k) b.model.instant(b.rf_sent[k].data());
  expect((b.rd(kRegIndexLo)) == uint32_t(b.model.index()), "RF instants lost through the CDC");
  align(a.setup, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024 * 8);
  start_sat(e, a);
  const uint64_t s2 = b.rf_sent.size();
  b.rf_mode = Bench::RfMode::kFull;
  b.run(4 * 560000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  for (uint64_t k = s2; k < b.rf_sent.size(); ++k) b.model.instant(b.rf_sent[k].data());
  expect((b.rd(kRegIndexLo)) == uint32_t(b.model.index()), "RF instants lost through the CDC");
  e.finish();
}

// Ring full, drops, error response halt and PI write-back
void t_ring_errors(Env& e) {
  Bench& b = e.b();
  Opts o;
  o.ring_log2 = 2;
  bringup(e, o);
  SignalSource src(b.params, 181, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  e.stream_enable(0);
  e.feed(1024);
  e.quiesce();
  // Eight refused commands make eight error records into a ring of four
  for (int k = 0; k < 8; ++k) e.command(kCmdStop, k % b.params.channels);
  b.run(3000);
  expect(b.rd(r_reg(0, kRPi)) == 4, "PI of a ring of four is not four when full");
  expect(b.rd(r_reg(0, kRStatus)) & 2, "R_STATUS.full not set");
  expect(b.rd(r_reg(0, kRDrops)) == 4, "R_DROPS not four");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqRingDrop), "IRQ_RING_DROP not set");
  // The first four records are the first four refusals
  for (int k = 0; k < 4; ++k) {
    const uint64_t w0 = b.axi.read64(e.ring_base[0] + 64 * k);
    const uint64_t exp = kRecError | (uint64_t(k % b.params.channels) << 8) | (uint64_t(kErrCmdRefused) << 24) |
                         (uint64_t(kCmdStop) << 32);
    expect(w0 == exp, "error record " + std::to_string(k) + " word 0 is " + std::to_string(w0));
  }
  b.model.errors.clear();
  b.wr(r_reg(0, kRCi), 4);
  // An error response on the next record halts the ring
  b.axi.error_at[e.ring_base[0]] = kRespSlverr;
  for (int k = 0; k < 3; ++k) e.command(kCmdStop, k % b.params.channels);
  b.run(3000);
  expect(b.rd(r_reg(0, kRStatus)) & 1, "ring not halted by SLVERR");
  expect(((b.rd(r_reg(0, kRStatus)) >> 2) & 3) == kRespSlverr, "R_STATUS last error is not SLVERR");
  expect(b.rd(r_reg(0, kRPi)) == 4, "PI moved past a record with an error response");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqRingError), "IRQ_RING_ERROR not set");
  // Enabling again clears the halt and zeroes PI
  b.axi.error_at.clear();
  b.model.errors.clear();
  b.wr(r_reg(0, kRCtrl), 0);
  b.wr(r_reg(0, kRCi), 0);
  b.wr(r_reg(0, kRCtrl), 3);
  e.ci[0] = 0;
  expect((b.rd(r_reg(0, kRStatus)) & 1) == 0 && b.rd(r_reg(0, kRPi)) == 0, "R_CTRL.ENABLE did not restart the ring");
  e.command(kCmdStop, 1);
  b.run(2000);
  e.finish();
}

// Short end-to-end run for the parameter corners
void t_corner(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 191, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int st = b.params.streams - 1;
  Sat a = gps_sat(b.params.channels - 1, st, 17, -700.0, 40.0);
  Sat c = gps_sat(0, 0, 18, 300.0, 80.0);
  src.add(a.sig);
  src.add(c.sig);
  e.ticks(16384, 524288);
  for (int s = 0; s < b.params.streams; ++s) e.stream_enable(s);
  e.feed(2048);
  e.quiesce();
  align(a.setup, src, 0, b.model.stream_start(st) + b.model.stream_wblock(st) * 1024);
  align(c.setup, src, 1, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024);
  start_sat(e, a);
  start_sat(e, c);
  // Past tick 0 by four blocks, so both channels write its record
  e.feed(16384 + 4096 - b.pb_taken);
  e.quiesce();
  e.check_readback(a.setup.ch);
  e.finish();
  expect(e.meas_seen >= 2 && e.marker_seen >= 1, "tick 0 without a record of each channel and its marker");
}

// R1 and the capacity target: 64 channels for 20 ms at 81.84 or 40.92 Msps
void full_load(Env& e, unsigned every, const char* label) {
  Bench& b = e.b();
  bringup(e);
  const double fs = 327.36e6 / every;
  SignalSource src(b.params, 201, 2.0);
  src.set_random_uniform(true);
  b.source = &src;
  const int n = std::min(64, b.params.channels);
  e.ticks(65536, 524288);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  for (int k = 0; k < n; ++k) {
    Sat s = gps_sat(k, 0, 1 + k % 32, 0.0, 7.0 * k, 45.0, 0.0, fs);
    s.setup.loop_lock = gps_loop(unsigned(std::lround(fs / 1000.0)));
    start_sat(e, s);
  }
  b.wr(kRegUtilCtrl, 1);
  const uint64_t instants = uint64_t(std::lround(fs * 0.020));
  b.pb_every = every;
  e.feed(instants, Bench::PbMode::kEvery, instants * every * 2 + 100000);
  const uint64_t busy = b.rd(kRegUtilBusyLo) | (uint64_t(b.rd(kRegUtilBusyHi)) << 32);
  const uint64_t elap = b.rd(kRegUtilElapLo) | (uint64_t(b.rd(kRegUtilElapHi)) << 32);
  const double util = elap ? double(busy) / (4.0 * double(elap)) : 0.0;
  std::printf("%s: %llu instants over %llu clocks, utilization %.3f\n", label, (unsigned long long)instants,
              (unsigned long long)elap, util);
  uint32_t ov = 0;
  for (int k = 0; k < 4; ++k) ov |= b.rd(kRegOverrun0 + 4 * k);
  expect(ov == 0, std::string(label) + ": overrun");
  e.finish();
  if (every == 8) expect(util < 0.60, "capacity: utilization " + std::to_string(util) + " not under 60%");
}
void t_r1(Env& e) { full_load(e, 4, "R1 full load at 81.84 Msps"); }
void t_capacity(Env& e) { full_load(e, 8, "capacity at 40.92 Msps"); }

// =============================================================================
// Registry
// =============================================================================
const TestMap& registry() {
  static TestMap r = {
      {"regs", {t_regs, 400000}},
      {"gps_l1", {t_gps_l1, 6000000}},
      {"multi", {t_multi, 8000000}},
      {"pair_boc", {t_pair_boc, 12000000}},
      {"tick_all", {t_tick_all, 8000000}},
      {"epoch_swap", {t_epoch_swap, 3000000}},
      {"nco_write", {t_nco_write, 6000000}},
      {"abort_dma", {t_abort_dma, 8000000}},
      {"overrun", {t_overrun, 4000000}},
      {"oversub", {t_oversub, 8000000}},
      {"r2", {t_r2, 10000000}},
      {"backlog", {t_backlog, 3000000}},
      {"r6_light", {t_r6_light, 3000000}},
      {"r6_heavy", {t_r6_heavy, 6000000}},
      {"r7", {t_r7, 6000000}},
      {"r10", {t_r10, 6000000}},
      {"core_reset", {t_core_reset, 3000000}},
      {"sample_reset", {t_sample_reset, 3000000}},
      {"rf_live", {t_rf_live, 12000000}},
      {"ring_errors", {t_ring_errors, 2000000}},
      {"corner", {t_corner, 3000000}},
      {"r1", {t_r1, 40000000}},
      {"capacity", {t_capacity, 40000000}},
  };
  static const bool added = [] {
    add_host_tests(r);
    add_fe_tests(r);
    add_track_tests(r);
    return true;
  }();
  (void)added;
  return r;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int k = 1; k < argc; ++k) {
    if (!std::strncmp(argv[k], "+test=", 6)) name = argv[k] + 6;
    if (!std::strncmp(argv[k], "+seed=", 6)) seed = std::strtoull(argv[k] + 6, nullptr, 0);
  }
  auto it = registry().find(name);
  TestDef extra{};
  if (it == registry().end()) {
    auto x = extra_tests().find(name);
    if (x != extra_tests().end()) extra = TestDef{x->second.fn, x->second.watchdog};
  }
  if (it == registry().end() && !extra.fn) {
    std::printf("FAIL unknown test '%s'\n", name.c_str());
    return 2;
  }
  Verilated::commandArgs(argc, argv);
  Bench bench(argc, argv, seed);
  bench.name = name;
  bench.watchdog = extra.fn ? extra.watchdog : it->second.watchdog;
  Env env(bench);
  for (int k = 1; k < argc; ++k) {
    if (!std::strncmp(argv[k], "+step=", 6)) env.step_channels.push_back(std::atoi(argv[k] + 6));
    if (!std::strncmp(argv[k], "+trace=", 7)) bench.model.trace_ch = std::atoi(argv[k] + 7);
    if (!std::strncmp(argv[k], "+index_bias=", 12)) bench.index_bias = std::atoi(argv[k] + 12);
  }
  try {
    if (extra.fn) {
      extra.fn(env);
    } else {
      it->second.fn(env);
    }
  } catch (const SkipTest& k) {
    std::printf("SKIP %s: %s\n", name.c_str(), k.why.c_str());
    return 77;
  } catch (const TestFailure& f) {
    std::printf("FAIL %s at core cycle %llu: %s\n", name.c_str(), (unsigned long long)bench.cycle, f.what.c_str());
    return 1;
  }
  std::printf("PASS %s (%llu core cycles, %llu checks)\n", name.c_str(), (unsigned long long)bench.cycle,
              (unsigned long long)bench.checks);
  return 0;
}
