#include "slices.h"

#include <algorithm>

#include "Vbss_top.h"
#include "reference_model.h"
#include "scoreboard.h"
#include "signals.h"

namespace bss {

void SliceModel::reset() {
  outstanding_.clear();
  credits_.clear();
  manual_credits_.clear();
  faults_.clear();
  nacking_ = false;
  last_respond_at_ = 0;
  ready = rsp_valid = rsp_nack = credit_valid = false;
}

void SliceModel::drive(Random& rng, uint64_t cycle) {
  ready = rng.chance(config.ready);
  rsp_valid = false;
  rsp_nack = false;
  response_idle_ = response_ack_in_window_ = response_wrong_tag_ = false;

  // Response to the oldest request
  if (!outstanding_.empty() && outstanding_.front().respond_at <= cycle) {
    const Request& front = outstanding_.front();
    rsp_valid = true;
    rsp_tag = front.tag;
    if (front.restart) nacking_ = false;
    if (nacking_) {
      rsp_nack = true;
      if (!faults_.empty() && faults_.front() == SliceFault::kAckInWindow) {
        rsp_nack = false;
        response_ack_in_window_ = true;
        faults_.pop_front();
      }
    } else if (rng.chance(config.nack)) {
      rsp_nack = true;
      nacking_ = true;
    }
    if (!faults_.empty() && faults_.front() == SliceFault::kRspTag) {
      rsp_tag = uint8_t((front.tag + rng.range(1, 127)) & 0x7F);
      response_wrong_tag_ = true;
      faults_.pop_front();
    }
  } else if (outstanding_.empty() && !faults_.empty() && faults_.front() == SliceFault::kRspIdle) {
    rsp_valid = true;
    rsp_tag = uint8_t(rng.range(0, 127));
    rsp_nack = rng.chance(0.5);
    response_idle_ = true;
    faults_.pop_front();
  }

  // Credit return, at most one a cycle
  credit_valid = false;
  credit_manual_ = false;
  if (!manual_credits_.empty()) {
    credit_valid = true;
    credit_manual_ = true;
    credit_partition = uint8_t(manual_credits_.front());
  } else if (!config.hold_credits && !credits_.empty()) {
    auto earliest = std::min_element(credits_.begin(), credits_.end(),
                                     [](const Credit& a, const Credit& b) { return a.due < b.due; });
    if (earliest->due <= cycle) {
      credit_valid = true;
      credit_partition = uint8_t(earliest->partition);
    }
  }
}

void SliceModel::accept(uint8_t tag, int partition, bool restart, uint64_t cycle, Random& rng) {
  uint64_t respond_at = cycle + uint64_t(std::max(1, int(rng.range(config.latency_min, config.latency_max))));
  respond_at = std::max(respond_at, last_respond_at_ + 1);
  last_respond_at_ = respond_at;
  outstanding_.push_back(Request{tag, partition, restart, respond_at});
}

void SliceModel::responded(uint64_t cycle, Scoreboard& scoreboard, ReferenceModel& model, Random& rng) {
  if (credit_valid) {
    if (credit_manual_) {
      manual_credits_.pop_front();
    } else {
      auto match = std::find_if(credits_.begin(), credits_.end(), [&](const Credit& credit) {
        return credit.partition == credit_partition && credit.due <= cycle;
      });
      credits_.erase(match);
    }
    model.credit_return(index, credit_partition, cycle);
  }

  if (!rsp_valid) return;
  if (response_idle_) {
    model.slice_error(kCauseRspIdle, index, rsp_tag, cycle);
    scoreboard.on_slice_idle_response(index, cycle);
    return;
  }
  Request front = outstanding_.front();
  outstanding_.pop_front();
  if (response_wrong_tag_)
    model.slice_error(kCauseRspTag, index, rsp_tag, cycle);
  else if (response_ack_in_window_)
    model.slice_error(kCauseAckInWindow, index, rsp_tag, cycle);
  scoreboard.on_slice_response(index, rsp_nack, cycle);
  if (rsp_nack) {
    nacks_sent++;
  } else {
    uint64_t due = cycle + uint64_t(rng.range(config.credit_delay_min, config.credit_delay_max));
    credits_.push_back(Credit{due, front.partition});
  }
}

void SliceArray::drive(Vbss_top* top, Random& rng, uint64_t cycle) {
  uint16_t ready = 0, rsp_valid = 0, rsp_nack = 0, credit_valid = 0;
  for (int s = 0; s < kSlices; s++) {
    SliceModel& model = slice[s];
    model.drive(rng, cycle);
    ready |= uint16_t(model.ready) << s;
    rsp_valid |= uint16_t(model.rsp_valid) << s;
    rsp_nack |= uint16_t(model.rsp_nack) << s;
    credit_valid |= uint16_t(model.credit_valid) << s;
    set_bits(top->slice_rsp_tag, 7 * s, 7, model.rsp_tag);
    set_bits(top->slice_credit_partition, 5 * s, 5, model.credit_partition);
  }
  top->slice_req_ready = ready;
  top->slice_rsp_valid = rsp_valid;
  top->slice_rsp_nack = rsp_nack;
  top->slice_credit_valid = credit_valid;
}

void SliceArray::sample(Vbss_top* top, uint64_t cycle, Scoreboard& scoreboard, ReferenceModel& model, Random& rng) {
  uint16_t handshakes = top->slice_req_valid & top->slice_req_ready;
  for (int s = 0; s < kSlices; s++) {
    if (bit(handshakes, s)) {
      slice[s].accept(uint8_t(get_bits(top->slice_req_tag, 7 * s, 7)),
                      int(get_bits(top->slice_req_partition, 5 * s, 5)), bit(top->slice_req_restart, s), cycle, rng);
    }
    slice[s].responded(cycle, scoreboard, model, rng);
  }
}

}  // namespace bss
