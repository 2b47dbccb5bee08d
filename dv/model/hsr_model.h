#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace hsr {

struct Build {
  int num_slices, pixels_per_beat, max_slice_width;
};

constexpr Build kLargeBuild{8, 8, 960};
constexpr Build kSmallBuild{2, 2, 1280};

constexpr int kMinSliceWidth = 288;  // MIN_SLICE_WIDTH
constexpr int kCrcBits = 32;          // chunk CRC field with CRC_EN

// CFG_REFUSAL bits
enum : uint32_t {
  kRefuseSlices = 1u << 0,
  kRefuseWidth = 1u << 1,
  kRefuseWidthAlign = 1u << 2,
  kRefuseRate = 1u << 3,
  kRefuseHeight = 1u << 4,
  kRefuseDepth = 1u << 5,
  kRefuseRateModel = 1u << 6,
};

struct Config {
  int bit_depth = 8;  // 8, 10 or 12; any other value is the BIT_DEPTH code 3
  bool ycbcr = false, pq_en = false, bp_en = true, ich_en = true;
  bool crc_en = true;
  int slices = 1, slice_width = 288, slice_height = 8, frame_height = 8, bpp_x16 = 128;
  int model_size = 8192, init_offset = 6144, qp_base = 5, flat_delta = 5, act_delta = 1,
      act_th = 16, ich_shift = 1, flat_th = 2, ramp_step = 32, start_extra = 0, start_bits = 0;
  int rc_th[15] = {512,  1536, 2560, 3584, 4288, 4736, 4992, 5120,
                   5504, 5632, 5792, 6144, 6464, 6848, 7200};
  int rc_ofs[16] = {-8, -6, -4, -4, -4, -2, -2, 0, 0, 2, 3, 3, 3, 5, 5, 8};
  int pq_thr[8] = {1, 1, 2, 2, 4, 6, 8, 12};

  static Config defaults(int bit_depth, bool ycbcr, int bpp_x16);
  uint32_t refusal(const Build& build = kLargeBuild) const;  // 0 when accepted
};

struct Frame {
  int width = 0, height = 0;
  std::vector<uint64_t> pix;  // raster, 36-bit bus pixels
};

struct Chunk {
  int line = 0, slice = 0;  // line of the picture
  uint32_t bits = 0;
  std::vector<uint8_t> bytes;  // ceil(bits/8); chunk bit i is bit 7-(i&7) of bytes[i>>3]
  bool damaged = false;        // its tlast or tkeep disagreed with B(L) on the link
};

enum Mode { kModeDpcm = 0, kModeBp = 1, kModeIch = 2, kModeCoarse = 3 };

struct GroupInfo {
  int line, slice, group, mode, qp, coarse;  // qp is the rate model QP(n), also for coarse groups
  int words = 0;                             // mux words requested before the group, all substreams
};

struct EncodeResult {
  std::vector<Chunk> chunks;  // line by line, slice 0..S-1
  Frame decoded;
  std::vector<uint64_t> recon_coded;   // raster, hsr_cpix_t packing
  std::vector<uint64_t> source_coded;  // raster, hsr_cpix_t packing
  std::vector<uint8_t> pixel_qp;       // coarse pixels carry QP_MAX
  std::vector<GroupInfo> groups;
  long mode_count[4] = {0, 0, 0, 0};
  long stuff_bits = 0;
  long top_clamps[4][3] = {};   // per Mode and component, samples of x < W reconstructed above the top
  long inverse_top_clamps = 0;  // RGB samples above the top before the inverse transform's clamp
  int max_fullness = 0;
  int min_padding = 1 << 30;
};

EncodeResult encode(const Config& cfg, const Frame& src);

// Syntax fields as the decoder reads them, for placing faults.
enum FieldKind {
  kFieldHeader,
  kFieldBpOffset,
  kFieldIchIndex,
  kFieldPrefix,
  kFieldSuffix,
  kFieldCoarse,
  kFieldStuffing,
  kFieldPadding,           // chunk bits after the last requested word
  kFieldSubstreamPadding,  // bits of a substream's words behind its last element
  kFieldCrc,               // the chunk CRC field, B(L) - 32 .. B(L) - 1
};

struct FieldBits {
  int line, slice, group, kind;
  std::vector<uint32_t> bits;  // chunk bit positions in reading order
};

// First slice error of a slice row. A chunk whose tlast or tkeep was wrong fails at the first
// group of the slice's next line. lenient marks a fault whose fill may start at any group of
// its line.
struct SliceFault {
  int line, slice, group;
  bool lenient;
  std::string reason;
};

struct ChunkPlace {
  int line, slice;
};

struct DecodeResult {
  Frame decoded;
  std::vector<bool> slice_error_rows;  // index row * slices + slice
  std::vector<SliceFault> faults;
  std::vector<FieldBits> fields;       // with trace set
  std::vector<ChunkPlace> crc_failures;  // chunks whose CRC check failed, in arrival order
};

// A slice error stops that slice for the rest of its slice row, whose pixels are then zero.
// With crc_en every chunk that arrived whole and without a framing error is CRC-checked against
// the seed of its place, and a failure damages the chunk as a wrong tlast or tkeep does.
DecodeResult decode(const Config& cfg, const std::vector<Chunk>& chunks, bool trace = false);

// HELPERS
uint32_t line_budget(const Config& cfg, int line_in_row);  // B(L)
int chunk_beats(uint32_t bits);                             // ceil(bits/256)
int comp_bits(const Config& cfg, int k);                    // b_k
int elem_len_max(const Config& cfg, int substream);         // Lmax_s
int worst_group(const Config& cfg);                         // X
int flush_bound(const Config& cfg);                         // f, or f' = f + 32 with crc_en
uint32_t coded_budget(const Config& cfg, int line_in_row);  // B(L), less the CRC field with crc_en
int qp_max(const Config& cfg);
int qp_shift(const Config& cfg, int qp, int k);             // q_k
uint64_t color_forward(const Config& cfg, uint64_t bus_pixel);   // bus pixel to hsr_cpix_t
uint64_t color_inverse(const Config& cfg, uint64_t coded_pixel); // hsr_cpix_t to bus pixel
std::array<int, 3> inverse_unclamped(const Config& cfg, uint64_t coded_pixel);  // RGB before the clamp

// CHUNK CRC
// CRC-32C, reflected, over bytes each taken least significant bit first; seed 0 gives the
// standard check value 0xE3069283 over "123456789".
uint32_t crc32c(const uint8_t* bytes, size_t count, uint32_t seed = 0);
uint32_t crc_seed(int line, int slice);  // 16 x line + slice, line counted within the frame
// CRC of a chunk's whole beats with every bit from B(L) - 32 on taken as zero
uint32_t chunk_crc(const Chunk& chunk);
uint32_t chunk_crc_field(const Chunk& chunk);  // the value the chunk carries in its last 32 bits

}  // namespace hsr
