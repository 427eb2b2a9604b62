#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "types.h"

class Vbss_top;

namespace bss {

class Scoreboard;
class ReferenceModel;

struct SliceConfig {
  double ready = 1.0;
  int latency_min = 4;  // cycles from request handshake to response
  int latency_max = 24;
  double nack = 0;
  int credit_delay_min = 1;  // cycles from ACK to credit return
  int credit_delay_max = 32;
  bool hold_credits = false;  // keep ACKed credits until released
};

enum class SliceFault { kRspIdle, kRspTag, kAckInWindow };

// One LLC slice: request sink, in-order responder with go-back-N, credit source
class SliceModel {
 public:
  int index = 0;
  SliceConfig config;

  void reset();
  void inject(SliceFault fault) { faults_.push_back(fault); }
  void inject_credit(int partition) { manual_credits_.push_back(partition); }
  void release_credits() { config.hold_credits = false; }
  size_t outstanding() const { return outstanding_.size(); }
  bool idle() const { return outstanding_.empty() && credits_.empty() && manual_credits_.empty(); }
  int held_credits() const { return int(credits_.size()); }

  // Values driven this cycle
  bool ready = false;
  bool rsp_valid = false;
  uint8_t rsp_tag = 0;
  bool rsp_nack = false;
  bool credit_valid = false;
  uint8_t credit_partition = 0;

  void drive(Random& rng, uint64_t cycle);
  void accept(uint8_t tag, int partition, bool restart, uint64_t cycle, Random& rng);
  void responded(uint64_t cycle, Scoreboard& scoreboard, ReferenceModel& model, Random& rng);

  uint64_t nacks_sent = 0;

 private:
  struct Request {
    uint8_t tag;
    int partition;
    bool restart;
    uint64_t respond_at;
  };
  struct Credit {
    uint64_t due;
    int partition;
  };

  std::deque<Request> outstanding_;
  std::vector<Credit> credits_;
  std::deque<int> manual_credits_;
  std::deque<SliceFault> faults_;
  bool nacking_ = false;
  uint64_t last_respond_at_ = 0;
  bool response_is_fault_ = false;
  int response_partition_ = 0;
  bool response_idle_ = false;
  bool response_ack_in_window_ = false;
  bool response_wrong_tag_ = false;
  bool credit_manual_ = false;
};

class SliceArray {
 public:
  SliceModel slice[kSlices];

  SliceArray() {
    for (int s = 0; s < kSlices; s++) slice[s].index = s;
  }
  void reset() {
    for (SliceModel& model : slice) model.reset();
  }
  void configure(const SliceConfig& config) {
    for (SliceModel& model : slice) model.config = config;
  }
  bool idle() const {
    for (const SliceModel& model : slice)
      if (!model.idle()) return false;
    return true;
  }
  void drive(Vbss_top* top, Random& rng, uint64_t cycle);
  void sample(Vbss_top* top, uint64_t cycle, Scoreboard& scoreboard, ReferenceModel& model, Random& rng);
};

}  // namespace bss
