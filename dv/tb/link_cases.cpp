#include "link_cases.h"

#include <algorithm>
#include <stdexcept>
#include <string>

#include "case_helpers.h"

namespace tb {

namespace {

TestCase link_case(const std::string& name, const std::string& purpose, const hsr::Config& config,
                   const std::string& image, uint32_t seed, LinkRate rate) {
  TestCase test = make_case(name, purpose, config, image, seed);
  test.link_rate = rate;
  return test;
}

// Throughput at the product geometry, as the throughput tests but at a fixed link clock.
TestCase throughput_point(const hsr::Build& build, int bpp_x16, const std::string& content, LinkRate rate,
                          const std::string& clock, uint32_t seed) {
  hsr::Config config = hsr::Config::defaults(8, false, bpp_x16);
  config.slices = build.num_slices;
  config.slice_width = build.max_slice_width;
  config.slice_height = 16;
  config.frame_height = 16;
  TestCase test = link_case("link_throughput_" + std::to_string(bpp_x16) + "_" + content + "_" + clock,
                            "product geometry and line timing at " + std::to_string(bpp_x16) + "/16 bpp on " +
                                content + ", link_clk " + clock +
                                ": input ready on every active cycle, gapless decoder lines, latency below two "
                                "line times, link at the exact rate",
                            config, content, seed, rate);
  test.timing = LineTiming::kProduct;
  check_throughput_point(test);
  return test;
}

}  // namespace

std::vector<TestCase> link_cases(const hsr::Build& build) {
  std::vector<TestCase> cases;
  const int all = build.num_slices;
  const int width = build.max_slice_width;

  // L1
  for (const char* content : {"noise", "flat"}) {
    TestCase test = link_case(std::string("link_slowest_18bpp_") + content,
                              std::string("18 bpp ") + content + " on every slice with zero blanking at the slowest "
                              "allowed link_clk: input ready through active lines, no link underflow",
                              make_config(8, false, 288, all, width, 4, 8), content, 301, LinkRate::kSlowest);
    test.check_input_ready = true;
    cases.push_back(test);
  }

  // L2
  for (const int slices : {1, all}) {
    TestCase test = link_case("link_back_to_back_" + std::to_string(slices) + "_slice" + (slices > 1 ? "s" : ""),
                              "chunks sent as soon as the encoder has them, a beat every link_clk cycle, at the "
                              "slowest allowed link_clk: no gap inside a chunk, input ready through active lines",
                              make_config(8, false, slices == 1 ? 128 : 288, slices, width, 4, 8), "noise", 302,
                              LinkRate::kSlowest);
    test.link_greedy = true;
    test.check_input_ready = true;
    test.check_chunk_gaps = true;
    cases.push_back(test);
  }

  // L3
  TestCase rgb12 = link_case("link_slowest_rgb12_noise", "12-bit RGB noise at 18 bpp on every slice at the slowest "
                             "allowed link_clk, START_BITS from the link rate: gapless decoder output, no UNDERRUN",
                             make_config(12, false, 288, all, width, 4, 8), "noise", 303, LinkRate::kSlowest);
  rgb12.link_start_bits = true;
  rgb12.check_gapless = true;
  cases.push_back(rgb12);

  // L4
  const char* const resets[] = {"encoder_rst_n", "encoder_link_rst_n", "decoder_rst_n", "decoder_link_rst_n"};
  for (int which = 0; which < 4; ++which) {
    TestCase test = link_case(std::string("link_reset_") + resets[which],
                              std::string("reset of ") + resets[which] + " alone half way through frame 0, ports "
                              "closed behind it and open at their first cycle after it, frame 1 bit-exact",
                              make_config(8, false, 160, all, std::min(width, 320), 2, 6), "text",
                              uint32_t(304 + which), LinkRate::kDrawn);
    test.configs.push_back(test.configs[0]);
    test.images.push_back({"ui", uint32_t(310 + which)});
    test.domain_reset = which;
    cases.push_back(test);
  }

  // L5
  for (const LinkRate rate : {LinkRate::kSlowest, LinkRate::kDrawn}) {
    const bool slowest = rate == LinkRate::kSlowest;
    TestCase test = link_case(std::string("link_frames_changing_") + (slowest ? "slowest" : "drawn"),
                              "frames of one to " + std::to_string(all) + " slices and two to eight lines back to "
                              "back, each with a new configuration, at " +
                                  (slowest ? "the slowest allowed link_clk" : "a drawn link_clk"),
                              hsr::Config(), "text", slowest ? 320 : 321, rate);
    test.configs.clear();
    test.images.clear();
    const int depths[] = {8, 10, 12};
    const int rates[] = {128, 160, 200, 288};
    const int widths[] = {288, 320, 384};
    for (int f = 0; f < 8; ++f) {
      const int slices = 1 + f % all;
      const int lines = 2 + (f * 3 + (slowest ? 0 : 1)) % 7;
      const int slice_width = std::min(width, widths[f % 3]) / build.pixels_per_beat * build.pixels_per_beat;
      test.configs.push_back(make_config(depths[f % 3], f % 4 == 3, rates[f % 4], slices, slice_width,
                                         lines, lines, f % 2 == 1));
      test.images.push_back({generated_kinds()[f % generated_kinds().size()], uint32_t(330 + f)});
    }
    cases.push_back(test);
  }

  // throughput and latency at three link clocks
  cases.push_back(throughput_point(build, 288, "noise", LinkRate::kSlowest, "slowest", 340));
  cases.push_back(throughput_point(build, 288, "noise", LinkRate::kProduct, "product", 341));
  cases.push_back(throughput_point(build, 288, "noise", LinkRate::kEqual, "equal", 342));
  cases.push_back(throughput_point(build, 128, "text", LinkRate::kSlowest, "slowest", 343));

  // below the range
  // One slice, so that a beat every link cycle brings fewer bits than the engine takes and the
  // rate buffer fills within the frame, about seven lines in.
  TestCase below = link_case("link_below_range", "one slice of 18 bpp noise, link_clk at 0.6 of the configured "
                             "link's beat rate: encoder input ready falls inside lines, chunks and pixels exact, "
                             "UNDERRUN and its irq, no hang", make_config(8, false, 288, 1, width, 16, 16), "noise",
                             350, LinkRate::kBelowRange);
  below.link_start_bits = true;
  below.expect_underrun = true;
  below.expect_input_stall = true;
  cases.push_back(below);

  for (const TestCase& test : cases)
    for (const hsr::Config& config : test.configs)
      if (config.refusal(build) != 0) throw std::logic_error("test " + test.name + " has a configuration the build refuses");
  return cases;
}

}  // namespace tb
