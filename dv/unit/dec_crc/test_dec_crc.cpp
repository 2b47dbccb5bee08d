#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_dec_crc.h"
#include "verilated.h"

namespace {

constexpr int kSlices = 4;
constexpr int kBeatBytes = 32;
constexpr uint32_t kPoly = 0x82F63B78u;

// Fault placed in one chunk
enum Fault {
  kClean,
  kFlipMessage,  // a bit below B(L) - 32
  kFlipField,    // a bit of the CRC field
  kFlipPast,     // a bit at or past B(L) in the last beat, outside the message
  kWrongSeed,    // CRC computed for another line
  kBadLast,      // tlast on a wrong beat, and a message bit flipped
  kBadKeep,      // tkeep of the last beat wrong, and a message bit flipped
  kFaults
};

struct Beat {
  uint8_t data[kBeatBytes] = {};
  uint32_t keep = 0xFFFFFFFFu;
  bool last = false;
  bool user = false;
  int slice = 0;
  bool chunk_first = false;
  bool chunk_last = false;
  bool framing_bad = false;
  bool expect_fail = false;  // on the chunk's last beat
};

struct Counts {
  int pass = 0, fail = 0, framing = 0, cut = 0, off = 0, past = 0, straddle = 0;
};

uint32_t crc_bytes(uint32_t seed, const std::vector<uint8_t>& bytes) {
  uint32_t crc = ~seed;
  for (uint8_t byte : bytes) {
    crc ^= byte;
    for (int i = 0; i < 8; i++) crc = (crc & 1u) ? (crc >> 1) ^ kPoly : crc >> 1;
  }
  return ~crc;
}

// Chunk bit i of a beat sits at bit 7 - (i & 7) of byte lane i >> 3.
bool get_chunk_bit(const std::vector<Beat>& beats, int i) {
  const Beat& beat = beats[i >> 8];
  int lane = (i & 255) >> 3;
  return (beat.data[lane] >> (7 - (i & 7))) & 1;
}

void set_chunk_bit(std::vector<Beat>& beats, int i, bool value) {
  Beat& beat = beats[i >> 8];
  int lane = (i & 255) >> 3;
  uint8_t mask = uint8_t(1u << (7 - (i & 7)));
  beat.data[lane] = value ? (beat.data[lane] | mask) : (beat.data[lane] & ~mask);
}

// The contract's definition: every whole beat, bits from B(L) - 32 on taken as zero.
uint32_t chunk_crc(const std::vector<Beat>& beats, int line_bits, uint32_t seed) {
  std::vector<uint8_t> bytes;
  for (size_t k = 0; k < beats.size(); k++) {
    for (int lane = 0; lane < kBeatBytes; lane++) {
      uint8_t byte = 0;
      for (int b = 0; b < 8; b++) {
        int i = int(k) * 256 + lane * 8 + (7 - b);
        if (i < line_bits - 32 && ((beats[k].data[lane] >> b) & 1)) byte |= uint8_t(1u << b);
      }
      bytes.push_back(byte);
    }
  }
  return crc_bytes(seed, bytes);
}

class Bench {
 public:
  Bench(uint64_t seed) : rng_(seed), top_(new Vtb_dec_crc) {}

  bool run(int frames);

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_dec_crc> top_;
  std::deque<Beat> stream_;  // beats still to offer
  std::deque<Beat> queued_;  // beats accepted, not yet taken by a buffer
  Counts counts_;
  int errors_ = 0;
  uint64_t cycle_ = 0;
  bool holding_ = false;

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  void error(const char* what, int slice) {
    if (errors_ < 20) std::printf("ERROR cycle %llu slice %d: %s\n", (unsigned long long)cycle_, slice, what);
    errors_++;
  }
  void make_frame(bool crc_en, int slices, int slice_height, int frame_height, int width_bpp);
  void tick();
};

void Bench::make_frame(bool crc_en, int slices, int slice_height, int frame_height,
                       int width_bpp) {
  // Cut some frames short, inside a chunk or at its end, with the next frame's start.
  int total_chunks = slices * frame_height;
  int cut_chunk = chance(0.15) ? uniform(0, total_chunks - 1) : -1;
  int chunk_number = 0;
  int frac = 0;
  for (int y = 0; y < frame_height; y++) {
    int row_line = y % slice_height;
    if (row_line == 0) frac = 0;
    int line_bits = (frac + width_bpp) >> 4;
    frac = (frac + width_bpp) & 15;
    int beat_count = (line_bits + 255) >> 8;
    for (int s = 0; s < slices; s++, chunk_number++) {
      std::vector<Beat> beats(beat_count);
      for (auto& beat : beats)
        for (auto& byte : beat.data) byte = uint8_t(rng_());
      int last_bits = line_bits - 256 * (beat_count - 1);
      uint32_t keep_last = 0;
      for (int lane = 0; lane < 32; lane++)
        if (lane <= ((line_bits - 1) & 255) >> 3) keep_last |= 1u << lane;
      // Bits past B(L) are not all zero on the link, so the mask is exercised.
      for (int k = 0; k < beat_count; k++) {
        beats[k].slice = s;
        beats[k].chunk_first = (k == 0);
        beats[k].chunk_last = (k == beat_count - 1);
        beats[k].last = beats[k].chunk_last;
        beats[k].keep = beats[k].chunk_last ? keep_last : 0xFFFFFFFFu;
      }
      Fault fault = Fault(chance(0.4) ? kClean : uniform(1, kFaults - 1));
      uint32_t seed = uint32_t(16 * y + s);
      uint32_t crc = chunk_crc(beats, line_bits, fault == kWrongSeed ? seed + 16 : seed);
      if (crc_en) {
        for (int j = 0; j < 32; j++) set_chunk_bit(beats, line_bits - 32 + j, (crc >> (31 - j)) & 1);
      }
      bool corrupt = (fault == kFlipMessage || fault == kFlipField || fault == kWrongSeed ||
                      fault == kBadLast || fault == kBadKeep);
      if (fault == kFlipMessage || fault == kBadLast || fault == kBadKeep) {
        int i = uniform(0, line_bits - 33);
        set_chunk_bit(beats, i, !get_chunk_bit(beats, i));
      } else if (fault == kFlipField) {
        int i = line_bits - 32 + uniform(0, 31);
        set_chunk_bit(beats, i, !get_chunk_bit(beats, i));
      } else if (fault == kFlipPast && last_bits < 256) {
        int i = 256 * (beat_count - 1) + uniform(last_bits, 255);
        set_chunk_bit(beats, i, !get_chunk_bit(beats, i));
        counts_.past++;
      }
      bool framing = false;
      if (fault == kBadLast) {
        int k = uniform(0, beat_count - 1);
        beats[k].last = !beats[k].last;
        beats[k].framing_bad = true;
        framing = true;
      } else if (fault == kBadKeep) {
        beats[beat_count - 1].keep ^= 1u << uniform(0, 31);
        beats[beat_count - 1].framing_bad = true;
        framing = true;
      }
      int cut_beat = beat_count;
      if (chunk_number == cut_chunk) cut_beat = uniform(1, beat_count);
      bool cut = cut_beat < beat_count;
      bool fails = crc_en && corrupt && !framing && !cut;
      beats[beat_count - 1].expect_fail = fails;
      if (y == 0 && s == 0) beats[0].user = true;
      for (int k = 0; k < cut_beat; k++) stream_.push_back(beats[k]);
      if (!crc_en) {
        counts_.off++;
      } else if (cut) {
        counts_.cut++;
      } else if (framing) {
        counts_.framing++;
      } else if (fails) {
        counts_.fail++;
      } else {
        counts_.pass++;
      }
      if (crc_en && !cut && (line_bits & 255) > 0 && (line_bits & 255) < 32) counts_.straddle++;
      if (chunk_number == cut_chunk) return;
    }
  }
}

void Bench::tick() {
  // A beat offered stays offered until the port takes it.
  bool offered = !stream_.empty() && (holding_ || chance(0.85));
  const Beat* head = offered ? &stream_.front() : nullptr;
  top_->clk = 0;
  top_->s_axis_tvalid = offered;
  if (head) {
    for (int w = 0; w < 8; w++) {
      uint32_t word;
      std::memcpy(&word, head->data + 4 * w, 4);
      top_->s_axis_tdata[w] = word;
    }
    top_->s_axis_tkeep = head->keep;
    top_->s_axis_tlast = head->last;
    top_->s_axis_tuser = head->user;
  }
  uint32_t ready = 0;
  for (int s = 0; s < kSlices; s++)
    if (chance(0.8)) ready |= 1u << s;
  top_->rx_ready = ready;
  top_->eval();

  bool accept = offered && top_->s_axis_tready;
  holding_ = offered && !accept;
  uint32_t taken = top_->rx_valid & ready;
  Beat accepted;
  if (accept) {
    accepted = stream_.front();
    stream_.pop_front();
    queued_.push_back(accepted);
  }
  bool take = taken != 0;
  Beat take_beat;
  if (take) {
    if (queued_.empty()) {
      error("beat taken with none queued", -1);
    } else {
      take_beat = queued_.front();
      queued_.pop_front();
      if (taken != (1u << take_beat.slice)) error("beat taken by the wrong buffer", take_beat.slice);
      if (bool(top_->rx_chunk_first) != take_beat.chunk_first) error("chunk_first", take_beat.slice);
    }
  }
  bool abort_seen = top_->frame_abort;
  if (abort_seen) queued_.clear();

  top_->clk = 1;
  top_->eval();
  cycle_++;

  uint32_t expect_fail = 0, expect_damaged = 0, expect_slice_err = 0;
  if (take) {
    if (take_beat.chunk_last && take_beat.expect_fail) expect_fail = 1u << take_beat.slice;
    if (take_beat.framing_bad || (take_beat.chunk_last && take_beat.expect_fail))
      expect_damaged = 1u << take_beat.slice;
  }
  if (accept && accepted.framing_bad) expect_slice_err = 1u << accepted.slice;
  if (top_->crc_fail != expect_fail) error("crc_fail differs", take ? take_beat.slice : -1);
  if (top_->rx_damaged != expect_damaged) error("rx_damaged differs", take ? take_beat.slice : -1);
  if (top_->slice_err != expect_slice_err) error("slice_err differs", accept ? accepted.slice : -1);
}

bool Bench::run(int frames) {
  top_->rst_n = 0;
  top_->clk = 0;
  top_->eval();
  top_->clk = 1;
  top_->eval();
  top_->rst_n = 1;

  static const int kResidues[] = {0, 1, 2, 31, 32, 33, 224, 225, 255};
  for (int frame = 0; frame < frames && errors_ == 0; frame++) {
    bool crc_en = chance(0.8);
    int slices = uniform(1, kSlices);
    int slice_height = uniform(1, 3);
    int frame_height = slice_height * uniform(1, 3);
    int width_bpp;
    if (chance(0.6)) {
      int line_bits = 256 * uniform(9, 80) + kResidues[uniform(0, 8)];
      width_bpp = 16 * line_bits + uniform(0, 15);
    } else {
      width_bpp = uniform(2304 * 16, 23040 * 16);
    }
    make_frame(crc_en, slices, slice_height, frame_height, width_bpp);
    // The configuration changes only while the frame start waits at the port.
    top_->cfg_crc_en = crc_en;
    top_->cfg_slices = slices;
    top_->cfg_slice_height = slice_height;
    top_->cfg_frame_height = frame_height;
    top_->cfg_width_bpp = width_bpp;
    uint64_t idle = 0;
    while ((!stream_.empty() || !queued_.empty()) && errors_ == 0) {
      size_t before = stream_.size() + queued_.size();
      tick();
      idle = (stream_.size() + queued_.size() == before) ? idle + 1 : 0;
      if (idle > 20000) {
        error("no progress", -1);
        break;
      }
    }
  }
  for (int i = 0; i < 20; i++) tick();

  std::printf("chunks: %d pass, %d fail, %d framing not checked, %d cut not checked, %d with crc_en 0\n",
              counts_.pass, counts_.fail, counts_.framing, counts_.cut, counts_.off);
  std::printf("chunks with a flip past B(L): %d, with the field across two beats: %d, cycles %llu\n",
              counts_.past, counts_.straddle, (unsigned long long)cycle_);
  bool covered = counts_.pass && counts_.fail && counts_.framing && counts_.cut && counts_.off &&
                 counts_.past && counts_.straddle;
  if (!covered) std::printf("ERROR some chunk kind never occurred\n");
  return errors_ == 0 && covered;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int frames = 300;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+frames=", 0) == 0) frames = std::stoi(arg.substr(8));
  }
  std::vector<uint8_t> check = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (crc_bytes(0, check) != 0xE3069283u) {
    std::printf("FAIL  CRC-32C check value\n");
    return 1;
  }
  Bench bench(seed);
  bool ok = bench.run(frames);
  std::printf("%s  dec_crc seed %llu\n", ok ? "PASS" : "FAIL", (unsigned long long)seed);
  return ok ? 0 : 1;
}
