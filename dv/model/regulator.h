#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "bank.h"
#include "spec.h"

namespace bss {

// Token counts, period counter and bank of the bandwidth regulators.
//
// The counts follow exactly from the decisions, but a decision that the credit bounds leave open leaves its
// token open too. The tracker therefore keeps a small set of worlds, each with a range per count and the
// outcome it assumed for every line whose outcome differs between worlds. A line's first request removes the
// worlds that assumed another outcome. When there are too many worlds they are merged into ranges.
class RegulatorTracker {
 public:
  // What the regulator leaves possible for one stash line, over every world
  struct Choice {
    bool primary = false;  // stash in the entry partition
    bool donor = false;
    bool memory = false;
    Tri throttled = Tri::kNo;
  };

  // The credit side of a stash line's decision, from the model's credit bounds
  struct Request {
    uint64_t serial = 0;
    uint64_t cycle = 0;  // decision cycle
    int partition = 0;   // entry partition
    int donor = 0;
    Tri primary_credit = Tri::kNo;  // kNo also for a zero effective mask
    bool donor_path = false;        // DONOR mode and a nonzero donor mask
    Tri donor_credit = Tri::kNo;
    bool primary_shrunk = false;  // held back by a shrink, so memory without a token is allowed too
    bool donor_shrunk = false;
    bool window_open = false;  // the entry cycle is known only within a window, so the decision cycle too
    uint64_t latest = 0;       // the last cycle the decision may come in
  };

  RegulatorTracker() { reset(); }
  void reset();

  // BANK
  void committed(uint64_t cycle);
  int bank() const { return bank_; }
  // The bank that a line accepted in the given cycle takes
  int bank_for(uint64_t cycle, int active_bank) const;

  // DECISIONS
  // The decision of a stash line, with its token taken in every world
  Choice decide(const Request& request, const Bank& bank);
  // End of a cycle: switch to R(c+1) and refill. uncertain: R(c+1) may also be the other bank.
  void end_cycle(uint64_t cycle, const Bank banks[2], int next_bank, bool uncertain);
  void resolve_slice(uint64_t serial, int partition);
  void resolve_memory(uint64_t serial, bool redirected);

  // READS
  // A hint-eligible read with a stash candidate in partition p. Throttled when EN[p] is set and the count is
  // zero or below, else it takes a token for each of its lines when charge is set (no zero mask and no
  // shrink), so the count may go below zero.
  Tri decide_read(uint64_t serial, uint64_t cycle, int partition, int lines, bool charge, const Bank& bank,
                  bool window_open, uint64_t latest);
  // What the memory port showed: took (HINT = 1), or not took (HINT = 0 with no dropped or cleared hint possible)
  void resolve_read(uint64_t serial, bool took);

  // REGISTERS
  bool empty_allows(uint64_t cycle, uint32_t value) const;
  std::string describe_empty(uint64_t cycle) const;
  void throttle_range(int partition, uint64_t cycle, uint64_t* low, uint64_t* high) const;
  void throttle_clear(int partition, uint64_t cycle);

  // COVERAGE
  uint64_t throttled_lines() const { return throttled_lines_; }  // may have been throttled
  uint64_t throttled_certain() const { return throttled_certain_; }
  uint64_t open_decisions() const { return open_decisions_; }  // outcome differed between worlds
  uint64_t donor_refusals() const { return donor_refusals_; }  // lines the donor's regulator may refuse
  uint64_t switches() const { return switches_; }
  uint64_t loads() const { return loads_; }  // switches that loaded a newly enabled bucket
  uint64_t merges() const { return merges_; }
  size_t worlds() const { return worlds_.size(); }
  uint64_t blurs() const { return blurs_; }  // the bank or a decision cycle was open
  uint64_t negative_reads() const { return negative_reads_; }  // hinted reads that surely left a count below zero

  static constexpr size_t kMaxWorlds = 64;
  static constexpr int kThrottled = -2;  // outcome of a throttled line
  static constexpr int kNoToken = -1;    // memory, or a stash in a partition without regulator

 private:
  struct World {
    std::array<int16_t, kPartitions> low{};  // a hinted read may take a count below zero
    std::array<int16_t, kPartitions> high{};
    std::vector<std::pair<uint64_t, int>> assumed;  // (line serial, outcome)

    bool operator==(const World& other) const;
    bool operator<(const World& other) const;
    int outcome(uint64_t serial) const;  // or INT32_MIN when not assumed
  };

  struct Pending {
    uint32_t enabled = 0;  // EN of every partition in the line's epoch
    int partition = 0;
    size_t event = SIZE_MAX;  // its THROTTLE_COUNT event while the throttle is open
  };

  struct ThrottleEvent {
    uint64_t cycle;
    Tri state;
  };

  void blur(const Bank banks[2]);
  void resolve(uint64_t serial, bool (*allowed)(int outcome, int token), int token);
  void tidy();
  void record_empty(uint64_t cycle, const Bank& bank, const Bank* other);

  std::vector<World> worlds_;
  uint32_t counter_ = 0;
  int bank_ = 0;
  std::deque<uint64_t> commits_;
  struct Pin {
    int partition;
    uint64_t until;
    int16_t floor;
  };
  std::vector<Pin> pinned_;  // partition whose low count stays at or below a floor until the end of a cycle
  bool counter_known_ = true;  // false once the refill period may have come from either bank
  std::unordered_map<uint64_t, Pending> pending_;

  // REGULATOR_EMPTY at the start of recent cycles
  struct Empty {
    uint64_t cycle;
    std::array<Tri, kPartitions> state;
  };
  std::deque<Empty> empty_history_;

  std::vector<ThrottleEvent> throttles_[kPartitions];
  uint64_t throttle_clear_[kPartitions];
  bool throttle_cleared_[kPartitions];

  uint64_t throttled_lines_ = 0;
  uint64_t throttled_certain_ = 0;
  uint64_t open_decisions_ = 0;
  uint64_t donor_refusals_ = 0;
  uint64_t switches_ = 0;
  uint64_t loads_ = 0;
  uint64_t merges_ = 0;
  uint64_t blurs_ = 0;
  uint64_t negative_reads_ = 0;
};

}  // namespace bss
