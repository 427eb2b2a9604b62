#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <set>
#include <string>
#include <vector>

#include "reference_model.h"
#include "spec.h"
#include "upstream.h"

namespace bss {

class Bench;

// Cover points of the test plan, counted from what is seen at the ports
class CoverPoints {
 public:
  CoverPoints();

  void sample(Bench& bench);
  // Writes one "name count" line per point when the run names a file with +coverpoints+file+<path>
  void write() const;

 private:
  struct Tracked {
    uint64_t serial = 0;
    uint64_t line_addr = 0;
    bool decided = false;
    Decision decision;
    bool on_slice = false;
    bool memory = false;
  };

  int add(const char* name);
  void hit(int point, uint64_t count = 1) { counts_[size_t(point)] += count; }
  Tracked* oldest(uint64_t line_addr, bool for_memory);
  void clear_ports();
  void sample_upstream(Bench& bench);
  void sample_apb(Bench& bench);
  void sample_slices(Bench& bench);
  void sample_memory(Bench& bench);
  void on_memory_write(Bench& bench, uint64_t line_addr);
  void sample_ecc(Bench& bench);
  void sample_scopes(Bench& bench);
  void sample_read_hints(Bench& bench);
  void count_decision(const ModelLine& line);
  void sample_both_ports(Bench& bench);
  void sample_ports(Bench& bench);

  std::vector<std::string> names_;
  std::vector<uint64_t> counts_;

  // POINTS
  int nack_successor_queued_, nack_same_line_queued_, nack_request_valid_;
  int commit_in_w_cycle_, shrink_redirect_, shrink_at_decision_, drain_redirect_;
  int donor_fallback_, credit_fallback_, zero_mask_fallback_, nack_reissue_;
  int steer_[4];
  int burst_[4];
  int narrow_beat_, awsize_7_;
  int error_cause_[kCauseScopeRange + 1];
  int memory_slverr_, memory_decerr_, errlog_lost_;
  int tracker_full_, memory_outstanding_full_, slice_outstanding_full_, records_full_bready_low_;
  int b_back_to_back_, b_held_record_complete_, b_after_first_beat_;
  int ar_held_by_write_, reset_under_traffic_;
  int ecc_lookup_[2][2];  // [corrected, uncorrectable][bank]
  int ecc_check_bit_corrected_, ecc_filtered_;
  int ecc_apb_read_[2], ecc_flag_clear_[2], ecc_counter_clear_[2], ecc_irq_[2];
  int ecc_inject_applied_, ecc_inject_left_pending_;
  int regulator_throttled_, regulator_load_;
  int both_ports_w_, held_line_[kPorts], ar_waits_held_line_, r_beat_port_1_;
  int same_line_other_port_, nack_port_1_, redirect_port_1_, ecc_port_1_[2], throttled_port_1_;
  int commit_held_line_, ports_alternate_;
  int scope_steer_[4], scope_range_offered_, scope_range_filtered_, rule_skipped_by_class_;
  int scope_no_tph_filtered_, scope_reserved_filtered_, scope_clear_rearm_;
  int rule_class_hit_[3];  // UNSCOPED, ALL, SCOPE
  uint64_t scope_offered_seen_ = 0;
  uint64_t scope_filtered_seen_ = 0;
  uint64_t scope_no_tph_seen_ = 0;
  uint64_t scope_reserved_seen_ = 0;
  uint64_t scope_rearm_seen_ = 0;
  uint64_t regulator_loads_seen_ = 0;

  // READ HINTS, with the model's running counts already taken
  int hint_action_[3];  // forced slice, STASH_NEAR, STASH_HOME
  int no_hint_[int(NoHint::kCount)];
  int hint_redirect_, hint_dropped_, hint_marked_, hint_contention_, hint_negative_;
  uint64_t hint_seen_[3] = {};
  uint64_t no_hint_seen_[int(NoHint::kCount)] = {};
  uint64_t hint_redirect_seen_ = 0, hint_dropped_seen_ = 0, hint_marked_seen_ = 0;
  uint64_t hint_contention_seen_ = 0, hint_negative_seen_ = 0;

  // PORT STATE
  bool previous_rst_n_ = false;
  uint64_t next_serial_ = 1;
  std::deque<Tracked> tracked_;
  std::array<std::deque<uint64_t>, kSlices> slice_outstanding_;
  std::array<bool, kSlices> slice_offered_{};
  std::deque<uint64_t> memory_aw_addresses_;
  uint64_t memory_w_unpaired_ = 0;
  int memory_outstanding_ = 0;
  bool w_in_burst_ = false;
  int open_records_ = 0;
  bool previous_b_ = false;  // B handshake in the previous cycle
  uint8_t previous_b_id_ = 0;
  bool b_held_ = false;  // BVALID high and BREADY low in the previous cycle
  uint8_t held_id_ = 0;
  int held_complete_ = 0;  // bursts of the held ID with every line landed
  uint64_t first_beat_cycle_ = UINT64_MAX;
  uint8_t first_beat_id_ = 0;
  EccObserved ecc_seen_;

  // BOTH PORTS
  struct HeldLine {
    int port;
    uint64_t line_addr;
    uint64_t cycle;
    uint64_t landed_before;  // lines landed by the end of the cycle before
  };
  std::deque<HeldLine> held_lines_;
  int pointer_ = 0;
  bool port_w_[kPorts] = {};
  bool port_next_first_[kPorts] = {true, true};
  bool port_blocked_[kPorts] = {};  // WREADY low on a beat that does not open a burst
  uint64_t port_serial_[kPorts] = {1, 1};
  uint64_t unlanded_before_ = 0;
  uint64_t landed_before_ = 0;
  struct PortLine {
    uint64_t serial = 0;
    int port = 0;
    uint64_t line_addr = 0;
    uint64_t accept_cycle = 0;
    bool nack_seen = false;
    bool memory_seen = false;
    bool decision_seen = false;
  };
  std::set<uint64_t> unaccepted_;  // serials handed to a master and not yet accepted
  uint64_t known_serial_ = 1;
  std::deque<PortLine> port_lines_;
  uint64_t commit_cycle_ = UINT64_MAX;
  int previous_port_taken_ = -1;
  uint64_t alternate_run_ = 0;
};

CoverPoints& coverpoints();

}  // namespace bss
