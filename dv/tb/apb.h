#pragma once

#include <cstdint>

#include "types.h"

class Vbss_top;

namespace bss {

class ReferenceModel;

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t cycle = 0;  // access phase cycle that completed
  int wait_states = 0;
};

// APB4 master, one transfer at a time
class ApbMaster {
 public:
  void reset() { state_ = kIdle; }
  void start(bool write, uint16_t addr, uint32_t wdata);
  bool busy() const { return state_ != kIdle; }
  bool done() const { return done_; }
  const ApbResult& result() const { return result_; }
  uint16_t addr() const { return addr_; }
  bool begun_in_reset() const { return begun_in_reset_; }

  void drive(Vbss_top* top, Random& rng);
  void sample(Vbss_top* top, uint64_t cycle, ReferenceModel& model, bool active);

 private:
  enum State { kIdle, kSetup, kAccess };
  State state_ = kIdle;
  bool write_ = false;
  uint16_t addr_ = 0;
  uint32_t wdata_ = 0;
  bool done_ = false;
  int waits_ = 0;
  uint64_t setup_cycle_ = 0;
  bool begun_in_reset_ = false;  // part of the transfer fell in reset
  ApbResult result_;
};

}  // namespace bss
