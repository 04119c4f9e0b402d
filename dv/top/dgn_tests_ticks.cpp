// =============================================================================
// dgn_tests_ticks.cpp : channel starts with ticks disabled
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <string>

#include "dgn_testlib.h"

namespace dgn {
namespace {

void expect_no_tick(Env& e, int ch) {
  const auto w = e.readback(ch);
  expect(w[12] == 0xffffffffu && w[13] == 0xffffu && w[14] == 0,
         "channel " + std::to_string(ch) + " started with ticks disabled reads next tick " + hex(w[13]) + " " +
             hex(w[12]) + " number " + hex(w[14]) + ", expected all ones and zero");
}

// Channel 0 starts before ticks are ever enabled, channel 1 with ticks
// enabled after tick 0 has arrived, and channel 2 after ticks are disabled
// again, when the time base's next tick number is no longer zero.
void t_start_ticks_off(Env& e) {
  Bench& b = e.b();
  bringup(e);
  SignalSource src(b.params, 23, 2.0);
  src.set_sample_rate(kFs);
  Sat sats[3] = {gps_sat(0, 0, 3, 1100.0, 50.0), gps_sat(1, 0, 9, -800.0, 400.0),
                 gps_sat(2, 0, 17, 2400.0, 700.0)};
  for (auto& s : sats) src.add(s.sig);
  b.source = &src;
  e.load_bits(16000, std::vector<uint8_t>(64, 0));

  // The stream starts after the reset value of TICK_PHASE, so the time base's
  // next tick lies before the stream start
  e.feed(2000);
  e.quiesce();
  e.stream_enable(0);
  e.feed(3000);
  e.quiesce();
  const uint64_t n0 = b.model.stream_start(0);
  const uint64_t w = b.model.stream_wblock(0);
  for (int k = 0; k < 3; ++k) align(sats[k].setup, src, k, n0 + w * 1024, 0.1);

  start_sat(e, sats[0]);
  e.feed(4096);
  e.quiesce();
  expect_no_tick(e, 0);

  const uint64_t phase = (core_index(b) + 2048) & ~uint64_t(7);
  e.ticks(phase, 524288);
  e.feed(4096);
  e.quiesce();
  start_sat(e, sats[1]);
  b.wr(kRegTbCtrl, 0);
  start_sat(e, sats[2]);
  e.feed(4096);
  e.quiesce();
  expect_no_tick(e, 0);
  expect_no_tick(e, 2);
  const auto w1 = e.readback(1);
  expect(w1[14] == 1, "channel 1 started after tick 0 reads next tick number " + hex(w1[14]) + ", expected 1");
  for (int k = 0; k < 3; ++k) {
    const auto r = e.readback(k);
    std::printf("channel %d next tick %04x_%08x number %u\n", k, r[13], r[12], r[14]);
    e.check_readback(k);
  }
  e.finish();
  expect(e.mismatches == 0, std::to_string(e.mismatches) + " mismatches against the model");
}

struct Register {
  Register() { extra_tests()["start_ticks_off"] = {t_start_ticks_off, 3000000}; }
} register_tick_tests;

}  // namespace
}  // namespace dgn
