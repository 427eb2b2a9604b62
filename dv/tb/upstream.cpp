#include "upstream.h"

#include <algorithm>

#include "Vbss_top.h"
#include "report.h"
#include "scoreboard.h"
#include "signals.h"

namespace bss {

#define BSS_PORT_PINS(prefix)                                                                                   \
  UpstreamPins {                                                                                               \
    top->prefix##awvalid, top->prefix##awready, top->prefix##awid, top->prefix##awaddr, top->prefix##awlen,    \
        top->prefix##awsize, top->prefix##awburst, top->prefix##awlock, top->prefix##awcache,                  \
        top->prefix##awprot, top->prefix##awuser, top->prefix##wvalid, top->prefix##wready,                    \
        top->prefix##wdata, top->prefix##wstrb, top->prefix##wlast, top->prefix##bvalid, top->prefix##bready,  \
        top->prefix##bid, top->prefix##bresp, top->prefix##arvalid, top->prefix##arready, top->prefix##arid,   \
        top->prefix##araddr, top->prefix##arlen, top->prefix##arsize, top->prefix##arburst,                    \
        top->prefix##arlock, top->prefix##arcache, top->prefix##arprot, top->prefix##aruser,                   \
        top->prefix##rvalid, top->prefix##rready, top->prefix##rid, top->prefix##rdata, top->prefix##rresp,    \
        top->prefix##rlast                                                                                     \
  }

UpstreamPins upstream_pins(Vbss_top* top, int port) {
  return port == 0 ? BSS_PORT_PINS(s0_axi_) : BSS_PORT_PINS(s1_axi_);
}

UpstreamStats UpstreamStats::operator-(const UpstreamStats& start) const {
  UpstreamStats window;
  window.w_handshakes = w_handshakes - start.w_handshakes;
  window.w_stall_cycles = w_stall_cycles - start.w_stall_cycles;
  window.aw_handshakes = aw_handshakes - start.aw_handshakes;
  window.b_handshakes = b_handshakes - start.b_handshakes;
  window.ar_handshakes = ar_handshakes - start.ar_handshakes;
  window.r_beats = r_beats - start.r_beats;
  window.r_stall_cycles = r_stall_cycles - start.r_stall_cycles;
  window.r_blocked_cycles = r_blocked_cycles - start.r_blocked_cycles;
  return window;
}

void UpstreamMaster::reset() {
  bursts_.clear();
  aw_next_ = next_ordinal_;
  w_burst_ = next_ordinal_;
  aw_valid_ = false;
  w_valid_ = false;
  reads_.clear();
  ar_valid_ = false;
  bready_stall_left_ = 0;
}

uint64_t UpstreamMaster::write(BurstRequest burst) {
  if (!config.page_crossing && crosses_page(burst.addr, burst.len, burst.size, burst.burst))
    report().error("port %d: write burst at 0x%llx with AWLEN %d AWSIZE %d AWBURST %d crosses its 4 KB page", port_,
                   (unsigned long long)burst.addr, burst.len, burst.size, burst.burst);
  if (burst.beats.empty()) {
    std::vector<uint64_t> addresses = beat_addresses(burst.addr, burst.len, burst.size, burst.burst);
    for (uint64_t address : addresses) {
      Beat beat;
      beat.serial = (*serials_)++;
      beat.data = LineData::signature(beat.serial, beat_strobe(address, burst.size));
      burst.beats.push_back(beat);
    }
  } else {
    for (Beat& beat : burst.beats) {
      beat.serial = (*serials_)++;
      LineData signed_data = LineData::signature(beat.serial, beat.data.strobe);
      beat.data.bytes = signed_data.bytes;
    }
  }
  Pending pending;
  pending.ordinal = next_ordinal_++;
  pending.request = burst;
  bursts_.push_back(pending);
  return pending.ordinal;
}

void UpstreamMaster::read(const ReadRequest& request) {
  if (!config.page_crossing && crosses_page(request.addr, request.len, request.size, request.burst))
    report().error("port %d: read at 0x%llx with ARLEN %d ARSIZE %d ARBURST %d crosses its 4 KB page", port_,
                   (unsigned long long)request.addr, request.len, request.size, request.burst);
  reads_.push_back(request);
}

UpstreamMaster::Pending* UpstreamMaster::find(uint64_t ordinal) {
  if (bursts_.empty()) return nullptr;
  uint64_t first = bursts_.front().ordinal;
  if (ordinal < first || ordinal - first >= bursts_.size()) return nullptr;
  return &bursts_[size_t(ordinal - first)];
}

bool UpstreamMaster::w_waits_on_hold(bool record_free) const {
  if (!w_valid_ || bursts_.empty()) return false;
  uint64_t first = bursts_.front().ordinal;
  if (w_burst_ < first || w_burst_ - first >= bursts_.size()) return false;
  const Pending& burst = bursts_[size_t(w_burst_ - first)];
  return burst.aw_done && (burst.beats_done > 0 || record_free);
}

void UpstreamMaster::drive(const UpstreamPins& pins, Random& rng, uint64_t cycle) {
  // AW
  if (!aw_valid_) {
    Pending* next = find(aw_next_);
    if (next && !rng.chance(config.aw_gap)) {
      aw_valid_ = true;
      aw_valid_ordinal_ = aw_next_;
      next->aw_offered = true;
    }
  }
  pins.awvalid = aw_valid_;
  if (aw_valid_) {
    const BurstRequest& request = find(aw_valid_ordinal_)->request;
    pins.awid = request.awid;
    pins.awaddr = request.addr & kAddrMask;
    pins.awlen = request.len;
    pins.awsize = request.size;
    pins.awburst = request.burst;
    pins.awlock = request.lock;
    pins.awcache = request.cache;
    pins.awprot = request.prot;
    pins.awuser = request.user.pack();
  }

  // W
  if (!w_valid_) {
    Pending* burst = find(w_burst_);
    if (burst) {
      uint64_t offered = aw_valid_ ? aw_valid_ordinal_ + 1 : aw_next_;
      bool allowed = config.w_lead >= 0 ? w_burst_ < offered + uint64_t(config.w_lead)
                                        : burst->aw_done && cycle >= burst->w_release;
      if (allowed && !rng.chance(config.w_gap)) w_valid_ = true;
    }
  }
  pins.wvalid = w_valid_;
  if (w_valid_) {
    Pending* burst = find(w_burst_);
    const Beat& beat = burst->request.beats[size_t(burst->beats_done)];
    set_line(pins.wdata, 0, beat.data.bytes.data());
    pins.wstrb = beat.data.strobe;
    pins.wlast = burst->beats_done == burst->request.len;
  }

  // B AND R
  if (bready_stall_left_ > 0) {
    bready_stall_left_--;
    bready_ = false;
  } else if (rng.chance(config.bready_stall)) {
    bready_stall_left_ = int(rng.range(1, std::max(1, config.bready_stall_max))) - 1;
    bready_ = false;
  } else {
    bready_ = rng.chance(config.bready);
  }
  rready_ = rng.chance(config.rready);
  pins.bready = bready_;
  pins.rready = rready_;

  // AR
  if (!ar_valid_ && !reads_.empty() && !rng.chance(config.ar_gap)) {
    ar_current_ = reads_.front();
    reads_.pop_front();
    ar_valid_ = true;
  }
  pins.arvalid = ar_valid_;
  if (ar_valid_) {
    pins.arid = ar_current_.arid;
    pins.araddr = ar_current_.addr & kAddrMask;
    pins.arlen = ar_current_.len;
    pins.arsize = ar_current_.size;
    pins.arburst = ar_current_.burst;
    pins.arlock = ar_current_.lock;
    pins.arcache = ar_current_.cache;
    pins.arprot = ar_current_.prot;
    pins.aruser = ar_current_.user.pack();
  }
}

void UpstreamMaster::sample(const UpstreamPins& pins, uint64_t cycle, Scoreboard& scoreboard) {
  // AW before W, so a W taken with its AW finds the burst
  if (aw_valid_ && pins.awready) {
    Pending* burst = find(aw_valid_ordinal_);
    burst->aw_done = true;
    burst->aw_cycle = cycle;
    burst->w_release = cycle + 1 + uint64_t(config.w_delay_max > 0 ? mix64(burst->ordinal) % uint64_t(config.w_delay_max + 1) : 0);
    scoreboard.on_aw(port_, burst->ordinal, burst->request, cycle);
    stats.aw_handshakes++;
    aw_valid_ = false;
    aw_next_++;
  }

  if (w_valid_) {
    if (pins.wready) {
      Pending* burst = find(w_burst_);
      scoreboard.on_w(port_, burst->ordinal, burst->request, burst->beats_done, cycle);
      stats.w_handshakes++;
      w_valid_ = false;
      if (++burst->beats_done == burst->request.beat_count()) w_burst_++;
    } else {
      stats.w_stall_cycles++;
    }
  }
  while (!bursts_.empty() && bursts_.front().aw_done &&
         bursts_.front().beats_done == bursts_.front().request.beat_count())
    bursts_.pop_front();

  if (pins.bvalid && bready_) {
    scoreboard.on_b(port_, pins.bid, pins.bresp, cycle);
    stats.b_handshakes++;
  }

  if (ar_valid_ && pins.arready) {
    scoreboard.on_ar(port_, ar_current_, cycle);
    stats.ar_handshakes++;
    ar_valid_ = false;
  }

  if (pins.rvalid && rready_) {
    scoreboard.on_r(port_, pins.rid, pins.rlast, cycle);
    stats.r_beats++;
  } else if (pins.rvalid) {
    stats.r_stall_cycles++;
  }
}

}  // namespace bss
