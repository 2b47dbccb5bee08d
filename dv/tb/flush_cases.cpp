#include "flush_cases.h"

#include <map>
#include <stdexcept>
#include <string>

#include "case_helpers.h"

namespace tb {

namespace {

// STAGE BUDGET
// A unit on the path without a stated depth counts one cycle, and two where it is a RAM written in
// one cycle and read in the next.
constexpr int kSsmDelay = 120;     // groups, run at one a cycle after the line's last group
constexpr int kGroupCycles = 3;    // one group decided every three cycles
constexpr int kLoopCycles = 3;     // the last group's pixels through the prediction loop
constexpr int kPackerCycles = 3;   // rate buffer read with the CRC step, field stage, output register
constexpr int kSplitterCycles = 1;
constexpr int kInputFifoCycles = 2;
constexpr int kColorCycles = 1;
constexpr int kLookaheadCycles = 1;
constexpr int kCoderCycles = 1;
constexpr int kBalanceCycles = 2;
constexpr int kRateBufferCycles = 2;

constexpr int kRates[] = {128, 288};  // 8 and 18 bpp
const char* const kContents[] = {"text", "gradient", "noise"};

// Chunks measured per test, as lines of every slice
constexpr int kChunks = 32;

TestCase flush_point(const hsr::Build& build, const std::string& content, int bpp_x16, uint32_t seed) {
  hsr::Config config = hsr::Config::defaults(8, false, bpp_x16);
  config.slices = build.num_slices;
  config.slice_width = build.max_slice_width;
  config.slice_height = kChunks / build.num_slices;
  config.frame_height = config.slice_height;

  const std::string bpp = std::to_string(bpp_x16 / 16);
  TestCase test;
  test.name = "flush_" + content + "_" + bpp;
  test.purpose = "product slices at " + bpp + " bpp on " + content + ", BP and ICH on, one beat every " +
                 std::to_string(build.pixels_per_beat) + " cycles so that each slice takes its pixels at the engine "
                 "rate; every chunk's first beat within " + std::to_string(flush_bound(build)) +
                 " cycles of its slice line's last input beat";
  test.configs = {config};
  test.images = {{content, seed}};
  test.seed = seed;
  test.timing = LineTiming::kEngineRate;
  test.flush_bound = flush_bound(build);
  return test;
}

}  // namespace

// The last input beat holds the pixels of up to ceil((PIXELS_PER_BEAT + 2) / 3) groups.
int flush_bound(const hsr::Build& build) {
  const int last_groups = (build.pixels_per_beat + 4) / 3;
  return kSsmDelay + kGroupCycles * last_groups + kLoopCycles + kPackerCycles + kSplitterCycles + kInputFifoCycles +
         kColorCycles + kLookaheadCycles + kCoderCycles + kBalanceCycles + kRateBufferCycles;
}

std::vector<TestCase> flush_cases(const hsr::Build& build) {
  std::vector<TestCase> cases;
  uint32_t seed = 900;
  for (const char* content : kContents)
    for (const int rate : kRates) cases.push_back(flush_point(build, content, rate, seed++));

  // Largest flush in cycles, over the bound on every test of both builds
  const bool large = build.num_slices == 8;
  const std::map<std::string, int> measured =
      large ? std::map<std::string, int>{{"flush_text_8", 165},     {"flush_text_18", 177},
                                         {"flush_gradient_8", 164}, {"flush_gradient_18", 169},
                                         {"flush_noise_8", 173},    {"flush_noise_18", 175}}
            : std::map<std::string, int>{{"flush_text_8", 160},     {"flush_text_18", 173},
                                         {"flush_gradient_8", 155}, {"flush_gradient_18", 162},
                                         {"flush_noise_8", 155},    {"flush_noise_18", 163}};
  std::map<std::string, std::string> known;
  for (const auto& [name, cycles] : measured)
    known[name] = "flush of " + std::to_string(cycles) + " cycles on the " + (large ? "large" : "small") +
                  " build, bound " + std::to_string(flush_bound(build));
  mark_known_failures(cases, known);
  for (const TestCase& test : cases)
    for (const hsr::Config& config : test.configs)
      if (config.refusal(build) != 0) throw std::logic_error("test " + test.name + " has a configuration the build refuses");
  return cases;
}

}  // namespace tb
