#pragma once

#include <cstdint>
#include <deque>

#include "types.h"

class Vbss_top;

namespace bss {

class Scoreboard;

struct UpstreamConfig {
  double aw_gap = 0;     // chance of an idle AW cycle before a burst
  double w_gap = 0;      // chance of an idle W cycle before a beat
  int w_lead = 0;        // W of burst k may be offered while AW k + w_lead or earlier is offered
  int w_delay_max = 0;   // with w_lead below 0, W waits 0 to this many cycles after its AW handshake
  double bready = 1.0;
  double bready_stall = 0;  // chance of starting a run of BREADY low
  int bready_stall_max = 0;  // longest run, in cycles
  double rready = 1.0;
  double ar_gap = 0;
};

// Upstream AXI4 master
class UpstreamMaster {
 public:
  UpstreamConfig config;

  void reset();
  uint64_t write(BurstRequest burst);  // returns the burst ordinal
  void read(const ReadRequest& request);
  size_t queued_bursts() const { return bursts_.size(); }
  size_t queued_reads() const { return reads_.size() + (ar_valid_ ? 1 : 0); }
  bool idle() const { return bursts_.empty() && reads_.empty() && !ar_valid_; }
  uint64_t next_serial() const { return next_serial_; }

  void drive(Vbss_top* top, Random& rng, uint64_t cycle);
  void sample(Vbss_top* top, uint64_t cycle, Scoreboard& scoreboard);

  // STATISTICS
  uint64_t w_handshakes = 0;
  uint64_t w_stall_cycles = 0;  // WVALID high and WREADY low

 private:
  struct Pending {
    uint64_t ordinal;
    BurstRequest request;
    bool aw_offered = false;
    bool aw_done = false;
    uint64_t aw_cycle = 0;
    uint64_t w_release = 0;  // first cycle W may be offered when it trails its AW
    int beats_done = 0;
  };

  Pending* find(uint64_t ordinal);

  std::deque<Pending> bursts_;
  uint64_t next_ordinal_ = 0;
  uint64_t next_serial_ = 1;
  uint64_t aw_next_ = 0;  // ordinal of the next AW to offer
  uint64_t w_burst_ = 0;  // ordinal of the burst whose W beats are being offered
  bool aw_valid_ = false;
  bool w_valid_ = false;
  uint64_t aw_valid_ordinal_ = 0;

  std::deque<ReadRequest> reads_;
  bool ar_valid_ = false;
  ReadRequest ar_current_;
  bool bready_ = true;
  int bready_stall_left_ = 0;
  bool rready_ = true;
};

}  // namespace bss
