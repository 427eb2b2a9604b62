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
  double reorder = 0;  // chance that the next read returned is a later ready one of another ID
  double slverr = 0;  // chance of an error response on a write
  double decerr = 0;
};

// The LLC slices and the memory controller seen as one memory
class MemoryImage {
 public:
  using Line = std::array<uint8_t, kLineBytes>;
  Line read(uint64_t line_addr) const;
  // A stash lands in a slice, and the cycle of its ACK is kept for the fill check
  void write(uint64_t line_addr, const uint8_t bytes[kLineBytes], uint64_t strobe, uint64_t cycle = 0,
             bool stash = false);
  size_t size() const { return lines_.size(); }
  // Cycle of the latest stash ACK of the line, or 0
  uint64_t last_stash(uint64_t line_addr) const;
  void clear_stashes() { stashes_.clear(); }

 private:
  std::unordered_map<uint64_t, Line> lines_;
  std::unordered_map<uint64_t, uint64_t> stashes_;
};

// A hinted read's fill of one line into an LLC way
struct Fill {
  uint64_t cycle;  // the read's last R beat
  uint64_t line_addr;
  int slice;
  int way;
  int partition;
  uint16_t way_mask;
};

// Every read on the memory port with its ARUSER
struct MemoryRead {
  uint64_t cycle;  // AR handshake
  uint16_t id;
  uint64_t addr;
  uint32_t hint;
  uint64_t last_beat = 0;
  int lines = 0;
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

  // LLC WAYS
  // The memory side fills a hinted read's lines at its last R beat, each into one way of its mask in the
  // slice the hint names. Reset empties the LLC as it resets the slices.
  const std::vector<Fill>& fills() const { return fills_; }
  const std::vector<MemoryRead>& issued_reads() const { return issued_; }
  uint64_t way_line(int slice, int way) const { return llc_[size_t(slice)][size_t(way)]; }
  uint64_t hidden_writes() const { return hidden_; }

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
    std::vector<uint64_t> lines;  // line of each beat
    uint64_t ready_at;
    size_t next_beat = 0;
    uint64_t ar_cycle = 0;  // its data was read from the image in this cycle
    uint32_t hint = 0;
    size_t issued = 0;  // index in issued_
  };
  void fill(const Read& read, uint64_t cycle);
  size_t current_ = 0;  // index in reads_ of the read whose beats are returned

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
  std::vector<Fill> fills_;
  std::vector<MemoryRead> issued_;
  std::array<std::array<uint64_t, 16>, kSlices> llc_{};  // line address + 1 of each way, 0 when empty
  uint64_t hidden_ = 0;
};

}  // namespace bss
