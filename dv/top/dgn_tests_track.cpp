// =============================================================================
// dgn_tests_track.cpp : pull-in, sync and loss-of-lock tests
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <vector>

#include "dgn_lockloop.h"
#include "dgn_testlib.h"

namespace dgn {

namespace {

// =============================================================================
// Pair and single channels with LFSR and memory codes of 64 chips
// =============================================================================
void t_pair_codes(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 341, 2.0);
  src.set_random_uniform(true);
  b.source = &src;
  e.stream_enable(0);
  e.feed(120 * 1024);
  e.quiesce();
  struct Variant {
    bool pair, mem0, mem1, same;
    unsigned L;
    uint32_t rate;
    unsigned chip;
  };
  const Variant v[8] = {{true, false, false, false, 64, 0x80000000u, 0},  {true, true, false, false, 64, 0x80000000u, 0},
                        {true, false, true, false, 64, 0x80000000u, 0},   {true, false, false, true, 64, 0x80000000u, 0},
                        {false, false, false, false, 64, 0x80000000u, 0}, {true, false, false, false, 1023, 0x40000000u, 0},
                        {true, true, true, false, 64, 0x80000000u, 0},    {true, false, false, false, 64, 0x7d000000u, 10}};
  const uint64_t w = b.model.stream_wblock(0);
  for (int k = 0; k < 10 && k < b.params.channels; ++k) {
    ChanSetup c;
    c.ch = k;
    // Channels 8 and 9 repeat channel 0 with 16-period pilot integrations,
    // started 100 blocks behind the write block
    const Variant& x = v[k < 8 ? k : 0];
    c.pair = x.pair;
    c.L = x.L;
    c.memory[0] = x.mem0;
    c.memory[1] = x.mem1;
    c.lfsr[0] = gps_ca_program(3 + k);
    c.lfsr[1] = x.same ? c.lfsr[0] : gps_ca_program(20 + k);
    if (k >= 8) {
      c.M = 16;
      c.at_block = true;
      c.start_block = uint32_t(w - 100 + (k - 8));
    }
    c.mem_base[0] = 4000 + 40 * k;
    c.mem_base[1] = 4020 + 40 * k;
    e.load_bits(c.mem_base[0], random_code(c.L, 700 + k));
    e.load_bits(c.mem_base[1], random_code(c.L, 800 + k));
    c.sec_base[0] = c.sec_base[1] = 16000;
    c.sec_len[0] = c.sec_len[1] = 1;
    c.code_rate = x.rate;
    c.chip = x.chip;
    c.code_frac = uint32_t(k) << 26;
    c.loop_lock = gps_loop(1024, true, 1, 1, 0, 1);
    c.loop_lock[0] = c.loop_lock[1] = c.loop_lock[2] = 0;
    e.configure(c);
    e.start(c);
  }
  e.max_mismatch_report = 64;
  e.feed(16 * 1024);
  e.finish();
}

// =============================================================================
// Correlation sums of channels fed from the RF port
// =============================================================================
void t_rf_sums(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegCtrl, 0x2);
  SignalSource src(b.params, 351, 2.0);
  src.set_random_uniform(true);
  b.rf_source = &src;
  b.feed_model = false;
  size_t synced = rf_first_instants(b);
  e.stream_enable(0);
  run_rf(b, 4 * 1024 * 6, synced);
  start_channels(e, short_code_channels(b.params, uint32_t(b.model.stream_wblock(0) - 4)));
  e.max_mismatch_report = 40;
  run_rf(b, 4 * 1024 * 8, synced);
  e.drain();

  // Replays of the same writes with the instants shifted or I and Q swapped,
  // to tell a misplaced strobe from a wrong sum
  const std::vector<Record> rtl = ring_records(e, 1);
  const size_t first = b.rf_sent.size() - size_t(b.model.index());
  for (int swap = 0; swap < 2; ++swap) {
    for (int shift = -3; shift <= 3; ++shift) {
      Model m(b.params);
      size_t wlog = 0;
      const auto& log = b.model.write_log;
      for (uint64_t k = 0; k < b.model.index(); ++k) {
        while (wlog < log.size() && log[wlog].index <= k) {
          m.reg_write(log[wlog].addr, log[wlog].data);
          ++wlog;
        }
        const int64_t j = int64_t(first) + int64_t(k) + shift;
        std::vector<Sample> x(b.params.streams);
        if (j >= 0 && size_t(j) < b.rf_sent.size()) x = b.rf_sent[size_t(j)];
        if (swap) {
          for (auto& v : x) std::swap(v.i, v.q);
        }
        m.instant(x.data());
      }
      unsigned match = 0, total = 0;
      std::map<int, size_t> next;
      for (const Record& r : rtl) {
        const auto& q = m.symbols[r.channel()];
        size_t& n = next[r.channel()];
        ++total;
        if (n < q.size() && q[n].w == r.w) ++match;
        ++n;
      }
      std::printf("replay shift %+d swap %d: %u of %u symbol records match\n", shift, swap, match, total);
    }
  }
  e.finish();
}

// =============================================================================
// First code loop update against the model over a sweep of code offsets
// =============================================================================
void t_dll_sweep(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 361, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int n = std::min(48, b.params.channels);
  std::vector<Sat> sats;
  for (int k = 0; k < n; ++k) {
    Sat s = gps_sat(k, 0, 1 + k % 24, 300.0 + 37.0 * k, 20.0 * k + 0.3, 46.0);
    src.add(s.sig);
    sats.push_back(s);
  }
  e.stream_enable(0);
  e.feed(2048);
  e.quiesce();
  for (int k = 0; k < n; ++k) {
    Sat& s = sats[k];
    align(s.setup, src, k, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, -0.46 + 0.02 * k);
    s.setup.d1 = k % 3 == 0 ? 512 : (k % 3 == 1 ? 384 : 256);
    start_sat(e, s);
  }
  e.feed(12 * 1024);
  e.quiesce();
  unsigned bad = 0;
  for (int k = 0; k < n; ++k) {
    const auto got = e.readback(k);
    const auto exp = b.model.readback(k);
    const bool ok = got[4] == exp[4] && got[3] == exp[3];
    if (!ok) ++bad;
    std::printf("ch %2d offset %+.2f d1 %4u code rate %08x model %08x %s\n", k, -0.46 + 0.02 * k, sats[k].setup.d1,
                got[4], exp[4], ok ? "" : "DIFFERS");
  }
  std::printf("%u of %d channels differ after 12 blocks\n", bad, n);
  e.finish();
  expect(bad == 0, std::to_string(bad) + " channels' code loops differ from the model");
}

// =============================================================================
// Loss of lock and the fall back to pull-in
// =============================================================================
// Three GPS C/A channels on one stream, at 1,500, -1,100 and 600 Hz, each
// started 20 Hz off with its bit or secondary phase 5 periods off: a data
// channel with bit sync faded by 30 dB, a data channel without bit sync whose
// signal steps by 80 Hz, and a pilot with secondary-code sync faded by 30 dB. Loss of lock needs 30 dumps below
// a threshold on the data channels, so the short drops of a pull-in do not
// declare it, and stage 1 lasts 80 updates so the aided loop settles before
// the FLL leaves. The pilot declares after ten dumps and has 2 Hz of FLL
// assistance, which keeps its stage 2 short. The three ran as three tests of
// the same length and ticks before, and share one run now.
Sat lol_sat(bool bit_sync, int ch, int prn, double doppler_hz, double code_chips) {
  Sat s = gps_sat(ch, 0, prn, doppler_hz, code_chips, 45.0, 20.0);
  std::array<uint32_t, 11>& w = s.setup.loop_lock;
  w[1] = (10u * 256) | ((8u * 256) << 16);               // FLL 10 Hz alone, 8 Hz aiding
  w[3] = (bit_sync ? 0u : 8u) | 16u | (1u << 8) | (4u << 16);
  w[6] = 1023u | (40u << 16) | (80u << 24);
  w[7] = 11469u | (3u << 16) | (4u << 20) | (2u << 24);  // PLI threshold 0.7
  w[9] = (bit_sync ? 1u : 0u) | (4u << 8) | (3u << 16) | (30u << 24);
  return s;
}

// Flags of the channel's measurement records: bit 0 pll_lock, 2 bit_sync, 6 lol
std::vector<unsigned> lol_flags(Env& e, int ch) {
  std::vector<unsigned> out;
  for (const Record& r : ring_records(e, 0)) {
    if (r.type() == kRecMeas && r.channel() == ch) out.push_back(unsigned((r.w[0] >> 24) & 0x7f));
  }
  return out;
}

// Tick records at 215, 343, 471 and 599 ms. The 30 dB fades run from 220 to
// 280 ms, and the step comes at 225 ms, so that no two channels declare their
// loss of lock in one block. After each declaration the channel's CH_STATUS
// must show it and IRQ_LOSS_OF_LOCK must be set, and the interrupt is cleared
// for the next one. The aided loop of stage 2 takes about 200 ms to set
// pll_lock again after the step, so the run goes on to the fourth tick.
void t_lol_fade_step_pilot(Env& e) {
  Bench& b = e.b();
  bringup(e);
  b.wr(kRegIrqEnable, kIrqAll);
  SignalSource src(b.params, 371, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  const int ch_fade = 4, ch_step = 5, ch_pilot = 6;
  const int chans[3] = {ch_fade, ch_step, ch_pilot};
  const char* names[3] = {"faded data channel", "stepped data channel", "faded pilot"};

  // 30 dB fade from 220 to 280 ms on a channel with bit sync
  Sat fade = lol_sat(true, ch_fade, 9, 1500.0, 300.0);
  fade.sig.fade_start = 900000;
  fade.sig.fade_end = 900000 + 245520;
  fade.sig.fade_db = 30.0;
  src.add(fade.sig);

  // Doppler step of 80 Hz at 225 ms on a channel without bit sync
  const double step_from_hz = -1100.0, step_hz = 80.0;
  Sat step = lol_sat(false, ch_step, 11, step_from_hz, 610.0);
  step.sig.step_at = 920700;
  step.sig.doppler_step = step_hz / kFs;
  step.sig.code_step = step_hz / 1540.0 / kFs;
  src.add(step.sig);

  // Pilot with a 20-chip secondary code and secondary-code sync, faded as the
  // data channel
  Sat pilot = lol_sat(false, ch_pilot, 19, 600.0, 870.0);
  pilot.sig.data_bits.clear();
  pilot.sig.secondary[0] = random_code(20, 375);
  pilot.sig.fade_start = 900000;
  pilot.sig.fade_end = 900000 + 245520;
  pilot.sig.fade_db = 30.0;
  std::array<uint32_t, 11>& w = pilot.setup.loop_lock;
  w[1] = (10u * 256) | ((2u * 256) << 16);
  w[3] = 4u | 16u | (1u << 8) | (4u << 16);                // PILOT, LOCK_USE
  w[9] = 2u | (10u << 24);                                  // secondary sync, LOL_COUNT 10
  pilot.setup.sec_base[0] = 3400;
  e.load_bits(3400, pilot.sig.secondary[0]);
  src.add(pilot.sig);

  e.ticks(880000, 524288);
  e.stream_enable(0);
  e.feed(3000);
  e.quiesce();
  Sat* sats[3] = {&fade, &step, &pilot};
  for (int k = 0; k < 3; ++k) {
    Sat& s = *sats[k];
    align(s.setup, src, k, b.model.stream_start(0) + b.model.stream_wblock(0) * 1024, 0.05);
    s.setup.sec0 = (s.setup.sec0 + 5) % 20;
    s.setup.m0 = 0;
    start_sat(e, s);
  }

  // Losses of lock the model declares, by channel, in order
  std::vector<int> declared;
  b.model.on_lock = [&](const Event& ev, const LockState& ls) {
    if (ev.kind == kEvDump && ls.lol_new) declared.push_back(ev.channel);
  };

  // One block at a time from the fades on, and after every block in which
  // the model declared a loss of lock, the RTL's status and interrupt
  const uint64_t end = 2470000;
  size_t checked = 0;
  while (b.pb_taken < end) {
    const uint64_t chunk = b.pb_taken < 890000 ? 890000 - b.pb_taken : 1024;
    e.feed(std::min<uint64_t>(chunk, end - b.pb_taken), Bench::PbMode::kFull, 20000000);
    if (declared.size() == checked) continue;
    expect(declared.size() == checked + 1,
           "losses of lock of two channels in one block of input, so the stimulus failed");
    const int ch = declared[checked++];
    e.quiesce();
    const uint32_t st = b.rd(kRegChStatus0 + 4 * ch);
    const uint32_t irq = b.rd(kRegIrqStatus);
    std::printf("loss of lock of channel %d declared by the model before input index %llu, CH_STATUS %s, "
                "IRQ_STATUS %s\n",
                ch, (unsigned long long)b.pb_taken, hex(st).c_str(), hex(irq).c_str());
    expect(st & 8, "CH_STATUS.LOL of channel " + std::to_string(ch) + " not set after a loss of lock");
    expect(irq & (1u << kIrqLossOfLock),
           "IRQ_LOSS_OF_LOCK not set after a loss of lock of channel " + std::to_string(ch));
    b.wr(kRegIrqStatus, 1u << kIrqLossOfLock);
    expect((b.rd(kRegIrqStatus) & (1u << kIrqLossOfLock)) == 0, "IRQ_LOSS_OF_LOCK not cleared by writing 1");
  }
  e.quiesce();
  std::array<std::array<uint32_t, 16>, 3> rb;
  for (int k = 0; k < 3; ++k) rb[k] = e.readback(chans[k]);
  e.finish();

  for (int k = 0; k < 3; ++k) {
    const size_t n = size_t(std::count(declared.begin(), declared.end(), chans[k]));
    std::printf("%s (channel %d): loss of lock declared %zu times in the model\n", names[k], chans[k], n);
    expect(n >= 1, std::string(names[k]) + ": the model declared no loss of lock, so the stimulus failed");
    const auto f = lol_flags(e, chans[k]);
    expect(f.size() == 4, std::string(names[k]) + ": " + std::to_string(f.size()) +
                              " measurement records, four expected");
    std::printf("%s: record flags by tick: %s %s %s %s\n", names[k], hex(f[0]).c_str(), hex(f[1]).c_str(),
                hex(f[2]).c_str(), hex(f[3]).c_str());
  }

  // Faded data channel: bit sync lost with the lock and found again
  const auto ff = lol_flags(e, ch_fade);
  expect((ff[0] & 0x45) == 0x05, "before the fade: phase lock and bit sync without loss of lock expected");
  expect((ff[1] & 0x44) == 0x40, "after the fade: loss of lock with bit sync not yet found again expected");
  expect((ff[2] & 0x45) == 0x45, "after the fade: phase lock and bit sync found again, loss of lock kept");
  const uint64_t p_fade = true_period(b, src, 0, ch_fade, rb[0], 1023);
  expect(((rb[0][5] >> 16) & 0x3ff) == p_fade % 20, "bit phase not found again after the loss of lock");

  // Stepped channel: lock found again and the carrier on the signal, against
  // the signal itself
  const auto fs = lol_flags(e, ch_step);
  expect((fs[0] & 0x41) == 0x01, "before the step: phase lock without loss of lock expected");
  expect(fs[1] & 0x40, "no loss of lock in the record after the step");
  expect((fs[3] & 0x41) == 0x41, "after the step: phase lock found again, loss of lock kept");
  const Record last = last_meas(e, ch_step);
  const double hz = double(int32_t(uint32_t(last.w[3]))) * kFs / 4294967296.0;
  const double truth = step_from_hz + step_hz;
  std::printf("carrier %.2f Hz at the last tick, signal %.2f Hz\n", hz, truth);
  expect(std::fabs(hz - truth) < 3.0, "carrier rate not within 3 Hz of the signal after the step");

  // Faded pilot: secondary sync lost with the lock and found again
  const auto fp = lol_flags(e, ch_pilot);
  expect((fp[0] & 0x49) == 0x09, "before the fade: phase lock and secondary sync without loss of lock expected");
  expect((fp[1] & 0x40) == 0x40, "after the fade: loss of lock expected");
  expect((fp[2] & 0x49) == 0x49, "after the fade: phase lock and secondary sync found again, loss of lock kept");
  const uint64_t p_pilot = true_period(b, src, 2, ch_pilot, rb[2], 1023);
  expect(((rb[2][5] >> 16) & 0x3ff) == p_pilot % 20, "secondary index not aligned to the signal after the loss of lock");
}

// =============================================================================
// Pull-in and sync: review cases R5 and R9, a lost bit-sync correction and a
// pilot held half a cycle off
// =============================================================================
// Five channels on one stream at 4.092 Msps, each of which was a test of its
// own with the same stream and rate, now sharing one run of 1,260,000
// instants with ticks at 200,000, 724,288 and 1,248,576:
// - R5: a GPS C/A channel with 20 ms data bits and a pair with a 20-chip
//   pilot and 10-chip data secondary code, both pulled in from a handover 60
//   and 80 Hz off with their bit and secondary phases 7 periods off.
// - R9: a pair with 20 ms pilot integrations and 10 ms data symbols, whose
//   symbols must follow the transmitted bits.
// - A bit-sync correction lost to an NCO_WRITE that lands after the
//   declaring dump's block and before the next one, which the lock unit must
//   carry again.
// - A pilot held half a cycle off by its Costas loop, whose carrier steps at
//   the switch to the four-quadrant discriminator.

// Loop and lock settings of the R5 channels
std::array<uint32_t, 11> r5_loop() {
  std::array<uint32_t, 11> w = gps_loop();
  w[0] = (15u * 256) | ((10u * 256) << 16);
  w[1] = (10u * 256) | ((2u * 256) << 16);
  w[2] = (2u * 256) | ((1u * 256) << 16);
  w[3] = 16u | (4u << 8) | (4u << 16);                  // LOCK_USE, four dumps per update
  w[6] = 1023u | (80u << 16) | (20u << 24);
  w[9] = 1u | (6u << 8) | (4u << 16);                   // bit sync
  return w;
}

void t_r5_r9_sync_pending_pilot_half(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 211, 2.0);
  src.set_sample_rate(kFs);
  b.source = &src;
  expect(b.params.channels > 9, "the run needs ten channels");
  const int ch_r9 = 0, ch_ca = 5, ch_sync = 6, ch_half = 7, ch_pair = 9;
  const int sig_ca = 0, sig_pair = 1, sig_sync = 2, sig_half = 3, sig_r9 = 4;

  // R5: GPS C/A with 20 ms data bits, 60 Hz and 0.1 chip off, bit phase unknown
  Sat ca = gps_sat(ch_ca, 0, 7, 1234.0, 100.0, 45.0, 60.0);
  ca.setup.loop_lock = r5_loop();
  src.add(ca.sig);

  // R5: a pair with a 20-chip pilot and 10-chip data secondary code and 10 ms
  // symbols, 80 Hz and 0.1 chip off, secondary phase unknown
  Sat pr;
  {
    SignalSpec& g = pr.sig;
    g.stream = 0;
    g.primary[0] = random_code(1023, 601);
    g.primary[1] = random_code(1023, 602);
    g.secondary[0] = random_code(20, 603);
    g.secondary[1] = random_code(10, 604);
    g.pair = true;
    g.cn0_dbhz = 47.0;
    const double dop = -2100.0;
    g.chips_per_sample = 1.023e6 / kFs * (1.0 + dop / 1176.45e6);
    g.code_phase = 517.3;
    g.doppler = dop / kFs;
    g.carr_phase = 0.7;
    g.data_bits = {1, 1, -1, 1, -1, -1, 1, -1, 1, 1, 1, -1, -1};
    g.data_periods = 10;
    ChanSetup& c = pr.setup;
    c.ch = ch_pair;
    c.pair = true;
    c.L = 1023;
    c.M = 1;
    c.D = 10;
    c.memory[0] = c.memory[1] = true;
    c.mem_base[0] = 3000;
    c.mem_base[1] = 3100;
    c.sec_base[0] = 3200;
    c.sec_base[1] = 3201;
    c.sec_len[0] = 20;
    c.sec_len[1] = 10;
    c.carr_rate = hz_to_rate(dop - 80.0);
    c.code_rate = uint32_t(std::lround(g.chips_per_sample * 4294967296.0));
    c.loop_lock = r5_loop();
    c.loop_lock[3] = 16u | (5u << 8) | (4u << 16);
    c.loop_lock[5] = uint32_t(std::lround(4294967296.0 * 1.023e6 / 1176.45e6));
    c.loop_lock[9] = 2u;                                  // secondary sync
    c.loop_lock[10] = 10;
    src.add(g);
    e.load_bits(3000, g.primary[0]);
    e.load_bits(3100, g.primary[1]);
    e.load_bits(3200, g.secondary[0]);
    e.load_bits(3201, g.secondary[1]);
  }

  // Lost correction: a GPS C/A channel with bit sync, its bit phase 9 periods off
  Sat sy = gps_sat(ch_sync, 0, 13, -900.0, 700.0, 46.0, 5.0);
  sy.setup.loop_lock[9] = 1u | (4u << 8) | (3u << 16);
  src.add(sy.sig);

  // Half a cycle: a pilot with a 20-chip secondary code, its replica half a
  // cycle from the signal with no frequency error
  Sat hf = gps_sat(ch_half, 0, 17, 800.0, 400.0, 45.0);
  hf.sig.data_bits.clear();
  hf.sig.secondary[0] = random_code(20, 395);
  {
    ChanSetup& c = hf.setup;
    c.sec_base[0] = 3300;
    std::array<uint32_t, 11>& w = c.loop_lock;
    w[1] = 10u * 256;                                       // FLL 10 Hz alone, no aiding
    w[3] = 4u | 16u | (4u << 8) | (4u << 16);               // PILOT, LOCK_USE, four dumps per update
    w[6] = 1023u | (20u << 16) | (40u << 24);
    w[9] = 2u;                                              // secondary sync
    e.load_bits(3300, hf.sig.secondary[0]);
  }
  src.add(hf.sig);

  // R9: a pair with 20 ms pilot integration and 10 ms data symbols
  Sat r9;
  {
    SignalSpec& g = r9.sig;
    g.stream = 0;
    g.primary[0] = random_code(1023, 501);
    g.primary[1] = random_code(1023, 502);
    g.secondary[0] = random_code(20, 503);
    g.secondary[1] = random_code(10, 504);
    g.pair = true;
    g.cn0_dbhz = 52.0;
    g.chips_per_sample = 0.25;
    g.code_phase = 0.0;
    g.doppler = 0.0;
    g.data_bits = {1, -1, -1, 1, -1, 1, 1, 1, -1, -1, 1, -1, 1, -1};
    g.data_periods = 10;
    ChanSetup& c = r9.setup;
    c.ch = ch_r9;
    c.pair = true;
    c.L = 1023;
    c.M = 20;
    c.D = 10;
    c.memory[0] = c.memory[1] = true;
    c.mem_base[0] = 3500;
    c.mem_base[1] = 3600;
    c.sec_base[0] = 3700;
    c.sec_base[1] = 3701;
    c.sec_len[0] = 20;
    c.sec_len[1] = 10;
    c.code_rate = kCodeRate4;
    c.loop_lock = gps_loop(4092, true, 2, 2, 0, 10);
    c.loop_lock[3] |= 4u;
    e.load_bits(3500, g.primary[0]);
    e.load_bits(3600, g.primary[1]);
    e.load_bits(3700, g.secondary[0]);
    e.load_bits(3701, g.secondary[1]);
    src.add(g);
  }

  e.ticks(200000, 524288);
  e.stream_enable(0);
  e.feed(3000);
  e.quiesce();
  const uint64_t n0 = b.model.stream_start(0);
  const uint64_t start = n0 + b.model.stream_wblock(0) * 1024;
  align(ca.setup, src, sig_ca, start, 0.1);
  ca.setup.sec0 = (ca.setup.sec0 + 7) % 20;
  ca.setup.m0 = 0;
  ChanSetup& c = pr.setup;
  align(c, src, sig_pair, start, -0.1);
  // The host guesses one period count for every index of the pair
  c.sec0 = (c.sec0 + 7) % 20;
  c.sec1 = c.sec0 % 10;
  c.m0 = 0;
  c.m1 = c.sec0 % 10;
  align(sy.setup, src, sig_sync, start, 0.05);
  sy.setup.sec0 = (sy.setup.sec0 + 9) % 20;
  sy.setup.m0 = 0;
  align(hf.setup, src, sig_half, start, 0.05);
  hf.setup.sec0 = (hf.setup.sec0 + 7) % 20;
  hf.setup.m0 = 0;
  const double ph = src.carrier_cycles(sig_half, double(start)) + 0.5;
  hf.setup.carr_phase = uint32_t(uint64_t(std::floor((ph - std::floor(ph)) * 4294967296.0)));
  align(r9.setup, src, sig_r9, start);
  for (Sat* s : {&ca, &pr, &sy, &hf, &r9}) start_sat(e, *s);

  // R5: corrections the model declares for the pair, which must undo the
  // 7-period offset. Lost correction: the declaring dump, then dumps that
  // carry it again.
  std::vector<unsigned> deltas;
  unsigned declared = 0, carried = 0;
  bool synced = false;
  b.model.on_lock = [&](const Event& ev, const LockState& ls) {
    if (ev.kind != kEvDump || !ls.sync_valid) return;
    if (ev.channel == ch_pair) deltas.push_back(ls.sync_delta);
    if (ev.channel == ch_sync) {
      if (synced) {
        ++carried;
      } else {
        ++declared;
        synced = true;
      }
    }
  };

  // Half a cycle: carrier phase error of every pilot dump in the model before
  // input index 820,000, and the stage it met
  const SpecLoop* loop = dynamic_cast<const SpecLoop*>(b.model.loop());
  expect(loop != nullptr, "model without the loop processor of the specification");
  std::vector<double> err;
  std::vector<unsigned> stage;
  b.model.on_event = [&](const Event& ev) {
    if (ev.channel != ch_half || ev.kind != kEvDump || ev.partial) return;
    const double n = double(n0 + ev.sidx);
    if (n >= 820000.0) return;
    double x = src.carrier_cycles(sig_half, n) - (double(ev.carr_cycles) + double(ev.carr_phase) / 4294967296.0);
    x -= std::floor(x + 0.5);
    err.push_back(x);
    stage.push_back(loop->stage(ch_half));
  };

  // Lost correction: one block at a time until bit sync is declared, then an
  // NCO_WRITE lands after the declaring dump's block and before the next one
  for (int k = 0; k < 1000 && !declared; ++k) {
    e.feed(n0 + (b.model.stream_wblock(0) + 1) * 1024 - b.pb_taken);
  }
  expect(declared == 1, "bit sync not declared within 1,000 blocks");
  b.run(100);
  const auto ctx = b.model.readback(ch_sync);
  const uint32_t gen = (b.rd(kRegChStatus0 + 4 * ch_sync) >> 16) & 0xff;
  e.nco_write(ch_sync, ctx[2], ctx[4], 0);

  // Up to just past tick 2 at 1,248,576, the last tick the checks read
  e.feed(1260000 - b.pb_taken, Bench::PbMode::kFull, 20000000);
  e.quiesce();
  for (int ch : {ch_ca, ch_pair, ch_half}) e.check_readback(ch);
  const auto rb_ca = e.readback(ch_ca);
  const auto rb_pair = e.readback(ch_pair);
  const auto rb_sync = e.readback(ch_sync);
  const auto rb_half = e.readback(ch_half);
  e.drain();
  e.finish();

  // R5: sync, lock and the corrected indices against the signal itself
  const Record rc = last_meas(e, ch_ca), rp = last_meas(e, ch_pair);
  std::printf("R5 last records: C/A flags %llx, pair flags %llx\n", (unsigned long long)((rc.w[0] >> 24) & 0x3f),
              (unsigned long long)((rp.w[0] >> 24) & 0x3f));
  const uint64_t p_ca = true_period(b, src, sig_ca, ch_ca, rb_ca, 1023);
  const uint64_t p_pair = true_period(b, src, sig_pair, ch_pair, rb_pair, 1023);
  const unsigned sec0_ca = (rb_ca[5] >> 16) & 0x3ff;
  const unsigned sec0 = (rb_pair[5] >> 16) & 0x3ff, sec1 = rb_pair[6] & 0x3ff, m1 = (rb_pair[6] >> 24) & 31;
  std::printf("R5 C/A secondary index %u, signal %llu; pair %u, %u, m1 %u, signal %llu, %llu, %llu\n", sec0_ca,
              (unsigned long long)(p_ca % 20), sec0, sec1, m1, (unsigned long long)(p_pair % 20),
              (unsigned long long)(p_pair % 10), (unsigned long long)(p_pair % 10));
  expect((rc.w[0] >> 26) & 1, "R5: C/A channel never declared bit sync");
  expect((rc.w[0] >> 24) & 1, "R5: C/A channel not in phase lock at the last tick");
  expect(sec0_ca == p_ca % 20, "R5: C/A secondary index does not follow the data bits after bit sync");
  std::printf("R5 pair corrections:");
  for (unsigned d : deltas) std::printf(" %u", d);
  std::printf("\n");
  expect(!deltas.empty(), "R5: model never declared secondary sync on the pair");
  for (unsigned d : deltas) {
    expect(d == 13, "R5: pair correction " + std::to_string(d) + ", 13 expected for an index 7 ahead");
  }
  expect((rp.w[0] >> 24) & 1, "R5: pair not in phase lock at the last tick");
  expect((rp.w[0] >> 27) & 1, "R5: pair never declared secondary sync");
  expect(sec0 == p_pair % 20 && sec1 == p_pair % 10 && m1 == p_pair % 10,
         "R5: pair indices not aligned to the signal's secondary codes and symbols");

  // R9: symbols against the transmitted bits
  unsigned good = 0, total = 0, seen = 0;
  for (const Record& r : e.symbol_log) {
    if (r.channel() != ch_r9) continue;
    if (seen++ < 3) continue;
    const uint64_t first = r.w[1];
    const double chips = src.code_chips(sig_r9, double(first + n0)) + 1.0;
    const uint64_t period = uint64_t(chips / 1023.0);
    const int bit = r9.sig.data_bits[(period / 10) % r9.sig.data_bits.size()];
    const int32_t si = int32_t(uint32_t(r.w[2]));
    ++total;
    if ((si > 0) == (bit > 0)) ++good;
  }
  std::printf("R9 symbols matching transmitted bits: %u of %u (sign ambiguity allowed)\n", good, total);
  expect(seen >= 18, "R9: too few symbols");
  expect(good == total || good == 0, "R9: symbols do not follow the transmitted bits");

  // Lost correction carried again
  const uint64_t p_sync = true_period(b, src, sig_sync, ch_sync, rb_sync, 1023);
  std::printf("lost correction declared %u and carried again %u times; generation %u then %u; secondary index "
              "%u, signal %llu\n",
              declared, carried, gen, (rb_sync[10] >> 16) & 0xff, (rb_sync[5] >> 16) & 0x3ff,
              (unsigned long long)(p_sync % 20));
  expect(carried >= 1, "the model never carried the lost correction, so the stimulus failed");
  expect(((rb_sync[10] >> 16) & 0xff) == ((gen + 1) & 0xff), "NCO_WRITE did not raise the generation by one");
  expect(((rb_sync[5] >> 16) & 0x3ff) == p_sync % 20,
         "secondary index not aligned to the data bits after the lost correction");

  // Half a cycle: held in stage 1, on the signal after the switch
  size_t sw = 0;
  while (sw < stage.size() && stage[sw] < 2) ++sw;
  double held = 0.0, worst = 0.0;
  unsigned n_held = 0;
  for (size_t k = 0; k < sw; ++k) {
    if (stage[k] == 1) {
      held += std::fabs(err[k]);
      ++n_held;
    }
  }
  held = n_held ? held / n_held : 0.0;
  for (size_t k = sw + 20; k < err.size(); ++k) worst = std::max(worst, std::fabs(err[k]));
  const uint64_t block = rb_half[8] | (uint64_t(rb_half[9]) << 32);
  double end = src.carrier_cycles(sig_half, double(n0 + block * 1024)) -
               (double(rb_half[1]) + double(rb_half[0]) / 4294967296.0);
  end -= std::floor(end + 0.5);
  const Record last = last_meas(e, ch_half);
  std::printf("half a cycle: stage 2 at dump %zu of %zu, mean |phase| %.3f cycle in stage 1, worst %.3f from 20 "
              "dumps after, %.3f at the readback, flags %s\n",
              sw, err.size(), held, worst, end, hex((last.w[0] >> 24) & 0x7f).c_str());
  expect(sw > 0 && sw + 40 < err.size(), "the pilot did not reach stage 2 with 40 dumps to spare");
  expect(held > 0.4, "the Costas loop did not hold half a cycle in stage 1, so the stimulus failed");
  expect(worst < 0.1, "carrier phase more than 0.1 cycle from the signal after the switch");
  expect(std::fabs(end) < 0.1, "readback carrier phase more than 0.1 cycle from the signal");
  expect(((last.w[0] >> 24) & 0x9) == 0x9, "phase lock and secondary sync expected at the last tick");
  const uint64_t p_half = true_period(b, src, sig_half, ch_half, rb_half, 1023);
  expect(((rb_half[5] >> 16) & 0x3ff) == p_half % 20, "secondary index not aligned to the signal");
}

}  // namespace

void add_track_tests(TestMap& r) {
  r["r5_r9_sync_pending_pilot_half"] = {t_r5_r9_sync_pending_pilot_half, 8000000};
  r["lol_fade_step_pilot"] = {t_lol_fade_step_pilot, 8000000};
  r["rf_sums"] = {t_rf_sums, 2000000};
  r["dll_sweep"] = {t_dll_sweep, 3000000};
  r["pair_codes"] = {t_pair_codes, 2000000};
}

}  // namespace dgn
