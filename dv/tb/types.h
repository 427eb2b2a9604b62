#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "spec.h"

namespace bss {

class Random {
 public:
  explicit Random(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  uint64_t next() { return engine_(); }
  // Uniform in [low, high]
  int64_t range(int64_t low, int64_t high) {
    if (high <= low) return low;
    return low + int64_t(engine_() % uint64_t(high - low + 1));
  }
  bool chance(double probability) {
    if (probability <= 0) return false;
    if (probability >= 1) return true;
    return double(engine_() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }
  template <typename T>
  const T& pick(const std::vector<T>& items) {
    return items[size_t(range(0, int64_t(items.size()) - 1))];
  }

 private:
  std::mt19937_64 engine_;
};

inline uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

struct LineData {
  std::array<uint8_t, kLineBytes> bytes{};
  uint64_t strobe = 0;

  // Signature bytes make every line write of a run distinct
  static LineData signature(uint64_t serial, uint64_t strobe) {
    LineData data;
    data.strobe = strobe;
    for (int i = 0; i < kLineBytes; i += 8) {
      uint64_t word = mix64(serial * 8 + uint64_t(i / 8));
      for (int k = 0; k < 8; k++) data.bytes[i + k] = uint8_t(word >> (8 * k));
    }
    return data;
  }

  bool same_strobed(const uint8_t other[kLineBytes], uint64_t other_strobe) const {
    if (other_strobe != strobe) return false;
    for (int i = 0; i < kLineBytes; i++)
      if (((strobe >> i) & 1) && bytes[i] != other[i]) return false;
    return true;
  }
};

struct Beat {
  uint64_t serial = 0;
  LineData data;
};

struct BurstRequest {
  uint8_t awid = 0;
  uint64_t addr = 0;
  uint8_t len = 0;  // beats minus one
  uint8_t size = 6;
  uint8_t burst = kBurstIncr;
  uint8_t cache = 0;
  uint8_t prot = 0;
  bool lock = false;
  Sideband user;
  std::vector<Beat> beats;  // filled by the master when empty

  int beat_count() const { return int(len) + 1; }
};

struct ReadRequest {
  uint8_t arid = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 6;
  uint8_t burst = kBurstIncr;
  uint8_t cache = 0;
  uint8_t prot = 0;
  bool lock = false;
  Sideband user;  // ARUSER, in the AWUSER layout
};

// Beat addresses of a write by the AXI rules, with AWSIZE above 6 taken as 6 and burst type 3 as INCR. Only
// bits [11:0] step, so an INCR burst that would cross its 4 KB page wraps to the start of the page.
std::vector<uint64_t> beat_addresses(uint64_t addr, int len, int size, int burst);

// Beat addresses of a read as the memory serves it, which go on into the next page when the AR crosses
std::vector<uint64_t> read_beat_addresses(uint64_t addr, int len, int size, int burst);

// Some beat of the burst lies outside the page of its start address, which AXI forbids
bool crosses_page(uint64_t addr, int len, int size, int burst);

// Natural strobe of a beat at the given address and size
uint64_t beat_strobe(uint64_t addr, int size);

}  // namespace bss
