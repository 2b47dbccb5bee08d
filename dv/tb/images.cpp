#include "images.h"

#include <sys/wait.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <random>
#include <sstream>
#include <stdexcept>

namespace tb {

namespace {

struct Rgb {
  int r, g, b;
};

uint64_t pack(const Rgb& colour) {
  return uint64_t(colour.r) | uint64_t(colour.g) << 12 | uint64_t(colour.b) << 24;
}

class Canvas {
 public:
  Canvas(int width, int height, int bit_depth)
      : width_(width), height_(height), top_((1 << bit_depth) - 1), pixels_(size_t(width) * height) {}

  // Colours are given at 8 bits and scaled to the depth.
  Rgb scale(int r, int g, int b) const {
    return {r * top_ / 255, g * top_ / 255, b * top_ / 255};
  }

  void set(int x, int y, const Rgb& colour) {
    if (x < 0 || y < 0 || x >= width_ || y >= height_) return;
    pixels_[size_t(y) * width_ + x] = colour;
  }

  void fill(int x0, int y0, int x1, int y1, const Rgb& colour) {
    for (int y = y0; y < y1; ++y)
      for (int x = x0; x < x1; ++x) set(x, y, colour);
  }

  void frame_box(int x0, int y0, int x1, int y1, const Rgb& colour) {
    fill(x0, y0, x1, y0 + 1, colour);
    fill(x0, y1 - 1, x1, y1, colour);
    fill(x0, y0, x0 + 1, y1, colour);
    fill(x1 - 1, y0, x1, y1, colour);
  }

  void line(int x0, int y0, int x1, int y1, int thickness, const Rgb& colour) {
    const int steps = std::max(std::abs(x1 - x0), std::abs(y1 - y0));
    for (int i = 0; i <= steps; ++i) {
      const int x = steps ? x0 + (x1 - x0) * i / steps : x0;
      const int y = steps ? y0 + (y1 - y0) * i / steps : y0;
      fill(x, y, x + thickness, y + thickness, colour);
    }
  }

  int width() const { return width_; }
  int height() const { return height_; }
  int top() const { return top_; }
  const std::vector<Rgb>& pixels() const { return pixels_; }
  std::vector<Rgb>& pixels() { return pixels_; }

 private:
  int width_, height_, top_;
  std::vector<Rgb> pixels_;
};

// GLYPH STROKES
void draw_glyphs(Canvas& canvas, std::mt19937& random, const std::vector<Rgb>& inks, int cell_w,
                 int cell_h) {
  std::uniform_int_distribution<int> coin(0, 99);
  for (int top = 1; top + cell_h <= canvas.height() + cell_h / 2; top += cell_h + 2) {
    for (int left = 2; left + cell_w <= canvas.width(); left += cell_w + 1) {
      if (coin(random) < 12) continue;
      const Rgb& ink = inks[random() % inks.size()];
      const int strokes = 2 + int(random() % 3);
      for (int s = 0; s < strokes; ++s) {
        const int x0 = left + int(random() % cell_w), y0 = top + int(random() % cell_h);
        switch (random() % 4) {
          case 0: canvas.line(left, y0, left + cell_w - 2, y0, 1, ink); break;
          case 1: canvas.line(x0, top, x0, top + cell_h - 1, 1 + int(random() % 2), ink); break;
          case 2: canvas.line(left, top + cell_h - 1, left + cell_w - 2, top, 1, ink); break;
          default: canvas.line(left, top, left + cell_w - 2, top + cell_h - 1, 1, ink); break;
        }
      }
    }
  }
}

void make_text(Canvas& canvas, std::mt19937& random) {
  canvas.fill(0, 0, canvas.width(), canvas.height(), canvas.scale(250, 250, 245));
  draw_glyphs(canvas, random, {canvas.scale(20, 20, 30)}, 6, 9);
}

void make_ui(Canvas& canvas, std::mt19937& random) {
  canvas.fill(0, 0, canvas.width(), canvas.height(), canvas.scale(45, 48, 54));
  const std::vector<Rgb> panels = {canvas.scale(230, 230, 230), canvas.scale(60, 120, 200),
                                   canvas.scale(250, 250, 250), canvas.scale(36, 38, 42)};
  int y = 0;
  while (y < canvas.height()) {
    const int panel_h = 6 + int(random() % 24);
    int x = 0;
    while (x < canvas.width()) {
      const int panel_w = 40 + int(random() % 200);
      const Rgb& colour = panels[random() % panels.size()];
      canvas.fill(x + 1, y + 1, x + panel_w - 1, y + panel_h - 1, colour);
      canvas.frame_box(x, y, x + panel_w, y + panel_h, canvas.scale(120, 120, 128));
      // icons
      for (int icon_x = x + 4; icon_x + 12 < x + panel_w && icon_x < x + 60; icon_x += 16) {
        const Rgb icon = canvas.scale(int(random() % 256), int(random() % 256), int(random() % 256));
        canvas.fill(icon_x, y + 2, icon_x + 12, y + std::min(panel_h - 2, 14), icon);
        canvas.line(icon_x + 2, y + 3, icon_x + 9, y + std::min(panel_h - 3, 12), 1,
                    canvas.scale(255, 255, 255));
      }
      x += panel_w;
    }
    y += panel_h;
  }
}

// PQ code values of a dark background and of dim and bright text, at 10 bits.
void make_pq_text(Canvas& canvas, std::mt19937& random) {
  const int scale = canvas.top() + 1;
  auto level = [&](int code10) { return code10 * scale / 1024; };
  canvas.fill(0, 0, canvas.width(), canvas.height(), {level(64), level(66), level(70)});
  for (int y = 0; y < canvas.height(); ++y)
    for (int x = 0; x < canvas.width(); ++x)
      if (random() % 16 == 0) canvas.set(x, y, {level(64 + int(random() % 4)), level(66), level(70)});
  draw_glyphs(canvas, random,
              {{level(769), level(769), level(769)}, {level(520), level(520), level(510)},
               {level(300), level(310), level(300)}, {level(860), level(700), level(420)}},
              7, 10);
}

void make_gradient(Canvas& canvas) {
  const int top = canvas.top();
  for (int y = 0; y < canvas.height(); ++y)
    for (int x = 0; x < canvas.width(); ++x) {
      const int along = int(int64_t(top) * x / std::max(1, canvas.width() - 1));
      const int down = int(int64_t(top) * y / std::max(1, canvas.height() - 1));
      canvas.set(x, y, {along, (along + down) / 2, top - along});
    }
}

void make_noise(Canvas& canvas, std::mt19937& random) {
  for (Rgb& pixel : canvas.pixels()) {
    const uint32_t bits = random();
    pixel = {int(bits & canvas.top()), int((bits >> 10) & canvas.top()),
             int((random() >> 4) & canvas.top())};
  }
}

// Samples within a sixth of the top of the range, a quarter of them at the top.
void make_near_white(Canvas& canvas, std::mt19937& random) {
  const int top = canvas.top(), spread = top / 6 + 1;
  auto sample = [&]() { return random() % 4 == 0 ? top : top - int(random() % uint32_t(spread)); };
  for (Rgb& pixel : canvas.pixels()) pixel = {sample(), sample(), sample()};
}

// Runs of corners of the colour cube, each sample moved up to an eighth of the range inward.
void make_saturated(Canvas& canvas, std::mt19937& random) {
  const int top = canvas.top(), spread = top / 8 + 1;
  auto sample = [&](bool high) {
    const int inward = int(random() % uint32_t(spread));
    return high ? top - inward : inward;
  };
  int corner = 0, run = 0;
  for (Rgb& pixel : canvas.pixels()) {
    if (run-- == 0) {
      corner = int(random() % 8);
      run = 2 + int(random() % 6);
    }
    pixel = {sample(corner & 1), sample(corner & 2), sample(corner & 4)};
  }
}

// Forty colours cycled so that no colour comes back within 32 distinct ones.
void make_ich_thrash(Canvas& canvas, std::mt19937& random) {
  std::vector<Rgb> palette;
  for (int i = 0; i < 40; ++i)
    palette.push_back(canvas.scale(int(random() % 256), int(random() % 256), int(random() % 256)));
  for (int y = 0; y < canvas.height(); ++y)
    for (int x = 0; x < canvas.width(); ++x) canvas.set(x, y, palette[(x + 7 * y) % palette.size()]);
}

// Smooth shading with detail at every scale, the 1/f spectrum of a photograph, and a grain of a
// few codes. The colour channels share most of their structure, as they do in camera images.
void make_natural(Canvas& canvas, std::mt19937& random) {
  const int width = canvas.width(), height = canvas.height(), top = canvas.top();
  std::vector<double> light(size_t(width) * height, 0.0), tint_red(light.size(), 0.0), tint_blue(light.size(), 0.0);
  auto add_octave = [&](std::vector<double>& field, int cell, double amplitude) {
    const int columns = width / cell + 2, rows = height / cell + 2;
    std::vector<double> lattice(size_t(columns) * rows);
    for (double& value : lattice) value = amplitude * (double(random() % 2001) / 1000.0 - 1.0);
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x) {
        const int i = x / cell, j = y / cell;
        double u = double(x % cell) / cell, v = double(y % cell) / cell;
        u = u * u * (3 - 2 * u);
        v = v * v * (3 - 2 * v);
        auto at = [&](int a, int b) { return lattice[size_t(b) * columns + a]; };
        const double upper = at(i, j) * (1 - u) + at(i + 1, j) * u;
        const double lower = at(i, j + 1) * (1 - u) + at(i + 1, j + 1) * u;
        field[size_t(y) * width + x] += upper * (1 - v) + lower * v;
      }
  };
  for (int cell = 256, octave = 0; cell >= 2; cell /= 2, ++octave) {
    const double amplitude = 0.28 / double(1 << octave);
    add_octave(light, cell, amplitude);
    add_octave(tint_red, cell, 0.3 * amplitude);
    add_octave(tint_blue, cell, 0.3 * amplitude);
  }
  const int grain = std::max(1, top / 128);
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      const size_t i = size_t(y) * width + x;
      const double level = 0.5 + light[i];
      auto sample = [&](double value) {
        const int code = int(std::lround(value * top)) + int(random() % uint32_t(2 * grain + 1)) - grain;
        return std::clamp(code, 0, top);
      };
      canvas.set(x, y, {sample(level + tint_red[i]), sample(level), sample(level + tint_blue[i])});
    }
}

// SLICE-ALIGNED CONTENT
void make_flat(Canvas& canvas) {
  canvas.fill(0, 0, canvas.width(), canvas.height(), canvas.scale(128, 128, 128));
}

// Noise over the left half of every slice and flat grey over the right half,
// so that each chunk spends most of its bits early.
void make_front_loaded(Canvas& canvas, std::mt19937& random, int slice_width) {
  make_noise(canvas, random);
  const Rgb grey = canvas.scale(128, 128, 128);
  for (int left = 0; left < canvas.width(); left += slice_width)
    canvas.fill(left + slice_width / 2, 0, left + slice_width, canvas.height(), grey);
}

// Text with a stroke in the first columns of every slice on every line.
void make_edge_text(Canvas& canvas, std::mt19937& random, int slice_width) {
  make_text(canvas, random);
  const std::vector<Rgb> inks = {canvas.scale(20, 20, 30), canvas.scale(200, 30, 40),
                                 canvas.scale(30, 150, 60)};
  for (int left = 0; left < canvas.width(); left += slice_width)
    for (int y = 0; y < canvas.height(); ++y) {
      const int run = 1 + int(random() % 5);
      const Rgb& ink = inks[random() % inks.size()];
      canvas.fill(left, y, left + run, y + 1, ink);
      if (random() % 2) canvas.set(left + run + 1, y, ink);
    }
}

// Line starts that BP codes best with an offset reaching past the slice's left edge. Each line
// of a slice takes one of the offsets 1, 2, 4, 5, 7 and 8, the only ones that the offset ranking
// can pick there, and its group copies the pixels that offset reads, with a small error on the
// pixels that every offset reads alike. The other pixels of the first three groups are random.
void make_bp_edge(Canvas& canvas, std::mt19937& random, int slice_width) {
  make_gradient(canvas);
  const int targets[6][2] = {{0, 1}, {0, 2}, {1, 4}, {1, 5}, {2, 7}, {2, 8}};  // group, offset
  auto component = [&](int base) { return std::clamp(base + int(random() % 9) - 4, 0, 255); };
  for (int left = 0; left < canvas.width(); left += slice_width)
    for (int y = 0; y < canvas.height(); ++y) {
      const int group = targets[(y + left / slice_width) % 6][0];
      const int offset = targets[(y + left / slice_width) % 6][1];
      int start[9][3];
      for (auto& pixel : start)
        for (int& value : pixel) value = int(random() % 256);
      for (int x = std::max(3 * group, 1); x < 3 * group + 3; ++x)
        for (int k = 0; k < 3; ++k) {
          const int source = start[std::max(x - offset, 0)][k];
          start[x][k] = x >= offset ? source : component(source);
        }
      for (int x = 0; x < 9; ++x) canvas.set(left + x, y, canvas.scale(start[x][0], start[x][1], start[x][2]));
    }
}

// Runs of seven, eight or nine random colours repeated along each slice line from x = 9 on, so
// that BP codes a run best with the offset of its period and never reads past the left edge.
// Each run starts with new colours, which only the run's own period predicts.
void make_bp_far(Canvas& canvas, std::mt19937& random, int slice_width) {
  make_gradient(canvas);
  for (int left = 0; left < canvas.width(); left += slice_width)
    for (int y = 0; y < canvas.height(); ++y) {
      int turn = y + left / slice_width;
      for (int x = 9; x < slice_width;) {
        const int period = 7 + turn++ % 3;
        const int length = std::min(slice_width - x, 4 * period + int(random() % uint32_t(3 * period)));
        std::vector<Rgb> colours;
        for (int i = 0; i < period; ++i)
          colours.push_back(canvas.scale(int(random() % 256), int(random() % 256), int(random() % 256)));
        for (int i = 0; i < length; ++i) canvas.set(left + x + i, y, colours[size_t(i % period)]);
        x += length;
      }
    }
}

// A ramp whose slice lines end in twelve random colours: six in groups G - 4
// and G - 3, then six new ones in the last two groups. The next line starts
// with the first six and then the new ones. Group 0 of a line addresses the
// colour history without the last two groups of the line before, so an
// update applied too early moves every index it uses.
void make_line_colours(Canvas& canvas, std::mt19937& random, int slice_width) {
  make_gradient(canvas);
  const int groups = (slice_width + 2) / 3;
  const int tail = 3 * (groups - 4);
  for (int left = 0; left < canvas.width(); left += slice_width) {
    std::vector<Rgb> previous;
    for (int y = 0; y < canvas.height(); ++y) {
      std::vector<Rgb> colours;
      for (int i = 0; i < 12; ++i)
        colours.push_back(canvas.scale(int(random() % 256), int(random() % 256), int(random() % 256)));
      for (size_t i = 0; i < previous.size(); ++i) canvas.set(left + int(i), y, previous[i]);
      for (int x = tail; x < slice_width; ++x) canvas.set(left + x, y, colours[(x - tail) % 12]);
      previous = colours;
    }
  }
}

// Line 0 natural. On the later lines every slice starts with one flat colour and ends in a tail of
// tail_pixels(y), white noise or a second flat colour, so that the words of each line's last groups
// follow the line.
void make_line_tails(Canvas& canvas, std::mt19937& random, int slice_width,
                     const std::function<int(int)>& tail_pixels, const std::function<bool(int)>& noise_tail) {
  make_natural(canvas, random);
  const Rgb head = canvas.scale(96, 140, 72), flat_tail = canvas.scale(200, 180, 150);
  for (int y = 1; y < canvas.height(); ++y)
    for (int left = 0; left < canvas.width(); left += slice_width) {
      const int tail_start = left + slice_width - tail_pixels(y);
      canvas.fill(left, y, tail_start, y + 1, head);
      for (int x = tail_start; x < left + slice_width; ++x) {
        const uint32_t bits = random();
        canvas.set(x, y, noise_tail(y) ? Rgb{int(bits & canvas.top()), int((bits >> 12) & canvas.top()),
                                             int((random() >> 4) & canvas.top())}
                                       : flat_tail);
      }
    }
}

// RENDERED IMAGES
std::vector<uint8_t> run_capture(const std::string& command, size_t expected) {
  FILE* pipe = popen(command.c_str(), "r");
  if (!pipe) throw std::runtime_error("cannot start: " + command);
  std::vector<uint8_t> data(expected);
  const size_t got = fread(data.data(), 1, expected, pipe);
  const int status = pclose(pipe);
  if (status != 0 || got != expected) {
    std::ostringstream message;
    message << "ffmpeg render failed (exit status " << status << ", " << got << " of " << expected
            << " bytes): " << command;
    throw std::runtime_error(message.str());
  }
  return data;
}

void render(Canvas& canvas, const std::string& kind, int bit_depth) {
  const int width = canvas.width(), height = canvas.height();
  const size_t pixels = size_t(width) * height;
  std::ostringstream command;
  command << "ffmpeg -nostdin -v error -f lavfi -i '" << kind << "=size=" << width << "x" << height
          << ":rate=1' -frames:v 1 -f rawvideo -pix_fmt "
          << (bit_depth == 8 ? "rgb24" : bit_depth == 10 ? "gbrp10le" : "gbrp12le") << " -";

  if (bit_depth == 8) {
    const std::vector<uint8_t> data = run_capture(command.str(), pixels * 3);
    for (size_t i = 0; i < pixels; ++i)
      canvas.pixels()[i] = {data[3 * i], data[3 * i + 1], data[3 * i + 2]};
    return;
  }

  // planes G, B, R, little-endian 16-bit words
  const std::vector<uint8_t> data = run_capture(command.str(), pixels * 6);
  auto sample = [&](int plane, size_t i) {
    const size_t at = 2 * (plane * pixels + i);
    return int(data[at] | data[at + 1] << 8) & canvas.top();
  };
  for (size_t i = 0; i < pixels; ++i) canvas.pixels()[i] = {sample(2, i), sample(0, i), sample(1, i)};
}

Rgb to_ycbcr(const Rgb& rgb, int top) {
  const int mid = (top + 1) / 2;
  const int y = (54 * rgb.r + 183 * rgb.g + 19 * rgb.b + 128) >> 8;
  const int cb = mid + ((-29 * rgb.r - 99 * rgb.g + 128 * rgb.b + 128 * 256) >> 8) - 128;
  const int cr = mid + ((128 * rgb.r - 116 * rgb.g - 12 * rgb.b + 128 * 256) >> 8) - 128;
  return {std::clamp(y, 0, top), std::clamp(cb, 0, top), std::clamp(cr, 0, top)};
}

// RAW FILES FOR FFMPEG
void write_raw(const hsr::Frame& frame, int bit_depth, const std::string& path) {
  std::ofstream out(path, std::ios::binary);
  if (!out) throw std::runtime_error("cannot write " + path);
  const int mask = (1 << bit_depth) - 1;
  const size_t pixels = frame.pix.size();
  auto field = [&](size_t i, int k) { return int(frame.pix[i] >> (12 * k)) & mask; };
  if (bit_depth == 8) {
    std::vector<uint8_t> data(pixels * 3);
    for (size_t i = 0; i < pixels; ++i)
      for (int k = 0; k < 3; ++k) data[3 * i + k] = uint8_t(field(i, k));
    out.write(reinterpret_cast<const char*>(data.data()), std::streamsize(data.size()));
  } else {
    const int order[3] = {1, 2, 0};  // planes G, B, R
    std::vector<uint8_t> data(pixels * 6);
    for (int plane = 0; plane < 3; ++plane)
      for (size_t i = 0; i < pixels; ++i) {
        const int value = field(i, order[plane]);
        data[2 * (plane * pixels + i)] = uint8_t(value);
        data[2 * (plane * pixels + i) + 1] = uint8_t(value >> 8);
      }
    out.write(reinterpret_cast<const char*>(data.data()), std::streamsize(data.size()));
  }
  if (!out) throw std::runtime_error("short write to " + path);
}

double parse_value(const std::string& text, const std::string& key) {
  const size_t at = text.find(" " + key + ":");
  if (at == std::string::npos) throw std::runtime_error("ffmpeg psnr: no field " + key);
  const size_t begin = at + key.size() + 2;
  const std::string value = text.substr(begin, text.find(' ', begin) - begin);
  if (value.rfind("inf", 0) == 0) return INFINITY;
  return std::stod(value);
}

double to_psnr(double squared_error, double count, int top) {
  if (squared_error == 0) return INFINITY;
  return 10.0 * std::log10(double(top) * top * count / squared_error);
}

}  // namespace

bool is_rendered(const std::string& kind) {
  return kind == "testsrc2" || kind == "smptehdbars" || kind == "mandelbrot";
}

const std::vector<std::string>& generated_kinds() {
  static const std::vector<std::string> kinds = {"text",     "ui",    "pq_text",
                                                 "gradient", "noise", "ich_thrash"};
  return kinds;
}

hsr::Frame make_image(const ImageSpec& spec, int width, int height, int bit_depth, bool ycbcr) {
  Canvas canvas(width, height, bit_depth);
  std::mt19937 random(spec.seed);
  const int slice = spec.slice_width > 0 ? spec.slice_width : width;
  if (spec.kind == "text") make_text(canvas, random);
  else if (spec.kind == "ui") make_ui(canvas, random);
  else if (spec.kind == "pq_text") make_pq_text(canvas, random);
  else if (spec.kind == "gradient") make_gradient(canvas);
  else if (spec.kind == "noise") make_noise(canvas, random);
  else if (spec.kind == "ich_thrash") make_ich_thrash(canvas, random);
  else if (spec.kind == "near_white") make_near_white(canvas, random);
  else if (spec.kind == "saturated") make_saturated(canvas, random);
  else if (spec.kind == "flat") make_flat(canvas);
  else if (spec.kind == "front_loaded") make_front_loaded(canvas, random, slice);
  else if (spec.kind == "edge_text") make_edge_text(canvas, random, slice);
  else if (spec.kind == "bp_edge") make_bp_edge(canvas, random, slice);
  else if (spec.kind == "bp_far") make_bp_far(canvas, random, slice);
  else if (spec.kind == "line_colours") make_line_colours(canvas, random, slice);
  else if (spec.kind == "natural") make_natural(canvas, random);
  else if (spec.kind == "noise_tail")
    make_line_tails(canvas, random, slice, [&](int) { return 3 * slice / 8; }, [](int) { return true; });
  else if (spec.kind == "tail_alternate")
    make_line_tails(
        canvas, random, slice, [&](int y) { return slice * (2 + (y - 1) / 2 % 3) / 8; },
        [](int y) { return y % 2 == 1; });
  else if (is_rendered(spec.kind)) render(canvas, spec.kind, bit_depth);
  else throw std::invalid_argument("unknown image kind " + spec.kind);

  hsr::Frame frame;
  frame.width = width;
  frame.height = height;
  frame.pix.reserve(canvas.pixels().size());
  for (const Rgb& pixel : canvas.pixels())
    frame.pix.push_back(pack(ycbcr ? to_ycbcr(pixel, canvas.top()) : pixel));
  return frame;
}

void add_upper_junk(hsr::Frame& frame, int bit_depth, uint32_t seed) {
  if (bit_depth >= 12) return;
  std::mt19937 random(seed);
  uint64_t junk_mask = 0;
  for (int k = 0; k < 3; ++k) junk_mask |= uint64_t(0xfff & ~((1 << bit_depth) - 1)) << (12 * k);
  for (uint64_t& pixel : frame.pix) pixel |= (uint64_t(random()) << 32 | random()) & junk_mask;
}

Psnr psnr(const hsr::Frame& source, const hsr::Frame& decoded, int bit_depth) {
  const int mask = (1 << bit_depth) - 1;
  double squared[3] = {0, 0, 0};
  for (size_t i = 0; i < source.pix.size(); ++i)
    for (int k = 0; k < 3; ++k) {
      const double error = double(int(source.pix[i] >> (12 * k)) & mask) -
                           double(int(decoded.pix[i] >> (12 * k)) & mask);
      squared[k] += error * error;
    }
  Psnr result;
  const double count = double(source.pix.size());
  for (int k = 0; k < 3; ++k) result.component[k] = to_psnr(squared[k], count, mask);
  result.average = to_psnr(squared[0] + squared[1] + squared[2], 3 * count, mask);
  return result;
}

Psnr ffmpeg_psnr(const hsr::Frame& source, const hsr::Frame& decoded, int bit_depth,
                 const std::string& workdir) {
  const std::string source_path = workdir + "/source.raw";
  const std::string decoded_path = workdir + "/decoded.raw";
  const std::string log_path = workdir + "/ffmpeg_psnr.log";
  write_raw(source, bit_depth, source_path);
  write_raw(decoded, bit_depth, decoded_path);

  const std::string format = bit_depth == 8 ? "rgb24" : bit_depth == 10 ? "gbrp10le" : "gbrp12le";
  std::ostringstream size;
  size << source.width << "x" << source.height;
  const std::string input = " -f rawvideo -pix_fmt " + format + " -s " + size.str() + " -i ";
  const std::string command = "ffmpeg -nostdin -hide_banner -loglevel info" + input + decoded_path +
                              input + source_path + " -lavfi psnr -f null - 2> " + log_path;
  const int status = std::system(command.c_str());
  if (status != 0) throw std::runtime_error("ffmpeg psnr failed: " + command);

  std::ifstream log(log_path);
  std::string text, line;
  while (std::getline(log, line))
    if (line.find("PSNR r:") != std::string::npos) text = line;
  if (text.empty()) throw std::runtime_error("ffmpeg psnr: no summary line in " + log_path);
  text += " ";

  Psnr result;
  result.component[0] = parse_value(text, "r");
  result.component[1] = parse_value(text, "g");
  result.component[2] = parse_value(text, "b");
  result.average = parse_value(text, "average");
  return result;
}

}  // namespace tb
