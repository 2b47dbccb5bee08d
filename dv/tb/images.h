#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "hsr_model.h"

namespace tb {

// IMAGE SOURCES
// Kinds: text, ui, pq_text, gradient, noise, ich_thrash, and the rendered
// testsrc2, smptehdbars and mandelbrot. Directed tests also use near_white,
// saturated, flat, natural, and front_loaded, edge_text, bp_edge, bp_far,
// line_colours, noise_tail and tail_alternate, which follow the slice grid.
struct ImageSpec {
  std::string kind = "text";
  uint32_t seed = 1;
  int slice_width = 0;  // set by the testbench from the frame's configuration
};

bool is_rendered(const std::string& kind);
const std::vector<std::string>& generated_kinds();

// Samples in the low bit_depth bits of each field. RGB for RGB configurations,
// converted to YCbCr when ycbcr is set. Throws when a rendered image cannot be
// produced (no ffmpeg, a failed render or a short read).
hsr::Frame make_image(const ImageSpec& spec, int width, int height, int bit_depth, bool ycbcr);

// Sets random bits above the sample depth, which the encoder must ignore.
void add_upper_junk(hsr::Frame& frame, int bit_depth, uint32_t seed);

// QUALITY
struct Psnr {
  double component[3] = {0, 0, 0};
  double average = 0;  // from the summed squared error over all three components
};

Psnr psnr(const hsr::Frame& source, const hsr::Frame& decoded, int bit_depth);

// Writes both frames as raw video and runs ffmpeg's psnr filter on them.
// Throws when ffmpeg is missing or its output cannot be parsed.
Psnr ffmpeg_psnr(const hsr::Frame& source, const hsr::Frame& decoded, int bit_depth,
                 const std::string& workdir);

}  // namespace tb
