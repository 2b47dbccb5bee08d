#pragma once

#include <algorithm>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "cases.h"
#include "hsr_model.h"
#include "hsr_model_errors.h"
#include "images.h"

namespace tb {

// CONFIGURATIONS AND CASES
// BP and ICH are both on or both off.
inline hsr::Config make_config(int bit_depth, bool ycbcr, int bpp_x16, int slices, int width, int slice_height,
                               int height, bool modes = false) {
  hsr::Config config = hsr::Config::defaults(bit_depth, ycbcr, bpp_x16);
  config.bp_en = modes;
  config.ich_en = modes;
  config.slices = slices;
  config.slice_width = width;
  config.slice_height = slice_height;
  config.frame_height = height;
  return config;
}

// 12-bit RGB at 18 bpp with a large rate model and every RC_OFS at -8, other tables at their reset
// values. On the noise_tail image the flat start of each later line leaves the fullness low, so the
// noise at its end is coded finely and its last groups ask for many words.
inline hsr::Config noise_tail_config(const hsr::Build& build, int lines) {
  hsr::Config config;
  config.bit_depth = 12;
  config.slices = build.num_slices;
  config.slice_width = build.max_slice_width;
  config.slice_height = lines;
  config.frame_height = lines;
  config.bpp_x16 = 288;
  config.model_size = 32767;
  config.init_offset = 12000;
  config.qp_base = 5;
  config.flat_delta = 0;
  config.act_delta = 0;
  config.act_th = 36;
  config.ich_shift = 1;
  for (int& offset : config.rc_ofs) offset = -8;
  return config;
}

// A throughput point: the link starts at the exact rate with the first complete chunk, and the
// test checks input ready, gapless output and the latency bound.
inline void check_throughput_point(TestCase& test) {
  test.link_offset = 0;
  test.link_start_bits = true;
  test.check_throughput = true;
  test.check_sustained = true;
  test.check_latency = true;
}

inline TestCase make_case(const std::string& name, const std::string& purpose, const hsr::Config& config,
                          const std::string& image, uint32_t seed) {
  TestCase test;
  test.name = name;
  test.purpose = purpose;
  test.configs = {config};
  test.images = {{image, seed}};
  test.seed = seed;
  return test;
}

// Flags the named tests as known failures, each with what it saw.
inline void mark_known_failures(std::vector<TestCase>& tests, const std::map<std::string, std::string>& known) {
  for (TestCase& test : tests) {
    const auto found = known.find(test.name);
    if (found == known.end()) continue;
    test.known_failure = true;
    test.purpose += ". Known failure: " + found->second;
  }
}

// FRAMES OF A STREAM TEST
// Frame f draws its image from the test's image f, or the last one, with the seed moved per frame.
inline hsr::Frame image_of(const TestCase& test, const hsr::Config& config, int frame) {
  ImageSpec spec = test.images[std::min<size_t>(size_t(frame), test.images.size() - 1)];
  spec.seed += uint32_t(frame) * 17u;
  spec.slice_width = config.slice_width;
  return make_image(spec, config.slices * config.slice_width, config.frame_height, config.bit_depth, config.ycbcr);
}

inline std::vector<hsr::Chunk> chunks_of(const TestCase& test, const hsr::Config& config, int frame) {
  return hsr::encode(config, image_of(test, config, frame)).chunks;
}

inline void flip(hsr::Chunk& chunk, uint32_t bit) { chunk.bytes[bit >> 3] ^= uint8_t(0x80 >> (bit & 7)); }

inline int chunk_bit(const hsr::Chunk& chunk, uint32_t bit) { return chunk.bytes[bit >> 3] >> (7 - (bit & 7)) & 1; }

template <class Beat>
void append(std::vector<Beat>& script, const std::vector<Beat>& beats) {
  script.insert(script.end(), beats.begin(), beats.end());
}

// A frame's pixel beats, line by line.
inline std::vector<std::vector<hsr::PixelBeat>> pixel_lines(const hsr::Build& build, const hsr::Frame& frame) {
  const int beat = build.pixels_per_beat, beats = frame.width / beat;
  std::vector<std::vector<hsr::PixelBeat>> lines(frame.height);
  for (int y = 0; y < frame.height; ++y)
    for (int b = 0; b < beats; ++b) {
      hsr::PixelBeat pixels;
      for (int i = 0; i < beat; ++i) pixels.pixels.push_back(frame.pix[size_t(y) * frame.width + b * beat + i]);
      pixels.user = y == 0 && b == 0;
      pixels.last = b == beats - 1;
      lines[y].push_back(pixels);
    }
  return lines;
}

inline void append(std::vector<hsr::PixelBeat>& script, const std::vector<std::vector<hsr::PixelBeat>>& lines) {
  for (const auto& line : lines) script.insert(script.end(), line.begin(), line.end());
}

// Idle decoder input ahead of a frame start
inline long frame_gap(const hsr::Config& config, const hsr::Build& build) {
  const long line = std::max(long(config.slices) * config.slice_width / build.pixels_per_beat, long(config.slice_width));
  return 4 * line * std::max(1, config.slice_height) + 1000;
}

}  // namespace tb
