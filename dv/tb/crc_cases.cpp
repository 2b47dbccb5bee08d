#include "crc_cases.h"

#include <algorithm>
#include <limits>
#include <map>
#include <random>
#include <set>
#include <stdexcept>
#include <string>

#include "case_helpers.h"
#include "hsr_model_errors.h"
#include "images.h"

namespace tb {

namespace {

// Smallest width the build accepts for this format and rate with CRC_EN = 1.
int minimum_width(hsr::Config config, const hsr::Build& build) {
  for (int width = hsr::kMinSliceWidth; width <= build.max_slice_width; width += build.pixels_per_beat) {
    config.slice_width = width;
    if (config.refusal(build) == 0) return width;
  }
  throw std::logic_error("no accepted width");
}

// A width and rate with a constant B(L) whose B(L) mod 256 is residue.
hsr::Config with_residue(hsr::Config config, const hsr::Build& build, int residue) {
  for (int bpp = 128; bpp <= 288; ++bpp)
    for (int width = hsr::kMinSliceWidth; width <= std::min(build.max_slice_width, 640);
         width += build.pixels_per_beat) {
      if (width * bpp % 16 != 0 || width * bpp / 16 % 256 != residue) continue;
      config.slice_width = width;
      config.bpp_x16 = bpp;
      if (config.refusal(build) == 0) return config;
    }
  throw std::logic_error("no width and rate give B(L) mod 256 = " + std::to_string(residue));
}

void set_field(hsr::Chunk& chunk, uint32_t value) {
  for (int j = 0; j < hsr::kCrcBits; ++j) {
    const uint32_t bit = chunk.bits - hsr::kCrcBits + uint32_t(j);
    if (chunk_bit(chunk, bit) != int(value >> (31 - j) & 1)) flip(chunk, bit);
  }
}

std::string place(const hsr::Chunk& chunk) {
  return "line " + std::to_string(chunk.line) + " slice " + std::to_string(chunk.slice);
}

// Pixels outside the damaged slice row from the damaged line on must equal the clean decode.
void require_contained(const hsr::Config& config, const hsr::Frame& clean, const hsr::Frame& damaged,
                       const hsr::Chunk& chunk) {
  const int width = config.slices * config.slice_width, row = chunk.line / config.slice_height;
  for (int y = 0; y < config.frame_height; ++y)
    for (int x = 0; x < width; ++x) {
      const bool inside = x / config.slice_width == chunk.slice && y / config.slice_height == row && y >= chunk.line;
      const size_t i = size_t(y) * width + x;
      if (!inside && clean.pix[i] != damaged.pix[i])
        throw std::runtime_error("the model's damage leaves the slice row of the chunk of " + place(chunk));
    }
}

// SCENARIOS
struct CrcScenario {
  const TestCase& test;
  const hsr::Build& build;
  StreamPlan plan;

  const hsr::Config& config() const { return test.configs[0]; }

  long gap() const { return frame_gap(config(), build); }

  void frame(const std::vector<hsr::Chunk>& chunks, const hsr::Config& bank) {
    append(plan.dec_script, hsr::stream_beats(chunks));
    plan.dec_banks.push_back(bank);
  }

  // A single flip anywhere in bits 0 .. B(L) - 1 of a random chunk, one per frame, or with
  // data_only anywhere in its mux words. The flip is not chosen by its outcome. With data_only
  // the test needs a flip that still parses, which only the CRC finds, so frames are added until
  // one parses. About a third do, and a seed without one in 24 frames is about one in 50,000.
  void random_flips(bool data_only) {
    const hsr::Config& c = config();
    constexpr int kFrames = 4, kMaxDataFrames = 24;
    std::mt19937 random(test.seed);
    plan.description = "one flip per frame:";
    int parsed = 0, frames = 0;
    for (int f = 0; f < kFrames || (data_only && parsed == 0 && f < kMaxDataFrames); ++f, ++frames) {
      std::vector<hsr::Chunk> chunks = chunks_of(test, c, f);
      const hsr::DecodeResult clean = hsr::decode(c, chunks);
      const size_t index = random() % chunks.size();
      uint32_t end = chunks[index].bits;
      if (data_only) {
        const hsr::DecodeResult traced = hsr::decode(c, chunks, true);
        for (const hsr::FieldBits& field : traced.fields)
          if (field.kind == hsr::kFieldPadding && field.line == chunks[index].line &&
              field.slice == chunks[index].slice && !field.bits.empty())
            end = field.bits.front();
      }
      const uint32_t bit = random() % end;
      flip(chunks[index], bit);
      const hsr::DecodeResult damaged = hsr::decode(c, chunks);
      const hsr::Chunk& chunk = chunks[index];
      if (damaged.crc_failures.size() != 1 || damaged.crc_failures[0].line != chunk.line ||
          damaged.crc_failures[0].slice != chunk.slice)
        throw std::runtime_error("the model does not flag bit " + std::to_string(bit) + " of the chunk of " +
                                 place(chunk) + " as a CRC failure");
      require_contained(c, clean.decoded, damaged.decoded, chunk);
      const std::string reason = damaged.faults.empty() ? "none" : damaged.faults[0].reason;
      parsed += reason == "CRC mismatch";
      plan.description += " frame " + std::to_string(f) + " bit " + std::to_string(bit) + " of " +
                          std::to_string(chunk.bits) + " in the chunk of " + place(chunk) + " (" + reason + ");";
      frame(chunks, c);
    }
    plan.description += " " + std::to_string(parsed) + " of " + std::to_string(frames) + " flips parse";
    if (data_only && parsed == 0)
      throw std::runtime_error("cover point missed: none of " + std::to_string(frames) +
                               " flips in the mux words leaves a stream that parses (" + plan.description + ")");
    frame(chunks_of(test, c, frames), c);
  }

  // A flip in the field of a chunk in a row's first line, then in a row's last line. Each frame
  // flips another slice, so that each frame's bit shows in its own boundary check.
  void field_flip() {
    const hsr::Config& c = config();
    if (c.slice_height < 2) throw std::logic_error("the test needs slice rows of two lines or more");
    if (c.slices < 2) throw std::logic_error("the test needs two slices or more");
    std::mt19937 random(test.seed);
    for (int f = 0; f < 2; ++f) {
      const int slice = int((test.seed + uint32_t(f)) % uint32_t(c.slices));
      std::vector<hsr::Chunk> chunks = chunks_of(test, c, f);
      const hsr::DecodeResult clean = hsr::decode(c, chunks);
      const int line = f == 0 ? 0 : c.slice_height - 1;
      hsr::Chunk& chunk = chunks[size_t(line * c.slices + slice)];
      const uint32_t bit = chunk.bits - hsr::kCrcBits + random() % hsr::kCrcBits;
      flip(chunk, bit);
      const hsr::DecodeResult damaged = hsr::decode(c, chunks);
      const int failing_line = f == 0 ? 1 : line;
      const int failing_group = f == 0 ? 0 : (c.slice_width + 2) / 3;
      if (damaged.crc_failures.size() != 1 || damaged.faults.size() != 1 ||
          damaged.faults[0].reason != "CRC mismatch" || damaged.faults[0].line != failing_line ||
          damaged.faults[0].group != failing_group)
        throw std::runtime_error("the model does not give a CRC failure alone for a flip in the field");
      for (int x = 0; x < c.slice_width; ++x) {
        const size_t i = size_t(line) * c.slices * c.slice_width + slice * c.slice_width + x;
        if (damaged.decoded.pix[i] != clean.decoded.pix[i])
          throw std::runtime_error("a flip in the field changed the model's pixels of its own line");
      }
      plan.description += "frame " + std::to_string(f) + ": bit " + std::to_string(bit) + " of the chunk of " +
                          place(chunk) + "; ";
      frame(chunks, c);
    }
    frame(chunks_of(test, c, 2), c);
  }

  // A one bit just below the field with a field that covers it, as an encoder that wrote past its
  // coded budget would send.
  void padding_below_field() {
    const hsr::Config& c = config();
    std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
    const hsr::DecodeResult traced = hsr::decode(c, chunks, true);
    const int slice = int(test.seed % uint32_t(c.slices));
    const hsr::Chunk* chosen = nullptr;
    for (const hsr::FieldBits& field : traced.fields) {
      if (field.kind != hsr::kFieldPadding || field.slice != slice || field.line >= c.slice_height - 1) continue;
      const hsr::Chunk& chunk = chunks[size_t(field.line * c.slices + field.slice)];
      if (std::find(field.bits.begin(), field.bits.end(), chunk.bits - hsr::kCrcBits - 1) != field.bits.end()) {
        chosen = &chunk;
        break;
      }
    }
    if (!chosen) throw std::runtime_error("no chunk of the slice has padding just below the field");
    hsr::Chunk& chunk = chunks[size_t(chosen->line * c.slices + chosen->slice)];
    flip(chunk, chunk.bits - hsr::kCrcBits - 1);
    set_field(chunk, hsr::chunk_crc(chunk));
    const hsr::DecodeResult damaged = hsr::decode(c, chunks);
    if (!damaged.crc_failures.empty() || damaged.faults.size() != 1 ||
        damaged.faults[0].reason != "one bit between the last word and B(L)" || damaged.faults[0].line != chunk.line)
      throw std::runtime_error("the model does not give a padding error alone for a one bit below the field");
    plan.description = "one bit at chunk bit " + std::to_string(chunk.bits - hsr::kCrcBits - 1) + " of the chunk of " +
                       place(chunk) + ", with its CRC rewritten";
    frame(chunks, c);
    frame(chunks_of(test, c, 1), c);
  }

  // A chunk lost or sent twice on the link: every later chunk sits at another seed. B(L) is the
  // same on every line, so no shifted chunk has a framing error.
  void shifted(bool lost) {
    const hsr::Config& c = config();
    if (c.slice_width * c.bpp_x16 % 16 != 0) throw std::logic_error("the test needs a constant B(L)");
    std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
    const size_t index = size_t(c.slices) + test.seed % uint32_t(c.slices);
    std::vector<hsr::Chunk> sent = chunks;
    if (lost) sent.erase(sent.begin() + long(index));
    else sent.insert(sent.begin() + long(index), chunks[index]);
    append(plan.dec_script, hsr::stream_beats(sent));
    plan.dec_banks = {c};
    const hsr::ReceivedStream received = hsr::receive_stream(build, {c}, plan.dec_script);
    const hsr::ReceivedFrame& arrived = received.frames[0];
    const hsr::DecodeResult model = hsr::decode(c, arrived.chunks);
    const size_t first = lost ? index : index + 1;
    if (model.crc_failures.size() != arrived.chunks.size() - first)
      throw std::runtime_error("the model flags " + std::to_string(model.crc_failures.size()) + " chunks, expected " +
                               std::to_string(arrived.chunks.size() - first));
    plan.description = "chunk " + std::to_string(index) + " of frame 0 " + (lost ? "lost" : "sent twice") + ", " +
                       std::to_string(model.crc_failures.size()) + " later chunks fail their CRC";
    frame(chunks_of(test, c, 1), c);
    plan.frame_gap = gap();
  }

  // The encoder codes one frame with its own CRC_EN, and the decoder gets the same chunks with
  // the other value, then a frame with its own.
  void mismatch(bool decoder_crc) {
    hsr::Config sender = config(), receiver = config();
    sender.crc_en = !decoder_crc;
    receiver.crc_en = decoder_crc;
    const hsr::Frame picture = image_of(test, sender, 0);
    plan.enc_banks = {sender};
    append(plan.enc_script, pixel_lines(build, picture));
    const std::vector<hsr::Chunk> chunks = hsr::encode(sender, picture).chunks;
    const hsr::DecodeResult model = hsr::decode(receiver, chunks);
    std::set<int> slices;
    for (const hsr::SliceFault& fault : model.faults) slices.insert(fault.slice);
    if (int(slices.size()) != receiver.slices)
      throw std::runtime_error("the model leaves a slice without a slice error");
    if (decoder_crc && model.crc_failures.size() != chunks.size())
      throw std::runtime_error("the model does not fail the CRC of every chunk without the field");
    plan.description = std::string("encoder CRC_EN ") + (decoder_crc ? "0" : "1") + ", decoder CRC_EN " +
                       (decoder_crc ? "1" : "0") + ": " + std::to_string(model.faults.size()) + " slice errors and " +
                       std::to_string(model.crc_failures.size()) + " CRC failures in frame 0";
    frame(chunks, receiver);
    frame(chunks_of(test, receiver, 1), receiver);
  }

  // A chunk that fails its CRC in line 0, then a frame start right after line 0: the failure is
  // reported although the slice's next line never arrives.
  void failure_then_abort() {
    const hsr::Config& c = config();
    std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
    const int slice = int(test.seed % uint32_t(c.slices));
    flip(chunks[size_t(slice)], chunks[size_t(slice)].bits - 1);
    chunks.resize(size_t(c.slices));
    plan.description = "the field's last bit flipped in the chunk of line 0 slice " + std::to_string(slice) +
                       ", frame 0 ends after line 0";
    frame(chunks, c);
    frame(chunks_of(test, c, 1), c);
    plan.frame_gap = gap();
  }

  void make() {
    const std::string& name = test.stream;
    if (name == "crc_random_flips") random_flips(false);
    else if (name == "crc_random_flips_data") random_flips(true);
    else if (name == "crc_field_flip") field_flip();
    else if (name == "crc_padding_below_field") padding_below_field();
    else if (name == "crc_chunk_lost") shifted(true);
    else if (name == "crc_chunk_repeated") shifted(false);
    else if (name == "crc_mismatch_decoder_on") mismatch(true);
    else if (name == "crc_mismatch_decoder_off") mismatch(false);
    else if (name == "crc_failure_then_abort") failure_then_abort();
    else throw std::logic_error("unknown CRC scenario " + name);
  }
};

}  // namespace

StreamPlan plan_crc_stream(const TestCase& test, const hsr::Build& build) {
  CrcScenario scenario{test, build, {}};
  scenario.make();
  return scenario.plan;
}

std::vector<TestCase> crc_cases(const hsr::Build& build) {
  std::vector<TestCase> tests;
  const int all = build.num_slices;
  const int beat = build.pixels_per_beat;
  auto add = [&](const std::string& name, const std::string& purpose, const hsr::Config& config,
                 const std::string& image, uint32_t seed) -> TestCase& {
    tests.push_back(make_case(name, purpose, config, image, seed));
    return tests.back();
  };
  auto add_stream = [&](const std::string& name, const std::string& purpose, const hsr::Config& config,
                        const std::string& image, uint32_t seed) -> TestCase& {
    TestCase& test = add(name, purpose, config, image, seed);
    test.stream = name;
    test.measure = false;
    return test;
  };

  // minimum widths
  hsr::Config rgb8 = make_config(8, false, 128, all, hsr::kMinSliceWidth, 2, 4, true);
  hsr::Config rgb12 = make_config(12, false, 128, all, hsr::kMinSliceWidth, 2, 4, true);
  rgb12.slice_width = minimum_width(rgb12, build);
  add("crc_min_width_8b", "8-bit RGB at 8 bpp at the smallest width with CRC_EN = 1, coarse groups measured", rgb8,
      "text", 900)
      .cover_coarse_fraction = true;
  TestCase& wide12 = add("crc_min_width_12b",
                         "12-bit RGB at 8 bpp at the smallest width with CRC_EN = 1 (" +
                             std::to_string(rgb12.slice_width) + "), coarse groups measured",
                         rgb12, "text", 901);
  wide12.configs.push_back(rgb12);
  wide12.images.push_back({"gradient", 902});
  wide12.cover_coarse_fraction = true;

  // The bench reads CFG_REFUSAL after the last frame only, so the CRC rule's refusal comes last and
  // the plain minimum has a test of its own.
  hsr::Config narrow12 = rgb12;
  narrow12.slice_width -= beat;
  hsr::Config narrow12_off = narrow12;
  narrow12_off.crc_en = false;
  if (rgb12.refusal(build) != 0 || narrow12.refusal(build) != hsr::kRefuseWidth ||
      narrow12_off.refusal(build) != 0 || narrow12.slice_width < hsr::kMinSliceWidth)
    throw std::logic_error("crc_min_width_refused: the model does not refuse RGB 12 at W = " +
                           std::to_string(narrow12.slice_width) + " with CRC_EN = 1 for the width alone (reasons " +
                           std::to_string(narrow12.refusal(build)) + ") and accept it with CRC_EN = 0");
  TestCase& below = add("crc_min_width_refused",
                        "RGB 12 one width step below its minimum with CRC_EN = 1 (" +
                            std::to_string(narrow12.slice_width) +
                            "): accepted with CRC_EN = 0, then refused with CRC_EN = 1 as the last refused "
                            "frame, so that CFG_REFUSAL reads the CRC rule's SLICE_WIDTH",
                        rgb12, "ui", 903);
  below.configs = {rgb12, narrow12_off, narrow12};
  below.images.assign(3, below.images[0]);
  below.expect_refusal = true;

  hsr::Config narrow8 = rgb8;
  narrow8.slice_width -= beat;
  hsr::Config narrow8_off = narrow8;
  narrow8_off.crc_en = false;
  if (rgb8.refusal(build) != 0 || narrow8.refusal(build) != hsr::kRefuseWidth ||
      narrow8_off.refusal(build) != hsr::kRefuseWidth)
    throw std::logic_error("crc_min_width_refused_8b: the model does not refuse RGB 8 at W = " +
                           std::to_string(narrow8.slice_width) + " for the width alone with either CRC_EN");
  TestCase& below8 = add("crc_min_width_refused_8b",
                         "RGB 8 one width step below 288 (" + std::to_string(narrow8.slice_width) +
                             ") with CRC_EN = 1 refused by the plain minimum (SLICE_WIDTH)",
                         rgb8, "text", 933);
  below8.configs.push_back(narrow8);
  below8.images.push_back(below8.images[0]);
  below8.expect_refusal = true;

  // smallest initial offset, on noise at the minimum width
  hsr::Config lowest = make_config(8, false, 128, all, hsr::kMinSliceWidth, 2, 4, false);
  lowest.init_offset = hsr::flush_bound(lowest) + 18;
  hsr::Config too_low = lowest;
  too_low.init_offset -= 1;
  TestCase& offset = add("crc_initial_offset",
                         "I = f + 32 + 18 on noise at W = 288 bit-exact, I one lower refused (RATE_MODEL)", lowest,
                         "noise", 904);
  offset.configs.push_back(too_low);
  offset.images.push_back({"noise", 905});
  offset.expect_refusal = true;

  // A field alone in the last beat with data close below it. The lowest offset on noise leaves
  // little padding, and a one bit within 256 bits of the field shows whether the beat before
  // the field's own beat is stepped and sent whole.
  hsr::Config aligned = lowest;
  aligned.slices = std::min(2, all);
  aligned.slice_width = 352;
  aligned.init_offset = hsr::flush_bound(aligned) + 18;
  TestCase& near_field = add("crc_field_beat_aligned",
                             "B(L) mod 256 = 0 at I = f + 32 + 18 on noise, with a one bit within 256 bits below "
                             "the field in some chunk",
                             aligned, "noise", 932);
  int closest = std::numeric_limits<int>::max();
  for (const hsr::Chunk& chunk : chunks_of(near_field, aligned, 0))
    for (int bit = int(chunk.bits) - hsr::kCrcBits - 1; bit >= 0; --bit)
      if (chunk.bytes[size_t(bit) >> 3] >> (7 - (bit & 7)) & 1) {
        closest = std::min(closest, int(chunk.bits) - hsr::kCrcBits - 1 - bit);
        break;
      }
  if (aligned.refusal(build) != 0 || hsr::line_budget(aligned, 0) % 256 != 0 || closest >= 256)
    throw std::logic_error("crc_field_beat_aligned: no one bit within 256 bits below a beat-aligned field");

  // field positions against beat boundaries
  hsr::Config position = make_config(8, false, 128, std::min(2, all), hsr::kMinSliceWidth, 2, 2, true);
  TestCase& positions = add("crc_field_positions",
                            "B(L) mod 256 of 0, 1, 31, 32 and 255, one frame each; 1 and 31 put the field across "
                            "two beats, 32 alone in the last beat",
                            position, "text", 906);
  positions.configs.clear();
  positions.images.clear();
  for (int residue : {0, 1, 31, 32, 255}) {
    positions.configs.push_back(with_residue(position, build, residue));
    positions.images.push_back({generated_kinds()[positions.images.size() % generated_kinds().size()],
                                uint32_t(907 + positions.images.size())});
  }

  // The decoder output is held most of the time, so that its input backs up. The receive buffer
  // holds at most four chunks, so it refuses mid-chunk beats, the last included, only for chunks
  // of more than 64 beats, which the third frame has at 18 bpp on the widest slices. The bench
  // checks each frame for the holds that its chunks allow.
  hsr::Config tall = position;
  tall.slice_height = 2;
  tall.frame_height = 24;
  TestCase& stalls = add("crc_backpressure_last_beat",
                         "random stalls; a chunk's last beat held on the encoder output in the frame with the field "
                         "across two beats and in the one with the field alone in the last beat, and on the decoder "
                         "input in the frame of chunks over 64 beats",
                         with_residue(tall, build, 1), "ui", 915);
  stalls.configs.push_back(with_residue(tall, build, 32));
  stalls.images.push_back({"text", 916});
  hsr::Config widest = make_config(8, false, 288, std::min(2, all), build.max_slice_width, 2, 8, true);
  stalls.configs.push_back(widest);
  stalls.images.push_back({"noise", 914});
  stalls.backpressure = true;
  stalls.encoder_ready_percent = 40;
  stalls.decoder_ready_percent = 10;
  stalls.cover_last_beat_stall = true;

  // CRC_EN written in the middle of a frame
  hsr::Config on = make_config(8, false, 160, all, hsr::kMinSliceWidth, 2, 4, true);
  hsr::Config off = on;
  off.crc_en = false;
  TestCase& toggle = add("crc_enable_mid_frame",
                         "CRC_EN written in the middle of each frame acts from the next frame: on, off, on", on, "ui",
                         917);
  toggle.configs = {on, off, on};
  toggle.images = {{"ui", 917}, {"text", 918}, {"gradient", 919}};
  toggle.read_back_writes = true;

  // damaged streams
  const hsr::Config modes = make_config(8, false, 160, all, (hsr::kMinSliceWidth + 72) / beat * beat, 2, 4, true);
  // Two of the four run at 8 bpp and W = 288, where little of a chunk is padding, so that more
  // flips leave a stream that still parses.
  const hsr::Config dense = make_config(8, false, 128, all, hsr::kMinSliceWidth, 2, 4, true);
  const hsr::Config flip_configs[4] = {modes, dense, dense, make_config(12, false, 200, all, 320 / beat * beat, 3, 6, true)};
  const char* flip_images[4] = {"text", "gradient", "ui", "ui"};
  for (int i = 0; i < 4; ++i)
    add_stream("crc_random_flips_" + std::to_string(i),
               "one flip per frame at a random bit 0 .. B(L) - 1 of a random chunk, not chosen by its outcome: CRC_ERR "
               "and SLICE_ERR of its slice, fill only in its slice row, every other pixel exact",
               flip_configs[i], flip_images[i], 920 + uint32_t(i))
        .stream = "crc_random_flips";
  add_stream("crc_random_flips_data",
             "as crc_random_flips_0 with the flip at a random bit of the chunk's mux words, so that more flips leave "
             "a stream that parses, which only the CRC finds; more frames until one flip parses, fails if none of "
             "24 does",
             dense, "ui", 924);
  add_stream("crc_field_flip",
             "a flip in the CRC field of a chunk in a row's first line and one in a row's last line, in two "
             "slices: CRC failure alone, no padding error, fill from the next line or none, CRC_ERR and SLICE_ERR "
             "of each frame read at its end",
             modes, "text", 925);
  add_stream("crc_padding_below_field",
             "a one bit just below the field with a matching CRC: padding error (SLICE_ERR), no CRC_ERR", modes,
             "ui", 926);
  hsr::Config constant = modes;
  constant.bpp_x16 = 128;
  add_stream("crc_chunk_lost", "a chunk lost on the link: every later chunk fails its CRC, SHORT_FRAME", constant,
             "text", 927);
  add_stream("crc_chunk_repeated",
             "a chunk sent twice on the link: the copy and every later chunk fail their CRC, EXTRA_CHUNKS", constant,
             "ui", 928);
  add_stream("crc_mismatch_decoder_on",
             "encoder CRC_EN = 0, decoder CRC_EN = 1: every chunk fails, next frame with matching settings exact",
             modes, "text", 929);
  add_stream("crc_mismatch_decoder_off",
             "encoder CRC_EN = 1, decoder CRC_EN = 0: the field is padding to the decoder, a slice error in every "
             "slice, next frame exact",
             modes, "ui", 930);
  add_stream("crc_failure_then_abort",
             "a CRC failure in line 0 and a frame start right after line 0: CRC_ERR and SLICE_ERR, SHORT_FRAME, "
             "next frame exact",
             modes, "text", 931);

  // Tests that fail on the RTL, each with what it saw.
  const std::map<std::string, KnownFailure> known = {};
  mark_known_failures(tests, known);
  return tests;
}

void add_crc_off_copies(std::vector<TestCase>& tests) {
  const std::set<std::string> chosen = {
      "basic_rgb8",       "first_line_group",    "backpressure",      "mid_frame_write",
      "three_frames",     "rate_fraction_3",     "noise_8bpp",        "ycbcr12_288",
      "bp_ich_pq_text",   "err_random_flip_0",   "err_field_padding", "err_field_header",
      "err_chunk_missing", "err_chunk_inserted", "err_tlast_missing", "err_syntax_tlast_same_line",
      "err_tkeep_extra_row_end"};
  std::vector<TestCase> copies;
  for (const TestCase& test : tests) {
    if (!chosen.count(test.name)) continue;
    TestCase copy = test;
    copy.name += "_crc_off";
    copy.purpose += ", with CRC_EN = 0";
    for (hsr::Config& config : copy.configs) config.crc_en = false;
    copies.push_back(copy);
  }
  if (copies.size() != chosen.size()) throw std::logic_error("a test chosen for a CRC_EN = 0 copy is missing");
  tests.insert(tests.end(), copies.begin(), copies.end());
}

}  // namespace tb
