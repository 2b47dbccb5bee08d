#include "hsr_model.h"

#include <algorithm>
#include <array>
#include <cstdlib>
#include <deque>
#include <map>
#include <stdexcept>
#include <string>
#include <utility>

namespace hsr {
namespace {

// CONSTANTS
constexpr int kCoarseCost = 18;
constexpr int kWordBits = 48;
constexpr int kHistorySize = 32;
constexpr int kIndexBits = 5;
constexpr int kBpOffsetMax = 9;
constexpr int kMaxModelSize = 32767;
constexpr int kSsmDelay = 120;

[[noreturn]] void fail(const std::string& what) {
  throw std::runtime_error("hsr model check failed: " + what);
}

// Build the message only on failure, so the per-sample checks stay cheap.
#define HSR_REQUIRE(condition, message) \
  do {                                  \
    if (!(condition)) fail(message);    \
  } while (0)

std::string where(int line, int slice, int group) {
  return " (line " + std::to_string(line) + ", slice " + std::to_string(slice) + ", group " +
         std::to_string(group) + ")";
}

// PIXELS
struct Pixel {
  int c[3] = {0, 0, 0};
  bool operator==(const Pixel& other) const {
    return c[0] == other.c[0] && c[1] == other.c[1] && c[2] == other.c[2];
  }
};

using GroupPixels = std::array<Pixel, 3>;

int floor_half(int value) { return value >= 0 ? value / 2 : -((1 - value) / 2); }

uint64_t pack_coded(const Pixel& pixel) {
  return uint64_t(pixel.c[0]) | uint64_t(pixel.c[1]) << 12 | uint64_t(pixel.c[2]) << 25;
}

Pixel unpack_coded(uint64_t value) {
  Pixel pixel;
  pixel.c[0] = int(value & 0xfff);
  pixel.c[1] = int((value >> 12) & 0x1fff);
  pixel.c[2] = int((value >> 25) & 0x1fff);
  return pixel;
}

int depth_of(const Config& cfg) {
  return (cfg.bit_depth == 8 || cfg.bit_depth == 10 || cfg.bit_depth == 12) ? cfg.bit_depth : 0;
}

// DERIVED CONFIGURATION
struct Derived {
  int depth = 8;
  int bits[3] = {8, 9, 9};
  int mid[3] = {0, 0, 0};
  int max_value[3] = {0, 0, 0};
  int width = 0, groups = 0, slices = 0, slice_height = 0, height = 0, rows = 0;
  int lmax[3] = {0, 0, 0};
  int worst = 0, flush = 0, qp_max = 0;
};

Derived derive(const Config& cfg) {
  Derived d;
  d.depth = cfg.bit_depth;
  for (int k = 0; k < 3; ++k) {
    d.bits[k] = comp_bits(cfg, k);
    d.mid[k] = 1 << (d.bits[k] - 1);
    d.max_value[k] = (1 << d.bits[k]) - 1;
    d.lmax[k] = elem_len_max(cfg, k);
  }
  d.width = cfg.slice_width;
  d.groups = (cfg.slice_width + 2) / 3;
  d.slices = cfg.slices;
  d.slice_height = cfg.slice_height;
  d.height = cfg.frame_height;
  d.rows = cfg.frame_height / cfg.slice_height;
  d.worst = worst_group(cfg);
  d.flush = flush_bound(cfg);
  d.qp_max = qp_max(cfg);
  return d;
}

// Accept any geometry the widest build could take, with one pixel per beat, so the
// model runs widths that only the small build aligns to.
void check_config(const Config& cfg) {
  const uint32_t refusal = cfg.refusal(Build{8, 1, 1280});
  if (refusal != 0)
    throw std::invalid_argument("hsr model: configuration refused, CFG_REFUSAL " +
                                std::to_string(refusal));
}

// QUANTIZATION
int quantize(int error, int shift) {
  if (shift == 0) return error;
  const int magnitude = (std::abs(error) + (1 << (shift - 1))) >> shift;
  return error < 0 ? -magnitude : magnitude;
}

int value_size(int value) {
  if (value == 0) return 0;
  int size = 1;
  while (value < -(1 << (size - 1)) || value > (1 << (size - 1)) - 1) ++size;
  return size;
}

int set_size(const int values[3]) {
  return std::max({value_size(values[0]), value_size(values[1]), value_size(values[2])});
}

int size_max(int bits, int shift) { return shift == 0 ? bits + 1 : bits - shift + 2; }

int map_predict(int left, int above, int above_left) {
  if (above_left >= std::max(left, above)) return std::min(left, above);
  if (above_left <= std::min(left, above)) return std::max(left, above);
  return left + above - above_left;
}

int predicted_size(int last_size, int last_shift, int shift, int bits) {
  return std::clamp(last_size + last_shift - shift, 0, size_max(bits, shift));
}

// Prediction of one component. The current line is the reconstruction when coding and
// the source for the encoder's estimates.
struct Predictor {
  const Derived& derived;
  int line;
  const std::vector<Pixel>& previous;

  int above(int x, int k) const { return previous[std::min(x, derived.width - 1)].c[k]; }

  int dpcm(const std::vector<Pixel>& current, int x, int k) const {
    if (line == 0) return x == 0 ? derived.mid[k] : current[x - 1].c[k];
    if (x == 0) return above(0, k);
    return map_predict(current[x - 1].c[k], above(x, k), above(x - 1, k));
  }

  int block(const std::vector<Pixel>& current, int x, int offset, int k) const {
    if (x == 0) return line == 0 ? derived.mid[k] : above(0, k);
    return current[std::max(x - offset, 0)].c[k];
  }
};

// INDEXED COLOUR HISTORY
class History {
 public:
  void clear() { valid_.fill(false); }

  void apply(const Pixel& pixel) {
    int last = kHistorySize - 1;
    for (int j = 0; j < kHistorySize; ++j) {
      if (valid_[j] && entry_[j] == pixel) {
        last = j;
        break;
      }
    }
    for (int j = last; j > 0; --j) {
      entry_[j] = entry_[j - 1];
      valid_[j] = valid_[j - 1];
    }
    entry_[0] = pixel;
    valid_[0] = true;
  }

  void check_distinct() const {
    for (int i = 0; i < kHistorySize; ++i)
      for (int j = i + 1; j < kHistorySize; ++j)
        HSR_REQUIRE(!(valid_[i] && valid_[j] && entry_[i] == entry_[j]),
                    "colour history entries " + std::to_string(i) + " and " + std::to_string(j) +
                        " are equal");
  }

  // Only entry 0 is new after an update, so comparing it covers every update in between
  // the full checks.
  void check_newest() const {
    for (int j = 1; j < kHistorySize; ++j)
      HSR_REQUIRE(!(valid_[j] && entry_[j] == entry_[0]),
                  "colour history entry " + std::to_string(j) + " equals entry 0");
  }

  bool valid(int j) const { return valid_[j]; }
  const Pixel& entry(int j) const { return entry_[j]; }

 private:
  std::array<Pixel, kHistorySize> entry_{};
  std::array<bool, kHistorySize> valid_{};
};

// Group n sees the history after group n-3, counted across the lines of a slice row.
class LaggedHistory {
 public:
  void clear() {
    visible_.clear();
    pending_.clear();
  }

  const History& before_group() {
    while (pending_.size() > 2) {
      for (const Pixel& pixel : pending_.front()) {
        visible_.apply(pixel);
        visible_.check_newest();
      }
      pending_.pop_front();
    }
    return visible_;
  }

  void check_distinct() const { visible_.check_distinct(); }

  void after_group(const GroupPixels& pixels) { pending_.push_back(pixels); }

 private:
  History visible_;
  std::deque<GroupPixels> pending_;
};

// RATE MODEL
class RateModel {
 public:
  struct Decision {
    int qp;
    bool coarse;
  };

  RateModel(const Config& cfg, const Derived& derived) : cfg_(cfg), derived_(derived) {}

  void start_row() { fraction_ = 0; }

  void start_line(int line_in_row) {
    const int groups = derived_.groups;
    budget_ = int(line_budget(cfg_, line_in_row));
    drain_.assign(groups, 0);
    drain_sum_.assign(groups, 0);
    fullness_.assign(groups, 0);
    content_.assign(groups, 0);
    coarse_.assign(groups, false);
    qp_.assign(groups, 0);
    int sum = 0;
    for (int n = 0; n < groups; ++n) {
      const int pixels = n == groups - 1 ? derived_.width - 3 * (groups - 1) : 3;
      const int total = pixels * cfg_.bpp_x16 + fraction_;
      drain_[n] = total >> 4;
      fraction_ = total & 15;
      sum += drain_[n];
      drain_sum_[n] = sum;
    }
    HSR_REQUIRE(sum == budget_, "line drain " + std::to_string(sum) + " differs from B(L) " +
                                std::to_string(budget_));
  }

  Decision decide(int n, bool flat) {
    const int groups = derived_.groups;
    const int full_before = n >= 2 ? fullness_[n - 2] : cfg_.init_offset;
    const int content_before = n >= 2 ? content_[n - 2] : 0;

    const int effective = full_before + cfg_.ramp_step * std::max(0, n - groups + 33);
    int region = 0;
    for (int k = 0; k < 15; ++k)
      if (effective >= cfg_.rc_th[k]) ++region;
    const int activity = content_before >= cfg_.act_th ? cfg_.act_delta : 0;
    const int flatness = flat ? cfg_.flat_delta : 0;
    const int qp =
        std::clamp(cfg_.qp_base + cfg_.rc_ofs[region] + activity - flatness, 0, derived_.qp_max);

    const int previous_cost = n == 0 ? 0 : coarse_[n - 1] ? kCoarseCost : derived_.worst;
    const int previous_drain = n == 0 ? 0 : drain_[n - 1];
    const int bound_previous = std::max(0, full_before + previous_cost - previous_drain);
    const int bound = bound_previous + derived_.worst - drain_[n];
    const bool free_group =
        bound <= cfg_.model_size &&
        bound + kCoarseCost * (groups - 1 - n) - (budget_ - drain_sum_[n]) <=
            cfg_.init_offset - derived_.flush;

    qp_[n] = qp;
    coarse_[n] = !free_group;
    return Decision{qp, !free_group};
  }

  int finish(int n, int content) {
    const int full_last = n >= 1 ? fullness_[n - 1] : cfg_.init_offset;
    const int pre = full_last + content - drain_[n];
    const int stuffing = std::max(0, -pre);
    fullness_[n] = pre + stuffing;
    content_[n] = content;
    return stuffing;
  }

  int fullness(int n) const { return fullness_[n]; }
  int drain_sum(int n) const { return drain_sum_[n]; }
  int qp(int n) const { return qp_[n]; }
  int budget() const { return budget_; }

 private:
  const Config& cfg_;
  const Derived& derived_;
  int fraction_ = 0;
  int budget_ = 0;
  std::vector<int> drain_, drain_sum_, fullness_, content_, qp_;
  std::vector<bool> coarse_;
};

int shift_of(const Derived& derived, int qp, int k) {
  const int raw = k == 0 ? qp >> 1 : (qp + 1) >> 1;
  return std::min(raw, derived.bits[k] - 1);
}

void stuffing_split(int stuffing, int share[3]) {
  share[1] = share[2] = stuffing / 3;
  share[0] = stuffing - 2 * (stuffing / 3);
}

// BIT WRITER
class BitWriter {
 public:
  void put(uint32_t value, int count) {
    for (int i = count - 1; i >= 0; --i) bits_.push_back(uint8_t((value >> i) & 1));
  }
  void put_ones(int count) { bits_.insert(bits_.end(), size_t(count), uint8_t(1)); }
  void put_zeros(int count) { bits_.insert(bits_.end(), size_t(count), uint8_t(0)); }
  size_t size() const { return bits_.size(); }
  uint8_t at(size_t i) const { return i < bits_.size() ? bits_[i] : 0; }
  void clear() { bits_.clear(); }

 private:
  std::vector<uint8_t> bits_;
};

void put_residual_element(BitWriter& out, const int values[3], int size, int pred) {
  const int delta = size - pred;
  const int ones = delta >= 0 ? 2 * delta : -2 * delta - 1;
  out.put_ones(ones);
  out.put(0, 1);
  for (int i = 0; i < 3; ++i) out.put(uint32_t(values[i]) & ((1u << size) - 1), size);
}

Chunk make_chunk(int line, int slice, uint32_t bits) {
  Chunk chunk;
  chunk.line = line;
  chunk.slice = slice;
  chunk.bits = bits;
  chunk.bytes.assign((bits + 7) / 8, 0);
  return chunk;
}

void set_chunk_bit(Chunk& chunk, uint32_t i) {
  chunk.bytes[i >> 3] = uint8_t(chunk.bytes[i >> 3] | (0x80 >> (i & 7)));
}

int chunk_bit(const Chunk& chunk, uint32_t i) {
  if ((i >> 3) >= chunk.bytes.size()) return 0;
  return (chunk.bytes[i >> 3] >> (7 - (i & 7))) & 1;
}

// ENCODER
struct ModeChoice {
  int mode = kModeDpcm;
  int offset = 1;
  int index[3] = {0, 0, 0};
};

class SliceEncoder {
 public:
  SliceEncoder(const Config& cfg, const Derived& derived, int slice, const Frame& src,
               EncodeResult& result)
      : cfg_(cfg), derived_(derived), slice_(slice), frame_(src), result_(result),
        rate_(cfg, derived) {}

  void encode_row(int row) {
    rate_.start_row();
    history_.clear();
    previous_.assign(derived_.width, Pixel{});
    for (int l = 0; l < derived_.slice_height; ++l) encode_line(row * derived_.slice_height + l, l);
  }

 private:
  const Config& cfg_;
  const Derived& derived_;
  int slice_;
  const Frame& frame_;
  EncodeResult& result_;
  RateModel rate_;
  LaggedHistory history_;
  std::vector<Pixel> previous_, source_, recon_;
  BitWriter streams_[3];
  std::vector<std::array<int, 3>> element_length_;

  size_t raster(int line, int x) const {
    return size_t(line) * size_t(derived_.slices * derived_.width) + size_t(slice_ * derived_.width + x);
  }

  void load_source(int line) {
    const int padded = 3 * derived_.groups;
    source_.assign(padded, Pixel{});
    for (int x = 0; x < padded; ++x) {
      const int column = std::min(x, derived_.width - 1);
      source_[x] = unpack_coded(color_forward(cfg_, frame_.pix[raster(line, column)]));
    }
  }

  bool next_flat(int n) const {
    if (n + 1 >= derived_.groups) return false;
    int low[3], high[3];
    for (int k = 0; k < 3; ++k) low[k] = high[k] = source_[3 * n + 2].c[k];
    for (int i = 0; i < 3; ++i) {
      for (int k = 0; k < 3; ++k) {
        low[k] = std::min(low[k], source_[3 * (n + 1) + i].c[k]);
        high[k] = std::max(high[k], source_[3 * (n + 1) + i].c[k]);
      }
    }
    int threshold = cfg_.flat_th;
    if (cfg_.pq_en) threshold = cfg_.pq_thr[(high[0] >> (derived_.bits[0] - 3)) & 7];
    for (int k = 0; k < 3; ++k)
      if (high[k] - low[k] > threshold) return false;
    return true;
  }

  int estimate_cost(const Predictor& predict, int n, int header, int offset, const int shift[3]) const {
    int cost = header;
    for (int k = 0; k < 3; ++k) {
      int values[3];
      for (int i = 0; i < 3; ++i) {
        const int x = 3 * n + i;
        const int p = offset == 0 ? predict.dpcm(source_, x, k) : predict.block(source_, x, offset, k);
        values[i] = quantize(source_[x].c[k] - p, shift[k]);
      }
      cost += 3 * set_size(values);
    }
    return cost;
  }

  ModeChoice choose_mode(const Predictor& predict, const History& history, int n, int qp,
                         int estimate_qp) const {
    ModeChoice choice;
    int shift[3], estimate_shift[3], threshold[3];
    for (int k = 0; k < 3; ++k) {
      shift[k] = shift_of(derived_, qp, k);
      estimate_shift[k] = shift_of(derived_, estimate_qp, k);
      threshold[k] = (1 << shift[k]) >> cfg_.ich_shift;
    }

    // ICH match
    bool ich_ok = cfg_.ich_en;
    for (int i = 0; i < 3 && ich_ok; ++i) {
      const Pixel& pixel = source_[3 * n + i];
      int best = -1, best_error = 0;
      for (int j = 0; j < kHistorySize; ++j) {
        if (!history.valid(j)) continue;
        int error = 0;
        bool within = true;
        for (int k = 0; k < 3; ++k) {
          const int diff = std::abs(history.entry(j).c[k] - pixel.c[k]);
          within = within && diff <= threshold[k];
          error += diff;
        }
        if (within && (best < 0 || error < best_error)) {
          best = j;
          best_error = error;
        }
      }
      ich_ok = best >= 0;
      choice.index[i] = std::max(best, 0);
    }

    // DPCM and BP estimates
    const int dpcm_cost = estimate_cost(predict, n, 2, 0, estimate_shift);
    int best_offset = 1, best_sad = -1;
    for (int offset = 1; offset <= kBpOffsetMax; ++offset) {
      int sad = 0;
      for (int i = 0; i < 3; ++i) {
        const int x = 3 * n + i;
        for (int k = 0; k < 3; ++k)
          sad += std::abs(source_[x].c[k] - predict.block(source_, x, offset, k));
      }
      if (best_sad < 0 || sad < best_sad) {
        best_sad = sad;
        best_offset = offset;
      }
    }
    const int bp_cost = estimate_cost(predict, n, 7, best_offset, estimate_shift);

    int best_cost = dpcm_cost;
    choice.mode = kModeDpcm;
    if (ich_ok && kCoarseCost <= best_cost) {
      best_cost = kCoarseCost;
      choice.mode = kModeIch;
    }
    if (cfg_.bp_en && bp_cost < best_cost) choice.mode = kModeBp;
    choice.offset = best_offset;
    return choice;
  }

  void encode_line(int line, int l) {
    const int groups = derived_.groups;
    load_source(line);
    recon_.assign(3 * groups, Pixel{});
    rate_.start_line(l);
    for (BitWriter& stream : streams_) stream.clear();
    element_length_.assign(groups, {0, 0, 0});
    const Predictor predict{derived_, l, previous_};

    int last_size[3] = {0, 0, 0}, last_shift[3] = {0, 0, 0};
    // Group 0 of a line is never flat. The bitstream note can also be read as group 1
    // being forced to 0, and we follow the rate-control note.
    bool flat = false;
    for (int n = 0; n < groups; ++n) {
      const History& history = history_.before_group();
      const RateModel::Decision decision = rate_.decide(n, flat);
      // After a coarse group the estimate still uses the rate model's QP(n-1), not QP_MAX.
      const int estimate_qp = n == 0 ? decision.qp : rate_.qp(n - 1);
      int shift[3];
      int content[3] = {0, 0, 0};
      int tolerance[3];
      int mode = kModeCoarse;
      bool flat_next = false;

      if (decision.coarse) {
        for (int k = 0; k < 3; ++k) {
          shift[k] = derived_.bits[k] - 1;
          tolerance[k] = (1 << shift[k]) - 1;
          for (int i = 0; i < 3; ++i) {
            const int x = 3 * n + i;
            const int p = predict.dpcm(recon_, x, k);
            const int v = std::clamp(quantize(source_[x].c[k] - p, shift[k]), -1, 1);
            if (x < derived_.width)
              result_.top_clamps[kModeCoarse][k] += p + v * (1 << shift[k]) > derived_.max_value[k];
            recon_[x].c[k] = std::clamp(p + v * (1 << shift[k]), 0, derived_.max_value[k]);
            streams_[k].put(uint32_t(v) & 3u, 2);
          }
          content[k] = 6;
        }
      } else {
        for (int k = 0; k < 3; ++k) shift[k] = shift_of(derived_, decision.qp, k);
        const ModeChoice choice = choose_mode(predict, history, n, decision.qp, estimate_qp);
        mode = choice.mode;
        flat_next = next_flat(n);

        // header
        BitWriter& first = streams_[0];
        const size_t header_start = first.size();
        if (mode == kModeDpcm) {
          first.put(0, 1);
          first.put(flat_next, 1);
        } else if (mode == kModeBp) {
          first.put(2, 2);
          first.put(uint32_t(choice.offset - 1), 4);
          first.put(flat_next, 1);
        } else {
          first.put(3, 2);
          first.put(flat_next, 1);
        }
        const int header_bits = int(first.size() - header_start);

        if (mode == kModeIch) {
          for (int i = 0; i < 3; ++i) {
            recon_[3 * n + i] = history.entry(choice.index[i]);
            streams_[i].put(uint32_t(choice.index[i]), kIndexBits);
          }
          for (int k = 0; k < 3; ++k) {
            content[k] = kIndexBits + (k == 0 ? header_bits : 0);
            tolerance[k] = (1 << shift[k]) >> cfg_.ich_shift;
          }
        } else {
          for (int k = 0; k < 3; ++k) {
            int values[3];
            for (int i = 0; i < 3; ++i) {
              const int x = 3 * n + i;
              const int p = mode == kModeDpcm ? predict.dpcm(recon_, x, k)
                                              : predict.block(recon_, x, choice.offset, k);
              values[i] = quantize(source_[x].c[k] - p, shift[k]);
              if (x < derived_.width)
                result_.top_clamps[mode][k] += p + values[i] * (1 << shift[k]) > derived_.max_value[k];
              recon_[x].c[k] = std::clamp(p + values[i] * (1 << shift[k]), 0, derived_.max_value[k]);
            }
            const int size = set_size(values);
            const int limit = size_max(derived_.bits[k], shift[k]);
            HSR_REQUIRE(size <= limit, "residual size above smax" + where(line, slice_, n));
            const int pred = predicted_size(last_size[k], last_shift[k], shift[k], derived_.bits[k]);
            const size_t start = streams_[k].size();
            put_residual_element(streams_[k], values, size, pred);
            content[k] = int(streams_[k].size() - start) + (k == 0 ? header_bits : 0);
            last_size[k] = size;
            last_shift[k] = shift[k];
            tolerance[k] = shift[k] == 0 ? 0 : 1 << (shift[k] - 1);
          }
        }
      }

      // rate update and stuffing
      const int total = content[0] + content[1] + content[2];
      const int stuffing = rate_.finish(n, total);
      const int full = rate_.fullness(n);
      HSR_REQUIRE(full >= 0 && full <= cfg_.model_size,
              "fullness " + std::to_string(full) + " outside [0, M]" + where(line, slice_, n));
      int share[3];
      stuffing_split(stuffing, share);
      size_t emitted = 0;
      for (int k = 0; k < 3; ++k) {
        streams_[k].put_zeros(share[k]);
        element_length_[n][k] = content[k] + share[k];
        HSR_REQUIRE(element_length_[n][k] <= derived_.lmax[k],
                    "element longer than Lmax" + where(line, slice_, n));
        emitted += streams_[k].size();
      }
      HSR_REQUIRE(long(full) == long(cfg_.init_offset) + long(emitted) - rate_.drain_sum(n),
                  "fullness is not I + P - D" + where(line, slice_, n));

      // sample error bound
      GroupPixels pixels;
      for (int i = 0; i < 3; ++i) {
        const int x = 3 * n + i;
        pixels[i] = recon_[x];
        for (int k = 0; k < 3; ++k)
          HSR_REQUIRE(std::abs(source_[x].c[k] - recon_[x].c[k]) <= tolerance[k],
                  "sample error above its step" + where(line, slice_, n));
      }
      history_.after_group(pixels);

      // records
      const int pixel_qp = decision.coarse ? derived_.qp_max : decision.qp;
      for (int i = 0; i < 3; ++i) {
        const int x = 3 * n + i;
        if (x >= derived_.width) break;
        const size_t at = raster(line, x);
        result_.source_coded[at] = pack_coded(source_[x]);
        result_.recon_coded[at] = pack_coded(recon_[x]);
        result_.decoded.pix[at] = color_inverse(cfg_, pack_coded(recon_[x]));
        if (!cfg_.ycbcr)
          for (int sample : inverse_unclamped(cfg_, pack_coded(recon_[x])))
            result_.inverse_top_clamps += sample > (1 << comp_bits(cfg_, 0)) - 1;
        result_.pixel_qp[at] = uint8_t(pixel_qp);
      }
      result_.groups.push_back(GroupInfo{line, slice_, n, mode, decision.qp, decision.coarse ? 1 : 0});
      result_.mode_count[mode]++;
      result_.stuff_bits += stuffing;
      result_.max_fullness = std::max(result_.max_fullness, full);
      flat = flat_next;
    }

    build_chunk(line, l);
    history_.check_distinct();
    std::copy(recon_.begin(), recon_.begin() + derived_.width, previous_.begin());
  }

  // Run the decoder's request order over the finished substreams.
  void build_chunk(int line, int l) {
    const uint32_t budget = line_budget(cfg_, l);
    std::vector<std::pair<int, size_t>> words;
    int fill[3] = {0, 0, 0};
    size_t next[3] = {0, 0, 0};
    std::vector<size_t> element_end[3];
    for (int s = 0; s < 3; ++s) {
      size_t end = 0;
      for (const auto& length : element_length_) element_end[s].push_back(end += size_t(length[s]));
    }
    const long start_bits =
        std::min<long>(budget, long(cfg_.model_size) - cfg_.init_offset + derived_.flush);

    GroupInfo* const line_groups = &result_.groups[result_.groups.size() - size_t(derived_.groups)];
    HSR_REQUIRE(line_groups->line == line && line_groups->slice == slice_ && line_groups->group == 0,
                "group records out of step with the chunk" + where(line, slice_, 0));
    for (int n = 0; n < derived_.groups; ++n) {
      const size_t words_before = words.size();
      for (int s = 0; s < 3; ++s) {
        while (fill[s] < derived_.lmax[s]) {
          // the encoder forms this word SSM_DELAY groups behind its coders
          const size_t last_bit = next[s] + kWordBits - 1;
          if (last_bit < streams_[s].size()) {
            const int owner = int(std::upper_bound(element_end[s].begin(), element_end[s].end(), last_bit) -
                                  element_end[s].begin());
            HSR_REQUIRE(owner <= n + derived_.lmax[s] + 46 && owner <= n + kSsmDelay,
                        "mux word holds bits of a group beyond the coder delay" + where(line, slice_, n));
          }
          words.emplace_back(s, next[s]);
          next[s] += kWordBits;
          fill[s] += kWordBits;
        }
      }
      line_groups[n].words = int(words.size() - words_before);
      const long drained = n > 0 ? rate_.drain_sum(n - 1) : 0;
      HSR_REQUIRE(long(words.size()) * kWordBits <= start_bits + drained,
                  "decoder front would outrun the start rule" + where(line, slice_, n));
      for (int s = 0; s < 3; ++s) {
        fill[s] -= element_length_[n][s];
        HSR_REQUIRE(fill[s] >= 0, "substream " + std::to_string(s) + " underflow" + where(line, slice_, n));
      }
    }
    size_t content = 0;
    for (int s = 0; s < 3; ++s) {
      HSR_REQUIRE(next[s] >= streams_[s].size(), "substream " + std::to_string(s) + " not fully requested");
      content += streams_[s].size();
    }

    const size_t mux_bits = words.size() * kWordBits;
    const uint32_t coded = coded_budget(cfg_, l);
    const int field = cfg_.crc_en ? kCrcBits : 0;
    HSR_REQUIRE(mux_bits <= coded, "mux words " + std::to_string(mux_bits) + " exceed the coded budget " +
                                   std::to_string(coded) + where(line, slice_, derived_.groups - 1));
    HSR_REQUIRE(mux_bits - content < size_t(derived_.flush - field), "line-end excess not below f");
    const int padding = int(coded - mux_bits);
    HSR_REQUIRE(padding >= 0 && mux_bits + size_t(padding) + size_t(field) == budget,
                "padding does not close B(L)");
    result_.min_padding = std::min(result_.min_padding, padding);

    Chunk chunk = make_chunk(line, slice_, budget);
    uint32_t position = 0;
    for (const auto& word : words) {
      for (int b = 0; b < kWordBits; ++b, ++position)
        if (streams_[word.first].at(word.second + size_t(b))) set_chunk_bit(chunk, position);
    }
    if (cfg_.crc_en) {
      const uint32_t crc = chunk_crc(chunk);
      for (int j = 0; j < kCrcBits; ++j)
        if (crc >> (kCrcBits - 1 - j) & 1) set_chunk_bit(chunk, coded + uint32_t(j));
    }
    result_.chunks.push_back(std::move(chunk));
  }
};

// DECODER
const char* const kFramingReason = "tlast or tkeep against B(L)";
const char* const kCrcReason = "CRC mismatch";

struct SliceError {
  std::string reason;
  bool lenient = false;
};

class Funnel {
 public:
  void clear() {
    bits_.clear();
    positions_.clear();
    head_ = 0;
  }
  int fill() const { return int(bits_.size() - head_); }
  void push(int bit, uint32_t position) {
    bits_.push_back(uint8_t(bit));
    positions_.push_back(position);
  }

  uint32_t read(int count) {
    if (count > fill()) throw SliceError{"funnel underflow"};
    uint32_t value = 0;
    for (int i = 0; i < count; ++i) {
      if (tracing_) taken_.push_back(positions_[head_]);
      value = (value << 1) | bits_[head_++];
    }
    return value;
  }

  bool any_one() const { return std::find(bits_.begin() + long(head_), bits_.end(), 1) != bits_.end(); }

  // chunk positions of the bits not read
  std::vector<uint32_t> rest() const { return std::vector<uint32_t>(positions_.begin() + long(head_), positions_.end()); }

  void skip(int count) {
    if (count > fill()) throw SliceError{"funnel underflow"};
    if (tracing_)
      for (int i = 0; i < count; ++i) taken_.push_back(positions_[head_ + size_t(i)]);
    head_ += size_t(count);
  }

  // chunk positions of the bits read since the last call
  void trace(bool on) { tracing_ = on; }
  std::vector<uint32_t> take() {
    std::vector<uint32_t> taken;
    taken.swap(taken_);
    return taken;
  }

  int read_signed(int count) {
    if (count == 0) return 0;
    const uint32_t raw = read(count);
    const int value = int(raw);
    return (raw >> (count - 1)) & 1 ? value - (1 << count) : value;
  }

 private:
  std::vector<uint8_t> bits_;
  std::vector<uint32_t> positions_, taken_;
  size_t head_ = 0;
  bool tracing_ = false;
};

// The decoder keeps its own rate model, history and predictor, written as running
// state rather than per-line arrays, so the round trip checks the encoder's versions.
class StreamRate {
 public:
  struct Decision {
    int qp;
    bool coarse;
  };

  StreamRate(const Config& cfg, const Derived& derived) : cfg_(cfg), derived_(derived) {}

  void start_row() { fraction_ = 0; }

  void start_line(int line_in_row) {
    budget_ = int(line_budget(cfg_, line_in_row));
    group_ = 0;
    full_last_ = full_before_ = cfg_.init_offset;
    content_last_ = content_before_ = 0;
    drain_last_ = drained_ = 0;
    coarse_last_ = false;
  }

  Decision decide(bool flat) {
    const int groups = derived_.groups;
    const int pixels = group_ == groups - 1 ? derived_.width - 3 * (groups - 1) : 3;
    const int total = pixels * cfg_.bpp_x16 + fraction_;
    drain_now_ = total >> 4;
    fraction_ = total & 15;
    const int drained_now = drained_ + drain_now_;

    // QP
    const int effective = full_before_ + cfg_.ramp_step * std::max(0, group_ - groups + 33);
    int region = 0;
    for (int threshold : cfg_.rc_th) region += effective >= threshold ? 1 : 0;
    int qp = cfg_.qp_base + cfg_.rc_ofs[region];
    if (content_before_ >= cfg_.act_th) qp += cfg_.act_delta;
    if (flat) qp -= cfg_.flat_delta;
    qp = std::max(0, std::min(qp, 2 * derived_.depth - 1));

    // coarse rule
    int last_cost = 0;
    if (group_ > 0) last_cost = coarse_last_ ? kCoarseCost : derived_.worst;
    const int last_bound = std::max(0, full_before_ + last_cost - drain_last_);
    const int bound = last_bound + derived_.worst - drain_now_;
    const int later = kCoarseCost * (groups - 1 - group_) - (budget_ - drained_now);
    coarse_now_ = bound > cfg_.model_size || bound + later > cfg_.init_offset - derived_.flush;
    drained_ = drained_now;
    return Decision{qp, coarse_now_};
  }

  int finish(int content) {
    int full = full_last_ + content - drain_now_;
    const int stuffing = full < 0 ? -full : 0;
    full += stuffing;
    full_before_ = full_last_;
    full_last_ = full;
    content_before_ = content_last_;
    content_last_ = content;
    drain_last_ = drain_now_;
    coarse_last_ = coarse_now_;
    ++group_;
    if (group_ == derived_.groups)
      HSR_REQUIRE(drained_ == budget_, "decoder drain differs from B(L)");
    return stuffing;
  }

  int budget() const { return budget_; }

 private:
  const Config& cfg_;
  const Derived& derived_;
  int fraction_ = 0, budget_ = 0, group_ = 0;
  int full_last_ = 0, full_before_ = 0, content_last_ = 0, content_before_ = 0;
  int drain_now_ = 0, drain_last_ = 0, drained_ = 0;
  bool coarse_now_ = false, coarse_last_ = false;
};

// Most recent entry first. Group n reads the list after groups up to n-3 of the row.
class RowHistory {
 public:
  void clear() {
    list_.clear();
    row_groups_.clear();
    applied_ = 0;
  }

  void catch_up(size_t group) {
    while (applied_ + 3 <= group) {
      for (const Pixel& pixel : row_groups_[applied_]) {
        const auto hit = std::find(list_.begin(), list_.end(), pixel);
        if (hit != list_.end()) {
          list_.erase(hit);
        } else if (list_.size() == size_t(kHistorySize)) {
          list_.pop_back();
        }
        list_.insert(list_.begin(), pixel);
      }
      ++applied_;
    }
  }

  void add(const GroupPixels& pixels) { row_groups_.push_back(pixels); }
  size_t groups() const { return row_groups_.size(); }
  const Pixel* lookup(int index) const {
    return size_t(index) < list_.size() ? &list_[size_t(index)] : nullptr;
  }

 private:
  std::vector<Pixel> list_;
  std::vector<GroupPixels> row_groups_;
  size_t applied_ = 0;
};

class SliceDecoder {
 public:
  SliceDecoder(const Config& cfg, const Derived& derived, int slice,
               const std::map<std::pair<int, int>, const Chunk*>& chunks,
               const std::map<std::pair<int, int>, bool>& crc_failed, DecodeResult& result, bool trace)
      : cfg_(cfg), derived_(derived), slice_(slice), chunks_(chunks), crc_failed_(crc_failed), result_(result),
        rate_(cfg, derived), trace_(trace) {
    for (Funnel& funnel : funnel_) funnel.trace(trace);
  }

  void decode_row(int row) {
    rate_.start_row();
    history_.clear();
    above_.assign(derived_.width, Pixel{});
    int l = 0;
    try {
      for (; l < derived_.slice_height; ++l) decode_line(row * derived_.slice_height + l, l);
    } catch (const SliceError& error) {
      // Groups decoded before the failing one keep their pixels. The failing group and the
      // rest of the slice row are the zero fill.
      result_.slice_error_rows[size_t(row * derived_.slices + slice_)] = true;
      const int line = row * derived_.slice_height + l;
      result_.faults.push_back({line, slice_, group_, error.lenient, error.reason});
      for (int x = group_ * 3; x < derived_.width; ++x) result_.decoded.pix[raster(line, x)] = 0;
      for (int rest = line + 1; rest < (row + 1) * derived_.slice_height; ++rest)
        for (int x = 0; x < derived_.width; ++x) result_.decoded.pix[raster(rest, x)] = 0;
      damaged_before_ = false;
      return;
    }

    // A damaged chunk in the row's last line has no next line in the row to fail, and is still
    // a slice error of its slice. The next slice row decodes normally.
    if (damaged_before_) {
      damaged_before_ = false;
      const int line = (row + 1) * derived_.slice_height - 1;
      result_.slice_error_rows[size_t(row * derived_.slices + slice_)] = true;
      result_.faults.push_back({line, slice_, derived_.groups, false, damage_reason_});
    }
  }

 private:
  const Config& cfg_;
  const Derived& derived_;
  int slice_;
  const std::map<std::pair<int, int>, const Chunk*>& chunks_;
  const std::map<std::pair<int, int>, bool>& crc_failed_;
  DecodeResult& result_;
  StreamRate rate_;
  RowHistory history_;
  std::vector<Pixel> above_, current_;
  Funnel funnel_[3];
  const Chunk* chunk_ = nullptr;
  uint32_t chunk_limit_ = 0, chunk_position_ = 0;
  int group_ = 0, line_in_row_ = 0, line_ = 0;
  bool damaged_before_ = false;  // the slice's previous chunk had a wrong tlast or tkeep, or failed its CRC
  std::string damage_reason_;
  int size_last_[3] = {0, 0, 0}, shift_last_[3] = {0, 0, 0};
  bool trace_ = false;

  void note(int stream, FieldKind kind) {
    if (trace_) result_.fields.push_back({line_, slice_, group_, kind, funnel_[stream].take()});
  }

  size_t raster(int line, int x) const {
    return size_t(line) * size_t(derived_.slices * derived_.width) + size_t(slice_ * derived_.width + x);
  }

  // A word past B(L) (or past a short or missing chunk) is a slice error. A valid stream
  // never requests one, and the specification does not name this case.
  void request(int s) {
    if (chunk_position_ + kWordBits > chunk_limit_) throw SliceError{"request past the chunk"};
    for (int b = 0; b < kWordBits; ++b, ++chunk_position_)
      funnel_[s].push(chunk_bit(*chunk_, chunk_position_), chunk_position_);
  }

  // prediction
  int median(int x, int k) const {
    const int first_line = line_in_row_ == 0;
    if (x == 0) return first_line ? derived_.mid[k] : above_[0].c[k];
    const int left = current_[x - 1].c[k];
    if (first_line) return left;
    const int up = above_[std::min(x, derived_.width - 1)].c[k];
    const int corner = above_[std::min(x - 1, derived_.width - 1)].c[k];
    const int low = std::min(left, up), high = std::max(left, up);
    if (corner >= high) return low;
    if (corner <= low) return high;
    return left + up - corner;
  }

  int block(int x, int offset, int k) const {
    if (x > 0) return current_[x > offset ? x - offset : 0].c[k];
    return line_in_row_ == 0 ? derived_.mid[k] : above_[0].c[k];
  }

  int reconstruct(int prediction, int value, int shift, int k) const {
    const int sample = prediction + value * (1 << shift);
    return sample < 0 ? 0 : sample > derived_.max_value[k] ? derived_.max_value[k] : sample;
  }

  // Returns the size of the element's residuals.
  int read_residuals(int k, int shift, int values[3]) {
    const int bits = derived_.bits[k];
    const int limit = shift > 0 ? bits + 2 - shift : bits + 1;
    const int pred = std::max(0, std::min(size_last_[k] + shift_last_[k] - shift, limit));
    int ones = 0;
    while (funnel_[k].read(1) == 1)
      if (++ones > 2 * limit + 1) throw SliceError{"prefix too long"};
    note(k, kFieldPrefix);
    const int size = ones % 2 == 0 ? pred + ones / 2 : pred - (ones + 1) / 2;
    if (size < 0 || size > limit) throw SliceError{"size out of range"};
    for (int i = 0; i < 3; ++i) values[i] = funnel_[k].read_signed(size);
    note(k, kFieldSuffix);
    size_last_[k] = size;
    shift_last_[k] = shift;
    return size;
  }

  void decode_line(int line, int l) {
    const int groups = derived_.groups;
    line_in_row_ = l;
    line_ = line;
    group_ = 0;
    const auto found = chunks_.find({line, slice_});
    chunk_ = found == chunks_.end() ? nullptr : found->second;

    // A wrong tlast or tkeep is seen with the chunk's last beat, after its line was decoded
    // from the beats as they came, so the next line of the slice fails at its first group.
    if (damaged_before_) {
      damaged_before_ = false;
      throw SliceError{damage_reason_};
    }
    damaged_before_ = chunk_ && (chunk_->damaged || crc_failed_.count({line, slice_}) != 0);
    if (damaged_before_) damage_reason_ = chunk_->damaged ? kFramingReason : kCrcReason;
    rate_.start_line(l);
    // The padding check and the check for a word past the end stop at the CRC field.
    chunk_limit_ = chunk_ ? std::min(chunk_->bits, coded_budget(cfg_, l)) : 0;
    chunk_position_ = 0;
    for (Funnel& funnel : funnel_) funnel.clear();
    current_.assign(3 * groups, Pixel{});
    for (int k = 0; k < 3; ++k) size_last_[k] = shift_last_[k] = 0;

    bool flat = false;
    for (int n = 0; n < groups; ++n) {
      group_ = n;
      history_.catch_up(history_.groups());
      const StreamRate::Decision decision = rate_.decide(flat);
      for (int s = 0; s < 3; ++s)
        while (funnel_[s].fill() < derived_.lmax[s]) request(s);
      int fill_before[3];
      for (int s = 0; s < 3; ++s) fill_before[s] = funnel_[s].fill();

      bool flat_next = false;
      if (decision.coarse) {
        for (int k = 0; k < 3; ++k) {
          const int shift = derived_.bits[k] - 1;
          for (int i = 0; i < 3; ++i) {
            const uint32_t code = funnel_[k].read(2);
            note(k, kFieldCoarse);
            if (code == 2) throw SliceError{"coarse code 10"};
            const int x = 3 * n + i;
            current_[x].c[k] = reconstruct(median(x, k), code == 3 ? -1 : int(code), shift, k);
          }
        }
      } else {
        int shift[3];
        shift[0] = std::min(decision.qp / 2, derived_.bits[0] - 1);
        shift[1] = std::min((decision.qp + 1) / 2, derived_.bits[1] - 1);
        shift[2] = std::min((decision.qp + 1) / 2, derived_.bits[2] - 1);

        // header
        Funnel& first = funnel_[0];
        int mode = kModeDpcm, offset = 0;
        if (first.read(1) == 1) {
          if (first.read(1) == 0) {
            mode = kModeBp;
            note(0, kFieldHeader);
            offset = int(first.read(4)) + 1;
            note(0, kFieldBpOffset);
            if (offset > kBpOffsetMax) throw SliceError{"BP offset above 9"};
          } else {
            mode = kModeIch;
          }
        }
        flat_next = first.read(1) == 1 && n < groups - 1;
        note(0, kFieldHeader);

        if (mode == kModeIch) {
          for (int i = 0; i < 3; ++i) {
            const Pixel* entry = history_.lookup(int(funnel_[i].read(kIndexBits)));
            note(i, kFieldIchIndex);
            if (entry == nullptr) throw SliceError{"ICH index to an invalid entry"};
            current_[3 * n + i] = *entry;
          }
        } else {
          for (int k = 0; k < 3; ++k) {
            int values[3];
            read_residuals(k, shift[k], values);
            for (int i = 0; i < 3; ++i) {
              const int x = 3 * n + i;
              const int prediction = mode == kModeDpcm ? median(x, k) : block(x, offset, k);
              current_[x].c[k] = reconstruct(prediction, values[i], shift[k], k);
            }
          }
        }
      }

      // stuffing
      int content = 0;
      for (int s = 0; s < 3; ++s) content += fill_before[s] - funnel_[s].fill();
      const int stuffing = rate_.finish(content);
      const int share = stuffing / 3;
      funnel_[0].skip(stuffing - 2 * share);
      funnel_[1].skip(share);
      funnel_[2].skip(share);
      for (int s = 0; s < 3 && stuffing > 0; ++s) note(s, kFieldStuffing);

      GroupPixels pixels;
      for (int i = 0; i < 3; ++i) {
        const int x = 3 * n + i;
        pixels[i] = current_[x];
        if (x < derived_.width)
          result_.decoded.pix[raster(line, x)] = color_inverse(cfg_, pack_coded(current_[x]));
      }
      history_.add(pixels);
      flat = flat_next;
    }
    if (trace_) {
      FieldBits padding{line, slice_, groups - 1, kFieldPadding, {}};
      for (uint32_t i = chunk_position_; i < chunk_limit_; ++i) padding.bits.push_back(i);
      result_.fields.push_back(std::move(padding));
      for (int s = 0; s < 3; ++s)
        result_.fields.push_back({line, slice_, groups - 1, kFieldSubstreamPadding, funnel_[s].rest()});
      if (cfg_.crc_en && chunk_) {
        FieldBits field{line, slice_, groups - 1, kFieldCrc, {}};
        for (uint32_t i = chunk_limit_; i < chunk_->bits; ++i) field.bits.push_back(i);
        result_.fields.push_back(std::move(field));
      }
    }

    // padding check, failing at the line's last group
    for (const Funnel& funnel : funnel_)
      if (funnel.any_one()) throw SliceError{"one bit in a substream's padding"};
    for (uint32_t i = chunk_position_; i < chunk_limit_; ++i)
      if (chunk_bit(*chunk_, i)) throw SliceError{"one bit between the last word and B(L)"};
    std::copy(current_.begin(), current_.begin() + derived_.width, above_.begin());
  }
};

}  // namespace

// CONFIGURATION
Config Config::defaults(int bit_depth, bool ycbcr, int bpp_x16) {
  Config cfg;
  cfg.bit_depth = bit_depth;
  cfg.ycbcr = ycbcr;
  cfg.bpp_x16 = bpp_x16;
  const int scale = std::max(0, bit_depth - 8);
  cfg.qp_base = std::max(0, 2 * bit_depth - 6 - bpp_x16 / 24);
  cfg.act_th = bpp_x16 / 8;
  cfg.flat_th = 2 << scale;
  const int pq[8] = {1, 1, 2, 2, 4, 6, 8, 12};
  for (int i = 0; i < 8; ++i) cfg.pq_thr[i] = pq[i] << scale;
  return cfg;
}

uint32_t Config::refusal(const Build& build) const {
  uint32_t reasons = 0;
  if (slices < 1 || slices > build.num_slices) reasons |= kRefuseSlices;
  if (slice_width < kMinSliceWidth || slice_width > build.max_slice_width) reasons |= kRefuseWidth;
  if (build.pixels_per_beat <= 0 || slice_width % build.pixels_per_beat != 0)
    reasons |= kRefuseWidthAlign;
  if (bpp_x16 < 128 || bpp_x16 > 288) reasons |= kRefuseRate;
  if (slice_height < 1 || frame_height < 1 || frame_height % slice_height != 0)
    reasons |= kRefuseHeight;
  if (depth_of(*this) == 0) reasons |= kRefuseDepth;

  // The line-fit bound c x G + f <= Bmin holds whenever SLICE_WIDTH and BPP_X16 are in range,
  // so it adds no reason of its own: the rate-model reason lists only I and M, as the interface
  // note does. BIT_DEPTH 3 is judged with the 8-bit X and f.
  Config judged = *this;
  if (depth_of(*this) == 0) judged.bit_depth = 8;
  const int flush = flush_bound(judged);
  const int worst = worst_group(judged);
  if (init_offset < flush + kCoarseCost || model_size < init_offset + worst || model_size > kMaxModelSize)
    reasons |= kRefuseRateModel;

  // With the CRC field group 0 must still be free. A rate out of range is reported alone.
  if (crc_en && (reasons & kRefuseRate) == 0) {
    const long long budget_min = (long long)slice_width * bpp_x16 / 16;
    const int groups = (slice_width + 2) / 3;
    if (worst + kCoarseCost * (groups - 1) + flush > budget_min) reasons |= kRefuseWidth;
  }
  return reasons;
}

// HELPERS
uint32_t line_budget(const Config& cfg, int line_in_row) {
  const long long product = (long long)cfg.slice_width * cfg.bpp_x16;
  return uint32_t((line_in_row + 1) * product / 16 - line_in_row * product / 16);
}

int chunk_beats(uint32_t bits) { return int((bits + 255) / 256); }

int comp_bits(const Config& cfg, int k) {
  const int depth = depth_of(cfg);
  HSR_REQUIRE(depth != 0, "bit depth must be 8, 10 or 12");
  return (k == 0 || cfg.ycbcr) ? depth : depth + 1;
}

int elem_len_max(const Config& cfg, int substream) {
  const int length = 5 * (comp_bits(cfg, substream) + 1) + 1 + (substream == 0 ? 7 : 0);
  return std::max(54, length);
}

// The formula gives 175 and 205 for YCbCr 10 and 12, where the bitstream note lists 160 and 175.
int worst_group(const Config& cfg) {
  int total = 7;
  for (int k = 0; k < 3; ++k) total += 5 * (comp_bits(cfg, k) + 1) + 1;
  return total;
}

int flush_bound(const Config& cfg) {
  int total = cfg.crc_en ? kCrcBits : 0;
  for (int s = 0; s < 3; ++s) total += elem_len_max(cfg, s) + 47;
  return total;
}

uint32_t coded_budget(const Config& cfg, int line_in_row) {
  return line_budget(cfg, line_in_row) - (cfg.crc_en ? uint32_t(kCrcBits) : 0u);
}

int qp_max(const Config& cfg) { return 2 * comp_bits(cfg, 0) - 1; }

int qp_shift(const Config& cfg, int qp, int k) {
  const int raw = k == 0 ? qp >> 1 : (qp + 1) >> 1;
  return std::min(raw, comp_bits(cfg, k) - 1);
}

uint64_t color_forward(const Config& cfg, uint64_t bus_pixel) {
  const int depth = comp_bits(cfg, 0);
  const int mask = (1 << depth) - 1;
  const int f0 = int(bus_pixel & 0xfff) & mask;
  const int f1 = int((bus_pixel >> 12) & 0xfff) & mask;
  const int f2 = int((bus_pixel >> 24) & 0xfff) & mask;
  Pixel coded;
  if (cfg.ycbcr) {
    coded.c[0] = f0;
    coded.c[1] = f1;
    coded.c[2] = f2;
  } else {
    const int co = f0 - f2;
    const int t = f2 + floor_half(co);
    const int cg = f1 - t;
    coded.c[0] = t + floor_half(cg);
    coded.c[1] = co + (1 << depth);
    coded.c[2] = cg + (1 << depth);
  }
  return pack_coded(coded);
}

std::array<int, 3> inverse_unclamped(const Config& cfg, uint64_t coded_pixel) {
  const int depth = comp_bits(cfg, 0);
  const Pixel coded = unpack_coded(coded_pixel);
  const int co = coded.c[1] - (1 << depth);
  const int cg = coded.c[2] - (1 << depth);
  const int t = coded.c[0] - floor_half(cg);
  const int g = cg + t;
  const int b = t - floor_half(co);
  const int r = b + co;
  return {r, g, b};
}

uint64_t color_inverse(const Config& cfg, uint64_t coded_pixel) {
  const int depth = comp_bits(cfg, 0);
  const int top = (1 << depth) - 1;
  const Pixel coded = unpack_coded(coded_pixel);
  int f0, f1, f2;
  if (cfg.ycbcr) {
    f0 = coded.c[0] & top;
    f1 = coded.c[1] & top;
    f2 = coded.c[2] & top;
  } else {
    const std::array<int, 3> rgb = inverse_unclamped(cfg, coded_pixel);
    f0 = std::clamp(rgb[0], 0, top);
    f1 = std::clamp(rgb[1], 0, top);
    f2 = std::clamp(rgb[2], 0, top);
  }
  return uint64_t(f0) | uint64_t(f1) << 12 | uint64_t(f2) << 24;
}

// CHUNK CRC
uint32_t crc32c(const uint8_t* bytes, size_t count, uint32_t seed) {
  uint32_t crc = ~seed;
  for (size_t i = 0; i < count; ++i) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; ++b) crc = crc & 1 ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
  }
  return ~crc;
}

uint32_t crc_seed(int line, int slice) { return 16u * uint32_t(line) + uint32_t(slice); }

uint32_t chunk_crc(const Chunk& chunk) {
  std::vector<uint8_t> message(size_t(chunk_beats(chunk.bits)) * 32, 0);
  std::copy(chunk.bytes.begin(), chunk.bytes.end(), message.begin());
  const uint32_t field = chunk.bits - kCrcBits;
  message[field >> 3] &= uint8_t(0xff00 >> (field & 7));
  std::fill(message.begin() + long(field >> 3) + 1, message.end(), 0);
  return crc32c(message.data(), message.size(), crc_seed(chunk.line, chunk.slice));
}

uint32_t chunk_crc_field(const Chunk& chunk) {
  uint32_t value = 0;
  for (uint32_t i = chunk.bits - kCrcBits; i < chunk.bits; ++i) value = value << 1 | uint32_t(chunk_bit(chunk, i));
  return value;
}

// ENCODE AND DECODE
EncodeResult encode(const Config& cfg, const Frame& src) {
  check_config(cfg);
  const Derived derived = derive(cfg);
  const int width = derived.slices * derived.width;
  if (src.width != width || src.height != derived.height ||
      src.pix.size() != size_t(width) * size_t(derived.height))
    throw std::invalid_argument("hsr model: frame size does not match the configuration");

  EncodeResult result;
  const size_t pixels = src.pix.size();
  result.decoded.width = width;
  result.decoded.height = derived.height;
  result.decoded.pix.assign(pixels, 0);
  result.recon_coded.assign(pixels, 0);
  result.source_coded.assign(pixels, 0);
  result.pixel_qp.assign(pixels, 0);

  std::vector<SliceEncoder> encoders;
  for (int s = 0; s < derived.slices; ++s) encoders.emplace_back(cfg, derived, s, src, result);
  std::vector<std::vector<Chunk>> per_slice(derived.slices);
  for (int row = 0; row < derived.rows; ++row) {
    for (int s = 0; s < derived.slices; ++s) {
      encoders[s].encode_row(row);
      for (Chunk& chunk : result.chunks) per_slice[s].push_back(std::move(chunk));
      result.chunks.clear();
    }
  }

  // frame order
  std::vector<size_t> taken(derived.slices, 0);
  for (int line = 0; line < derived.height; ++line)
    for (int s = 0; s < derived.slices; ++s) result.chunks.push_back(std::move(per_slice[s][taken[s]++]));
  return result;
}

DecodeResult decode(const Config& cfg, const std::vector<Chunk>& chunks, bool trace) {
  check_config(cfg);
  const Derived derived = derive(cfg);
  DecodeResult result;
  result.decoded.width = derived.slices * derived.width;
  result.decoded.height = derived.height;
  result.decoded.pix.assign(size_t(result.decoded.width) * size_t(derived.height), 0);
  result.slice_error_rows.assign(size_t(derived.rows * derived.slices), false);

  std::map<std::pair<int, int>, const Chunk*> index;
  for (const Chunk& chunk : chunks) index.emplace(std::make_pair(chunk.line, chunk.slice), &chunk);

  // A chunk with a framing error is not CRC-checked.
  std::map<std::pair<int, int>, bool> crc_failed;
  if (cfg.crc_en)
    for (const Chunk& chunk : chunks)
      if (!chunk.damaged && chunk_crc(chunk) != chunk_crc_field(chunk)) {
        crc_failed[{chunk.line, chunk.slice}] = true;
        result.crc_failures.push_back({chunk.line, chunk.slice});
      }

  for (int s = 0; s < derived.slices; ++s) {
    SliceDecoder decoder(cfg, derived, s, index, crc_failed, result, trace);
    for (int row = 0; row < derived.rows; ++row) decoder.decode_row(row);
  }
  return result;
}

}  // namespace hsr
