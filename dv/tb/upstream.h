#pragma once

#include <cstdint>
#include <deque>

#include "types.h"
#include "verilated.h"

class Vbss_top;

namespace bss {

class Scoreboard;

constexpr int kPorts = 2;

// One upstream port's signals on the top
struct UpstreamPins {
  CData& awvalid;
  CData& awready;
  CData& awid;
  QData& awaddr;
  CData& awlen;
  CData& awsize;
  CData& awburst;
  CData& awlock;
  CData& awcache;
  CData& awprot;
  QData& awuser;
  CData& wvalid;
  CData& wready;
  VlWide<16>& wdata;
  QData& wstrb;
  CData& wlast;
  CData& bvalid;
  CData& bready;
  CData& bid;
  CData& bresp;
  CData& arvalid;
  CData& arready;
  CData& arid;
  QData& araddr;
  CData& arlen;
  CData& arsize;
  CData& arburst;
  CData& arlock;
  CData& arcache;
  CData& arprot;
  QData& aruser;
  CData& rvalid;
  CData& rready;
  CData& rid;
  VlWide<16>& rdata;
  CData& rresp;
  CData& rlast;
};

UpstreamPins upstream_pins(Vbss_top* top, int port);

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
  bool page_crossing = false;  // a test may offer bursts that cross their 4 KB page
};

// Running counts of one port; the difference of two snapshots covers a window
struct UpstreamStats {
  uint64_t w_handshakes = 0;
  uint64_t w_stall_cycles = 0;  // WVALID high and WREADY low
  uint64_t aw_handshakes = 0;
  uint64_t b_handshakes = 0;
  uint64_t ar_handshakes = 0;
  uint64_t r_beats = 0;
  uint64_t r_stall_cycles = 0;    // RVALID high and RREADY low
  uint64_t r_blocked_cycles = 0;  // an R beat of this port is ready in memory behind the other port's stalled beat

  UpstreamStats operator-(const UpstreamStats& start) const;
};

// Upstream AXI4 master of one port. Both masters draw line serials from one counter, so every line of a
// run has its own data signature.
class UpstreamMaster {
 public:
  UpstreamConfig config;
  UpstreamStats stats;

  void attach(int port, uint64_t* serials) {
    port_ = port;
    serials_ = serials;
  }
  int port() const { return port_; }
  void reset();
  uint64_t write(BurstRequest burst);  // returns the burst ordinal, counted per port
  void read(const ReadRequest& request);
  size_t queued_bursts() const { return bursts_.size(); }
  size_t queued_reads() const { return reads_.size() + (ar_valid_ ? 1 : 0); }
  bool idle() const { return bursts_.empty() && reads_.empty() && !ar_valid_; }
  uint64_t next_serial() const { return *serials_; }
  // A W beat is offered whose AW was taken in an earlier cycle, and a burst record is free if it is the
  // first beat, so of the WREADY conditions only the holding register can be unmet
  bool w_waits_on_hold(bool record_free) const;

  void drive(const UpstreamPins& pins, Random& rng, uint64_t cycle);
  void sample(const UpstreamPins& pins, uint64_t cycle, Scoreboard& scoreboard);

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

  int port_ = 0;
  uint64_t own_serials_ = 1;
  uint64_t* serials_ = &own_serials_;
  std::deque<Pending> bursts_;
  uint64_t next_ordinal_ = 0;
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
