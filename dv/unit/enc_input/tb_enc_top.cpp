#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vhsr_enc.h"
#include "hsr_model.h"
#include "input_reference.h"
#include "verilated.h"

namespace {

// The whole encoder on a damaged pixel stream. The repaired lines of each frame, as the
// reference takes them, are coded by the model, and the chunk stream must match it.
struct ChunkBeat {
  uint32_t data[8];
  uint32_t keep;
  bool last, user;
};

class TopBench {
 public:
  explicit TopBench(uint32_t seed) : random_(seed) {
    // Flops start at one, so that the synchronized reset sees a falling edge at once and every
    // flop is cleared before the first clock edge, as in silicon. This bench counts output beats
    // from time zero; the top-level testbench covers random start states.
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(1);
    top_ = std::make_unique<Vhsr_enc>(context_.get());
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~TopBench() { top_->final(); }

  Reference ref;
  int ready_percent = 70;
  int valid_percent = 80;

  void cycle() {
    if (!presented_ && !stream_.empty() && int(random_() % 100) < valid_percent) presented_ = true;
    top_->s_axis_tvalid = presented_;
    if (presented_) {
      const InBeat& beat = stream_.front();
      for (int p = 0; p < kBeat; p++) put_field(top_->s_axis_tdata, 36 * p, 36, beat.pix[p]);
      top_->s_axis_tuser = beat.user;
      top_->s_axis_tlast = beat.last;
    }
    top_->m_axis_tready = int(random_() % 100) < ready_percent;
    top_->eval();

    const bool in_taken = top_->s_axis_tvalid && top_->s_axis_tready;
    if (top_->m_axis_tvalid && top_->m_axis_tready) {
      ChunkBeat beat{};
      for (int word = 0; word < 8; word++) beat.data[word] = top_->m_axis_tdata[word];
      beat.keep = top_->m_axis_tkeep;
      beat.last = top_->m_axis_tlast;
      beat.user = top_->m_axis_tuser;
      out_.push_back(beat);
    }
    apb_ready_ = top_->pready;
    apb_rdata_ = top_->prdata;

    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    now_++;
    if (in_taken) {
      stream_.pop_front();
      presented_ = false;
    }
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
  }

  uint32_t apb(bool write, uint32_t address, uint32_t data = 0) {
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = write;
    top_->paddr = address;
    top_->pwdata = data;
    top_->pstrb = 0xF;
    cycle();
    top_->penable = 1;
    for (int waited = 0; waited < 100; waited++) {
      cycle();
      if (apb_ready_) break;
    }
    CHECK(apb_ready_, "APB access to 0x%03x never completed", address);
    top_->psel = 0;
    top_->penable = 0;
    return apb_rdata_;
  }

  void write_config(const Config& cfg) {
    apb(true, kFormat, 0x30u | uint32_t(cfg.depth_code) | (cfg.ycbcr ? 4u : 0u));
    apb(true, kGeometry, uint32_t(cfg.slices) | (uint32_t(cfg.width) << 16));
    apb(true, kHeight, uint32_t(cfg.slice_height) | (uint32_t(cfg.frame_height) << 16));
    apb(true, kRate, uint32_t(cfg.bpp_x16));
    apb(true, kRcModel, uint32_t(cfg.model_size) | (uint32_t(cfg.init_offset) << 16));
  }

  void open() {
    for (int i = 0; i < 4; i++) cycle();
    top_->rst_n = 1;
    for (int i = 0; i < 4; i++) cycle();
    apb(true, kCtrl, 1);
  }

  InBeat random_beat(bool user, bool last) {
    InBeat beat;
    for (int p = 0; p < kBeat; p++) beat.pix.push_back(mix(random_()) & kPixelMask);
    beat.user = user;
    beat.last = last;
    return beat;
  }

  void send(const InBeat& beat, const Config& frame_config) {
    ref.beat(beat, frame_config);
    stream_.push_back(beat);
    if (trace_) {
      std::printf("beat %zu user %d last %d -> frames %zu cuts %ld events %ld %ld %ld %ld %ld\n", sent_++,
                  beat.user, beat.last, ref.frames.size(), ref.cuts, ref.events[1], ref.events[2],
                  ref.events[3], ref.events[4], ref.events[5]);
    }
  }
  bool trace_ = false;
  size_t sent_ = 0;

  void wait_stream() {
    long waited = 0;
    while (!stream_.empty() && waited++ < kTimeout) cycle();
    CHECK(stream_.empty(), "cycle %ld: the pixel stream stopped with %zu beats left", now_,
          stream_.size());
  }

  // Codes every frame with the model and compares the whole chunk stream.
  void check_end() {
    std::vector<ChunkBeat> expected;
    for (const FrameOut& frame : ref.frames) append_frame(frame, expected);
    long waited = 0;
    while (out_.size() < expected.size() && waited++ < 50 * kTimeout) cycle();
    for (int i = 0; i < 2000; i++) cycle();
    CHECK(out_.size() == expected.size(), "%zu chunk beats sent, expected %zu", out_.size(),
          expected.size());
    for (size_t i = 0; i < std::min(out_.size(), expected.size()); i++) {
      const ChunkBeat& got = out_[i];
      const ChunkBeat& want = expected[i];
      bool same = got.keep == want.keep && got.last == want.last && got.user == want.user;
      for (int word = 0; word < 8; word++) same = same && got.data[word] == want.data[word];
      CHECK(same, "chunk beat %zu of %zu differs (keep 0x%08x last %d user %d, expected 0x%08x %d %d)",
            i, expected.size(), got.keep, got.last, got.user, want.keep, want.last, want.user);
    }
    const uint32_t count = apb(false, kFrameCount);
    CHECK(count == ref.frames.size(), "FRAME_COUNT %u, expected %zu", count, ref.frames.size());
    const uint32_t status = apb(false, kStatus) & 0x3E;
    CHECK(status == (ref.sticky & 0x3E), "STATUS 0x%02x, expected 0x%02x", status,
          ref.sticky & 0x3E);
  }

  long now() const { return now_; }
  size_t beats_compared() const { return out_.size(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhsr_enc> top_;
  std::mt19937 random_;
  long now_ = 0;
  std::deque<InBeat> stream_;
  bool presented_ = false;
  bool apb_ready_ = false;
  uint32_t apb_rdata_ = 0;
  std::vector<ChunkBeat> out_;

  // A frame cut inside a slice row is coded as whole rows, of which its own lines are kept:
  // a line depends only on the lines above it in its row.
  static void append_frame(const FrameOut& frame, std::vector<ChunkBeat>& expected) {
    const Config& cfg = frame.config;
    hsr::Config model;
    model.bit_depth = cfg.depth_code == 1 ? 10 : cfg.depth_code == 2 ? 12 : 8;
    model.crc_en = false;  // FORMAT is written with CRC_EN clear
    model.ycbcr = cfg.ycbcr;
    model.slices = cfg.slices;
    model.slice_width = cfg.width;
    model.slice_height = cfg.slice_height;
    model.bpp_x16 = cfg.bpp_x16;
    model.model_size = cfg.model_size;
    model.init_offset = cfg.init_offset;
    const int rows = (frame.lines + cfg.slice_height - 1) / cfg.slice_height;
    model.frame_height = rows * cfg.slice_height;
    hsr::Frame source;
    source.width = cfg.slices * cfg.width;
    source.height = model.frame_height;
    source.pix = frame.pix;
    source.pix.resize(size_t(source.width) * source.height, 0);
    const hsr::EncodeResult result = hsr::encode(model, source);
    const size_t chunks = size_t(frame.lines) * cfg.slices;
    for (size_t c = 0; c < chunks; c++) {
      const hsr::Chunk& chunk = result.chunks[c];
      const int beats = hsr::chunk_beats(chunk.bits);
      const uint32_t bytes = (chunk.bits + 7) / 8;
      for (int j = 0; j < beats; j++) {
        ChunkBeat beat{};
        for (int lane = 0; lane < 32; lane++) {
          const uint32_t index = 32 * j + lane;
          if (index >= bytes) continue;
          beat.keep |= 1u << lane;
          beat.data[lane >> 2] |= uint32_t(chunk.bytes[index]) << (8 * (lane & 3));
        }
        beat.last = j == beats - 1;
        beat.user = c == 0 && j == 0;
        expected.push_back(beat);
      }
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int frames = 12;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = uint32_t(std::atoi(argv[i] + 6));
    if (!std::strncmp(argv[i], "+frames=", 8)) frames = std::atoi(argv[i] + 8);
  }
  std::mt19937 random(seed);
  TopBench bench(seed * 7 + 1);
  bench.trace_ = std::getenv("TB_TRACE") != nullptr;
  bench.ready_percent = 40 + int(random() % 61);
  bench.valid_percent = 50 + int(random() % 51);
  bench.open();

  for (int f = 0; f < frames; f++) {
    const bool refused = random() % 6 == 0;
    const Config cfg = refused ? refused_config(random) : random_config(random);
    const bool cut = f != frames - 1 && random() % 4 == 0;
    bench.write_config(cfg);
    send_frame(bench, random, cfg, cut, random() % 6 == 0);
    bench.wait_stream();
  }
  while (bench.ref.frame_open()) {
    const int per_line = bench.ref.beats_per_line();
    for (int i = 0; i < per_line; i++) bench.send(bench.random_beat(false, i == per_line - 1), Config{});
  }
  bench.wait_stream();
  bench.check_end();

  if (errors) {
    std::printf("FAIL  enc_top seed %u (%d errors)\n", seed, errors);
    return 1;
  }
  std::printf("PASS  enc_top %dx%d seed %u: %zu frames, %ld cut, %zu chunk beats bit-exact against the "
              "model in %ld cycles\n",
              kSlices, kBeat, seed, bench.ref.frames.size(), bench.ref.cuts, bench.beats_compared(),
              bench.now());
  return 0;
}
