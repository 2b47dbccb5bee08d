#pragma once

#include <cstdint>
#include <vector>

#include "hsr_model.h"

namespace hsr {

// STATUS bits
enum : uint32_t {
  kStatusFrameDone = 1u << 0,
  kStatusCfgRefused = 1u << 1,
  kStatusShortLine = 1u << 2,  // encoder
  kStatusLongLine = 1u << 3,
  kStatusEarlySof = 1u << 4,
  kStatusExtraLines = 1u << 5,
  kStatusSliceError = 1u << 2,  // decoder
  kStatusShortFrame = 1u << 3,
  kStatusExtraChunks = 1u << 4,
  kStatusCrcError = 1u << 5,
};

// ENCODER INPUT
struct PixelBeat {
  std::vector<uint64_t> pixels;  // PIXELS_PER_BEAT bus pixels
  bool user = false, last = false;
};

struct RepairedFrame {
  Config config;
  uint32_t refusal = 0;
  Frame source;   // the input as the encoder completes it; lines from `lines` on are zero
  int lines = 0;  // lines coded before the frame ended
};

struct RepairedInput {
  std::vector<RepairedFrame> frames;  // one per frame start, refused ones included
  uint32_t status = 0;
};

// The encoder's handling of a damaged pixel stream. banks[f] is the staging copy that the
// f-th frame start loads.
RepairedInput repair_input(const Build& build, const std::vector<Config>& banks, const std::vector<PixelBeat>& beats);

// Chunks the encoder sends for a repaired frame: the first `lines` lines of its coded picture.
std::vector<Chunk> repaired_chunks(const RepairedFrame& frame);

// DECODER INPUT
// One beat of the chunk stream, chunk byte lane i in bits 8i .. 8i+7 of data.
struct StreamBeat {
  uint32_t data[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint32_t keep = 0;
  bool last = false, user = false;
  uint8_t byte(int lane) const { return uint8_t(data[lane >> 2] >> (8 * (lane & 3))); }
};

// The beats of a frame's chunks as a well-behaved sender puts them on the link.
std::vector<StreamBeat> stream_beats(const std::vector<Chunk>& chunks);

struct ReceivedFrame {
  Config config;
  uint32_t refusal = 0;
  std::vector<Chunk> chunks;  // whole chunks in arrival order, labelled by their count
  bool complete = false;      // every chunk arrived before the next frame start
  int cut_beats = 0;          // beats of a chunk cut by the next frame start
};

struct ReceivedStream {
  std::vector<ReceivedFrame> frames;  // one per frame start, refused ones included
  uint32_t status = 0;                // CFG_REFUSED, SHORT_FRAME and EXTRA_CHUNKS
};

// The decoder's framing of a chunk stream: chunks counted by B(L), tlast and tkeep checked.
ReceivedStream receive_stream(const Build& build, const std::vector<Config>& banks,
                              const std::vector<StreamBeat>& beats);

}  // namespace hsr
