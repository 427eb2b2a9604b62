#include "apb.h"

#include "Vbss_top.h"
#include "reference_model.h"
#include "report.h"

namespace bss {

void ApbMaster::start(bool write, uint16_t addr, uint32_t wdata) {
  state_ = kSetup;
  begun_in_reset_ = false;
  write_ = write;
  addr_ = addr;
  wdata_ = wdata;
  done_ = false;
  waits_ = 0;
}

void ApbMaster::drive(Vbss_top* top, Random& rng) {
  top->apb_psel = state_ != kIdle;
  top->apb_penable = state_ == kAccess;
  if (state_ == kSetup) {
    top->apb_pwrite = write_;
    top->apb_paddr = addr_;
    top->apb_pwdata = write_ ? wdata_ : uint32_t(rng.next());

    // Strobes and protection are ignored by the block, so they are random
    top->apb_pstrb = uint8_t(rng.range(0, 15));
    top->apb_pprot = uint8_t(rng.range(0, 7));
  }
}

void ApbMaster::sample(Vbss_top* top, uint64_t cycle, ReferenceModel& model, bool active) {
  if (state_ == kSetup) {
    setup_cycle_ = cycle;
    begun_in_reset_ = !active;
    state_ = kAccess;
    return;
  }
  if (state_ != kAccess) return;
  if (!active) begun_in_reset_ = true;
  if (!top->apb_pready) {
    if (!active || begun_in_reset_) return;
    waits_++;
    return;
  }
  if (!active) {
    report().error("APB access completed while the block is in reset");
    return;
  }
  result_.data = top->apb_prdata;
  result_.slverr = top->apb_pslverr;
  result_.cycle = cycle;
  result_.wait_states = waits_;
  state_ = kIdle;
  done_ = true;
  model.apb_timing(setup_cycle_, cycle, write_, addr_, result_.slverr);
  model.apb_access(begun_in_reset_ ? cycle : setup_cycle_, cycle, write_, addr_, wdata_, result_.data,
                   result_.slverr);
}

}  // namespace bss
