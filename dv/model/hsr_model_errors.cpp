#include "hsr_model_errors.h"

#include <stdexcept>

namespace hsr {

// ENCODER INPUT
namespace {

class InputRepair {
 public:
  InputRepair(const Build& build, const std::vector<Config>& banks) : build_(build), banks_(banks) {}

  void take(const PixelBeat& beat) {
    if (beat.user) {
      start_frame(beat);
      return;
    }
    if (dropping_) return;
    if (discarding_) {
      discarding_ = !beat.last;
      return;
    }
    if (!in_frame_) {
      result_.status |= kStatusExtraLines;
      return;
    }
    pixel_beat(beat);
  }

  RepairedInput finish() { return std::move(result_); }

 private:
  void start_frame(const PixelBeat& beat) {
    discarding_ = false;
    if (in_frame_ && (line_ > 0 || beat_ > 0)) {
      result_.status |= kStatusEarlySof;
      if (beat_ > 0) complete_line();
      end_frame();
    }
    if (next_bank_ >= banks_.size()) throw std::logic_error("repair_input: more frame starts than banks");
    RepairedFrame frame;
    frame.config = banks_[next_bank_++];
    frame.refusal = frame.config.refusal(build_);
    dropping_ = frame.refusal != 0;
    if (dropping_) {
      result_.status |= kStatusCfgRefused;
      in_frame_ = false;
    } else {
      const int width = frame.config.slices * frame.config.slice_width;
      frame.source.width = width;
      frame.source.height = frame.config.frame_height;
      frame.source.pix.assign(size_t(width) * size_t(frame.config.frame_height), 0);
      in_frame_ = true;
      line_ = 0;
      beat_ = 0;
    }
    result_.frames.push_back(std::move(frame));
    if (!dropping_) pixel_beat(beat);
  }

  RepairedFrame& frame() { return result_.frames.back(); }

  int line_beats() { return frame().config.slices * frame().config.slice_width / build_.pixels_per_beat; }

  void pixel_beat(const PixelBeat& beat) {
    const int width = frame().source.width;
    for (int i = 0; i < build_.pixels_per_beat; ++i)
      frame().source.pix[size_t(line_) * width + size_t(beat_) * build_.pixels_per_beat + i] = beat.pixels[i];
    last_pixel_ = beat.pixels[build_.pixels_per_beat - 1];
    ++beat_;
    if (beat_ == line_beats()) {
      if (!beat.last) {
        result_.status |= kStatusLongLine;
        discarding_ = true;
      }
      end_line();
    } else if (beat.last) {
      result_.status |= kStatusShortLine;
      complete_line();
    }
  }

  // the rest of the line repeats the last pixel received
  void complete_line() {
    const int width = frame().source.width;
    for (int x = beat_ * build_.pixels_per_beat; x < width; ++x)
      frame().source.pix[size_t(line_) * width + x] = last_pixel_;
    end_line();
  }

  void end_line() {
    beat_ = 0;
    ++line_;
    frame().lines = line_;
    if (line_ == frame().config.frame_height) end_frame();
  }

  void end_frame() {
    in_frame_ = false;
    line_ = 0;
    beat_ = 0;
  }

  Build build_;
  const std::vector<Config>& banks_;
  size_t next_bank_ = 0;
  RepairedInput result_;
  bool in_frame_ = false, dropping_ = false, discarding_ = false;
  int line_ = 0, beat_ = 0;
  uint64_t last_pixel_ = 0;
};

}  // namespace

RepairedInput repair_input(const Build& build, const std::vector<Config>& banks, const std::vector<PixelBeat>& beats) {
  InputRepair repair(build, banks);
  for (const PixelBeat& beat : beats) repair.take(beat);
  return repair.finish();
}

std::vector<Chunk> repaired_chunks(const RepairedFrame& frame) {
  if (frame.refusal != 0 || frame.lines == 0) return {};
  std::vector<Chunk> chunks = encode(frame.config, frame.source).chunks;
  chunks.resize(size_t(frame.lines) * size_t(frame.config.slices));
  return chunks;
}

// DECODER INPUT
namespace {

uint32_t keep_of_beat(uint32_t bits, int beat) {
  const int beats = chunk_beats(bits);
  if (beat < beats - 1) return 0xffffffffu;
  const uint32_t lanes = (bits + 7) / 8 - 32u * uint32_t(beats - 1);
  return lanes >= 32 ? 0xffffffffu : (1u << lanes) - 1;
}

class StreamReceiver {
 public:
  StreamReceiver(const Build& build, const std::vector<Config>& banks) : build_(build), banks_(banks) {}

  void take(const StreamBeat& beat) {
    if (beat.user) start_frame();
    else if (dropping_) return;
    else if (!in_frame_) {
      result_.status |= kStatusExtraChunks;
      return;
    }
    if (!dropping_) chunk_beat(beat);
  }

  ReceivedStream finish() { return std::move(result_); }

 private:
  void start_frame() {
    if (in_frame_) {
      result_.status |= kStatusShortFrame;
      result_.frames.back().cut_beats = beat_;
    }
    if (next_bank_ >= banks_.size()) throw std::logic_error("receive_stream: more frame starts than banks");
    ReceivedFrame frame;
    frame.config = banks_[next_bank_++];
    frame.refusal = frame.config.refusal(build_);
    dropping_ = frame.refusal != 0;
    in_frame_ = !dropping_;
    if (dropping_) result_.status |= kStatusCfgRefused;
    count_ = 0;
    beat_ = 0;
    result_.frames.push_back(std::move(frame));
  }

  void chunk_beat(const StreamBeat& beat) {
    ReceivedFrame& frame = result_.frames.back();
    const Config& config = frame.config;
    const int line = count_ / config.slices;
    const uint32_t bits = line_budget(config, line % config.slice_height);
    const int beats = chunk_beats(bits);
    if (beat_ == 0) {
      chunk_ = Chunk();
      chunk_.line = line;
      chunk_.slice = count_ % config.slices;
      chunk_.bits = bits;
      chunk_.bytes.assign((bits + 7) / 8, 0);
    }
    if (beat.keep != keep_of_beat(bits, beat_) || beat.last != (beat_ == beats - 1)) chunk_.damaged = true;
    for (int lane = 0; lane < 32; ++lane) {
      const size_t index = size_t(32 * beat_ + lane);
      if (index < chunk_.bytes.size()) chunk_.bytes[index] = beat.byte(lane);
    }
    if (++beat_ < beats) return;
    beat_ = 0;
    frame.chunks.push_back(std::move(chunk_));
    if (++count_ == config.frame_height * config.slices) {
      frame.complete = true;
      in_frame_ = false;
    }
  }

  Build build_;
  const std::vector<Config>& banks_;
  size_t next_bank_ = 0;
  ReceivedStream result_;
  bool in_frame_ = false, dropping_ = false;
  int count_ = 0, beat_ = 0;
  Chunk chunk_;
};

}  // namespace

std::vector<StreamBeat> stream_beats(const std::vector<Chunk>& chunks) {
  std::vector<StreamBeat> beats;
  for (size_t c = 0; c < chunks.size(); ++c) {
    const Chunk& chunk = chunks[c];
    const int count = chunk_beats(chunk.bits);
    for (int j = 0; j < count; ++j) {
      StreamBeat beat;
      beat.keep = keep_of_beat(chunk.bits, j);
      for (int lane = 0; lane < 32; ++lane) {
        const size_t index = size_t(32 * j + lane);
        if ((beat.keep >> lane & 1) && index < chunk.bytes.size())
          beat.data[lane >> 2] |= uint32_t(chunk.bytes[index]) << (8 * (lane & 3));
      }
      beat.last = j == count - 1;
      beat.user = c == 0 && j == 0;
      beats.push_back(beat);
    }
  }
  return beats;
}

ReceivedStream receive_stream(const Build& build, const std::vector<Config>& banks,
                              const std::vector<StreamBeat>& beats) {
  StreamReceiver receiver(build, banks);
  for (const StreamBeat& beat : beats) receiver.take(beat);
  return receiver.finish();
}

}  // namespace hsr
