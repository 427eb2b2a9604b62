#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

#include "spec.h"

namespace bss {

// ERRLOG_STATUS.LEVEL and LOST, stepped one cycle at a time over every order that the specification allows.
//
// A state holds the level, LOST and how far the pops and the errors of uncertain cycle have got. Every cycle
// branches the states over the pops and clears within two cycles, the errors whose cycle lies in a window
// (lines held for a full tracker, slice and memory errors) and the errors whose log filter is not known. A read
// of ERRLOG_STATUS must show a level and a LOST that some state takes at the end of a cycle from eight before its
// access cycle to two after it. Outside those windows there is one state, so LOST is checked exactly.
class ErrorLog {
 public:
  ErrorLog() { reset(0); }
  void reset(uint64_t cycle);

  // ERRORS
  // A line's error, in acceptance order, raised in one cycle of low to high. offered: kMaybe when the log filter
  // leaves it open, and unresolved until resolve_line() when the filter is not known yet.
  size_t line_error(uint64_t low, uint64_t high, Tri offered, bool resolved = true);
  void resolve_line(size_t handle, Tri offered);
  // A slice, credit or memory error seen at the ports in this cycle; optional when it may not arise at all
  void side_error(uint64_t cycle, bool optional = false);
  // An error raised in one cycle of low to high outside the order of the lines, such as a read's classification
  void side_window(uint64_t low, uint64_t high, bool optional);

  // APB
  void pop(uint64_t cycle);
  void clear_lost(uint64_t cycle);
  void status_read(uint64_t cycle, uint32_t value);

  // Steps through every cycle up to last, in which every error that can arise is known by now
  void advance(uint64_t last);
  uint64_t next_cycle() const { return next_; }
  uint64_t first_unresolved_low() const;

  // Running totals for the report
  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t reads_exact() const { return reads_exact_; }
  uint64_t lost_reads() const { return lost_reads_; }
  size_t widest() const { return widest_; }
  uint64_t losses_at_clears() const { return losses_at_clears_; }  // cycles with a loss within two cycles of a clear

  // The specification gives no latency from a slice response or a memory B to the log, so the model lets
  // such an error reach it from one cycle before to this many cycles after its port cycle
  static constexpr uint64_t kSideEarly = 1;
  static constexpr uint64_t kSideLate = 3;
  static constexpr uint64_t kFree = 2;  // cycles either side of a pop or a clear
  // The specification gives no lag for ERRLOG_STATUS reads, so a read may show the log as it stood this many
  // cycles before its access, the show lag of the counters
  static constexpr uint64_t kShowLag = 8;
  static constexpr size_t kStateLimit = 50000;

 private:
  static constexpr int kSideSlots = 8;

  struct LineError {
    uint64_t low;
    uint64_t high;
    Tri offered;
    bool resolved;
  };

  struct SideSlot {
    uint64_t low = 0;
    uint64_t high = 0;
    int count = 0;  // 0 when free
    bool optional = false;
  };

  struct State {
    int level = 0;
    uint32_t lost = 0;
    uint64_t next_line = 0;  // the first line error that has not arisen or been passed
    uint64_t next_pop = 0;   // the first pop not yet applied
    std::array<uint8_t, kSideSlots> arisen{};

    bool operator<(const State& other) const;
    bool operator==(const State& other) const;
  };

  struct Summary {
    uint64_t cycle;
    int level_low, level_high;
    uint32_t lost_low, lost_high;
  };

  struct Read {
    uint64_t cycle;
    uint32_t value;
  };

  void step(uint64_t cycle);
  void branch_pops(uint64_t cycle, State state, std::vector<State>* out) const;
  void branch_lines(uint64_t cycle, const State& state, std::vector<State>* out) const;
  void branch_sides(uint64_t cycle, const State& state, int slot, int errors, std::vector<State>* out) const;
  void land(uint64_t cycle, State state, int errors, std::vector<State>* out) const;
  bool in_clear_window(uint64_t cycle) const;
  void check_reads();

  std::vector<State> states_;
  std::deque<LineError> lines_;
  uint64_t line_base_ = 0;
  std::deque<uint64_t> pops_;
  uint64_t pop_base_ = 0;
  std::array<SideSlot, kSideSlots> sides_{};
  std::deque<uint64_t> clears_;
  std::deque<Read> reads_;
  std::deque<Summary> history_;
  uint64_t next_ = 0;
  bool overflow_ = false;

  uint64_t reads_checked_ = 0;
  uint64_t reads_exact_ = 0;
  uint64_t lost_reads_ = 0;
  size_t widest_ = 1;
  mutable uint64_t losses_at_clears_ = 0;
};

}  // namespace bss
