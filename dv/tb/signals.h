#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace tb {

// BIT FIELDS OF PORT VALUES
// Verilator keeps ports of up to 64 bits in integers and wider ones in VlWide.
template <class Signal>
inline uint64_t get_bits(const Signal& signal, int lsb, int width) {
  if constexpr (std::is_integral_v<Signal>) {
    const uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
    return (uint64_t(signal) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      const int bit = lsb + i;
      value |= uint64_t((signal[bit >> 5] >> (bit & 31)) & 1) << i;
    }
    return value;
  }
}

template <class Signal>
inline void set_bits(Signal& signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<Signal>) {
    const uint64_t mask = (width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1) << lsb;
    signal = Signal((uint64_t(signal) & ~mask) | ((value << lsb) & mask));
  } else {
    for (int i = 0; i < width; ++i) {
      const int bit = lsb + i;
      const uint32_t select = uint32_t(1) << (bit & 31);
      if ((value >> i) & 1) signal[bit >> 5] |= select;
      else signal[bit >> 5] &= ~select;
    }
  }
}

// The 256-bit chunk bus as eight 32-bit words, bit i of the bus in word i / 32.
struct ChunkBeat {
  uint32_t data[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint32_t keep = 0;
  bool last = false, user = false;

  bool operator==(const ChunkBeat& other) const {
    for (int i = 0; i < 8; ++i)
      if (data[i] != other.data[i]) return false;
    return keep == other.keep && last == other.last && user == other.user;
  }
  uint8_t byte(int lane) const { return uint8_t(data[lane >> 2] >> (8 * (lane & 3))); }
};

template <class Signal>
inline void read_words(const Signal& signal, uint32_t (&words)[8]) {
  for (int i = 0; i < 8; ++i) words[i] = uint32_t(get_bits(signal, 32 * i, 32));
}

template <class Signal>
inline void write_words(Signal& signal, const uint32_t (&words)[8]) {
  for (int i = 0; i < 8; ++i) set_bits(signal, 32 * i, 32, words[i]);
}

}  // namespace tb
