#pragma once

#include "tests.h"

namespace bss {

// THE 95% STREAM
constexpr uint64_t kStreamCycles = 20000;
constexpr int kStreamTags = 100;

// Slices and memory as the performance targets define them
inline void stream_neighbours(Bench& bench) {
  SliceConfig slice;
  slice.ready = 1.0;
  slice.latency_min = 4;
  slice.latency_max = 24;
  slice.nack = 0;
  slice.credit_delay_min = 1;
  slice.credit_delay_max = 32;
  bench.slices.configure(slice);
  bench.memory.config = MemoryConfig();
  bench.memory.config.write_jitter = 2;
}

// One TPH burst of full lines to a line address
inline BurstRequest stream_line(uint8_t awid, uint64_t line, int tag, int len = 0) {
  BurstRequest burst;
  burst.awid = awid;
  burst.addr = line << 6;
  burst.len = uint8_t(len);
  burst.user.tph = true;
  burst.user.st = uint16_t(tag);
  return burst;
}

inline TrafficProfile stream_profile(int ids) {
  TrafficProfile profile;
  profile.id_count = ids;
  profile.pool_chance = 0;
  profile.len_min = 0;
  profile.len_max = 3;
  profile.tph_absent = 0;
  profile.tag_min = 0;
  profile.tag_max = kStreamTags - 1;
  return profile;
}

}  // namespace bss
