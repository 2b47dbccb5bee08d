#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <limits>
#include <map>
#include <memory>
#include <numeric>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "bench_core.h"
#include "budget.h"
#include "cases.h"
#include "flush_cases.h"
#include "hsr_model.h"
#include "images.h"
#include "registers.h"
#include "signals.h"

namespace tb {

// Line times of the product, used to scale the blanking of other geometries.
struct ProductTiming {
  int line_cycles, active_cycles;
};

inline ProductTiming product_timing(const hsr::Build& build) {
  return build.num_slices == 8 ? ProductTiming{1389, 960} : ProductTiming{1562, 1280};
}

struct FrameTiming {
  long active_beats;  // beats of one line
  long line_cycles;   // line time of the source, which also sets the link rate
};

// An engine codes one pixel per clock, so a line never takes less than 3 x G
// cycles. Narrow or few slices are paced to that, and product timing scales
// the same line time by the product's blanking. A test may give the line time itself.
inline FrameTiming frame_timing(const hsr::Build& build, const hsr::Config& config, LineTiming timing,
                                long line_cycles = 0) {
  FrameTiming result;
  result.active_beats = long(config.slices) * config.slice_width / build.pixels_per_beat;
  const long groups = (config.slice_width + 2) / 3;
  const long line = std::max(result.active_beats, 3 * groups);
  if (timing == LineTiming::kProduct) {
    const ProductTiming product = product_timing(build);
    result.line_cycles = (line * product.line_cycles + product.active_cycles - 1) / product.active_cycles;
  } else if (timing == LineTiming::kEngineRate) {
    result.line_cycles = std::max(result.active_beats * build.pixels_per_beat, 3 * groups);
  } else {
    result.line_cycles = line;
  }
  if (line_cycles > 0) result.line_cycles = line_cycles;
  return result;
}

// Extra start bits for a decoder fed by the link, when a chunk takes longer on
// the link than the engine takes to drain it.
inline int start_extra_bits(const hsr::Build& build, const hsr::Config& config, LineTiming timing,
                            long line_cycles = 0) {
  const FrameTiming line = frame_timing(build, config, timing, line_cycles);
  const double budget = double(config.slice_width) * config.bpp_x16 / 16.0;
  const double link_bits_per_cycle = double(config.slices) * budget / double(line.line_cycles);
  const double behind = budget + 1 - double(config.slice_width) * link_bits_per_cycle;
  return std::clamp(int(behind + 1), 0, 0xffff);
}

// The decoder start rule's own value, max(0, B(L) - W x r) rounded up, with the
// longest B(L) of the row and the link's exact rate.
inline int start_extra_exact(const hsr::Build& build, const hsr::Config& config, LineTiming timing,
                             long line_cycles = 0) {
  const FrameTiming line = frame_timing(build, config, timing, line_cycles);
  const long long width = config.slice_width;
  const long long longest = (width * config.bpp_x16 + 15) / 16;
  const long long scale = 16LL * line.line_cycles;
  const long long behind = longest * scale - config.slices * width * width * config.bpp_x16;
  return int(std::clamp<long long>((behind + scale - 1) / scale, 0, 0xffff));
}

// START_BITS for a link that sends each chunk at r = S x B / T bits per cycle, as the decoder
// start rule with START_BITS gives it: the front's fill, a beat, and the largest lead of the
// front's worst consumption min(n X, M - I + D(n-1)) over the 3 n r bits the link brings.
inline int start_bits_for_link(const hsr::Build& build, const hsr::Config& config, LineTiming timing,
                               long line_cycles = 0) {
  const FrameTiming line = frame_timing(build, config, timing, line_cycles);
  const double rate = double(config.slices) * config.slice_width * config.bpp_x16 / 16.0 / double(line.line_cycles);
  const long long worst = hsr::worst_group(config);
  const long long groups = (config.slice_width + 2) / 3;
  long long fill = 0;
  for (int s = 0; s < 3; ++s) fill += hsr::elem_len_max(config, s) + 48;
  double lead = 0;
  for (long long n = 1; n < groups; ++n) {
    const long long drained = (3 * n * config.bpp_x16) / 16;
    const long long taken = std::min(n * worst, (long long)config.model_size - config.init_offset + drained);
    lead = std::max(lead, double(taken) - 3.0 * double(n) * rate);
  }
  return int(std::clamp<long long>(fill + 256 + (long long)std::ceil(lead), 1, 0xffff));
}

// ONE FRAME OF THE TEST
struct FramePlan {
  hsr::Config config;
  hsr::Frame source;      // as driven, upper junk included
  hsr::EncodeResult expected;
  FrameTiming timing;
  std::vector<ChunkBeat> beats;        // expected encoder output
  std::vector<uint64_t> beat_link_end; // link bit position at the end of each beat
  std::vector<int> beat_chunk;         // chunk index of each beat
  uint64_t link_bits = 0;
  hsr::Frame received;  // decoder output

  // A refused frame has no expected output. The decoder gets a chunk frame of
  // the refused geometry with random data, which it must drop.
  uint32_t refusal = 0;
  std::vector<ChunkBeat> refused_stream;
};

struct Measurements {
  long input_valid_cycles = 0, input_beats = 0;
  long frame_start_hold = 0;  // cycles the second beat of a frame waited while the first waits for its bank
  double output_rate_sum = 0, output_rate_min = 1e9;
  long output_lines = 0;
  long output_period_sum = 0, output_periods = 0;  // cycles between output line starts within a frame
  double latency_max = 0, latency_sum = 0;
  long latency_lines = 0;
  long link_buffer_peak = 0;
  long bank_wait_cycles = 0;  // frame start offered while its bank still held frame f - 2
};

// Cycles from the move of a slice line's last input beat to the move of its chunk's first beat
struct FlushWatch {
  std::map<long, long> last_beat;  // by frame, line and slice
  long max = -1, sum = 0, chunks = 0;
  int max_frame = 0, max_line = 0, max_slice = 0, max_bound = 0;
  long least_margin = 1L << 40, least_flush = 0, over = 0;
  int least_frame = 0, least_line = 0, least_slice = 0, least_bound = 0;
  int run_extra_min = 1 << 30, run_extra_max = -1;
};

struct UnderrunWatch {
  long gap_cycles = 0, first_gap = -1, first_irq = -1;
};

struct MidChunkStalls {
  long encoder_ready = 0, link_valid = 0, decoder_ready = 0;
  long encoder_valid = 0;  // encoder tvalid low inside a chunk
  std::vector<long> encoder_last, decoder_last;  // of those, per frame, with the chunk's last beat held
};

// Decoder input ready inside a chunk, per frame of the chunk. A fall counts only on an offered
// beat that does not follow a frame start, whose bank preparation also lowers ready.
struct InputFalls {
  std::vector<long> falls;           // s_axis_tready high in one cycle and low in the next, a buffer possibly full
  std::vector<long> other_falls;     // the same with no receive buffer possibly full
  std::vector<long> stalled_cycles;  // tready low with a beat offered
  bool ready_before = false, after_start = false;
  int chunk_frame = 0;
  std::vector<long> chunks_in, beats_in, chunks_out, beats_out;  // per slice, taken and output in whole lines
};

// Frame 0 ended by the link while the decoder input is full
struct HeldCut {
  long cycle = -1;
  long beats = 0;               // beats of frame 0 the decoder took before the cut
  long full_beats = 0;          // beats taken when the first receive buffer refuses, at the least
  bool inside_chunk = false;
  long start_held = 0;          // cycles frame 1's start waited with the output held
  long start_taken = -1;
  bool start_behind_full = false;  // a receive buffer possibly full when frame 1's start moved
};

// TESTBENCH
template <class Enc, class Dec>
class Bench : public BenchCore<Enc, Dec> {
  using Core = BenchCore<Enc, Dec>;
  using Core::build_, Core::chance, Core::check_stable, Core::chunk_held_, Core::chunk_output, Core::context_,
      Core::cycle_, Core::data_error, Core::dec_, Core::dec_apb_, Core::enc_, Core::enc_apb_, Core::error_limit_,
      Core::errors_, Core::fail, Core::idle_inputs, Core::kBeatPixels, Core::kMaxErrors, Core::pixel_held_,
      Core::set_clock, Core::simulator_error, Core::test_, Core::tick, Core::clocks_;

 public:
  Bench(Enc& enc, Dec& dec, const hsr::Build& build, const TestCase& test, const std::string& workdir,
        VerilatedContext* context)
      : Core(enc, dec, build, test, context, test.seed * 7919u + 13), workdir_(workdir) {}

  bool run() {
    plan();
    if (!errors_.empty()) return finish();
    if constexpr (kTwoClocks) {
      if (test_.reset_case == ResetCase::kNone) Core::free_clocks(choose_clocks());
      else printf("link_clk rises with clk\n");
    }
    reset();
    start();
    loop();
    close_out();
    return finish();
  }

  void trace() { trace_ = true; }

  // A stand-in encoder sends a whole frame at once, which no link buffer holds.
  void skip_link_bound() { check_link_bound_ = false; }

  // The flush of a stand-in encoder is a whole frame, so only the RTL encoder is held to the bound.
  void skip_flush_bound() { check_flush_bound_ = false; }

 private:
  // LINK CLOCK
  // The slowest allowed link_clk is half of clk or the beat rate of the most demanding frame,
  // S x ceil(B / 256) beats a line time with B the largest B(L). Periods are rounded down, so
  // a fixed ratio is never below its figure.
  long slowest_link_period(bool beat_rate_only) const {
    const long core = ClockPlan::kCorePeriod;
    long slowest = beat_rate_only ? std::numeric_limits<long>::max() : 2 * core;
    for (const FramePlan& frame : frames_) {
      if (frame.refusal != 0) continue;
      uint32_t longest = 0;
      for (int line = 0; line < frame.config.slice_height; ++line)
        longest = std::max(longest, hsr::line_budget(frame.config, line));
      const long beats = long(frame.config.slices) * ((longest + 255) / 256);
      slowest = std::min(slowest, long((__int128)core * frame.timing.line_cycles / beats));
    }
    return slowest;
  }

  ClockPlan choose_clocks() const {
    const long core = ClockPlan::kCorePeriod;
    const long slowest = slowest_link_period(false);
    std::mt19937 random(test_.seed * 2654435761u + 71);
    ClockPlan clocks;
    switch (test_.link_rate) {
      case LinkRate::kSlowest: clocks.link_period = slowest; break;
      case LinkRate::kProduct: clocks.link_period = std::min(slowest, core * 480 / 270); break;
      case LinkRate::kEqual: clocks.link_period = core; break;
      case LinkRate::kBelowRange:
        // 0.6 of the beat rate, so the link carries fewer beats than the engines make
        clocks.link_period = slowest_link_period(true) * 10 / 6;
        break;
      case LinkRate::kDrawn: {
        const double fastest = 1.0, least = double(core) / double(slowest);
        const double ratio = least + (fastest - least) * std::uniform_real_distribution<double>(0, 1)(random);
        long period = std::clamp(long(std::lround(double(core) / ratio)), core + 1, slowest);
        // a period sharing no factor with clk's keeps the edges from lining up in a short pattern
        while (period > core + 1 && std::gcd(period, core) != 1) --period;
        clocks.link_period = period;
        clocks.wander = period / 8;
        break;
      }
    }
    clocks.phase = long(random() % uint32_t(clocks.link_period));
    return clocks;
  }

  // Link cycles of the link model, which runs on the decoder's s_axis clock.
  long link_model_period() const { return kDecoderLinkClock ? clocks_.link_period : ClockPlan::kCorePeriod; }
  long link_offset() const { return long((__int128)test_.link_offset * ClockPlan::kCorePeriod / link_model_period()); }

  // PLANNING
  void plan() {
    const int frames = int(test_.configs.size());
    for (int f = 0; f < frames; ++f) {
      FramePlan frame;
      frame.config = test_.configs[f];
      const long line_cycles = test_.line_cycles;
      frame.config.start_extra = test_.exact_start_extra
                                     ? start_extra_exact(build_, frame.config, test_.timing, line_cycles)
                                     : start_extra_bits(build_, frame.config, test_.timing, line_cycles);
      frame.config.start_bits = test_.link_start_bits
                                    ? start_bits_for_link(build_, frame.config, test_.timing, line_cycles)
                                    : test_.start_bits;
      frame.timing = frame_timing(build_, frame.config, test_.timing, line_cycles);
      frame.refusal = frame.config.refusal(build_);
      if (frame.refusal != 0 && !test_.expect_refusal) {
        fail("frame " + std::to_string(f) + " has a configuration the build refuses");
        return;
      }
      const int width = frame.config.slices * frame.config.slice_width;
      try {
        ImageSpec image = test_.images[f];
        image.slice_width = frame.config.slice_width;
        frame.source = make_image(image, width, frame.config.frame_height, frame.config.bit_depth,
                                  frame.config.ycbcr);
        if (test_.upper_junk) add_upper_junk(frame.source, frame.config.bit_depth, test_.seed + f);
        if (frame.refusal == 0) frame.expected = hsr::encode(frame.config, frame.source);
      } catch (const std::exception& caught) {
        fail(std::string("frame setup: ") + caught.what());
        return;
      }
      if (frame.refusal == 0) build_beats(frame);
      else build_refused_stream(frame);
      frame.received.width = width;
      frame.received.height = frame.config.frame_height;
      frame.received.pix.assign(frame.source.pix.size(), 0);
      frames_.push_back(std::move(frame));
    }
    link_start_.assign(frames, -1);
    link_finish_.assign(frames, -1);
    produced_.assign(frames, 0);
    accepted_.assign(frames, 0);
    decoder_beats_.assign(frames, 0);
    input_falls_.falls.assign(frames, 0);
    input_falls_.other_falls.assign(frames, 0);
    for (auto* count : {&input_falls_.chunks_in, &input_falls_.beats_in, &input_falls_.chunks_out,
                        &input_falls_.beats_out})
      count->assign(build_.num_slices, 0);
    input_falls_.stalled_cycles.assign(frames, 0);
    stalls_.encoder_last.assign(frames, 0);
    stalls_.decoder_last.assign(frames, 0);
    for (const FramePlan& frame : frames_) any_refused_ |= frame.refusal != 0;
    if (test_.hold_frame >= 0) {
      const int hold = test_.hold_frame;
      if (hold < 1 || hold + 1 >= frames || !same_config(frames_[hold].config, frames_[hold - 1].config) ||
          same_config(frames_[hold + 1].config, frames_[hold].config) || any_refused_)
        fail("update hold: frame " + std::to_string(hold) +
             " must repeat the previous configuration and be followed by a different one");
    }
    if (test_.flush_bound > 0 && test_.backpressure) fail("the flush is measured only with the encoder output ready");
    check_budgets();
    check_cover_points();
  }

  void build_refused_stream(FramePlan& frame) {
    const hsr::Config& config = frame.config;
    std::mt19937 random(test_.seed * 31u + 5);
    for (int line = 0; line < config.frame_height; ++line)
      for (int slice = 0; slice < config.slices; ++slice) {
        const uint32_t bits = hsr::line_budget(config, line % std::max(1, config.slice_height));
        const int beats = hsr::chunk_beats(bits);
        const uint32_t bytes = (bits + 7) / 8;
        for (int j = 0; j < beats; ++j) {
          ChunkBeat beat;
          for (int lane = 0; lane < 32; ++lane) {
            if (uint32_t(32 * j + lane) >= bytes) continue;
            beat.keep |= 1u << lane;
            beat.data[lane >> 2] |= uint32_t(random() & 0xff) << (8 * (lane & 3));
          }
          beat.last = j == beats - 1;
          beat.user = line == 0 && slice == 0 && j == 0;
          frame.refused_stream.push_back(beat);
        }
      }
  }

  void build_beats(FramePlan& frame) {
    uint64_t position = 0;
    for (size_t c = 0; c < frame.expected.chunks.size(); ++c) {
      const hsr::Chunk& chunk = frame.expected.chunks[c];
      const int beats = hsr::chunk_beats(chunk.bits);
      const uint32_t bytes = (chunk.bits + 7) / 8;
      for (int j = 0; j < beats; ++j) {
        ChunkBeat beat;
        for (int lane = 0; lane < 32; ++lane) {
          const uint32_t index = 32 * j + lane;
          if (index >= bytes) continue;
          beat.keep |= 1u << lane;
          beat.data[lane >> 2] |= uint32_t(chunk.bytes[index]) << (8 * (lane & 3));
        }
        beat.last = j == beats - 1;
        beat.user = c == 0 && j == 0;
        frame.beats.push_back(beat);
        frame.beat_link_end.push_back(position + std::min<uint64_t>(256ull * (j + 1), chunk.bits));
        frame.beat_chunk.push_back(int(c));
      }
      position += chunk.bits;
    }
    frame.link_bits = position;
  }

  // Independent of the model: the budgets of a slice row add up to the exact rate.
  void check_budgets() {
    for (const FramePlan& frame : frames_) {
      if (frame.refusal != 0) continue;
      const hsr::Config& config = frame.config;
      const long long product = (long long)config.slice_width * config.bpp_x16;
      long long sum = 0;
      for (int l = 0; l < config.slice_height; ++l) sum += hsr::line_budget(config, l);
      if (sum != product * config.slice_height / 16)
        fail("line budgets of a slice row add to " + std::to_string(sum) + ", expected " +
             std::to_string(product * config.slice_height / 16));
      for (const hsr::Chunk& chunk : frame.expected.chunks)
        if (chunk.bits != hsr::line_budget(config, chunk.line % config.slice_height))
          fail("model chunk of line " + std::to_string(chunk.line) + " is not B(L) long");
      if (test_.cover_full_region) cover_full_region(frame);
    }
  }

  // Region 15 shows as a QP that no lower region can give.
  void cover_full_region(const FramePlan& frame) {
    const hsr::Config& config = frame.config;
    const int qp = config.qp_base + config.rc_ofs[15];
    if (config.rc_ofs[15] <= config.rc_ofs[14] + config.act_delta || qp > hsr::qp_max(config)) {
      fail("cover point for region 15 cannot be decided from the QP with this configuration");
      return;
    }
    long hits = 0;
    for (const hsr::GroupInfo& group : frame.expected.groups) hits += group.qp >= qp;
    printf("cover region 15: %ld groups at QP %d or above\n", hits, qp);
    if (hits == 0) fail("cover point missed: no group reached fullness region 15");
  }

  // Cover points that make a directed test exercise its case at all.
  void check_cover_points() {
    long left_edge_first = 0, left_edge_later = 0, ich_starts = 0, free_groups = 0, free_above = 0, free_below = 0;
    for (size_t f = 0; f < frames_.size(); ++f) {
      const FramePlan& frame = frames_[f];
      if (frame.refusal != 0) continue;
      const int rows = std::max(1, frame.config.slice_height);
      for (const hsr::GroupInfo& group : frame.expected.groups) {
        const bool first_line = group.line % rows == 0;
        if (!group.coarse) {
          ++free_groups;
          free_above += test_.max_free_qp >= 0 && group.qp > test_.max_free_qp;
          free_below += test_.min_free_qp >= 0 && group.qp < test_.min_free_qp;
        }
        if (!group.coarse && group.group == 0 && group.mode == hsr::kModeBp)
          ++(first_line ? left_edge_first : left_edge_later);
        ich_starts += !group.coarse && group.mode == hsr::kModeIch && group.group < 2 && !first_line;
      }
      if (test_.cover_stuffing) {
        const long groups = long(frame.expected.groups.size());
        printf("cover stuffing: frame %zu, %ld bits over %ld groups\n", f, frame.expected.stuff_bits, groups);
        if (frame.expected.stuff_bits == 0) fail("cover point missed: no stuffing in frame " + std::to_string(f));
      }
    }
    if (test_.max_free_qp >= 0) {
      printf("cover free groups: %ld, %ld above QP %d\n", free_groups, free_above, test_.max_free_qp);
      if (free_groups == 0 || free_above != 0)
        fail("cover point missed: free groups must exist and stay at or below QP " + std::to_string(test_.max_free_qp));
    }
    if (test_.min_free_qp >= 0) {
      printf("cover free groups: %ld, %ld below QP %d\n", free_groups, free_below, test_.min_free_qp);
      if (free_groups == 0 || free_below != 0)
        fail("cover point missed: free groups must exist and stay at or above QP " + std::to_string(test_.min_free_qp));
    }
    if (test_.cover_left_edge_bp) {
      printf("cover BP in group 0: %ld on first lines of a row, %ld on later lines\n", left_edge_first,
             left_edge_later);
      if (left_edge_first + left_edge_later == 0) fail("cover point missed: no BP group at a slice's left edge");
    }
    if (test_.cover_far_bp) cover_far_bp();
    if (test_.cover_ich_line_start) {
      printf("cover ICH in the first two groups of a later line: %ld groups\n", ich_starts);
      if (ich_starts == 0) fail("cover point missed: no ICH group at a line start");
    }
    if (test_.cover_register_fields) cover_register_fields();
  }

  // BP offsets as the model's decoder reads them from the expected chunks, from group 3 on,
  // where no offset reaches past the slice's left edge.
  void cover_far_bp() {
    long offsets[10] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (const FramePlan& frame : frames_) {
      if (frame.refusal != 0) continue;
      const hsr::DecodeResult traced = hsr::decode(frame.config, frame.expected.chunks, true);
      for (const hsr::FieldBits& field : traced.fields) {
        if (field.kind != hsr::kFieldBpOffset || field.group < 3) continue;
        const hsr::Chunk& chunk = frame.expected.chunks[size_t(field.line) * frame.config.slices + field.slice];
        int offset = 1;
        for (size_t i = 0; i < field.bits.size(); ++i)
          offset += (chunk.bytes[field.bits[i] >> 3] >> (7 - (field.bits[i] & 7)) & 1) << (field.bits.size() - 1 - i);
        if (offset >= 1 && offset <= 9) ++offsets[offset];
      }
    }
    std::string counts;
    for (int offset = 1; offset <= 9; ++offset) counts += " " + std::to_string(offsets[offset]);
    printf("cover BP groups from group 3 on, per offset 1 to 9:%s\n", counts.c_str());
    for (int offset = 7; offset <= 9; ++offset)
      if (offsets[offset] == 0)
        fail("cover point missed: no BP group from group 3 on with offset " + std::to_string(offset));
  }

  // A field reaches the frame's bank only if the chunks depend on it, so each
  // field is put back to its default in turn and the frame coded again.
  void cover_register_fields() {
    struct Field {
      std::string name;
      std::function<int&(hsr::Config&)> value;
    };
    std::vector<Field> fields;
    for (int k = 0; k < 15; ++k)
      fields.push_back({"RC_TH[" + std::to_string(k) + "]", [k](hsr::Config& c) -> int& { return c.rc_th[k]; }});
    for (int k = 0; k < 16; ++k)
      fields.push_back({"RC_OFS[" + std::to_string(k) + "]", [k](hsr::Config& c) -> int& { return c.rc_ofs[k]; }});
    for (int k = 0; k < 8; ++k)
      fields.push_back({"PQ_THR[" + std::to_string(k) + "]", [k](hsr::Config& c) -> int& { return c.pq_thr[k]; }});
    fields.push_back({"QP_BASE", [](hsr::Config& c) -> int& { return c.qp_base; }});
    fields.push_back({"FLAT_DELTA", [](hsr::Config& c) -> int& { return c.flat_delta; }});
    fields.push_back({"ACT_DELTA", [](hsr::Config& c) -> int& { return c.act_delta; }});
    fields.push_back({"ACT_TH", [](hsr::Config& c) -> int& { return c.act_th; }});
    fields.push_back({"ICH_SHIFT", [](hsr::Config& c) -> int& { return c.ich_shift; }});
    fields.push_back({"FLAT_TH", [](hsr::Config& c) -> int& { return c.flat_th; }});
    fields.push_back({"RAMP_STEP", [](hsr::Config& c) -> int& { return c.ramp_step; }});

    std::vector<std::string> seen_in(fields.size());
    for (size_t f = 0; f < frames_.size(); ++f) {
      const FramePlan& frame = frames_[f];
      if (frame.refusal != 0) continue;
      hsr::Config defaults = hsr::Config::defaults(frame.config.bit_depth, frame.config.ycbcr, frame.config.bpp_x16);
      hsr::Config written = frame.config;
      for (size_t i = 0; i < fields.size(); ++i) {
        hsr::Config reverted = frame.config;
        fields[i].value(reverted) = fields[i].value(defaults);
        if (fields[i].value(reverted) == fields[i].value(written)) continue;
        const hsr::EncodeResult other = hsr::encode(reverted, frame.source);
        bool differs = other.chunks.size() != frame.expected.chunks.size();
        for (size_t c = 0; !differs && c < other.chunks.size(); ++c)
          differs = other.chunks[c].bytes != frame.expected.chunks[c].bytes;
        if (differs) seen_in[i] += (seen_in[i].empty() ? "" : ",") + std::to_string(f);
      }
    }
    std::string missed;
    for (size_t i = 0; i < fields.size(); ++i) {
      printf("cover field %s: %s\n", fields[i].name.c_str(),
             seen_in[i].empty() ? "no frame depends on it" : ("frames " + seen_in[i]).c_str());
      if (seen_in[i].empty()) missed += " " + fields[i].name;
    }
    if (!missed.empty()) fail("cover point missed: the chunks depend on no value written to" + missed);
  }

  // RESET AND SET-UP
  // Both rst_n fall at time zero, before any clock edge, and stay low for
  // eight cycles. An event-driven simulator sees rst_n fall from its unknown
  // start value there. Verilator has no unknown and acts on an asynchronous
  // reset only at an edge, so rst_n is evaluated high once at time zero and
  // then low. Flops that reset does not reach keep their random start values,
  // and every assertion failure from time zero on counts.
  static constexpr int kResetHoldCycles = 8;

  void reset() {
    Core::lower_resets(0);
    simulator_error();
    for (int i = 0; i < kResetHoldCycles; ++i) {
      tick();
      simulator_error();
    }
    if (test_.reset_case == ResetCase::kFirstCycle) {
      release_under_traffic();
    } else {
      Core::release_resets();
    }
    if (simulator_error()) fail("the RTL reported an error during reset");
  }

  // RELEASE UNDER TRAFFIC
  // Both blocks are offered frame 0's first beat from three cycles before
  // rst_n rises. The decoder's ID read is in its access phase across the
  // release, and the encoder's has its setup cycle in the cycle where rst_n
  // rises. rst_n rises half a cycle from either clock edge, so the
  // synchronizer adds no cycle and the port opens at the fourth edge.
  static constexpr int kClosedEdges = 3;

  void release_under_traffic() {
    early_beats_ = true;
    LinkBeat first;
    first.beat = frames_[0].beats[0];
    first.link_end = frames_[0].beat_link_end[0];
    first.early = true;
    link_queue_.push_back(first);
    release_cycle_ = cycle_ + 3;

    for (int edge = -3; edge <= kClosedEdges + 4; ++edge) {
      if (edge == -2) dec_apb_.read(kId, released_read("decoder", kDecoderId));
      if (edge == 0) enc_apb_.read(kId, released_read("encoder", kEncoderId));
      enc_apb_.drive();
      dec_apb_.drive();
      drive_source();
      drive_link();
      enc_.m_axis_tready = 1;
      dec_.m_axis_tready = 1;

      set_clock(0);
      if (edge == 0) {
        Core::set_block_resets(enc_, 1);
        Core::set_block_resets(dec_, 1);
        if (context_) context_->timeInc(1);
        enc_.eval();
        dec_.eval();
      }

      if (edge < kClosedEdges) {
        check_closed(enc_, "encoder", edge);
        check_closed(dec_, "decoder", edge);
      }
      enc_apb_.sample();
      dec_apb_.sample();
      const bool source_fire = enc_.s_axis_tvalid && enc_.s_axis_tready;
      const bool link_fire = dec_.s_axis_tvalid && dec_.s_axis_tready;
      if (enc_.m_axis_tvalid || dec_.m_axis_tvalid) fail("output beat offered before any input after reset");

      set_clock(1);
      enc_apb_.commit();
      dec_apb_.commit();
      if (source_fire) advance_source();
      if (link_fire) advance_link();
      ++cycle_;
      ++Core::link_cycle_;
      ++link_now_;
    }
    if (released_reads_ != 2) fail("ID reads across the release of rst_n did not complete within 8 cycles of it");
  }

  // The read completes at the fourth edge, or the fifth if the synchronizer took a cycle more.
  std::function<void(uint32_t)> released_read(const std::string& block, uint32_t id) {
    return [this, block, id](uint32_t value) {
      ++released_reads_;
      const long edge = cycle_ - release_cycle_ + 1;
      char text[160];
      if (value != id) {
        snprintf(text, sizeof text, "%s ID read across the release of rst_n returned 0x%08x, expected 0x%08x",
                 block.c_str(), value, id);
        fail(text);
      }
      if (edge <= kClosedEdges || edge > kClosedEdges + 2) {
        snprintf(text, sizeof text, "%s ID read across the release of rst_n completed at rising edge %ld after it, "
                 "expected edge %d or %d", block.c_str(), edge, kClosedEdges + 1, kClosedEdges + 2);
        fail(text);
      }
    };
  }

  // edge counts from 0 for the first rising edge after rst_n rises, below 0 while it is low
  template <class Top>
  void check_closed(Top& top, const std::string& block, long edge) {
    const std::pair<const char*, int> ports[] = {
        {"pready", top.pready}, {"s_axis_tready", top.s_axis_tready}, {"m_axis_tvalid", top.m_axis_tvalid},
        {"irq", top.irq}};
    for (const auto& [port, level] : ports) {
      if (!level) continue;
      char text[160];
      if (edge < 0) snprintf(text, sizeof text, "%s %s high while rst_n is low, expected low", block.c_str(), port);
      else
        snprintf(text, sizeof text, "%s %s high before rising edge %ld after rst_n rose, expected low up to edge %d",
                 block.c_str(), port, edge + 1, kClosedEdges);
      fail(text);
    }
  }

  // RESETS IN TRAFFIC
  // One block is reset half way through frame 0 and programmed again after
  // the release. Its frame 0 is lost and frame 1 must come out bit-exact.
  static constexpr int kResetCycles = 4;

  void reset_in_traffic() {
    const bool decoder = test_.reset_case == ResetCase::kDecoderMidFrame;
    if (!decoder && test_.reset_case != ResetCase::kEncoderMidFrame) return;
    if (decoder) reset_block_in_traffic(dec_, dec_apb_, "decoder");
    else reset_block_in_traffic(enc_, enc_apb_, "encoder");
  }

  template <class Top, class Apb>
  void reset_block_in_traffic(Top& top, Apb& apb, const std::string& block) {
    if (block_reset_cycle_ < 0) {
      const int half = frames_[0].config.frame_height / 2;
      const bool decoder = test_.reset_case == ResetCase::kDecoderMidFrame;
      const bool middle = decoder ? out_frame_ == 0 && out_line_ >= half && dec_frame_started_ == 1
                                  : source_frame_ == 0 && source_line_ >= half && enc_frame_ == 0 &&
                                        link_start_[0] >= 0;
      if (!middle) return;
      block_reset_cycle_ = cycle_;
      printf("%s reset at cycle %ld, %s\n", block.c_str(), cycle_, progress().c_str());
      if (decoder) lose_decoder_frame();
      else lose_encoder_frame();
      Core::set_block_resets(top, 0);
      if (context_) context_->timeInc(1);
      top.eval();
    }
    const long since = cycle_ - block_reset_cycle_;
    if (since == kResetCycles) {
      Core::set_block_resets(top, 1);
      if (context_) context_->timeInc(1);
      top.eval();
      apb.program(frames_[1].config);
      apb.write(kCtrl, 1, "ENABLE after the reset");
    }
    if (since < kResetCycles + kClosedEdges) check_closed(top, block, since - kResetCycles);
  }

  // The decoder ignores the rest of frame 0 and sets EXTRA_CHUNKS for it.
  void lose_decoder_frame() {
    out_frame_ = 1;
    out_line_ = 0;
    out_beat_ = 0;
    pixel_held_ = false;
    dec_lost_frames_ = 1;
    dec_extra_status_ = kExtraChunks;
  }

  // The link delivers the part of frame 0 that was sent and the decoder
  // reports it as a short frame. The source starts over with frame 1.
  void lose_encoder_frame() {
    enc_frame_ = 1;
    enc_beat_ = 0;
    chunk_held_ = false;
    restart_source(cycle_ + kResetCycles + 1);
  }

  // Frame 0 ends with what the link has of it, the decoder reports a short frame, and the source
  // starts frame 1 at line_slot.
  void restart_source(long line_slot) {
    frames_[0].link_bits = produced_[0];
    source_frame_ = 1;
    source_line_ = 0;
    source_beat_ = 0;
    line_slot_ = line_slot;
    source_line_start_ = line_slot_;
    cut_frame_ = 0;
    mark_sent_output();
    enc_lost_frames_ = 1;
    dec_lost_frames_ = 1;
    dec_extra_status_ = kShortFrame;
  }

  // RESETS OF ONE DOMAIN
  // One domain of one block is reset half way through frame 0 for four edges of its own clock.
  // Every port behind it must stay closed from then up to the third edge of the same clock after
  // the release, and frame 1 must come out bit-exact.
  static constexpr int kDomainResetEdges = 4;

  void reset_domain(bool core, bool link) {
    const int which = test_.domain_reset;
    const bool encoder = which < 2, link_domain = which % 2 == 1;
    if (link_domain && !(encoder ? kEncoderLinkClock : kDecoderLinkClock)) {
      if (domain_edge_ < 0) fail(std::string(encoder ? "encoder" : "decoder") + " top has no link_rst_n");
      domain_edge_ = 0;
      return;
    }
    const bool edge = link_domain ? link : core;
    if (!edge || domain_edge_ > kDomainResetEdges + kClosedEdges) return;
    if (domain_edge_ < 0) {
      const int half = frames_[0].config.frame_height / 2;
      const bool middle = encoder ? source_frame_ == 0 && source_line_ >= half && enc_frame_ == 0 &&
                                        link_start_[0] >= 0 && enc_in_chunk_
                                  : out_frame_ == 0 && out_line_ >= half && out_beat_ > 0 && dec_frame_started_ == 1;
      if (!middle) return;
      domain_edge_ = 0;
      domain_link_cycle_ = Core::link_cycle_;
      static const char* const names[] = {"encoder rst_n", "encoder link_rst_n", "decoder rst_n", "decoder link_rst_n"};
      printf("%s low at cycle %ld, link_clk cycle %ld, %s\n", names[which], cycle_, Core::link_cycle_,
             progress().c_str());
      lose_frame_to_domain_reset(which);
      set_domain_reset(which, 0);
    }
    ++domain_edge_;
    if (domain_edge_ == kDomainResetEdges - 1 && !link_domain) {
      auto read = [this, encoder](uint32_t value) {
        const long after = domain_edge_ - kDomainResetEdges + 1;
        if (value != (encoder ? kEncoderId : kDecoderId)) fail("ID read after the domain reset returned a wrong value");
        if (after <= kClosedEdges || after > kClosedEdges + 2)
          fail("ID read set up as rst_n rose completed at edge " + std::to_string(after) + " after it, expected " +
               std::to_string(kClosedEdges + 1) + " or " + std::to_string(kClosedEdges + 2));
        domain_read_done_ = true;
      };
      auto program = [&](auto& apb) {
        apb.read(kId, read);
        apb.program(frames_[1].config);
        apb.write(kCtrl, 1, "ENABLE after the reset");
      };
      if (encoder) program(enc_apb_);
      else program(dec_apb_);
    }
    if (domain_edge_ == kDomainResetEdges) set_domain_reset(which, 1);
    check_domain_closed(which, domain_edge_ - kDomainResetEdges);
  }

  void set_domain_reset(int which, int level) {
    if (which == 0) enc_.rst_n = level;
    if (which == 2) dec_.rst_n = level;
    if constexpr (kEncoderLinkClock)
      if (which == 1) enc_.link_rst_n = level;
    if constexpr (kDecoderLinkClock)
      if (which == 3) dec_.link_rst_n = level;
    enc_.eval();
    dec_.eval();
  }

  // Ports behind the reset domain, sampled before each edge of its clock. edge is 0 at the first
  // edge after the release and negative before it.
  void check_domain_closed(int which, long edge) {
    if (edge >= kClosedEdges) return;
    std::vector<std::pair<const char*, int>> ports;
    if (which == 0)
      ports = {{"encoder pready", enc_.pready}, {"encoder s_axis_tready", enc_.s_axis_tready}, {"encoder irq", enc_.irq}};
    else if (which == 1)
      ports = {{"encoder m_axis_tvalid", enc_.m_axis_tvalid}};
    else if (which == 2)
      ports = {{"decoder pready", dec_.pready}, {"decoder m_axis_tvalid", dec_.m_axis_tvalid}, {"decoder irq", dec_.irq}};
    else
      ports = {{"decoder s_axis_tready", dec_.s_axis_tready}};
    for (const auto& [port, level] : ports) {
      if (!level) continue;
      fail(std::string(port) + " high " +
           (edge < 0 ? "while its domain is in reset" : "before rising edge " + std::to_string(edge + 1) +
                                                          " after the reset rose, expected low up to edge 3"));
    }
  }

  // What each reset alone loses, by the tables of the interface note.
  void lose_frame_to_domain_reset(int which) {
    if (which == 0) {
      // The chunk being sent is finished, and the source starts over with frame 1 once the
      // encoder is programmed again.
      enc_finishing_ = true;
      restart_source(cycle_ + kDomainResetEdges + 1);
    } else if (which == 1) {
      // The chunk in progress is cut and the rest of frame 0 is dropped. The source goes on.
      enc_frame_ = 1;
      enc_beat_ = 0;
      enc_in_chunk_ = false;
      chunk_held_ = false;
      frames_[0].link_bits = produced_[0];
      cut_frame_ = 0;
      mark_sent_output();
      enc_lost_frames_ = 1;
      dec_lost_frames_ = 1;
      dec_extra_status_ = kShortFrame;
      enc_link_reset_ = kLinkReset;
      enc_apb_.pause(4);
      enc_apb_.expect(kStatus, kLinkReset, kLinkReset, "LINK_RESET 4 cycles after link_rst_n fell");
    } else if (which == 2) {
      lose_decoder_frame();
    } else {
      // The raster output completes its line with fill beats and frame 0 is abandoned. Its
      // remaining chunks are discarded as extra chunks.
      cut_frame_ = 0;
      mark_sent_output();
      dec_lost_frames_ = 1;
      dec_extra_status_ = kExtraChunks;
      dec_link_reset_ = kLinkReset;
      dec_apb_.pause(4);
      dec_apb_.expect(kStatus, kLinkReset, kLinkReset, "LINK_RESET 4 cycles after link_rst_n fell");
    }
  }

  void start() {
    // The frame-start beats offered across the release meet the reset values.
    if (test_.reset_case == ResetCase::kFirstCycle)
      both([&](auto& apb) {
        for (const auto& [address, value] : register_writes(frames_[0].config))
          if (address != kStartExtra && address != kStartLevel) apb.expect(address, value, ~0u, "reset value");
      });
    enc_apb_.expect(kId, kEncoderId, ~0u, "ID");
    dec_apb_.expect(kId, kDecoderId, ~0u, "ID");
    both([&](auto& apb) {
      apb.expect(kVersion, apb_version(apb), ~0u, "VERSION");
      apb.expect(kBuild, build_register(build_), 0x07ff00ff, "BUILD");
      apb.expect(kCtrl, 0, ~0u, "CTRL after reset");
      apb.expect_error(0x0C0, "outside the map");
      apb.program(frames_[0].config);
      apb.read_back(frames_[0].config);
      apb.write(kCtrl, 1, "ENABLE");
    });
    if (test_.expect_underrun) dec_apb_.write(kIrqEnable, kUnderrun, "IRQ_ENABLE.UNDERRUN");
    enc_configured_ = 0;
    dec_configured_ = 0;
  }

  // MAIN LOOP
  void loop() {
    const long budget = watchdog_cycles();
    while (!done()) {
      if (cycle_ > budget) {
        fail("watchdog: " + std::to_string(budget) + " cycles passed; " + progress());
        return;
      }
      if (int(errors_.size()) >= error_limit_) return;
      step();
    }
  }

  long watchdog_cycles() const {
    long total = 20000;
    const long slow = std::max(1L, link_model_period() / ClockPlan::kCorePeriod + 1);
    for (const FramePlan& frame : frames_) {
      const long lines = frame.config.frame_height + 4;
      total += lines * std::max(frame.timing.line_cycles, frame.timing.active_beats) * (test_.backpressure ? 12 : 3) *
               slow;
      total += 2 * test_.encoder_stall;
    }
    return total;
  }

  std::string progress() const {
    std::ostringstream text;
    text << "source frame " << source_frame_ << " line " << source_line_ << " beat " << source_beat_
         << ", encoder beats " << enc_frame_ << ":" << enc_beat_ << ", decoder output frame " << out_frame_
         << " line " << out_line_ << " beat " << out_beat_;
    return text.str();
  }

  bool done() const {
    return out_frame_ >= int(frames_.size()) && enc_frame_ >= int(frames_.size()) && enc_apb_.idle() &&
           dec_apb_.idle() && (!any_refused_ || link_queue_.empty());
  }

  // Refused frames have no encoder output and no decoder output. Their
  // stand-in chunk frame joins the link where the encoder's would have been.
  void skip_refused() {
    const int frames = int(frames_.size());
    while (enc_frame_ < frames && enc_beat_ == 0 && frames_[enc_frame_].refusal != 0) {
      for (const ChunkBeat& beat : frames_[enc_frame_].refused_stream) {
        LinkBeat link;
        link.beat = beat;
        link.frame = enc_frame_;
        link.refused = true;
        link_queue_.push_back(link);
      }
      ++enc_frame_;
    }
    while (out_frame_ < frames && out_line_ == 0 && out_beat_ == 0 && frames_[out_frame_].refusal != 0) ++out_frame_;
  }

  // One event of the clocks: a rising edge of clk, of link_clk, or of both. Each port is driven
  // and sampled at the edges of its own clock. With one clock every event has both.
  void step() {
    const Edges edges = Core::next_edges();
    const bool core = edges.core;
    const bool enc_link = kEncoderLinkClock ? edges.link : edges.core;
    const bool dec_link = kDecoderLinkClock ? edges.link : edges.core;
    skip_refused();
    if (core) {
      enc_apb_.drive();
      dec_apb_.drive();
      drive_source();
    }
    if (dec_link) drive_link();
    if (enc_link) enc_.m_axis_tready = test_.link_buffer_bits > 0 ? link_buffer_room() : enc_ready_;
    if (core) dec_.m_axis_tready = dec_ready_;

    Core::fall(edges);
    if (core) reset_in_traffic();
    if (test_.domain_reset >= 0) reset_domain(core, edges.link);

    if (core) {
      enc_apb_.sample();
      dec_apb_.sample();
    }
    const bool source_fire = core && enc_.s_axis_tvalid && enc_.s_axis_tready;
    const bool chunk_fire = enc_link && enc_.m_axis_tvalid && enc_.m_axis_tready;
    const bool link_fire = dec_link && dec_.s_axis_tvalid && dec_.s_axis_tready;
    const bool pixel_fire = core && dec_.m_axis_tvalid && dec_.m_axis_tready;
    if (enc_link) Core::check_stable_chunks();
    if (core) Core::check_stable_pixels();
    // The encoder takes a frame's first beat into its input skid buffer at once and holds it
    // there while the bank is prepared, so the second beat is the one that waits at the port.
    if (core && enc_.s_axis_tvalid) {
      const bool start_hold = source_line_ == 0 && source_beat_ <= 1 && !source_fire;
      if (start_hold) ++measurements_.frame_start_hold;
      else measurements_.input_valid_cycles += source_active();
      if (start_hold && !any_refused_ && source_frame_ >= 2 && enc_frame_ < source_frame_ - 1)
        ++measurements_.bank_wait_cycles;
    }
    if (test_.backpressure && dec_link) count_input_falls(link_fire);
    count_mid_chunk_stalls(enc_link, dec_link, chunk_fire, link_fire);
    if (link_fire && dec_.s_axis_tuser && cut_frame_ >= 0 && link_queue_.front().frame == cut_frame_ + 1)
      mark_sent_output();
    if (core) watch_underrun();
    if (chunk_fire) take_chunk_beat();
    if (pixel_fire) take_pixel_beat();

    Core::rise(edges);
    simulator_error();

    if (core) {
      enc_apb_.commit();
      dec_apb_.commit();
    }
    if (source_fire) advance_source();
    if (link_fire) advance_link();
    if (dec_link) update_link();
    if (core) schedule_writes();
    choose_ready(enc_link, core);
    Core::count(edges);
    if (dec_link) ++link_now_;
  }

  // Steps for at least this many clk cycles.
  void run_cycles(long cycles, bool stop_at_error = true) {
    const long end = cycle_ + cycles;
    while (cycle_ < end && !(stop_at_error && !errors_.empty())) step();
  }

  // Stalls after a chunk's first beat and before its last, on the encoder output and the link.
  void count_mid_chunk_stalls(bool enc_link, bool dec_link, bool chunk_fire, bool link_fire) {
    if (enc_link) {
      if (enc_.m_axis_tvalid && !enc_.m_axis_tready && enc_in_chunk_) ++stalls_.encoder_ready;
      if (!enc_.m_axis_tvalid && enc_in_chunk_) ++stalls_.encoder_valid;
    }
    if (dec_link) {
      if (link_in_chunk_ && !dec_.s_axis_tvalid) ++stalls_.link_valid;
      if (link_in_chunk_ && dec_.s_axis_tvalid && !dec_.s_axis_tready) ++stalls_.decoder_ready;
    }
    if (enc_link && enc_.m_axis_tvalid && !enc_.m_axis_tready && enc_in_chunk_ && enc_.m_axis_tlast &&
        enc_frame_ < int(frames_.size()))
      ++stalls_.encoder_last[enc_frame_];
    if (dec_link && link_in_chunk_ && dec_.s_axis_tvalid && !dec_.s_axis_tready && dec_.s_axis_tlast &&
        !link_queue_.empty())
      ++stalls_.decoder_last[link_queue_.front().frame];
    if (chunk_fire) enc_in_chunk_ = !enc_.m_axis_tlast;
    if (link_fire) link_in_chunk_ = !dec_.s_axis_tlast;
  }

  // A link beat refused inside a chunk must be offered again unchanged, so a changed or dropped
  // beat here is a fault of the link model itself.
  void count_input_falls(bool link_fire) {
    InputFalls& input = input_falls_;
    const bool ready = dec_.s_axis_tready;
    const bool offered = dec_.s_axis_tvalid;
    const int frame = input.chunk_frame;
    if (link_in_chunk_ && offered && input.ready_before && !ready && !input.after_start)
      ++(buffer_may_be_full() ? input.falls : input.other_falls)[frame];
    if (link_in_chunk_ && offered && !ready && !dec_.s_axis_tuser) ++input.stalled_cycles[frame];
    input.ready_before = ready;
    if (link_fire) input.after_start = dec_.s_axis_tuser;

    ChunkBeat beat;
    read_words(dec_.s_axis_tdata, beat.data);
    beat.keep = uint32_t(dec_.s_axis_tkeep);
    beat.last = dec_.s_axis_tlast;
    beat.user = dec_.s_axis_tuser;
    if (link_refused_ && !(offered && beat == refused_beat_))
      fail("link model withdrew or changed a beat that the decoder refused at cycle " + std::to_string(cycle_));
    link_refused_ = offered && !ready;
    refused_beat_ = beat;
    if (link_fire) input.chunk_frame = link_queue_.front().frame;

    if (cut_.cycle >= 0 && offered && beat.user) {
      if (!ready && !dec_.m_axis_tready) ++cut_.start_held;
      if (ready && cut_.start_taken < 0) {
        cut_.start_taken = cycle_;
        cut_.start_behind_full = buffer_may_be_full();
      }
    }
  }

  // A gap inside an output line, and the decoder irq with only UNDERRUN enabled, before the
  // closing checks enable the other bits.
  void watch_underrun() {
    if (!test_.expect_underrun || out_frame_ >= int(frames_.size())) return;
    if (out_beat_ > 0 && !dec_.m_axis_tvalid) {
      ++underrun_.gap_cycles;
      if (underrun_.first_gap < 0) underrun_.first_gap = cycle_;
    }
    if (dec_.irq && underrun_.first_irq < 0) underrun_.first_irq = cycle_;
  }

  void choose_ready(bool enc_link, bool core) {
    if (test_.backpressure) {
      const long edge = kEncoderLinkClock ? Core::link_cycle_ : cycle_;
      const bool stalled = test_.encoder_stall > 0 && edge % (2 * test_.encoder_stall) < test_.encoder_stall;
      if (enc_link) enc_ready_ = !stalled && chance(test_.encoder_ready_percent);
      if (!core) return;
      dec_ready_ = chance(test_.decoder_ready_percent);
      if (test_.output_hold > 0 && output_held()) dec_ready_ = false;
      if (test_.cut_under_hold && cut_.start_held < kCutHoldCycles && cut_.start_taken < 0) dec_ready_ = false;
    } else {
      enc_ready_ = true;
      dec_ready_ = true;
    }
  }

  // Holds and runs of the decoder output alternate, starting with a hold.
  bool output_held() {
    if (output_phase_left_ <= 0) {
      output_holding_ = !output_holding_;
      const long length = output_holding_ ? test_.output_hold : std::max(1L, test_.output_run);
      output_phase_left_ = test_.output_hold_random ? 1 + long(Core::random_() % uint32_t(length)) : length;
    }
    --output_phase_left_;
    return output_holding_;
  }

  // PIXEL SOURCE
  // Frame f + 1 waits for its configuration when it differs from frame f.
  bool source_may_start_frame() const {
    if (early_beats_ && source_frame_ == 0) return true;
    return enc_configured_ >= source_frame_ && enc_apb_.idle();
  }

  int source_active() const { return source_frame_ < int(frames_.size()) ? 1 : 0; }

  void drive_source() {
    enc_.s_axis_tvalid = 0;
    enc_.s_axis_tuser = 0;
    enc_.s_axis_tlast = 0;
    if (source_frame_ >= int(frames_.size())) return;
    if (cycle_ < source_line_start_ || cycle_ < source_next_beat_) return;
    if (source_line_ == 0 && source_beat_ == 0 && !source_may_start_frame()) {
      source_line_start_ = cycle_ + 1;
      return;
    }
    if (trace_ && source_line_ == 0 && source_beat_ == 0 && enc_.s_axis_tvalid == 0)
      printf("trace cycle %ld source offers frame %d\n", cycle_, source_frame_);
    const FramePlan& frame = frames_[source_frame_];
    const int width = frame.source.width;
    const int beat = build_.pixels_per_beat;
    for (int i = 0; i < beat; ++i) {
      const uint64_t pixel = frame.source.pix[size_t(source_line_) * width + source_beat_ * beat + i];
      set_bits(enc_.s_axis_tdata, kBeatPixels * i, kBeatPixels, pixel);
    }
    enc_.s_axis_tvalid = 1;
    enc_.s_axis_tuser = source_line_ == 0 && source_beat_ == 0;
    enc_.s_axis_tlast = source_beat_ == frame.timing.active_beats - 1;
  }

  void advance_source() {
    FramePlan& frame = frames_[source_frame_];
    ++measurements_.input_beats;
    if (source_beat_ == 0) line_input_cycle_[key(source_frame_, source_line_)] = cycle_;
    if (trace_ && source_beat_ == 0)
      printf("trace cycle %ld source line start: frame %d line %d\n", cycle_, source_frame_, source_line_);
    if (source_beat_ == 0 && source_line_ == 0) enc_frame_started_ = source_frame_ + 1;
    if (source_beat_ == 0 && source_line_ == 0 && test_.slots_from_frame_start) line_slot_ = cycle_;
    if (test_.timing == LineTiming::kEngineRate) source_next_beat_ = cycle_ + build_.pixels_per_beat;
    if (test_.flush_bound > 0) {
      const long slice_beats = frame.config.slice_width / build_.pixels_per_beat;
      if ((source_beat_ + 1) % slice_beats == 0)
        flush_.last_beat[slice_key(source_frame_, source_line_, int(source_beat_ / slice_beats))] = cycle_;
    }
    // The frame-start beat may wait inside the encoder, so its bank must be free once the
    // frame's second beat has moved.
    if (source_beat_ == 1 && source_line_ == 0 && !any_refused_ && source_frame_ >= 2 &&
        enc_frame_ < source_frame_ - 1)
      fail("encoder took the second beat of frame " + std::to_string(source_frame_) + " at cycle " +
           std::to_string(cycle_) + " while frame " + std::to_string(source_frame_ - 2) +
           " still had chunk beats to send from the same bank");
    if (++source_beat_ < frame.timing.active_beats) return;
    source_beat_ = 0;
    const long next = line_slot_ + frame.timing.line_cycles;
    line_slot_ = std::max(next, cycle_ + 1);
    source_line_start_ = line_slot_;
    if (++source_line_ < frame.config.frame_height) return;
    source_line_ = 0;
    ++source_frame_;
  }

  static long key(int frame, int line) { return long(frame) << 20 | line; }
  static long slice_key(int frame, int line, int slice) { return key(frame, line) << 4 | slice; }

  // ENCODER OUTPUT
  void take_chunk_beat() {
    const ChunkBeat got = chunk_output();
    if (enc_finishing_ && enc_frame_ == 0) finish_encoder_frame(got);
    if (enc_frame_ >= int(frames_.size())) {
      fail("encoder sent a beat after the last expected chunk");
      return;
    }
    FramePlan& frame = frames_[enc_frame_];
    const ChunkBeat& want = frame.beats[enc_beat_];
    compare_chunk_beat(frame, want, got);
    const bool chunk_start = enc_beat_ == 0 || frame.beat_chunk[enc_beat_ - 1] != frame.beat_chunk[enc_beat_];
    if (test_.flush_bound > 0 && chunk_start)
      measure_flush(frame.expected, frame.expected.chunks[frame.beat_chunk[enc_beat_]]);
    const std::string budget_error = budgets_.take(enc_frame_, frame.config, got);
    if (!budget_error.empty()) data_error(budget_error);

    LinkBeat link;
    link.beat = got;
    link.frame = enc_frame_;
    link.link_end = frame.beat_link_end[enc_beat_];
    // the link already holds frame 0's first beat, offered across the release of rst_n
    const bool after_cut = cut_.cycle >= 0 && enc_frame_ == cut_frame_;
    if (!(early_beats_ && enc_frame_ == 0 && enc_beat_ == 0) && !after_cut) link_queue_.push_back(link);
    produced_[enc_frame_] = link.link_end;
    if (enc_finishing_ && enc_frame_ == 0) frames_[0].link_bits = produced_[0];
    if (trace_ && want.last) {
      const hsr::Chunk& chunk = frame.expected.chunks[frame.beat_chunk[enc_beat_]];
      printf("trace cycle %ld chunk complete: frame %d line %d slice %d, %u bits, link end %llu\n", cycle_,
             enc_frame_, chunk.line, chunk.slice, chunk.bits, (unsigned long long)link.link_end);
    }
    if (test_.link_from_first_beat && enc_beat_ == 0 && link_start_[enc_frame_] < 0)
      link_start_[enc_frame_] = link_now_ + link_offset();
    if (chunk_start) measure_link_margin(frame);
    if (want.last && frame.beat_chunk[enc_beat_] == 0 && link_start_[enc_frame_] < 0)
      link_start_[enc_frame_] = link_now_ + 1 + link_offset();
    if (++enc_beat_ == int(frame.beats.size())) {
      enc_beat_ = 0;
      ++enc_frame_;
    }
  }

  // Link cycles from the edge at which a chunk's first beat moves to the one by which the link
  // carries the chunk's first bit, for every chunk of a frame after its first. A negative figure
  // is an underflow.
  void measure_link_margin(const FramePlan& frame) {
    const long start = link_start_[enc_frame_];
    if (start < 0 || enc_beat_ == 0 || test_.backpressure || link_greedy() || frame.refusal != 0) return;
    const unsigned __int128 numerator =
        (unsigned __int128)frame.config.slices * frame.config.slice_width * frame.config.bpp_x16 * link_model_period();
    const unsigned __int128 denominator = (unsigned __int128)16 * frame.timing.line_cycles * ClockPlan::kCorePeriod;
    const uint64_t first_bit = frame.beat_link_end[enc_beat_ - 1] + 1;
    const long needed = start + long((first_bit * denominator + numerator - 1) / numerator);
    const long margin = needed - link_now_;
    if (margin >= link_margin_.least) return;
    const hsr::Chunk& chunk = frame.expected.chunks[frame.beat_chunk[enc_beat_]];
    link_margin_ = {margin, enc_frame_, chunk.line, chunk.slice};
  }

  // After rst_n of the encoder alone, frame 0 goes on up to a chunk end and frame 1 follows. A
  // chunk may still start while the reset crosses to the link side, within its synchronizer.
  static constexpr long kResetCrossingEdges = 3;

  void finish_encoder_frame(const ChunkBeat& got) {
    const FramePlan& frame = frames_[0];
    const bool chunk_start = enc_beat_ == 0 || frame.beats[enc_beat_ - 1].last;
    if (got.user) {
      if (!chunk_start) fail("encoder started frame 1 inside a chunk of frame 0 after its rst_n alone");
      enc_finishing_ = false;
      enc_frame_ = 1;
      enc_beat_ = 0;
      return;
    }
    if (chunk_start && domain_edge_ >= 0 && Core::link_cycle_ - domain_link_cycle_ > kResetCrossingEdges)
      fail("encoder started a chunk of frame 0 " + std::to_string(Core::link_cycle_ - domain_link_cycle_) +
           " link_clk cycles after its rst_n fell");
  }

  // The encoder output is always ready in these tests, so the first beat moves in the cycle it is offered.
  void measure_flush(const hsr::EncodeResult& expected, const hsr::Chunk& chunk) {
    const auto found = flush_.last_beat.find(slice_key(enc_frame_, chunk.line, chunk.slice));
    if (found == flush_.last_beat.end()) {
      fail("chunk of frame " + std::to_string(enc_frame_) + " line " + std::to_string(chunk.line) + " slice " +
           std::to_string(chunk.slice) + " started at cycle " + std::to_string(cycle_) +
           " before the last input beat of its slice line moved");
      return;
    }
    const long flush = cycle_ - found->second;
    const int run_extra = run_extra_cycles(expected, chunk.line, chunk.slice);
    const int backlog = chunk.line == 0 && chunk.slice == 0 ? first_line_backlog(build_) : 0;
    const int bound = test_.flush_bound + backlog + run_extra;
    if (trace_)
      printf("trace cycle %ld flush %ld cycles, bound %d: frame %d line %d slice %d\n", cycle_, flush, bound,
             enc_frame_, chunk.line, chunk.slice);
    flush_.sum += flush;
    ++flush_.chunks;
    flush_.run_extra_min = std::min(flush_.run_extra_min, run_extra);
    flush_.run_extra_max = std::max(flush_.run_extra_max, run_extra);
    if (flush > flush_.max) {
      flush_.max = flush;
      flush_.max_frame = enc_frame_;
      flush_.max_line = chunk.line;
      flush_.max_slice = chunk.slice;
      flush_.max_bound = bound;
    }
    if (flush > bound) ++flush_.over;
    if (bound - flush < flush_.least_margin) {
      flush_.least_margin = bound - flush;
      flush_.least_flush = flush;
      flush_.least_frame = enc_frame_;
      flush_.least_line = chunk.line;
      flush_.least_slice = chunk.slice;
      flush_.least_bound = bound;
    }
  }

  void compare_chunk_beat(const FramePlan& frame, const ChunkBeat& want, const ChunkBeat& got) {
    const int chunk_index = frame.beat_chunk[enc_beat_];
    const hsr::Chunk& chunk = frame.expected.chunks[chunk_index];
    int first_beat = enc_beat_;
    while (first_beat > 0 && frame.beat_chunk[first_beat - 1] == chunk_index) --first_beat;
    const int beat_in_chunk = enc_beat_ - first_beat;
    char where[128];
    snprintf(where, sizeof where, "frame %d line %d slice %d beat %d", enc_frame_, chunk.line, chunk.slice,
             beat_in_chunk);

    std::ostringstream text;
    if (got.keep != want.keep) text << " tkeep 0x" << std::hex << got.keep << " expected 0x" << want.keep << std::dec;
    if (got.last != want.last) text << " tlast " << got.last << " expected " << want.last;
    if (got.user != want.user) text << " tuser " << got.user << " expected " << want.user;
    for (int lane = 0; lane < 32; ++lane) {
      if (!(want.keep >> lane & 1)) continue;
      if (got.byte(lane) != want.byte(lane)) {
        char mismatch[160];
        snprintf(mismatch, sizeof mismatch, " first differing byte lane %d (chunk bits %d..%d): got 0x%02x expected 0x%02x",
                 lane, 256 * beat_in_chunk + 8 * lane, 256 * beat_in_chunk + 8 * lane + 7, got.byte(lane),
                 want.byte(lane));
        text << mismatch;
        break;
      }
    }
    for (int lane = 0; lane < 32; ++lane)
      if (!(got.keep >> lane & 1) && got.byte(lane) != 0) {
        text << " nonzero data in byte lane " << lane << " with tkeep clear";
        break;
      }
    if (!text.str().empty()) data_error(std::string("chunk mismatch at ") + where + ":" + text.str());
  }

  // LINK
  struct LinkBeat {
    ChunkBeat beat;
    int frame = 0;
    uint64_t link_end = 0;
    bool refused = false;  // stand-in chunks of a refused frame, offered at once
    bool early = false;    // offered before reset ends
  };

  // Bits of a frame that the link has carried after whole link cycles. A line time is
  // T x (clk period) / (link period) link cycles, rarely a whole number, so the count is kept
  // as one exact fraction from the frame's start and never drifts.
  uint64_t delivered(int frame) const {
    const long start = link_start_[frame];
    if (start < 0 || link_now_ < start) return 0;
    const FramePlan& plan = frames_[frame];
    const unsigned __int128 numerator =
        (unsigned __int128)plan.config.slices * plan.config.slice_width * plan.config.bpp_x16 * link_model_period();
    const unsigned __int128 denominator = (unsigned __int128)16 * plan.timing.line_cycles * ClockPlan::kCorePeriod;
    return std::min<uint64_t>(plan.link_bits, uint64_t((link_now_ - start) * numerator / denominator));
  }

  void drive_link() {
    if (test_.cut_under_hold) cut_when_full();
    if (!link_presenting_ && !link_queue_.empty()) {
      const LinkBeat& head = link_queue_.front();
      // A frame's first beat waits for the decoder's own configuration writes.
      if (head.early) link_presenting_ = true;
      else if (head.beat.user && !(dec_configured_ >= head.frame && dec_apb_.idle())) link_presenting_ = false;
      else if (head.refused) link_presenting_ = true;
      else if (test_.backpressure) link_presenting_ = chance(test_.link_valid_percent);
      else if (link_greedy()) link_presenting_ = true;
      else link_presenting_ = head.frame < link_frame_ || (head.frame == link_frame_ && delivered(head.frame) >= head.link_end);
    }
    dec_.s_axis_tvalid = link_presenting_;
    const ChunkBeat& beat = link_presenting_ ? link_queue_.front().beat : ChunkBeat();
    write_words(dec_.s_axis_tdata, beat.data);
    dec_.s_axis_tkeep = beat.keep;
    dec_.s_axis_tlast = beat.last;
    dec_.s_axis_tuser = beat.user;
  }

  // CUT UNDER HOLD
  // The decoder output is held from the start, so the receive buffers fill and the demux's input
  // FIFO ends up with two beats that no buffer takes. Ready, as the last edge left it, is then
  // low between beats, and the link ends frame 0 there instead of offering its next beat. Frame
  // 1's start has to wait behind those two beats until the output is released.
  static constexpr long kCutHoldCycles = 256;

  void cut_when_full() {
    if (cut_.cycle >= 0 || link_presenting_ || link_queue_.empty() || dec_.s_axis_tready) return;
    const LinkBeat& head = link_queue_.front();
    if (head.frame != 0 || head.beat.user || decoder_beats_[0] < 2) return;
    cut_.cycle = cycle_;
    cut_.beats = decoder_beats_[0];
    cut_.full_beats = full_input_beats(frames_[0]);
    cut_.inside_chunk = link_in_chunk_;
    while (!link_queue_.empty() && link_queue_.front().frame == 0) link_queue_.pop_front();
    cut_frame_ = 0;
    mark_sent_output();
    dec_lost_frames_ = 1;
    dec_extra_status_ |= kShortFrame;
    printf("link ends frame 0 at cycle %ld after %ld beats, %s, with the decoder input full\n", cycle_, cut_.beats,
           cut_.inside_chunk ? "inside a chunk" : "at a chunk boundary");
  }

  // Ready stays low after a move only while the demux's input FIFO is full, and that FIFO fills
  // only behind a beat that its receive buffer refused. A buffer holds four chunks, or 256 beats,
  // so with no chunk released the first refusal comes at the beat found here. The refused beat
  // and the one behind it fill the FIFO, and a third waits in the skid register.
  static constexpr int kBufferChunks = 4, kBufferBeats = 256, kInputFifoBeats = 2;

  long full_input_beats(const FramePlan& frame) const {
    std::vector<int> chunks(build_.num_slices, 0), beats(build_.num_slices, 0);
    const long refused = first_refusal(frame, chunks, beats);
    return refused < 0 ? long(frame.beats.size()) : refused + kInputFifoBeats + 1;
  }

  // beat of the frame that a receive buffer refuses first, or -1, with no chunk released
  static long first_refusal(const FramePlan& frame, std::vector<int>& chunks, std::vector<int>& beats) {
    for (size_t b = 0; b < frame.beats.size(); ++b) {
      const int slice = frame.expected.chunks[frame.beat_chunk[b]].slice;
      const bool first = b == 0 || frame.beat_chunk[b - 1] != frame.beat_chunk[b];
      if ((first && chunks[slice] == kBufferChunks) || beats[slice] == kBufferBeats) return long(b);
      chunks[slice] += first;
      ++beats[slice];
    }
    return -1;
  }

  // A chunk leaves its receive buffer before its line is output, so a buffer can hold at most the
  // beats taken less those of lines already output. A refused beat of a full buffer is the fifth
  // chunk or the 257th beat.
  bool buffer_may_be_full() const {
    const InputFalls& input = input_falls_;
    for (int s = 0; s < build_.num_slices; ++s)
      if (input.chunks_in[s] - input.chunks_out[s] > kBufferChunks ||
          input.beats_in[s] - input.beats_out[s] > kBufferBeats)
        return true;
    return false;
  }

  // The beat on m_axis has left the raster output, so the cut frame must be exact up to it. The
  // link's cut and the next frame's start beat moving both come before the decoder's abort.
  void mark_sent_output() {
    if (out_frame_ != cut_frame_ || out_frame_ >= int(frames_.size())) return;
    const long beats = frames_[out_frame_].received.width / build_.pixels_per_beat;
    cut_sent_ = std::max(cut_sent_, long(out_line_) * beats + out_beat_ + (dec_.m_axis_tvalid ? 1 : 0));
  }

  void advance_link() {
    const LinkBeat& head = link_queue_.front();
    const FramePlan& taken = frames_[head.frame];
    const long index = decoder_beats_[head.frame];
    if (!head.refused && index < long(taken.beats.size())) {
      const int chunk = taken.beat_chunk[index];
      const int slice = taken.expected.chunks[chunk].slice;
      input_falls_.chunks_in[slice] += index == 0 || taken.beat_chunk[index - 1] != chunk;
      ++input_falls_.beats_in[slice];
    }
    if (!head.refused) accepted_[head.frame] = head.link_end;
    ++decoder_beats_[head.frame];
    // The frame-start beat may wait inside the decoder, so its bank must be free once the
    // frame's second beat has moved.
    if (head.beat.user) {
      dec_frame_started_ = head.frame + 1;
      dec_start_beat_frame_ = head.frame;
    } else if (dec_start_beat_frame_ >= 0) {
      const int frame = dec_start_beat_frame_;
      dec_start_beat_frame_ = -1;
      if (!any_refused_ && frame >= 2 && out_frame_ < frame - 1)
        fail("decoder took the second beat of frame " + std::to_string(frame) + " at cycle " + std::to_string(cycle_) +
             " while frame " + std::to_string(frame - 2) + " still had pixels to send from the same bank");
    }
    link_queue_.pop_front();
    link_presenting_ = false;
  }

  // Below the allowed range, and in the tests of chunks back to back, the link is paced by
  // link_clk alone and takes a beat a cycle as it has them.
  bool link_greedy() const { return test_.link_greedy || test_.link_rate == LinkRate::kBelowRange; }

  void update_link() {
    if (test_.backpressure || link_greedy()) return;
    while (link_frame_ < int(frames_.size())) {
      const int f = link_frame_;
      if (frames_[f].refusal != 0) {
        // The next frame's link starts once the refused frame's stand-in chunks have moved, as
        // they stand in the stream ahead of it.
        if (decoder_beats_[f] < long(frames_[f].refused_stream.size())) return;
        ++link_frame_;
        if (link_frame_ < int(frames_.size()) && link_start_[link_frame_] >= 0)
          link_start_[link_frame_] = std::max(link_start_[link_frame_], link_now_ + 1);
        continue;
      }
      if (link_start_[f] < 0 || link_now_ < link_start_[f]) return;
      const uint64_t sent = delivered(f);
      if (sent > produced_[f]) {
        const long missing = long(sent - produced_[f]);
        ++underflow_.cycles;
        if (missing > underflow_.most_bits) {
          underflow_.most_bits = missing;
          underflow_.most_cycle = cycle_;
          underflow_.most_frame = f;
        }
      }
      if (sent > produced_[f] && !underflow_reported_) {
        underflow_reported_ = true;
        fail("link underflow in frame " + std::to_string(f) + " at cycle " + std::to_string(cycle_) + ": bit " +
             std::to_string(sent) + " is due, the encoder has sent " + std::to_string(produced_[f]) + " (" +
             std::to_string(sent - produced_[f]) + " bits short)");
      }
      if (sent > accepted_[f] + kDecoderSlack && !overrun_reported_) {
        overrun_reported_ = true;
        fail("decoder does not take the link data in frame " + std::to_string(f) + " at cycle " +
             std::to_string(cycle_) + ": " + std::to_string(sent - accepted_[f]) + " bits delivered and not accepted");
      }
      long buffered = 0;
      for (int g = f; g < int(frames_.size()); ++g) buffered += long(produced_[g]) - long(g == f ? sent : 0);
      measurements_.link_buffer_peak = std::max(measurements_.link_buffer_peak, buffered);
      if (check_link_bound_ && buffered > link_bound() && !overflow_reported_) {
        overflow_reported_ = true;
        fail("link buffer overflow at cycle " + std::to_string(cycle_) + ": " + std::to_string(buffered) +
             " bits held, bound " + std::to_string(link_bound()));
      }
      if (sent < frames_[f].link_bits) return;
      if (trace_) printf("trace cycle %ld link finished frame %d\n", cycle_, f);
      link_finish_[f] = link_now_;
      ++link_frame_;
      if (link_frame_ < int(frames_.size()) && link_start_[link_frame_] >= 0)
        link_start_[link_frame_] = std::max(link_start_[link_frame_], link_now_ + 1);
    }
  }

  // The link buffer takes the encoder's next beat only while the beat fits beside the bits that
  // the link has not carried yet.
  bool link_buffer_room() const {
    if (enc_frame_ >= int(frames_.size()) || frames_[enc_frame_].refusal != 0) return true;
    long held = 0;
    for (int f = 0; f < int(frames_.size()); ++f) held += std::max(0L, long(produced_[f]) - long(delivered(f)));
    const FramePlan& frame = frames_[enc_frame_];
    const long beat =
        long(frame.beat_link_end[enc_beat_]) - (enc_beat_ > 0 ? long(frame.beat_link_end[enc_beat_ - 1]) : 0);
    return held + beat <= test_.link_buffer_bits;
  }

  // The encoder's own rate buffers, 8 KB for each slice.
  long link_bound() const { return long(build_.num_slices) * 65536; }

  static constexpr uint64_t kDecoderSlack = 4096;

  // DECODER OUTPUT
  void take_pixel_beat() {
    if (out_frame_ >= int(frames_.size())) {
      fail("decoder sent a pixel beat after the last expected frame");
      return;
    }
    // The output of a frame cut by an encoder reset may stop at any line end. The line in
    // progress at the cut is completed with fill beats (zero samples), and the next frame
    // starts right after it.
    if (cut_fill_ && out_beat_ == 0 && !dec_.m_axis_tuser) {
      char text[160];
      snprintf(text, sizeof text, "decoder sent line %d of frame %d after a line completed with fill beats",
               out_line_, out_frame_);
      fail(text);
    }
    if (out_frame_ == cut_frame_ && dec_.m_axis_tuser && (out_line_ || out_beat_)) {
      if (out_beat_ != 0) {
        char text[160];
        snprintf(text, sizeof text, "decoder started frame %d at line %d beat %d of frame %d, before fill beats and "
                 "tlast completed the line", out_frame_ + 1, out_line_, out_beat_, out_frame_);
        fail(text);
      }
      cut_fill_ = false;
      printf("decoder output of frame %d stopped at line %d beat %d, frame %d starts at cycle %ld\n", out_frame_,
             out_line_, out_beat_, out_frame_ + 1, cycle_);
      ++out_frame_;
      out_line_ = 0;
      out_beat_ = 0;
      if (out_frame_ >= int(frames_.size())) {
        fail("decoder started a frame after the last expected frame");
        return;
      }
    }
    if ((test_.reset_case == ResetCase::kEncoderMidFrame || test_.cut_under_hold) && out_frame_ == 1 &&
        out_line_ == 0 && out_beat_ == 0)
      dec_apb_.expect(kStatus, kShortFrame, kShortFrame,
                      test_.cut_under_hold ? "SHORT_FRAME after the cut frame" : "SHORT_FRAME after the encoder reset");
    FramePlan& frame = frames_[out_frame_];
    const int width = frame.received.width;
    const int beat = build_.pixels_per_beat;
    const int beats = width / beat;
    const bool want_user = out_line_ == 0 && out_beat_ == 0;
    const bool want_last = out_beat_ == beats - 1;
    if (bool(dec_.m_axis_tuser) != want_user || bool(dec_.m_axis_tlast) != want_last) {
      char text[160];
      snprintf(text, sizeof text, "pixel framing at frame %d line %d beat %d: tuser %d tlast %d, expected %d %d",
               out_frame_, out_line_, out_beat_, int(dec_.m_axis_tuser), int(dec_.m_axis_tlast), want_user,
               want_last);
      fail(text);
    }
    if (out_beat_ == 0) {
      if (out_line_ > 0 && !test_.backpressure) {
        measurements_.output_period_sum += cycle_ - out_line_first_;
        ++measurements_.output_periods;
      }
      out_line_first_ = cycle_;
      auto found = line_input_cycle_.find(key(out_frame_, out_line_));
      if (found != line_input_cycle_.end() && !test_.backpressure) {
        const double lines = double(cycle_ - found->second) / double(frame.timing.line_cycles);
        measurements_.latency_max = std::max(measurements_.latency_max, lines);
        measurements_.latency_sum += lines;
        ++measurements_.latency_lines;
      }
    }
    bool fill_beat = out_frame_ == cut_frame_;
    for (int i = 0; i < beat; ++i)
      fill_beat &= get_bits(dec_.m_axis_tdata, kBeatPixels * i, kBeatPixels) == 0;
    if (fill_beat && long(out_line_) * beats + out_beat_ < cut_sent_) {
      fill_beat = false;
      bool replaces = false;
      for (int i = 0; i < beat; ++i)
        replaces |= frame.expected.decoded.pix[size_t(out_line_) * width + out_beat_ * beat + i] != 0;
      if (replaces) {
        char text[200];
        snprintf(text, sizeof text, "zero beat at frame %d line %d beat %d replaces model data, before beat %ld of "
                 "the frame that was on m_axis at the cut", out_frame_, out_line_, out_beat_, cut_sent_ - 1);
        fail(text);
      }
    }
    if (cut_fill_ && !fill_beat) {
      char text[160];
      snprintf(text, sizeof text, "pixel beat at frame %d line %d beat %d follows a fill beat and is not one",
               out_frame_, out_line_, out_beat_);
      fail(text);
    }
    for (int i = 0; i < beat; ++i) {
      const size_t index = size_t(out_line_) * width + out_beat_ * beat + i;
      const uint64_t got = get_bits(dec_.m_axis_tdata, kBeatPixels * i, kBeatPixels);
      frame.received.pix[index] = got;
      const uint64_t want = frame.expected.decoded.pix[index];
      if (got != want && fill_beat) {
        cut_fill_ = true;
        continue;
      }
      if (got != want && pixel_errors_++ < 4) {
        const int x = out_beat_ * beat + i;
        char text[200];
        snprintf(text, sizeof text,
                 "sample mismatch at frame %d line %d slice %d x %d (picture x %d): got 0x%09llx expected 0x%09llx",
                 out_frame_, out_line_, x / frame.config.slice_width, x % frame.config.slice_width, x,
                 (unsigned long long)got, (unsigned long long)want);
        data_error(text);
      }
    }
    if (++out_beat_ < beats) return;
    for (int s = 0; s < frame.config.slices; ++s) {
      const hsr::Chunk& chunk = frame.expected.chunks[size_t(out_line_) * frame.config.slices + s];
      ++input_falls_.chunks_out[s];
      input_falls_.beats_out[s] += hsr::chunk_beats(chunk.bits);
    }
    if (!test_.backpressure) {
      const double rate = double(width) / double(cycle_ - out_line_first_ + 1);
      measurements_.output_rate_sum += rate;
      measurements_.output_rate_min = std::min(measurements_.output_rate_min, rate);
      ++measurements_.output_lines;
    }
    out_beat_ = 0;
    if (++out_line_ < frame.config.frame_height) return;
    if (!cut_fill_) check_quantization(frame);
    cut_fill_ = false;
    out_line_ = 0;
    ++out_frame_;
  }

  // Every coded sample of the decoder output is within its QP's error bound.
  void check_quantization(const FramePlan& frame) {
    const hsr::Config& config = frame.config;
    const int width = frame.received.width;
    const int groups = (config.slice_width + 2) / 3;
    std::vector<int> modes(size_t(config.frame_height) * config.slices * groups, -1);
    for (const hsr::GroupInfo& group : frame.expected.groups) {
      const size_t at = (size_t(group.line) * config.slices + group.slice) * groups + group.group;
      if (group.line < config.frame_height && group.group < groups && at < modes.size())
        modes[at] = group.coarse ? hsr::kModeCoarse : group.mode;
    }
    const int top = (1 << config.bit_depth) - 1;
    long clamped = 0, violations = 0;
    for (int y = 0; y < config.frame_height; ++y)
      for (int x = 0; x < width; ++x) {
        const size_t index = size_t(y) * width + x;
        const uint64_t decoded = frame.received.pix[index];
        const uint64_t coded = hsr::color_forward(config, decoded);
        const uint64_t source = frame.expected.source_coded[index];
        const int qp = frame.expected.pixel_qp[index];
        const int slice = x / config.slice_width;
        const int mode = modes[(size_t(y) * config.slices + slice) * groups + (x % config.slice_width) / 3];
        for (int k = 0; k < 3; ++k) {
          const int lsb = k == 0 ? 0 : k == 1 ? 12 : 25;
          const int bits = k == 0 ? 12 : 13;
          const int got = int(get_bits(coded, lsb, bits));
          const int want = int(get_bits(source, lsb, bits));
          const int shift = hsr::qp_shift(config, qp, k);
          int bound = 1 << shift;  // the step
          if (mode == hsr::kModeDpcm || mode == hsr::kModeBp) bound = shift ? 1 << (shift - 1) : 0;
          else if (mode == hsr::kModeIch) bound = (1 << shift) >> config.ich_shift;
          else if (mode == hsr::kModeCoarse) bound = (1 << (hsr::comp_bits(config, k) - 1)) - 1;
          if (std::abs(got - want) <= bound) continue;
          bool at_rail = false;
          for (int c = 0; c < 3 && !config.ycbcr; ++c) {
            const int sample = int(get_bits(decoded, 12 * c, 12));
            at_rail |= sample == 0 || sample == top;
          }
          if (at_rail) {
            ++clamped;
            continue;
          }
          if (violations++ < 2) {
            char text[200];
            snprintf(text, sizeof text,
                     "quantization error at frame %d line %d x %d component %d: coded %d, source %d, QP %d, mode %d, "
                     "bound %d",
                     out_frame_, y, x, k, got, want, qp, mode, bound);
            fail(text);
          }
        }
      }
    quantization_clamped_ += clamped;
    quantization_checked_ += long(width) * config.frame_height * 3;
  }

  // REGISTER WRITES BETWEEN FRAMES
  // Each block gets the next frame's configuration once it has taken the
  // current frame's start and is half way through the frame, so the two blocks
  // can be frames apart. The source and the link hold the next frame's first
  // beat until its block's writes are done.
  void schedule_writes() {
    const int frames = int(frames_.size());
    const int enc_next = enc_configured_ + 1;
    if (enc_next < frames && enc_frame_started_ > enc_configured_) {
      const int height = frames_[enc_configured_].config.frame_height;
      const bool half = source_frame_ > enc_configured_ ||
                        (source_frame_ == enc_configured_ && source_line_ >= height / 2);
      if (!needs_writes(enc_next)) {
        enc_configured_ = enc_next;
      } else if (half) {
        write_cycle_ = cycle_;
        write_line_ = source_frame_ == enc_configured_ ? source_line_ : -1;
        write_next(enc_apb_, enc_next);
        enc_configured_ = enc_next;
      }
    }
    const int dec_next = dec_configured_ + 1;
    if (dec_next < frames && dec_frame_started_ > dec_configured_) {
      const FramePlan& current = frames_[dec_configured_];
      const size_t beats = current.refusal != 0 ? current.refused_stream.size() : current.beats.size();
      if (!needs_writes(dec_next)) {
        dec_configured_ = dec_next;
      } else if (2 * decoder_beats_[dec_configured_] >= long(beats)) {
        write_next(dec_apb_, dec_next);
        dec_configured_ = dec_next;
      }
    }
  }

  bool needs_writes(int next) const {
    if (next == test_.hold_frame) return true;
    return !same_config(frames_[next].config, frames_[next - 1].config);
  }

  // Under the update hold, the frame after the hold frame is written in two
  // halves around the hold frame's start.
  template <class Apb>
  void write_next(Apb& apb, int next) {
    if (next != test_.hold_frame && next != test_.hold_frame + 1) {
      apb.program(frames_[next].config);
      if (test_.read_back_writes) apb.read_back(frames_[next].config);
      return;
    }
    const hsr::Config& update = frames_[test_.hold_frame + 1].config;
    const auto writes = register_writes(update);
    const size_t half = writes.size() / 2;
    if (next == test_.hold_frame) {
      apb.write(kCtrl, 3, "ENABLE and UPDATE_HOLD");
      for (size_t i = 0; i < half; ++i) apb.write(writes[i].first, writes[i].second, "first half under the hold");
    } else {
      for (size_t i = half; i < writes.size(); ++i)
        apb.write(writes[i].first, writes[i].second, "second half under the hold");
      apb.expect(kCtrl, 3, ~0u, "CTRL with UPDATE_HOLD");
      apb.write(kCtrl, 1, "clear UPDATE_HOLD");
      apb.read_back(update);
    }
  }

  // CLOSING CHECKS
  void close_out() {
    if (!errors_.empty()) return;

    // nothing may follow the last frame
    run_cycles(2 * frames_.back().timing.line_cycles + 64);
    if (!errors_.empty()) return;

    uint32_t frames = 0, refusal = 0;
    for (const FramePlan& frame : frames_) {
      if (frame.refusal == 0) ++frames;
      else refusal = frame.refusal;
    }
    const uint32_t status = (frames ? kFrameDone : 0) | (any_refused_ ? kCfgRefused : 0);
    // A link with random stalls may fall behind any start rule, so UNDERRUN is left out there.
    const uint32_t status_mask = test_.backpressure ? 0x3f : 0x7f;
    auto closing = [&](auto& apb, uint32_t block_status, uint32_t count) {
      apb.expect(kStatus, block_status, status_mask, "STATUS: frame done, refusals, reset effects and no error");
      apb.expect(kFrameCount, count, ~0u, "FRAME_COUNT");
      apb.expect(kCfgRefusal, refusal, 0x7f, "CFG_REFUSAL");
      apb.expect(kSliceErr, 0, ~0u, "SLICE_ERR");
      apb.expect(kCrcErr, 0, ~0u, "CRC_ERR");
      apb.expect(kIrqPending, 0, status_mask, "IRQ_PENDING with no enable");
      apb.write(kIrqEnable, block_status, "IRQ_ENABLE");
      apb.expect(kIrqPending, block_status, status_mask, "IRQ_PENDING");
    };
    closing(enc_apb_, status, frames - enc_lost_frames_);
    if (test_.expect_underrun) {
      dec_apb_.write(kIrqEnable, 0, "IRQ_ENABLE cleared for the closing reads");
      dec_extra_status_ |= kUnderrun;
    }
    closing(dec_apb_, status | dec_extra_status_, frames - dec_lost_frames_);
    if constexpr (kTwoClocks) {
      enc_apb_.expect(kStatus, enc_link_reset_, kLinkReset, "LINK_RESET");
      dec_apb_.expect(kStatus, dec_link_reset_, kLinkReset, "LINK_RESET");
      both([](auto& apb) {
        apb.write(kStatus, kLinkReset, "clear LINK_RESET");
        apb.expect(kStatus, 0, kLinkReset, "LINK_RESET after clear");
      });
    }
    run_until_idle();
    if (!enc_.irq || !dec_.irq) fail("irq low with STATUS bits pending and enabled");
    both([](auto& apb) {
      apb.write(kStatus, 0x7f, "clear STATUS");
      apb.expect(kStatus, 0, 0x7f, "STATUS after clear");
    });
    run_until_idle();
    run_cycles(4, false);
    if (enc_.irq || dec_.irq) fail("irq high after STATUS was cleared");
  }

  template <class Action>
  void both(Action action) {
    action(enc_apb_);
    action(dec_apb_);
  }

  template <class Apb>
  uint32_t apb_version(Apb& apb) const {
    return static_cast<const void*>(&apb) == static_cast<const void*>(&enc_apb_) ? Core::version(enc_)
                                                                                 : Core::version(dec_);
  }

  void run_until_idle() {
    Core::drain_apb(2000, [this] { step(); });
  }

  // REPORT
  bool finish() {
    print_measurements();
    const bool block_reset = test_.reset_case == ResetCase::kDecoderMidFrame ||
                             test_.reset_case == ResetCase::kEncoderMidFrame;
    if (block_reset && block_reset_cycle_ < 0 && !frames_.empty())
      fail("the block reset was never applied, frame 0 did not reach its middle on both sides at once");
    if (test_.domain_reset >= 0 && domain_edge_ < 0) fail("the domain reset was never applied");
    if (test_.domain_reset >= 0 && test_.domain_reset % 2 == 0 && domain_edge_ >= 0 && !domain_read_done_)
      fail("the ID read set up as the domain reset rose did not complete");
    if (test_.check_targets && errors_.empty()) check_targets();
    if (test_.check_sustained && errors_.empty()) check_sustained();
    if (test_.check_throughput && errors_.empty()) check_throughput();
    if (test_.check_latency && errors_.empty() &&
        (measurements_.latency_lines == 0 || measurements_.latency_max >= 2.0))
      fail("latency: " + std::to_string(measurements_.latency_max) + " line times of " +
           std::to_string(frames_[0].timing.line_cycles) + " cycles from encoder input to decoder output, "
           "target below 2");
    if (test_.check_link_drift) check_link_drift();
    if (test_.check_chunk_gaps && errors_.empty() && stalls_.encoder_valid != 0)
      fail("encoder m_axis_tvalid low in " + std::to_string(stalls_.encoder_valid) +
           " link_clk cycles inside chunks, with the link always ready");
    if (test_.check_input_ready && errors_.empty() && measurements_.input_beats != measurements_.input_valid_cycles)
      fail("input ready low in " + std::to_string(measurements_.input_valid_cycles - measurements_.input_beats) +
           " of " + std::to_string(measurements_.input_valid_cycles) + " cycles of active lines");
    // An encoder without link_clk sends at clk's pace, and only the link model's queue grows.
    if (test_.expect_input_stall && kEncoderLinkClock && errors_.empty() &&
        measurements_.input_beats == measurements_.input_valid_cycles)
      fail("link below the range: encoder input ready never fell inside an active line");
    if (test_.flush_bound > 0) check_flush();
    if (test_.check_gapless && errors_.empty() &&
        (measurements_.output_lines == 0 || measurements_.output_rate_min < build_.pixels_per_beat))
      fail("decoder output below " + std::to_string(build_.pixels_per_beat) + " pixels per clock within a line");
    if (test_.expect_underrun) check_underrun();
    if (test_.cover_bank_hold && errors_.empty() && measurements_.bank_wait_cycles == 0)
      fail("cover point missed: no frame start waited for its bank");
    if (test_.backpressure && test_.reset_case == ResetCase::kNone) {
      printf("cover stalls inside a chunk: encoder tready low %ld, link tvalid low %ld, decoder tready low %ld cycles\n",
             stalls_.encoder_ready, stalls_.link_valid, stalls_.decoder_ready);
      if (errors_.empty() && test_.encoder_ready_percent < 100 && stalls_.encoder_ready == 0)
        fail("cover point missed: no encoder output stall inside a chunk");
      if (errors_.empty() && test_.link_valid_percent < 100 && stalls_.link_valid == 0)
        fail("cover point missed: no link stall inside a chunk");
    }
    if (test_.cover_last_beat_stall) cover_last_beat_stall();
    if (test_.cover_coarse_fraction) cover_coarse_fraction();
    if (test_.backpressure) check_input_falls();
    if (test_.cut_under_hold) check_held_cut();
    if (test_.cover_top_clamp) cover_top_clamp();
    return errors_.empty();
  }

  // Every chunk of every frame is measured, and none may take longer than its own bound, the fixed
  // rows plus the first line's backlog where it applies and the extra cycles of its line-end run.
  void check_flush() {
    long chunks = 0;
    for (const FramePlan& frame : frames_) chunks += long(frame.expected.chunks.size());
    const double mean = flush_.chunks ? double(flush_.sum) / double(flush_.chunks) : 0.0;
    printf("measure flush_cycles max %ld mean %.1f (%ld chunks, largest at frame %d line %d slice %d, bound %d%s)\n",
           flush_.max, mean, flush_.chunks, flush_.max_frame, flush_.max_line, flush_.max_slice, flush_.max_bound,
           check_flush_bound_ ? "" : ", not checked against the stand-in encoder");
    printf("measure flush_margin least %ld at frame %d line %d slice %d (flush %ld, bound %d), fixed rows %d, "
           "run extra %d to %d of at most %d\n",
           flush_.least_margin, flush_.least_frame, flush_.least_line, flush_.least_slice, flush_.least_flush,
           flush_.least_bound, test_.flush_bound, flush_.run_extra_min, flush_.run_extra_max, test_.flush_run_worst);
    if (!errors_.empty()) return;
    if (flush_.chunks != chunks)
      fail("flush: " + std::to_string(flush_.chunks) + " of " + std::to_string(chunks) + " chunks measured");
    else if (flush_.run_extra_max > test_.flush_run_worst)
      fail("flush: the model's word requests add " + std::to_string(flush_.run_extra_max) +
           " cycles to a line-end run, above the worst case of " + std::to_string(test_.flush_run_worst));
    else if (check_flush_bound_ && flush_.over > 0)
      fail("flush: " + std::to_string(flush_.over) + " chunks over their bound, most at frame " +
           std::to_string(flush_.least_frame) + " line " + std::to_string(flush_.least_line) + " slice " +
           std::to_string(flush_.least_slice) + ", started " + std::to_string(flush_.least_flush) +
           " cycles after the last input beat of its slice line, bound " + std::to_string(flush_.least_bound));
  }

  // Ready may fall inside a chunk only behind a full receive buffer.
  void check_input_falls() {
    for (size_t f = 0; f < frames_.size(); ++f) {
      printf("measure input_ready_falls %ld in chunks of frame %zu with a receive buffer possibly full (minimum %d), "
             "%ld with none, %ld cycles with a beat refused\n", input_falls_.falls[f], f, test_.min_input_falls,
             input_falls_.other_falls[f], input_falls_.stalled_cycles[f]);
      if (errors_.empty() && input_falls_.other_falls[f] > 0)
        fail("decoder s_axis_tready fell " + std::to_string(input_falls_.other_falls[f]) + " times inside chunks of "
             "frame " + std::to_string(f) + " while no receive buffer could be full");
      if (errors_.empty() && input_falls_.falls[f] < test_.min_input_falls)
        fail("cover point missed: decoder s_axis_tready fell " + std::to_string(input_falls_.falls[f]) +
             " times inside chunks of frame " + std::to_string(f) + ", minimum " +
             std::to_string(test_.min_input_falls));
    }
  }

  void check_held_cut() {
    printf("measure held_cut frame 0 ended at cycle %ld after %ld beats (full input at %ld at the least) %s, frame 1 "
           "start waited %ld cycles with the output held and moved at cycle %ld, frame 0 exact up to beat %ld\n",
           cut_.cycle, cut_.beats, cut_.full_beats, cut_.inside_chunk ? "inside a chunk" : "at a chunk boundary",
           cut_.start_held, cut_.start_taken, cut_sent_ - 1);
    if (!errors_.empty()) return;
    if (cut_.cycle < 0) fail("cover point missed: the decoder input never filled while its output was held");
    else if (!cut_.inside_chunk) fail("the link ended frame 0 at a chunk boundary, not inside a chunk");
    else if (cut_.beats < cut_.full_beats)
      fail("the link ended frame 0 after " + std::to_string(cut_.beats) + " beats, before any receive buffer "
           "could be full (" + std::to_string(cut_.full_beats) + " beats)");
    else if (cut_.start_held < kCutHoldCycles)
      fail("frame 1's start waited only " + std::to_string(cut_.start_held) + " cycles with the output held");
    else if (!cut_.start_behind_full)
      fail("frame 1's start moved when no receive buffer could be full, so the demux's input FIFO was not");
  }

  // The encoder output must hold a last beat in every frame whose CRC field crosses into the last
  // beat or fills it alone. The decoder input can refuse a last beat only in frames of chunks over
  // 64 beats, where four chunks exceed a receive buffer's 256 beats.
  void cover_last_beat_stall() {
    bool long_frame = false;
    for (size_t f = 0; f < frames_.size(); ++f) {
      const FramePlan& frame = frames_[f];
      if (frame.refusal != 0) continue;
      bool field_end = false, long_chunks = false;
      for (const hsr::Chunk& chunk : frame.expected.chunks) {
        const uint32_t tail = chunk.bits % 256;
        field_end |= frame.config.crc_en && tail >= 1 && tail <= uint32_t(hsr::kCrcBits);
        long_chunks |= hsr::chunk_beats(chunk.bits) * kBufferChunks > kBufferBeats;
      }
      long_frame |= long_chunks;
      printf("cover stalls on a chunk's last beat: frame %zu, encoder tready low %ld, decoder tready low %ld cycles%s%s\n",
             f, stalls_.encoder_last[f], stalls_.decoder_last[f], field_end ? ", field in the last beat" : "",
             long_chunks ? ", chunks over 64 beats" : "");
      if (!errors_.empty()) continue;
      if (field_end && stalls_.encoder_last[f] == 0)
        fail("cover point missed: no last beat held on the encoder output in frame " + std::to_string(f));
      if (long_chunks && stalls_.decoder_last[f] == 0)
        fail("cover point missed: no last beat held on the decoder input in frame " + std::to_string(f));
    }
    if (errors_.empty() && !long_frame)
      fail("cover point missed: no frame has chunks over 64 beats, so the decoder input never holds a last beat");
  }

  // Samples that the decoder must clamp at the top of their range, in its loop and, for RGB, in the
  // inverse transform. The model's encoder reconstructs exactly as the decoder does.
  void cover_top_clamp() {
    const char* const names[4] = {"DPCM", "BP", "ICH", "coarse"};
    long clamps[4][3] = {}, loop = 0, inverse = 0;
    bool rgb = false;
    for (const FramePlan& frame : frames_) {
      if (frame.refusal != 0) continue;
      for (int mode = 0; mode < 4; ++mode)
        for (int k = 0; k < 3; ++k) {
          clamps[mode][k] += frame.expected.top_clamps[mode][k];
          loop += frame.expected.top_clamps[mode][k];
        }
      inverse += frame.expected.inverse_top_clamps;
      rgb = rgb || !frame.config.ycbcr;
    }
    std::string counts;
    for (int mode : {hsr::kModeCoarse, hsr::kModeDpcm, hsr::kModeBp})
      counts += std::string(", ") + names[mode] + " " + std::to_string(clamps[mode][0]) + " " +
                std::to_string(clamps[mode][1]) + " " + std::to_string(clamps[mode][2]);
    printf("cover top clamps: reconstructed samples per component%s, %ld inverse transform samples\n", counts.c_str(),
           inverse);
    if (loop == 0) fail("cover point missed: no reconstructed sample clamped at the top");
    for (int mode : test_.top_clamp_modes)
      if (clamps[mode][0] + clamps[mode][1] + clamps[mode][2] == 0)
        fail(std::string("cover point missed: no ") + names[mode] + " reconstruction clamped at the top");
    if (rgb && inverse == 0) fail("cover point missed: no RGB sample clamped at the top by the inverse transform");
  }

  // Coarse groups per frame, and group 0 of every line free, which the width check with the CRC
  // field guarantees.
  void cover_coarse_fraction() {
    for (size_t f = 0; f < frames_.size(); ++f) {
      const FramePlan& frame = frames_[f];
      if (frame.refusal != 0) continue;
      long coarse = 0, first_coarse = 0;
      for (const hsr::GroupInfo& group : frame.expected.groups) {
        coarse += group.coarse;
        first_coarse += group.coarse && group.group == 0;
      }
      const long groups = long(frame.expected.groups.size());
      printf("measure coarse groups: frame %zu, W %d, %d-bit, CRC_EN %d: %ld of %ld (%.1f %%), group 0 coarse in %ld "
             "lines\n", f, frame.config.slice_width, frame.config.bit_depth, int(frame.config.crc_en), coarse, groups,
             groups ? 100.0 * double(coarse) / double(groups) : 0.0, first_coarse);
      if (first_coarse != 0 || coarse == groups)
        fail("cover point missed: frame " + std::to_string(f) + " has a line whose group 0 is coarse");
    }
  }

  // The link is slower than START_BITS allows: lines have gaps, and the irq rises with UNDERRUN
  // after the first gap. STATUS.UNDERRUN is checked by the closing reads, the pixels beat by beat.
  void check_underrun() {
    printf("measure underrun gap_cycles %ld, first gap at cycle %ld, irq at cycle %ld\n", underrun_.gap_cycles,
           underrun_.first_gap, underrun_.first_irq);
    if (underrun_.gap_cycles == 0) fail("underrun: no gap inside an output line");
    else if (underrun_.first_irq < 0) fail("underrun: irq never rose with IRQ_ENABLE.UNDERRUN set");
    else if (underrun_.first_irq <= underrun_.first_gap)
      fail("underrun: irq rose at cycle " + std::to_string(underrun_.first_irq) + ", before the first gap at " +
           std::to_string(underrun_.first_gap));
  }

  void check_sustained() {
    const Measurements& m = measurements_;
    const double period = m.output_periods ? double(m.output_period_sum) / double(m.output_periods) : 0;
    if (m.output_periods == 0 || period > double(frames_[0].timing.line_cycles) + 0.5)
      fail("throughput: decoder output lines start every " + std::to_string(period) + " cycles, source lines every " +
           std::to_string(frames_[0].timing.line_cycles));
  }

  // Product throughput: the source never waits inside a line, every decoder
  // line leaves at one beat per clock, and the link model carried every frame
  // at the exact rate (underflow, overflow and overrun fail on their own).
  void check_throughput() {
    const Measurements& m = measurements_;
    if (m.input_valid_cycles == 0 || m.input_beats != m.input_valid_cycles)
      fail("throughput: input ready low in " + std::to_string(m.input_valid_cycles - m.input_beats) + " of " +
           std::to_string(m.input_valid_cycles) + " cycles of active lines");
    long lines = 0;
    for (const FramePlan& frame : frames_) lines += frame.config.frame_height;
    if (m.output_lines != lines || m.output_rate_min < build_.pixels_per_beat)
      fail("throughput: decoder output gap within a line, least rate " + std::to_string(m.output_rate_min) +
           " pixels per clock over " + std::to_string(m.output_lines) + " of " + std::to_string(lines) + " lines");
    if (test_.backpressure || link_frame_ < int(frames_.size()))
      fail("throughput: the link model did not carry every frame at the exact rate");
  }

  // The chunks of a frame add up to exactly the bits that the link carries in
  // H line times at S x W x bpp_x16 / 16 bits per line, and the link model,
  // which carries the model's chunk lengths, ends exactly H line times after
  // its start.
  void check_link_drift() {
    for (size_t f = 0; f < frames_.size(); ++f) {
      const FramePlan& frame = frames_[f];
      if (frame.refusal != 0) continue;
      const hsr::Config& config = frame.config;
      const ChunkBudgetCheck::Totals sent = budgets_.totals(int(f));
      const long long line_x16 = (long long)config.slices * config.slice_width * config.bpp_x16;
      const long long drift_x16 = line_x16 * config.frame_height - 16 * sent.bits;
      const long long link_drift_x16 = line_x16 * config.frame_height - 16 * (long long)frame.link_bits;
      printf("measure link_drift_bits %.4f (frame %zu, %ld chunks, %lld bits)\n", double(drift_x16) / 16.0, f,
             sent.chunks, sent.bits);
      if (sent.chunks != long(config.slices) * config.frame_height)
        fail("link drift: frame " + std::to_string(f) + " has " + std::to_string(sent.chunks) + " chunks, expected " +
             std::to_string(long(config.slices) * config.frame_height));
      if (drift_x16 != 0 || link_drift_x16 != 0)
        fail("link drift: frame " + std::to_string(f) + " chunks add up to " + std::to_string(sent.bits) +
             " bits (model " + std::to_string(frame.link_bits) + "), the link carries " +
             std::to_string(double(line_x16 * config.frame_height) / 16.0));
      if (test_.backpressure) continue;
      const long cycles = link_finish_[f] - link_start_[f];
      const long long core_span = (long long)frame.timing.line_cycles * config.frame_height * ClockPlan::kCorePeriod;
      const long exact = long((core_span + link_model_period() - 1) / link_model_period());
      printf("measure link_drift_cycles %ld (frame %zu, link ran %ld cycles for %d line times of %ld)\n",
             cycles - exact, f, cycles, config.frame_height, frame.timing.line_cycles);
      if (link_finish_[f] < 0 || cycles != exact)
        fail("link drift: the link model ran " + std::to_string(cycles) + " cycles for frame " + std::to_string(f) +
             ", expected " + std::to_string(exact));
    }
  }

  void check_targets() {
    const Measurements& m = measurements_;
    if (m.input_beats != m.input_valid_cycles)
      fail("target missed: input ready low in " + std::to_string(m.input_valid_cycles - m.input_beats) +
           " cycles of active lines");
    if (m.output_lines == 0 || m.output_rate_min < build_.pixels_per_beat)
      fail("target missed: decoder output below " + std::to_string(build_.pixels_per_beat) +
           " pixels per clock within a line");
    if (m.latency_lines == 0 || m.latency_max >= 2.0)
      fail("target missed: latency of " + std::to_string(m.latency_max) + " line times");
  }

  void print_measurements() {
    printf("cycles %ld\n", cycle_);
    if (Core::free_clocks()) printf("link_clk cycles %ld\n", Core::link_cycle_);
    if (!test_.measure || frames_.empty()) return;
    if (measurements_.input_valid_cycles)
      printf("measure input_ready_duty %.4f (%ld beats in %ld cycles with tvalid, besides %ld cycles of frame-start "
             "hold)\n",
             double(measurements_.input_beats) / double(measurements_.input_valid_cycles), measurements_.input_beats,
             measurements_.input_valid_cycles, measurements_.frame_start_hold);
    if (measurements_.output_lines)
      printf("measure output_pixels_per_clock mean %.3f min %.3f of %d\n",
             measurements_.output_rate_sum / double(measurements_.output_lines), measurements_.output_rate_min,
             build_.pixels_per_beat);
    if (measurements_.output_periods)
      printf("measure output_line_period %.2f cycles (source line time %ld)\n",
             double(measurements_.output_period_sum) / double(measurements_.output_periods),
             frames_[0].timing.line_cycles);
    if (measurements_.latency_lines)
      printf("measure latency_lines max %.3f mean %.3f (line time %ld cycles, of which the link offset is %.3f)\n",
             measurements_.latency_max, measurements_.latency_sum / double(measurements_.latency_lines),
             frames_[0].timing.line_cycles, double(test_.link_offset) / double(frames_[0].timing.line_cycles));
    if (!test_.backpressure)
      printf("measure link_buffer_peak_bits %ld (bound %ld)\n", measurements_.link_buffer_peak, link_bound());
    if (link_margin_.frame >= 0)
      printf("measure link_margin least %ld cycles at frame %d line %d slice %d\n", link_margin_.least,
             link_margin_.frame, link_margin_.line, link_margin_.slice);
    if (underflow_.cycles)
      printf("measure link_underflow %ld cycles, most %ld bits short at cycle %ld in frame %d\n", underflow_.cycles,
             underflow_.most_bits, underflow_.most_cycle, underflow_.most_frame);
    if (quantization_checked_)
      printf("quantization checked %ld samples, %ld exempt at a clamped RGB rail\n", quantization_checked_,
             quantization_clamped_);
    if (test_.cover_bank_hold)
      printf("cover bank hold: %ld cycles with a frame start waiting for its bank\n", measurements_.bank_wait_cycles);
    if (write_cycle_ >= 0) printf("registers rewritten at cycle %ld, source line %d\n", write_cycle_, write_line_);
    for (size_t f = 0; f < frames_.size(); ++f) {
      const hsr::EncodeResult& expected = frames_[f].expected;
      printf("model frame %zu modes dpcm %ld bp %ld ich %ld coarse %ld, stuffing %ld bits, peak fullness %d, least padding %d\n",
             f, expected.mode_count[0], expected.mode_count[1], expected.mode_count[2], expected.mode_count[3],
             expected.stuff_bits, expected.max_fullness, expected.min_padding);
    }
    if (test_.quality && out_frame_ >= int(frames_.size())) print_quality();
  }

  void print_quality() {
    for (size_t f = 0; f < frames_.size(); ++f) {
      const FramePlan& frame = frames_[f];
      hsr::Frame source = frame.source;
      const Psnr own = psnr(source, frame.received, frame.config.bit_depth);
      try {
        const Psnr other = ffmpeg_psnr(source, frame.received, frame.config.bit_depth, workdir_);
        printf("quality %s frame %zu psnr_rgb own %.3f ffmpeg %.3f (R %.3f G %.3f B %.3f)\n", test_.name.c_str(), f,
               own.average, other.average, own.component[0], own.component[1], own.component[2]);
        if (std::isfinite(own.average) != std::isfinite(other.average) ||
            (std::isfinite(own.average) && std::abs(own.average - other.average) > 0.01))
          fail("own and ffmpeg PSNR disagree");
      } catch (const std::exception& caught) {
        fail(std::string("ffmpeg PSNR: ") + caught.what());
      }
    }
  }

  std::string workdir_;
  std::vector<FramePlan> frames_;

  int enc_configured_ = 0, dec_configured_ = 0;

  bool early_beats_ = false;  // frame 0's first beats offered across the release of rst_n
  int dec_start_beat_frame_ = -1;  // frame whose start beat was the last link beat taken
  long release_cycle_ = 0;
  long link_now_ = 0;  // cycles of the link model's clock
  int released_reads_ = 0;
  long block_reset_cycle_ = -1;
  long domain_edge_ = -1;        // edges of the reset domain's clock since its reset fell
  long domain_link_cycle_ = 0;   // link_clk cycle at which it fell
  bool domain_read_done_ = false;
  bool enc_finishing_ = false;   // encoder rst_n alone: frame 0 ends with the chunk being sent
  uint32_t enc_link_reset_ = 0, dec_link_reset_ = 0;  // LINK_RESET expected in STATUS
  int cut_frame_ = -1;  // decoder output frame that may stop early
  bool cut_fill_ = false;  // the current line of the cut frame is being filled
  long cut_sent_ = 0;      // beats of the cut frame that left the raster output before the cut
  uint32_t enc_lost_frames_ = 0, dec_lost_frames_ = 0, dec_extra_status_ = 0;  // highest frame whose configuration each block has
  bool any_refused_ = false;
  std::vector<long> decoder_beats_;  // chunk beats the decoder has taken, per frame
  long write_cycle_ = -1;
  int write_line_ = -1;

  int source_frame_ = 0, source_line_ = 0;
  long source_beat_ = 0, source_line_start_ = 0, line_slot_ = 0;
  long source_next_beat_ = 0;  // first cycle of the next beat at the engine rate
  int enc_frame_started_ = 0, dec_frame_started_ = 0;
  std::map<long, long> line_input_cycle_;

  int enc_frame_ = 0, enc_beat_ = 0;
  bool enc_ready_ = true, dec_ready_ = true;

  std::deque<LinkBeat> link_queue_;
  bool link_presenting_ = false;
  int link_frame_ = 0;
  std::vector<long> link_start_;  // -1 until the frame's first chunk is complete
  std::vector<long> link_finish_;  // cycle of the frame's last link bit
  ChunkBudgetCheck budgets_;
  std::vector<uint64_t> produced_, accepted_;
  bool check_link_bound_ = true;
  bool check_flush_bound_ = true;
  FlushWatch flush_;
  bool trace_ = false;
  bool underflow_reported_ = false, overflow_reported_ = false, overrun_reported_ = false;
  struct LinkUnderflow {
    long cycles = 0, most_bits = 0, most_cycle = -1;
    int most_frame = -1;
  } underflow_;
  struct LinkMargin {
    long least = std::numeric_limits<long>::max();
    int frame = -1, line = -1, slice = -1;
  } link_margin_;

  int out_frame_ = 0, out_line_ = 0, out_beat_ = 0;
  long out_line_first_ = 0;
  long pixel_errors_ = 0;
  long quantization_clamped_ = 0, quantization_checked_ = 0;
  Measurements measurements_;
  MidChunkStalls stalls_;
  InputFalls input_falls_;
  HeldCut cut_;
  bool link_refused_ = false;
  ChunkBeat refused_beat_;
  bool output_holding_ = false;
  long output_phase_left_ = 0;
  UnderrunWatch underrun_;
  bool enc_in_chunk_ = false, link_in_chunk_ = false;
};

}  // namespace tb
