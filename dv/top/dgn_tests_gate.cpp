// =============================================================================
// dgn_tests_gate.cpp : top-level test of the build with unit netlists
// =============================================================================
#include <algorithm>

#include "dgn_testlib.h"

namespace dgn {
namespace {

// One channel on the playback port, from bring-up to two measurement records
void t_gate_channel(Env& e) {
  Bench& b = e.b();
  bringup(e);

  SignalSource src(b.params, 47, 2.0);
  src.set_sample_rate(kFs);
  Sat s = gps_sat(std::min(9, b.params.channels - 1), 0, 19, -2250.0, 611.5, 44.0);
  src.add(s.sig);
  b.source = &src;

  // Ticks at 24,000 and 548,288 instants
  e.ticks(24000, 524288);
  e.stream_enable(0);
  e.feed(4000);
  e.quiesce();
  const uint64_t first = b.model.stream_start(0);
  const uint64_t block = b.model.stream_wblock(0);
  expect(b.rd(s_reg(0, kSStartLo)) == uint32_t(first), "S_START differs from the model");

  align(s.setup, src, 0, first + block * 1024, 0.25);
  s.setup.carr_rate = hz_to_rate(-2250.0 - 8.0);
  start_sat(e, s);
  e.feed(16384);
  e.quiesce();
  e.check_readback(s.setup.ch);

  e.feed(560000 - 20384);
  e.quiesce();
  e.check_readback(s.setup.ch);
  e.finish();
  expect(e.meas_seen >= 2, "fewer than two measurement records");
}

struct Register {
  Register() { extra_tests()["gate_channel"] = {t_gate_channel, 6000000}; }
} register_gate_tests;

}  // namespace
}  // namespace dgn
