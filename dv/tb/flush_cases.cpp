#include "flush_cases.h"

#include <algorithm>
#include <stdexcept>
#include <string>

#include "case_helpers.h"

namespace tb {

namespace {

// STAGE BUDGET
// The flush table of the architecture notes (Budgets), one constant a stage
constexpr int kSplitterCycles = 1;
constexpr int kInputFifoCycles = 2;   // RAM read, shift register load
constexpr int kColorCycles = 2;
constexpr int kLookaheadCycles = 4;   // assembly, flatness, SAD sums, BP offset
constexpr int kDecisionCycles = 3;    // two estimate cycles and the decision
constexpr int kMatchLagCycles = 2;    // the line's first matched group
constexpr int kLoopCycles = 3;
constexpr int kSizesCycles = 2;
constexpr int kCoderCycles = 3;
constexpr int kLengthFifoCycles = 1;
constexpr int kGroupCadence = 3;      // cycles between decisions
constexpr int kPackerCycles = 4;      // start, rate buffer read, field stage, output register
constexpr int kTransferCycles = 1;

// Mux-word model and release
constexpr int kSsmDelay = 120;      // groups
constexpr int kReleaseCycles = 3;   // last words into the rate buffer, release two cycles later

constexpr int kRates[] = {128, 288};  // 8 and 18 bpp
const char* const kContents[] = {"text", "gradient", "noise"};

// Chunks measured per test, as lines of every slice
constexpr int kChunks = 32;

int last_group_pixels(const hsr::Config& config) { return config.slice_width - 3 * ((config.slice_width - 1) / 3); }

int last_beat_cycles(const hsr::Build& build) { return build.pixels_per_beat - 1; }

int last_group_wait(const hsr::Config& config) { return kGroupCadence - last_group_pixels(config); }

// The line-end run steps the line's last min(G, SSM_DELAY + 1) groups, one a cycle.
int run_groups(const hsr::Config& config) {
  const int groups = (config.slice_width + 2) / 3;
  return std::min(groups, kSsmDelay + 1);
}

TestCase flush_point(const hsr::Build& build, const std::string& content, int bpp_x16, uint32_t seed) {
  hsr::Config config = hsr::Config::defaults(8, false, bpp_x16);
  config.slices = build.num_slices;
  config.slice_width = build.max_slice_width;
  config.slice_height = kChunks / build.num_slices;
  config.frame_height = config.slice_height;

  const std::string bpp = std::to_string(bpp_x16 / 16);
  const int bound = flush_bound(build, config);
  TestCase test;
  test.name = "flush_" + content + "_" + bpp;
  test.purpose = "product slices at " + bpp + " bpp on " + content + ", BP and ICH on, one beat every " +
                 std::to_string(build.pixels_per_beat) + " cycles so that each slice takes its pixels at the engine "
                 "rate; every chunk's first beat within " + std::to_string(bound) +
                 " cycles of its slice line's last input beat, " + std::to_string(first_line_backlog(build)) +
                 " more for slice 0 of the frame's first line";
  test.configs = {config};
  test.images = {{content, seed}};
  test.seed = seed;
  test.timing = LineTiming::kEngineRate;
  test.flush_bound = bound;
  test.flush_run_worst = 0;
  return test;
}

// The line-end runs with the most words of any test, on the registers of link_start_first_chunk_*.
TestCase flush_noise_tail(const hsr::Build& build, uint32_t seed) {
  const hsr::Config config = noise_tail_config(build, kChunks / build.num_slices);
  const int bound = flush_bound(build, config);
  TestCase test;
  test.name = "flush_noise_tail_12b_18";
  test.purpose = "product slices, 12-bit RGB at 18 bpp, M 32767, I 12000, RC_OFS -8, lines ending in noise after a "
                 "flat start, one beat every " + std::to_string(build.pixels_per_beat) + " cycles; every chunk's "
                 "first beat within " + std::to_string(bound) + " cycles of its slice line's last input beat, " +
                 std::to_string(first_line_backlog(build)) + " more for slice 0 of the frame's first line";
  test.configs = {config};
  test.images = {{"noise_tail", seed}};
  test.seed = seed;
  test.timing = LineTiming::kEngineRate;
  test.flush_bound = bound;
  test.flush_run_worst = 0;
  return test;
}

}  // namespace

int flush_bound(const hsr::Build& build, const hsr::Config& config) {
  const int front = kSplitterCycles + kInputFifoCycles + last_beat_cycles(build) + kColorCycles + kLookaheadCycles +
                    kDecisionCycles + kMatchLagCycles + last_group_wait(config) + kLoopCycles + kSizesCycles +
                    kCoderCycles + kLengthFifoCycles;
  const int run = run_groups(config) + kReleaseCycles;
  const int back = kPackerCycles + kTransferCycles;
  return front + run + back;
}

// The frame's second beat moves one cycle after the held first beat is taken.
int first_line_backlog(const hsr::Build& build) { return build.pixels_per_beat - 1; }

// The release is at a fixed deadline, so a chunk's word requests add nothing to its flush.
int run_extra_cycles(const hsr::EncodeResult& encoded, int line, int slice) { return 0; }

std::vector<TestCase> flush_cases(const hsr::Build& build) {
  std::vector<TestCase> cases;
  uint32_t seed = 900;
  for (const char* content : kContents)
    for (const int rate : kRates) cases.push_back(flush_point(build, content, rate, seed++));
  cases.push_back(flush_noise_tail(build, seed++));
  for (const TestCase& test : cases)
    for (const hsr::Config& config : test.configs)
      if (config.refusal(build) != 0) throw std::logic_error("test " + test.name + " has a configuration the build refuses");
  return cases;
}

}  // namespace tb
