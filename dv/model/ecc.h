#pragma once

#include <cstdint>

namespace bss {

// TAG-WORD CODE
constexpr int kCheckBits = 7;
constexpr int kWordBits = 39;
constexpr uint64_t kWordMask = (uint64_t(1) << kWordBits) - 1;
constexpr uint32_t kCheckDataMask[kCheckBits] = {0x00001FFF, 0x007FE00F, 0x1F81E0F0, 0x638E2311,
                                                 0xACB24D22, 0xD5549644, 0xFA691888};
constexpr uint8_t kInvertedCheckBits = 0x03;  // C0 and C1 are stored inverted

enum class EccResult { kClean, kCorrected, kUncorrectable };

inline uint8_t ecc_check_bits(uint32_t entry) {
  uint8_t check = 0;
  for (int k = 0; k < kCheckBits; k++) check |= uint8_t(__builtin_parity(entry & kCheckDataMask[k]) << k);
  return check;
}

// Stored word of an entry, as a write or the reset sweep leaves it
inline uint64_t ecc_codeword(uint32_t entry) {
  return (uint64_t(ecc_check_bits(entry) ^ kInvertedCheckBits) << 32) | entry;
}

// Syndrome pattern of entry bit j
inline uint8_t ecc_column(int bit) {
  uint8_t column = 0;
  for (int k = 0; k < kCheckBits; k++) column |= uint8_t(((kCheckDataMask[k] >> bit) & 1) << k);
  return column;
}

struct EccDecoded {
  EccResult result = EccResult::kClean;
  uint32_t entry = 0;    // corrected entry, 0 when uncorrectable
  int flipped_bit = -1;  // codeword bit corrected
};

inline EccDecoded ecc_decode(uint64_t word) {
  EccDecoded decoded;
  uint32_t stored = uint32_t(word);
  uint8_t syndrome = uint8_t((word >> 32) & 0x7F) ^ kInvertedCheckBits ^ ecc_check_bits(stored);
  decoded.entry = stored;
  if (syndrome == 0) return decoded;
  decoded.result = EccResult::kCorrected;
  if ((syndrome & (syndrome - 1)) == 0) {
    decoded.flipped_bit = 32 + __builtin_ctz(syndrome);
    return decoded;
  }
  for (int bit = 0; bit < 32; bit++) {
    if (ecc_column(bit) != syndrome) continue;
    decoded.entry = stored ^ (uint32_t(1) << bit);
    decoded.flipped_bit = bit;
    return decoded;
  }
  decoded.result = EccResult::kUncorrectable;
  decoded.entry = 0;
  return decoded;
}

}  // namespace bss
