#include "cases.h"

#include "backpressure_cases.h"
#include "case_helpers.h"
#include "crc_cases.h"
#include "flush_cases.h"
#include "hole_cases.h"
#include "link_cases.h"
#include "stream_errors.h"

#include <algorithm>
#include <iterator>
#include <random>
#include <stdexcept>

namespace tb {

namespace {

class SuiteBuilder {
 public:
  explicit SuiteBuilder(const hsr::Build& build) : build_(build) {}

  TestCase& add(const std::string& name, const std::string& purpose, const hsr::Config& config,
                const std::string& image, uint32_t seed = 1) {
    cases_.push_back(make_case(name, purpose, config, image, seed));
    return cases_.back();
  }

  // Narrows a slice count or width to what the build takes.
  int slices(int wanted) const { return std::min(wanted, build_.num_slices); }
  int width(int wanted) const {
    const int beat = build_.pixels_per_beat;
    return std::min(wanted, build_.max_slice_width) / beat * beat;
  }

  TestCase& add_random(const std::string& name, const std::string& purpose, const RandomDraw& draw, uint32_t seed) {
    TestCase& test = add(name, purpose, hsr::Config(), "text", seed);
    test.draw = draw;
    draw_test(test, build_);
    return test;
  }

  std::vector<TestCase> take() {
    for (const TestCase& test : cases_)
      for (const hsr::Config& config : test.configs)
        if (config.refusal(build_) != 0 && !test.expect_refusal)
          throw std::logic_error("test " + test.name + " has a configuration the build refuses");
    return cases_;
  }

 private:
  hsr::Build build_;
  std::vector<TestCase> cases_;
};

// TEST SUITE
void add_test_suite(SuiteBuilder& suite, const hsr::Build& build) {
  const int all = build.num_slices;
  const bool small = build.max_slice_width >= 1280;

  suite.add("basic_rgb8", "8-bit RGB at 8 bpp, every slice, narrow slices",
            make_config(8, false, 128, all, suite.width(288), 4, 4), "text");

  suite.add("first_line_group",
            "one-line slice rows, so every line is a first line; W = 296 is not a multiple of 3 "
            "or 16",
            make_config(8, false, 160, all, suite.width(296), 1, 4), "ui", 2);

  suite.add("width_392", "two slices of 392 pixels, 10-bit RGB",
            make_config(10, false, 192, suite.slices(2), suite.width(392), 2, 4), "gradient", 3);

  suite.add("width_max", "one slice of the largest width",
            make_config(8, false, 144, 1, build.max_slice_width, 2, 2), "text", 4);

  // Region 15 is out of reach at W = 960 with the default thresholds (the
  // fullness peaks near 7140), so the large build also runs a lowered RC_TH[14].
  TestCase& noise = suite.add("noise_8bpp", "white noise at 8 bpp on the widest slices",
                              make_config(8, false, 128, all, build.max_slice_width, 3, 3), "noise", 5);
  noise.cover_full_region = build.max_slice_width >= 1280;
  hsr::Config low_threshold = make_config(8, false, 128, all, build.max_slice_width, 3, 3);
  low_threshold.rc_th[14] = 6912;
  suite.add("noise_low_th", "white noise at 8 bpp pins the fullness in region 15",
            low_threshold, "noise", 5)
      .cover_full_region = true;

  suite.add("rate_129_narrow",
            "129/16 bpp over 240 lines of one 296-pixel slice row, where W x bpp_x16 leaves a "
            "fraction that carries from line to line",
            make_config(8, false, 129, 1, 296, 240, 240), "text", 6)
      .timing = LineTiming::kProduct;

  TestCase& zero_blanking = suite.add("zero_blanking",
                                      "every slice at 288 pixels for 48 lines with no blanking",
                                      make_config(8, false, 160, all, 288, 48, 48), "ui", 28);
  zero_blanking.check_sustained = true;

  // The link starts with the first complete chunk, as the latency target counts it.
  TestCase& zero_latency = suite.add("zero_blanking_latency",
                                     "every slice at 288 pixels for 48 lines with no blanking, latency below two "
                                     "line times",
                                     make_config(8, false, 160, all, 288, 48, 48), "ui", 28);
  zero_latency.link_offset = 0;
  zero_latency.link_start_bits = true;
  zero_latency.check_sustained = true;
  zero_latency.check_latency = true;
  zero_latency.known_failure = Check::kLatency;
  zero_latency.purpose += small ? ". Known failure on latency: 2.524 line times of 288 cycles on the small build"
                                : ". Known failure on latency: 2.583 line times of 288 cycles on the large build, "
                                  "where 1.875 line times (540 cycles) plus the encoder's line-end flush of about "
                                  "136 cycles already exceed two (576)";

  suite.add("rate_fraction_3",
            "a rate whose W x bpp_x16 is not a multiple of 16 on several slices",
            make_config(8, false, 131, all, suite.width(296), 5, 5), "ui", 7);

  TestCase& stall = suite.add("backpressure", "random stalls on both outputs, link bypassed",
                              make_config(8, false, 200, all, suite.width(296), 4, 4), "text", 8);
  stall.backpressure = true;

  TestCase& stall_12 = suite.add("backpressure_12b", "random stalls with 12-bit YCbCr",
                                 make_config(12, true, 250, suite.slices(3), suite.width(296), 2, 4),
                                 "ui", 9);
  stall_12.backpressure = true;

  TestCase& write = suite.add("mid_frame_write",
                              "registers written in the middle of frame 0 act from frame 1",
                              make_config(8, false, 128, all, 288, 2, 4), "text", 10);
  hsr::Config second = make_config(10, false, 200, std::max(1, all - 1), suite.width(320), 3, 6);
  second.qp_base += 1;
  second.flat_th = 3;
  write.configs.push_back(second);
  write.images.push_back({"ui", 11});

  TestCase& frames = suite.add("three_frames", "three frames back to back with one configuration",
                               make_config(8, false, 150, all, 288, 2, 2), "text", 12);
  frames.configs.assign(3, frames.configs[0]);
  frames.images = {{"text", 12}, {"ui", 13}, {"gradient", 14}};

  TestCase& junk = suite.add("upper_bits", "random bits above the sample depth are ignored",
                             make_config(10, false, 176, suite.slices(2), 288, 2, 2), "ui", 15);
  junk.upper_junk = true;

  // formats
  suite.add("rgb10_160", "10-bit RGB at 10 bpp",
            make_config(10, false, 160, suite.slices(3), suite.width(320), 2, 2), "text", 16);
  suite.add("rgb12_240", "12-bit RGB at 15 bpp",
            make_config(12, false, 240, suite.slices(2), suite.width(320), 2, 2), "gradient", 17);
  suite.add("ycbcr8_150", "8-bit YCbCr at a fractional rate",
            make_config(8, true, 150, suite.slices(4), 288, 2, 2), "ui", 18);
  suite.add("ycbcr10_200", "10-bit YCbCr at 12.5 bpp",
            make_config(10, true, 200, suite.slices(2), suite.width(304), 1, 3), "text", 19);
  suite.add("ycbcr12_288", "12-bit YCbCr at the top rate",
            make_config(12, true, 288, suite.slices(2), 288, 2, 2), "noise", 20);

  // content
  hsr::Config pq10 = make_config(10, false, 160, suite.slices(2), suite.width(320), 2, 4);
  pq10.pq_en = true;
  suite.add("pq_text_10b", "PQ HDR text with the PQ flatness table", pq10, "pq_text", 21);
  hsr::Config pq12 = make_config(12, false, 192, suite.slices(2), suite.width(320), 2, 4);
  pq12.pq_en = true;
  suite.add("pq_text_12b", "PQ HDR text at 12 bits", pq12, "pq_text", 22);
  suite.add("ich_thrash_dpcm", "40 alternating colours with the history off",
            make_config(8, false, 192, suite.slices(2), 288, 2, 4), "ich_thrash", 23);

  // rendered
  suite.add("testsrc2_8b", "ffmpeg testsrc2 at 8 bits",
            make_config(8, false, 128, suite.slices(2), suite.width(320), 4, 4), "testsrc2", 24);
  suite.add("smptehdbars_10b", "ffmpeg smptehdbars at 10 bits",
            make_config(10, false, 170, suite.slices(2), suite.width(320), 2, 4), "smptehdbars", 25);
  suite.add("mandelbrot_12b", "ffmpeg mandelbrot at 12 bits",
            make_config(12, false, 220, suite.slices(2), suite.width(320), 4, 4), "mandelbrot", 26);

  // product line timing
  // The link starts as soon as the first chunk is complete, as in the latency budget.
  TestCase& product = suite.add("product_line", "product geometry and line timing, targets checked",
                                make_config(8, false, 128, all, build.max_slice_width, 4, 4),
                                "text", 27);
  product.timing = LineTiming::kProduct;
  product.link_offset = 0;
  product.link_start_bits = true;
  product.check_targets = true;

  // random
  RandomDraw draw;
  draw.on = true;
  draw.frames = 2;
  for (int i = 0; i < 8; ++i) {
    char name[32];
    snprintf(name, sizeof name, "random_%02d", i);
    TestCase& test = suite.add_random(name, "random geometry, rate, format and tables", draw, 100 + i);
    test.upper_junk = true;
    test.backpressure = i % 3 == 2;
  }
  RandomDraw refused = draw;
  refused.refused_frame = true;
  suite.add_random("random_refused", "a random frame that breaks one limit between two random frames, dropped by "
                   "both blocks", refused, 110);

  // BP and ICH
  auto enable = [](hsr::Config config, bool bp, bool ich) {
    config.bp_en = bp;
    config.ich_en = ich;
    return config;
  };
  const hsr::Config base = make_config(8, false, 160, suite.slices(2), suite.width(320), 2, 4);
  suite.add("bp_text", "block prediction on text", enable(base, true, false), "text", 40);
  suite.add("ich_ui", "colour history on UI panels", enable(base, false, true), "ui", 41);
  suite.add("ich_thrash", "33+ alternating colours with the history on", enable(base, true, true),
            "ich_thrash", 42);
  suite.add("bp_ich_pq_text", "every mode on PQ HDR text", enable(pq10, true, true), "pq_text", 43);
  RandomDraw every_mode;
  every_mode.on = true;
  every_mode.every_mode = true;
  for (int i = 0; i < 2; ++i) {
    char name[32];
    snprintf(name, sizeof name, "bp_ich_random_%02d", i);
    TestCase& test = suite.add_random(name, "random configuration with every mode", every_mode, 50 + i);
    test.backpressure = i == 1;
  }
}

// DESIGN-REVIEW CASES
void add_review_cases(SuiteBuilder& suite, const hsr::Build& build) {
  const int all = build.num_slices;
  const bool small = build.max_slice_width >= 1280;

  // R1
  TestCase& flat = suite.add("flat_18bpp", "flat grey at 18 bpp, 8 and 12 bits, stuffing in every group",
                             make_config(8, false, 288, all, suite.width(320), 2, 2), "flat", 60);
  flat.configs.push_back(make_config(12, false, 288, all, suite.width(320), 2, 2));
  flat.images.push_back({"flat", 61});
  // The fullness starts at its lowest legal value, so stuffing begins at group 0.
  for (hsr::Config& config : flat.configs) config.init_offset = hsr::flush_bound(config) + 18;
  flat.cover_stuffing = true;

  hsr::Config qp0 = make_config(12, false, 288, suite.slices(2), suite.width(480), 2, 2);
  qp0.qp_base = 0;
  qp0.act_delta = 0;
  qp0.flat_delta = 0;
  for (int& offset : qp0.rc_ofs) offset = 0;
  suite.add("noise_12bit_qp0", "12-bit noise with every free group at QP 0, longest chroma elements", qp0,
            "noise", 62)
      .max_free_qp = 0;

  // The offsets push every region past QP_MAX, so each free group takes the clamped top QP.
  hsr::Config top = make_config(8, false, 128, suite.slices(2), suite.width(480), 2, 2);
  top.qp_base = 12;
  for (int& offset : top.rc_ofs) offset = 8;
  suite.add("noise_8bit_qp_top", "8-bit noise with every free group at the top QP (15)", top, "noise", 85)
      .min_free_qp = 15;

  // R4, small build
  if (small) {
    TestCase& link = suite.add("link_small_18bpp", "18 bpp, costly left half of every slice, link at the exact rate",
                               make_config(8, false, 288, all, 1280, 4, 4), "front_loaded", 63);
    link.timing = LineTiming::kProduct;
    link.link_offset = 0;
    link.check_gapless = true;
  }

  // R7
  // The encoder output is held off for long enough that the source reaches
  // frame f + 2 while frame f still waits to leave.
  TestCase& short_frames = suite.add("short_frames_backpressure",
                                     "two-line frames, long encoder stalls, new configuration every frame",
                                     make_config(8, false, 128, all, 288, 2, 2), "text", 64);
  const hsr::Config rotation[3] = {make_config(8, false, 128, all, 288, 2, 2),
                                   make_config(10, false, 200, std::max(1, all - 1), suite.width(320), 1, 2),
                                   make_config(8, true, 160, all, suite.width(296), 2, 2)};
  short_frames.configs.clear();
  short_frames.images.clear();
  for (int f = 0; f < 7; ++f) {
    short_frames.configs.push_back(rotation[f % 3]);
    short_frames.images.push_back({generated_kinds()[f % generated_kinds().size()], uint32_t(64 + f)});
  }
  short_frames.backpressure = true;
  short_frames.encoder_stall = 2000;
  short_frames.encoder_ready_percent = 80;
  short_frames.cover_bank_hold = true;

  // R9
  // RGB 12 at 8 bpp needs more than 288 with the CRC field (crc_min_width_12b)
  TestCase& narrow = suite.add("min_width", "W = 288 coded and decoded at 8 bpp, 8 and 12 bits; the 12-bit frame "
                               "with CRC_EN = 0, which W = 288 needs",
                               make_config(8, false, 128, all, 288, 4, 4), "text", 65);
  narrow.configs.push_back(make_config(12, false, 128, all, 288, 2, 4));
  narrow.configs.back().crc_en = false;
  narrow.images.push_back({"ui", 66});

  TestCase& refused = suite.add("refused_width", "W = 280 refused at frame start after a good frame",
                                make_config(8, false, 128, all, 288, 2, 2), "text", 67);
  refused.configs.push_back(make_config(8, false, 128, all, 280, 2, 2));
  refused.images.push_back({"ui", 68});
  refused.expect_refusal = true;

  // R10
  hsr::Config edge = make_config(8, false, 160, suite.slices(2), suite.width(320), 2, 4);
  edge.bp_en = true;
  TestCase& left = suite.add("bp_left_edge", "text touching the slice's left edge with BP on", edge, "edge_text", 69);
  left.cover_left_edge_bp = true;

  hsr::Config offsets = make_config(8, false, 160, suite.slices(2), suite.width(320), 4, 24);
  offsets.bp_en = true;
  hsr::Config far = make_config(8, false, 192, suite.slices(2), suite.width(320), 2, 4);
  far.bp_en = true;
  suite.add("bp_far_offsets", "runs of seven to nine colours that BP codes with offsets 7, 8 and 9 away from the "
            "left edge", far, "bp_far", 87)
      .cover_far_bp = true;

  suite.add("bp_edge_offsets", "line starts that BP codes best with each offset reaching past the left edge",
            offsets, "bp_edge", 86)
      .cover_left_edge_bp = true;

  // R13
  // The decoder output stalls while the encoder runs without blanking, so the
  // two sides reach a line end at different times.
  // At 12 bpp and W = 480 the line-end groups are free, and ICH_SHIFT 0 lets a
  // history entry match within a full step of its source colour.
  hsr::Config colours = make_config(8, false, 192, suite.slices(2), suite.width(480), 6, 6);
  colours.ich_en = true;
  colours.ich_shift = 0;
  TestCase& ich = suite.add("ich_line_start", "new colours at a line end reused by ICH at the next line start",
                            colours, "line_colours", 70);
  ich.backpressure = true;
  ich.encoder_ready_percent = 100;
  ich.link_valid_percent = 100;
  ich.cover_ich_line_start = true;

  // R14, small build
  if (small) {
    hsr::Config tight = make_config(8, false, 288, all, 1280, 4, 4);
    tight.init_offset = hsr::flush_bound(tight) + 18 + 64;
    tight.model_size = tight.init_offset + hsr::worst_group(tight) + 64;
    for (int& threshold : tight.rc_th) threshold = threshold * tight.model_size / 8192;
    TestCase& noise = suite.add("noise_18bpp_small", "18 bpp noise with M - I just above X", tight, "noise", 71);
    noise.timing = LineTiming::kProduct;
  }

  // R15
  TestCase& after = suite.add("refused_then_three", "a refused frame, then three good frames",
                              make_config(8, false, 128, all, 280, 2, 2), "text", 72);
  after.configs.assign(3, make_config(8, false, 160, all, suite.width(320), 2, 2));
  after.configs.insert(after.configs.begin(), make_config(8, false, 128, all, 280, 2, 2));
  after.images = {{"text", 72}, {"ui", 73}, {"gradient", 74}, {"text", 75}};
  after.expect_refusal = true;

  // R16
  // Frame 1 starts with half of frame 2's writes done and must run with frame 0's settings.
  const hsr::Config before = make_config(8, false, 160, all, 288, 2, 2);
  hsr::Config update = make_config(10, false, 200, std::max(1, all - 1), suite.width(320), 2, 2);
  update.qp_base += 1;
  update.rc_th[14] = 7000;
  update.rc_ofs[15] = 7;
  TestCase& hold = suite.add("update_hold", "a frame start in the middle of an update under UPDATE_HOLD", before,
                             "text", 76);
  hold.configs = {before, before, update};
  hold.images = {{"text", 76}, {"ui", 77}, {"gradient", 78}};
  hold.hold_frame = 1;

  // REGISTER TABLES
  // Every rate, QP, flatness and ICH field differs from its default in at
  // least one frame whose chunks depend on it. Frame 0 has the flatness
  // threshold, frame 1 the PQ table, whose small entries split the YCbCr
  // gradient's groups at every luma level.
  hsr::Config tables = make_config(12, false, 160, suite.slices(2), suite.width(480), 4, 4);
  tables.bp_en = true;
  tables.ich_en = true;
  tables.qp_base += 3;
  tables.flat_delta = 3;
  tables.act_delta = 2;
  tables.act_th += 5;
  tables.ich_shift = 0;
  tables.flat_th /= 4;
  tables.ramp_step = 40;
  for (int k = 0; k < 15; ++k) tables.rc_th[k] = 4000 + 2000 * k / 14;
  for (int j = 0; j < 16; ++j) tables.rc_ofs[j] = j < 8 ? j - 9 : j - 6;
  for (int j = 0; j < 8; ++j) tables.pq_thr[j] = 3 * (j + 1);
  hsr::Config pq_tables = make_config(10, true, 160, suite.slices(2), suite.width(480), 4, 4);
  pq_tables.bp_en = true;
  pq_tables.ich_en = true;
  pq_tables.pq_en = true;
  pq_tables.qp_base += 2;
  pq_tables.flat_delta = 4;
  pq_tables.act_delta = 3;
  pq_tables.act_th += 3;
  pq_tables.ich_shift = 3;
  pq_tables.flat_th *= 3;
  pq_tables.ramp_step = 24;
  for (int k = 0; k < 15; ++k) pq_tables.rc_th[k] = 4200 + 1800 * k / 14;
  for (int j = 0; j < 16; ++j) pq_tables.rc_ofs[j] = j < 8 ? j - 10 : j - 5;
  for (int j = 0; j < 8; ++j) pq_tables.pq_thr[j] = j % 3;
  TestCase& table_test = suite.add("register_tables",
                                   "every rate-control, QP, flatness, PQ and ICH field written away from its default, "
                                   "read back from the staging copy and used by the frame's bank",
                                   tables, "pq_text", 85);
  table_test.configs.push_back(pq_tables);
  table_test.images.push_back({"gradient", 86});
  table_test.cover_register_fields = true;
  table_test.read_back_writes = true;

  // RESETS
  // The first test runs on the reset values, so the frame-start beats offered
  // before the registers are written need no configuration of their own.
  hsr::Config reset_values = make_config(8, false, 128, 1, 288, 8, 8);
  reset_values.bp_en = true;
  reset_values.ich_en = true;
  suite.add("reset_first_cycle",
            "APB reads and frame-start beats offered to both blocks across the release of rst_n: every port closed "
            "up to the third rising edge, then the reads complete and the frame is bit-exact",
            reset_values, "text", 80)
      .reset_case = ResetCase::kFirstCycle;

  TestCase& decoder_reset = suite.add("reset_decoder_mid_traffic",
                                      "decoder reset alone half way through frame 0, which it drops with "
                                      "EXTRA_CHUNKS; frame 1 bit-exact",
                                      reset_values, "text", 81);
  decoder_reset.configs.push_back(reset_values);
  decoder_reset.images.push_back({"ui", 82});
  decoder_reset.reset_case = ResetCase::kDecoderMidFrame;

  TestCase& encoder_reset = suite.add("reset_encoder_mid_traffic",
                                      "encoder reset alone half way through frame 0, so the decoder gets a short "
                                      "frame and sets SHORT_FRAME; frame 1 bit-exact",
                                      reset_values, "text", 83);
  encoder_reset.configs.push_back(reset_values);
  encoder_reset.images.push_back({"ui", 84});
  encoder_reset.reset_case = ResetCase::kEncoderMidFrame;

  // R17
  TestCase& single = suite.add("one_slice_line_timing", "one slice at product timing with START_EXTRA set",
                               make_config(8, false, 128, 1, build.max_slice_width, 4, 4), "text", 79);
  single.timing = LineTiming::kProduct;
  single.link_offset = 0;
  single.exact_start_extra = true;
  single.check_gapless = true;

  // START_BITS from the link rate covers a link slower than the engine as well.
  TestCase& single_bits = suite.add("one_slice_start_bits",
                                    "one slice at product timing with START_BITS from the link rate",
                                    make_config(8, false, 128, 1, build.max_slice_width, 4, 4), "text", 79);
  single_bits.timing = LineTiming::kProduct;
  single_bits.link_offset = 0;
  single_bits.link_start_bits = true;
  single_bits.check_gapless = true;

  // Two beats of head start leave the front waiting on the link within each line.
  TestCase& underrun = suite.add("underrun_slow_link",
                                 "one slice at product timing with START_BITS of two beats, far below the "
                                 "link's need: gaps inside lines, UNDERRUN and its irq, pixels bit-exact",
                                 make_config(8, false, 128, 1, build.max_slice_width, 4, 4), "text", 85);
  underrun.timing = LineTiming::kProduct;
  underrun.link_offset = 0;
  underrun.start_bits = 512;
  underrun.expect_underrun = true;
}

// LONG SUITE
void add_long_suite(SuiteBuilder& suite, const hsr::Build& build) {
  const int all = build.num_slices;
  const int full_height = build.num_slices == 8 ? 3840 : 2560;

  TestCase& full = suite.add("full_frame", "a full product frame at product line timing",
                             make_config(8, false, 128, all, build.max_slice_width, full_height,
                                         full_height),
                             "text", 200);
  full.timing = LineTiming::kProduct;

  suite.add("zero_blanking_product", "product geometry for 64 lines with no blanking",
            make_config(8, false, 128, all, build.max_slice_width, 64, 64), "text", 203)
      .check_sustained = true;

  TestCase& stall = suite.add("backpressure_long", "stalls over 64 lines of every slice",
                              make_config(10, false, 200, all, suite.width(480), 16, 64), "ui", 202);
  stall.backpressure = true;

  RandomDraw tall;
  tall.on = true;
  tall.max_height = 64;
  for (int i = 0; i < 16; ++i) {
    char name[32];
    snprintf(name, sizeof name, "random_long_%02d", i);
    TestCase& test = suite.add_random(name, "random configuration over more lines", tall, 300 + i);
    test.upper_junk = true;
    test.backpressure = i % 4 == 3;
    if (i % 4 == 1) test.timing = LineTiming::kProduct;
  }

  hsr::Config modes = make_config(8, false, 160, all, build.max_slice_width, 8, 32);
  modes.bp_en = true;
  modes.ich_en = true;
  for (const std::string kind : {"text", "ui", "ich_thrash"})
    suite.add("modes_" + kind, "every mode on a wide frame", modes, kind, 400);
}

// QUALITY SUITE
void add_quality_suite(SuiteBuilder& suite, const hsr::Build& build) {
  struct Point {
    int depth, bpp;
  };
  const Point points[] = {{8, 128}, {8, 192}, {10, 160}, {12, 240}};
  std::vector<std::string> kinds = generated_kinds();
  kinds.insert(kinds.end(), {"testsrc2", "smptehdbars", "mandelbrot"});
  for (const std::string& kind : kinds)
    for (const Point& point : points) {
      hsr::Config config = make_config(point.depth, false, point.bpp, build.num_slices,
                                       build.max_slice_width, 16, 16);
      config.pq_en = kind == "pq_text";
      config.bp_en = true;
      config.ich_en = true;
      TestCase& test = suite.add("psnr_" + kind + "_" + std::to_string(point.depth) + "b_" +
                                     std::to_string(point.bpp),
                                 "RGB PSNR", config, kind, 500);
      test.timing = LineTiming::kProduct;
      test.quality = true;
    }

  // slice width at 8 bpp
  for (const std::string kind : {"text", "testsrc2", "mandelbrot"})
    for (const int width : {288, 320, 480, 960}) {
      if (width > build.max_slice_width) continue;
      hsr::Config config = make_config(8, false, 128, build.num_slices, width, 16, 16);
      config.bp_en = true;
      config.ich_en = true;
      TestCase& test = suite.add("psnr_" + kind + "_8b_128_w" + std::to_string(width),
                                 "RGB PSNR against slice width", config, kind, 500);
      test.timing = LineTiming::kProduct;
      test.quality = true;
    }
}

int pick(std::mt19937& random, int first, int last) { return first + int(random() % uint32_t(last - first + 1)); }

// Rate-control and flatness registers anywhere in their fields, with RC_TH ascending as software
// keeps it. The rate model is drawn near its bounds, and draw_config's refusal check turns away
// the few draws that fall outside them.
void draw_tables(hsr::Config& config, std::mt19937& random) {
  const int flush = hsr::flush_bound(config), worst = hsr::worst_group(config);
  config.init_offset = flush + pick(random, 0, 12000);
  config.model_size = std::min(32767, config.init_offset + worst + pick(random, 0, 16000));
  for (int& threshold : config.rc_th) threshold = pick(random, 0, config.model_size);
  std::sort(std::begin(config.rc_th), std::end(config.rc_th));
  for (int& offset : config.rc_ofs) offset = std::clamp(offset + pick(random, -8, 8), -32, 31);
  config.qp_base = pick(random, 0, hsr::qp_max(config));
  config.flat_delta = pick(random, 0, 15);
  config.act_delta = pick(random, 0, 15);
  config.act_th = pick(random, 0, 1023);
  config.ich_shift = pick(random, 0, 3);
  config.flat_th = pick(random, 0, std::min(4095, 8 * config.flat_th));
  config.ramp_step = pick(random, 0, 255);
  for (int& threshold : config.pq_thr) threshold = pick(random, 0, std::min(4095, 4 * threshold));
}

}  // namespace

hsr::Config draw_config(const hsr::Build& build, std::mt19937& random, int max_height, bool every_mode) {
  const int beat = build.pixels_per_beat;
  const int low = (hsr::kMinSliceWidth + beat - 1) / beat, high = build.max_slice_width / beat;
  const int depths[3] = {8, 10, 12};
  // CRC_EN comes from its own generator, seeded from a copy of the case's, so that every other
  // field keeps its draw. It is set before the refusal check, because without the field narrower
  // 10- and 12-bit widths and lower initial offsets are accepted.
  std::mt19937 peek = random;
  std::mt19937 crc_random(peek() ^ 0x43524330u);
  const bool crc_en = crc_random() % 4 != 0;
  for (;;) {
    // two draws in three take a slice from the narrowest quarter
    const int span = pick(random, 0, high - low) / (random() % 3 ? 4 : 1);
    const int depth = depths[random() % 3];
    const bool ycbcr = random() % 3 == 0;
    hsr::Config config = hsr::Config::defaults(depth, ycbcr, pick(random, 128, 288));
    config.slices = pick(random, 1, build.num_slices);
    config.slice_width = beat * (low + span);
    config.slice_height = pick(random, 1, std::min(4, max_height));
    config.frame_height = config.slice_height * pick(random, 1, max_height / config.slice_height);
    config.pq_en = random() % 4 == 0;
    config.bp_en = every_mode || random() % 2;
    config.ich_en = every_mode || random() % 2;
    if (random() % 2) draw_tables(config, random);
    config.crc_en = crc_en;
    if (config.refusal(build) == 0) return config;
  }
}

hsr::Config draw_refused(const hsr::Build& build, std::mt19937& random, const hsr::Config& config) {
  const int beat = build.pixels_per_beat;
  for (;;) {
    hsr::Config broken = config;
    switch (random() % 7) {
      case 0:
        if (build.num_slices >= 15) continue;
        broken.slices = pick(random, build.num_slices + 1, 15);
        break;
      case 1:
        broken.slice_width = random() % 2 ? beat * pick(random, 1, (hsr::kMinSliceWidth - 1) / beat)
                                          : beat * pick(random, build.max_slice_width / beat + 1, 2047 / beat);
        break;
      case 2:
        broken.slice_width = std::min(2047, broken.slice_width + pick(random, 1, 7));
        break;
      // A rate below 1 bpp still gives every chunk a beat, so the refused frame keeps its frame start.
      case 3:
        broken.bpp_x16 = random() % 2 ? pick(random, 16, 127) : pick(random, 289, 511);
        break;
      case 4:
        broken.slice_height = pick(random, 2, 4);
        broken.frame_height = broken.slice_height * pick(random, 1, 2) + pick(random, 1, broken.slice_height - 1);
        break;
      // BIT_DEPTH code 3: a depth of 9 keeps the refused frame's image within 12-bit samples.
      case 5:
        broken.bit_depth = 9;
        break;
      case 6:
        if (random() % 3 == 0) broken.init_offset = pick(random, 0, hsr::flush_bound(broken));
        else if (random() % 2) broken.model_size = broken.init_offset + pick(random, 0, hsr::worst_group(broken) - 1);
        else broken.model_size = pick(random, 32768, 65535);
        break;
    }
    if (broken.refusal(build) != 0) return broken;
  }
}

void draw_test(TestCase& test, const hsr::Build& build) {
  std::mt19937 random(test.seed);
  const std::vector<std::string>& kinds = generated_kinds();
  const int frames = test.draw.refused_frame ? 3 : pick(random, 1, test.draw.frames);
  test.configs.clear();
  test.images.clear();
  for (int f = 0; f < frames; ++f) {
    test.configs.push_back(draw_config(build, random, test.draw.max_height, test.draw.every_mode));
    test.images.push_back({kinds[random() % kinds.size()], test.seed + uint32_t(f)});
  }
  if (test.draw.refused_frame) {
    test.configs[1] = draw_refused(build, random, test.configs[1]);
    test.expect_refusal = true;
  }
}

std::string describe_tables(const hsr::Config& config) {
  std::string text = "M " + std::to_string(config.model_size) + " I " + std::to_string(config.init_offset) +
                     " QP_BASE " + std::to_string(config.qp_base) + " FLAT_DELTA " +
                     std::to_string(config.flat_delta) + " ACT_DELTA " + std::to_string(config.act_delta) +
                     " ACT_TH " + std::to_string(config.act_th) + " ICH_SHIFT " + std::to_string(config.ich_shift) +
                     " FLAT_TH " + std::to_string(config.flat_th) + " RAMP_STEP " + std::to_string(config.ramp_step);
  auto list = [&](const char* name, const int* values, int count) {
    text += std::string(" ") + name;
    for (int i = 0; i < count; ++i) text += (i ? "," : " ") + std::to_string(values[i]);
  };
  list("RC_TH", config.rc_th, 15);
  list("RC_OFS", config.rc_ofs, 16);
  list("PQ_THR", config.pq_thr, 8);
  return text;
}

std::vector<TestCase> suite(const std::string& name, const hsr::Build& build, bool link_clock) {
  SuiteBuilder builder(build);
  if (name == "test") {
    add_test_suite(builder, build);
    add_review_cases(builder, build);
  }
  else if (name == "long") add_long_suite(builder, build);
  else if (name == "quality") add_quality_suite(builder, build);
  else throw std::invalid_argument("unknown suite " + name);
  std::vector<TestCase> tests = builder.take();
  if (name == "test") add_stream_error_cases(tests, build);
  for (TestCase& test : rate_cases(name, build)) tests.push_back(test);
  if (name == "test") {
    for (TestCase& test : crc_cases(build)) tests.push_back(test);
    add_crc_off_copies(tests);
    for (TestCase& test : backpressure_cases(build)) tests.push_back(test);
    for (TestCase& test : hole_cases(build)) tests.push_back(test);
    for (TestCase& test : flush_cases(build)) tests.push_back(test);
    if (link_clock)
      for (TestCase& test : link_cases(build)) tests.push_back(test);
  }
  return tests;
}

}  // namespace tb
