// =============================================================================
// dgn_tests_host.cpp : command queue, register port, time base and overrun tests
// =============================================================================
#include <cmath>
#include <cstdio>

#include "dgn_testlib.h"

namespace dgn {

namespace {

// =============================================================================
// Command written to a full command queue
// =============================================================================
void t_cmdq_full(Env& e) {
  Bench& b = e.b();
  if (b.params.streams < 2) throw SkipTest{"the test needs two streams, this build has one"};
  bringup(e);
  SignalSource src(b.params, 301, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat s = gps_sat(2, 0, 11, 700.0, 250.0, 46.0);
  src.add(s.sig);
  e.ticks(40000, 524288);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  align(s.setup, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, s);
  e.feed(20000);
  e.quiesce();

  // Channel 3 on stream 1 has a 5-chip code at 0.94 chips per sample, so its
  // block carries about 190 dumps and holds its lane behind the event path
  e.stream_enable(1);
  e.feed(2100);
  e.quiesce();
  ChanSetup h;
  h.ch = 3;
  h.stream = 1;
  h.L = 5;
  h.lfsr[0] = h.lfsr[1] = LfsrProgram{0x6, 0x5, 0x7, 0x3, 3, 3};
  h.sec_base[0] = h.sec_base[1] = 16000;
  h.sec_len[0] = h.sec_len[1] = 1;
  h.code_rate = 0xF0000000u;
  h.loop_lock = gps_loop(1024, true, 1, 1, 0, 0);
  h.loop_lock[0] = h.loop_lock[1] = h.loop_lock[2] = 0;
  e.configure(h);
  e.start(h);

  // NCO_WRITE operands are staged once, so each command is a single CMD write
  b.wr(kRegShadow0 + 4 * 12, 0);
  b.wr(kRegShadow0 + 4 * 14, h.code_rate);
  b.wr(kRegShadow0 + 4 * 15, 0);
  const uint32_t gen0 = (b.rd(kRegChStatus0 + 4 * 3) >> 16) & 0xff;
  expect((b.rd(kRegStatus) & 2) == 0, "STATUS.CMDQ_FULL set before the queue was filled");

  // Playback stops when channel 3's next block completes, and every command
  // behind the first waits for that block's write-back
  e.feed(b.model.stream_start(1) + (b.model.stream_wblock(1) + 1) * 1024 - b.pb_taken);
  b.run(200);
  const uint32_t busy = b.rd(kRegUtilBusyLo);
  b.run(100);
  expect(b.rd(kRegUtilBusyLo) != busy, "no lane busy with channel 3's block");
  const uint64_t burst = b.cycle;
  unsigned okay = 0, refused = 0, first_refusal = 0;
  uint32_t cmdq_after = 0;
  for (int k = 0; k < 16 && refused == 0; ++k) {
    const int r = e.command(kCmdNcoWrite, 3);
    if (r == kRespOkay) {
      ++okay;
    } else {
      expect(r == kRespSlverr, "CMD write to a full queue answered " + std::to_string(r) + ", not SLVERR");
      ++refused;
      first_refusal = unsigned(k);
      cmdq_after = b.rd(kRegCmdqStatus);
    }
  }
  std::printf("command queue: %u CMD writes accepted in %llu clocks, write %u refused, CMDQ_STATUS %s after it\n",
              okay, (unsigned long long)(b.cycle - burst), first_refusal, hex(cmdq_after).c_str());
  expect(refused == 1, "no CMD write was refused in 16 writes to a channel in flight");
  expect(okay >= 8, "a CMD write was refused after only " + std::to_string(okay) + " accepted writes");
  expect((cmdq_after & 0xf) <= 8, "CMDQ_STATUS counts more than eight entries: " + hex(cmdq_after));
  expect(b.rd(kRegStatus) & 2, "STATUS.CMDQ_FULL not set by the refused CMD write");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqCmdError), "IRQ_CMD_ERROR not set by the refused CMD write");
  expect(b.top->o_irq, "o_irq low with IRQ_CMD_ERROR pending and enabled");

  // The queue drains, the flag stays until cleared, and the dropped command never ran
  b.run_until([&] { return (b.rd(kRegCmdqStatus) >> 8) & 1; }, 200000, "the command queue to drain");
  std::printf("queue empty %llu clocks after the burst began\n", (unsigned long long)(b.cycle - burst));
  expect(b.rd(kRegStatus) & 2, "STATUS.CMDQ_FULL not sticky");
  const uint32_t gen1 = (b.rd(kRegChStatus0 + 4 * 3) >> 16) & 0xff;
  expect(gen1 == ((gen0 + okay) & 0xff), "generation moved from " + std::to_string(gen0) + " to " +
                                             std::to_string(gen1) + " after " + std::to_string(okay) +
                                             " accepted NCO_WRITE commands");
  b.wr(kRegStatus, 2);
  expect((b.rd(kRegStatus) & 2) == 0, "STATUS.CMDQ_FULL not cleared by writing 1");
  b.wr(kRegIrqStatus, 1u << kIrqCmdError);
  expect((b.rd(kRegIrqStatus) & (1u << kIrqCmdError)) == 0, "IRQ_CMD_ERROR not cleared by writing 1");

  // Commands are taken again once there is room
  expect(e.command(kCmdNcoWrite, 3) == kRespOkay, "CMD write refused after the queue drained");
  e.quiesce();
  e.check_readback(3);
  e.stop(3);
  e.stream_disable(1);
  e.feed(200000);
  e.check_readback(2);
  e.finish();
  expect(e.error_seen == 0, "an error record was written for a full command queue");
}

// =============================================================================
// AXI4-Lite write and read pending together
// =============================================================================
void t_axil_order(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 311, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  e.stream_enable(0);
  std::uniform_int_distribution<uint32_t> any;
  unsigned served = 0;
  uint64_t b_first = 0;

  // Write and read of one register: the read returns the written value
  auto pair = [&](uint32_t waddr, uint32_t wdata, uint32_t raddr, uint32_t expect_data, const std::string& what) {
    const Bench::WriteRead r = b.write_read(waddr, wdata, raddr);
    expect(r.bresp == kRespOkay && r.rresp == kRespOkay, what + ": responses " + std::to_string(r.bresp) + ", " +
                                                             std::to_string(r.rresp));
    b.model.reg_write(waddr, wdata);
    expect(!r.rvalid_before_b, what + ": RVALID before the write's response was taken");
    expect(r.rdata == expect_data, what + ": read returned " + hex(r.rdata) + ", the written value is " +
                                       hex(expect_data));
    b_first += r.b_cycle < r.r_cycle;
    ++served;
  };

  for (int k = 0; k < 40; ++k) {
    // Playback runs in the background for half of the pairs
    b.pb_mode = k % 2 ? Bench::PbMode::kRandom : Bench::PbMode::kOff;
    b.pb_limit = ~uint64_t(0);
    // Each written value differs from the one it replaces
    const uint32_t v = any(b.rng) | 1u;
    auto fresh = [&](uint32_t addr, uint32_t mask) {
      const uint32_t old = b.rd(addr);
      return ((v & mask) == (old & mask)) ? (v ^ 2u) : v;
    };
    switch (k % 5) {
      case 0: {
        const uint32_t x = fresh(kRegTickPeriod, ~0u);
        pair(kRegTickPeriod, x, kRegTickPeriod, x, "TICK_PERIOD");
        break;
      }
      case 1: {
        const uint32_t w = kRegShadow0 + 4 * (k % 32);
        const uint32_t x = fresh(w, ~0u);
        pair(w, x, w, x, "SHADOW" + std::to_string(k % 32));
        break;
      }
      case 2: {
        // Bits 10:0 only, so the check does not depend on the newer interrupt bits
        const uint32_t x = fresh(kRegIrqEnable, 0x7ffu) & 0x7ffu;
        pair(kRegIrqEnable, x, kRegIrqEnable, x, "IRQ_ENABLE");
        break;
      }
      case 3: {
        // The high half commits the code memory word that the read then returns
        const uint32_t word = 100 + k;
        b.wr(kRegCodemem + 8 * word, v);
        pair(kRegCodemem + 8 * word + 4, ~v, kRegCodemem + 8 * word, v, "code memory word " + std::to_string(word));
        expect(b.rd(kRegCodemem + 8 * word + 4) == ~v, "code memory high half not written");
        break;
      }
      default: {
        // A write-one-to-clear seen by the read
        b.wr(kRegStatus, 1);
        expect(b.write(kRegCtrl, 0x2) == kRespOkay, "CTRL write");
        b.model.reg_write(kRegCtrl, 0x2);
        expect(b.rd(kRegStatus) & 1, "STATUS.SRC_REFUSED not set by a refused source change");
        pair(kRegStatus, 1, kRegStatus, b.rd(kRegStatus) & ~1u, "STATUS write-one-to-clear");
        break;
      }
    }
  }
  b.pb_mode = Bench::PbMode::kOff;
  b.wr(kRegIrqEnable, 0x7ff);
  std::printf("%u write and read pairs served write first, %llu with the write response in an earlier clock\n",
              served, (unsigned long long)b_first);
  e.stream_disable(0);
  e.finish();
}

// =============================================================================
// Channel started with ticks disabled, six ticks after the enable
// =============================================================================
void t_tick5(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 321, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  Sat owed = gps_sat(3, 0, 21, 400.0, 30.0, 45.0);
  Sat latch = gps_sat(6, 0, 22, -600.0, 90.0, 45.0);
  src.add(owed.sig);
  src.add(latch.sig);
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();

  // Started with ticks disabled, channel 3 takes its next tick when ticks are
  // enabled and latches every tick with channel 6
  align(owed.setup, src, 0, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, owed);
  const uint32_t period = 524288;
  const uint64_t phase = (b.pb_taken + 4096 + 7) & ~uint64_t(7);
  e.ticks(phase, period);
  align(latch.setup, src, 1, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, 0.05);
  start_sat(e, latch);

  for (unsigned k = 0; k <= 5; ++k) {
    const uint64_t tk = phase + k * uint64_t(period);
    e.feed(tk + 16384 - b.pb_taken, Bench::PbMode::kFull, 8ull * period);
    e.quiesce();
    e.drain();
    expect(e.marker_seen == k + 1, std::to_string(e.marker_seen) + " markers after tick " + std::to_string(k));
    expect(read48(b, kRegMarkedLo) == tk && b.rd(kRegMarkedNum) == k,
           "LAST_MARKED does not name tick " + std::to_string(k));
  }

  // Independent of the model: every marker counts both records and names no
  // channel missing or excluded
  unsigned markers = 0;
  for (uint32_t p = 0; p < e.ci[0]; ++p) {
    const uint64_t a = e.ring_base[0] + 64ull * (p & ((1u << e.ring_log2[0]) - 1));
    const uint64_t w0 = b.axi.read64(a);
    if ((w0 & 0xff) != kRecMarker) continue;
    const unsigned written = unsigned((w0 >> 32) & 0xffff);
    const uint64_t missing = b.axi.read64(a + 16);
    const uint64_t excluded = b.axi.read64(a + 32);
    expect(written == 2 && missing == 0 && b.axi.read64(a + 24) == 0 && excluded == 0 && b.axi.read64(a + 40) == 0,
           "marker " + std::to_string(markers) + " counts " + std::to_string(written) + " records, missing " +
               hex(missing) + ", excluded " + hex(excluded));
    ++markers;
  }
  expect(markers == 6, std::to_string(markers) + " markers in the ring");
  e.finish();
}

// =============================================================================
// Review case S2: live input, lanes behind, record path held off
// =============================================================================
void t_s2(Env& e) {
  Bench& b = e.b();
  Opts o;
  o.backpressure = false;
  bringup(e, o);
  b.wr(kRegCtrl, 0x0);
  b.wr(kRegIrqEnable, kIrqAll);
  SignalSource src(b.params, 331, 2.0);
  src.set_random_uniform(true);
  b.rf_source = &src;
  b.feed_model = false;

  // Strobes lost in reset are not instants; the rest reach the core in order
  size_t synced = rf_first_instants(b);

  // Live input at 81.84 Msps until the ring is full
  e.stream_enable(0);
  b.rf_mode = Bench::RfMode::kFull;
  b.run_until([&] { return b.rd(s_reg(0, kSBlock)) >= 166; }, 2000000, "166 blocks of live input");
  b.rf_mode = Bench::RfMode::kOff;
  sync_rf_model(b, synced);
  const uint64_t w = b.model.stream_wblock(0);
  expect(b.rd(s_reg(0, kSBlock)) == uint32_t(w), "S_BLOCK differs from the model's write block");

  // Pairs with many short data integrations, each started 154 to 160 blocks behind
  const int n = std::min(8, b.params.channels);
  for (int k = 0; k < n; ++k) {
    ChanSetup c;
    c.ch = k;
    c.pair = true;
    c.L = 64;
    c.M = 16;
    c.D = 1;
    for (int comp = 0; comp < 2; ++comp) {
      c.lfsr[comp] = gps_ca_program(1 + 2 * k + comp);
      c.sec_base[comp] = 16000;
      c.sec_len[comp] = 1;
    }
    c.code_rate = 0x80000000u;
    c.code_frac = uint32_t(k) << 24;
    c.loop_lock = gps_loop(1024, true, 1, 1, 0, 2);
    c.loop_lock[0] = c.loop_lock[1] = c.loop_lock[2] = 0;
    c.at_block = true;
    c.start_block = uint32_t(w - 154 - (k % 7));
    e.configure(c);
    e.start(c);
    e.prefix_channels.insert(k);
  }

  // The record path is held off for 100 us while the lanes catch up
  b.axi.awready_p = 0.0;
  b.axi.wready_p = 0.0;
  b.rf_mode = Bench::RfMode::kFull;
  b.run(32736);
  b.axi.awready_p = 0.7;
  b.axi.wready_p = 0.8;
  b.run(250000);
  b.rf_mode = Bench::RfMode::kOff;
  sync_rf_model(b, synced);
  e.quiesce();

  // Every channel that is no longer active was stopped by an overrun that was reported
  uint32_t overrun[4] = {};
  for (int k = 0; k < 4; ++k) overrun[k] = b.rd(kRegOverrun0 + 4 * k);
  int stopped = 0;
  for (int k = 0; k < n; ++k) {
    const uint32_t st = b.rd(kRegChStatus0 + 4 * k);
    const bool ov = (overrun[k / 32] >> (k % 32)) & 1;
    if (!(st & 1)) {
      expect(ov && (st & 4), "channel " + std::to_string(k) + " inactive without an overrun reported");
      ++stopped;
    } else {
      expect(!ov, "channel " + std::to_string(k) + " active with its OVERRUN bit set");
    }
  }
  std::printf("channels stopped by overrun: %d of %d\n", stopped, n);
  expect(stopped > 0, "no channel overran with the lanes 154 to 160 blocks behind and the record path held 100 us");
  expect(b.rd(kRegIrqStatus) & (1u << kIrqOverrun), "IRQ_OVERRUN not set");
  expect(b.top->o_irq, "o_irq low with IRQ_OVERRUN pending and enabled");

  // Error records: one per stopped channel, each naming a block past the usable depth
  e.allow_overrun_errors = true;
  e.drain();
  unsigned dispatch = 0, read = 0;
  const uint32_t size = 1u << e.ring_log2[0];
  for (uint32_t p = 0; p < e.ci[0]; ++p) {
    const uint64_t a = e.ring_base[0] + 64ull * (p & (size - 1));
    const uint64_t w0 = b.axi.read64(a);
    if ((w0 & 0xff) != kRecError) continue;
    const unsigned code = unsigned((w0 >> 24) & 0xff);
    const int ch = int((w0 >> 8) & 0xff);
    const uint64_t blk = b.axi.read64(a + 8) & kBlkMask;
    const uint64_t wdet = b.axi.read64(a + 16) & kBlkMask;
    const uint64_t lag = wdet - blk;
    expect(ch < n && ((overrun[ch / 32] >> (ch % 32)) & 1), "error record of channel " + std::to_string(ch) +
                                                                 " without its OVERRUN bit");
    if (code == kErrOverrunDispatch) {
      expect(lag > 160, "ERR_OVERRUN_DISPATCH of channel " + std::to_string(ch) + " with W - b = " +
                            std::to_string(lag));
      ++dispatch;
    } else {
      expect(code == kErrOverrunRead, "error code " + std::to_string(code) + " for channel " + std::to_string(ch));
      expect(lag > 162, "ERR_OVERRUN_READ of channel " + std::to_string(ch) + " with W - b = " + std::to_string(lag));
      ++read;
    }
  }
  std::printf("overrun error records: %u at dispatch, %u at read\n", dispatch, read);
  e.finish();
  expect(e.overrun_errors_seen == unsigned(stopped), std::to_string(e.overrun_errors_seen) +
                                                         " overrun error records for " + std::to_string(stopped) +
                                                         " stopped channels");
  // Channels that kept running wrote every record the model expects
  for (int k = 0; k < n; ++k) {
    if (!((overrun[k / 32] >> (k % 32)) & 1)) {
      expect(b.model.symbols[k].empty(), "channel " + std::to_string(k) + " still active but " +
                                             std::to_string(b.model.symbols[k].size()) + " symbol records short");
    }
  }
}

// =============================================================================
// Core input index against the playback beats taken
// =============================================================================
void t_index(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 341, 2.0);
  src.set_random_uniform(true);
  b.source = &src;
  expect(read48(b, kRegIndexLo) == 0, "INDEX not zero before the first instant");
  for (uint64_t n : {1ull, 2ull, 1000ull, 5000ull}) {
    e.feed(n - b.pb_taken, n > 2 ? Bench::PbMode::kRandom : Bench::PbMode::kFull);
    b.run(50);
    const uint64_t index = read48(b, kRegIndexLo);
    expect(index == n, "INDEX reads " + std::to_string(index) + " after " + std::to_string(n) + " instants taken");
  }
  e.finish();
}

}  // namespace

void add_host_tests(TestMap& r) {
  r["index"] = {t_index, 200000};
  r["cmdq_full"] = {t_cmdq_full, 3000000};
  r["axil_order"] = {t_axil_order, 400000};
  r["tick5"] = {t_tick5, 7000000};
  r["s2"] = {t_s2, 4000000};
}

}  // namespace dgn
