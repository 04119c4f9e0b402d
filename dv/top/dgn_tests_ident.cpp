// =============================================================================
// dgn_tests_ident.cpp : identification registers against the build
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../../include/dgn_regs.h"
#include "dgn_testlib.h"

namespace dgn {
namespace {

// -----------------------------------------------------------------------------
// Identification table of the specification
// -----------------------------------------------------------------------------
constexpr uint32_t kRegVersion      = 0x0007C;
constexpr uint32_t kIdValue         = 0x44474E31;  // "DGN1"
constexpr uint32_t kVersionMajor    = 1;
constexpr uint32_t kVersionMinor    = 0;
constexpr unsigned kChannelsShift   = 0;
constexpr unsigned kStreamsShift    = 8;
constexpr unsigned kSampleBitsShift = 12;
constexpr unsigned kFftLog2Shift    = 16;
constexpr unsigned kMajorShift      = 16;

struct Ident {
  uint32_t    addr;
  std::string name;
  uint32_t    value;
};

unsigned exact_log2(int value) {
  unsigned n = 0;
  while ((1 << n) < value) ++n;
  expect((1 << n) == value, "FFT_MAX of the build " + std::to_string(value) + " is not a power of two");
  return n;
}

std::vector<Ident> ident_words(const Params& p) {
  const uint32_t params = uint32_t(p.channels) << kChannelsShift | uint32_t(p.streams) << kStreamsShift |
                          uint32_t(p.sample_bits) << kSampleBitsShift | exact_log2(p.fft_max) << kFftLog2Shift;
  return {{kRegId, "ID", kIdValue},
          {kRegParams, "PARAMS", params},
          {kRegVersion, "VERSION", kVersionMajor << kMajorShift | kVersionMinor}};
}

// -----------------------------------------------------------------------------
// ID, PARAMS and VERSION read over AXI4-Lite at the harness's build
// -----------------------------------------------------------------------------
void t_ident(Env& e) {
  Bench& b = e.b();
  const Params& p = b.params;
  const std::vector<Ident> words = ident_words(p);
  std::vector<std::string> problems;
  std::printf("build CHANNELS %d STREAMS %d SAMPLE_BITS %d FFT_MAX %d\n", p.channels, p.streams, p.sample_bits,
              p.fft_max);

  // C header against the table
  auto header = [&](bool ok, const std::string& what) {
    if (!ok) problems.push_back("C header: " + what);
  };
  header(DGN_REG_ID == kRegId && DGN_REG_PARAMS == kRegParams && DGN_REG_VERSION == kRegVersion,
         "register offsets");
  header(DGN_ID_VALUE == kIdValue, "DGN_ID_VALUE");
  header(DGN_VERSION_VALUE == words[2].value, "DGN_VERSION_VALUE");
  header(DGN_PARAMS_CHANNELS_SHIFT == kChannelsShift && DGN_PARAMS_STREAMS_SHIFT == kStreamsShift &&
             DGN_PARAMS_SAMPLE_BITS_SHIFT == kSampleBitsShift && DGN_PARAMS_FFT_LOG2_SHIFT == kFftLog2Shift,
         "PARAMS field positions");
  header(DGN_VERSION_MAJOR_SHIFT == kMajorShift && DGN_VERSION_MINOR_SHIFT == 0, "VERSION field positions");

  // First read after each core reset
  e.reset_all();
  for (const Ident& w : words) {
    b.core_reset(true);
    b.run(10);
    b.core_reset(false);
    uint32_t d = 0;
    const int resp = b.read(w.addr, d);
    if (resp != kRespOkay || d != w.value) {
      problems.push_back(w.name + " in the first read after core reset: " + hex(d) + " answered " +
                         std::to_string(resp) + ", expected " + hex(w.value));
    }
  }
  b.model.reset();
  e.reset_checker();

  // Fields as firmware splits them
  const uint32_t params = b.rd(kRegParams);
  const uint32_t version = b.rd(kRegVersion);
  const int channels = int((params & DGN_PARAMS_CHANNELS_MASK) >> DGN_PARAMS_CHANNELS_SHIFT);
  const int streams = int((params & DGN_PARAMS_STREAMS_MASK) >> DGN_PARAMS_STREAMS_SHIFT);
  const int sample_bits = int((params & DGN_PARAMS_SAMPLE_BITS_MASK) >> DGN_PARAMS_SAMPLE_BITS_SHIFT);
  const int fft_max = 1 << ((params & DGN_PARAMS_FFT_LOG2_MASK) >> DGN_PARAMS_FFT_LOG2_SHIFT);
  const uint32_t major = (version & DGN_VERSION_MAJOR_MASK) >> DGN_VERSION_MAJOR_SHIFT;
  const uint32_t minor = (version & DGN_VERSION_MINOR_MASK) >> DGN_VERSION_MINOR_SHIFT;
  std::printf("ID %s PARAMS %s VERSION %s: CHANNELS %d STREAMS %d SAMPLE_BITS %d FFT_MAX %d version %u.%u\n",
              hex(b.rd(kRegId)).c_str(), hex(params).c_str(), hex(version).c_str(), channels, streams, sample_bits,
              fft_max, major, minor);
  if (channels != p.channels) problems.push_back("PARAMS.CHANNELS " + std::to_string(channels));
  if (streams != p.streams) problems.push_back("PARAMS.STREAMS " + std::to_string(streams));
  if (sample_bits != p.sample_bits) problems.push_back("PARAMS.SAMPLE_BITS " + std::to_string(sample_bits));
  if (fft_max != p.fft_max) problems.push_back("PARAMS.FFT_LOG2 gives FFT_MAX " + std::to_string(fft_max));
  if (major != kVersionMajor || minor != kVersionMinor) {
    problems.push_back("VERSION " + std::to_string(major) + "." + std::to_string(minor));
  }

  // Writes ignored with OKAY, neighbours untouched
  b.wr(kRegCtrl, 0x1);
  b.wr(kRegIrqEnable, 0x2A5A);
  const uint32_t ctrl = b.rd(kRegCtrl);
  const uint32_t irq_enable = b.rd(kRegIrqEnable);
  for (const Ident& w : words) {
    const int full = b.write(w.addr, ~w.value);
    const uint32_t after_full = b.rd(w.addr);
    const int zero = b.write(w.addr, 0, 0xf);
    const int lane = b.write(w.addr, 0xFFFFFFFFu, 0x3);
    const uint32_t after_strobed = b.rd(w.addr);
    if (full != kRespOkay || zero != kRespOkay || lane != kRespOkay) {
      problems.push_back(w.name + ": writes answered " + std::to_string(full) + ", " + std::to_string(zero) + ", " +
                         std::to_string(lane));
    }
    if (after_full != w.value || after_strobed != w.value) {
      problems.push_back(w.name + " changed by a write: " + hex(after_full) + ", " + hex(after_strobed));
    }
  }
  if (b.rd(kRegCtrl) != ctrl) problems.push_back("CTRL changed by writes to the identification registers");
  if (b.rd(kRegIrqEnable) != irq_enable) {
    problems.push_back("IRQ_ENABLE changed by writes to the identification registers");
  }

  // Unmapped words beside VERSION and at its offset in other pages
  for (uint32_t a : {0x00070u, 0x00074u, 0x00078u, 0x0017Cu, 0x0027Cu, 0x00F7Cu}) {
    uint32_t d = 0xdeadbeef;
    const int r = b.read(a, d);
    const int w = b.write(a, 0xFFFFFFFFu);
    if (r != kRespDecerr || d != 0 || w != kRespDecerr) {
      problems.push_back("unmapped " + hex(a) + ": read " + std::to_string(r) + " with " + hex(d) + ", write " +
                         std::to_string(w));
    }
  }
  for (const Ident& w : words) {
    const uint32_t d = b.rd(w.addr);
    if (d != w.value) problems.push_back(w.name + " reads " + hex(d) + " at the end");
  }

  for (size_t k = 0; k < problems.size() && k < 20; ++k) std::printf("PROBLEM %s\n", problems[k].c_str());
  expect(problems.empty(), std::to_string(problems.size()) + " identification problems");
  b.wr(kRegCtrl, 0x2);
  e.finish();
}

struct Register {
  Register() { extra_tests()["ident"] = {t_ident, 200000}; }
} register_ident_tests;

}  // namespace
}  // namespace dgn
