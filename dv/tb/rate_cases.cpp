#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "case_helpers.h"
#include "cases.h"

namespace tb {

namespace {

constexpr int kRates[] = {128, 129, 200, 288};  // 8, 129/16, 12.5 and 18 bpp
const char* const kContents[] = {"noise", "text", "gradient"};

// Lines per point in the test suite, enough for the link buffer and the
// decoder's receive buffers to settle after the first lines.
constexpr int kShortLines = 16;

TestCase product_point(const hsr::Build& build, int bpp_x16, const std::string& content, LineTiming timing,
                       int lines, uint32_t seed) {
  hsr::Config config = hsr::Config::defaults(8, false, bpp_x16);
  config.slices = build.num_slices;
  config.slice_width = build.max_slice_width;
  config.slice_height = lines;
  config.frame_height = lines;

  TestCase test;
  const bool product = timing == LineTiming::kProduct;
  test.name = "throughput_" + std::to_string(bpp_x16) + "_" + content + (product ? "_product" : "_zero_blanking");
  test.purpose = "product geometry at " + std::to_string(bpp_x16) + "/16 bpp on " + content + ", " +
                 std::to_string(lines) + " lines at " + (product ? "product line timing" : "zero blanking") +
                 ", BP and ICH on; input ready on every active cycle, gapless decoder lines, link at the exact "
                 "rate from the first complete chunk";
  test.configs = {config};
  test.images = {{content, seed}};
  test.seed = seed;
  test.timing = timing;
  check_throughput_point(test);
  return test;
}

void add_product_points(std::vector<TestCase>& cases, const hsr::Build& build, int lines, uint32_t seed) {
  for (const LineTiming timing : {LineTiming::kProduct, LineTiming::kZeroBlanking})
    for (const int rate : kRates)
      for (const char* content : kContents) cases.push_back(product_point(build, rate, content, timing, lines, seed++));
}

// One slice row of 3840 lines at 129/16 bpp, where W x bpp_x16 leaves half a
// bit that carries from line to line. At W = 328 most UI groups are coded
// free, so the carried fraction reaches the fullness and the QP and a wrong
// carry changes the chunks. Zero blanking keeps the row short.
TestCase long_fraction_row(LineTiming timing) {
  hsr::Config config = hsr::Config::defaults(8, false, 129);
  config.bp_en = false;
  config.ich_en = false;
  config.slices = 1;
  config.slice_width = 328;
  config.slice_height = 3840;
  config.frame_height = 3840;

  TestCase test;
  const bool product = timing == LineTiming::kProduct;
  test.name = product ? "rate_129_3840_product" : "rate_129_3840";
  test.purpose = std::string("129/16 bpp over a 3840-line slice row of 328 pixels ") +
                 (product ? "at product line timing" : "with no blanking") +
                 ", the half bit carried throughout; every chunk B(L) long and no link drift at the end of the row";
  test.configs = {config};
  test.images = {{"ui", 201}};
  test.seed = 201;
  test.timing = timing;
  test.check_link_drift = true;
  return test;
}

// LINK STARTED BY THE FIRST CHUNK
// The link drains at the exact rate from the edge at which the frame's first chunk beat moves, into
// a buffer of two beats, so every later chunk must be at least as early against its line as the
// first one was.
constexpr int kLinkBufferBits = 512;

TestCase first_chunk_link(const std::string& name, const std::string& purpose, const hsr::Config& config,
                          const std::string& image, LineTiming timing, uint32_t seed) {
  TestCase test;
  test.name = name;
  test.purpose = purpose + "; link at the exact rate from the edge at which the first chunk beat moves, into a " +
                 std::to_string(kLinkBufferBits) + "-bit buffer, chunks and pixels bit-exact, no link underflow";
  test.configs = {config};
  test.images = {{image, seed}};
  test.seed = seed;
  test.timing = timing;
  test.slots_from_frame_start = true;
  test.link_offset = 0;
  test.link_from_first_beat = true;
  test.link_buffer_bits = kLinkBufferBits;
  test.link_start_bits = true;
  if (timing == LineTiming::kProduct) {
    test.check_latency = true;
    test.purpose += ", latency below two line times";
  }
  return test;
}

void add_first_chunk_links(std::vector<TestCase>& cases, const hsr::Build& build) {
  const bool small = build.max_slice_width >= 1280;

  TestCase noise_tail = first_chunk_link(
      "link_start_first_chunk_12b_noise_tail",
      std::to_string(build.num_slices) + " slices of " + std::to_string(build.max_slice_width) +
          ", 12-bit RGB at 18 bpp, M 32767, I 12000, RC_OFS -8; line 0 natural, later lines flat over the first 5/8 "
          "of every slice and noise over the rest, line time 1389",
      noise_tail_config(build, 3), "noise_tail", LineTiming::kProduct, 620);
  // the large build's product line time on both builds, which is not the small build's product timing
  noise_tail.line_cycles = 1389;
  if (small) {
    noise_tail.check_latency = false;
    noise_tail.purpose.erase(noise_tail.purpose.rfind(", latency below"));
  }
  cases.push_back(noise_tail);

  if (!small) {
    hsr::Config natural = hsr::Config::defaults(8, false, 288);
    natural.slices = build.num_slices;
    natural.slice_width = build.max_slice_width;
    natural.slice_height = 4;
    natural.frame_height = 4;
    cases.push_back(first_chunk_link("link_start_first_chunk_18bpp_zero_blanking",
                                     "product slices, 8-bit RGB at 18 bpp with the default tables, a natural image "
                                     "with no blanking",
                                     natural, "natural", LineTiming::kZeroBlanking, 621));
  }

  // Tails alternate between noise and flat from line to line, a quarter to half a slice long.
  uint32_t seed = 630;
  for (const int rate : {128, 288})
    for (const LineTiming timing : {LineTiming::kProduct, LineTiming::kZeroBlanking}) {
      hsr::Config config = hsr::Config::defaults(8, false, rate);
      config.slices = build.num_slices;
      config.slice_width = build.max_slice_width;
      config.slice_height = 7;
      config.frame_height = 7;
      const bool at_product = timing == LineTiming::kProduct;
      cases.push_back(first_chunk_link(
          "link_start_tail_sweep_" + std::to_string(rate / 16) + "bpp_" + (at_product ? "product" : "zero_blanking"),
          "product slices, 8-bit RGB at " + std::to_string(rate / 16) + " bpp, line 0 natural, then line tails "
              "alternating between noise and flat, " + (at_product ? "product line timing" : "no blanking"),
          config, "tail_alternate", timing, seed++));
    }
}

}  // namespace

std::vector<TestCase> rate_cases(const std::string& suite, const hsr::Build& build) {
  std::vector<TestCase> cases;
  const int full_height = build.num_slices == 8 ? 3840 : 2560;
  const bool small = build.max_slice_width >= 1280;

  // The row takes 1.3 million cycles, about three minutes on the small build
  // and several times that on the large one, so the test suite runs it on the
  // small build and the long suite on the large.
  const TestCase fraction_row = long_fraction_row(LineTiming::kZeroBlanking);
  if (suite == "test") {
    add_product_points(cases, build, kShortLines, 600);
    if (small) cases.push_back(fraction_row);
    add_first_chunk_links(cases, build);
  } else if (suite == "long") {
    add_product_points(cases, build, full_height, 700);
    for (TestCase& test : cases) test.name += "_full";
    if (!small) cases.push_back(fraction_row);
    cases.push_back(long_fraction_row(LineTiming::kProduct));
  }
  // Latencies above two line times of 960 cycles, measured on the large build's zero-blanking points
  // with START_BITS from the link rate and the registered ports.
  const std::map<std::string, std::string> slow = {
      {"throughput_128_gradient_zero_blanking", "2.130"},
      {"throughput_128_noise_zero_blanking", "2.131"},
      {"throughput_128_text_zero_blanking", "2.131"},
      {"throughput_129_gradient_zero_blanking", "2.131"},
      {"throughput_129_noise_zero_blanking", "2.132"},
      {"throughput_129_text_zero_blanking", "2.132"},
      {"throughput_200_gradient_zero_blanking", "2.150"},
      {"throughput_200_noise_zero_blanking", "2.149"},
      {"throughput_200_text_zero_blanking", "2.148"},
      {"throughput_288_gradient_zero_blanking", "2.172"},
      {"throughput_288_noise_zero_blanking", "2.172"},
      {"throughput_288_text_zero_blanking", "2.181"},
  };
  if (!small && suite == "test")
    for (TestCase& test : cases) {
      const auto found = slow.find(test.name);
      if (found == slow.end()) continue;
      test.known_failure = true;
      test.purpose += ". Known failure: latency " + found->second + " line times of 960 cycles on the large build";
    }

  // The full-height zero-blanking points miss two line times for the same reason as the short ones
  // (2.132 line times of 960 cycles on throughput_128_noise_zero_blanking_full).
  if (!small && suite == "long")
    for (TestCase& test : cases)
      if (test.name.find("_zero_blanking_full") != std::string::npos) {
        test.known_failure = true;
        test.purpose += ". Known failure: latency above two line times of 960 cycles on the large build";
      }
  for (const TestCase& test : cases)
    for (const hsr::Config& config : test.configs)
      if (config.refusal(build) != 0) throw std::logic_error("test " + test.name + " has a configuration the build refuses");
  return cases;
}

}  // namespace tb
