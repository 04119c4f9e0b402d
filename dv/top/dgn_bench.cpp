// =============================================================================
// dgn_bench.cpp : Verilator harness around dgn_top
// =============================================================================
#include "dgn_bench.h"

#include <cstdio>
#include <cstring>

#include "dgn_cover.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace dgn {

void fail(const std::string& what) { throw TestFailure{what}; }

void expect(bool cond, const std::string& what) {
  if (!cond) fail(what);
}

static std::string hex(uint64_t v) {
  char b[32];
  std::snprintf(b, sizeof b, "0x%llx", (unsigned long long)v);
  return b;
}

// =============================================================================
// Construction
// =============================================================================
Bench::Bench(int argc, char** argv, uint64_t seed, int init_seed)
    : params{DGN_CHANNELS, DGN_STREAMS, DGN_SAMPLE_BITS, DGN_FFT_MAX}, model(params), rng(seed), argc(argc),
      argv(argv) {
  Verilated::commandArgs(argc, argv);
  if (init_seed >= 0) {
    // A further model of the run starts its own time at zero
    Verilated::threadContextp()->randSeed(init_seed);
    Verilated::threadContextp()->time(0);
  }
  Verilated::assertOn(true);
  top = std::make_unique<Vdgn_top>();
  cover = std::make_unique<Cover>(*this);
  model.on_cover = [this](const Event& ev, const LockState& ls) { cover->model_event(ev, ls); };
  for (int k = 1; k < argc; ++k) {
    if (!std::strncmp(argv[k], "+cover_file=", 12)) cover_file = argv[k] + 12;
    if (!std::strcmp(argv[k], "+axi_checks=0")) axi.check_rules = false;
  }
  if (!axi.check_rules) std::printf("NOTE bus rule checks of the test memory are off (+axi_checks=0)\n");
  pb_cur_.resize(params.streams);
  next_core_ = 0;
  next_samp_ = 777;   // unrelated phase of the sample clock

  top->i_clk = 0;
  top->i_sclk = 0;
  top->i_rst_n = 0;
  top->i_srst_n = 0;
  top->i_rf_valid = 0;
  top->i_rf_i = 0;
  top->i_rf_q = 0;
  top->i_pb_valid = 0;
  top->i_pb_i = 0;
  top->i_pb_q = 0;
  top->i_axil_awvalid = 0;
  top->i_axil_awaddr = 0;
  top->i_axil_wvalid = 0;
  top->i_axil_wdata = 0;
  top->i_axil_wstrb = 0;
  top->i_axil_bready = 0;
  top->i_axil_arvalid = 0;
  top->i_axil_araddr = 0;
  top->i_axil_rready = 0;
  top->i_axi_awready = 0;
  top->i_axi_wready = 0;
  top->i_axi_bvalid = 0;
  top->i_axi_bid = 0;
  top->i_axi_bresp = 0;
  top->eval();
}

Bench::~Bench() {
  top->final();
  if (!cover_file.empty()) cover->save(cover_file);
#if VM_COVERAGE
  // make test names the run's coverage file with +verilator+coverage+file+.
  // The counters live in the model, so each model of a run writes its own
  // file before it goes, the first <name>.dat and the k-th <name>.<k>.dat,
  // and its points are cleared from the context.
  static int models = 0;
  std::string file = Verilated::commandArgsPlusMatch("verilator+coverage+file+");
  if (!file.empty()) {
    file = file.substr(std::strlen("+verilator+coverage+file+"));
    if (++models > 1 && file.size() > 4 && file.compare(file.size() - 4, 4, ".dat") == 0)
      file.insert(file.size() - 4, "." + std::to_string(models));
    Verilated::threadContextp()->coveragep()->write(file);
  }
  Verilated::threadContextp()->coveragep()->clear();
#endif
}

// =============================================================================
// Time wheel
// =============================================================================
void Bench::advance() {
  const uint64_t t = std::min(next_core_, next_samp_);
  const bool core_edge = next_core_ == t;
  const bool samp_edge = next_samp_ == t;
  const bool core_rise = core_edge && !clk_;
  const bool samp_rise = samp_edge && !sclk_;

  if (core_rise) core_pre();
  if (core_edge) {
    clk_ = !clk_;
    top->i_clk = clk_;
    next_core_ += core_phase_ ? half_core_b_ : half_core_a_;
    core_phase_ = !core_phase_;
  }
  if (samp_edge) {
    sclk_ = !sclk_;
    top->i_sclk = sclk_;
    next_samp_ += samp_phase_ ? half_samp_b_ : half_samp_a_;
    samp_phase_ = !samp_phase_;
  }
  Verilated::threadContextp()->time(t);   // picoseconds, for assertion messages
  top->eval();
  t_ = t;
  if (core_rise) {
    ++cycle;
    core_post();
  }
  if (samp_rise) {
    ++scycle;
    samp_post();
  }
  // Inputs driven after a rising edge are settled by the evaluation of the
  // falling edge of the same clock when that edge comes next, because no
  // assertion samples at a falling edge. Before an edge of the other clock,
  // or when a test watches the outputs after the edge, they are settled at
  // once. Every evaluation copies all sampled values, which took a tenth of
  // the processor time of the top-level tests.
  const bool watched = (core_rise && on_core_edge) || (samp_rise && on_sample_edge);
  const bool fall_next = core_rise != samp_rise &&
                         (core_rise ? next_core_ < next_samp_ : next_samp_ < next_core_);
  if ((core_rise || samp_rise) && (watched || !fall_next)) top->eval();
  if (core_rise && on_core_edge) on_core_edge();
  if (samp_rise && on_sample_edge) on_sample_edge();
  if (watchdog && cycle > watchdog) fail("watchdog: cycle limit " + std::to_string(watchdog) + " reached");
}

void Bench::run(uint64_t cycles) {
  const uint64_t end = cycle + cycles;
  while (cycle < end) advance();
}

void Bench::run_until(const std::function<bool()>& cond, uint64_t limit, const std::string& what) {
  const uint64_t end = cycle + limit;
  while (!cond()) {
    if (cycle >= end) fail("timeout waiting for " + what);
    advance();
  }
}

void Bench::run_samples(uint64_t sample_cycles) {
  const uint64_t end = scycle + sample_cycles;
  while (scycle < end) advance();
}

void Bench::sample_clock(uint64_t period_ps, uint64_t first_edge_ps) {
  expect(t_ == 0 && first_edge_ps > 0, "sample clock set after the first edge or with its first edge at zero");
  half_samp_a_ = period_ps / 2;
  half_samp_b_ = period_ps - half_samp_a_;
  next_samp_ = first_edge_ps;
}

void Bench::core_reset(bool assert_reset) {
  rst_n_ = !assert_reset;
  top->i_rst_n = rst_n_;
  if (assert_reset) {
    cover->core_reset();
    // The DUT forgets every outstanding burst
    axi.aw_q.clear();
    axi.w_q.clear();
    axi.w_last.clear();
    axi.b_q.clear();
    axi.outstanding = 0;
    axi.bvalid = false;
    axi.aw_pending = axi.w_pending = false;
    top->i_axi_bvalid = 0;
    ax_ = Axil{};
    top->i_axil_awvalid = 0;
    top->i_axil_wvalid = 0;
    top->i_axil_arvalid = 0;
    top->i_axil_bready = 0;
    top->i_axil_rready = 0;
  }
  // Outputs that follow the reset input settle before the next edge is checked
  top->eval();
}

void Bench::sample_reset(bool assert_reset) {
  srst_n_ = !assert_reset;
  top->i_srst_n = srst_n_;
  top->eval();
}

// =============================================================================
// Core-domain drivers: sample before the edge, drive after it
// =============================================================================
void Bench::pack(const Sample* s, uint32_t& iv, uint32_t& qv) const {
  const uint32_t m = (1u << params.sample_bits) - 1;
  iv = qv = 0;
  for (int k = 0; k < params.streams; ++k) {
    iv |= (uint32_t(s[k].i) & m) << (k * params.sample_bits);
    qv |= (uint32_t(s[k].q) & m) << (k * params.sample_bits);
  }
}

void Bench::core_pre() {
  // Ports stay closed during a core reset
  if (!rst_n_) {
    expect(!top->o_pb_ready, "o_pb_ready high during core reset");
    expect(!top->o_axil_awready && !top->o_axil_wready && !top->o_axil_arready,
           "AXI4-Lite ready high during core reset");
    expect(!top->o_axi_awvalid && !top->o_axi_wvalid, "AXI4 valid high during core reset");
  }

  // Playback
  if (pb_valid_ && top->o_pb_ready) {
    if (feed_model) model.instant(pb_cur_.data());
    if (on_instant) on_instant(pb_cur_.data());
    ++pb_taken;
    pb_valid_ = false;
  }

  // AXI4-Lite responses
  if (ax_.active && ax_.dual) {
    if (top->i_axil_awvalid && top->o_axil_awready) ax_.aw_done = true;
    if (top->i_axil_wvalid && top->o_axil_wready) ax_.w_done = true;
    if (top->i_axil_arvalid && top->o_axil_arready) ax_.ar_done = true;
    // RVALID in the clock of the write response counts as served together
    const bool b_before = ax_.b_done;
    if (top->o_axil_bvalid && !ax_.b_done && ax_.bready) {
      ax_.both.bresp = top->o_axil_bresp;
      ax_.both.b_cycle = cycle;
      ax_.b_done = true;
    }
    if (top->o_axil_rvalid && !ax_.r_done) {
      if (!b_before) ax_.both.rvalid_before_b = true;
      if (ax_.rready) {
        ax_.both.rresp = top->o_axil_rresp;
        ax_.both.rdata = top->o_axil_rdata;
        ax_.both.r_cycle = cycle;
        ax_.r_done = true;
      }
    }
    ax_.done = ax_.b_done && ax_.r_done;
  } else if (ax_.active) {
    if (ax_.is_write) {
      if (top->i_axil_awvalid && top->o_axil_awready) ax_.aw_done = true;
      if (top->i_axil_wvalid && top->o_axil_wready) ax_.w_done = true;
      if (top->o_axil_bvalid) {
        expect(ax_.aw_done || (top->i_axil_awvalid && top->o_axil_awready), "BVALID before AW accepted");
        if (ax_.bready) {
          ax_.resp = top->o_axil_bresp;
          ax_.done = true;
        }
      }
      expect(!top->o_axil_rvalid, "RVALID during a write");
    } else {
      if (top->i_axil_arvalid && top->o_axil_arready) ax_.ar_done = true;
      if (top->o_axil_rvalid && ax_.rready) {
        ax_.resp = top->o_axil_rresp;
        ax_.rdata = top->o_axil_rdata;
        ax_.done = true;
      }
      expect(!top->o_axil_bvalid, "BVALID during a read");
    }
  } else if (rst_n_) {
    expect(!top->o_axil_bvalid && !top->o_axil_rvalid, "AXI4-Lite response without a request");
  }

  check_axi_master();
}

void Bench::check_axi_master() {
  AxiMemory& m = axi;
  const bool awv = top->o_axi_awvalid, wv = top->o_axi_wvalid;
  auto rule = [&](bool cond, const std::string& what) {
    if (m.check_rules) expect(cond, what);
  };

  // Stability of a pending address or beat
  if (m.aw_pending) {
    rule(awv, "AWVALID dropped before AWREADY");
    rule(top->o_axi_awaddr == m.aw_addr && top->o_axi_awlen == m.aw_len, "AW payload changed while pending");
  }
  if (m.w_pending) {
    rule(wv, "WVALID dropped before WREADY");
    rule(top->o_axi_wdata == m.w_data && bool(top->o_axi_wlast) == m.w_lastv, "W payload changed while pending");
  }

  if (awv && m.awready) {
    const uint64_t a = top->o_axi_awaddr;
    const unsigned len = top->o_axi_awlen;
    rule(top->o_axi_awid == 0, "AWID not 0");
    rule(top->o_axi_awsize == 3, "AWSIZE not 3");
    rule(top->o_axi_awburst == 1, "AWBURST not INCR");
    rule(top->o_axi_awcache == 3, "AWCACHE not 0011");
    rule(top->o_axi_awprot == 0, "AWPROT not 0");
    rule(len == 7 || len == 0, "AWLEN " + std::to_string(len) + " is neither 7 nor 0");
    if (len == 7) expect((a & 63) == 0, "record burst not 64-byte aligned: " + hex(a));
    if (len == 0) expect((a & 7) == 0, "write-back not 8-byte aligned: " + hex(a));
    m.aw_q.push_back(AxiMemory::Burst{a, len, {}});
    ++m.outstanding;
    m.max_outstanding = std::max(m.max_outstanding, m.outstanding);
    rule(m.outstanding <= 8, "more than eight bursts outstanding");
    m.aw_pending = false;
  } else {
    m.aw_pending = awv;
    if (awv) {
      m.aw_addr = top->o_axi_awaddr;
      m.aw_len = top->o_axi_awlen;
    }
  }
  if (wv && m.wready) {
    expect(top->o_axi_wstrb == 0xff, "WSTRB not all ones");
    m.w_q.push_back(top->o_axi_wdata);
    m.w_last.push_back(top->o_axi_wlast);
    m.w_pending = false;
  } else {
    m.w_pending = wv;
    if (wv) {
      m.w_data = top->o_axi_wdata;
      m.w_lastv = top->o_axi_wlast;
    }
  }
  if (m.bvalid && top->o_axi_bready) {
    cover->axi_bresp();
    expect(!m.b_q.empty(), "internal: B queue empty");
    if (m.on_bresp) m.on_bresp(m.b_q.front().addr, m.b_q.front().len, m.b_q.front().resp);
    m.b_q.pop_front();
    expect(m.outstanding > 0, "internal: outstanding underflow");
    --m.outstanding;
    m.bvalid = false;
  }

  // Beats complete a burst in address order
  while (!m.aw_q.empty() && m.w_q.size() >= m.aw_q.front().len + 1) {
    AxiMemory::Burst b = m.aw_q.front();
    m.aw_q.pop_front();
    for (unsigned k = 0; k <= b.len; ++k) {
      const bool last = m.w_last.front();
      rule(last == (k == b.len), "WLAST wrong on beat " + std::to_string(k) + " of burst at " + hex(b.addr));
      b.data.push_back(m.w_q.front());
      m.w_q.pop_front();
      m.w_last.pop_front();
    }
    int resp = kRespOkay;
    auto e = m.error_at.find(b.addr);
    if (e != m.error_at.end()) resp = e->second;
    if (resp == kRespOkay) {
      for (unsigned k = 0; k <= b.len; ++k) m.mem[b.addr + 8 * k] = b.data[k];
    }
    cover->axi_burst(b.addr, b.len, b.data, resp);
    if (b.len == 7) ++m.bursts; else ++m.writebacks;
    const unsigned span = m.b_lat_max - m.b_lat_min + 1;
    m.b_q.push_back(AxiMemory::Resp{cycle + m.b_lat_min + rng() % span, resp, b.addr, b.len});
    if (resp == kRespOkay && m.on_write) m.on_write(b.addr, b.len);
  }
  // Orphan beats beyond eight bursts would mean W ran ahead without addresses
  expect(m.w_q.size() <= 64, "W beats far ahead of addresses");
}

void Bench::core_post() {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  cover->core_clock();

  // Interrupt line
  if (top->o_irq && !irq_prev_) irq_rises.push_back(cycle);
  irq_prev_ = top->o_irq;

  // Playback: an offered beat stays until it is taken, as the port requires
  if (!pb_valid_ && rst_n_ && pb_taken < pb_limit) {
    bool go = pb_mode == PbMode::kFull || (pb_mode == PbMode::kRandom && u(rng) < pb_p) ||
              (pb_mode == PbMode::kEvery && cycle % pb_every == 0);
    if (go && source) {
      source->next(pb_cur_.data());
      pb_valid_ = true;
    }
  }
  uint32_t iv, qv;
  pack(pb_cur_.data(), iv, qv);
  top->i_pb_valid = pb_valid_;
  top->i_pb_i = iv;
  top->i_pb_q = qv;

  // AXI4-Lite master
  if (ax_.active && ax_.dual && !ax_.done && rst_n_) {
    top->i_axil_awvalid = !ax_.aw_done && !(ax_.hold_aw && !ax_.r_done);
    top->i_axil_awaddr = ax_.addr;
    top->i_axil_wvalid = !ax_.w_done && !(ax_.hold_w && !ax_.r_done);
    top->i_axil_wdata = ax_.data;
    top->i_axil_wstrb = ax_.strb;
    top->i_axil_arvalid = !ax_.ar_done;
    top->i_axil_araddr = ax_.raddr;
    ax_.bready = !ax_.b_done && u(rng) < axil_ready_p;
    ax_.rready = !ax_.r_done && u(rng) < axil_ready_p;
    top->i_axil_bready = ax_.bready;
    top->i_axil_rready = ax_.rready;
  } else if (ax_.active && !ax_.done && rst_n_) {
    if (ax_.is_write) {
      if (!ax_.aw_done && ax_.aw_delay > 0) --ax_.aw_delay;
      if (!ax_.w_done && ax_.w_delay > 0) --ax_.w_delay;
      top->i_axil_awvalid = !ax_.aw_done && ax_.aw_delay == 0;
      top->i_axil_awaddr = ax_.addr;
      top->i_axil_wvalid = !ax_.w_done && ax_.w_delay == 0;
      top->i_axil_wdata = ax_.data;
      top->i_axil_wstrb = ax_.strb;
      ax_.bready = u(rng) < axil_ready_p;
      top->i_axil_bready = ax_.bready;
    } else {
      top->i_axil_arvalid = !ax_.ar_done;
      top->i_axil_araddr = ax_.addr;
      ax_.rready = u(rng) < axil_ready_p;
      top->i_axil_rready = ax_.rready;
    }
  } else {
    top->i_axil_awvalid = 0;
    top->i_axil_wvalid = 0;
    top->i_axil_arvalid = 0;
    top->i_axil_bready = 0;
    top->i_axil_rready = 0;
    ax_.bready = ax_.rready = false;
  }

  // AXI4 memory
  axi.awready = u(rng) < axi.awready_p;
  axi.wready = u(rng) < axi.wready_p;
  if (!axi.bvalid && !axi.b_q.empty() && axi.b_q.front().due <= cycle) {
    axi.bvalid = true;
    axi.bresp = axi.b_q.front().resp;
  }
  top->i_axi_awready = axi.awready;
  top->i_axi_wready = axi.wready;
  top->i_axi_bvalid = axi.bvalid;
  top->i_axi_bresp = axi.bresp;
  top->i_axi_bid = 0;
}

// =============================================================================
// Sample-domain driver
// =============================================================================
void Bench::samp_post() {
  std::uniform_real_distribution<double> u(0.0, 1.0);

  // 1PPS edges
  const bool pps_now = top->o_pps;
  if (pps_now && !pps_prev_) pps.push_back(PpsPulse{scycle, cycle, 0});
  if (!pps_now && pps_prev_ && !pps.empty()) pps.back().width = scycle - pps.back().rise_scycle;
  pps_prev_ = pps_now;

  const bool go = rf_source && (rf_mode == RfMode::kFull || (rf_mode == RfMode::kRandom && u(rng) < rf_p));
  top->i_rf_valid = go;
  if (go) {
    std::vector<Sample> s(params.streams);
    rf_source->next(s.data());
    uint32_t iv, qv;
    pack(s.data(), iv, qv);
    top->i_rf_i = iv;
    top->i_rf_q = qv;
    rf_sent.push_back(std::move(s));
    rf_edge.push_back(scycle);
  }
}

// =============================================================================
// AXI4-Lite helpers
// =============================================================================
int Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  ax_ = Axil{};
  ax_.active = true;
  ax_.is_write = true;
  ax_.addr = addr;
  ax_.data = data;
  ax_.strb = strb;
  ax_.aw_delay = int(rng() % 3);
  ax_.w_delay = int(rng() % 3);
  run_until([&] { return ax_.done; }, 20000, "AXI4-Lite write response at " + hex(addr));
  ax_.active = false;
  ++checks;
  cover->axil_write(addr, data, ax_.resp);
  return ax_.resp;
}

Bench::WriteRead Bench::write_read(uint32_t waddr, uint32_t wdata, uint32_t raddr) {
  ax_ = Axil{};
  ax_.active = true;
  ax_.dual = true;
  ax_.addr = waddr;
  ax_.data = wdata;
  ax_.strb = 0xf;
  ax_.raddr = raddr;
  run_until([&] { return ax_.done; }, 20000, "AXI4-Lite write and read responses at " + hex(waddr) + ", " + hex(raddr));
  ax_.active = false;
  checks += 2;
  cover->axil_write(waddr, wdata, ax_.both.bresp);
  cover->axil_read(raddr, ax_.both.rdata, ax_.both.rresp);
  return ax_.both;
}

Bench::WriteRead Bench::write_split_read(uint32_t waddr, uint32_t wdata, uint32_t raddr, bool aw_first) {
  ax_ = Axil{};
  ax_.active = true;
  ax_.dual = true;
  ax_.hold_aw = !aw_first;
  ax_.hold_w = aw_first;
  ax_.addr = waddr;
  ax_.data = wdata;
  ax_.strb = 0xf;
  ax_.raddr = raddr;
  run_until([&] { return ax_.done; }, 20000,
            "AXI4-Lite read beside half a write and the write's response at " + hex(raddr) + ", " + hex(waddr));
  ax_.active = false;
  checks += 2;
  cover->axil_write(waddr, wdata, ax_.both.bresp);
  cover->axil_read(raddr, ax_.both.rdata, ax_.both.rresp);
  return ax_.both;
}

int Bench::read(uint32_t addr, uint32_t& data) {
  ax_ = Axil{};
  ax_.active = true;
  ax_.is_write = false;
  ax_.addr = addr;
  run_until([&] { return ax_.done; }, 20000, "AXI4-Lite read response at " + hex(addr));
  ax_.active = false;
  data = ax_.rdata;
  ++checks;
  cover->axil_read(addr, data, ax_.resp);
  return ax_.resp;
}

uint32_t Bench::rd(uint32_t addr) {
  uint32_t d = 0;
  const int r = read(addr, d);
  expect(r == kRespOkay, "read of " + hex(addr) + " answered " + std::to_string(r));
  return d;
}

void Bench::wr(uint32_t addr, uint32_t data) {
  const int r = write(addr, data);
  expect(r == kRespOkay, "write of " + hex(addr) + " answered " + std::to_string(r));
  model.reg_write(addr, data);
}

}  // namespace dgn
