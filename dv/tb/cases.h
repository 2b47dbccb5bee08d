#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "hsr_model.h"
#include "images.h"

namespace tb {

enum class LineTiming { kZeroBlanking, kProduct };

struct TestCase {
  std::string name;
  std::string purpose;
  bool known_failure = false;  // listed and not counted while the RTL lacks a mode it needs

  std::vector<hsr::Config> configs;  // one per frame
  std::vector<ImageSpec> images;     // one per frame
  bool upper_junk = false;           // random bits above the sample depth

  LineTiming timing = LineTiming::kZeroBlanking;
  bool backpressure = false;  // random stalls, link bypassed
  int link_offset = 256;      // cycles after the first chunk of a frame is complete
  uint32_t seed = 1;

  bool measure = true;           // print the throughput and latency figures
  bool check_targets = false;    // full input ready, full output rate, latency below two lines
  bool check_sustained = false;  // decoder output lines no further apart than source lines
  bool quality = false;          // print RGB PSNR, own and ffmpeg
  bool cover_full_region = false;  // the model must reach fullness region 15
};

// Suites: test, long, quality. The list depends on the build's limits.
std::vector<TestCase> suite(const std::string& name, const hsr::Build& build);

}  // namespace tb
