#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <unordered_map>
#include <vector>

#include "types.h"

class Vbss_top;

namespace bss {

class Scoreboard;

struct MemoryConfig {
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double ar_ready = 1.0;
  int write_latency = 96;  // write complete to B
  int write_jitter = 4;
  int read_latency_min = 20;
  int read_latency_max = 40;
  double r_gap = 0;
  double slverr = 0;  // chance of an error response on a write
  double decerr = 0;
};

// The LLC slices and the memory controller seen as one memory
class MemoryImage {
 public:
  using Line = std::array<uint8_t, kLineBytes>;
  Line read(uint64_t line_addr) const;
  void write(uint64_t line_addr, const uint8_t bytes[kLineBytes], uint64_t strobe);
  size_t size() const { return lines_.size(); }

 private:
  std::unordered_map<uint64_t, Line> lines_;
};

// AXI4 slave for the memory port
class MemoryModel {
 public:
  MemoryConfig config;
  MemoryImage* image = nullptr;

  void reset();
  // The next write to this line address gets the given response
  void inject_error(uint64_t line_addr, int resp) { injected_[line_addr] = resp; }
  bool idle() const { return writes_.empty() && reads_.empty() && aw_.empty() && w_.empty(); }
  size_t outstanding_writes() const { return writes_.size(); }

  // Cycles in which a port had an R beat ready behind the other port's beat held by RREADY low
  uint64_t r_blocked_cycles[2] = {0, 0};

  void drive(Vbss_top* top, Random& rng, uint64_t cycle);
  void sample(Vbss_top* top, uint64_t cycle, Scoreboard& scoreboard, Random& rng);

 private:
  struct Address {
    uint64_t addr;
    uint64_t cycle;
  };
  struct Data {
    std::array<uint8_t, kLineBytes> bytes;
    uint64_t strobe;
    uint64_t cycle;
  };
  struct Write {
    uint64_t addr;
    Data data;
    uint64_t b_due;
    int resp;
  };
  struct Read {
    uint16_t id;  // RID, the port above the upstream ARID
    ReadRequest request;
    std::vector<MemoryImage::Line> beats;
    uint64_t ready_at;
    size_t next_beat = 0;
  };

  void pair_writes(Random& rng);

  std::deque<Address> aw_;
  std::deque<Data> w_;
  std::deque<Write> writes_;
  uint64_t last_b_due_ = 0;
  std::deque<Read> reads_;
  std::unordered_map<uint64_t, int> injected_;

  bool awready_ = false;
  bool wready_ = false;
  bool arready_ = false;
  bool bvalid_ = false;
  bool rvalid_ = false;
};

}  // namespace bss
