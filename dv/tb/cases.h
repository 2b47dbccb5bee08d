#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "hsr_model.h"
#include "images.h"

namespace tb {

// kEngineRate offers one beat every PIXELS_PER_BEAT cycles, so the slice that takes the beat gets its
// pixels at the engine's rate and no slice line waits in its input FIFO
enum class LineTiming { kZeroBlanking, kProduct, kEngineRate };

// link_clk of a top that has it. kDrawn draws the ratio and phase from the test's seed, from the
// slowest allowed up to clk, and lets the phase drift. The others fix the ratio: the slowest
// allowed, the product's 270 MHz against 480 MHz (or the slowest allowed if higher), clk itself,
// or below the allowed range.
enum class LinkRate { kDrawn, kSlowest, kProduct, kEqual, kBelowRange };

// kFirstCycle offers traffic across the release of rst_n, the others reset one block half way through frame 0
enum class ResetCase { kNone, kFirstCycle, kDecoderMidFrame, kEncoderMidFrame };

// A random test draws its frames from its seed when it is chosen, so that --seed moves the
// configurations as well as the images and stalls.
struct RandomDraw {
  bool on = false;
  int frames = 1;              // at most, each with its own configuration
  int max_height = 4;          // lines of a frame at most
  bool every_mode = false;     // BP and ICH on, else each is drawn
  bool refused_frame = false;  // three frames, the middle one breaking one limit
};

struct TestCase {
  std::string name;
  std::string purpose;
  bool known_failure = false;  // listed in the README and not counted while it fails

  std::vector<hsr::Config> configs;  // one per frame
  std::vector<ImageSpec> images;     // one per frame
  bool upper_junk = false;           // random bits above the sample depth

  LineTiming timing = LineTiming::kZeroBlanking;
  long line_cycles = 0;       // line time of the source and the link in place of the timing's, when set
  bool slots_from_frame_start = false;  // line y of a frame starts y line times after its first beat moved
  bool backpressure = false;  // random stalls, link bypassed
  int link_offset = 256;      // cycles after the first chunk of a frame is complete
  bool link_from_first_beat = false;  // link_offset counts from the edge at which the frame's first chunk beat moves
  int link_buffer_bits = 0;   // encoder output ready only while its beat fits this link buffer, always ready at 0
  uint32_t seed = 1;

  bool expect_refusal = false;  // frames the build refuses are dropped by both blocks
  int hold_frame = -1;          // starts with UPDATE_HOLD set and the next frame's writes half done

  // stalls, with backpressure set
  int encoder_ready_percent = 55;
  int decoder_ready_percent = 60;
  int link_valid_percent = 65;
  long encoder_stall = 0;  // cycles of tready low on the encoder output, then as many of random stalls

  // decoder output holds, with backpressure set
  long output_hold = 0;             // cycles of m_axis_tready low at a time
  long output_run = 0;              // cycles between holds, at decoder_ready_percent
  bool output_hold_random = false;  // each hold and run drawn from 1 to its figure
  int min_input_falls = 0;          // per frame, s_axis_tready falls inside a chunk at least
  bool cut_under_hold = false;      // frame 0 ends inside a chunk while the decoder input is full

  ResetCase reset_case = ResetCase::kNone;

  // two clocks
  LinkRate link_rate = LinkRate::kDrawn;
  int domain_reset = -1;         // 0 to 3: encoder rst_n, encoder link_rst_n, decoder rst_n, decoder link_rst_n alone
  bool check_input_ready = false;   // encoder input ready on every cycle of active lines
  bool expect_input_stall = false;  // encoder input ready low inside an active line at least once
  bool link_greedy = false;         // the link offers every chunk beat it holds, one a link cycle, at no set rate
  bool check_chunk_gaps = false;    // encoder tvalid never low inside a chunk

  bool exact_start_extra = false;  // START_EXTRA exactly as the decoder start rule gives
  bool link_start_bits = false;    // START_BITS from the link's rate
  int start_bits = 0;              // START_BITS as written, when link_start_bits is clear
  bool expect_underrun = false;    // the link falls behind START_BITS: gaps, UNDERRUN and its irq

  bool measure = true;           // print the throughput and latency figures
  bool check_targets = false;    // full input ready, full output rate, latency below two lines
  bool check_latency = false;    // latency below two line times of the source
  bool check_sustained = false;  // decoder output lines no further apart than source lines
  bool quality = false;          // print RGB PSNR, own and ffmpeg
  bool cover_full_region = false;  // the model must reach fullness region 15
  bool check_gapless = false;      // full decoder output rate within every line
  bool check_throughput = false;   // input ready on every active cycle, gapless output, link at the exact rate
  bool check_link_drift = false;   // the chunks of a frame add up to its bits at the exact link rate
  int flush_bound = 0;             // cycles from a slice line's last input beat to its chunk's first beat, at most
  int flush_run_worst = 0;         // the line-end run's extra cycles, at most, added per chunk to flush_bound

  // cover points on the model's groups
  int max_free_qp = -1;               // every free group at or below this QP
  int min_free_qp = -1;               // every free group at or above this QP
  bool cover_stuffing = false;        // stuffing in every frame
  bool cover_ich_line_start = false;  // ICH in the first two groups of a line that is not a row's first
  bool cover_left_edge_bp = false;    // BP in group 0, counted on first and later lines of a row
  bool cover_far_bp = false;          // BP offsets 7, 8 and 9 each chosen from group 3 on
  bool cover_bank_hold = false;       // a frame start waited for its bank
  bool cover_register_fields = false;  // every rate, QP, flatness and ICH field written must change the chunks
  bool read_back_writes = false;       // the staging copy is read back after each frame's writes
  bool cover_last_beat_stall = false;  // a chunk's last beat held on the encoder output and the decoder input
  bool cover_coarse_fraction = false;  // print the share of coarse groups, fail if a group 0 is coarse
  bool cover_top_clamp = false;        // the model's reconstruction, and the RGB inverse, clamped at the top
  std::vector<int> top_clamp_modes;    // with cover_top_clamp, each of these modes clamped at the top

  RandomDraw draw;

  std::string stream;  // scenario of the stream bench (stream_errors.cpp), empty for this bench
};

// Every random configuration is drawn here, within the limits of the interface and rate-control
// notes, and the build's refusal check turns away the rest.
hsr::Config draw_config(const hsr::Build& build, std::mt19937& random, int max_height, bool every_mode);

// The configuration with one limit broken, for a frame that both blocks must refuse.
hsr::Config draw_refused(const hsr::Build& build, std::mt19937& random, const hsr::Config& config);

// Sets the frames of a test with draw.on from its seed.
void draw_test(TestCase& test, const hsr::Build& build);

// The rate-control and flatness registers of a configuration, for the test's log.
std::string describe_tables(const hsr::Config& config);

// Suites: test, long, quality. The list depends on the build's limits, and the link clock tests
// are listed only for tops with link_clk.
std::vector<TestCase> suite(const std::string& name, const hsr::Build& build, bool link_clock = false);

// Throughput points of the product geometry and the long fraction row.
std::vector<TestCase> rate_cases(const std::string& suite, const hsr::Build& build);

}  // namespace tb
