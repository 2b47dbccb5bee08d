#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "bench_core.h"
#include "hsr_model.h"
#include "registers.h"
#include "signals.h"

namespace tb {

// Behavioural blocks with the ports of hsr_enc and hsr_dec, built on the
// model. They code a whole frame at its end, so only the checks of the bench
// are exercised, never the timing targets. A fault can be planted to show that
// the checks fire.
struct StandInFaults {
  long chunk_beat = -1;  // flip a data bit of this encoder output beat
  long pixel_beat = -1;  // flip a sample bit of this decoder output beat
  long input_stall = -1;  // encoder input ready low for one cycle after this many beats
  long pixel_gap = -1;    // decoder output valid low for one cycle before this beat
  long chunk_short = -1;  // this encoder chunk loses its last kept byte
};

template <int PixelsPerBeat>
class StandInRegisters {
 public:
  CData clk = 0, rst_n = 0, irq = 0;
  CData link_clk = 0, link_rst_n = 0;  // used when the block's RTL has link_clk
  CData psel = 0, penable = 0, pwrite = 0, pstrb = 0, pprot = 0, pready = 0, pslverr = 0;
  SData paddr = 0;
  IData pwdata = 0, prdata = 0;

 protected:
  StandInRegisters(uint32_t id, const hsr::Build& build) : id_(id), build_(build) {}

  bool rising() {
    const bool edge = clk && !last_clk_;
    last_clk_ = clk;
    return edge;
  }

  bool link_rising() {
    const bool edge = link_clk && !last_link_clk_;
    last_link_clk_ = link_clk;
    return edge;
  }

  void apb_outputs() {
    pready = psel && penable;
    const bool mapped = paddr <= kCrcErr || (paddr >= kFormat && paddr < 0x0C0);
    pslverr = psel && penable && !mapped;
    prdata = psel && mapped ? read(paddr) : 0;
    irq = (status_ & irq_enable_) != 0;
  }

  void apb_clock() {
    if (!(psel && penable && pwrite)) return;
    if (paddr == kCtrl) enabled_ = pwdata & 1;
    else if (paddr == kStatus) status_ &= ~pwdata;
    else if (paddr == kIrqEnable) irq_enable_ = pwdata & 0x3f;
    else if (paddr >= kFormat) staging_[paddr] = pwdata;
  }

  uint32_t read(uint32_t address) const {
    switch (address) {
      case kId: return id_;
      case kVersion:
        return (id_ == kEncoderId ? kEncoderLinkClock : kDecoderLinkClock) ? kLinkClockVersion : kVersionValue;
      case kBuild: return build_register(build_);
      case kCtrl: return enabled_;
      case kStatus: return status_;
      case kIrqEnable: return irq_enable_;
      case kIrqPending: return status_ & irq_enable_;
      case kFrameCount: return frame_count_;
      case kSliceErr:
      case kCfgRefusal:
      case kCrcErr: return 0;
      default: {
        auto found = staging_.find(address);
        return found == staging_.end() ? 0 : found->second;
      }
    }
  }

  void reset_registers() {
    enabled_ = 0;
    status_ = 0;
    irq_enable_ = 0;
    frame_count_ = 0;
  }

  uint32_t id_;
  hsr::Build build_;
  bool last_clk_ = false, last_link_clk_ = false;
  uint32_t enabled_ = 0, status_ = 0, irq_enable_ = 0, frame_count_ = 0;
  std::map<uint32_t, uint32_t> staging_;
};

template <int PixelsPerBeat>
class StandInEncoder : public StandInRegisters<PixelsPerBeat> {
  using Base = StandInRegisters<PixelsPerBeat>;

 public:
  CData s_axis_tvalid = 0, s_axis_tready = 0, s_axis_tuser = 0, s_axis_tlast = 0;
  VlWide<(36 * PixelsPerBeat + 31) / 32> s_axis_tdata;
  CData m_axis_tvalid = 0, m_axis_tready = 0, m_axis_tlast = 0, m_axis_tuser = 0;
  IData m_axis_tkeep = 0;
  VlWide<8> m_axis_tdata;

  StandInEncoder(const hsr::Build& build, const StandInFaults& faults)
      : Base(kEncoderId, build), faults_(faults) {}

  // With a link clock the chunk stream moves on its edges and a link reset drops the frame's chunks.
  void eval() {
    const bool edge = this->rising();
    const bool link_edge = kEncoderLinkClock ? this->link_rising() : edge;
    const bool link_reset = kEncoderLinkClock && !this->link_rst_n;
    if (!this->rst_n) {
      this->reset_registers();
      pixels_.clear();
      out_.clear();
    } else {
      if (link_edge && !link_reset) send();
      if (edge) clock();
    }
    if (link_reset) out_.clear();
    this->apb_outputs();
    s_axis_tready = this->enabled_ && !stall_;
    m_axis_tvalid = !out_.empty();
    const ChunkBeat beat = out_.empty() ? ChunkBeat() : out_.front();
    write_words(m_axis_tdata, beat.data);
    m_axis_tkeep = beat.keep;
    m_axis_tlast = beat.last;
    m_axis_tuser = beat.user;
  }

 private:
  void send() {
    if (!(m_axis_tvalid && m_axis_tready)) return;
    out_.pop_front();
    if (out_.empty()) {
      ++this->frame_count_;
      this->status_ |= kFrameDone;
    }
  }

  void clock() {
    const bool take = s_axis_tvalid && s_axis_tready;
    stall_ = take && ++accepted_ == faults_.input_stall;
    if (take) {
      if (s_axis_tuser) {
        config_ = config_from_registers(this->staging_);
        pixels_.clear();
      }
      for (int i = 0; i < PixelsPerBeat; ++i) pixels_.push_back(get_bits(s_axis_tdata, 36 * i, 36));
      const size_t frame_pixels = size_t(config_.slices) * config_.slice_width * config_.frame_height;
      if (pixels_.size() == frame_pixels) code_frame();
    }
    this->apb_clock();
  }

  void code_frame() {
    hsr::Frame frame;
    frame.width = config_.slices * config_.slice_width;
    frame.height = config_.frame_height;
    frame.pix = pixels_;
    const hsr::EncodeResult result = hsr::encode(config_, frame);
    bool first = true;
    for (hsr::Chunk chunk : result.chunks) {
      if (chunks_sent_++ == faults_.chunk_short) chunk.bytes.pop_back();
      const int beats = hsr::chunk_beats(chunk.bits);
      for (int j = 0; j < beats; ++j) {
        ChunkBeat beat;
        for (int lane = 0; lane < 32; ++lane) {
          const size_t index = size_t(32 * j + lane);
          if (index >= chunk.bytes.size()) continue;
          beat.keep |= 1u << lane;
          beat.data[lane >> 2] |= uint32_t(chunk.bytes[index]) << (8 * (lane & 3));
        }
        beat.last = j == beats - 1;
        beat.user = first;
        first = false;
        if (sent_++ == faults_.chunk_beat) beat.data[0] ^= 1u << 7;
        out_.push_back(beat);
      }
    }
    pixels_.clear();
  }

  StandInFaults faults_;
  hsr::Config config_;
  std::vector<uint64_t> pixels_;
  std::deque<ChunkBeat> out_;
  long sent_ = 0, chunks_sent_ = 0, accepted_ = 0;
  bool stall_ = false;
};

template <int PixelsPerBeat>
class StandInDecoder : public StandInRegisters<PixelsPerBeat> {
  using Base = StandInRegisters<PixelsPerBeat>;

 public:
  CData s_axis_tvalid = 0, s_axis_tready = 0, s_axis_tuser = 0, s_axis_tlast = 0;
  IData s_axis_tkeep = 0;
  VlWide<8> s_axis_tdata;
  CData m_axis_tvalid = 0, m_axis_tready = 0, m_axis_tuser = 0, m_axis_tlast = 0;
  VlWide<(36 * PixelsPerBeat + 31) / 32> m_axis_tdata;

  StandInDecoder(const hsr::Build& build, const StandInFaults& faults)
      : Base(kDecoderId, build), faults_(faults) {}

  void eval() {
    const bool edge = this->rising();
    const bool link_edge = kDecoderLinkClock ? this->link_rising() : edge;
    const bool link_reset = kDecoderLinkClock && !this->link_rst_n;
    if (!this->rst_n) {
      this->reset_registers();
      chunks_.clear();
      out_.clear();
    } else {
      if (edge) send();
      if (link_edge && !link_reset && s_axis_tvalid && s_axis_tready) take_beat();
      if (edge) this->apb_clock();
    }
    if (link_reset) chunks_.clear();
    this->apb_outputs();
    s_axis_tready = this->enabled_ && !link_reset;
    m_axis_tvalid = !out_.empty() && !gap_;
    const Beat beat = out_.empty() ? Beat() : out_.front();
    for (int i = 0; i < PixelsPerBeat; ++i)
      set_bits(m_axis_tdata, 36 * i, 36, beat.pixels.empty() ? 0 : beat.pixels[i]);
    m_axis_tuser = beat.user;
    m_axis_tlast = beat.last;
  }

 private:
  struct Beat {
    std::vector<uint64_t> pixels;
    bool user = false, last = false;
  };

  void send() {
    gap_ = false;
    if (m_axis_tvalid && m_axis_tready) {
      out_.pop_front();
      gap_ = ++delivered_ == faults_.pixel_gap;
      if (out_.empty()) {
        ++this->frame_count_;
        this->status_ |= kFrameDone;
      }
    }
  }

  void take_beat() {
    if (s_axis_tuser) {
      config_ = config_from_registers(this->staging_);
      chunks_.clear();
      current_.bytes.clear();
    }
    for (int lane = 0; lane < 32; ++lane)
      if (s_axis_tkeep >> lane & 1) current_.bytes.push_back(uint8_t(get_bits(s_axis_tdata, 8 * lane, 8)));
    if (!s_axis_tlast) return;
    const int index = int(chunks_.size());
    current_.line = index / config_.slices;
    current_.slice = index % config_.slices;
    current_.bits = hsr::line_budget(config_, current_.line % config_.slice_height);
    chunks_.push_back(current_);
    current_ = hsr::Chunk();
    if (int(chunks_.size()) == config_.slices * config_.frame_height) decode_frame();
  }

  void decode_frame() {
    const hsr::DecodeResult result = hsr::decode(config_, chunks_);
    const int width = result.decoded.width;
    for (int y = 0; y < result.decoded.height; ++y)
      for (int x = 0; x < width; x += PixelsPerBeat) {
        Beat beat;
        for (int i = 0; i < PixelsPerBeat; ++i) beat.pixels.push_back(result.decoded.pix[size_t(y) * width + x + i]);
        beat.user = y == 0 && x == 0;
        beat.last = x + PixelsPerBeat == width;
        if (sent_++ == faults_.pixel_beat) beat.pixels[0] ^= 1;
        out_.push_back(beat);
      }
    chunks_.clear();
  }

  StandInFaults faults_;
  hsr::Config config_;
  std::vector<hsr::Chunk> chunks_;
  hsr::Chunk current_;
  std::deque<Beat> out_;
  long sent_ = 0, delivered_ = 0;
  bool gap_ = false;
};

}  // namespace tb
