#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "ecc.h"
#include "spec.h"

namespace bss {

// ECC_STATUS, the two ECC counters and the log filter, as seen from the ports.
//
// An uncorrectable lookup is logged only when the UNCORRECTABLE flag that its log check sees is 0. Lookups and
// APB accesses update the status in a fixed order, so the log filter is exact for a known entry cycle. A line
// held for a full tracker is resolved once its entry window is final, over every entry cycle in it. Reads and counter
// writes within 12 cycles after a line's W handshake may see its error or not, so a read is checked against every
// value that some allowed set of shown lookups gives, and a counter read against a range. A tag read that meets an
// unknown lock state may or may not have set the status, so the filter keeps a small set of worlds, and the log
// entries that differ between them form a group with a count range.
class EccTracker {
 public:
  enum Kind { kCorrected = 0, kUncorrectable = 1 };

  struct Resolved {
    size_t error;  // index of the expected log entry
    Tri logged;
    int group;     // when logged is kMaybe: the entries of a group share one count range
  };

  EccTracker() { reset(); }
  void reset();

  // EVENTS
  // A lookup that found a corrected or uncorrectable word, in acceptance order, by the line with the given
  // serial. error is the index of its expected log entry when uncorrectable. A line held for a full tracker
  // knows its entry cycle only from cycle to late (kLateUnknown until settle() gives it).
  void lookup(uint64_t cycle, uint64_t late, Kind kind, int bank, int index, size_t error, uint64_t serial);
  // The final entry window of a line, given at its decision
  void settle(uint64_t serial, uint64_t early, uint64_t late);
  // An APB read of a tag word that found an error, in the cycle it completed, applied for certain or only maybe
  // (lock unknown)
  void apb_read(uint64_t cycle, Kind kind, int bank, int index, bool certain);
  void status_clear(uint64_t cycle, uint32_t mask);  // W1C of ECC_STATUS bits [1:0]
  void counter_clear(uint64_t cycle, Kind kind);

  // Log filter outcomes of lookups whose entry window is final and ended 4 or more cycles before this cycle
  std::vector<Resolved> advance(uint64_t cycle);
  uint64_t open_log_checks() const { return open_log_checks_; }  // resolved over a window of two cycles or more
  int groups() const { return int(groups_.size()); }
  void group_range(int group, int* low, int* high) const;

  // PREDICTIONS
  Tri flag(Kind kind, uint64_t cycle) const;
  bool status_allows(uint64_t cycle, uint32_t value) const;
  std::string describe_status(uint64_t cycle) const;
  void counter_range(Kind kind, uint64_t cycle, uint64_t* low, uint64_t* high) const;

  static constexpr uint64_t kShowLag = 12;      // a lookup shows in the registers by this many cycles
  static constexpr uint64_t kLookupUpdate = 4;  // a lookup updates the status at the end of C4
  static constexpr uint64_t kLateUnknown = UINT64_MAX / 4;

 private:
  struct SetEvent {
    bool lookup;
    uint64_t cycle;
    int bank;
    int index;
    bool certain;
    uint64_t late;    // a lookup's latest entry cycle
    uint64_t serial;  // the lookup's line
  };

  struct Counted {
    uint64_t cycle;
    uint64_t late;
    uint64_t serial;
  };

  struct FilterEvent {
    uint64_t cycle;
    bool clear;
    bool certain;
  };

  struct PendingLookup {
    uint64_t early;  // entry window
    uint64_t late;
    bool settled;    // the window can no longer change
    size_t error;
    uint64_t serial;
  };

  // UNCORRECTABLE as the log checks see it
  struct World {
    bool flag;
    size_t applied;  // filter events applied, counted from filter_base_
    int logs;        // uncertain log entries of the open group

    bool same_state(const World& other) const { return flag == other.flag && applied == other.applied; }
    bool operator==(const World& other) const { return same_state(other) && logs == other.logs; }
  };

  struct Group {
    int low = 0;
    int high = 0;
  };

  bool certainly_visible(const SetEvent& event, uint64_t cycle) const;
  bool possibly_visible(const SetEvent& event, uint64_t cycle) const;
  static uint64_t update_cycle(const SetEvent& event);
  static uint64_t latest_update(const SetEvent& event);
  static bool after_clear(const SetEvent& event, int64_t clear);
  static bool may_follow_clear(const SetEvent& event, int64_t clear);
  static bool after(const SetEvent& later, const SetEvent& earlier);
  void add_set(Kind kind, const SetEvent& event);
  void prune_sets(Kind kind, uint64_t cycle);
  void candidates(Kind kind, uint64_t cycle, std::vector<std::pair<int, int>>* result) const;
  void apply(const FilterEvent& event, World world, std::vector<World>* out) const;
  void expand(const World& world, uint64_t last_cycle, std::vector<World>* out) const;
  Resolved resolve(const PendingLookup& lookup);
  void close_group_if_settled();
  void prune_filter_events();

  std::vector<SetEvent> sets_[2];
  std::vector<int64_t> clears_[2];  // recent W1C writes of each flag

  std::vector<Counted> counted_[2];  // lookups not yet certainly wiped by a counter write
  int64_t counter_clear_[2] = {INT64_MIN / 2, INT64_MIN / 2};

  std::deque<FilterEvent> filter_events_;
  size_t filter_base_ = 0;
  std::deque<PendingLookup> pending_;
  std::vector<World> worlds_;
  std::vector<Group> groups_;
  int open_group_ = -1;
  uint64_t now_ = 0;
  uint64_t open_log_checks_ = 0;
};

}  // namespace bss
