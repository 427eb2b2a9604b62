#include "types.h"

namespace bss {

std::vector<uint64_t> beat_addresses(uint64_t addr, int len, int size, int burst) {
  if (size > 6) size = 6;
  if (burst == kBurstReserved) burst = kBurstIncr;
  if (burst == kBurstWrap && len != 1 && len != 3 && len != 7 && len != 15) burst = kBurstIncr;
  uint64_t bytes = uint64_t(1) << size;
  uint64_t aligned = addr & ~(bytes - 1);
  int count = len + 1;
  std::vector<uint64_t> result;
  result.reserve(count);
  result.push_back(addr & kAddrMask);
  for (int n = 1; n < count; n++) {
    uint64_t beat = addr;
    if (burst == kBurstIncr) {
      beat = aligned + uint64_t(n) * bytes;
    } else if (burst == kBurstWrap) {
      uint64_t container = bytes * uint64_t(count);
      uint64_t boundary = aligned / container * container;
      beat = boundary + (aligned - boundary + uint64_t(n) * bytes) % container;
    }
    result.push_back(beat & kAddrMask);
  }
  return result;
}

uint64_t beat_strobe(uint64_t addr, int size) {
  if (size > 6) size = 6;
  uint64_t bytes = uint64_t(1) << size;
  int lower = int(addr % kLineBytes);
  int upper = int((addr & ~(bytes - 1)) % kLineBytes + bytes - 1);
  uint64_t strobe = 0;
  for (int i = lower; i <= upper; i++) strobe |= uint64_t(1) << i;
  return strobe;
}

}  // namespace bss
