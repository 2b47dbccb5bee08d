#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_enc_input.h"
#include "hsr_regs.h"
#include "input_reference.h"
#include "verilated.h"

namespace {
// CHUNKS
// Chunk (frame, line, slice) has a length and contents drawn from its position, so the
// rate buffer model and the expected stream agree without sharing state.

int chunk_length(int frame, int line, int slice) {
  return 200 + int(mix(uint64_t(frame) * 7919 + line * 131 + slice) % 1400);
}

uint32_t chunk_word(int frame, int line, int slice, int word) {
  return uint32_t(mix((uint64_t(frame) << 40) ^ (uint64_t(line) << 24) ^ (slice << 16) ^ word));
}

// Word of a beat with the chunk bits from the budget on cleared. Chunk bit i is tdata bit
// 8 x (i / 8 mod 32) + 7 - i mod 8 of beat i / 256.
uint32_t chunk_beat_word(int frame, int line, int slice, int beat, int word) {
  const int bits = chunk_length(frame, line, slice);
  uint32_t value = chunk_word(frame, line, slice, beat * 8 + word);
  for (int bit = 0; bit < 32; bit++) {
    const int tdata_bit = 32 * word + bit;
    const int index = beat * kBusBits + 8 * (tdata_bit / 8) + 7 - tdata_bit % 8;
    if (index >= bits) value &= ~(1u << bit);
  }
  return value;
}

struct OutBeat {
  uint32_t data[8];
  uint32_t keep;
  bool last, user;
};

// CRC-32C, reflected, over whole beats from tdata bit 0 up, as the chunk CRC is defined.
uint32_t chunk_crc(const std::vector<OutBeat>& beats, uint32_t seed) {
  uint32_t crc = ~seed;
  for (const OutBeat& beat : beats) {
    for (int bit = 0; bit < kBusBits; bit++) {
      const uint32_t data = (beat.data[bit / 32] >> (bit % 32)) & 1;
      crc = ((crc ^ data) & 1) ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
    }
  }
  return ~crc;
}

// Chunk bit i is tdata bit 8 x (i / 8 mod 32) + 7 - i mod 8 of beat i / 256.
void put_chunk_bit(std::vector<OutBeat>& beats, int index, uint32_t value) {
  const int bit = 8 * ((index % kBusBits) / 8) + 7 - index % 8;
  uint32_t& word = beats[index / kBusBits].data[bit / 32];
  word = (word & ~(1u << (bit % 32))) | (value << (bit % 32));
}

std::vector<OutBeat> chunk_beats(int frame, int line, int slice, bool frame_first, bool crc_en) {
  const int bits = chunk_length(frame, line, slice);
  const int beats = (bits + kBusBits - 1) / kBusBits;
  std::vector<OutBeat> out;
  for (int beat = 0; beat < beats; beat++) {
    OutBeat b{};
    for (int word = 0; word < 8; word++) b.data[word] = chunk_beat_word(frame, line, slice, beat, word);
    const int bytes = std::min(32, (bits - beat * kBusBits + 7) / 8);
    b.keep = bytes == 32 ? 0xFFFFFFFFu : (uint32_t(1) << bytes) - 1;
    b.last = beat == beats - 1;
    b.user = frame_first && beat == 0;
    out.push_back(b);
  }
  if (crc_en) {
    for (int i = bits - 32; i < bits; i++) put_chunk_bit(out, i, 0);
    const uint32_t crc = chunk_crc(out, uint32_t(16 * line + slice));
    for (int j = 0; j < 32; j++) put_chunk_bit(out, bits - 32 + j, (crc >> (31 - j)) & 1);
  }
  return out;
}

// BENCH
class Bench {
 public:
  explicit Bench(uint32_t seed) : random_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    top_ = std::make_unique<Vtb_enc_input>(context_.get());
    // rst_n falls after time zero, so that every flop sees its reset edge.
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  Reference ref;
  std::mt19937 random_;
  int fifo_full_percent = 20;
  int ready_percent = 70;
  int valid_percent = 80;
  int chunk_delay = 60;  // cycles from a slice line's last beat to its chunk, at most

  // CYCLE
  // Inputs are set, the grant is formed from beat_req, every handshake is sampled, and
  // the clock rises.
  void cycle() {
    drive_stream();
    for (int s = 0; s < kSlices; s++) {
      const bool full = fifo_full_burst_[s] > 0 || int(random_() % 100) < fifo_full_percent / 4;
      if (fifo_full_burst_[s] > 0) fifo_full_burst_[s]--;
      else if (int(random_() % 1000) < fifo_full_percent) fifo_full_burst_[s] = 1 + random_() % 12;
      put_bit(top_->fifo_full, s, full);
    }
    top_->m_axis_tready = int(random_() % 100) < ready_percent;
    drive_chunks();
    top_->eval();

    uint32_t grant = 0;
    for (int s = 0; s < kSlices; s++) {
      if (get_bit(top_->beat_req, s) && get_bit(top_->chunk_valid, s)) grant |= 1u << s;
    }
    put_field(top_->beat_gnt, 0, kSlices, grant);
    top_->eval();

    const bool in_taken = top_->s_axis_tvalid && top_->s_axis_tready;
    const bool out_taken = top_->m_axis_tvalid && top_->m_axis_tready;
    const uint32_t full_before = uint32_t(get_field(top_->fifo_full, 0, kSlices));
    if (!top_->port_enable) {
      CHECK(!top_->s_axis_tready && !top_->pready && !top_->m_axis_tvalid && !top_->irq,
            "cycle %ld: a port is open before the reset has been released", now_);
    }
    if (out_taken) check_output();
    apb_ready_ = top_->pready;
    apb_rdata_ = top_->prdata;
    apb_error_ = top_->pslverr;

    top_->clk = 1;
    top_->eval();
    now_++;

    if (in_taken) stream_.pop_front();
    stream_presented_ = stream_presented_ && !in_taken;
    retire_grant(grant);
    check_pushes(full_before);
    advance_frames();
    count_events();
    top_->clk = 0;
    top_->eval();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) cycle();
  }

  // APB
  uint32_t apb(bool write, uint32_t address, uint32_t data = 0, uint32_t strobes = 0xF,
               bool error = false) {
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = write;
    top_->paddr = address;
    top_->pwdata = data;
    top_->pstrb = strobes;
    cycle();
    top_->penable = 1;
    long waited = 0;
    for (;;) {
      cycle();
      if (apb_ready_) break;
      CHECK(++waited < 100, "APB access to 0x%03x never completed", address);
      if (waited >= 100) break;
    }
    CHECK(apb_error_ == error, "APB access to 0x%03x completed with pslverr %d", address, apb_error_);
    top_->psel = 0;
    top_->penable = 0;
    return apb_rdata_;
  }

  uint32_t read(uint32_t address) { return apb(false, address); }
  void write(uint32_t address, uint32_t data) { apb(true, address, data); }

  // REGISTER MAP
  // Reset values, writable bits, byte strobes and the addresses outside the map, against
  // the software header. Every register is left at its reset value.
  void check_register_map() {
    struct Reg {
      uint32_t address, reset, mask;
    };
    const uint32_t build = HSR_FIELD_PREP(HSR_BUILD_NUM_SLICES, kSlices) |
                           HSR_FIELD_PREP(HSR_BUILD_PIXELS_PER_BEAT, kBeat) |
                           HSR_FIELD_PREP(HSR_BUILD_MAX_SLICE_WIDTH, kMaxWidth);
    const std::vector<Reg> read_only = {{HSR_ID, HSR_ID_ENCODER, 0},
                                        {HSR_VERSION, HSR_VERSION_VALUE, 0},
                                        {HSR_BUILD, build, 0},
                                        {HSR_IRQ_PENDING, 0, 0},
                                        {HSR_FRAME_COUNT, HSR_FRAME_COUNT_RESET, 0},
                                        {HSR_SLICE_ERR, HSR_SLICE_ERR_RESET, 0},
                                        {HSR_CFG_REFUSAL, HSR_CFG_REFUSAL_RESET, 0},
                                        {HSR_CRC_ERR, HSR_CRC_ERR_RESET, 0}};
    std::vector<Reg> writable = {
        {HSR_CTRL, HSR_CTRL_RESET, HSR_CTRL_ENABLE_MASK | HSR_CTRL_UPDATE_HOLD_MASK},
        {HSR_IRQ_ENABLE, HSR_IRQ_ENABLE_RESET, HSR_ENC_STATUS_MASK},
        {HSR_FORMAT, HSR_FORMAT_RESET,
         HSR_FORMAT_BIT_DEPTH_MASK | HSR_FORMAT_YCBCR_MASK | HSR_FORMAT_PQ_EN_MASK |
             HSR_FORMAT_BP_EN_MASK | HSR_FORMAT_ICH_EN_MASK | HSR_FORMAT_CRC_EN_MASK},
        {HSR_GEOMETRY, HSR_GEOMETRY_RESET, HSR_GEOMETRY_SLICES_MASK | HSR_GEOMETRY_SLICE_WIDTH_MASK},
        {HSR_HEIGHT, HSR_HEIGHT_RESET, HSR_HEIGHT_SLICE_HEIGHT_MASK | HSR_HEIGHT_FRAME_HEIGHT_MASK},
        {HSR_RATE, HSR_RATE_RESET, HSR_RATE_BPP_X16_MASK},
        {HSR_RC_MODEL, HSR_RC_MODEL_RESET, HSR_RC_MODEL_M_MASK | HSR_RC_MODEL_I_MASK},
        {HSR_RC_QP, HSR_RC_QP_RESET,
         HSR_RC_QP_QP_BASE_MASK | HSR_RC_QP_FLAT_DELTA_MASK | HSR_RC_QP_ACT_DELTA_MASK |
             HSR_RC_QP_ACT_TH_MASK | HSR_RC_QP_ICH_SHIFT_MASK},
        {HSR_FLAT, HSR_FLAT_RESET, HSR_FLAT_FLAT_TH_MASK},
        {HSR_RAMP, HSR_RAMP_RESET, HSR_RAMP_RAMP_STEP_MASK},
        {HSR_START_EXTRA, HSR_START_EXTRA_RESET, HSR_START_EXTRA_BITS_MASK},
        {HSR_START_LEVEL, HSR_START_LEVEL_RESET, HSR_START_LEVEL_START_BITS_MASK}};
    const uint32_t rc_th_reset[8] = {HSR_RC_TH_RESET_0, HSR_RC_TH_RESET_1, HSR_RC_TH_RESET_2,
                                     HSR_RC_TH_RESET_3, HSR_RC_TH_RESET_4, HSR_RC_TH_RESET_5,
                                     HSR_RC_TH_RESET_6, HSR_RC_TH_RESET_7};
    const uint32_t rc_ofs_reset[4] = {HSR_RC_OFS_RESET_0, HSR_RC_OFS_RESET_1, HSR_RC_OFS_RESET_2,
                                      HSR_RC_OFS_RESET_3};
    const uint32_t pq_thr_reset[4] = {HSR_PQ_THR_RESET_0, HSR_PQ_THR_RESET_1, HSR_PQ_THR_RESET_2,
                                      HSR_PQ_THR_RESET_3};
    for (uint32_t j = 0; j < HSR_RC_TH_REGS; j++) {
      writable.push_back({HSR_RC_TH(j), rc_th_reset[j],
                          HSR_RC_TH_LO_MASK | (j == 7 ? 0u : HSR_RC_TH_HI_MASK)});
    }
    for (uint32_t j = 0; j < HSR_RC_OFS_REGS; j++) {
      uint32_t mask = 0;
      for (int i = 0; i < 4; i++) mask |= HSR_RC_OFS_MASK(i);
      writable.push_back({HSR_RC_OFS(j), rc_ofs_reset[j], mask});
    }
    for (uint32_t j = 0; j < HSR_PQ_THR_REGS; j++) {
      writable.push_back({HSR_PQ_THR(j), pq_thr_reset[j], HSR_PQ_THR_LO_MASK | HSR_PQ_THR_HI_MASK});
    }

    for (const Reg& reg : read_only) {
      const uint32_t value = read(reg.address);
      CHECK(value == reg.reset, "register 0x%03x reads 0x%08x after reset, expected 0x%08x",
            reg.address, value, reg.reset);
      write(reg.address, ~value);
      CHECK(read(reg.address) == reg.reset, "read-only register 0x%03x changed by a write",
            reg.address);
    }
    for (const Reg& reg : writable) {
      const uint32_t value = read(reg.address);
      CHECK(value == reg.reset, "register 0x%03x reads 0x%08x after reset, expected 0x%08x",
            reg.address, value, reg.reset);
      write(reg.address, 0xFFFFFFFFu);
      uint32_t got = read(reg.address);
      CHECK(got == reg.mask, "register 0x%03x keeps 0x%08x of all ones, expected 0x%08x",
            reg.address, got, reg.mask);
      write(reg.address, 0);
      for (int lane = 0; lane < 4; lane++) {
        apb(true, reg.address, 0xFFFFFFFFu, 1u << lane);
        got = read(reg.address);
        const uint32_t want = reg.mask & (0xFFu << (8 * lane));
        CHECK(got == want, "register 0x%03x byte %d write leaves 0x%08x, expected 0x%08x",
              reg.address, lane, got, want);
        write(reg.address, 0);
      }
      write(reg.address, reg.reset);
    }
    for (uint32_t address = 0; address < 0x1000; address += 4) {
      bool mapped = false;
      for (const Reg& reg : read_only) mapped = mapped || reg.address == address;
      for (const Reg& reg : writable) mapped = mapped || reg.address == address;
      mapped = mapped || address == HSR_STATUS;
      if (mapped) continue;
      if (address > 0x100 && random_() % 8 != 0) continue;
      const uint32_t value = apb(false, address, 0, 0, true);
      CHECK(value == 0, "address 0x%03x outside the map reads 0x%08x", address, value);
      apb(true, address, 0xFFFFFFFFu, 0xF, true);
    }
    // The beat offered since reset may have been taken while CTRL was all ones.
    const uint32_t status = read(HSR_STATUS) & ~HSR_ENC_STATUS_EXTRA_LINES;
    CHECK(status == 0, "STATUS reads 0x%08x after the register walk", status);
  }

  // SAME-CYCLE RULES
  // An EXTRA_LINES event is placed in the access cycle of a STATUS access: a beat without
  // a frame start is taken at once between frames, and its event pulse follows one cycle
  // later. The write of one to the same bit loses, the write to another bit acts, and the
  // read returns the value from before the event.
  uint32_t access_with_event(bool write, uint32_t data) {
    const InBeat beat = random_beat(false, false);
    ref.beat(beat, Config{});
    stream_.push_back(beat);
    stream_presented_ = true;
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = write;
    top_->paddr = kStatus;
    top_->pwdata = data;
    top_->pstrb = 0xF;
    const long before = events_[kExtraLines];
    cycle();
    CHECK(stream_.empty() && events_[kExtraLines] == before + 1,
          "cycle %ld: the extra beat and its event did not land in the access cycle", now_);
    top_->penable = 1;
    cycle();
    CHECK(apb_ready_, "cycle %ld: STATUS access waited", now_);
    top_->psel = 0;
    top_->penable = 0;
    return apb_rdata_;
  }

  void check_same_cycle(const Config& short_frame) {
    const uint32_t extra = 1u << kExtraLines, short_line = 1u << kShortLine;
    // The FIFOs stay free, so that the fill of the short line ends on time.
    const int full_percent = fifo_full_percent;
    fifo_full_percent = 0;
    for (int& burst : fifo_full_burst_) burst = 0;
    send(random_beat(true, false), short_frame);
    send(random_beat(false, true), short_frame);
    wait_stream();
    idle(short_frame.slices * short_frame.width / kBeat + 8);
    CHECK(!ref.frame_open(), "the short frame of the same-cycle check is still open");

    access_with_event(true, extra);
    uint32_t status = read(kStatus) & 0x3E;
    CHECK(status == (extra | short_line),
          "STATUS 0x%02x after a write of one met its own event, expected 0x%02x", status,
          extra | short_line);
    access_with_event(true, short_line);
    status = read(kStatus) & 0x3E;
    CHECK(status == extra, "STATUS 0x%02x after a write of one met another bit's event, expected 0x%02x",
          status, extra);

    write(kStatus, 0x3E);
    status = access_with_event(false, 0) & 0x3E;
    CHECK(status == 0, "STATUS read 0x%02x in the cycle of its event, expected the old 0x00", status);
    status = read(kStatus) & 0x3E;
    CHECK(status == extra, "STATUS 0x%02x after the event, expected 0x%02x", status, extra);
    write(kStatus, 0x3E);
    ref.sticky = 0;
    fifo_full_percent = full_percent;
  }

  void write_config(const Config& cfg) {
    write(kFormat, 0x30u | uint32_t(cfg.depth_code) | (cfg.ycbcr ? 4u : 0u) | (cfg.crc_en ? 0x40u : 0u));
    write(kGeometry, uint32_t(cfg.slices) | (uint32_t(cfg.width) << 16));
    write(kHeight, uint32_t(cfg.slice_height) | (uint32_t(cfg.frame_height) << 16));
    write(kRate, uint32_t(cfg.bpp_x16));
    write(kRcModel, uint32_t(cfg.model_size) | (uint32_t(cfg.init_offset) << 16));
  }

  // RESET
  // A read and a beat are offered from the first cycle after rst_n rises. Neither may
  // complete before the third rising edge has passed.
  void reset_and_open() {
    top_->rst_n = 0;
    idle(4);
    top_->rst_n = 1;
    stream_.push_back(random_beat(false, false));
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = kId;
    top_->pstrb = 0;
    cycle();
    top_->penable = 1;
    int edges = 1;
    while (!apb_ready_) {
      CHECK(stream_.size() == 1, "beat taken at rising edge %d after reset, while disabled", edges);
      cycle();
      edges++;
      CHECK(edges < 20, "the ID read after reset never completed");
      if (edges >= 20) break;
    }
    CHECK(edges >= 4, "APB access completed at rising edge %d after reset", edges);
    CHECK(apb_rdata_ == kIdEncoder, "ID after reset reads 0x%08x", apb_rdata_);
    top_->psel = 0;
    top_->penable = 0;
    check_register_map();
    write(kIrqEnable, 0x3E);
    write(kCtrl, 1);
    // The beat offered since reset is discarded as an extra line.
    ref.beat(stream_.front(), Config{});
    wait_stream();
  }

  // STREAM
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
  }

  void wait_stream() {
    long waited = 0;
    while (!stream_.empty() && waited++ < kTimeout) cycle();
    CHECK(stream_.empty(), "cycle %ld: the pixel stream stopped with %zu beats left", now_,
          stream_.size());
  }

  // Waits until every accepted frame has left on the chunk stream and ended.
  void wait_frames() {
    long waited = 0;
    while ((frames_sent_ < long(ref.frames.size()) || frame_done_count_ < long(ref.frames.size())) &&
           waited++ < kTimeout) {
      cycle();
    }
    CHECK(frames_sent_ == long(ref.frames.size()),
          "%ld of %zu frames sent on the chunk stream, at line %d slice %d of %d lines", frames_sent_,
          ref.frames.size(), out_line_, out_slice_,
          frames_sent_ < long(ref.frames.size()) ? ref.frames[frames_sent_].lines : 0);
    CHECK(frame_done_count_ == long(ref.frames.size()), "%ld FRAME_DONE events for %zu frames",
          frame_done_count_, ref.frames.size());
  }

  // STATUS
  // Bits 1 to 5 are compared with the events so far and cleared. FRAME_DONE is counted.
  void check_status() {
    idle(4);
    const uint32_t status = read(kStatus) & 0x3E;
    CHECK(status == (ref.sticky & 0x3E), "cycle %ld: STATUS 0x%02x, expected 0x%02x", now_, status,
          ref.sticky & 0x3E);
    const uint32_t pending = read(kIrqPending);
    CHECK((pending & 0x3E) == status, "IRQ_PENDING 0x%02x with STATUS 0x%02x and all enabled",
          pending, status);
    idle(2);
    CHECK(top_->irq == (status != 0), "irq %d with STATUS 0x%02x", top_->irq, status);
    const uint32_t refusal_reg = read(kRefusal);
    CHECK(refusal_reg == ref.last_refusal, "CFG_REFUSAL 0x%02x, expected 0x%02x", refusal_reg,
          ref.last_refusal);
    write(kStatus, 0x3E);
    ref.sticky = 0;
    CHECK((read(kStatus) & 0x3E) == 0, "STATUS not cleared by a write of ones");
    for (int e = 1; e < 6; e++) {
      CHECK(events_[e] == ref.events[e], "%s raised %ld times, expected %ld", kEventNames[e],
            events_[e], ref.events[e]);
    }
  }

  void check_end() {
    wait_frames();
    check_status();
    CHECK(cuts_ == ref.cuts, "%ld frames cut short, expected %ld", cuts_, ref.cuts);
    const uint32_t count = read(kFrameCount);
    CHECK(count == ref.frames.size(), "FRAME_COUNT %u, expected %zu", count, ref.frames.size());
    for (int s = 0; s < kSlices; s++) {
      CHECK(ref.slice_beats[s].empty(), "slice %d: %zu expected beats never pushed", s,
            ref.slice_beats[s].size());
    }
  }

  long now() const { return now_; }
  long event_count(int e) const { return events_[e]; }
  long frames_sent() const { return frames_sent_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_enc_input> top_;
  long now_ = 0;
  std::deque<InBeat> stream_;
  bool stream_presented_ = false;
  bool apb_ready_ = false, apb_error_ = false;
  uint32_t apb_rdata_ = 0;
  int fifo_full_burst_[kSlices] = {};
  long events_[6] = {};
  long frame_done_count_ = 0;
  long cuts_ = 0;

  void drive_stream() {
    if (!stream_presented_ && !stream_.empty() && int(random_() % 100) < valid_percent) {
      stream_presented_ = true;
    }
    top_->s_axis_tvalid = stream_presented_;
    if (stream_presented_) {
      const InBeat& beat = stream_.front();
      for (int p = 0; p < kBeat; p++) put_field(top_->s_axis_tdata, 36 * p, 36, beat.pix[p]);
      top_->s_axis_tuser = beat.user;
      top_->s_axis_tlast = beat.last;
    } else {
      top_->s_axis_tuser = random_() & 1;
      top_->s_axis_tlast = random_() & 1;
    }
  }

  void check_pushes(uint32_t full_before) {
    const uint32_t push = uint32_t(get_field(top_->push, 0, kSlices));
    CHECK((push & (push - 1)) == 0, "cycle %ld: beats pushed to several slices", now_);
    CHECK(!top_->push_marks_bad, "cycle %ld: a marker on a middle pixel of a pushed beat", now_);
    for (int s = 0; s < kSlices; s++) {
      if (!((push >> s) & 1)) continue;
      CHECK(!((full_before >> s) & 1), "cycle %ld: beat pushed to slice %d, which was full", now_,
            s);
      if (ref.slice_beats[s].empty()) {
        CHECK(false, "cycle %ld: unexpected beat pushed to slice %d", now_, s);
        continue;
      }
      const PushBeat want = ref.slice_beats[s].front();
      ref.slice_beats[s].pop_front();
      for (int p = 0; p < kBeat; p++) {
        const uint64_t got = get_field(top_->push_pix, 36 * p, 36);
        CHECK(got == want.pix[p], "cycle %ld: slice %d pixel %d is 0x%09llx, expected 0x%09llx",
              now_, s, p, (unsigned long long)got, (unsigned long long)want.pix[p]);
      }
      CHECK(top_->push_frame_first == want.frame_first && top_->push_line_first == want.line_first &&
                top_->push_line_last == want.line_last && top_->push_parity == want.parity,
            "cycle %ld: slice %d markers %d%d%d parity %d, expected %d%d%d parity %d", now_, s,
            top_->push_frame_first, top_->push_line_first, top_->push_line_last, top_->push_parity,
            want.frame_first, want.line_first, want.line_last, want.parity);
      rate_buffer_push(s);
    }
  }

  void count_events() {
    for (int e = 1; e < 6; e++) events_[e] += get_bit(top_->events, e - 1);
    cuts_ += top_->frame_cut;
    if (top_->frame_done) {
      frame_done_count_++;
      CHECK(frames_sent_ >= frame_done_count_,
            "cycle %ld: FRAME_DONE %ld before the frame's last chunk beat", now_, frame_done_count_);
    }
  }

  // RATE BUFFER MODEL
  // A slice line becomes a chunk some cycles after its last beat was pushed.
  struct Chunk {
    int frame, line, beats, next_beat = 0;
    bool first;
    int bank;
    long ready;
  };
  std::deque<Chunk> chunks_[kSlices];
  int push_frame_[kSlices] = {};
  int push_line_[kSlices] = {};
  int frames_seen_ = 0;  // frame-first beats of slice 0
  int returning_slice_ = -1;
  Chunk returning_{};

  void rate_buffer_push(int s) {
    if (top_->push_frame_first) {
      if (s == 0) frames_seen_++;
      push_frame_[s] = frames_seen_ - 1;
      push_line_[s] = 0;
    }
    if (top_->push_line_last) {
      Chunk chunk{};
      chunk.frame = push_frame_[s];
      chunk.line = push_line_[s]++;
      chunk.beats = (chunk_length(chunk.frame, chunk.line, s) + kBusBits - 1) / kBusBits;
      chunk.first = chunk.line == 0;
      chunk.bank = top_->push_parity;
      const long earliest = chunks_[s].empty() ? 0 : chunks_[s].back().ready;
      chunk.ready = std::max(earliest, now_ + 4 + long(random_() % chunk_delay));
      chunks_[s].push_back(chunk);
    }
  }

  void drive_chunks() {
    uint32_t valid = 0;
    for (int s = 0; s < kSlices; s++) {
      const bool ready = !chunks_[s].empty() && chunks_[s].front().ready <= now_;
      if (ready) valid |= 1u << s;
      if (ready) {
        const Chunk& chunk = chunks_[s].front();
        put_field(top_->chunk_bits, 16 * s, 16, chunk_length(chunk.frame, chunk.line, s));
        put_bit(top_->chunk_first, s, chunk.first);
        put_bit(top_->chunk_bank, s, chunk.bank);
      } else {
        put_field(top_->chunk_bits, 16 * s, 16, random_() & 0xFFFF);
        put_bit(top_->chunk_first, s, random_() & 1);
        put_bit(top_->chunk_bank, s, random_() & 1);
      }
    }
    put_field(top_->chunk_valid, 0, kSlices, valid);
    put_field(top_->beat_valid, 0, kSlices, returning_slice_ >= 0 ? 1u << returning_slice_ : 0);
    for (int word = 0; word < 8; word++) {
      uint32_t value = 0;
      if (returning_slice_ >= 0) {
        value = chunk_beat_word(returning_.frame, returning_.line, returning_slice_,
                                returning_.next_beat, word);
      }
      top_->beat_data[word] = value;
    }
  }

  void retire_grant(uint32_t grant) {
    returning_slice_ = -1;
    CHECK((grant & (grant - 1)) == 0, "cycle %ld: beats granted to several slices", now_);
    for (int s = 0; s < kSlices; s++) {
      if (!((grant >> s) & 1)) continue;
      Chunk& chunk = chunks_[s].front();
      returning_slice_ = s;
      returning_ = chunk;
      if (++chunk.next_beat == chunk.beats) chunks_[s].pop_front();
    }
  }

  // CHUNK STREAM
  // The expected stream runs frame by frame, line by line and slice by slice. A frame's
  // line count is known once it has ended, which can come after its last chunk left.
  int out_frame_ = 0, out_line_ = 0, out_slice_ = 0, out_beat_ = 0;
  long frames_sent_ = 0;

  void advance_frames() {
    while (out_frame_ < int(ref.frames.size()) && ref.frames[out_frame_].lines >= 0 &&
           out_line_ == ref.frames[out_frame_].lines && out_slice_ == 0 && out_beat_ == 0) {
      out_frame_++;
      out_line_ = 0;
      frames_sent_++;
    }
  }

  void check_output() {
    advance_frames();
    if (out_frame_ >= int(ref.frames.size())) {
      CHECK(false, "cycle %ld: chunk beat with no frame expected", now_);
      return;
    }
    const FrameOut& frame = ref.frames[out_frame_];
    const std::vector<OutBeat> chunk = chunk_beats(out_frame_, out_line_, out_slice_,
                                                   out_line_ == 0 && out_slice_ == 0, frame.config.crc_en);
    const OutBeat& want = chunk[out_beat_];
    bool same = top_->m_axis_tkeep == want.keep && top_->m_axis_tlast == want.last &&
                top_->m_axis_tuser == want.user;
    for (int word = 0; word < 8; word++) same = same && top_->m_axis_tdata[word] == want.data[word];
    CHECK(same,
          "cycle %ld: frame %d line %d slice %d beat %d differs (keep 0x%08x last %d user %d, "
          "expected 0x%08x %d %d)",
          now_, out_frame_, out_line_, out_slice_, out_beat_, top_->m_axis_tkeep,
          top_->m_axis_tlast, top_->m_axis_tuser, want.keep, want.last, want.user);
    if (++out_beat_ < int(chunk.size())) return;
    out_beat_ = 0;
    if (++out_slice_ < frame.config.slices) return;
    out_slice_ = 0;
    out_line_++;
    CHECK(frame.lines < 0 || out_line_ <= frame.lines, "cycle %ld: frame %d has more than %d lines",
          now_, out_frame_, frame.lines);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int frames = 40;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = uint32_t(std::atoi(argv[i] + 6));
    if (!std::strncmp(argv[i], "+frames=", 8)) frames = std::atoi(argv[i] + 8);
  }
  // The CRC of the expected chunks against the CRC-32C check value.
  {
    std::vector<OutBeat> check(1);
    const char* text = "123456789";
    for (int i = 0; i < 9; i++) check[0].data[i / 4] |= uint32_t(uint8_t(text[i])) << (8 * (i % 4));
    uint32_t crc = ~0u;
    for (int bit = 0; bit < 72; bit++) {
      const uint32_t data = (check[0].data[bit / 32] >> (bit % 32)) & 1;
      crc = ((crc ^ data) & 1) ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
    }
    if (~crc != 0xE3069283u) {
      std::printf("FAIL  enc_input: CRC-32C of \"123456789\" is 0x%08x, expected 0xE3069283\n", ~crc);
      return 1;
    }
  }

  std::mt19937 random(seed);
  Bench bench(seed * 7 + 1);
  bench.fifo_full_percent = int(random() % 40);
  bench.ready_percent = 40 + int(random() % 61);
  bench.valid_percent = 50 + int(random() % 51);
  bench.chunk_delay = seed % 2 ? 60 : 1500;

  bench.reset_and_open();
  bench.check_status();

  for (const Config& cfg : edge_configs()) {
    bench.write_config(cfg);
    send_frame(bench, random, cfg, false, false);
    bench.wait_stream();
    bench.check_status();
  }

  Config short_frame;
  short_frame.slice_height = 1;
  short_frame.frame_height = 1;
  bench.write_config(short_frame);
  bench.check_same_cycle(short_frame);
  bench.check_status();

  for (int f = 0; f < frames; f++) {
    const bool refused = random() % 6 == 0;
    Config cfg = refused ? refused_config(random) : random_config(random);
    cfg.crc_en = random() % 2;
    const bool last = f == frames - 1;
    const bool cut = !last && random() % 5 == 0;
    const bool extra = random() % 6 == 0;
    bench.write_config(cfg);
    send_frame(bench, random, cfg, cut, extra);
    bench.wait_stream();
    bench.check_status();
  }

  // Lines lost in the tail of a line without tlast leave the last frame open, so whole
  // lines follow until it ends.
  while (bench.ref.frame_open()) {
    const int per_line = bench.ref.beats_per_line();
    for (int i = 0; i < per_line; i++) bench.send(bench.random_beat(false, i == per_line - 1), Config{});
  }
  bench.wait_stream();
  bench.check_end();

  if (errors) {
    std::printf("FAIL  enc_input seed %u (%d errors)\n", seed, errors);
    return 1;
  }
  std::printf("PASS  enc_input %dx%d seed %u: %zu frames sent in %ld cycles, events", kSlices, kBeat,
              seed, bench.ref.frames.size(), bench.now());
  for (int e = 1; e < 6; e++) std::printf(" %s %ld", kEventNames[e], bench.event_count(e));
  std::printf(", %ld cut, refusal reasons", bench.ref.cuts);
  for (int bit = 0; bit < 7; bit++) std::printf(" %ld", bench.ref.reason_hits[bit]);
  std::printf("\n");
  return 0;
}
