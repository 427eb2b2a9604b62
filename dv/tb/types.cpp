#include "types.h"

namespace bss {

namespace {

std::vector<uint64_t> addresses_of(uint64_t addr, int len, int size, int burst, bool stay_in_page) {
  if (size > 6) size = 6;
  if (burst == kBurstReserved) burst = kBurstIncr;
  if (burst == kBurstWrap && len != 1 && len != 3 && len != 7 && len != 15) burst = kBurstIncr;
  uint64_t bytes = uint64_t(1) << size;
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t page_base = addr & ~uint64_t(kPageBytes - 1);
  int count = len + 1;
  std::vector<uint64_t> result;
  result.reserve(count);
  result.push_back(addr & kAddrMask);
  for (int n = 1; n < count; n++) {
    uint64_t beat = addr;
    if (burst == kBurstIncr) {
      beat = aligned + uint64_t(n) * bytes;
      if (stay_in_page) beat = page_base | (beat & (kPageBytes - 1));
    } else if (burst == kBurstWrap) {
      uint64_t container = bytes * uint64_t(count);
      uint64_t boundary = aligned / container * container;
      beat = boundary + (aligned - boundary + uint64_t(n) * bytes) % container;
    }
    result.push_back(beat & kAddrMask);
  }
  return result;
}

}  // namespace

std::vector<uint64_t> beat_addresses(uint64_t addr, int len, int size, int burst) {
  return addresses_of(addr, len, size, burst, true);
}

std::vector<uint64_t> read_beat_addresses(uint64_t addr, int len, int size, int burst) {
  return addresses_of(addr, len, size, burst, false);
}

bool crosses_page(uint64_t addr, int len, int size, int burst) {
  uint64_t page = (addr & kAddrMask) / kPageBytes;
  for (uint64_t address : read_beat_addresses(addr, len, size, burst))
    if (address / kPageBytes != page) return true;
  return false;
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
