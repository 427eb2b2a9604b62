#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "bank.h"
#include "ecc_tracker.h"
#include "error_log.h"
#include "hint_tracker.h"
#include "regulator.h"
#include "scope_tracker.h"
#include "spec.h"

namespace bss {

struct StashOption {
  int slice;
  int partition;
  uint16_t way_mask;
  bool donor;
};

struct Decision {
  int epoch = 0;
  Classification table;
  bool stash_action = false;  // counted in STASH_COUNT or FALLBACK_COUNT
  int entry_partition = 0;
  std::vector<StashOption> options;
  bool memory_allowed = true;
  bool shrink_memory = false;  // old-epoch stash decided after a commit that shrank its partition
  Tri throttled = Tri::kNo;

  bool allows_stash(int slice, int partition, uint16_t way_mask) const;
  std::string describe() const;
};

enum class Token { kNone, kCertain, kMaybe };

constexpr uint64_t kEntryUnknown = UINT64_MAX;

struct ModelLine {
  uint64_t serial = 0;
  int port = 0;
  uint64_t accept_cycle = 0;

  // Entry cycle (C0) bounds: entry_low from the arbitration with a free tracker entry, entry_high from the
  // ports once a line may have been held for a full tracker. free_entry: the tracker surely had an entry.
  uint64_t entry_low = 0;
  uint64_t entry_high = kEntryUnknown;
  bool free_entry = true;
  LineKey key;
  int epoch = 0;
  Classification table;  // from the epoch's tables, which cannot change while the line uses them
  bool decided = false;
  Decision decision;

  // Credit held by the line
  Token token = Token::kNone;
  std::vector<std::pair<int, int>> pairs;  // (slice, partition)
  bool redirect_candidate = false;

  bool on_slice = false;
  int slice = -1;
  int partition = -1;
  bool nacked = false;
  uint64_t nack_cycle = 0;
  bool on_memory = false;
  bool redirect_allowed = false;  // the scoreboard lets this stash go to memory without a NACK
  bool landed = false;

  // Old bank lock
  size_t pending_error = SIZE_MAX;  // its log entry while a filter may hold it back

  bool lock_counted = false;       // old-epoch line whose final cycle is not yet bounded
  uint64_t final_by = UINT64_MAX;  // the lock was seen clear, so the path was final by this cycle

  // FALLBACK_COUNT not yet known: the line may be counted from count_from in one of these partitions
  bool count_pending = false;
  uint64_t count_from = 0;
  std::vector<int> count_partitions;

  bool hint_memory = false;  // a hinted read of its line redirects it to memory
};

// Cycles within which a line's path became final
struct FinalWindow {
  uint64_t low = 0;
  uint64_t high = 0;
};

struct ExpectedError {
  int cause;
  uint16_t source;
  uint64_t line_addr;
  uint64_t cycle;
  bool certain;
  bool logged = false;
  uint32_t tag = 0;        // ERRLOG_TAG
  bool pending = false;    // log filter not yet resolved
  int group = -1;          // uncertain entries that share a count range
  bool excluded = false;   // filtered, so never logged
  int port = 0;            // ERRLOG_INFO.PORT: the line's port when SOURCE is a RID
  int scope = 0;           // ERRLOG_INFO.SCOPE and SCOPED: the line's scope for a filtered error
  bool scoped = false;
  bool read = false;       // ERRLOG_INFO.READ: raised by a read's classification
  size_t log_slot = SIZE_MAX;  // its place among the line errors of the LEVEL and LOST model
};

// Running counts of ECC events, for the cover points
struct EccObserved {
  uint64_t lookups[2][2] = {};  // [corrected, uncorrectable][bank]
  uint64_t check_bit_corrected = 0;
  uint64_t filtered = 0;
  uint64_t apb_reads[2] = {};
  uint64_t injections_applied = 0;
  uint64_t injections_left_pending = 0;
  uint64_t flag_clears[2] = {};
  uint64_t counter_clears[2] = {};
  uint64_t irq_raised[2] = {};
};

// Transaction-level model of the block as the interface specification states it
class ReferenceModel {
 public:
  ReferenceModel();

  // RESET
  void reset(uint64_t cycle);
  void reset_released(uint64_t cycle) { reset_release_cycle_ = cycle; }

  // APB
  // Checks one completed access against the specification and applies it.
  void apb_access(uint64_t setup_cycle, uint64_t cycle, bool write, uint16_t addr, uint32_t wdata, uint32_t prdata,
                  bool pslverr);
  // Checks the cycle in which an access set up in setup_cycle completed, setup in reset included
  void apb_timing(uint64_t setup_cycle, uint64_t cycle, bool write, uint16_t addr, bool pslverr);
  Tri init_done_at(uint64_t cycle) const;

  // INGRESS ARBITRATION
  // The port whose line is earlier when both ports accept one in this cycle
  int pointer() const { return pointer_; }
  // WREADY of a port before the handshakes are sampled. other_conditions: an AW is queued, a burst record
  // is free for a first beat and WVALID is high, so a low WREADY means the holding register is full.
  void observe_wready(int port, uint64_t cycle, bool wready, bool other_conditions);

  // LINES
  int accept_line(uint64_t serial, uint64_t cycle, const LineKey& key, int port);
  void advance(uint64_t cycle);  // decide lines accepted four or more cycles ago
  const Decision& decision(uint64_t serial);
  const ModelLine* line(uint64_t serial) const;
  Decision decide_in_bank(int bank, const LineKey& key) const;  // tables only, for diagnostics

  // OBSERVATIONS
  void slice_request(uint64_t serial, int slice, int partition, uint64_t cycle);
  void memory_request(uint64_t serial, uint64_t cycle);
  void memory_offered(uint64_t number, uint64_t cycle);    // first AWVALID of memory write number
  void memory_completed(uint64_t number, uint64_t cycle);  // its AW and W handshakes both done
  FinalWindow memory_write_line(uint64_t serial, uint64_t number);
  void first_request(uint64_t serial, uint64_t cycle);  // first cycle a slice or memory request of the line is valid
  void allow_redirect(uint64_t serial);
  void irq_sample(uint64_t cycle, bool irq);
  void nack(uint64_t serial, uint64_t cycle);
  void credit_return(int slice, int partition, uint64_t cycle);
  void landed(uint64_t serial, uint64_t cycle, bool in_memory, int ack_partition);
  void memory_error(uint64_t serial, uint64_t cycle);
  void slice_error(int cause, int slice, int tag, uint64_t cycle);

  // RECONFIGURATION
  int active_bank() const { return active_bank_; }
  Tri locked_at(uint64_t cycle) const;
  bool lock_engaged() const { return lock_.engaged; }
  int old_bank() const { return lock_.old_bank; }
  uint64_t commit_cycle() const { return lock_.commit_cycle; }
  bool shrunk(int partition) const { return lock_.engaged && lock_.shrunk[partition]; }
  uint64_t last_commit_cycle() const { return last_commit_cycle_; }
  uint64_t release_min() const;  // first cycle a read may show the lock clear, once every line is bounded
  uint64_t release_max() const;  // first cycle a read must show it clear
  bool may_redirect(const ModelLine& line) const;
  const Bank& bank(int index) const { return banks_[index]; }
  // Read data of one tag word as a faulty macro gives it, kept through reset as the RAM model keeps it
  void set_tag_fault(int bank, int index, TagFault fault) { banks_[bank].fault[index] = fault; }

  // COUNTERS AND ERRORS
  // Range that a counter read in the given cycle may return
  void counter_range(bool stash, int partition, uint64_t cycle, uint64_t* low, uint64_t* high) const;
  const std::vector<ExpectedError>& expected_errors() const { return errors_; }
  bool match_logged_error(int cause, uint16_t source, uint64_t line_addr, uint32_t tag, int port, int scope = 0,
                          bool scoped = false, bool read = false);
  const ErrorLog& error_log() const { return log_; }
  void error_count_range(int* low, int* high) const;
  uint32_t irq_enable() const { return irq_enable_; }
  Tri commit_done_at(uint64_t cycle) const;

  // TAG-TABLE ECC
  uint64_t inject_mask() const { return inject_mask_; }
  Tri ecc_flag(EccTracker::Kind kind, uint64_t cycle) const { return ecc_.flag(kind, cycle); }
  void ecc_counter_range(EccTracker::Kind kind, uint64_t cycle, uint64_t* low, uint64_t* high) const {
    ecc_.counter_range(kind, cycle, low, high);
  }
  const EccObserved& ecc_observed() const { return ecc_observed_; }

  // BANDWIDTH REGULATORS
  const RegulatorTracker& regulator() const { return regulator_; }

  // SCOPES
  const ScopeTracker& scope_errors() const { return scope_; }

  // READ HINTS
  ReadHintTracker& read_hints() { return hints_; }
  const ReadHintTracker& read_hints() const { return hints_; }

  // ENTRY WINDOWS
  uint64_t open_windows() const { return open_windows_; }  // lines decided with an entry window of two cycles or more
  uint64_t widest_window() const { return widest_window_; }
  uint64_t open_log_checks() const { return ecc_.open_log_checks(); }

  static constexpr int kCounterLag = 8;
  static constexpr int kDecisionLag = 4;
  static constexpr int kRequestLag = 8;  // the entry cycle is at least this long before the first request
  // A landed line is taken to have freed its tracker entry after this many cycles, so that a line accepted
  // with fewer lines than entries in flight surely finds a free entry
  static constexpr int kFreeLag = 56;

 private:
  struct CreditEvent {
    int slice;
    int partition;
    int certain;
    int maybe;
    bool port_return;
  };

  void decide(ModelLine& line);
  bool decide_due(uint64_t cycle);
  void catch_up(uint64_t cycle);
  bool decidable(const ModelLine& line) const;
  void bound_entry_high(ModelLine& line, uint64_t high, const char* why);
  void raise_entry_low(ModelLine& line, uint64_t low);
  void propagate_entries();
  uint64_t after_reads(uint64_t low, uint64_t high) const;
  void read_may_enter(uint64_t low);
  uint64_t landed_by(uint64_t cycle) const;
  int regulator_bank(uint64_t cycle, bool* uncertain) const;
  Tri has_credit_window(int slice, int partition, int limit, uint64_t low, uint64_t high) const;
  Decision decision_for(int bank, const Classification& table) const;
  void resolve_ecc(const EccTracker::Resolved& resolved);
  void resolve_scope(const ScopeTracker::Resolved& resolved);
  bool pass_log_entry(ExpectedError& error);
  bool tag_ram_cycle_allowed(uint64_t setup_cycle, uint64_t ram_cycle) const;
  void apb_tag_access(uint64_t setup_cycle, uint64_t cycle, bool write, int index, uint32_t wdata, uint32_t prdata,
                      bool pslverr);
  Tri has_credit(int slice, int partition, int limit) const;
  void apply_events(uint64_t accept_cycle);
  void add_event(uint64_t visible_from, const CreditEvent& event);
  void take_token(ModelLine& line);
  void drop_maybe(ModelLine& line, uint64_t visible_from);
  void commit(uint64_t cycle);
  void update_lock(uint64_t cycle);
  void bound_final(ModelLine& line, uint64_t low, uint64_t high);
  void seen_clear(uint64_t cycle);
  void disengage(uint64_t maybe_from, uint64_t certain_from);
  bool memory_candidate(const ModelLine& line, uint64_t* earliest) const;
  bool may_be_final_by(uint64_t cycle) const;
  void inflight_range(uint64_t cycle, int* low, int* high) const;
  void add_error(int cause, uint16_t source, uint64_t line_addr, uint64_t cycle, bool certain, int port = 0,
                 bool read = false);
  void add_pending_partition(ModelLine& line, int partition, uint64_t from);
  int undecided_events(int partition, uint64_t cycle, bool throttle) const;

  Bank banks_[2];
  int active_bank_ = 0;
  uint64_t last_commit_cycle_ = 0;

  // The lock clears at the end of a cycle from L + 1 to L + 4, where L is the cycle in which the last
  // old-epoch line became final. A memory write is final at its pick, which the ports bound only to a window.
  struct Lock {
    bool engaged = false;
    int old_bank = 0;
    uint64_t commit_cycle = 0;
    int old_lines = 0;
    int pending = 0;          // lines whose final cycle is not yet bounded
    uint64_t final_low = 0;   // L is at least this
    uint64_t final_high = 0;  // and at most this, once nothing is pending
    std::vector<FinalWindow> finals;
    Tri done_kept = Tri::kYes;  // whether this lock's COMMIT_DONE outlives the W1C writes so far
    std::array<bool, kPartitions> shrunk{};
  } lock_;

  // COMMIT_DONE apart from the engaged lock, and the cycles from which its last set may and must show
  Tri commit_done_ = Tri::kNo;
  uint64_t commit_done_maybe_ = 0;
  uint64_t commit_done_from_ = 0;
  uint32_t irq_enable_ = 0;
  uint64_t irq_enable_cycle_ = 0;
  bool irq_last_ = false;

  // Memory writes by number since reset: first AWVALID, handshakes done, and the earliest pick
  struct MemoryWrite {
    uint64_t aw_cycle = 0;
    uint64_t done_cycle = UINT64_MAX;
    uint64_t port_low = 0;    // four-write bound and pick order
    int64_t early_limit = 0;  // a pick after this is exactly two cycles before AWVALID
    uint64_t pick_low = 0;
  };
  std::map<uint64_t, MemoryWrite> memory_writes_;
  int memory_held_ = 0;          // offered and not done
  uint64_t memory_last_done_ = 0;
  bool memory_any_done_ = false;

  uint64_t reset_cycle_ = 0;
  uint64_t reset_release_cycle_ = 0;
  uint64_t init_seen_done_ = UINT64_MAX;
  uint64_t init_seen_not_done_ = 0;
  bool init_seen_any_ = false;

  std::unordered_map<uint64_t, ModelLine> lines_;
  std::deque<uint64_t> undecided_;
  uint64_t last_cycle_ = 0;

  // Arbitration: the pointer, the last line of each port, and the lines in flight for the tracker bound
  int pointer_ = 0;
  uint64_t pointer_cycle_ = UINT64_MAX;  // cycle of the latest acceptance
  int ports_in_cycle_ = 0;               // ports that accepted a line in that cycle
  bool any_line_ = false;
  uint64_t last_entry_low_ = 0;
  uint64_t last_entry_high_ = 0;
  uint64_t port_last_[2] = {0, 0};
  bool port_has_last_[2] = {false, false};
  uint64_t accepted_total_ = 0;
  uint64_t landed_total_ = 0;
  std::deque<uint64_t> recent_landings_;  // landing cycles, oldest first

  // Decided lines that may still name the regulator's bank: acceptance, decision window, epoch
  struct Decided {
    uint64_t accept;
    uint64_t low;
    uint64_t high;
    int epoch;
  };
  std::deque<Decided> recent_decided_;
  uint64_t open_windows_ = 0;
  uint64_t widest_window_ = 0;
  bool have_decided_last_ = false;  // window of the latest decided line
  uint64_t decided_last_low_ = 0;
  uint64_t decided_last_high_ = 0;

  int certain_[kSlices][kPartitions];
  int maybe_[kSlices][kPartitions];
  std::multimap<uint64_t, CreditEvent> events_;

  std::vector<uint64_t> stash_cycles_[kPartitions];
  std::vector<uint64_t> fallback_certain_[kPartitions];
  std::vector<uint64_t> fallback_maybe_[kPartitions];
  struct InflightRange {
    uint64_t cycle;
    int low;
    int high;
  };
  std::deque<InflightRange> old_inflight_history_;

  std::vector<ExpectedError> errors_;

  RegulatorTracker regulator_;
  uint64_t regulator_cycle_ = 0;  // next cycle whose end the regulator steps through

  EccTracker ecc_;
  ScopeTracker scope_;
  ErrorLog log_;
  ReadHintTracker hints_{*this};
  friend class ReadHintTracker;
  uint64_t inject_mask_ = 0;
  EccObserved ecc_observed_;
};

}  // namespace bss
