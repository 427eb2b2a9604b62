#include "upstream.h"

#include <algorithm>

#include "Vbss_top.h"
#include "scoreboard.h"
#include "signals.h"

namespace bss {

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
  if (burst.beats.empty()) {
    std::vector<uint64_t> addresses = beat_addresses(burst.addr, burst.len, burst.size, burst.burst);
    for (uint64_t address : addresses) {
      Beat beat;
      beat.serial = next_serial_++;
      beat.data = LineData::signature(beat.serial, beat_strobe(address, burst.size));
      burst.beats.push_back(beat);
    }
  } else {
    for (Beat& beat : burst.beats) {
      beat.serial = next_serial_++;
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

void UpstreamMaster::read(const ReadRequest& request) { reads_.push_back(request); }

UpstreamMaster::Pending* UpstreamMaster::find(uint64_t ordinal) {
  if (bursts_.empty()) return nullptr;
  uint64_t first = bursts_.front().ordinal;
  if (ordinal < first || ordinal - first >= bursts_.size()) return nullptr;
  return &bursts_[size_t(ordinal - first)];
}

void UpstreamMaster::drive(Vbss_top* top, Random& rng, uint64_t cycle) {
  // AW
  if (!aw_valid_) {
    Pending* next = find(aw_next_);
    if (next && !rng.chance(config.aw_gap)) {
      aw_valid_ = true;
      aw_valid_ordinal_ = aw_next_;
      next->aw_offered = true;
    }
  }
  top->s_axi_awvalid = aw_valid_;
  if (aw_valid_) {
    const BurstRequest& request = find(aw_valid_ordinal_)->request;
    top->s_axi_awid = request.awid;
    top->s_axi_awaddr = request.addr & kAddrMask;
    top->s_axi_awlen = request.len;
    top->s_axi_awsize = request.size;
    top->s_axi_awburst = request.burst;
    top->s_axi_awlock = request.lock;
    top->s_axi_awcache = request.cache;
    top->s_axi_awprot = request.prot;
    top->s_axi_awuser = request.user.pack();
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
  top->s_axi_wvalid = w_valid_;
  if (w_valid_) {
    Pending* burst = find(w_burst_);
    const Beat& beat = burst->request.beats[size_t(burst->beats_done)];
    set_line(top->s_axi_wdata, 0, beat.data.bytes.data());
    top->s_axi_wstrb = beat.data.strobe;
    top->s_axi_wlast = burst->beats_done == burst->request.len;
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
  top->s_axi_bready = bready_;
  top->s_axi_rready = rready_;

  // AR
  if (!ar_valid_ && !reads_.empty() && !rng.chance(config.ar_gap)) {
    ar_current_ = reads_.front();
    reads_.pop_front();
    ar_valid_ = true;
  }
  top->s_axi_arvalid = ar_valid_;
  if (ar_valid_) {
    top->s_axi_arid = ar_current_.arid;
    top->s_axi_araddr = ar_current_.addr & kAddrMask;
    top->s_axi_arlen = ar_current_.len;
    top->s_axi_arsize = ar_current_.size;
    top->s_axi_arburst = ar_current_.burst;
    top->s_axi_arlock = ar_current_.lock;
    top->s_axi_arcache = ar_current_.cache;
    top->s_axi_arprot = ar_current_.prot;
  }
}

void UpstreamMaster::sample(Vbss_top* top, uint64_t cycle, Scoreboard& scoreboard) {
  // AW before W, so a W taken with its AW finds the burst
  if (aw_valid_ && top->s_axi_awready) {
    Pending* burst = find(aw_valid_ordinal_);
    burst->aw_done = true;
    burst->aw_cycle = cycle;
    burst->w_release = cycle + 1 + uint64_t(config.w_delay_max > 0 ? mix64(burst->ordinal) % uint64_t(config.w_delay_max + 1) : 0);
    scoreboard.on_aw(burst->ordinal, burst->request, cycle);
    aw_valid_ = false;
    aw_next_++;
  }

  if (w_valid_) {
    if (top->s_axi_wready) {
      Pending* burst = find(w_burst_);
      scoreboard.on_w(burst->ordinal, burst->request, burst->beats_done, cycle);
      w_handshakes++;
      w_valid_ = false;
      if (++burst->beats_done == burst->request.beat_count()) w_burst_++;
    } else {
      w_stall_cycles++;
    }
  }
  while (!bursts_.empty() && bursts_.front().aw_done &&
         bursts_.front().beats_done == bursts_.front().request.beat_count())
    bursts_.pop_front();

  if (top->s_axi_bvalid && bready_) scoreboard.on_b(top->s_axi_bid, top->s_axi_bresp, cycle);

  if (ar_valid_ && top->s_axi_arready) {
    scoreboard.on_ar(ar_current_, cycle);
    ar_valid_ = false;
  }

  if (top->s_axi_rvalid && rready_) scoreboard.on_r(top->s_axi_rid, top->s_axi_rlast, cycle);
}

}  // namespace bss
