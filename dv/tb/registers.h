#pragma once

#include <cstdint>
#include <map>
#include <utility>
#include <vector>

#include "hsr_model.h"

namespace tb {

// REGISTER MAP
enum Register : uint32_t {
  kId = 0x000,
  kVersion = 0x004,
  kBuild = 0x008,
  kCtrl = 0x010,
  kStatus = 0x014,
  kIrqEnable = 0x018,
  kIrqPending = 0x01C,
  kFrameCount = 0x020,
  kSliceErr = 0x024,
  kCfgRefusal = 0x028,
  kCrcErr = 0x02C,
  kFormat = 0x040,
  kGeometry = 0x044,
  kHeight = 0x048,
  kRate = 0x04C,
  kRcModel = 0x050,
  kRcQp = 0x054,
  kFlat = 0x058,
  kRamp = 0x05C,
  kStartExtra = 0x060,
  kStartLevel = 0x064,
  kRcTh = 0x080,
  kRcOfs = 0x0A0,
  kPqThr = 0x0B0,
};

constexpr uint32_t kEncoderId = 0x48534501;
constexpr uint32_t kDecoderId = 0x48534402;
constexpr uint32_t kVersionValue = 0x00010002;
constexpr uint32_t kLinkClockVersion = 0x00020000;  // release 2.0, a top with link_clk

enum StatusBit : uint32_t {
  kFrameDone = 1u << 0,
  kCfgRefused = 1u << 1,
  kShortLine = 1u << 2,
  kLongLine = 1u << 3,
  kEarlySof = 1u << 4,
  kExtraLines = 1u << 5,
};

// decoder bits that differ from the encoder
constexpr uint32_t kShortFrame = 1u << 3;
constexpr uint32_t kExtraChunks = 1u << 4;
constexpr uint32_t kCrcError = 1u << 5;
constexpr uint32_t kUnderrun = 1u << 6;
constexpr uint32_t kLinkReset = 1u << 7;  // release 2.0

inline uint32_t build_register(const hsr::Build& build) {
  return uint32_t(build.num_slices) | uint32_t(build.pixels_per_beat) << 4 |
         uint32_t(build.max_slice_width) << 16;
}

inline int depth_code(int bit_depth) {
  return bit_depth == 8 ? 0 : bit_depth == 10 ? 1 : bit_depth == 12 ? 2 : 3;
}

// Shadowed registers of a configuration, in address order.
inline std::vector<std::pair<uint32_t, uint32_t>> register_writes(const hsr::Config& config) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  auto put = [&](uint32_t address, uint64_t value) { writes.emplace_back(address, uint32_t(value)); };
  put(kFormat, depth_code(config.bit_depth) | config.ycbcr << 2 | config.pq_en << 3 |
                   config.bp_en << 4 | config.ich_en << 5 | config.crc_en << 6);
  put(kGeometry, (config.slices & 0xf) | (config.slice_width & 0x7ff) << 16);
  put(kHeight, (config.slice_height & 0x1fff) | (config.frame_height & 0x1fff) << 16);
  put(kRate, config.bpp_x16 & 0x1ff);
  put(kRcModel, (config.model_size & 0xffff) | uint64_t(config.init_offset & 0xffff) << 16);
  put(kRcQp, (config.qp_base & 0x1f) | (config.flat_delta & 0xf) << 8 | (config.act_delta & 0xf) << 12 |
                 (config.act_th & 0x3ff) << 16 | (config.ich_shift & 0x3) << 28);
  put(kFlat, config.flat_th & 0xfff);
  put(kRamp, config.ramp_step & 0xff);
  put(kStartExtra, config.start_extra & 0xffff);
  put(kStartLevel, config.start_bits & 0xffff);
  for (int j = 0; j < 8; ++j)
    put(kRcTh + 4 * j, (config.rc_th[2 * j] & 0xffff) |
                           (j < 7 ? uint64_t(config.rc_th[2 * j + 1] & 0xffff) << 16 : 0));
  for (int j = 0; j < 4; ++j) {
    uint32_t value = 0;
    for (int i = 0; i < 4; ++i) value |= uint32_t(config.rc_ofs[4 * j + i] & 0x3f) << (8 * i);
    put(kRcOfs + 4 * j, value);
  }
  for (int j = 0; j < 4; ++j)
    put(kPqThr + 4 * j, (config.pq_thr[2 * j] & 0xfff) | (config.pq_thr[2 * j + 1] & 0xfff) << 16);
  return writes;
}

// Inverse of register_writes, for the stand-in blocks.
inline hsr::Config config_from_registers(const std::map<uint32_t, uint32_t>& registers) {
  auto get = [&](uint32_t address) {
    auto found = registers.find(address);
    return found == registers.end() ? 0u : found->second;
  };
  auto sign6 = [](uint32_t value) { return int(value & 0x3f) - (value & 0x20 ? 64 : 0); };
  hsr::Config config;
  const uint32_t format = get(kFormat);
  const int depths[4] = {8, 10, 12, 0};
  config.bit_depth = depths[format & 3];
  config.ycbcr = format >> 2 & 1;
  config.pq_en = format >> 3 & 1;
  config.bp_en = format >> 4 & 1;
  config.ich_en = format >> 5 & 1;
  config.crc_en = format >> 6 & 1;
  config.slices = int(get(kGeometry) & 0xf);
  config.slice_width = int(get(kGeometry) >> 16 & 0x7ff);
  config.slice_height = int(get(kHeight) & 0x1fff);
  config.frame_height = int(get(kHeight) >> 16 & 0x1fff);
  config.bpp_x16 = int(get(kRate) & 0x1ff);
  config.model_size = int(get(kRcModel) & 0xffff);
  config.init_offset = int(get(kRcModel) >> 16);
  const uint32_t qp = get(kRcQp);
  config.qp_base = int(qp & 0x1f);
  config.flat_delta = int(qp >> 8 & 0xf);
  config.act_delta = int(qp >> 12 & 0xf);
  config.act_th = int(qp >> 16 & 0x3ff);
  config.ich_shift = int(qp >> 28 & 3);
  config.flat_th = int(get(kFlat) & 0xfff);
  config.ramp_step = int(get(kRamp) & 0xff);
  config.start_extra = int(get(kStartExtra) & 0xffff);
  config.start_bits = int(get(kStartLevel) & 0xffff);
  for (int j = 0; j < 8; ++j) {
    config.rc_th[2 * j] = int(get(kRcTh + 4 * j) & 0xffff);
    if (j < 7) config.rc_th[2 * j + 1] = int(get(kRcTh + 4 * j) >> 16);
  }
  for (int j = 0; j < 4; ++j)
    for (int i = 0; i < 4; ++i) config.rc_ofs[4 * j + i] = sign6(get(kRcOfs + 4 * j) >> (8 * i));
  for (int j = 0; j < 4; ++j) {
    config.pq_thr[2 * j] = int(get(kPqThr + 4 * j) & 0xfff);
    config.pq_thr[2 * j + 1] = int(get(kPqThr + 4 * j) >> 16 & 0xfff);
  }
  return config;
}

inline bool same_config(const hsr::Config& a, const hsr::Config& b) {
  return register_writes(a) == register_writes(b);
}

}  // namespace tb
