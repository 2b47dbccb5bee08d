#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_dec_front.h"
#include "verilated.h"
#ifdef TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

bool verbose = false;

constexpr int kEngines = 2;
constexpr int kCoarseCost = 18;
constexpr int kWordBits = 48;
constexpr int kCrcBits = 32;

enum Mode { kDpcm = 0, kBp = 1, kIch = 2, kCoarse = 3 };

struct Config {
  int bd = 8;
  bool ycbcr = false;
  int slices = 1, width = 288, slice_height = 2, frame_height = 4, bpp_x16 = 128;
  int model_size = 8192, init_offset = 6144, qp_base = 5, flat_delta = 4, act_delta = 1,
      act_th = 48, ramp_step = 16, start_extra = 0;
  bool crc_en = false;
  int rc_th[15] = {1024, 2048, 3072, 4096, 4608, 5120, 5376, 5632,
                   5888, 6144, 6400, 6656, 6912, 7168, 7680};
  int rc_ofs[16] = {-8, -6, -4, -3, -2, -1, 0, 0, 0, 1, 2, 3, 4, 5, 6, 8};
  // derived
  int bits[3] = {0, 0, 0};
  int groups = 0, last_pixels = 0, lmax[3] = {0, 0, 0}, worst = 0, flush = 0, qp_max = 0;

  void derive() {
    bits[0] = bd;
    bits[1] = bits[2] = ycbcr ? bd : bd + 1;
    groups = (width + 2) / 3;
    last_pixels = width - 3 * (groups - 1);
    worst = 7;
    flush = 0;
    for (int k = 0; k < 3; k++) {
      int longest = 5 * (bits[k] + 1) + 1;
      worst += longest;
      lmax[k] = std::max(54, longest + (k == 0 ? 7 : 0));
      flush += lmax[k] + 47;
    }
    if (crc_en) flush += kCrcBits;
    qp_max = 2 * bd - 1;
  }
};

struct Record {
  int mode = 0, flat_next = 0, bp_offset = 0, qp = 0;
  int shift[3] = {}, size[3] = {}, pred[3] = {}, res[3][3] = {}, ich[3] = {}, stuff[3] = {},
      elem_len[3] = {};
  int line_first = 0, line_last = 0, row_first = 0, frame_first = 0, parity = 0, error = 0;
};

// Bit sequence, most significant bit of each value first.
struct Bits {
  std::vector<uint8_t> bit;
  void put(uint32_t value, int count) {
    for (int i = count - 1; i >= 0; i--) bit.push_back((value >> i) & 1);
  }
  void ones(int count) {
    for (int i = 0; i < count; i++) bit.push_back(1);
  }
  int size() const { return static_cast<int>(bit.size()); }
};

// Error kinds written into a group.
enum ErrorKind { kNoError = 0, kBadOffset, kBadSize, kBadCoarse };

// A one bit written into the padding of a line: behind the last word, or behind the last
// element of a substream inside its words.
enum PadFault { kNoPadFault = 0, kPadTail, kPadResidue };

struct Chunk {
  int engine = 0;
  uint32_t budget = 0;
  std::vector<uint8_t> bits;  // chunk bits, bit 0 first, exactly budget long
  bool bad_tlast = false;
};

int clampi(int value, int low, int high) { return std::max(low, std::min(high, value)); }

int size_max(int bits, int shift) { return shift == 0 ? bits + 1 : bits - shift + 2; }

int shift_of(int qp, int bits, int k) {
  int raw = (k == 0) ? (qp >> 1) : ((qp + 1) >> 1);
  return std::min(raw, bits - 1);
}

// Writes one slice line as a chunk following the bitstream and rate-model notes, and returns
// the records the decoder front must produce for it.
class LineWriter {
 public:
  LineWriter(const Config& cfg, std::mt19937& rng) : cfg_(cfg), rng_(rng) {}

  // fraction: drain fraction carried from the previous line of the slice row.
  Chunk write(int& fraction, int row_line, bool row_first_line, bool frame_first_line, int parity,
              int error_group, ErrorKind error_kind, int size_cap, std::vector<Record>& out,
              PadFault pad_fault = kNoPadFault, bool* pad_written = nullptr) {
    const int groups = cfg_.groups;
    if (row_first_line) fraction = 0;

    // Drain of every group and the budget.
    std::vector<int> drain(groups), drain_sum(groups);
    int total = 0;
    for (int n = 0; n < groups; n++) {
      int pixels = (n == groups - 1) ? cfg_.last_pixels : 3;
      int t = pixels * cfg_.bpp_x16 + fraction;
      drain[n] = t >> 4;
      fraction = t & 15;
      total += drain[n];
      drain_sum[n] = total;
    }
    const long long wb = static_cast<long long>(cfg_.width) * cfg_.bpp_x16;
    const uint32_t budget =
        static_cast<uint32_t>(((row_line + 1) * wb) / 16 - (row_line * wb) / 16);
    if (static_cast<uint32_t>(total) != budget) {
      std::printf("FAIL: drain sum %d differs from B(L) %u\n", total, budget);
      std::exit(1);
    }

    Bits stream[3];
    std::vector<int> elem_len[3];
    int full_prev2 = cfg_.init_offset, full_prev1 = cfg_.init_offset;
    int con_prev2 = 0, con_prev1 = 0;
    bool prev_coarse = false;
    int flat_flag = 0;
    int last_size[3] = {0, 0, 0}, last_shift[3] = {0, 0, 0};
    bool in_error = false;

    for (int n = 0; n < groups; n++) {
      Record rec;
      // QP of group n from the state after group n - 2.
      int ramp = cfg_.ramp_step * std::max(0, n - groups + 33);
      int effective = full_prev2 + ramp;
      int region = 0;
      for (int k = 0; k < 15; k++) region += (effective >= cfg_.rc_th[k]) ? 1 : 0;
      int act = (con_prev2 >= cfg_.act_th) ? cfg_.act_delta : 0;
      int flat = flat_flag ? cfg_.flat_delta : 0;
      int qp = clampi(cfg_.qp_base + cfg_.rc_ofs[region] + act - flat, 0, cfg_.qp_max);

      // Forced coarse rule.
      int xp = (n == 0) ? 0 : (prev_coarse ? kCoarseCost : cfg_.worst);
      int drain_prev = (n == 0) ? 0 : drain[n - 1];
      int bound_prev = std::max(0, full_prev2 + xp - drain_prev);
      int bound = bound_prev + cfg_.worst - drain[n];
      bool free_group = (bound <= cfg_.model_size) &&
                        (bound + kCoarseCost * (groups - 1 - n) -
                             (static_cast<int>(budget) - drain_sum[n]) <=
                         cfg_.init_offset - cfg_.flush);
      bool coarse = !free_group;

      Bits element[3];
      int mode;
      int flag = 0;
      ErrorKind kind = (n == error_group) ? error_kind : kNoError;
      if (kind == kBadCoarse && !coarse) kind = kBadOffset;
      if (kind != kNoError && coarse) kind = kBadCoarse;
      if (kind != kNoError) in_error = true;

      if (coarse) {
        mode = kCoarse;
        for (int k = 0; k < 3; k++) {
          rec.shift[k] = cfg_.bits[k] - 1;
          rec.size[k] = 2;
          for (int p = 0; p < 3; p++) {
            int value = static_cast<int>(rng_() % 3) - 1;
            rec.res[k][p] = value;
            element[k].put(static_cast<uint32_t>(value) & 3, 2);
          }
        }
        if (kind == kBadCoarse) {
          element[1].bit[2] = 1;
          element[1].bit[3] = 0;
        }
      } else {
        int pick = static_cast<int>(rng_() % 8);
        mode = (pick < 4) ? kDpcm : (pick < 6) ? kBp : kIch;
        if (kind == kBadOffset) mode = kBp;
        if (kind == kBadSize && mode == kIch) mode = kDpcm;
        flag = (n == groups - 1) ? 0 : static_cast<int>(rng_() & 1);
        int shift[3];
        for (int k = 0; k < 3; k++) shift[k] = shift_of(qp, cfg_.bits[k], k);
        if (mode == kDpcm) {
          element[0].put(0, 1);
          element[0].put(flag, 1);
        } else if (mode == kBp) {
          int field = static_cast<int>(rng_() % 9);
          if (kind == kBadOffset) field = 9 + static_cast<int>(rng_() % 7);
          rec.bp_offset = field + 1;
          element[0].put(2, 2);
          element[0].put(field, 4);
          element[0].put(flag, 1);
        } else {
          element[0].put(3, 2);
          element[0].put(flag, 1);
        }
        for (int k = 0; k < 3; k++) rec.shift[k] = shift[k];
        if (mode == kIch) {
          for (int p = 0; p < 3; p++) {
            rec.ich[p] = static_cast<int>(rng_() % 32);
            element[p].put(rec.ich[p], 5);
          }
        } else {
          for (int k = 0; k < 3; k++) {
            int limit = size_max(cfg_.bits[k], shift[k]);
            int pred = clampi(last_size[k] + last_shift[k] - shift[k], 0, limit);
            int size = static_cast<int>(rng_() % (std::min(limit, size_cap) + 1));
            if (kind == kBadSize && k == 1) size = limit + 1;
            int delta = size - pred;
            int ones = (delta >= 0) ? 2 * delta : -2 * delta - 1;
            element[k].ones(ones);
            element[k].put(0, 1);
            rec.size[k] = size;
            rec.pred[k] = pred;
            for (int p = 0; p < 3; p++) {
              int value = 0;
              if (size > 0) {
                int span = 1 << size;
                value = static_cast<int>(rng_() % span) - span / 2;
              }
              rec.res[k][p] = value;
              element[k].put(static_cast<uint32_t>(value) & ((1u << size) - 1), size);
            }
            last_size[k] = size;
            last_shift[k] = shift[k];
          }
        }
      }

      // Fullness and stuffing.
      int content = element[0].size() + element[1].size() + element[2].size();
      int pre = full_prev1 + content - drain[n];
      int stuff = std::max(0, -pre);
      int full = pre + stuff;
      int third = stuff / 3;
      int share[3] = {stuff - 2 * third, third, third};
      for (int s = 0; s < 3; s++) {
        for (int i = 0; i < share[s]; i++) element[s].bit.push_back(0);
        stream[s].bit.insert(stream[s].bit.end(), element[s].bit.begin(), element[s].bit.end());
        elem_len[s].push_back(element[s].size());
        rec.stuff[s] = share[s];
        rec.elem_len[s] = element[s].size();
      }

      rec.mode = mode;
      rec.flat_next = (mode == kCoarse) ? 0 : flag;
      rec.qp = qp;
      rec.line_first = (n == 0);
      rec.line_last = (n == groups - 1);
      rec.row_first = row_first_line;
      rec.frame_first = frame_first_line && n == 0;
      rec.parity = parity;
      rec.error = in_error;
      out.push_back(rec);

      flat_flag = coarse ? 0 : flag;
      prev_coarse = coarse;
      full_prev2 = full_prev1;
      full_prev1 = full;
      con_prev2 = con_prev1;
      con_prev1 = content;
    }

    // Mux words in the request order of the decoder model.
    // With the CRC the coded data ends 32 bits before B(L). The first group that needs a word
    // reaching past that end is a slice error from that group on, unless a planted error stops
    // the line first.
    const size_t coded_end = budget - (cfg_.crc_en ? kCrcBits : 0);
    int past_end_group = -1;
    std::vector<uint8_t> chunk;
    std::vector<size_t> word_start[3];
    int fill[3] = {0, 0, 0};
    size_t pos[3] = {0, 0, 0};
    for (int n = 0; n < groups; n++) {
      for (int s = 0; s < 3; s++) {
        while (fill[s] < cfg_.lmax[s]) {
          if (past_end_group < 0 && chunk.size() + kWordBits > coded_end &&
              (error_group < 0 || n < error_group)) {
            past_end_group = n;
          }
          word_start[s].push_back(chunk.size());
          for (int i = 0; i < kWordBits; i++) {
            size_t at = pos[s] + i;
            chunk.push_back(at < stream[s].bit.size() ? stream[s].bit[at] : 0);
          }
          pos[s] += kWordBits;
          fill[s] += kWordBits;
        }
      }
      for (int s = 0; s < 3; s++) {
        fill[s] -= elem_len[s][n];
        if (fill[s] < 0 && !in_error) {
          std::printf("FAIL: writer fill of substream %d negative at group %d\n", s, n);
          std::exit(1);
        }
      }
    }
    past_end_written_ = past_end_group >= 0;
    if (past_end_written_) {
      in_error = true;
      past_end_lines_++;
      for (int n = past_end_group; n < groups; n++) out[out.size() - groups + n].error = 1;
    }
    if (chunk.size() > budget) {
      if (!in_error) {
        std::printf("FAIL: writer words %zu exceed B(L) %u\n", chunk.size(), budget);
        std::exit(1);
      }
      chunk.resize(budget);
    }
    padding_min_ = std::min(padding_min_, static_cast<long>(budget) - static_cast<long>(chunk.size()));
    const size_t mux_bits = chunk.size();
    chunk.resize(budget, 0);

    if (pad_written) *pad_written = false;
    if (pad_fault == kPadTail && mux_bits < budget && !in_error) {
      chunk[mux_bits + rng_() % (budget - mux_bits)] = 1;
      if (pad_written) *pad_written = true;
    } else if (pad_fault == kPadResidue && !in_error) {
      for (int s = 0; s < 3; s++) {
        if (pos[s] <= stream[s].bit.size()) continue;
        size_t at = stream[s].bit.size() + rng_() % (pos[s] - stream[s].bit.size());
        chunk[word_start[s][at / kWordBits] + at % kWordBits] = 1;
        if (pad_written) *pad_written = true;
        break;
      }
    }
    if (pad_written && *pad_written) out.back().error = 1;

    Chunk result;
    result.budget = budget;
    result.bits = std::move(chunk);
    return result;
  }

  long padding_min() const { return padding_min_; }
  bool past_end_written() const { return past_end_written_; }
  long past_end_lines() const { return past_end_lines_; }

 private:
  const Config& cfg_;
  std::mt19937& rng_;
  long padding_min_ = 1L << 30;
  bool past_end_written_ = false;
  long past_end_lines_ = 0;
};

struct Beat {
  uint32_t data[8] = {};
  uint32_t keep = 0;
  bool last = false, user = false;
};

std::vector<Beat> chunk_beats(const Chunk& chunk, bool frame_start) {
  const uint32_t budget = chunk.budget;
  const uint32_t beats = (budget + 255) / 256;
  const uint32_t bytes = (budget + 7) / 8;
  std::vector<Beat> out(beats);
  for (uint32_t i = 0; i < budget; i++) {
    if (!chunk.bits[i]) continue;
    uint32_t beat = i >> 8, lane = (i & 255) >> 3, bit = 7 - (i & 7);
    uint32_t pos = 8 * lane + bit;
    out[beat].data[pos >> 5] |= 1u << (pos & 31);
  }
  for (uint32_t b = 0; b < beats; b++) {
    uint32_t lanes = (b + 1 < beats) ? 32 : bytes - 32 * (beats - 1);
    out[b].keep = (lanes == 32) ? 0xffffffffu : ((1u << lanes) - 1);
    out[b].last = (b + 1 == beats) && !chunk.bad_tlast;
    out[b].user = frame_start && b == 0;
  }
  return out;
}

// CRC-32C of the chunk's beats with the field and everything after it taken as zero, written
// into the last 32 bits of the budget, most significant bit first.
void put_crc(Chunk& chunk, uint32_t seed) {
  const uint32_t budget = chunk.budget;
  const uint32_t field_start = budget - kCrcBits;
  const uint32_t beats = (budget + 255) / 256;
  uint32_t crc = ~seed;
  for (uint32_t b = 0; b < beats; b++) {
    for (uint32_t bit_index = 0; bit_index < 256; bit_index++) {
      uint32_t i = 256 * b + 8 * (bit_index >> 3) + 7 - (bit_index & 7);
      uint32_t d = (i < field_start) ? chunk.bits[i] : 0;
      crc = ((crc ^ d) & 1) ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
    }
  }
  const uint32_t r = ~crc;
  for (int j = 0; j < kCrcBits; j++) chunk.bits[field_start + j] = (r >> (31 - j)) & 1;
}

uint32_t field(const uint32_t* words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    value |= ((words[pos >> 5] >> (pos & 31)) & 1u) << i;
  }
  return value;
}

int signed_field(const uint32_t* words, int lsb, int width) {
  uint32_t value = field(words, lsb, width);
  if (value & (1u << (width - 1))) return static_cast<int>(value) - (1 << width);
  return static_cast<int>(value);
}

// Offsets of hsr_group_t, counted from its least significant bit.
constexpr int kRecordWidth = 243;

Record unpack(const uint32_t* words, int base) {
  Record r;
  r.error = field(words, base + 0, 1);
  r.parity = field(words, base + 1, 1);
  r.frame_first = field(words, base + 2, 1);
  r.row_first = field(words, base + 3, 1);
  r.line_last = field(words, base + 4, 1);
  r.line_first = field(words, base + 5, 1);
  for (int k = 0; k < 3; k++) {
    r.elem_len[k] = field(words, base + 6 + 7 * k, 7);
    r.stuff[k] = field(words, base + 27 + 6 * k, 6);
    r.ich[k] = field(words, base + 45 + 5 * k, 5);
    for (int p = 0; p < 3; p++) r.res[k][p] = signed_field(words, base + 60 + 15 * (3 * k + p), 15);
    r.pred[k] = field(words, base + 195 + 4 * k, 4);
    r.size[k] = field(words, base + 207 + 4 * k, 4);
    r.shift[k] = field(words, base + 219 + 4 * k, 4);
  }
  r.qp = field(words, base + 231, 5);
  r.bp_offset = field(words, base + 236, 4);
  r.flat_next = field(words, base + 240, 1);
  r.mode = field(words, base + 241, 2);
  return r;
}

std::string describe(const Record& r) {
  char text[512];
  std::snprintf(text, sizeof text,
                "mode %d flat %d bp %d qp %d shift %d/%d/%d size %d/%d/%d pred %d/%d/%d "
                "res0 %d/%d/%d ich %d/%d/%d stuff %d/%d/%d len %d/%d/%d marks %d%d%d%d par %d "
                "err %d",
                r.mode, r.flat_next, r.bp_offset, r.qp, r.shift[0], r.shift[1], r.shift[2],
                r.size[0], r.size[1], r.size[2], r.pred[0], r.pred[1], r.pred[2], r.res[0][0],
                r.res[0][1], r.res[0][2], r.ich[0], r.ich[1], r.ich[2], r.stuff[0], r.stuff[1],
                r.stuff[2], r.elem_len[0], r.elem_len[1], r.elem_len[2], r.line_first,
                r.line_last, r.row_first, r.frame_first, r.parity, r.error);
  return text;
}

bool same(const Record& got, const Record& want) {
  bool ok = got.error == want.error && got.line_first == want.line_first &&
            got.line_last == want.line_last && got.row_first == want.row_first &&
            got.frame_first == want.frame_first && got.parity == want.parity;
  if (want.error) return ok;
  ok = ok && got.mode == want.mode && got.flat_next == want.flat_next &&
       got.bp_offset == want.bp_offset && got.qp == want.qp;
  for (int k = 0; k < 3; k++) {
    ok = ok && got.shift[k] == want.shift[k] && got.size[k] == want.size[k] &&
         got.pred[k] == want.pred[k] && got.ich[k] == want.ich[k] &&
         got.stuff[k] == want.stuff[k] && got.elem_len[k] == want.elem_len[k];
    for (int p = 0; p < 3; p++) ok = ok && got.res[k][p] == want.res[k][p];
  }
  return ok;
}

struct CaseResult {
  long groups = 0, checked = 0, mismatches = 0, cycles = 0;
  long front_errors = 0, demux_errors = 0, crc_fails = 0, word_waits = 0;
  long coarse = 0, stuffed = 0;
  long short_frames = 0, dropped = 0, pad_faults = 0;
  long past_end_lines = 0;
  bool timeout = false;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_dec_front{context}) {
#ifdef TRACE
    context->traceEverOn(true);
    trace_ = std::make_unique<VerilatedVcdC>();
    top_->trace(trace_.get(), 99);
    trace_->open(TRACE);
#endif
  }
  ~Bench() {
    top_->final();
#ifdef TRACE
    trace_->close();
#endif
  }

  void configure(const Config& c) {
    top_->cfg_depth = (c.bd == 8) ? 0 : (c.bd == 10) ? 1 : 2;
    top_->cfg_ycbcr = c.ycbcr;
    top_->cfg_slices = c.slices;
    top_->cfg_slice_width = c.width;
    top_->cfg_slice_height = c.slice_height;
    top_->cfg_frame_height = c.frame_height;
    top_->cfg_bpp_x16 = c.bpp_x16;
    top_->cfg_model_size = c.model_size;
    top_->cfg_init_offset = c.init_offset;
    top_->cfg_qp_base = c.qp_base;
    top_->cfg_flat_delta = c.flat_delta;
    top_->cfg_act_delta = c.act_delta;
    top_->cfg_act_th = c.act_th;
    top_->cfg_ramp_step = c.ramp_step;
    top_->cfg_start_extra = c.start_extra;
    for (int w = 0; w < 8; w++) top_->cfg_rc_th[w] = 0;
    for (int k = 0; k < 15; k++) {
      int pos = 16 * k;
      top_->cfg_rc_th[pos >> 5] |= static_cast<uint32_t>(c.rc_th[k]) << (pos & 31);
    }
    for (int w = 0; w < 3; w++) top_->cfg_rc_ofs[w] = 0;
    for (int k = 0; k < 16; k++) {
      for (int i = 0; i < 6; i++) {
        int pos = 6 * k + i;
        top_->cfg_rc_ofs[pos >> 5] |= static_cast<uint32_t>((c.rc_ofs[k] >> i) & 1) << (pos & 31);
      }
    }
    top_->cfg_groups = c.groups;
    top_->cfg_last_group_pixels = c.last_pixels;
    top_->cfg_width_bpp = c.width * c.bpp_x16;
    top_->cfg_comp_bits = c.bits[0] | (c.bits[1] << 4) | (c.bits[2] << 8);
    top_->cfg_lmax = c.lmax[0] | (c.lmax[1] << 7) | (c.lmax[2] << 14);
    top_->cfg_worst_group = c.worst;
    top_->cfg_flush_bound = c.flush;
    top_->cfg_qp_max = c.qp_max;
    top_->cfg_crc_en = c.crc_en;
    top_->sof_refuse = 0;
  }

  void reset() {
    top_->rst_n = 0;
    top_->s_axis_tvalid = 0;
    top_->grp_ready = 0;
    for (int i = 0; i < 4; i++) step();
    top_->rst_n = 1;
    step();
  }

  void step() {
    low();
    high();
  }

  void low() {
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
#ifdef TRACE
    trace_->dump(context_->time());
    trace_->flush();
#endif
  }

  void high() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
#ifdef TRACE
    trace_->dump(context_->time());
    trace_->flush();
#endif
  }

  Vtb_dec_front* top() { return top_.get(); }

 private:
  VerilatedContext* context_;
#ifdef TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  std::unique_ptr<Vtb_dec_front> top_;
};

// refuse_first: the register block refuses the first frame, whose chunks are then dropped.
// cut_first: the first frame is cut by the next frame start at a random beat, so the front
// gives any leading part of its records and then exactly those of the next frame.
CaseResult run_case(Bench& bench, const Config& cfg, std::mt19937& rng, int frames,
                    int error_lines, int pad_lines, bool tlast_fault, bool refuse_first,
                    bool cut_first, int valid_pct, int ready_pct) {
  CaseResult result;
  LineWriter writer(cfg, rng);
  std::deque<Beat> beats;
  std::deque<Record> expected[kEngines];
  std::deque<Record> cut_records[kEngines];  // records of the cut frame
  int fraction[kEngines] = {0, 0};
  bool row_error[kEngines] = {false, false};
  bool damaged_before[kEngines] = {false, false};  // last chunk had a wrong tlast
  int planned_errors = 0;
  const int size_cap = 2 + static_cast<int>(rng() % 13);
  int demux_faults = 0;
  size_t refused_beats = 0;

  for (int frame = 0; frame < frames; frame++) {
    if (cut_first && frame == 1) {
      // Cut before the frame's last chunk, anywhere in a chunk or between chunks.
      size_t keep = 1 + rng() % (beats.size() - 1);
      beats.resize(keep);
      for (int e = 0; e < kEngines; e++) {
        result.groups -= static_cast<long>(expected[e].size());
        cut_records[e].swap(expected[e]);
      }
    }
    for (int line = 0; line < cfg.frame_height; line++) {
      int row_line = line % cfg.slice_height;
      for (int slice = 0; slice < cfg.slices; slice++) {
        if (row_line == 0) {
          row_error[slice] = false;
          damaged_before[slice] = false;
        }
        // A wrong tlast fails the slice's next line of the row from its first group.
        if (damaged_before[slice]) row_error[slice] = true;
        damaged_before[slice] = false;
        int error_group = -1;
        ErrorKind kind = kNoError;
        bool refused = refuse_first && frame == 0;
        if (!refused && !row_error[slice] && error_lines > 0 && rng() % 6 == 0) {
          error_group = static_cast<int>(rng() % cfg.groups);
          kind = static_cast<ErrorKind>(1 + rng() % 3);
          error_lines--;
          planned_errors++;
        }
        PadFault pad_fault = kNoPadFault;
        if (!refused && !row_error[slice] && error_group < 0 && pad_lines > 0 && rng() % 4 == 0) {
          pad_fault = (rng() & 1) ? kPadTail : kPadResidue;
        }
        bool pad_written = false;
        std::vector<Record> records;
        Chunk chunk = writer.write(fraction[slice], row_line, row_line == 0, line == 0,
                                   frame & 1, error_group, kind, size_cap, records, pad_fault,
                                   &pad_written);
        if (writer.past_end_written() && error_group < 0) planned_errors++;
        if (cfg.crc_en) put_crc(chunk, static_cast<uint32_t>(16 * line + slice));
        if (pad_written) {
          pad_lines--;
          planned_errors++;
          result.pad_faults++;
        }
        if (tlast_fault && !refused && frame == 0 && line == 1 && slice == 0) {
          chunk.bad_tlast = true;
          damaged_before[slice] = true;
          demux_faults++;
        }
        std::vector<Beat> chunk_stream = chunk_beats(chunk, line == 0 && slice == 0);
        beats.insert(beats.end(), chunk_stream.begin(), chunk_stream.end());
        if (refused) {
          refused_beats += chunk_stream.size();
          continue;
        }
        for (Record& r : records) {
          if (row_error[slice]) r.error = 1;
          if (r.error) row_error[slice] = true;
          if (r.mode == kCoarse && !r.error) result.coarse++;
          if (r.stuff[0] + r.stuff[1] + r.stuff[2] > 0) result.stuffed++;
          expected[slice].push_back(r);
        }
        result.groups += static_cast<long>(records.size());
      }
    }
  }

  result.past_end_lines = writer.past_end_lines();

  Vtb_dec_front* top = bench.top();
  bench.configure(cfg);
  bench.reset();
  const uint32_t record_width = top->grp_width;
  if (record_width != kRecordWidth) {
    std::printf("FAIL: hsr_group_t is %u bits, the test unpacks %d\n", record_width, kRecordWidth);
    std::exit(1);
  }

  top->sof_refuse = refuse_first;
  size_t beats_sent = 0;
  const long limit = 40L * result.groups + 20000;
  bool valid = false;
  Beat current;
  while (result.cycles < limit) {
    if (!valid && !beats.empty() && static_cast<int>(rng() % 100) < valid_pct) {
      current = beats.front();
      beats.pop_front();
      valid = true;
    }
    top->s_axis_tvalid = valid;
    for (int w = 0; w < 8; w++) top->s_axis_tdata[w] = valid ? current.data[w] : 0;
    top->s_axis_tkeep = valid ? current.keep : 0;
    top->s_axis_tlast = valid && current.last;
    top->s_axis_tuser = valid && current.user;
    uint32_t ready = 0;
    for (int e = 0; e < kEngines; e++) {
      if (static_cast<int>(rng() % 100) < ready_pct) ready |= 1u << e;
    }
    top->grp_ready = ready;
    bench.low();

    bool beat_moves = valid && top->s_axis_tready;
    for (int e = 0; e < kEngines; e++) {
      if (!((top->grp_valid >> e) & 1) || !((ready >> e) & 1)) continue;
      Record got = unpack(top->grp_bits.data(), e * kRecordWidth);
      // The cut frame's records stop at any point, and its bad tail never reaches the output.
      if (!cut_records[e].empty()) {
        if (result.short_frames > 0 && got.frame_first) {
          result.dropped += static_cast<long>(cut_records[e].size());
          cut_records[e].clear();
        } else {
          Record want = cut_records[e].front();
          cut_records[e].pop_front();
          if (!same(got, want)) {
            if (result.mismatches < 5) {
              std::printf("FAIL: engine %d record of the cut frame\n  got  %s\n  want %s\n", e,
                          describe(got).c_str(), describe(want).c_str());
            }
            result.mismatches++;
          }
          continue;
        }
      }
      if (expected[e].empty()) {
        std::printf("FAIL: engine %d produced a record nobody expects: %s\n", e,
                    describe(got).c_str());
        result.mismatches++;
        continue;
      }
      Record want = expected[e].front();
      expected[e].pop_front();
      result.checked++;
      if (verbose) {
        std::printf("%ld engine %d got  %s\n", result.cycles, e, describe(got).c_str());
      }
      if (!same(got, want)) {
        if (result.mismatches < 5) {
          std::printf("FAIL: engine %d record %ld\n  got  %s\n  want %s\n", e, result.checked,
                      describe(got).c_str(), describe(want).c_str());
        }
        result.mismatches++;
      }
    }
    result.front_errors += __builtin_popcount(top->front_slice_err);
    result.demux_errors += __builtin_popcount(top->demux_slice_err);
    result.crc_fails += __builtin_popcount(top->demux_crc_fail);
    result.short_frames += top->sof_early;

    bench.high();
    result.cycles++;
    if (beat_moves) {
      valid = false;
      if (++beats_sent == refused_beats) top->sof_refuse = 0;
    }
    if (Verilated::gotFinish()) break;
    if (!valid && beats.empty() && expected[0].empty() && expected[1].empty()) break;
  }
  for (int i = 0; i < 8; i++) bench.step();
  result.word_waits = top->word_wait_cycles;
  result.timeout = !(beats.empty() && expected[0].empty() && expected[1].empty());
  if (result.timeout) {
    std::printf("FAIL: time-out with %zu beats unsent, %zu and %zu records missing\n",
                beats.size(), expected[0].size(), expected[1].size());
  }
  if (result.front_errors != planned_errors) {
    std::printf("FAIL: %ld front slice errors, %d written\n", result.front_errors,
                planned_errors);
    result.mismatches++;
  }
  if (result.crc_fails != 0) {
    std::printf("FAIL: %ld chunk CRC mismatches\n", result.crc_fails);
    result.mismatches++;
  }
  if (result.short_frames != (cut_first ? 1 : 0)) {
    std::printf("FAIL: %ld short frames flagged, %d cut\n", result.short_frames, cut_first ? 1 : 0);
    result.mismatches++;
  }
  if (result.demux_errors != demux_faults) {
    std::printf("FAIL: %ld demultiplexer slice errors, %d written\n", result.demux_errors,
                demux_faults);
    result.mismatches++;
  }
  return result;
}

Config random_config(std::mt19937& rng) {
  Config c;
  static const int depths[3] = {8, 10, 12};
  c.bd = depths[rng() % 3];
  c.ycbcr = rng() & 1;
  c.slices = 1 + static_cast<int>(rng() % kEngines);
  c.width = 288 + 8 * static_cast<int>(rng() % 17);
  c.bpp_x16 = 128 + static_cast<int>(rng() % 161);
  c.slice_height = 1 + static_cast<int>(rng() % 3);
  c.frame_height = c.slice_height * (1 + static_cast<int>(rng() % 2));
  c.qp_base = std::max(0, 2 * c.bd - 6 - c.bpp_x16 / 24);
  c.act_th = c.bpp_x16 * 3 / 8;
  c.start_extra = static_cast<int>(rng() % 2) * static_cast<int>(rng() % 600);
  if (rng() % 4 == 0) c.width = 960;
  c.derive();
  // A small initial offset drives the fullness to zero, so groups carry stuffing.
  if (rng() % 2) {
    c.init_offset = c.flush + kCoarseCost + static_cast<int>(rng() % 1500);
    c.model_size = c.init_offset + c.worst + static_cast<int>(rng() % 3000);
    for (int k = 0; k < 15; k++) c.rc_th[k] = (k + 1) * c.model_size / 16;
  }
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint32_t seed = 1;
  int cases = 24;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(6)));
    if (arg.rfind("+cases=", 0) == 0) cases = std::stoi(arg.substr(7));
    if (arg == "+verbose") verbose = true;
  }
  std::mt19937 rng(seed);
  Bench bench(context.get());

  int passed = 0, failed = 0;
  for (int index = 0; index < cases; index++) {
    Config cfg;
    int error_lines = 0;
    int pad_lines = 0;
    bool tlast_fault = false;
    bool refuse_first = false;
    bool cut_first = false;
    int valid_pct = 60 + static_cast<int>(rng() % 41);
    int ready_pct = 50 + static_cast<int>(rng() % 51);
    if (index == 0) {
      cfg.derive();  // register defaults: RGB 8 at 8 bpp, 288 pixels
      valid_pct = ready_pct = 100;
    } else {
      cfg = random_config(rng);
      error_lines = (index % 3 == 0) ? 3 : 0;
      pad_lines = (index % 3 == 1) ? 3 : 0;
      tlast_fault = (index % 5 == 0);
      refuse_first = (index % 7 == 3);
      cut_first = !refuse_first && (index % 4 == 2);
      if (cut_first) {
        error_lines = 0;
        pad_lines = 0;
        tlast_fault = false;
      }
    }
    int frames = 2;
    CaseResult r = run_case(bench, cfg, rng, frames, error_lines, pad_lines, tlast_fault,
                            refuse_first, cut_first, valid_pct, ready_pct);
    bool ok = r.mismatches == 0 && !r.timeout && r.word_waits == 0 && !Verilated::gotFinish();
    std::printf(
        "case %2d: bd %2d %s W %4d bpp_x16 %3d S %d SH %d H %d: %5ld groups, %5ld coarse, "
        "%5ld stuffed, %ld errors (%ld in padding), %ld framing errors,%s%s %ld word waits, "
        "%6ld cycles: %s\n",
        index, cfg.bd, cfg.ycbcr ? "YCbCr" : "RGB  ", cfg.width, cfg.bpp_x16, cfg.slices,
        cfg.slice_height, cfg.frame_height, r.groups, r.coarse, r.stuffed, r.front_errors,
        r.pad_faults, r.demux_errors, refuse_first ? " first frame refused," : "",
        cut_first ? (" first frame cut, " + std::to_string(r.dropped) + " records dropped,").c_str()
                  : "",
        r.word_waits, r.cycles,
        ok ? "pass" : "FAIL");
    if (ok) {
      passed++;
    } else {
      failed++;
    }
    if (Verilated::gotFinish()) break;
  }
  // CRC ON
  // Register defaults with the CRC on, two slices and two slice rows. The rate model keeps every
  // word below B(L) - 32, which the writer checks, so the demultiplexer's CRC check and the
  // front must report no error.
  if (!Verilated::gotFinish()) {
    std::mt19937 crc_rng(seed);
    Config cfg;
    cfg.crc_en = true;
    cfg.slices = kEngines;
    cfg.slice_height = 4;
    cfg.frame_height = 8;
    cfg.derive();
    CaseResult r = run_case(bench, cfg, crc_rng, 2, 0, 0, false, false, false, 100, 100);
    bool ok = r.mismatches == 0 && !r.timeout && r.word_waits == 0 && !Verilated::gotFinish();
    if (r.past_end_lines != 0) {
      std::printf("FAIL: %ld lines run past the coded end on an accepted configuration\n",
                  r.past_end_lines);
      ok = false;
    }
    std::printf(
        "crc case: I %d f' %d: %5ld groups, %ld errors, %ld framing errors, %6ld cycles: %s\n",
        cfg.init_offset, cfg.flush, r.groups, r.front_errors, r.demux_errors, r.cycles,
        ok ? "pass" : "FAIL");
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
