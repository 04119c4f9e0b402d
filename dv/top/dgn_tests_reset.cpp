// =============================================================================
// dgn_tests_reset.cpp : power-up, reset and initial-state tests
// =============================================================================
#include <array>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "dgn_acq_harness.h"
#include "dgn_testlib.h"
#include "verilated.h"

namespace dgn {
namespace {

// =============================================================================
// Power-up sequences
// =============================================================================
// Both resets are held for the specification's minimum of eight clocks of the
// slower clock, which is always the sample clock, and released together or
// kStagger sample clocks apart in either order.
constexpr uint64_t kMinReset = 8;
constexpr uint64_t kStagger  = 3;
constexpr int      kSeeds    = 8;
constexpr unsigned kReport   = 40;

enum class Order { kTogether, kCoreFirst, kSampleFirst };
const Order kOrders[] = {Order::kTogether, Order::kCoreFirst, Order::kSampleFirst};

const char* order_name(Order o) {
  switch (o) {
    case Order::kTogether: return "together";
    case Order::kCoreFirst: return "core first";
    case Order::kSampleFirst: return "sample first";
  }
  return "?";
}

// The harness clocks, and a slower sample clock at a ratio that is no integer
struct Ratio {
  const char* name;
  uint64_t    period_ps;
};
const Ratio kRatios[] = {{"sample 12,219 ps", 12219}, {"sample 19,858 ps", 19858}};

struct PowerUp {
  uint64_t core_release = 0;      // core edges seen in reset
  uint64_t sample_release = 0;    // sample edges seen in reset
};

// The bench asserts both resets before the first edge
PowerUp power_up(Bench& b, Order o) {
  expect(b.cycle == 0 && b.scycle == 0 && b.in_core_reset() && b.in_sample_reset(),
         "power-up on a model that has already been clocked");
  PowerUp p;
  auto release_core = [&] {
    b.core_reset(false);
    p.core_release = b.cycle;
  };
  auto release_sample = [&] {
    b.sample_reset(false);
    p.sample_release = b.scycle;
  };
  b.run_samples(kMinReset);
  switch (o) {
    case Order::kTogether:
      release_core();
      release_sample();
      break;
    case Order::kCoreFirst:
      release_core();
      b.run_samples(kStagger);
      release_sample();
      break;
    case Order::kSampleFirst:
      release_sample();
      b.run_samples(kStagger);
      release_core();
      break;
  }
  return p;
}

// Initial-state seed of the run, from +verilator+seed
int base_seed() { return Verilated::threadContextp()->randSeed(); }

// A further model with its own initial state, clock ratio and time of the
// first sample clock edge
std::unique_ptr<Bench> fresh_bench(Bench& main, int init_seed, const Ratio& r, uint64_t first_edge_ps,
                                   uint64_t watchdog) {
  auto b = std::make_unique<Bench>(main.argc, main.argv, 1, init_seed);
  b->name = main.name;
  b->watchdog = watchdog;
  b->sample_clock(r.period_ps, first_edge_ps);
  return b;
}

std::string where(int seed, Order o, const Ratio& r) {
  return "seed " + std::to_string(seed) + ", " + order_name(o) + ", " + r.name;
}

// =============================================================================
// Outputs
// =============================================================================
using Outputs = std::array<uint64_t, 4>;

// Payload outputs name the valid that qualifies them
struct OutputNames {
  const char* name;
  int word, lsb, width;
  const char* valid = nullptr;
};
const OutputNames kOutputs[] = {
    {"o_pps", 0, 0, 1},
    {"o_pb_ready", 0, 1, 1},
    {"o_axil_awready", 0, 2, 1},
    {"o_axil_wready", 0, 3, 1},
    {"o_axil_bvalid", 0, 4, 1},
    {"o_axil_bresp", 0, 5, 2, "o_axil_bvalid"},
    {"o_axil_arready", 0, 7, 1},
    {"o_axil_rvalid", 0, 8, 1},
    {"o_axil_rresp", 0, 9, 2, "o_axil_rvalid"},
    {"o_axi_awvalid", 0, 11, 1},
    {"o_axi_awid", 0, 12, 4},
    {"o_axi_awlen", 0, 16, 8, "o_axi_awvalid"},
    {"o_axi_awsize", 0, 24, 3},
    {"o_axi_awburst", 0, 27, 2},
    {"o_axi_awcache", 0, 29, 4},
    {"o_axi_awprot", 0, 33, 3},
    {"o_axi_wvalid", 0, 36, 1},
    {"o_axi_wstrb", 0, 37, 8},
    {"o_axi_wlast", 0, 45, 1, "o_axi_wvalid"},
    {"o_axi_bready", 0, 46, 1},
    {"o_irq", 0, 47, 1},
    {"o_axil_rdata", 1, 0, 32, "o_axil_rvalid"},
    {"o_axi_awaddr", 2, 0, 40, "o_axi_awvalid"},
    {"o_axi_wdata", 3, 0, 64, "o_axi_wvalid"}};

uint64_t field(const Outputs& o, const OutputNames& f) {
  const uint64_t m = f.width == 64 ? ~uint64_t(0) : (uint64_t(1) << f.width) - 1;
  return (o[f.word] >> f.lsb) & m;
}

uint64_t field(const Outputs& o, const char* name) {
  for (const auto& f : kOutputs) {
    if (!std::strcmp(f.name, name)) return field(o, f);
  }
  fail(std::string("no output ") + name);
}

Outputs outputs(const Vdgn_top& t) {
  Outputs o{};
  o[0] = uint64_t(t.o_pps) | uint64_t(t.o_pb_ready) << 1 | uint64_t(t.o_axil_awready) << 2 |
         uint64_t(t.o_axil_wready) << 3 | uint64_t(t.o_axil_bvalid) << 4 | uint64_t(t.o_axil_bresp) << 5 |
         uint64_t(t.o_axil_arready) << 7 | uint64_t(t.o_axil_rvalid) << 8 | uint64_t(t.o_axil_rresp) << 9 |
         uint64_t(t.o_axi_awvalid) << 11 | uint64_t(t.o_axi_awid) << 12 | uint64_t(t.o_axi_awlen) << 16 |
         uint64_t(t.o_axi_awsize) << 24 | uint64_t(t.o_axi_awburst) << 27 | uint64_t(t.o_axi_awcache) << 29 |
         uint64_t(t.o_axi_awprot) << 33 | uint64_t(t.o_axi_wvalid) << 36 | uint64_t(t.o_axi_wstrb) << 37 |
         uint64_t(t.o_axi_wlast) << 45 | uint64_t(t.o_axi_bready) << 46 | uint64_t(t.o_irq) << 47;
  o[1] = t.o_axil_rdata;
  o[2] = t.o_axi_awaddr;
  o[3] = t.o_axi_wdata;
  return o;
}

// Outputs that differ, payloads only where their valid is high in both
std::string differing(const Outputs& a, const Outputs& b, bool payload_idle = true) {
  std::string s;
  for (const auto& f : kOutputs) {
    if (f.valid && !payload_idle && !(field(a, f.valid) && field(b, f.valid))) continue;
    const uint64_t x = field(a, f), y = field(b, f);
    if (x != y) s += std::string(s.empty() ? "" : ", ") + f.name + " " + hex(x) + " against " + hex(y);
  }
  return s;
}

// Payload outputs that differ while their valid is low
std::set<std::string> idle_payload(const Outputs& a, const Outputs& b) {
  std::set<std::string> out;
  for (const auto& f : kOutputs) {
    if (f.valid && (!field(a, f.valid) || !field(b, f.valid)) && field(a, f) != field(b, f)) out.insert(f.name);
  }
  return out;
}

// Checks every output after each edge of either clock. Quiet means that no
// bus request, record, interrupt, pulse or playback acceptance may come out,
// which holds from power-up until the test programs the block.
class OutputWatch {
 public:
  OutputWatch(Bench& b, std::vector<std::string>& problems, std::string tag)
      : b_(b), problems_(problems), tag_(std::move(tag)), bursts_(b.axi.bursts + b.axi.writebacks) {
    b_.on_core_edge = [this] { core_edge(); };
    b_.on_sample_edge = [this] { sample_edge(); };
  }
  ~OutputWatch() {
    b_.on_core_edge = nullptr;
    b_.on_sample_edge = nullptr;
  }

  bool quiet = true;
  bool record = false;
  std::vector<Outputs> trace;        // after each core edge out of reset while recording
  unsigned count = 0;                // problems found by this watch

 private:
  void problem(const std::string& what) {
    if (count++ < 4) problems_.push_back(tag_ + ": " + what + " at core cycle " + std::to_string(b_.cycle));
  }

  void core_edge() {
    const Vdgn_top& t = *b_.top;
    if (b_.in_core_reset()) {
      if (t.o_pb_ready || t.o_axil_awready || t.o_axil_wready || t.o_axil_arready || t.o_axi_awvalid ||
          t.o_axi_wvalid) {
        problem("a port is open during the core reset (" + differing(outputs(t), Outputs{}) + ")");
      }
    }
    // Fixed fields of the AXI4 master
    std::string fixed;
    auto field = [&](const char* n, uint64_t got, uint64_t want) {
      if (got != want) fixed += std::string(fixed.empty() ? "" : ", ") + n + " " + hex(got);
    };
    field("o_axi_awid", t.o_axi_awid, 0);
    field("o_axi_awsize", t.o_axi_awsize, 3);
    field("o_axi_awburst", t.o_axi_awburst, 1);
    field("o_axi_awcache", t.o_axi_awcache, 3);
    field("o_axi_awprot", t.o_axi_awprot, 0);
    field("o_axi_wstrb", t.o_axi_wstrb, 0xff);
    if (!fixed.empty()) problem("fixed AXI4 fields differ from the specification: " + fixed);
    if (quiet && !b_.in_core_reset()) {
      if (t.o_axi_awvalid || t.o_axi_wvalid) problem("bus request before any ring was programmed");
      if (t.o_irq) problem("o_irq high before any interrupt was enabled");
      if (t.o_pb_ready) problem("o_pb_ready high with CTRL.SOURCE at its reset value");
      if (b_.axi.bursts + b_.axi.writebacks != bursts_) problem("burst written before any ring was programmed");
    }
    if (record && !b_.in_core_reset() && !b_.in_sample_reset()) trace.push_back(outputs(t));
  }

  void sample_edge() {
    if (quiet && !b_.in_sample_reset() && !b_.in_core_reset() && b_.top->o_pps) {
      problem("o_pps high before 1PPS was enabled");
    }
  }

  Bench& b_;
  std::vector<std::string>& problems_;
  std::string tag_;
  uint64_t bursts_;
};

// =============================================================================
// Register values after reset
// =============================================================================
// kValue: the specification gives the value. kStable: no value is given, so
// the value must not depend on the initial state and must equal the one read
// after power-up. kTest: the test checks it, because it follows the inputs.
enum class Rule { kValue, kStable, kTest };

struct RegSpec {
  uint32_t    addr;
  std::string name;
  Rule        rule;
  uint32_t    value = 0;
  int         resp = kRespOkay;
};

std::vector<RegSpec> reset_map(const Params& p) {
  std::vector<RegSpec> m;
  auto v = [&](uint32_t a, const std::string& n, uint32_t value = 0) { m.push_back({a, n, Rule::kValue, value}); };
  auto s = [&](uint32_t a, const std::string& n) { m.push_back({a, n, Rule::kStable}); };
  auto t = [&](uint32_t a, const std::string& n) { m.push_back({a, n, Rule::kTest}); };

  // The high halves come first: zero until their low half is read
  v(kRegIndexHi, "INDEX_HI");
  v(kRegUtilBusyHi, "UTIL_BUSY_HI");
  v(kRegUtilElapHi, "UTIL_ELAP_HI");
  v(kRegPpsIdxHi, "PPS_INDEX_HI");

  v(kRegId, "ID", 0x44474E31);
  v(kRegParams, "PARAMS", (uint32_t(p.channels) & 0xff) | (uint32_t(p.streams) << 8) |
                              (uint32_t(p.sample_bits) << 12) |
                              (uint32_t(std::lround(std::log2(p.fft_max))) << 16));
  v(0x0007C, "VERSION", 0x00010000);
  v(kRegCtrl, "CTRL", 0x2);
  t(kRegStatus, "STATUS");
  t(kRegIndexLo, "INDEX_LO");
  t(kRegOffsetLo, "OFFSET_LO");
  t(kRegOffsetHi, "OFFSET_HI");
  v(kRegUtilBusyLo, "UTIL_BUSY_LO");
  v(kRegUtilBusyHi, "UTIL_BUSY_HI");
  t(kRegUtilElapLo, "UTIL_ELAP_LO");
  v(kRegIrqStatus, "IRQ_STATUS");
  v(kRegIrqEnable, "IRQ_ENABLE");
  for (int k = 0; k < 4; ++k) v(kRegOverrun0 + 4 * k, "OVERRUN" + std::to_string(k));
  for (int k = 0; k < 4; ++k) v(kRegActive0 + 4 * k, "ACTIVE" + std::to_string(k));
  for (int st = 0; st < p.streams; ++st) {
    const std::string n = " of stream " + std::to_string(st);
    v(s_reg(st, kSCtrl), "S_CTRL" + n);
    v(s_reg(st, kSMixRate), "S_MIX_RATE" + n);
    v(s_reg(st, kSMixPhase), "S_MIX_PHASE" + n);
    s(s_reg(st, kSStartLo), "S_START_LO" + n);
    s(s_reg(st, kSStartHi), "S_START_HI" + n);
    s(s_reg(st, kSBlock), "S_BLOCK" + n);
    v(s_reg(st, kSStatus), "S_STATUS" + n);
  }
  for (int r = 0; r < 3; ++r) {
    const std::string n = " of ring " + std::to_string(r);
    v(r_reg(r, kRBaseLo), "R_BASE_LO" + n);
    v(r_reg(r, kRBaseHi), "R_BASE_HI" + n);
    v(r_reg(r, kRSize), "R_SIZE_LOG2" + n);
    v(r_reg(r, kRCtrl), "R_CTRL" + n);
    s(r_reg(r, kRPi), "R_PI" + n);
    v(r_reg(r, kRCi), "R_CI" + n);
    v(r_reg(r, kRWbLo), "R_WB_LO" + n);
    v(r_reg(r, kRWbHi), "R_WB_HI" + n);
    v(r_reg(r, kRStatus), "R_STATUS" + n, Model::kRStatusIdle);
    v(r_reg(r, kRDrops), "R_DROPS" + n);
  }
  v(kRegTbCtrl, "TB_CTRL");
  v(kRegTickPeriod, "TICK_PERIOD");
  v(kRegTickPhLo, "TICK_PHASE_LO");
  v(kRegTickPhHi, "TICK_PHASE_HI");
  s(kRegMarkedLo, "MARKED_LO");
  s(kRegMarkedHi, "MARKED_HI");
  s(kRegMarkedNum, "MARKED_NUM");
  v(kRegPpsCtrl, "PPS_CTRL");
  v(kRegPpsPeriod, "PPS_PERIOD");
  v(kRegPpsWidth, "PPS_WIDTH");
  v(kRegPpsPhLo, "PPS_PHASE_LO");
  v(kRegPpsPhHi, "PPS_PHASE_HI");
  s(kRegPpsIdxLo, "PPS_INDEX_LO");
  v(kRegPpsStatus, "PPS_STATUS");
  for (int k = 0; k < 32; ++k) v(kRegShadow0 + 4 * k, "SHADOW" + std::to_string(k));
  v(kRegCmdqStatus, "CMDQ_STATUS", 0x100);
  s(kRegRbStatus, "RB_STATUS");
  for (int k = 0; k < 16; ++k) s(kRegRb0 + 4 * k, "RB" + std::to_string(k));
  for (int c = 0; c < p.channels; ++c) v(kRegChStatus0 + 4 * c, "CH_STATUS of channel " + std::to_string(c));
  for (int st = 0; st < p.streams; ++st) {
    const std::string n = " of stream " + std::to_string(st);
    v(blank_reg(st, kBlankCtrl), "BLANK_CTRL" + n);
    v(blank_reg(st, kBlankExt), "BLANK_EXT" + n);
    v(blank_reg(st, kBlankCount), "BLANK_COUNT" + n);
    v(hist_reg(st, kHistCtrl), "HIST_CTRL" + n);
    v(hist_reg(st, kHistStatus), "HIST_STATUS" + n);
    s(hist_reg(st, kHistStart), "HIST_START" + n);
    s(hist_reg(st, kHistNeg), "HIST_NEG" + n);
    for (int k = 0; k < 4; ++k) s(hist_reg(st, kHistI0 + 4 * k), "HIST_I" + std::to_string(k) + n);
    for (int k = 0; k < 4; ++k) s(hist_reg(st, kHistQ0 + 4 * k), "HIST_Q" + std::to_string(k) + n);
  }
  const char* acq_names[] = {"ACQ_CTRL", "ACQ_K", "ACQ_CODES", "ACQ_BINS", "ACQ_START_LO", "ACQ_START_HI",
                             "ACQ_CENTER", "ACQ_RATIO", "ACQ_THRESH"};
  for (int k = 0; k < 9; ++k) v(kAcq + 4 * uint32_t(k), acq_names[k]);
  v(kAcq + kAcqStatus, "ACQ_STATUS");
  v(kAcq + kAcqCycles, "ACQ_CYCLES");
  const char* code_names[] = {"CODE_CFG", "CODE_LFSR", "CODE_TAPS", "CODE_INIT"};
  for (int c = 0; c < 32; ++c) {
    for (int k = 0; k < 4; ++k) {
      v(kAcq + kAcqCode0 + 0x10 * uint32_t(c) + 4 * uint32_t(k), std::string(code_names[k]) + " " + std::to_string(c));
    }
  }
  m.push_back({0x00034, "unmapped 0x00034", Rule::kValue, 0, kRespDecerr});
  return m;
}

struct Sweep {
  std::vector<uint32_t> value;
  std::vector<int> resp;
  uint32_t at(const std::vector<RegSpec>& map, uint32_t addr) const {
    for (size_t k = 0; k < map.size(); ++k) {
      if (map[k].addr == addr) return value[k];
    }
    fail("register " + hex(addr) + " is not in the reset map");
  }
};

// Every register of the map once, in order, against the given values
// unless the block has been programmed since its reset
Sweep sweep(Bench& b, const std::vector<RegSpec>& map, std::vector<std::string>& problems, const std::string& tag,
            bool reset_values = true) {
  Sweep s;
  unsigned bad = 0;
  for (const RegSpec& r : map) {
    uint32_t d = 0;
    const int resp = b.read(r.addr, d);
    s.value.push_back(d);
    s.resp.push_back(resp);
    if (resp != r.resp) {
      if (bad++ < 6) problems.push_back(tag + ": " + r.name + " answered " + std::to_string(resp));
    } else if (reset_values && r.rule == Rule::kValue && d != r.value) {
      if (bad++ < 6) problems.push_back(tag + ": " + r.name + " reads " + hex(d) + " after reset, expected " + hex(r.value));
    }
  }
  if (bad > 6) problems.push_back(tag + ": " + std::to_string(bad - 6) + " further register values wrong");
  return s;
}

// Registers of no given value against a reference read after reset
void compare_sweeps(const std::vector<RegSpec>& map, const Sweep& ref, const Sweep& got, const std::string& ref_tag,
                    std::vector<std::string>& problems, const std::string& tag) {
  unsigned bad = 0;
  for (size_t k = 0; k < map.size(); ++k) {
    if (map[k].rule != Rule::kStable) continue;
    if (got.value[k] != ref.value[k] || got.resp[k] != ref.resp[k]) {
      if (bad++ < 6) {
        problems.push_back(tag + ": " + map[k].name + " reads " + hex(got.value[k]) + " but " + hex(ref.value[k]) +
                           " with " + ref_tag);
      }
    }
  }
  if (bad > 6) problems.push_back(tag + ": " + std::to_string(bad - 6) + " further registers differ from " + ref_tag);
}

// Every register that follows neither the inputs nor the time, against an
// earlier sweep
void compare_held(const std::vector<RegSpec>& map, const Sweep& ref, const Sweep& got, std::vector<std::string>& problems,
                  const std::string& tag) {
  unsigned bad = 0;
  for (size_t k = 0; k < map.size(); ++k) {
    const uint32_t a = map[k].addr;
    if (map[k].rule == Rule::kTest || a == kRegIndexHi || a == kRegUtilElapHi) continue;
    if (got.value[k] != ref.value[k] || got.resp[k] != ref.resp[k]) {
      if (bad++ < 6) {
        problems.push_back(tag + ": " + map[k].name + " reads " + hex(got.value[k]) + ", before it " + hex(ref.value[k]));
      }
    }
  }
  if (bad > 6) problems.push_back(tag + ": " + std::to_string(bad - 6) + " further registers changed");
}

void report(const std::vector<std::string>& problems, const std::string& what) {
  for (size_t k = 0; k < problems.size() && k < kReport; ++k) std::printf("PROBLEM %s\n", problems[k].c_str());
  if (problems.size() > kReport) std::printf("PROBLEM %zu more not shown\n", problems.size() - kReport);
  expect(problems.empty(), std::to_string(problems.size()) + " problems " + what);
}

// =============================================================================
// Idle outputs and register values after power-up, across initial states
// =============================================================================
// Every output is checked after every edge from power-up until well after
// the register reads, with no input but the reads. Outputs and registers
// whose value the specification leaves open must still agree across the
// initial states, because 4-state simulation would show them unknown
// otherwise. The clocks keep one phase and the run has no synchronizer
// jitter, so the models see the same inputs at the same edges.
void t_powerup_idle(Env& e) {
  Bench& main = e.b();
  const auto map = reset_map(main.params);
  std::vector<std::string> problems;
  const int base = base_seed();
  unsigned runs = 0;
  std::set<std::string> payload_idle;
  for (const Ratio& r : kRatios) {
    for (Order o : kOrders) {
      std::vector<Outputs> trace0;
      Sweep regs0;
      std::string tag0;
      for (int seed = base; seed < base + kSeeds; ++seed) {
        const std::string tag = where(seed, o, r);
        auto b = fresh_bench(main, seed, r, 777, 200000);
        const size_t before = problems.size();
        try {
          OutputWatch w(*b, problems, tag);
          w.record = true;
          const PowerUp p = power_up(*b, o);
          b->run(512);
          const Sweep regs = sweep(*b, map, problems, tag);
          const uint32_t status = regs.at(map, kRegStatus);
          const uint32_t index = regs.at(map, kRegIndexLo);
          const uint32_t elapsed = regs.at(map, kRegUtilElapLo);
          if (status != 0) problems.push_back(tag + ": STATUS reads " + hex(status) + " with no RF strobe");
          if (index != 0) problems.push_back(tag + ": INDEX_LO reads " + hex(index) + " with no instant");
          if (elapsed == 0 || elapsed > b->cycle - p.core_release) {
            problems.push_back(tag + ": UTIL_ELAP_LO reads " + std::to_string(elapsed) + ", " +
                               std::to_string(b->cycle - p.core_release) + " clocks after the core reset");
          }
          b->run(500);
          expect(b->axi.bursts == 0 && b->axi.writebacks == 0, "bursts on the AXI4 master");
          ++runs;
          if (trace0.empty()) {
            trace0 = w.trace;
            regs0 = regs;
            tag0 = tag;
            continue;
          }
          // The same inputs reach every model, so any difference comes from the initial state
          if (w.trace.size() != trace0.size()) {
            problems.push_back(tag + ": " + std::to_string(w.trace.size()) + " core edges against " +
                               std::to_string(trace0.size()) + " with " + tag0);
          }
          for (size_t k = 0; k < std::min(w.trace.size(), trace0.size()); ++k) {
            const std::string d = differing(w.trace[k], trace0[k], false);
            if (!d.empty()) {
              problems.push_back(tag + ": outputs after core edge " + std::to_string(k + 1) + " out of reset differ from " +
                                 tag0 + ": " + d);
              break;
            }
            for (const auto& n : idle_payload(w.trace[k], trace0[k])) payload_idle.insert(n);
          }
          compare_sweeps(map, regs0, regs, tag0, problems, tag);
        } catch (const TestFailure& f) {
          problems.push_back(tag + ": " + f.what);
        }
        std::printf("%-40s %s\n", tag.c_str(), problems.size() == before ? "clean" : "PROBLEMS");
      }
    }
  }
  std::printf("%u power-ups of %d initial states, %zu registers read after each\n", runs, kSeeds, map.size());
  // AXI payloads are undefined while their valid is low, so these are noted only
  if (!payload_idle.empty()) {
    std::string names;
    for (const auto& n : payload_idle) names += " " + n;
    std::printf("NOTE payload outputs that depend on the initial state while their valid is low:%s\n", names.c_str());
  }
  report(problems, "after power-up");
}

// Channels on the RF port start one block behind the write block
uint32_t block_before(uint64_t w) { return uint32_t(w > 0 ? w - 1 : 0); }

// =============================================================================
// Power-up with RF running, then channels fed from the RF port
// =============================================================================
// RF strobes run from the first edge of the power-up. Strobes may be lost
// until the sample side sees the core out of reset, so those that reach the
// core must be the last ones, with the first of them flagged at OFFSET 0.
// Then four channels with 64-chip codes and one symbol per code period run
// for three blocks against the model, as in top_rf_sums.
struct TrackResult {
  uint64_t strobes = 0, lost = 0, last_lost_scycle = 0;
  uint64_t records = 0;
  uint64_t cycles = 0;
};

TrackResult powerup_track_once(Bench& b, Order o, std::vector<std::string>& problems, const std::string& tag) {
  Env e(b);
  TrackResult res;
  OutputWatch w(b, problems, tag);
  SignalSource src(b.params, 351, 2.0);
  src.set_random_uniform(true);
  b.rf_source = &src;
  b.feed_model = false;
  b.rf_mode = Bench::RfMode::kFull;
  const PowerUp p = power_up(b, o);
  b.run_samples(300);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);

  // Instants of the power-up: the last strobes, the first of them flagged
  const uint64_t index = core_index(b);
  res.strobes = b.rf_sent.size();
  expect(index > 0 && index <= res.strobes, "core index " + std::to_string(index) + " after " +
                                                std::to_string(res.strobes) + " RF strobes from power-up");
  res.lost = res.strobes - index;
  if (res.lost) res.last_lost_scycle = b.rf_edge[res.lost - 1];
  const uint32_t status = b.rd(kRegStatus);
  expect(status == 0x100, "STATUS reads " + hex(status) + " after the first RF instants, expected OFFSET_VAL alone");
  const uint64_t offset = read48(b, kRegOffsetLo);
  expect(offset == 0, "OFFSET " + std::to_string(offset) + " after both resets together, expected 0");
  const uint32_t irq = b.rd(kRegIrqStatus);
  expect(irq == 0, "IRQ_STATUS " + hex(irq) + " after power-up");
  expect(b.rd(kRegCmdqStatus) == 0x100 && b.rd(kRegActive0) == 0, "command queue or channels not idle");
  expect(b.axi.bursts == 0, "records written before any ring was programmed");
  (void)p;

  // Model fed with the instants that reached the core
  size_t synced = size_t(res.lost);
  sync_rf_model(b, synced);
  w.quiet = false;
  e.setup_rings();
  b.wr(kRegIrqEnable, kIrqAll);
  e.codemem_write(16000, 0);
  // Tick 0 lies beyond the run, so the readbacks hold a defined next tick
  e.ticks(uint64_t(1) << 20, 524288);
  e.stream_enable(0);
  run_rf(b, 4 * 1024 + 500, synced);
  const auto chans = short_code_channels(b.params, block_before(b.model.stream_wblock(0)));
  start_channels(e, chans);
  b.axi.b_lat_min = 20;
  b.axi.b_lat_max = 120;
  run_rf_samples(b, 2048, synced);
  e.finish(1000);
  res.records = e.symbol_seen;
  expect(e.symbol_seen >= 24, "only " + std::to_string(e.symbol_seen) + " symbol records");
  for (const auto& c : chans) e.check_readback(c.ch);
  expect(e.mismatches == 0, std::to_string(e.mismatches) + " readback mismatches against the model");
  const uint32_t irq_end = b.rd(kRegIrqStatus);
  const uint32_t expected = (1u << kIrqSym) | (1u << kIrqReadback);
  expect(irq_end == expected, "IRQ_STATUS " + hex(irq_end) + " after the channels, expected " + hex(expected));
  res.cycles = b.cycle;
  return res;
}

void t_powerup_track(Env& e) {
  Bench& main = e.b();
  std::vector<std::string> problems;
  const int seed = base_seed();
  for (const Ratio& r : kRatios) {
    for (Order o : kOrders) {
      const std::string tag = where(seed, o, r);
      // The clock phase differs from seed to seed as well
      auto b = fresh_bench(main, seed, r, 1 + uint64_t(seed) * 1237 % r.period_ps, 2000000);
      const size_t before = problems.size();
      try {
        const TrackResult t = powerup_track_once(*b, o, problems, tag);
        std::printf("%-40s %llu strobes, first %llu lost (last at sample edge %llu), %llu symbol records, "
                    "%llu core cycles%s\n",
                    tag.c_str(), (unsigned long long)t.strobes, (unsigned long long)t.lost,
                    (unsigned long long)t.last_lost_scycle, (unsigned long long)t.records,
                    (unsigned long long)t.cycles, problems.size() == before ? "" : ", PROBLEMS");
      } catch (const TestFailure& f) {
        problems.push_back(tag + ": " + f.what);
        std::printf("%-40s FAILED\n", tag.c_str());
      }
    }
  }
  report(problems, "across the power-ups");
}

// Short-code channels and the satellites, at the write block of stream 0
void start_tracking(Env& e, std::vector<Sat>& sats, SignalSource& src) {
  Bench& b = e.b();
  const uint64_t n0 = b.model.stream_start(0);
  const uint64_t w = b.model.stream_wblock(0);
  start_channels(e, short_code_channels(b.params, block_before(w)));
  for (auto& s : sats) {
    align(s.setup, src, int(&s - sats.data()), n0 + w * 1024, 0.05);
    start_sat(e, s);
  }
}

// =============================================================================
// Core reset alone in mid-traffic
// =============================================================================
// Seven channels track, an acquisition job captures and records are in
// flight on the AXI4 master with slow responses, while RF strobes run on the
// unselected port. The core reset lasts one clock, because after power-up a
// reset may have any length. Every register must then read as after
// power-up, no request may leave before the host programs the block again,
// and RF instants must be taken from the sample side's first sight of the
// core out of reset, the first of them flagged at OFFSET 0. The same channels
// and a job with the same code tags but other codes then run against fresh
// models, so a code spectrum kept across the reset would show.
void t_reset_core_traffic(Env& e) {
  Bench& b = e.b();
  std::vector<std::string> problems;
  const auto map = reset_map(b.params);
  power_up(b, Order::kTogether);
  b.run(20);
  const Sweep ref = sweep(b, map, problems, "after power-up");

  auto acq = std::make_unique<Acq>(e);
  acq->fs_ = kFs4;
  auto bring_up = [&](Acq& a) {
    e.setup_rings(12, true);
    e.playback_mode(true);
    b.wr(kRegIrqEnable, kIrqAll);
    a.ring(10);
    e.codemem_write(16000, 0);
    e.ticks(uint64_t(1) << 22, 524288);
  };
  bring_up(*acq);
  SignalSource src(b.params, 611, 2.0);
  src.set_sample_rate(kFs4);
  const int prns[3] = {4, 13, 27};
  std::vector<Sat> sats;
  for (int k = 0; k < std::min(3, b.params.channels - 4); ++k) {
    sats.push_back(gps_sat(4 + k, 0, prns[k], -1500.0 + 1100.0 * k, 200.0 + 311.0 * k, 46.0));
    sats.back().setup.loop_lock = gps_loop(4092, true, 10, 10, 0, 1);
    src.add(sats.back().sig);
  }
  b.source = &src;
  acq->stream(0);
  e.feed(3000);
  e.quiesce();
  start_tracking(e, sats, src);

  JobSpec j;
  j.size = 0;
  j.k = 4;
  j.bins = 7;
  j.bin0 = -3;
  j.ratio = ratio_for(1024, kFs4);
  j.thresh = 8 * 256;
  j.codes = {gps_code(prns[0], 1), gps_code(prns[1], 2)};
  acq->program(j);
  expect(acq->go() & kStBusy, "GO not accepted before the core reset");

  // Traffic up to the reset
  SignalSource rf(b.params, 613, 2.0);
  rf.set_random_uniform(true);
  b.rf_source = &rf;
  b.rf_mode = Bench::RfMode::kFull;
  b.axi.b_lat_min = 150;
  b.axi.b_lat_max = 500;
  b.axi.awready_p = 0.4;
  b.pb_mode = Bench::PbMode::kFull;
  b.pb_limit = ~uint64_t(0);
  const uint64_t target = b.pb_taken + 7000;
  b.run_until([&] { return b.pb_taken >= target; }, 200000, "7,000 instants after GO");
  b.run_until([&] { return b.axi.outstanding >= 2 && b.top->o_axi_awvalid; }, 200000,
              "two bursts outstanding and an address waiting");
  expect(acq->status() & kStBusy, "acquisition job ended before the core reset");
  b.run_until([&] { return b.axi.outstanding >= 2 && b.top->o_axi_awvalid; }, 200000,
              "two bursts outstanding and an address waiting");
  const unsigned outstanding = b.axi.outstanding;
  const auto mem_before = b.axi.mem;
  const uint64_t bursts_before = b.axi.bursts + b.axi.writebacks;
  std::printf("core reset at core cycle %llu: %u bursts outstanding, AWVALID %d, WVALID %d, %llu instants taken\n",
              (unsigned long long)b.cycle, outstanding, int(b.top->o_axi_awvalid), int(b.top->o_axi_wvalid),
              (unsigned long long)b.pb_taken);

  // One clock of core reset
  const size_t rf_assert = b.rf_sent.size();
  b.core_reset(true);
  std::unique_ptr<OutputWatch> w = std::make_unique<OutputWatch>(b, problems, "after the core reset");
  b.run(1);
  b.core_reset(false);
  const size_t rf_release = b.rf_sent.size();
  uint32_t v = 0xffffffff;
  const int resp = b.read(kAcq + kAcqStatus, v);
  if (resp != kRespOkay || v != 0) {
    problems.push_back("ACQ_STATUS in the first clock after the core reset: response " + std::to_string(resp) +
                       ", value " + hex(v));
  }
  const Sweep after = sweep(b, map, problems, "after the core reset");
  compare_sweeps(map, ref, after, "power-up", problems, "after the core reset");
  b.run(20000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);
  if (b.axi.mem != mem_before || b.axi.bursts + b.axi.writebacks != bursts_before) {
    problems.push_back("host memory written after the core reset, before any ring was programmed");
  }

  // RF instants taken since the sample side saw the core out of reset
  const uint64_t index = core_index(b);
  const size_t after_release = b.rf_sent.size() - rf_release;
  std::printf("RF: %zu strobes in the reset clock, %zu after it, %llu taken by the core\n", rf_release - rf_assert,
              after_release, (unsigned long long)index);
  if (index == 0 || index > after_release) {
    problems.push_back("core index " + std::to_string(index) + " after the core reset with " +
                       std::to_string(after_release) + " RF strobes driven after it");
  }
  const uint32_t status = b.rd(kRegStatus);
  if (status != 0x100) problems.push_back("STATUS " + hex(status) + " after the core reset, expected OFFSET_VAL alone");
  const uint64_t offset = read48(b, kRegOffsetLo);
  if (offset != 0) problems.push_back("OFFSET " + std::to_string(offset) + " after the core reset, expected 0");
  const uint32_t irq = b.rd(kRegIrqStatus);
  if (irq != 0) problems.push_back("IRQ_STATUS " + hex(irq) + " after the core reset");
  w.reset();
  b.pb_mode = Bench::PbMode::kOff;

  // Fresh models and the same work again
  b.model.reset();
  e.reset_checker();
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 8;
  b.axi.awready_p = 0.7;
  b.axi.mem.clear();
  acq.reset();
  acq = std::make_unique<Acq>(e);
  acq->fs_ = kFs4;
  acq->rf_skip(b.rf_sent.size() - size_t(index));
  acq->rf_sync();
  bring_up(*acq);
  acq->stream(0);
  e.feed(3000);
  e.quiesce();
  start_tracking(e, sats, src);
  j.codes = {gps_code(prns[2], 1), gps_code(prns[0], 2)};
  acq->program(j);
  expect(acq->go() & kStBusy, "GO not accepted after the core reset");
  const uint32_t st = acq->wait_end(2000000);
  acq->finish_job(st, "job after the core reset");
  e.finish();
  acq->rf_check();
  expect(e.symbol_seen >= 40, "only " + std::to_string(e.symbol_seen) + " symbol records after the core reset");
  report(problems, "around the core reset");
}

// =============================================================================
// Sample-domain reset alone in mid-traffic
// =============================================================================
// Channels on stream 0 and an acquisition job on stream 1 all run from the RF
// port, with records in flight. The sample-domain reset lasts one sample
// clock while RF goes on. The strobes lost must be one run around the reset,
// the first instant after it is flagged, both streams show a gap, and the
// channels and the job go on, against models that miss exactly the lost
// strobes.
void t_reset_sample_traffic(Env& e) {
  Bench& b = e.b();
  std::vector<std::string> problems;
  power_up(b, Order::kTogether);
  b.run(200);
  Acq a(e);
  a.fs_ = kFs4;
  e.setup_rings(12, true);
  b.wr(kRegIrqEnable, kIrqAll);
  a.ring(10);
  e.codemem_write(16000, 0);
  e.ticks(uint64_t(1) << 22, 524288);
  expect(b.rd(kRegCtrl) == 0x2, "CTRL not at its reset value, RF with backpressure");
  SignalSource src(b.params, 621, 2.0);
  src.set_sample_rate(kFs4);
  std::vector<Sat> sats;
  const int prns[2] = {8, 19};
  for (int k = 0; k < std::min(2, b.params.channels - 4); ++k) {
    sats.push_back(gps_sat(4 + k, 0, prns[k], 900.0 - 2100.0 * k, 500.0 + 97.0 * k, 46.0));
    sats.back().setup.loop_lock = gps_loop(4092, true, 10, 10, 0, 1);
    src.add(sats.back().sig);
  }
  const int streams = std::min(2, b.params.streams);
  SignalSpec acq_sig = gps_signal(23, kFs4, 1250.0, 48.0, 3000.0);
  acq_sig.stream = streams - 1;
  src.add(acq_sig);
  b.rf_source = &src;
  b.feed_model = false;
  a.stream(0);
  if (streams > 1) a.stream(1);
  b.rf_mode = Bench::RfMode::kFull;
  b.run(4 * 1300);
  a.rf_sync();
  start_tracking(e, sats, src);
  JobSpec j;
  j.stream = unsigned(streams - 1);
  j.size = 0;
  j.k = 3;
  j.bins = 5;
  j.bin0 = -2;
  j.ratio = 0xE6666666u;
  j.thresh = 8 * 256;
  j.codes = {gps_code(23, 23), gps_code(24, 24)};
  a.program(j);
  a.rf_sync();
  expect(a.go() & kStBusy, "GO not accepted");

  // Traffic up to the reset
  const uint64_t c_before = a.rf_used();
  b.axi.b_lat_min = 100;
  b.axi.b_lat_max = 400;
  b.rf_mode = Bench::RfMode::kFull;
  b.run(4 * 1600);
  b.run_until([&] { return b.axi.outstanding >= 2; }, 200000, "two bursts outstanding");
  const uint64_t s_assert = b.scycle;
  std::printf("sample-domain reset at sample cycle %llu: %u bursts outstanding\n", (unsigned long long)s_assert,
              b.axi.outstanding);
  b.sample_reset(true);
  b.run_samples(1);
  b.sample_reset(false);
  const uint64_t s_release = b.scycle;
  const uint32_t s_status = b.rd(s_reg(0, kSStatus));
  const uint32_t acq_status = a.status();
  b.run(4 * 3000);
  b.rf_mode = Bench::RfMode::kOff;
  b.run(300);

  // Strobes before, lost in and after the reset, split at the flagged instant
  const uint64_t offset = read48(b, kRegOffsetLo);
  const uint64_t index = core_index(b);
  const size_t total = b.rf_sent.size() - size_t(c_before);
  expect(offset >= c_before && index >= offset, "OFFSET " + std::to_string(offset) + " outside " +
                                                    std::to_string(c_before) + " to " + std::to_string(index));
  const size_t before = size_t(offset - c_before);
  const size_t after = size_t(index - offset);
  expect(before + after <= total, "more instants than strobes across the sample-domain reset");
  const size_t lost = total - before - after;
  const uint64_t first_lost = lost ? b.rf_edge[c_before + before] : 0;
  const uint64_t first_after = b.rf_edge[c_before + before + lost];
  std::printf("sample-domain reset from sample cycle %llu to %llu: %zu strobes lost from sample cycle %llu, "
              "first kept after it at %llu, OFFSET %llu\n",
              (unsigned long long)s_assert, (unsigned long long)s_release, lost, (unsigned long long)first_lost,
              (unsigned long long)first_after, (unsigned long long)offset);
  if (lost == 0) problems.push_back("no strobe lost to a sample-domain reset with RF running");
  if (lost && first_lost > s_assert + 1) {
    problems.push_back("the first strobe lost was driven at sample cycle " + std::to_string(first_lost) +
                       ", after the reset at " + std::to_string(s_assert));
  }
  if (first_after < s_release) problems.push_back("a strobe driven in the reset reached the core");
  a.rf_take(before);
  a.rf_skip(lost);
  a.rf_sync();

  const uint32_t status = b.rd(kRegStatus);
  const uint32_t gaps = ((1u << streams) - 1) << 4;
  if ((status & 0xf0) != gaps || !(status & 0x100)) {
    problems.push_back("STATUS " + hex(status) + " after the sample-domain reset, expected GAP " + hex(gaps) +
                       " and OFFSET_VAL");
  }
  if (!(b.rd(kRegIrqStatus) & (1u << kIrqStreamGap))) problems.push_back("IRQ_STREAM_GAP not raised");
  if (!(s_status & 1) || !(b.rd(s_reg(0, kSStatus)) & 1)) problems.push_back("stream 0 stopped by the sample-domain reset");
  if (!(acq_status & kStBusy)) problems.push_back("acquisition job ended by the sample-domain reset");
  b.wr(kRegStatus, gaps);
  if (b.rd(kRegStatus) & 0xf0) problems.push_back("STATUS.GAP not cleared by writing ones");

  // The channels and the job go on
  b.axi.b_lat_min = 1;
  b.axi.b_lat_max = 8;
  const uint32_t st = a.wait_end(2000000, Acq::Feed::kRf, 20000);
  a.finish_job(st, "job across the sample-domain reset");
  e.finish();
  a.rf_check();
  expect(e.symbol_seen >= 40, "only " + std::to_string(e.symbol_seen) + " symbol records");
  report(problems, "around the sample-domain reset");
}

// =============================================================================
// Resets in quick succession with RF running
// =============================================================================
// Bursts of two or three resets, each a sample-domain reset of one to three
// sample clocks or now and then a core reset of one clock, follow each other
// at gaps of 0 to 22 sample clocks, so many arrive while the handshake of the
// one before is still ending. Streams stay disabled. After each burst the
// first instant after the last restart must carry the flag, and a clean run
// of RF must then be counted strobe for strobe, so no stale or lost word is
// left in the CDC FIFOs. Channels on the RF port then run against the model.
void t_reset_burst(Env& e) {
  Bench& b = e.b();
  std::vector<std::string> problems;
  power_up(b, Order::kTogether);
  b.run(200);
  SignalSource src(b.params, 631, 2.0);
  src.set_random_uniform(true);
  b.rf_source = &src;
  b.feed_model = false;
  std::mt19937 pick(unsigned(base_seed()) * 7919u + 13u);

  // Core registers with patterns, for the bursts of sample-domain resets alone
  const auto map = reset_map(b.params);
  std::vector<std::pair<uint32_t, uint32_t>> held = {
      {kRegIrqEnable, 0x2a55}, {kRegTickPeriod, 0x00123458}, {kRegTickPhLo, 0x87654320}, {kRegTickPhHi, 0x1234},
      {kRegPpsPeriod, 0x4321}, {kRegPpsWidth, 0x777},        {kRegPpsPhLo, 0x5a5a5a5a},  {kRegPpsPhHi, 0xa5a5}};
  for (int r = 0; r < 3; ++r) {
    held.push_back({r_reg(r, kRBaseLo), 0x12345640u + 0x100u * uint32_t(r)});
    held.push_back({r_reg(r, kRBaseHi), 0x9au + uint32_t(r)});
    held.push_back({r_reg(r, kRSize), 5u + uint32_t(r)});
    held.push_back({r_reg(r, kRCi), 0x33u * uint32_t(r + 1)});
    held.push_back({r_reg(r, kRWbLo), 0x0abcdef8u});
    held.push_back({r_reg(r, kRWbHi), 0x56u});
  }
  for (int st = 0; st < b.params.streams; ++st) {
    held.push_back({s_reg(st, kSMixRate), 0x01010101u * uint32_t(st + 1)});
    held.push_back({s_reg(st, kSMixPhase), 0x10203040u + uint32_t(st)});
    held.push_back({blank_reg(st, kBlankExt), 0x00450007u});
  }
  for (int k = 0; k < 32; ++k) held.push_back({kRegShadow0 + 4 * uint32_t(k), 0x9e3779b9u * uint32_t(k + 1)});
  for (const auto& h : held) b.wr(h.first, h.second);
  const Sweep before = sweep(b, map, problems, "before the bursts", false);

  unsigned core_pulses = 0, sample_pulses = 0;
  for (int k = 0; k < 20; ++k) {
    // The first bursts hold no core reset, and the registers must keep their values across them
    if (k == 6) {
      const Sweep after = sweep(b, map, problems, "after six bursts", false);
      compare_held(map, before, after, problems, "after six bursts of sample-domain resets");
      for (const auto& h : held) b.wr(h.first, 0);
    }
    const std::string tag = "burst " + std::to_string(k);
    const uint64_t index0 = core_index(b);
    b.rf_mode = Bench::RfMode::kFull;
    b.run_samples(20 + pick() % 40);
    const int pulses = 2 + int(pick() % 2);
    bool core_seen = false;
    std::string shape;
    for (int p = 0; p < pulses; ++p) {
      const unsigned gap = pick() % 23;
      if (k >= 6 && pick() % 5 == 0) {
        b.core_reset(true);
        b.run(1);
        b.core_reset(false);
        core_seen = true;
        ++core_pulses;
        shape += " core";
      } else {
        const unsigned len = 1 + pick() % 3;
        b.sample_reset(true);
        b.run_samples(len);
        b.sample_reset(false);
        ++sample_pulses;
        shape += " sample " + std::to_string(len);
      }
      if (p + 1 < pulses) {
        b.run_samples(gap);
        shape += ", gap " + std::to_string(gap);
      }
    }
    const size_t release = b.rf_sent.size();
    b.run_samples(100);
    b.rf_mode = Bench::RfMode::kOff;
    b.run(300);
    const uint64_t index = core_index(b);
    const uint64_t offset = read48(b, kRegOffsetLo);
    const uint32_t status = b.rd(kRegStatus);
    const size_t after = b.rf_sent.size() - release;
    std::printf("%s:%s, INDEX %llu, OFFSET %llu, %llu instants of %zu strobes after the last reset\n", tag.c_str(),
                shape.c_str(), (unsigned long long)index, (unsigned long long)offset,
                (unsigned long long)(index - offset), after);
    if (!(status & 0x100)) problems.push_back(tag + ": STATUS.OFFSET_VAL clear after the burst");
    if (offset >= index || index - offset > after) {
      problems.push_back(tag + ": OFFSET " + std::to_string(offset) + " and INDEX " + std::to_string(index) + " with " +
                         std::to_string(after) + " strobes after the last reset");
    }
    if (!core_seen && offset < index0) {
      problems.push_back(tag + ": OFFSET " + std::to_string(offset) + " is not an instant taken after the burst began at " +
                         std::to_string(index0));
    }

    // A clean run: every strobe an instant, none flagged
    const size_t clean = b.rf_sent.size();
    b.rf_mode = Bench::RfMode::kFull;
    b.run_samples(64);
    b.rf_mode = Bench::RfMode::kOff;
    b.run(300);
    const size_t strobes = b.rf_sent.size() - clean;
    const uint64_t index2 = core_index(b);
    if (index2 - index != strobes) {
      problems.push_back(tag + ": " + std::to_string(index2 - index) + " instants taken from " +
                         std::to_string(strobes) + " strobes of a clean run after the burst");
    }
    if (read48(b, kRegOffsetLo) != offset) problems.push_back(tag + ": OFFSET changed without a restart");
  }
  std::printf("%u sample-domain and %u core reset pulses\n", sample_pulses, core_pulses);

  // Channels on the RF port after the bursts. The streams were disabled, so
  // the model counts the instants taken since the last core reset as zeros.
  b.model.reset();
  const uint64_t taken = core_index(b);
  std::vector<Sample> zero(b.params.streams);
  for (uint64_t k = 0; k < taken; ++k) b.model.instant(zero.data());
  size_t synced = b.rf_sent.size();
  e.setup_rings();
  b.wr(kRegIrqEnable, kIrqAll);
  e.codemem_write(16000, 0);
  e.ticks(uint64_t(1) << 22, 524288);
  e.stream_enable(0);
  run_rf(b, 4 * 1024 + 500, synced);
  start_channels(e, short_code_channels(b.params, block_before(b.model.stream_wblock(0))));
  run_rf_samples(b, 2048, synced);
  e.finish(1000);
  expect(e.symbol_seen >= 24, "only " + std::to_string(e.symbol_seen) + " symbol records");
  report(problems, "in the reset bursts");
}

// =============================================================================
// Registration
// =============================================================================
struct Register {
  Register() {
    auto& t = extra_tests();
    t["powerup_idle"] = {t_powerup_idle, 1000};
    t["powerup_track"] = {t_powerup_track, 1000};
    t["reset_core_traffic"] = {t_reset_core_traffic, 3000000};
    t["reset_sample_traffic"] = {t_reset_sample_traffic, 3000000};
    t["reset_burst"] = {t_reset_burst, 2000000};
  }
} register_reset_tests;

}  // namespace
}  // namespace dgn
