#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

#include "bank.h"
#include "spec.h"

namespace bss {

class ReferenceModel;

// Lines of a read inside its 4 KB page, first and last inclusive
struct LineRange {
  uint64_t page = 0;
  int first = 0;
  int last = 0;

  bool contains(uint64_t line_addr) const {
    int index = int(line_addr & 63);
    return ((line_addr & kLineAddrMask) >> 6) == page && index >= first && index <= last;
  }
  int lines() const { return last - first + 1; }
};

// Range of an AR by the rules of the read gate: FIXED the start line, WRAP its container, else to the line of
// the last beat, cut at the end of the page
LineRange read_line_range(uint64_t addr, int len, int size, int burst);

// m_axi_aruser fields
struct HintWord {
  static constexpr uint32_t kValid = 1u << 26;
  static constexpr uint32_t kHome = 1u << 25;

  static uint32_t make(bool home, int slice, int partition, uint16_t way_mask) {
    return kValid | (uint32_t(home) << 25) | (uint32_t(slice & 0xF) << 21) | (uint32_t(partition & 0x1F) << 16) |
           way_mask;
  }
  static bool valid(uint32_t word) { return word & kValid; }
  static bool home(uint32_t word) { return word & kHome; }
  static int slice(uint32_t word) { return int((word >> 21) & 0xF); }
  static int partition(uint32_t word) { return int((word >> 16) & 0x1F); }
  static uint16_t way_mask(uint32_t word) { return uint16_t(word); }
  static std::string describe(uint32_t word);
};

// Why an eligible AR goes without a hint, for the cover points
enum class NoHint { kNone, kDisabled, kSideband, kUncorrectable, kNoEntry, kMemory, kReserved, kThrottled, kZeroMask,
                    kShrink, kDropped, kCleared, kCount };

// A counter whose events the ports place only within a window of cycles, with clears by APB writes
class WindowCounter {
 public:
  void reset() {
    events_.clear();
    cleared_ = false;
  }
  void add(uint64_t low, uint64_t high, bool certain) { events_.push_back(Event{low, high, certain}); }
  void clear(uint64_t cycle) {
    cleared_ = true;
    clear_ = cycle;
  }
  void range(uint64_t cycle, uint64_t* low, uint64_t* high) const;
  uint64_t events() const { return events_.size(); }

  static constexpr uint64_t kShowLag = 8;

 private:
  struct Event {
    uint64_t low;
    uint64_t high;
    bool certain;
  };
  std::vector<Event> events_;
  bool cleared_ = false;
  uint64_t clear_ = 0;
};

// What a hint-eligible AR may be decided, in one of the epochs that it may take
struct ReadOutcome {
  int epoch = 0;
  Classification table;
  uint32_t hint = 0;       // the hint of rule 6d, or 0
  int candidate = -1;      // partition of a stash candidate, for the throttle check
  Tri throttled = Tri::kNo;
  bool shrink = false;     // rule 6c may hold
  NoHint reason = NoHint::kNone;
};

// Reads of both ports from their AR handshake until their last R beat
struct ModelRead {
  uint64_t id = 0;
  int port = 0;
  uint64_t ar_cycle = 0;  // upstream handshake
  LineKey key;            // the line of the start address, with ARID, ARPROT, ARCACHE and ARUSER
  LineRange range;
  bool eligible = false;
  uint64_t entry_low = 0;  // C0 within these bounds
  uint64_t entry_high = 0;

  bool evaluated = false;
  std::vector<ReadOutcome> outcomes;
  bool charge_open = false;  // the regulator kept an open outcome for it

  bool issued = false;  // first ARVALID on the memory port
  uint64_t valid_cycle = 0;
  uint64_t gate_low = 0;  // the cycle it left its gate
  uint64_t gate_high = 0;
  uint32_t hint = 0;  // m_axi_aruser
  bool done = false;
  uint64_t last_beat = 0;
  std::vector<uint64_t> obliged;  // write lines that must go to memory if this read turns out hinted
};

// Reference model of the read hints: eligibility, the decision of each AR in its epoch, hint slots, the
// counters, HINT_DRAIN and the write redirects after a hinted read
class ReadHintTracker {
 public:
  explicit ReadHintTracker(ReferenceModel& model) : model_(model) {}
  void reset();

  // OBSERVATIONS
  void on_ar(int port, const LineKey& key, const LineRange& range, uint64_t cycle);
  // First ARVALID of the next read of the port. ARVALID was high and ARREADY low in each of the stalls cycles
  // before cycle - 1.
  void on_issue(int port, uint32_t aruser, uint64_t cycle, uint32_t stalls);
  void on_last_beat(int port, uint8_t arid, uint64_t cycle);  // ends the oldest read of the port and ARID
  void on_commit(uint64_t cycle, int old_bank, const bool shrunk[kPartitions]);

  // DECISIONS
  // Decides the reads whose decision may fall in this cycle; false while one still has an open entry window
  bool decide_due(uint64_t cycle);
  // Whether a write line with this entry window goes to memory for a read (kYes), may (kMaybe) or does not
  Tri redirect(uint64_t serial, uint64_t accept_cycle, uint64_t entry_low, uint64_t entry_high, uint64_t line_addr);
  // An eligible AR of the old epoch may be between C0 and C4 after a commit in cycle t
  bool old_read_window(uint64_t commit_cycle, int old_bank, uint64_t* low, uint64_t* high, bool* certain) const;
  // An eligible AR may enter C0 within these cycles, which may hold a write line back
  bool may_contend(uint64_t low, uint64_t high) const;

  // REGISTERS
  Tri hint_drain(uint64_t cycle) const;
  void count_range(int partition, uint64_t cycle, uint64_t* low, uint64_t* high) const {
    read_hint_count_[partition].range(cycle, low, high);
  }
  void count_clear(int partition, uint64_t cycle) { read_hint_count_[partition].clear(cycle); }
  void dropped_range(uint64_t cycle, uint64_t* low, uint64_t* high) const { dropped_.range(cycle, low, high); }
  void dropped_clear(uint64_t cycle) { dropped_.clear(cycle); }

  // RESULTS, for tests and cover points
  const std::deque<ModelRead>& reads() const { return reads_; }
  const ModelRead* last_issued(int port) const;
  uint64_t hinted(int action) const { return hinted_by_action_[action]; }  // 0 forced, 1 near, 2 home
  uint64_t no_hint(NoHint reason) const { return no_hint_[int(reason)]; }
  uint64_t redirects() const { return redirects_; }
  uint64_t maybe_redirects() const { return maybe_redirects_; }
  uint64_t dropped_certain() const { return dropped_certain_; }
  uint64_t marked() const { return marked_; }
  void count_contention() { contentions_++; }
  uint64_t contentions() const { return contentions_; }  // write lines accepted while an AR may take C0
  uint64_t open_entries() const { return open_entries_; }
  uint64_t eligible_reads() const { return eligible_; }
  int held_slots_max() const { return held_slots_max_; }

 private:
  struct Commit {
    uint64_t cycle;
    int old_bank;
    uint32_t shrunk;
  };

  bool old_line_held(const Commit& commit, const ModelRead& read) const;
  void evaluate(ModelRead& read, uint64_t latest);
  void refine_entry(ModelRead& read);
  bool write_may_want(uint64_t cycle) const;
  ReadOutcome outcome_in(const ModelRead& read, int epoch) const;
  int active_at(uint64_t cycle) const;
  void slot_range(uint64_t gate, const ModelRead& except, int* low, int* high) const;
  void check_obligations(ModelRead& read);
  void prune(uint64_t cycle);

  ReferenceModel& model_;
  std::deque<ModelRead> reads_;
  size_t open_ = 0;  // reads before this index are decided or not eligible
  uint64_t next_id_ = 1;
  bool any_eligible_[2] = {false, false};
  uint64_t entry_low_[2] = {0, 0};  // entry bounds of each port's latest eligible AR
  uint64_t entry_high_[2] = {0, 0};
  std::vector<Commit> commits_;
  WindowCounter read_hint_count_[kPartitions];
  WindowCounter dropped_;

  uint64_t hinted_by_action_[3] = {};
  uint64_t no_hint_[int(NoHint::kCount)] = {};
  uint64_t redirects_ = 0;
  uint64_t maybe_redirects_ = 0;
  uint64_t dropped_certain_ = 0;
  uint64_t marked_ = 0;
  uint64_t contentions_ = 0;
  uint64_t open_entries_ = 0;
  uint64_t eligible_ = 0;
  int held_slots_max_ = 0;
};

}  // namespace bss
