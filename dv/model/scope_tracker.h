#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "spec.h"

namespace bss {

// A filtered error: SIDEBAND_SCOPE_RANGE, and SIDEBAND_NO_TPH or RESERVED_ACTION of a scoped line
inline bool scope_filtered(int cause, int scope) {
  return cause == kCauseScopeRange || (scope >= 0 && (cause == kCauseNoTph || cause == kCauseReservedAction));
}

// SCOPE_ERROR, its log filter and SCOPE_ERROR_COUNT, as seen from the ports.
//
// A filtered error with entry cycle h is offered to the log when the bit of its scope stood at 0 at the end of
// h + 3, and only an offered error sets the bit, at the end of h + 4, winning over a clear in that cycle. Clears
// come only from APB writes at known cycles, so the filter is exact for a known entry cycle. A line held for a
// full tracker is resolved once its entry window is final, over every entry cycle in it, and the entries whose
// outcome differs between those cycles form a group with a count range, as the ECC log filter does.
class ScopeTracker {
 public:
  struct Resolved {
    size_t error;  // index of the expected log entry
    Tri logged;
    int group;  // when logged is kMaybe
  };

  ScopeTracker() { reset(); }
  void reset();

  // EVENTS
  // A filtered error of scope s in acceptance order, with entry cycles from early to late (kLateUnknown until
  // settle() gives it) and the index of its expected log entry
  void line(uint64_t serial, int scope, uint64_t early, uint64_t late, size_t error, int cause = kCauseScopeRange);
  void settle(uint64_t serial, uint64_t early, uint64_t late);
  void bits_clear(uint64_t cycle, uint32_t mask);  // W1C write of SCOPE_ERROR
  void count_clear(int scope, uint64_t cycle);     // any write of SCOPE_ERROR_COUNT[s]
  std::vector<Resolved> advance(uint64_t cycle);

  // PREDICTIONS
  Tri bit(int scope, uint64_t cycle) const;
  bool bits_allow(uint64_t cycle, uint32_t value) const;
  std::string describe_bits(uint64_t cycle) const;
  void count_range(int scope, uint64_t cycle, uint64_t* low, uint64_t* high) const;
  int groups() const { return int(groups_.size()); }
  void group_range(int group, int* low, int* high) const;

  // Running totals for the cover points
  uint64_t offered() const { return offered_; }
  uint64_t filtered() const { return filtered_; }
  uint64_t open_checks() const { return open_checks_; }
  uint64_t rearmed() const { return rearmed_; }  // offers after errors that the bit held back
  uint64_t held_back(int cause) const { return held_back_[cause & 0xF]; }  // filtered errors not offered, by cause

  static constexpr uint64_t kOfferLag = 4;   // offered and set in cycle h + 4
  static constexpr uint64_t kShowLag = 12;   // a read shows the set by this many cycles after the entry cycle
  static constexpr uint64_t kCountLag = 8;   // SCOPE_ERROR_COUNT shows an event within this many cycles
  static constexpr uint64_t kLateUnknown = UINT64_MAX / 4;

 private:
  struct Pending {
    uint64_t serial;
    int scope;
    uint64_t early;
    uint64_t late;
    bool settled;
    size_t error;
    int cause;
  };

  // A line's set of its bit, within its entry window plus four, once it is known to be offered
  struct Set {
    uint64_t serial;
    uint64_t early;
    uint64_t late;
    Tri offered;
  };

  // A SCOPE_ERROR_COUNT event, in the decision cycle
  struct CountEvent {
    uint64_t serial;
    uint64_t early;
    uint64_t late;
  };

  // The bit as the log checks see it
  struct World {
    bool bit;
    size_t applied;  // clears applied, counted from clear_base
    int logs;        // uncertain log entries of the open group

    bool same_state(const World& other) const { return bit == other.bit && applied == other.applied; }
    bool operator==(const World& other) const { return same_state(other) && logs == other.logs; }
  };

  struct Filter {
    std::deque<uint64_t> clears;  // access cycles of the clears that a world may still apply
    size_t clear_base = 0;
    std::vector<World> worlds;
    int open_group = -1;
    int64_t last_clear = -1;  // latest clear of the bit, for reads
    bool held_since_offer = false;
    std::vector<Set> sets;

    int64_t count_clear = -1;
    uint64_t count_base = 0;
    std::vector<CountEvent> counts;
  };

  struct Group {
    int low = 0;
    int high = 0;
  };

  void expand(const Filter& filter, World world, uint64_t last_cycle, World* out) const;
  Resolved resolve(Filter& filter, const Pending& pending);
  void close_group_if_settled(Filter& filter);
  void prune(Filter& filter);

  Filter filters_[kScopes];
  std::deque<Pending> pending_;
  std::vector<Group> groups_;
  uint64_t now_ = 0;
  uint64_t offered_ = 0;
  uint64_t filtered_ = 0;
  uint64_t open_checks_ = 0;
  uint64_t rearmed_ = 0;
  uint64_t held_back_[16] = {};
};

}  // namespace bss
