#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <functional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "hsr_model.h"
#include "hsr_model_errors.h"

namespace {

int passed = 0;
int failed = 0;

void record(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

// IMAGES
enum Image { kNoise, kFlat, kGradient, kText, kPalette, kDarkText, kImageCount };
const char* const kImageName[kImageCount] = {"noise", "flat", "gradient", "text", "palette", "darktext"};

uint64_t bus(int f0, int f1, int f2) { return uint64_t(f0) | uint64_t(f1) << 12 | uint64_t(f2) << 24; }

hsr::Frame make_image(Image image, int width, int height, int depth, uint32_t seed) {
  std::mt19937 rng(seed);
  const int top = (1 << depth) - 1;
  const int scale = 1 << (depth - 8);
  auto any = [&](int limit) { return int(rng() % uint32_t(limit + 1)); };
  hsr::Frame frame;
  frame.width = width;
  frame.height = height;
  frame.pix.resize(size_t(width) * size_t(height));

  int palette[40][3];
  for (auto& colour : palette)
    for (int& c : colour) c = any(top);
  const int background[3] = {any(top), any(top), any(top)};
  const int foreground[3] = {any(top), any(top), any(top)};
  std::vector<uint8_t> glyph(size_t(width / 6 + 1) * size_t(height / 8 + 1) * 48);
  for (auto& bit : glyph) bit = uint8_t(rng() % 3 == 0);

  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      uint64_t pixel = 0;
      const size_t cell = (size_t(y / 8) * size_t(width / 6 + 1) + size_t(x / 6)) * 48 +
                          size_t(y % 8) * 6 + size_t(x % 6);
      switch (image) {
        case kNoise: {
          // upper bits above the depth are junk that the encoder must ignore
          const uint64_t junk = depth < 12 ? (uint64_t(rng()) & 0xf00f00f00ull) : 0;
          pixel = bus(any(top), any(top), any(top)) | (junk & ~bus(top, top, top));
          break;
        }
        case kFlat: {
          const bool box = (x / 37 + y / 3) % 4 == 1;
          pixel = box ? bus(foreground[0], foreground[1], foreground[2])
                      : bus(background[0], background[1], background[2]);
          break;
        }
        case kGradient:
          pixel = bus(x * top / std::max(1, width - 1), (y * 31 + x * 3) % (top + 1),
                      (width - 1 - x) * top / std::max(1, width - 1));
          break;
        case kText:
          pixel = glyph[cell] ? bus(foreground[0], foreground[1], foreground[2])
                              : bus(background[0], background[1], background[2]);
          break;
        case kPalette: {
          const int* colour = palette[(x / ((y & 1) + 1) + 5 * y) % 37 + (x % 3 == 0 ? 3 : 0)];
          pixel = bus(colour[0], colour[1], colour[2]);
          break;
        }
        case kDarkText: {
          const int base = 3 * scale + any(1);
          const int level = glyph[cell] ? base + 14 * scale + any(scale) : base;
          pixel = bus(level, level + any(1), level);
          break;
        }
        default:
          break;
      }
      frame.pix[size_t(y) * size_t(width) + size_t(x)] = pixel;
    }
  }
  return frame;
}

uint64_t masked(uint64_t pixel, int depth) {
  const uint64_t top = (1u << depth) - 1;
  return (pixel & top) | (pixel & (top << 12)) | (pixel & (top << 24));
}

double psnr(const hsr::Frame& a, const hsr::Frame& b, int depth) {
  double sum = 0;
  for (size_t i = 0; i < a.pix.size(); ++i) {
    for (int k = 0; k < 3; ++k) {
      const double diff = double((masked(a.pix[i], depth) >> (12 * k)) & 0xfff) -
                          double((b.pix[i] >> (12 * k)) & 0xfff);
      sum += diff * diff;
    }
  }
  const double mse = sum / (3.0 * double(a.pix.size()));
  const double top = double((1 << depth) - 1);
  return mse == 0 ? 99.0 : 10.0 * std::log10(top * top / mse);
}

// The chunk CRC as the specification writes it: bit by bit over the tdata bits of whole beats.
uint32_t serial_chunk_crc(const hsr::Chunk& chunk) {
  uint32_t crc = ~hsr::crc_seed(chunk.line, chunk.slice);
  for (int beat = 0; beat < hsr::chunk_beats(chunk.bits); ++beat)
    for (int bit_index = 0; bit_index < 256; ++bit_index) {
      const uint32_t i = uint32_t(256 * beat + 8 * (bit_index >> 3) + 7 - (bit_index & 7));
      const uint32_t d = i < chunk.bits - 32 ? chunk.bytes[i >> 3] >> (7 - (i & 7)) & 1 : 0;
      crc = (crc ^ d) & 1 ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
    }
  return ~crc;
}

// ROUND TRIP
struct Outcome {
  bool ok = true;
  std::string detail;
  hsr::EncodeResult encoded;
};

Outcome round_trip(const hsr::Config& cfg, const hsr::Frame& frame) {
  Outcome out;
  auto check = [&](bool ok, const char* what) {
    if (!ok && out.ok) {
      out.ok = false;
      out.detail = what;
    }
  };
  try {
    out.encoded = hsr::encode(cfg, frame);
    const hsr::EncodeResult& enc = out.encoded;
    const hsr::DecodeResult dec = hsr::decode(cfg, enc.chunks);

    // chunks
    const int slices = cfg.slices;
    check(enc.chunks.size() == size_t(cfg.frame_height * slices), "chunk count");
    std::vector<long long> slice_bits(size_t(slices), 0);
    for (size_t i = 0; i < enc.chunks.size() && out.ok; ++i) {
      const hsr::Chunk& chunk = enc.chunks[i];
      check(chunk.line == int(i) / slices && chunk.slice == int(i) % slices, "chunk order");
      check(chunk.bits == hsr::line_budget(cfg, chunk.line % cfg.slice_height), "chunk length is not B(L)");
      check(chunk.bytes.size() == (chunk.bits + 7) / 8, "chunk byte count");
      if (chunk.bits % 8 != 0 && !chunk.bytes.empty())
        check((chunk.bytes.back() & (0xff >> (chunk.bits % 8))) == 0, "bits past B(L) not zero");
      slice_bits[size_t(chunk.slice)] += chunk.bits;
    }
    const long long product = (long long)cfg.slice_width * cfg.bpp_x16;
    const long long rows = cfg.frame_height / cfg.slice_height;
    for (long long bits : slice_bits)
      check(bits == rows * (cfg.slice_height * product / 16), "cumulative bits of a slice");
    check(enc.min_padding >= 0, "negative padding");

    // pixels
    check(dec.decoded.pix.size() == frame.pix.size(), "decoded size");
    for (bool error : dec.slice_error_rows) check(!error, "slice error on a clean stream");
    check(dec.crc_failures.empty(), "CRC failure on a clean stream");
    if (cfg.crc_en)
      for (const hsr::Chunk& chunk : enc.chunks)
        check(hsr::chunk_crc_field(chunk) == serial_chunk_crc(chunk), "CRC field differs from the serial CRC");
    for (size_t i = 0; i < frame.pix.size() && out.ok; ++i) {
      if (dec.decoded.pix[i] != enc.decoded.pix[i]) {
        out.ok = false;
        out.detail = "decode differs from the reconstruction at pixel " + std::to_string(i);
      }
      check(hsr::color_inverse(cfg, enc.recon_coded[i]) == enc.decoded.pix[i],
            "decoded is not the inverse of recon");
      check(enc.source_coded[i] == hsr::color_forward(cfg, frame.pix[i]), "source_coded");
      check(hsr::color_inverse(cfg, enc.source_coded[i]) == masked(frame.pix[i], cfg.bit_depth),
            "colour transform not lossless");
      check((dec.decoded.pix[i] & ~masked(~0ull, cfg.bit_depth) & 0xfffffffffull) == 0,
            "bits above the depth not zero");
    }
    const int groups = (cfg.slice_width + 2) / 3;
    check(enc.groups.size() == size_t(groups) * size_t(cfg.frame_height * slices), "group records");
    long modes = 0;
    for (long count : enc.mode_count) modes += count;
    check(modes == long(enc.groups.size()), "mode counts");

    // word requests
    int first_words = 0;
    for (int s = 0; s < 3; ++s) first_words += (hsr::elem_len_max(cfg, s) + 47) / 48;
    std::vector<long> line_words(enc.chunks.size(), 0);
    for (const hsr::GroupInfo& group : enc.groups) {
      check(group.words >= 0 && group.words <= 6, "more than two word requests of a substream before a group");
      if (group.group == 0) check(group.words == first_words, "initial requests of group 0");
      line_words[size_t(group.line * slices + group.slice)] += group.words;
    }
    for (const hsr::Chunk& chunk : enc.chunks)
      check(line_words[size_t(chunk.line * slices + chunk.slice)] * 48 <=
                long(hsr::coded_budget(cfg, chunk.line % cfg.slice_height)),
            "requested words beyond the coded budget");
  } catch (const std::exception& error) {
    out.ok = false;
    out.detail = error.what();
  }
  return out;
}

std::string describe(const hsr::Config& cfg, Image image) {
  char text[160];
  std::snprintf(text, sizeof text, "%s bd%d %s bpp%d W%d S%d SH%d H%d bp%d ich%d pq%d crc%d", kImageName[image],
                cfg.bit_depth, cfg.ycbcr ? "ycbcr" : "rgb", cfg.bpp_x16, cfg.slice_width, cfg.slices,
                cfg.slice_height, cfg.frame_height, cfg.bp_en, cfg.ich_en, cfg.pq_en, cfg.crc_en);
  return text;
}

hsr::Config geometry(hsr::Config cfg, int width, int slices, int slice_height, int height) {
  cfg.slice_width = width;
  cfg.slices = slices;
  cfg.slice_height = slice_height;
  cfg.frame_height = height;
  return cfg;
}

// UNIT CHECKS
void test_tables() {
  struct Row {
    int depth;
    bool ycbcr;
    int lmax0, lmax1, flush, worst;
  };
  const Row rows[] = {{8, false, 54, 54, 303, 155},  {10, false, 63, 61, 326, 185},
                      {12, false, 73, 71, 356, 215}, {8, true, 54, 54, 303, 145},
                      {10, true, 63, 56, 316, 175},  {12, true, 73, 66, 346, 205}};
  for (const Row& row : rows) {
    hsr::Config cfg = hsr::Config::defaults(row.depth, row.ycbcr, 128);
    cfg.crc_en = false;
    hsr::Config with_crc = cfg;
    with_crc.crc_en = true;
    const bool ok = hsr::elem_len_max(cfg, 0) == row.lmax0 && hsr::elem_len_max(cfg, 1) == row.lmax1 &&
                    hsr::elem_len_max(cfg, 2) == row.lmax1 && hsr::flush_bound(cfg) == row.flush &&
                    hsr::flush_bound(with_crc) == row.flush + 32 && hsr::worst_group(cfg) == row.worst;
    record(ok, "element table bd" + std::to_string(row.depth) + (row.ycbcr ? " ycbcr" : " rgb"));
  }

  record(hsr::Config::defaults(8, false, 128).qp_base == 5, "QP_BASE 8-bit 8 bpp");
  record(hsr::Config::defaults(10, false, 160).qp_base == 8, "QP_BASE 10-bit 10 bpp");
  const hsr::Config reset;
  const hsr::Config table = hsr::Config::defaults(8, false, 128);
  bool same = reset.qp_base == table.qp_base && reset.act_th == table.act_th && reset.flat_th == table.flat_th;
  for (int i = 0; i < 8; ++i) same = same && reset.pq_thr[i] == table.pq_thr[i];
  record(same, "reset values equal the 8-bit 8 bpp defaults");
  const hsr::Config deep = hsr::Config::defaults(12, false, 128);
  record(deep.flat_th == 32 && deep.pq_thr[7] == 192, "12-bit flatness defaults");

  record(hsr::chunk_beats(1536) == 6 && hsr::chunk_beats(1537) == 7 && hsr::chunk_beats(1) == 1 &&
             hsr::chunk_beats(256) == 1,
         "chunk beats");

  // cumulative budget over many lines
  for (int width : {192, 194, 196, 962, 1280}) {
    for (int rate : {128, 129, 135, 143, 217, 288}) {
      hsr::Config cfg = hsr::Config::defaults(8, false, rate);
      cfg.slice_width = width;
      long long sum = 0;
      bool ok = true;
      for (int line = 0; line < 4000; ++line) {
        const uint32_t budget = hsr::line_budget(cfg, line);
        ok = ok && (budget == uint32_t(width * rate / 16) || budget == uint32_t(width * rate / 16 + 1));
        sum += budget;
        ok = ok && sum == (long long)(line + 1) * width * rate / 16;
      }
      record(ok, "cumulative budget W" + std::to_string(width) + " bpp" + std::to_string(rate));
    }
  }

  // configuration refusal, release checks
  hsr::Config cfg;
  record(cfg.refusal(hsr::kLargeBuild) == 0 && cfg.refusal(hsr::kSmallBuild) == 0, "reset config accepted");
  cfg.crc_en = false;
  auto refused = [](const hsr::Config& c, const hsr::Build& build, uint32_t expect) {
    return c.refusal(build) == expect;
  };
  hsr::Config bad = cfg;
  bad.slices = 0;
  bool ok = refused(bad, hsr::kLargeBuild, hsr::kRefuseSlices);
  bad = cfg;
  bad.slices = 3;
  ok = ok && refused(bad, hsr::kSmallBuild, hsr::kRefuseSlices) && refused(bad, hsr::kLargeBuild, 0);
  bad = cfg;
  bad.slice_width = 1280;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseWidth) && refused(bad, hsr::kSmallBuild, 0);
  bad.slice_width = 286;
  ok = ok && refused(bad, hsr::kSmallBuild, hsr::kRefuseWidth);
  bad.slice_width = 290;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseWidthAlign) && refused(bad, hsr::kSmallBuild, 0);
  bad = cfg;
  bad.bpp_x16 = 127;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseRate);
  bad.bpp_x16 = 289;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseRate);
  bad = cfg;
  bad.frame_height = 12;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseHeight);
  bad.slice_height = 0;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseHeight);
  bad = cfg;
  bad.bit_depth = 14;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseDepth);
  bad.init_offset = 303 + 18 - 1;  // judged with the 8-bit f
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseDepth | hsr::kRefuseRateModel);
  bad = cfg;
  bad.init_offset = 303 + 18 - 1;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseRateModel);
  bad.init_offset = 303 + 18;
  bad.model_size = bad.init_offset + 155;
  ok = ok && refused(bad, hsr::kLargeBuild, 0);
  bad.model_size -= 1;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseRateModel);
  bad = cfg;
  bad.model_size = 32768;
  ok = ok && refused(bad, hsr::kLargeBuild, hsr::kRefuseRateModel);
  record(ok, "configuration refusal bits");

  bool thrown = false;
  try {
    bad = cfg;
    bad.model_size = 100;
    hsr::encode(bad, make_image(kFlat, 288, 8, 8, 1));
  } catch (const std::invalid_argument&) {
    thrown = true;
  }
  record(thrown, "encode rejects a refused configuration");

  // colour transform
  std::mt19937 rng(7);
  for (int depth : {8, 10, 12}) {
    for (bool ycbcr : {false, true}) {
      const hsr::Config c = hsr::Config::defaults(depth, ycbcr, 128);
      bool lossless = true, in_range = true;
      const int top = (1 << depth) - 1;
      for (int i = 0; i < 200000; ++i) {
        const uint64_t pixel = bus(int(rng() % (top + 1u)), int(rng() % (top + 1u)), int(rng() % (top + 1u)));
        const uint64_t coded = hsr::color_forward(c, pixel);
        lossless = lossless && hsr::color_inverse(c, coded) == pixel;
        for (int k = 0; k < 3; ++k) {
          const int bits = hsr::comp_bits(c, k);
          const uint64_t value = k == 0 ? coded & 0xfff : (coded >> (k == 1 ? 12 : 25)) & 0x1fff;
          in_range = in_range && value < (1ull << bits);
        }
      }
      const uint64_t extremes[] = {bus(0, 0, 0),   bus(top, top, top), bus(top, 0, 0),
                                   bus(0, top, 0), bus(0, 0, top),     bus(top, top, 0)};
      for (uint64_t pixel : extremes)
        lossless = lossless && hsr::color_inverse(c, hsr::color_forward(c, pixel)) == pixel;
      record(lossless && in_range, "colour transform bd" + std::to_string(depth) + (ycbcr ? " ycbcr" : " rgb"));
    }
  }
}

// CODEC MATRIX
void test_matrix() {
  const int rates[] = {128, 129, 135, 160, 200, 288};
  const int widths[] = {288, 290, 292};
  int serial = 0;
  for (int depth : {8, 10, 12}) {
    for (bool ycbcr : {false, true}) {
      for (int image = 0; image < kImageCount; ++image) {
        for (int rate : rates) {
          for (int width : widths) {
            hsr::Config cfg = hsr::Config::defaults(depth, ycbcr, rate);
            const int tools = serial++ % 4;
            cfg.bp_en = tools != 1 && tools != 3;
            cfg.ich_en = tools != 2 && tools != 3;
            cfg.pq_en = image == kDarkText && (serial & 1);
            const int slices = 1 + serial % 2;
            cfg = geometry(cfg, width, slices, 4, 8);
            // RGB 12 at 8 bpp is below its minimum width with the CRC
            cfg.crc_en = serial % 3 != 0;
            if (cfg.refusal(hsr::Build{8, 1, 1280}) != 0) cfg.crc_en = false;
            const hsr::Frame frame = make_image(Image(image), width * slices, 8, depth, uint32_t(serial));
            const Outcome out = round_trip(cfg, frame);
            record(out.ok, describe(cfg, Image(image)), out.detail);
          }
        }
      }
    }
  }
}

// wide lines reach stuffing and the lower regions, tight models reach the coarse rule
void test_wide_and_tight(long& coarse_groups, long& stuffing, long (&modes)[4]) {
  int serial = 1000;
  for (int depth : {8, 10, 12}) {
    for (bool ycbcr : {false, true}) {
      for (int image = 0; image < kImageCount; ++image) {
        for (int rate : {128, 135, 288}) {
          const bool widest = image % 2 == 1;
          hsr::Config cfg = geometry(hsr::Config::defaults(depth, ycbcr, rate), widest ? 1280 : 960,
                                     widest ? 1 : 2, 6, 12);
          cfg.pq_en = image == kDarkText;
          const hsr::Frame frame =
              make_image(Image(image), cfg.slice_width * cfg.slices, 12, depth, uint32_t(serial++));
          Outcome out = round_trip(cfg, frame);
          record(out.ok, "wide " + describe(cfg, Image(image)), out.detail);
          for (int m = 0; m < 4; ++m) modes[m] += out.encoded.mode_count[m];
          stuffing += out.encoded.stuff_bits;

          hsr::Config tight = geometry(cfg, 290 + 6 * (serial % 3), 1, 8, 8);
          tight.init_offset = hsr::flush_bound(tight) + 18;
          tight.model_size = tight.init_offset + hsr::worst_group(tight);
          tight.bpp_x16 = rate == 288 ? 129 : rate;
          const hsr::Frame small = make_image(Image(image), tight.slice_width, 8, depth, uint32_t(serial++));
          out = round_trip(tight, small);
          record(out.ok, "tight " + describe(tight, Image(image)), out.detail);
          coarse_groups += out.encoded.mode_count[hsr::kModeCoarse];
          stuffing += out.encoded.stuff_bits;
        }
      }
    }
  }
}

// random rate-control registers, including tables that are not ascending
void test_random_registers() {
  std::mt19937 rng(2024);
  auto pick = [&](int low, int high) { return low + int(rng() % uint32_t(high - low + 1)); };
  for (int i = 0; i < 300; ++i) {
    const int depth = 8 + 2 * pick(0, 2);
    hsr::Config cfg = hsr::Config::defaults(depth, pick(0, 1) == 1, pick(128, 288));
    const int slices = pick(1, 3);
    const int slice_height = pick(1, 4);
    cfg = geometry(cfg, 2 * pick(144, 330), slices, slice_height, slice_height * pick(1, 3));
    cfg.bp_en = pick(0, 1);
    cfg.ich_en = pick(0, 3) != 0;
    cfg.pq_en = pick(0, 1);
    cfg.qp_base = pick(0, 31);
    cfg.flat_delta = pick(0, 15);
    cfg.act_delta = pick(0, 15);
    cfg.act_th = pick(0, 1023);
    cfg.ich_shift = pick(0, 3);
    cfg.flat_th = pick(0, 4095 >> (12 - depth));
    cfg.ramp_step = pick(0, 255);
    const int flush = hsr::flush_bound(cfg);
    cfg.init_offset = pick(flush + 18, 12000);
    cfg.model_size = pick(cfg.init_offset + hsr::worst_group(cfg), std::min(32767, cfg.init_offset + 6000));
    for (int& threshold : cfg.rc_th) threshold = pick(0, cfg.model_size + 600);
    if (pick(0, 1)) std::sort(std::begin(cfg.rc_th), std::end(cfg.rc_th));
    for (int& offset : cfg.rc_ofs) offset = pick(-32, 31);
    for (int& threshold : cfg.pq_thr) threshold = pick(0, 64);
    const Image image = Image(pick(0, kImageCount - 1));
    const hsr::Frame frame =
        make_image(image, cfg.slice_width * slices, cfg.frame_height, depth, uint32_t(rng()));
    const Outcome out = round_trip(cfg, frame);
    record(out.ok, "random " + describe(cfg, image), out.detail);
  }
}

// CORRUPTED STREAMS
void test_errors() {
  // group 0 of the first line is free at 960 pixels, so its header leads the chunk
  hsr::Config cfg = geometry(hsr::Config::defaults(8, false, 128), 960, 2, 4, 8);
  const hsr::Frame frame = make_image(kText, 1920, 8, 8, 99);
  const hsr::EncodeResult enc = hsr::encode(cfg, frame);

  auto forced = [&](uint8_t header, const std::string& name) {
    std::vector<hsr::Chunk> chunks = enc.chunks;
    chunks[0].bytes[0] = uint8_t((chunks[0].bytes[0] & 0x03) | header);
    const hsr::DecodeResult dec = hsr::decode(cfg, chunks);
    bool ok = dec.slice_error_rows[0] && !dec.slice_error_rows[1] && !dec.slice_error_rows[2] &&
              !dec.slice_error_rows[3];
    for (int y = 0; y < 8 && ok; ++y) {
      for (int x = 0; x < 1920; ++x) {
        const size_t i = size_t(y) * 1920 + size_t(x);
        const bool filled = y < 4 && x < 960;
        ok = ok && dec.decoded.pix[i] == (filled ? 0 : enc.decoded.pix[i]);
      }
    }
    record(ok, name);
  };
  forced(0xbc, "BP offset field 15 is a slice error");  // 1 0 1111
  forced(0xa4, "BP offset field 9 is a slice error");   // 1 0 1001
  forced(0xc0, "ICH index into an empty history is a slice error");

  std::vector<hsr::Chunk> missing(enc.chunks.begin() + 2, enc.chunks.end());
  const hsr::DecodeResult lost = hsr::decode(cfg, missing);
  record(lost.slice_error_rows[0] && lost.slice_error_rows[1] && !lost.slice_error_rows[2],
         "missing chunks are slice errors");

  // random bit flips: other slice rows and earlier lines are unharmed
  std::mt19937 rng(5);
  int flagged = 0;
  bool contained = true;
  for (int trial = 0; trial < 150; ++trial) {
    std::vector<hsr::Chunk> chunks = enc.chunks;
    const size_t victim = rng() % chunks.size();
    const int flips = 1 + int(rng() % 8);
    for (int f = 0; f < flips; ++f) {
      const uint32_t bit = rng() % chunks[victim].bits;
      chunks[victim].bytes[bit >> 3] ^= uint8_t(0x80 >> (bit & 7));
    }
    const hsr::DecodeResult dec = hsr::decode(cfg, chunks);
    const int line = chunks[victim].line, slice = chunks[victim].slice;
    const int row = line / cfg.slice_height;
    for (int r = 0; r < 2; ++r)
      for (int s = 0; s < 2; ++s)
        if (r != row || s != slice) contained = contained && !dec.slice_error_rows[size_t(r * 2 + s)];
    if (dec.slice_error_rows[size_t(row * 2 + slice)]) ++flagged;
    for (int y = 0; y < 8; ++y) {
      for (int x = 0; x < 1920; ++x) {
        const bool affected = y / cfg.slice_height == row && y >= line && x / 960 == slice;
        const size_t i = size_t(y) * 1920 + size_t(x);
        if (!affected) contained = contained && dec.decoded.pix[i] == enc.decoded.pix[i];
      }
    }
  }
  record(contained, "corruption stays in its slice row and later lines");
  record(flagged > 20, "random corruption is detected as slice errors",
         std::to_string(flagged) + " of 150 flagged");
  std::printf("corrupted chunks: %d of 150 flagged as slice errors\n", flagged);
}

// STREAM HANDLING AND FAULT REPORTS
void test_stream_handling() {
  const hsr::Build build = hsr::kSmallBuild;
  hsr::Config cfg = geometry(hsr::Config::defaults(8, false, 160), 288, 2, 4, 4);
  const hsr::Frame frame = make_image(kText, 576, 4, 8, 7);
  const hsr::EncodeResult enc = hsr::encode(cfg, frame);

  // every traced field lies inside its chunk's budget and no two fields share a bit
  const hsr::DecodeResult traced = hsr::decode(cfg, enc.chunks, true);
  std::vector<std::vector<int>> owner(enc.chunks.size());
  for (size_t c = 0; c < enc.chunks.size(); ++c) owner[c].assign(enc.chunks[c].bits, 0);
  bool fields_ok = !traced.fields.empty() && traced.faults.empty();
  for (const hsr::FieldBits& field : traced.fields)
    for (uint32_t bit : field.bits) {
      std::vector<int>& bits = owner[size_t(field.line * cfg.slices + field.slice)];
      fields_ok = fields_ok && bit < bits.size() && bits[bit]++ == 0;
    }
  record(fields_ok, "traced fields are disjoint and inside B(L)");

  // a damaged chunk's line is decoded as it came, and the slice's next line fails at group 0
  std::vector<hsr::Chunk> marked = enc.chunks;
  marked[3].damaged = true;
  const hsr::DecodeResult damaged = hsr::decode(cfg, marked);
  record(damaged.faults.size() == 1 && !damaged.faults[0].lenient && damaged.faults[0].line == 2 &&
             damaged.faults[0].slice == 1 && damaged.faults[0].group == 0,
         "a damaged chunk fails at group 0 of the slice's next line");

  // a damaged chunk in the frame's last line is flagged without fill
  std::vector<hsr::Chunk> last_marked = enc.chunks;
  last_marked.back().damaged = true;
  const hsr::DecodeResult last_damaged = hsr::decode(cfg, last_marked);
  record(last_damaged.faults.size() == 1 && last_damaged.faults[0].line == 3 && last_damaged.faults[0].slice == 1 &&
             last_damaged.decoded.pix == enc.decoded.pix,
         "a damaged chunk in the frame's last line is a slice error without fill");

  // a damaged chunk in the last line of an earlier slice row is flagged without fill as well
  const hsr::Config rows_cfg = geometry(cfg, 288, 2, 2, 4);
  const hsr::EncodeResult rows_enc = hsr::encode(rows_cfg, frame);
  std::vector<hsr::Chunk> row_marked = rows_enc.chunks;
  row_marked[3].damaged = true;
  const hsr::DecodeResult row_damaged = hsr::decode(rows_cfg, row_marked);
  record(row_damaged.faults.size() == 1 && row_damaged.faults[0].line == 1 && row_damaged.faults[0].slice == 1 &&
             row_damaged.slice_error_rows[1] && !row_damaged.slice_error_rows[3] &&
             row_damaged.decoded.pix == rows_enc.decoded.pix,
         "a damaged chunk in a slice row's last line is a slice error without fill");

  // a one bit in either kind of padding fails at the line's last group
  for (const int kind : {int(hsr::kFieldPadding), int(hsr::kFieldSubstreamPadding)}) {
    const hsr::FieldBits* found = nullptr;
    for (const hsr::FieldBits& field : traced.fields)
      if (field.kind == kind && !field.bits.empty() && field.line == 1) found = &field;
    bool failed = false;
    if (found) {
      std::vector<hsr::Chunk> padded = enc.chunks;
      hsr::Chunk& chunk = padded[size_t(found->line * cfg.slices + found->slice)];
      const uint32_t bit = found->bits.back();
      chunk.bytes[bit >> 3] ^= uint8_t(0x80 >> (bit & 7));
      const hsr::DecodeResult result = hsr::decode(cfg, padded);
      failed = result.faults.size() == 1 && result.faults[0].line == 1 && result.faults[0].slice == found->slice &&
               result.faults[0].group == (288 + 2) / 3 - 1;
    }
    record(failed, kind == hsr::kFieldPadding ? "a one bit between the last word and B(L) fails at the last group"
                                              : "a one bit in a substream's padding fails at the last group");
  }

  // clean stream
  const std::vector<hsr::StreamBeat> beats = hsr::stream_beats(enc.chunks);
  hsr::ReceivedStream clean = hsr::receive_stream(build, {cfg}, beats);
  bool same = clean.frames.size() == 1 && clean.frames[0].complete && clean.status == 0 &&
              clean.frames[0].chunks.size() == enc.chunks.size();
  for (size_t c = 0; same && c < enc.chunks.size(); ++c)
    same = clean.frames[0].chunks[c].bytes == enc.chunks[c].bytes && !clean.frames[0].chunks[c].damaged;
  record(same, "a clean chunk stream is received as sent");

  // a missing tlast damages one chunk and the count goes on
  std::vector<hsr::StreamBeat> no_last = beats;
  const int per_chunk = hsr::chunk_beats(enc.chunks[0].bits);
  no_last[size_t(per_chunk - 1)].last = false;
  hsr::ReceivedStream cut = hsr::receive_stream(build, {cfg}, no_last);
  record(cut.frames[0].complete && cut.frames[0].chunks[0].damaged && !cut.frames[0].chunks[1].damaged,
         "a missing tlast damages its chunk only");

  // a lost chunk, then the next frame: short frame
  std::vector<hsr::StreamBeat> short_frame(beats.begin() + per_chunk, beats.end());
  short_frame[0].user = true;
  short_frame.insert(short_frame.end(), beats.begin(), beats.end());
  hsr::ReceivedStream lost = hsr::receive_stream(build, {cfg, cfg}, short_frame);
  record(lost.status == hsr::kStatusShortFrame && !lost.frames[0].complete &&
             lost.frames[0].chunks.size() == enc.chunks.size() - 1 && lost.frames[1].complete,
         "a lost chunk gives SHORT_FRAME at the next frame start");

  // chunks after the last one and before the first frame start
  std::vector<hsr::StreamBeat> extra = beats;
  extra.insert(extra.end(), beats.begin() + 1, beats.begin() + per_chunk);
  record(hsr::receive_stream(build, {cfg}, extra).status == hsr::kStatusExtraChunks, "extra chunks after the frame");
  std::vector<hsr::StreamBeat> early(beats.begin() + 1, beats.begin() + per_chunk);
  early.insert(early.end(), beats.begin(), beats.end());
  const hsr::ReceivedStream before = hsr::receive_stream(build, {cfg}, early);
  record(before.status == hsr::kStatusExtraChunks && before.frames[0].complete, "chunks before the first start");

  // pixel beats
  const int per_line = 576 / build.pixels_per_beat;
  std::vector<hsr::PixelBeat> pixels;
  for (int y = 0; y < 4; ++y)
    for (int b = 0; b < per_line; ++b) {
      hsr::PixelBeat beat;
      for (int i = 0; i < build.pixels_per_beat; ++i)
        beat.pixels.push_back(frame.pix[size_t(y) * 576 + size_t(b * build.pixels_per_beat + i)]);
      beat.user = y == 0 && b == 0;
      beat.last = b == per_line - 1;
      pixels.push_back(beat);
    }
  const hsr::RepairedInput intact = hsr::repair_input(build, {cfg}, pixels);
  record(intact.status == 0 && intact.frames.size() == 1 && intact.frames[0].lines == 4 &&
             intact.frames[0].source.pix == frame.pix && hsr::repaired_chunks(intact.frames[0]).size() == 8,
         "a clean pixel stream is taken as sent");

  std::vector<hsr::PixelBeat> short_line = pixels;
  short_line.erase(short_line.begin() + per_line + 10, short_line.begin() + 2 * per_line);
  short_line[size_t(per_line + 9)].last = true;
  const hsr::RepairedInput shortened = hsr::repair_input(build, {cfg}, short_line);
  const uint64_t last_pixel = frame.pix[size_t(576 + 10 * build.pixels_per_beat - 1)];
  record(shortened.status == hsr::kStatusShortLine && shortened.frames[0].lines == 4 &&
             shortened.frames[0].source.pix[576 + 575] == last_pixel &&
             shortened.frames[0].source.pix[2 * 576] == frame.pix[2 * 576],
         "a short line is completed with its last pixel");

  std::vector<hsr::PixelBeat> long_line = pixels;
  long_line[size_t(per_line - 1)].last = false;
  long_line.insert(long_line.begin() + per_line, pixels.begin() + per_line, pixels.begin() + 2 * per_line);
  const hsr::RepairedInput lengthened = hsr::repair_input(build, {cfg}, long_line);
  record(lengthened.status == hsr::kStatusLongLine && lengthened.frames[0].source.pix == frame.pix,
         "a long line is cut and its extra beats dropped up to tlast");

  std::vector<hsr::PixelBeat> early_start(pixels.begin(), pixels.begin() + per_line + 5);
  early_start.insert(early_start.end(), pixels.begin(), pixels.end());
  const hsr::RepairedInput restarted = hsr::repair_input(build, {cfg, cfg}, early_start);
  record(restarted.status == hsr::kStatusEarlySof && restarted.frames.size() == 2 &&
             restarted.frames[0].lines == 2 && restarted.frames[1].lines == 4 &&
             hsr::repaired_chunks(restarted.frames[0]).size() == 4,
         "an early frame start ends the frame after the cut line");

  std::vector<hsr::PixelBeat> stray(pixels.begin() + 1, pixels.begin() + per_line);
  stray.insert(stray.end(), pixels.begin(), pixels.end());
  stray.insert(stray.end(), pixels.begin() + 1, pixels.begin() + 3);
  record(hsr::repair_input(build, {cfg}, stray).status == hsr::kStatusExtraLines, "beats without a frame start");
}

// CHUNK CRC
void flip_bit(hsr::Chunk& chunk, uint32_t bit) { chunk.bytes[bit >> 3] ^= uint8_t(0x80 >> (bit & 7)); }

void write_field(hsr::Chunk& chunk, uint32_t value) {
  for (int j = 0; j < 32; ++j) {
    const uint32_t bit = chunk.bits - 32 + uint32_t(j);
    chunk.bytes[bit >> 3] = uint8_t((chunk.bytes[bit >> 3] & ~(0x80 >> (bit & 7))) |
                                    ((value >> (31 - j) & 1) << (7 - (bit & 7))));
  }
}

void test_crc() {
  const char* check = "123456789";
  record(hsr::crc32c(reinterpret_cast<const uint8_t*>(check), 9) == 0xE3069283u, "CRC-32C check value");

  // the example of the bitstream note: B(L) = 2304, line 1, slice 2, byte k holds k
  hsr::Chunk example;
  example.line = 1;
  example.slice = 2;
  example.bits = 2304;
  example.bytes.resize(288);
  for (int k = 0; k < 284; ++k) example.bytes[size_t(k)] = uint8_t(k);
  const uint32_t example_crc = hsr::chunk_crc(example);
  std::printf("CRC example: B(L) 2304, line 1, slice 2, byte k = k: 0x%08X\n", example_crc);
  record(example_crc == serial_chunk_crc(example), "CRC example against the serial CRC");
  record(example_crc == 0xE298E6E4u, "CRC example value of the bitstream note");

  // field positions against beat boundaries, the field bits themselves never in the message
  std::mt19937 rng(31);
  bool same = true;
  for (uint32_t bits : {2304u, 2305u, 2335u, 2336u, 2559u, 2320u, 2290u, 4097u}) {
    for (int trial = 0; trial < 20; ++trial) {
      hsr::Chunk chunk;
      chunk.line = int(rng() % 4000);
      chunk.slice = int(rng() % 8);
      chunk.bits = bits;
      chunk.bytes.resize((bits + 7) / 8);
      for (uint8_t& byte : chunk.bytes) byte = uint8_t(rng());
      if (bits % 8) chunk.bytes.back() &= uint8_t(0xff00 >> (bits % 8));
      const uint32_t crc = hsr::chunk_crc(chunk);
      same = same && crc == serial_chunk_crc(chunk);
      write_field(chunk, ~crc);
      same = same && hsr::chunk_crc(chunk) == crc && hsr::chunk_crc_field(chunk) == ~crc;
    }
  }
  record(same, "CRC over whole beats with the field and the bits past B(L) as zero");

  // a frame with CRC: every single flip in bits 0 .. B(L) - 1 is a CRC failure of its chunk
  hsr::Config cfg = geometry(hsr::Config::defaults(8, false, 135), 296, 2, 3, 6);
  const hsr::Frame frame = make_image(kText, 592, 6, 8, 41);
  const hsr::EncodeResult enc = hsr::encode(cfg, frame);
  int flagged = 0, contained = 0, trials = 300;
  for (int trial = 0; trial < trials; ++trial) {
    std::vector<hsr::Chunk> chunks = enc.chunks;
    const size_t victim = rng() % chunks.size();
    const uint32_t bit = rng() % chunks[victim].bits;
    flip_bit(chunks[victim], bit);
    const hsr::DecodeResult dec = hsr::decode(cfg, chunks);
    const int line = chunks[victim].line, slice = chunks[victim].slice, row = line / cfg.slice_height;
    flagged += dec.crc_failures.size() == 1 && dec.crc_failures[0].line == line && dec.crc_failures[0].slice == slice &&
               dec.slice_error_rows[size_t(row * 2 + slice)];
    bool inside = true;
    for (size_t r = 0; r < dec.slice_error_rows.size(); ++r)
      inside = inside && (dec.slice_error_rows[r] == (r == size_t(row * 2 + slice)));
    for (int y = 0; y < 6; ++y)
      for (int x = 0; x < 592; ++x) {
        const bool affected = y / cfg.slice_height == row && y >= line && x / 296 == slice;
        const size_t i = size_t(y) * 592 + size_t(x);
        if (!affected) inside = inside && dec.decoded.pix[i] == enc.decoded.pix[i];
        else if (y > line && dec.faults.size() == 1 && dec.faults[0].reason == "CRC mismatch")
          inside = inside && dec.decoded.pix[i] == 0;
      }
    contained += inside;
  }
  record(flagged == trials, "every single flip is a CRC failure", std::to_string(flagged) + " of " + std::to_string(trials));
  record(contained == trials, "a CRC failure stays in its slice row", std::to_string(contained) + " of " + std::to_string(trials));

  // a flip in the field: CRC mismatch, the line decoded exactly, fill after it
  {
    std::vector<hsr::Chunk> chunks = enc.chunks;
    flip_bit(chunks[2], chunks[2].bits - 5);
    const hsr::DecodeResult dec = hsr::decode(cfg, chunks);
    record(dec.crc_failures.size() == 1 && dec.faults.size() == 1 && dec.faults[0].reason == "CRC mismatch" &&
               dec.faults[0].line == 2 && dec.faults[0].group == 0,
           "a flip in the CRC field is a CRC failure only");
  }

  // a one bit just below the field, with a CRC that covers it: padding error, no CRC failure
  {
    std::vector<hsr::Chunk> chunks = enc.chunks;
    hsr::Chunk& chunk = chunks[3];
    flip_bit(chunk, chunk.bits - 33);
    write_field(chunk, hsr::chunk_crc(chunk));
    const hsr::DecodeResult dec = hsr::decode(cfg, chunks);
    record(dec.crc_failures.empty() && dec.faults.size() == 1 &&
               dec.faults[0].reason == "one bit between the last word and B(L)" && dec.faults[0].line == 1,
           "a one bit just below the field is a padding error");
  }

  // a lost chunk: every later chunk sits at another seed
  {
    std::vector<hsr::Chunk> chunks = enc.chunks;
    chunks.erase(chunks.begin() + 3);
    for (size_t c = 3; c < chunks.size(); ++c) {
      chunks[c].line = int(c) / 2;
      chunks[c].slice = int(c) % 2;
    }
    const hsr::DecodeResult dec = hsr::decode(cfg, chunks);
    record(dec.crc_failures.size() == chunks.size() - 3, "a lost chunk fails the CRC of every later chunk");
  }

  // CRC_EN off: no field, no check
  {
    hsr::Config off = cfg;
    off.crc_en = false;
    const hsr::EncodeResult plain = hsr::encode(off, frame);
    std::vector<hsr::Chunk> chunks = plain.chunks;
    const hsr::DecodeResult with_check = hsr::decode(cfg, chunks);
    const hsr::DecodeResult without = hsr::decode(off, chunks);
    record(!with_check.crc_failures.empty() && without.crc_failures.empty() && without.faults.empty(),
           "chunks without the field fail the check only where CRC_EN is set");
  }

  // frame-start checks with the field
  struct Width {
    int depth;
    bool ycbcr;
    int large, small;
  };
  const Width widths[] = {{8, false, 288, 288}, {8, true, 288, 288}, {10, false, 288, 288},
                          {10, true, 288, 288}, {12, false, 296, 294}, {12, true, 288, 288}};
  bool minimum = true;
  for (const Width& row : widths) {
    for (const hsr::Build& build : {hsr::kLargeBuild, hsr::kSmallBuild}) {
      hsr::Config c = geometry(hsr::Config::defaults(row.depth, row.ycbcr, 128), 0, 1, 1, 1);
      const int least = build.num_slices == 8 ? row.large : row.small;
      c.slice_width = least;
      minimum = minimum && c.refusal(build) == 0;
      c.slice_width = least - build.pixels_per_beat;
      minimum = minimum && (c.refusal(build) & hsr::kRefuseWidth) != 0;
      c.crc_en = false;
      c.slice_width = 288;
      minimum = minimum && c.refusal(build) == 0;
    }
  }
  record(minimum, "minimum widths with CRC_EN");
  hsr::Config offset = hsr::Config::defaults(8, false, 128);
  offset.init_offset = hsr::flush_bound(offset) + 18;
  const bool lowest = offset.refusal() == 0 && offset.init_offset == 303 + 32 + 18;
  offset.init_offset -= 1;
  record(lowest && offset.refusal() == hsr::kRefuseRateModel, "initial offset check with f + 32");
  hsr::Config rate = hsr::Config::defaults(8, false, 100);
  record(rate.refusal() == hsr::kRefuseRate, "a rate out of range is reported alone with CRC_EN");
}

// QUALITY
void report_psnr() {
  std::printf("PSNR (RGB domain), W960 x 2 slices, 16 lines:\n");
  std::printf("  %-9s %12s %12s\n", "image", "8b @ 8bpp", "10b @ 10bpp");
  for (int image = 0; image < kImageCount; ++image) {
    double value[2];
    for (int pass = 0; pass < 2; ++pass) {
      const int depth = pass == 0 ? 8 : 10;
      hsr::Config cfg = geometry(hsr::Config::defaults(depth, false, depth * 16), 960, 2, 8, 16);
      cfg.pq_en = image == kDarkText;
      const hsr::Frame frame = make_image(Image(image), 1920, 16, depth, 77);
      const Outcome out = round_trip(cfg, frame);
      record(out.ok, "psnr " + describe(cfg, Image(image)), out.detail);
      value[pass] = out.ok ? psnr(frame, out.encoded.decoded, depth) : 0.0;
    }
    std::printf("  %-9s %12.2f %12.2f\n", kImageName[image], value[0], value[1]);
  }
}

}  // namespace

int main() {
  const auto start = std::chrono::steady_clock::now();
  test_tables();
  test_matrix();
  long coarse_groups = 0, stuffing = 0, modes[4] = {0, 0, 0, 0};
  test_wide_and_tight(coarse_groups, stuffing, modes);
  record(coarse_groups > 0, "tight models force coarse groups");
  record(stuffing > 0, "stuffing occurs");
  record(modes[hsr::kModeBp] > 0 && modes[hsr::kModeIch] > 0 && modes[hsr::kModeDpcm] > 0,
         "every coded mode occurs");
  std::printf("wide/tight: DPCM %ld BP %ld ICH %ld coarse %ld (+%ld tight), stuffing %ld bits\n", modes[0],
              modes[1], modes[2], modes[3], coarse_groups, stuffing);
  test_random_registers();
  test_errors();
  test_stream_handling();
  test_crc();
  report_psnr();
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("%.1f s\n%d passed, %d failed\n", seconds, passed, failed);
  return failed == 0 ? 0 : 1;
}
