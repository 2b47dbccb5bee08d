#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <type_traits>
#include <vector>

// BUILD
// The parameters and MIN_SLICE_WIDTH come from the Makefile.
constexpr int kSlices = TB_NUM_SLICES;
constexpr int kBeat = TB_PIXELS_PER_BEAT;
constexpr int kMaxWidth = TB_MAX_SLICE_WIDTH;
constexpr int kMinWidth = TB_MIN_SLICE_WIDTH;
constexpr int kBusBits = 256;
constexpr uint64_t kPixelMask = (uint64_t(1) << 36) - 1;
constexpr long kTimeout = 400000;

// REGISTER MAP
constexpr uint32_t kId = 0x000, kCtrl = 0x010, kStatus = 0x014, kIrqEnable = 0x018,
                   kIrqPending = 0x01C, kFrameCount = 0x020, kRefusal = 0x028, kFormat = 0x040,
                   kGeometry = 0x044, kHeight = 0x048, kRate = 0x04C, kRcModel = 0x050;
constexpr uint32_t kIdEncoder = 0x48534501;

enum Event { kRefused = 1, kShortLine = 2, kLongLine = 3, kEarlySof = 4, kExtraLines = 5 };
const char* const kEventNames[6] = {"FRAME_DONE", "CFG_REFUSED", "SHORT_LINE",
                                    "LONG_LINE",  "EARLY_SOF",   "EXTRA_LINES"};

inline int errors = 0;

#define CHECK(cond, ...)                            \
  do {                                              \
    if (!(cond)) {                                  \
      std::fprintf(stderr, "ERROR: " __VA_ARGS__);  \
      std::fputc('\n', stderr);                     \
      if (++errors >= 10) std::exit(1);             \
    }                                               \
  } while (0)

// SIGNAL ACCESS
template <typename T>
inline bool get_bit(const T& signal, int bit) {
  if constexpr (std::is_integral_v<T>) return (uint64_t(signal) >> bit) & 1;
  else return (signal[bit / 32] >> (bit % 32)) & 1;
}

template <typename T>
void put_bit(T& signal, int bit, bool value) {
  if constexpr (std::is_integral_v<T>) {
    const T mask = T(T(1) << bit);
    signal = value ? T(signal | mask) : T(signal & ~mask);
  } else {
    const uint32_t mask = uint32_t(1) << (bit % 32);
    signal[bit / 32] = value ? (signal[bit / 32] | mask) : (signal[bit / 32] & ~mask);
  }
}

template <typename T>
uint64_t get_field(const T& signal, int low, int width) {
  uint64_t value = 0;
  for (int bit = width - 1; bit >= 0; bit--) value = (value << 1) | get_bit(signal, low + bit);
  return value;
}

template <typename T>
void put_field(T& signal, int low, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) put_bit(signal, low + bit, (value >> bit) & 1);
}

// CONFIGURATION AND ITS CHECK
struct Config {
  int depth_code = 0;  // 0: 8, 1: 10, 2: 12, 3: refused
  bool ycbcr = false;
  int slices = 1, width = TB_MIN_SLICE_WIDTH, slice_height = 8, frame_height = 8, bpp_x16 = 128;
  int model_size = 8192, init_offset = 6144;
  bool crc_en = false;
};

inline int comp_bits(const Config& cfg, int k) {
  const int bd = cfg.depth_code == 1 ? 10 : cfg.depth_code == 2 ? 12 : 8;
  return (k == 0 || cfg.ycbcr) ? bd : bd + 1;
}

// X and f of the bitstream note, 8-bit values for BIT_DEPTH 3.
inline int worst_group(const Config& cfg) {
  int total = 7;
  for (int k = 0; k < 3; k++) total += 5 * (comp_bits(cfg, k) + 1) + 1;
  return total;
}

// f', the flush bound with the 32-bit chunk CRC counted in it when CRC_EN is set.
inline int flush_bound(const Config& cfg) {
  int total = cfg.crc_en ? 32 : 0;
  for (int k = 0; k < 3; k++) {
    const int length = 5 * (comp_bits(cfg, k) + 1) + 1 + (k == 0 ? 7 : 0);
    total += std::max(54, length) + 47;
  }
  return total;
}

// Reasons of the Refused frames table.
inline uint32_t refusal(const Config& cfg) {
  uint32_t reasons = 0;
  if (cfg.slices == 0 || cfg.slices > kSlices) reasons |= 1u << 0;
  if (cfg.width < kMinWidth || cfg.width > kMaxWidth) reasons |= 1u << 1;
  const int groups = (cfg.width + 2) / 3, budget_min = cfg.width * cfg.bpp_x16 / 16;
  const bool rate_out = cfg.bpp_x16 < 128 || cfg.bpp_x16 > 288;
  if (cfg.crc_en && !rate_out && worst_group(cfg) + 18 * (groups - 1) + flush_bound(cfg) > budget_min)
    reasons |= 1u << 1;
  if (cfg.width % kBeat != 0) reasons |= 1u << 2;
  if (cfg.bpp_x16 < 128 || cfg.bpp_x16 > 288) reasons |= 1u << 3;
  if (cfg.slice_height == 0 || cfg.frame_height == 0 || cfg.frame_height % cfg.slice_height != 0)
    reasons |= 1u << 4;
  if (cfg.depth_code == 3) reasons |= 1u << 5;
  if (cfg.init_offset < flush_bound(cfg) + 18 || cfg.model_size < cfg.init_offset + worst_group(cfg) ||
      cfg.model_size > 32767)
    reasons |= 1u << 6;
  return reasons;
}

// REFERENCE OF THE INPUT SIDE
// Interprets the pixel stream as the Stream errors section of the interface note
// says: what each slice FIFO receives, which events are raised and which frames
// reach the chunk stream with how many lines.
struct InBeat {
  std::vector<uint64_t> pix;
  bool user = false, last = false;
};

struct PushBeat {
  std::vector<uint64_t> pix;
  bool frame_first = false, line_first = false, line_last = false;
  int parity = 0;
};

struct FrameOut {
  Config config;
  int lines = -1;
  std::vector<uint64_t> pix;  // the lines as repaired, raster order
};

class Reference {
 public:
  std::deque<PushBeat> slice_beats[kSlices];
  std::vector<FrameOut> frames;  // accepted frames, lines -1 until the frame ends
  long events[6] = {};
  uint32_t last_refusal = 0;
  uint32_t sticky = 0;
  long cuts = 0;
  long reason_hits[7] = {};

  void beat(const InBeat& in, const Config& frame_config) {
    if (in.user) {
      if (state_ == kActive) {
        raise(kEarlySof);
        if (pos_ > 0) {
          fill();
          finish_line();
        }
        if (line_ < cfg_.frame_height) cuts++;
        end_frame();
      }
      tail_ = false;
      const uint32_t reasons = refusal(frame_config);
      if (reasons) {
        raise(kRefused);
        last_refusal = reasons;
        for (int bit = 0; bit < 7; bit++) reason_hits[bit] += (reasons >> bit) & 1;
        state_ = kDrop;
        return;
      }
      cfg_ = frame_config;
      frames.push_back({cfg_, -1, {}});
      state_ = kActive;
      parity_ = next_parity_;
      next_parity_ ^= 1;
      pos_ = 0;
      line_ = 0;
      push(in);
      return;
    }
    if (tail_) {
      if (in.last) tail_ = false;
      return;
    }
    if (state_ == kIdle) {
      raise(kExtraLines);
      return;
    }
    if (state_ == kDrop) return;
    push(in);
  }

  bool frame_open() const { return state_ == kActive; }
  int beats_per_line() const { return cfg_.slices * slice_beats_per_line(); }

 private:
  enum State { kIdle, kActive, kDrop };
  State state_ = kIdle;
  bool tail_ = false;
  Config cfg_;
  int parity_ = 0, next_parity_ = 0, pos_ = 0, line_ = 0;
  uint64_t last_pix_ = 0;
  std::vector<uint64_t> line_pix_;

  int slice_beats_per_line() const { return cfg_.width / kBeat; }

  void raise(Event event) {
    events[event]++;
    sticky |= 1u << event;
  }

  void emit(const std::vector<uint64_t>& pix) {
    const int per_slice = slice_beats_per_line();
    const int slice = pos_ / per_slice, x = pos_ % per_slice;
    PushBeat beat;
    beat.pix = pix;
    beat.frame_first = line_ == 0 && x == 0;
    beat.line_first = x == 0;
    beat.line_last = x == per_slice - 1;
    beat.parity = parity_;
    slice_beats[slice].push_back(beat);
    line_pix_.insert(line_pix_.end(), pix.begin(), pix.end());
    pos_++;
  }

  void fill() {
    while (pos_ < beats_per_line()) emit(std::vector<uint64_t>(kBeat, last_pix_));
  }

  void push(const InBeat& in) {
    emit(in.pix);
    last_pix_ = in.pix.back();
    if (in.last && pos_ < beats_per_line()) {
      raise(kShortLine);
      fill();
      line_done();
    } else if (pos_ == beats_per_line()) {
      if (!in.last) {
        raise(kLongLine);
        tail_ = true;
      }
      line_done();
    }
  }

  void finish_line() {
    FrameOut& frame = frames.back();
    frame.pix.insert(frame.pix.end(), line_pix_.begin(), line_pix_.end());
    line_pix_.clear();
    pos_ = 0;
    line_++;
  }

  void line_done() {
    finish_line();
    if (line_ == cfg_.frame_height) end_frame();
  }

  void end_frame() {
    frames.back().lines = line_;
    state_ = kIdle;
  }
};

// Hash of a position, for pixel and chunk contents.
inline uint64_t mix(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdULL;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ULL;
  return value ^ (value >> 33);
}

// SCENARIO
inline Config random_config(std::mt19937& random) {
  Config cfg;
  cfg.depth_code = int(random() % 3);
  cfg.ycbcr = random() % 3 == 0;
  cfg.slices = 1 + int(random() % kSlices);
  const int low = (kMinWidth + kBeat - 1) / kBeat, high = std::min(kMaxWidth, 400) / kBeat;
  cfg.width = kBeat * (low + int(random() % (high - low + 1)));
  cfg.slice_height = 1 + int(random() % 3);
  cfg.frame_height = cfg.slice_height * (1 + int(random() % 3));
  cfg.bpp_x16 = 128 + int(random() % 161);
  return cfg;
}

// Breaks one to three limits of the Refused frames table, the rate model included.
inline Config refused_config(std::mt19937& random) {
  Config cfg = random_config(random);
  const int breaks = 1 + int(random() % 3);
  for (int i = 0; i < breaks; i++) {
    switch (random() % 12) {
      case 0: cfg.slices = 0; break;
      case 1: cfg.slices = kSlices + 1 + int(random() % (15 - kSlices)); break;
      case 2: cfg.width = int(random() % kMinWidth); break;
      case 3: cfg.width = kMaxWidth + 1 + int(random() % (2047 - kMaxWidth)); break;
      case 4: cfg.width = kMinWidth + 1 + int(random() % (kMaxWidth - kMinWidth)); break;
      case 5: cfg.bpp_x16 = random() % 2 ? int(random() % 128) : 289 + int(random() % 223); break;
      case 6: cfg.slice_height = 0; break;
      case 7: cfg.frame_height = random() % 2 ? 0 : cfg.slice_height * 2 + (cfg.slice_height > 1 ? 1 : 0); break;
      case 8: cfg.depth_code = 3; break;
      case 9: cfg.init_offset = flush_bound(cfg) + 17 - int(random() % 50); break;
      case 10: cfg.model_size = cfg.init_offset + worst_group(cfg) - 1 - int(random() % 50); break;
      default: cfg.model_size = 32768 + int(random() % 32768); break;
    }
  }
  if (cfg.frame_height == 0 && cfg.slice_height == 0) cfg.frame_height = 1;
  return cfg;
}

// Every limit of the Refused frames table on both sides of its edge, one at a time.
inline std::vector<Config> edge_configs() {
  Config base;
  base.slices = 1;
  base.width = kMinWidth;
  base.slice_height = 1;
  base.frame_height = 2;
  std::vector<Config> out;
  auto add = [&](auto change) {
    Config cfg = base;
    change(cfg);
    out.push_back(cfg);
  };
  add([](Config& c) { c.slices = 0; });
  add([](Config& c) { c.slices = kSlices; });
  add([](Config& c) { c.slices = kSlices + 1; });
  add([](Config& c) { c.slices = 15; });
  add([](Config& c) { c.width = kMinWidth - 8; });
  add([](Config& c) { c.width = kMinWidth - 1; });
  add([](Config& c) { c.width = kMaxWidth; });
  add([](Config& c) { c.width = kMaxWidth + 8; });
  add([](Config& c) { c.width = 2047; });
  add([](Config& c) { c.width = kMinWidth + std::max(1, kBeat / 2); });
  add([](Config& c) { c.bpp_x16 = 127; });
  add([](Config& c) { c.bpp_x16 = 288; });
  add([](Config& c) { c.bpp_x16 = 289; });
  add([](Config& c) { c.bpp_x16 = 511; });
  add([](Config& c) { c.slice_height = 0; });
  add([](Config& c) { c.frame_height = 0; });
  add([](Config& c) { c.slice_height = 2; c.frame_height = 3; });
  add([](Config& c) { c.slice_height = 3; c.frame_height = 3; });
  add([](Config& c) { c.depth_code = 3; });
  add([](Config& c) { c.depth_code = 3; c.init_offset = flush_bound(c) + 17; });
  for (int depth = 0; depth < 3; depth++) {
    for (int ycbcr = 0; ycbcr < 2; ycbcr++) {
      add([&](Config& c) { c.depth_code = depth; c.ycbcr = ycbcr; c.init_offset = flush_bound(c) + 18;
                           c.model_size = c.init_offset + worst_group(c); });
      add([&](Config& c) { c.depth_code = depth; c.ycbcr = ycbcr; c.init_offset = flush_bound(c) + 17; });
      add([&](Config& c) { c.depth_code = depth; c.ycbcr = ycbcr;
                           c.model_size = c.init_offset + worst_group(c) - 1; });
    }
  }
  for (int width = kMinWidth; width <= kMinWidth + 8; width += std::max(2, kBeat)) {
    add([&](Config& c) { c.crc_en = true; c.depth_code = 2; c.width = width; });
  }
  for (int depth = 0; depth < 3; depth++) {
    add([&](Config& c) { c.crc_en = true; c.depth_code = depth; c.width = kMinWidth + 8;
                         c.init_offset = flush_bound(c) + 18; c.model_size = c.init_offset + worst_group(c); });
    add([&](Config& c) { c.crc_en = true; c.depth_code = depth; c.width = kMinWidth + 8;
                         c.init_offset = flush_bound(c) + 17; });
  }
  add([](Config& c) { c.model_size = 32767; });
  add([](Config& c) { c.model_size = 32768; });
  add([](Config& c) { c.model_size = 65535; c.init_offset = 65535; });
  add([](Config& c) { c.slices = 0; c.width = 2047; c.bpp_x16 = 0; c.slice_height = 0; c.depth_code = 3;
                      c.model_size = 0; });
  return out;
}

template <typename Bench>
void send_frame(Bench& bench, std::mt19937& random, const Config& cfg, bool cut, bool extra) {
  std::vector<InBeat> beats;
  if (refusal(cfg)) {
    const int count = 1 + int(random() % 40);
    for (int i = 0; i < count; i++) beats.push_back(bench.random_beat(i == 0, random() % 10 == 0));
  } else {
    const int per_line = cfg.slices * cfg.width / kBeat;
    for (int line = 0; line < cfg.frame_height; line++) {
      int length = per_line;
      bool tlast = true;
      const int kind = int(random() % 100);
      if (kind < 10) length = 1 + int(random() % (per_line - 1));  // short
      else if (kind < 18) length = per_line + 1 + int(random() % 20);  // long
      else if (kind < 21) tlast = false;  // no tlast at all
      for (int i = 0; i < length; i++) {
        beats.push_back(bench.random_beat(false, tlast && i == length - 1));
      }
    }
    beats.front().user = true;
    if (cut && beats.size() > 1) beats.resize(1 + random() % (beats.size() - 1));
  }
  if (extra) {
    const int count = 1 + int(random() % 12);
    for (int i = 0; i < count; i++) beats.push_back(bench.random_beat(false, random() % 4 == 0));
  }
  for (const InBeat& beat : beats) bench.send(beat, cfg);
}
