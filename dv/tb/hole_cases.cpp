#include "hole_cases.h"

#include <map>
#include <stdexcept>
#include <string>

#include "case_helpers.h"
#include "hsr_model_errors.h"

namespace tb {

namespace {

// LAST-GROUP SYNTAX ERRORS
// A flip in a field of the last group of one slice's line whose first slice error the model
// finds at that group, for the given reason and nothing else in the frame. On a line that is not
// its slice row's last, the front opens the slice's next line in the parse cycle of that group,
// so the error must turn the opened line to fill.
StreamPlan last_group_error(const TestCase& test, int kind, int line, const std::string& reason) {
  const hsr::Config& config = test.configs[0];
  std::vector<hsr::Chunk> chunks = chunks_of(test, config, 0);
  const int slice = int(test.seed % uint32_t(config.slices));
  const int last = (config.slice_width + 2) / 3 - 1;
  const size_t index = size_t(line * config.slices + slice);
  const hsr::DecodeResult traced = hsr::decode(config, chunks, true);
  for (const hsr::FieldBits& field : traced.fields) {
    if (field.kind != kind || field.line != line || field.slice != slice || field.group != last) continue;
    for (uint32_t bit : field.bits) {
      std::vector<hsr::Chunk> damaged = chunks;
      flip(damaged[index], bit);
      const hsr::DecodeResult result = hsr::decode(config, damaged);
      if (result.faults.size() != 1) continue;
      const hsr::SliceFault& fault = result.faults[0];
      if (fault.slice != slice || fault.line != line || fault.group != last || fault.lenient ||
          fault.reason != reason)
        continue;
      StreamPlan plan;
      plan.description = "flip bit " + std::to_string(bit) + " of the chunk of line " + std::to_string(line) +
                         " slice " + std::to_string(slice) + ", model: " + fault.reason + " at group " +
                         std::to_string(fault.group) + " of " + std::to_string(last + 1);
      plan.dec_script = hsr::stream_beats(damaged);
      append(plan.dec_script, hsr::stream_beats(chunks_of(test, config, 1)));
      plan.dec_banks = {config, config};
      return plan;
    }
  }
  throw std::runtime_error("no flip in the last group of line " + std::to_string(line) + " gives \"" + reason +
                           "\" there alone");
}

}  // namespace

StreamPlan plan_hole_stream(const TestCase& test, const hsr::Build& build) {
  const hsr::Config& config = test.configs[0];
  const std::string& name = test.stream;
  if (name == "hole_last_group_prefix") return last_group_error(test, hsr::kFieldPrefix, 0, "size out of range");
  if (name == "hole_last_group_prefix_row_end")
    return last_group_error(test, hsr::kFieldPrefix, config.slice_height - 1, "size out of range");
  if (name == "hole_last_group_coarse") return last_group_error(test, hsr::kFieldCoarse, 0, "coarse code 10");
  throw std::logic_error("unknown hole scenario " + name);
}

std::vector<TestCase> hole_cases(const hsr::Build& build) {
  std::vector<TestCase> tests;
  const int all = build.num_slices;
  const int beat = build.pixels_per_beat;
  auto add = [&](const std::string& name, const std::string& purpose, const hsr::Config& config,
                 const std::string& image, uint32_t seed) -> TestCase& {
    tests.push_back(make_case(name, purpose, config, image, seed));
    return tests.back();
  };
  auto add_clamp = [&](const std::string& name, const std::string& purpose, const hsr::Config& config,
                       const std::string& image, uint32_t seed) -> TestCase& {
    TestCase& test = add(name, purpose, config, image, seed);
    test.cover_top_clamp = true;
    return test;
  };
  auto add_stream = [&](const std::string& name, const std::string& stream, const std::string& purpose,
                        const hsr::Config& config, const std::string& image, uint32_t seed) -> TestCase& {
    TestCase& test = add(name, purpose, config, image, seed);
    test.stream = stream;
    test.measure = false;
    return test;
  };

  // high-side clamps
  // QP_BASE at QP_MAX with every offset at 8 keeps a flat group at QP_MAX as well.
  auto at_top_qp = [](hsr::Config config) {
    config.qp_base = hsr::qp_max(config);
    for (int& offset : config.rc_ofs) offset = 8;
    return config;
  };
  const int narrow = hsr::kMinSliceWidth / beat * beat;
  const hsr::Config top_qp = at_top_qp(make_config(8, false, 128, all, narrow, 2, 4, true));
  add_clamp("clamp_rgb8_near_white", "8-bit RGB at 8 bpp near the top of the range, BP and ICH on: reconstruction and "
      "colour inverse clamped at the top", make_config(8, false, 128, all, narrow, 2, 4, true), "near_white", 950);
  TestCase& saturated = add_clamp("clamp_rgb8_saturated_qp_top", "8-bit RGB corners of the colour cube with every "
      "free group at QP_MAX (15), BP and ICH on: coarse, DPCM and BP reconstruction and the colour inverse clamped "
      "at the top", top_qp, "saturated", 951);
  saturated.min_free_qp = hsr::qp_max(top_qp);
  saturated.top_clamp_modes = {hsr::kModeCoarse, hsr::kModeDpcm, hsr::kModeBp};
  add_clamp("clamp_ycbcr8_near_white", "8-bit YCbCr at 12.5 bpp near the top of the range, BP and ICH on: BP "
      "reconstruction clamped at the top", make_config(8, true, 200, all, narrow, 2, 4, true), "near_white", 952)
      .top_clamp_modes = {hsr::kModeBp};
  hsr::Config deep = make_config(12, false, 200, all, 320 / beat * beat, 2, 4, true);
  add_clamp("clamp_rgb12_saturated", "12-bit RGB corners of the colour cube at 12.5 bpp: reconstruction and colour "
      "inverse clamped at the top", deep, "saturated", 953);
  const hsr::Config deep_ycbcr = at_top_qp(make_config(12, true, 128, all, 320 / beat * beat, 2, 4, false));
  add_clamp("clamp_ycbcr12_saturated_qp_top", "12-bit YCbCr corners of the colour cube with every free group at "
      "QP_MAX (23): reconstruction clamped at the top", deep_ycbcr, "saturated", 954)
      .min_free_qp = hsr::qp_max(deep_ycbcr);

  // syntax errors at a line's last group
  const hsr::Config modes = make_config(8, false, 160, all, (hsr::kMinSliceWidth + 72) / beat * beat, 2, 4, true);
  const hsr::Config coarse = make_config(8, false, 128, all, hsr::kMinSliceWidth, 2, 4, false);
  add_stream("err_last_group_prefix", "hole_last_group_prefix",
             "size prefix out of range in the last group of line 0, the slice's line 1 opened in that group's parse "
             "cycle: slice error, fill from that group to the row's end, next row exact",
             modes, "text", 955);
  add_stream("err_last_group_prefix_row_end", "hole_last_group_prefix_row_end",
             "size prefix out of range in the last group of a slice row's last line, the next row opened in that "
             "group's parse cycle: slice error, fill from that group, next row exact",
             modes, "ui", 956);
  add_stream("err_last_group_coarse", "hole_last_group_coarse",
             "coarse code 10 in the last group of line 0: slice error, fill from that group to the row's end, next "
             "row exact",
             coarse, "noise", 957);

  const std::map<std::string, KnownFailure> known = {};
  mark_known_failures(tests, known);
  return tests;
}

}  // namespace tb
