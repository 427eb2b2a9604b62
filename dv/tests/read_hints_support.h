#pragma once

#include <cstdint>
#include <vector>

#include "directed_support.h"

namespace bss {
namespace hints {

using directed::kMemoryTag;
using directed::kRid;

// Tags of the read hint tests, beside those of the steering bank
constexpr int kNearTag = 200;
constexpr int kHomeTag = 201;
constexpr int kForcedTag = 202;
constexpr int kReservedTag = 203;
constexpr int kZeroTag = 204;
constexpr int kBadTag = 205;
constexpr int kRegulatedTag = 206;
constexpr int kNearPartition = 3;
constexpr int kHomePartition = 4;
constexpr int kForcedPartition = 5;
constexpr int kZeroPartition = 6;
constexpr int kRegulatedPartition = 8;
constexpr int kNearCluster = 5;
constexpr int kForcedSlice = 9;
constexpr uint16_t kNearWays = 0x0FF0;
constexpr uint16_t kForcedWays = 0x00FF;

// The steering bank with READ_HINT set and a tag for every action
inline Bank hint_bank() {
  Bank bank = directed::steering_bank();
  bank.mode |= reg::kModeReadHint;
  bank.tag[kNearTag] = TagEntry{kActionStashNear, false, 0, kNearCluster, kNearPartition, kNearWays}.encode();
  bank.tag[kHomeTag] = TagEntry{kActionStashHome, false, 0, 0, kHomePartition, 0xFFFF}.encode();
  bank.tag[kForcedTag] = TagEntry{kActionStashHome, true, kForcedSlice, 0, kForcedPartition, kForcedWays}.encode();
  bank.tag[kReservedTag] = TagEntry{kActionReserved, false, 0, 0, 2, 0xFFFF}.encode();
  bank.tag[kZeroTag] = TagEntry{kActionStashNear, false, 0, 2, kZeroPartition, 0x000F}.encode();
  bank.tag[kRegulatedTag] = TagEntry{kActionStashNear, false, 0, 1, kRegulatedPartition, 0xFFFF}.encode();
  bank.part_ways[kZeroPartition] = 0xFFF0;
  bank.part_ways[kNearPartition] = 0x3FF0;
  return bank;
}

// Hints as the specification builds them from the entries above, with the reset cluster map
inline uint32_t near_hint() { return HintWord::make(false, kNearCluster, kNearPartition, kNearWays & 0x3FF0); }
inline uint32_t home_hint(uint64_t first_line) { return HintWord::make(true, home_slice(first_line), kHomePartition, 0xFFFF); }
inline uint32_t forced_hint() { return HintWord::make(false, kForcedSlice, kForcedPartition, kForcedWays); }

inline ReadRequest hint_read(uint8_t arid, uint64_t line_addr, int tag, int beats = 1) {
  ReadRequest read;
  read.arid = arid;
  read.addr = (line_addr & kLineAddrMask) << 6;
  read.len = uint8_t(beats - 1);
  read.user.tph = true;
  read.user.st = uint16_t(tag);
  read.user.rid = kRid;
  return read;
}

// Reads on the memory port from the given index on that went out hinted
inline int hinted_since(const Bench& bench, size_t first) {
  int count = 0;
  const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
  for (size_t i = first; i < issued.size(); i++) count += HintWord::valid(issued[i].hint);
  return count;
}

// Waits for the next read on the memory port and returns its index
inline size_t wait_issued(Bench& bench, size_t count, const char* what) {
  bench.wait_until([&] { return bench.memory.issued_reads().size() > count; }, 4000, what);
  return count;
}

}  // namespace hints
}  // namespace bss
