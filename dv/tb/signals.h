#pragma once

#include <cstdint>
#include <cstring>

#include "verilated.h"

namespace bss {

// Bit fields of wide ports; width is at most 64
template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& word, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    int index = (lsb + bit) / 32;
    int offset = (lsb + bit) % 32;
    int take = std::min(32 - offset, width - bit);
    uint64_t chunk = (uint64_t(word[index]) >> offset) & ((uint64_t(1) << take) - 1);
    value |= chunk << bit;
    bit += take;
  }
  return value;
}

template <std::size_t N>
inline void set_bits(VlWide<N>& word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width;) {
    int index = (lsb + bit) / 32;
    int offset = (lsb + bit) % 32;
    int take = std::min(32 - offset, width - bit);
    uint32_t mask = uint32_t(((uint64_t(1) << take) - 1) << offset);
    word[index] = (word[index] & ~mask) | (uint32_t((value >> bit) << offset) & mask);
    bit += take;
  }
}

// 64 data bytes at a bit offset that is a multiple of 32
template <std::size_t N>
inline void get_line(const VlWide<N>& word, int lsb, uint8_t bytes[64]) {
  for (int i = 0; i < 16; i++) {
    uint32_t value = word[lsb / 32 + i];
    std::memcpy(bytes + 4 * i, &value, 4);
  }
}

template <std::size_t N>
inline void set_line(VlWide<N>& word, int lsb, const uint8_t bytes[64]) {
  for (int i = 0; i < 16; i++) {
    uint32_t value;
    std::memcpy(&value, bytes + 4 * i, 4);
    word[lsb / 32 + i] = value;
  }
}

inline bool bit(uint64_t value, int index) { return (value >> index) & 1; }

}  // namespace bss
