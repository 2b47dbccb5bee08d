#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <string>

#include "hsr_model.h"
#include "signals.h"

namespace tb {

// B(L) from its definition, apart from the model's own computation.
inline uint32_t chunk_budget(const hsr::Config& config, int line_in_row) {
  const long long product = (long long)config.slice_width * config.bpp_x16;
  return uint32_t((line_in_row + 1) * product / 16 - line_in_row * product / 16);
}

// CHUNK LENGTHS ON THE BUS
// Each chunk the encoder sends must take ceil(B(L) / 256) beats and
// ceil(B(L) / 8) kept bytes, with zero bits past B(L) in its last byte. The
// chunk's line and slice follow from its place in the frame.
class ChunkBudgetCheck {
 public:
  struct Totals {
    long chunks = 0;
    long long bits = 0;  // sum of B(L) over the chunks sent
  };

  // Returns the error of a chunk that ends with this beat, or an empty text.
  std::string take(int frame, const hsr::Config& config, const ChunkBeat& beat) {
    if (frame != frame_) {
      frame_ = frame;
      beats_ = 0;
      bytes_ = 0;
    }
    ++beats_;
    bytes_ += __builtin_popcount(beat.keep);
    if (!beat.last) return "";

    Totals& totals = totals_[frame];
    const int line = int(totals.chunks / config.slices);
    const int slice = int(totals.chunks % config.slices);
    const uint32_t budget = chunk_budget(config, line % config.slice_height);
    const int want_beats = int((budget + 255) / 256);
    const int want_bytes = int((budget + 7) / 8);
    char text[200] = "";
    if (beats_ != want_beats || bytes_ != want_bytes) {
      snprintf(text, sizeof text, "chunk of frame %d line %d slice %d has %d beats and %d kept bytes, B(L) = %u bits "
               "needs %d and %d", frame, line, slice, beats_, bytes_, budget, want_beats, want_bytes);
    } else if (budget % 8 != 0) {
      const int lane = (want_bytes - 1) % 32;
      const uint32_t pad_mask = (1u << (8 - budget % 8)) - 1;
      if (beat.byte(lane) & pad_mask)
        snprintf(text, sizeof text, "chunk of frame %d line %d slice %d has nonzero bits past B(L) = %u in its last "
                 "byte (0x%02x)", frame, line, slice, budget, beat.byte(lane));
    }
    ++totals.chunks;
    totals.bits += budget;
    beats_ = 0;
    bytes_ = 0;
    return text;
  }

  Totals totals(int frame) const {
    auto found = totals_.find(frame);
    return found == totals_.end() ? Totals() : found->second;
  }

 private:
  int frame_ = -1;
  int beats_ = 0, bytes_ = 0;
  std::map<int, Totals> totals_;
};

}  // namespace tb
