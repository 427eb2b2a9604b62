#include "coverpoints.h"

#include <algorithm>
#include <cstdio>

#include "Vbss_top.h"
#include "bench.h"
#include "signals.h"
#include "verilated.h"

namespace bss {

CoverPoints& coverpoints() {
  static CoverPoints instance;
  return instance;
}

CoverPoints::CoverPoints() {
  // SLICE PORTS
  nack_successor_queued_ = add("nack_successor_queued");
  nack_same_line_queued_ = add("nack_same_line_queued");
  nack_request_valid_ = add("nack_request_valid");
  slice_outstanding_full_ = add("slice_outstanding_32");

  // RECONFIGURATION
  commit_in_w_cycle_ = add("commit_in_w_cycle");
  shrink_redirect_ = add("shrink_redirect");
  shrink_at_decision_ = add("shrink_at_decision");
  drain_redirect_ = add("drain_redirect");

  // DECISIONS
  steer_[kSteerTph] = add("steer_tph");
  steer_[kSteerRule] = add("steer_rule");
  steer_[kSteerWindow] = add("steer_window");
  steer_[kSteerOff] = add("steer_off");
  donor_fallback_ = add("donor_fallback");
  credit_fallback_ = add("credit_fallback");
  zero_mask_fallback_ = add("zero_mask_fallback");
  nack_reissue_ = add("nack_reissue");

  // UPSTREAM
  burst_[kBurstFixed] = add("burst_fixed");
  burst_[kBurstIncr] = add("burst_incr");
  burst_[kBurstWrap] = add("burst_wrap");
  burst_[kBurstReserved] = add("burst_type_3");
  narrow_beat_ = add("narrow_beat");
  awsize_7_ = add("awsize_7");
  records_full_bready_low_ = add("records_full_bready_low");
  b_back_to_back_ = add("b_same_id_back_to_back");
  b_held_record_complete_ = add("b_held_same_id_complete");
  b_after_first_beat_ = add("b_after_same_id_first_beat");
  ar_held_by_write_ = add("ar_held_by_write");
  tracker_full_ = add("tracker_full");

  // ERRORS
  error_cause_[kCauseNone] = -1;
  error_cause_[kCauseStRange] = add("error_st_range");
  error_cause_[kCauseNoTph] = add("error_no_tph");
  error_cause_[kCauseReservedAction] = add("error_reserved_action");
  error_cause_[kCauseRspIdle] = add("error_rsp_idle");
  error_cause_[kCauseRspTag] = add("error_rsp_tag");
  error_cause_[kCauseAckInWindow] = add("error_ack_in_window");
  error_cause_[kCauseCreditUnderflow] = add("error_credit_underflow");
  error_cause_[kCauseMemWrite] = add("error_mem_write");
  error_cause_[kCauseTagEccUncorrectable] = add("error_tag_ecc_uncorrectable");
  error_cause_[kCauseScopeRange] = add("error_scope_range");
  errlog_lost_ = add("errlog_lost");

  // TAG-TABLE ECC
  ecc_lookup_[0][0] = add("ecc_corrected_bank_0");
  ecc_lookup_[0][1] = add("ecc_corrected_bank_1");
  ecc_lookup_[1][0] = add("ecc_uncorrectable_bank_0");
  ecc_lookup_[1][1] = add("ecc_uncorrectable_bank_1");
  ecc_check_bit_corrected_ = add("ecc_check_bit_corrected");
  ecc_filtered_ = add("ecc_uncorrectable_filtered");
  ecc_apb_read_[0] = add("ecc_apb_read_corrected");
  ecc_apb_read_[1] = add("ecc_apb_read_uncorrectable");
  ecc_inject_applied_ = add("ecc_inject_applied");
  ecc_inject_left_pending_ = add("ecc_inject_left_pending");
  ecc_flag_clear_[0] = add("ecc_clear_corrected");
  ecc_flag_clear_[1] = add("ecc_clear_uncorrectable");
  ecc_counter_clear_[0] = add("ecc_counter_clear_corrected");
  ecc_counter_clear_[1] = add("ecc_counter_clear_uncorrectable");
  ecc_irq_[0] = add("ecc_irq_corrected");
  ecc_irq_[1] = add("ecc_irq_uncorrectable");

  // SCOPES
  scope_steer_[kSteerTph] = add("scope_steer_tph");
  scope_steer_[kSteerRule] = add("scope_steer_rule");
  scope_steer_[kSteerWindow] = add("scope_steer_window");
  scope_steer_[kSteerOff] = add("scope_steer_off");
  scope_range_offered_ = add("scope_range_offered");
  scope_range_filtered_ = add("scope_range_filtered");
  scope_no_tph_filtered_ = add("scope_no_tph_filtered");
  scope_reserved_filtered_ = add("scope_reserved_filtered");
  scope_clear_rearm_ = add("scope_clear_rearm");
  rule_skipped_by_class_ = add("rule_skipped_by_class");
  rule_class_hit_[kClassUnscoped] = add("rule_class_unscoped_hit");
  rule_class_hit_[kClassAll] = add("rule_class_all_hit");
  rule_class_hit_[kClassScope] = add("rule_class_scope_hit");

  // BANDWIDTH REGULATORS
  regulator_throttled_ = add("regulator_throttled");
  regulator_load_ = add("regulator_load");

  // READ HINTS
  hint_action_[0] = add("read_hint_forced_slice");
  hint_action_[1] = add("read_hint_stash_near");
  hint_action_[2] = add("read_hint_stash_home");
  static const char* kNoHintNames[int(NoHint::kCount)] = {
      nullptr,
      "read_no_hint_disabled",
      "read_no_hint_sideband",
      "read_no_hint_uncorrectable",
      "read_no_hint_no_entry",
      "read_no_hint_memory",
      "read_no_hint_reserved",
      "read_no_hint_throttled",
      "read_no_hint_zero_mask",
      "read_no_hint_shrink",
      "read_no_hint_dropped",
      "read_no_hint_cleared",
  };
  for (int reason = 1; reason < int(NoHint::kCount); reason++) no_hint_[reason] = add(kNoHintNames[reason]);
  hint_redirect_ = add("read_hint_write_redirect");
  hint_dropped_ = add("read_hint_dropped");
  hint_marked_ = add("read_hint_slot_marked");
  hint_contention_ = add("read_hint_c0_contention");
  hint_negative_ = add("read_hint_negative_count");

  // BOTH PORTS
  same_line_other_port_ = add("random_same_line_other_port");
  nack_port_1_ = add("random_nack_port_1");
  redirect_port_1_ = add("random_redirect_port_1");
  ecc_port_1_[0] = add("random_ecc_corrected_port_1");
  ecc_port_1_[1] = add("random_ecc_uncorrectable_port_1");
  throttled_port_1_ = add("random_throttled_port_1");
  commit_held_line_ = add("perf_commit_held_line");
  ports_alternate_ = add("perf_ports_alternate_1000");

  // MEMORY PORT
  memory_slverr_ = add("memory_slverr");
  memory_decerr_ = add("memory_decerr");
  memory_outstanding_full_ = add("memory_outstanding_64");

  // RESET
  reset_under_traffic_ = add("reset_under_traffic");

  // BOTH PORTS
  both_ports_w_ = add("both_ports_w");
  held_line_[0] = add("held_line_port_0");
  held_line_[1] = add("held_line_port_1");
  ar_waits_held_line_ = add("ar_waits_held_line");
  r_beat_port_1_ = add("r_beat_port_1");
}

int CoverPoints::add(const char* name) {
  names_.push_back(name);
  counts_.push_back(0);
  return int(names_.size()) - 1;
}

void CoverPoints::write() const {
  const char* path = Verilated::defaultContextp()->commandArgsPlusMatch("coverpoints+file+");
  if (!path || !*path) return;
  std::string file(path + std::string("+coverpoints+file+").size());
  FILE* out = std::fopen(file.c_str(), "w");
  if (!out) {
    std::printf("cannot write cover points to %s\n", file.c_str());
    return;
  }
  for (size_t i = 0; i < names_.size(); i++) std::fprintf(out, "%s %llu\n", names_[i].c_str(),
                                                          (unsigned long long)counts_[i]);
  std::fclose(out);
}

// Oldest tracked line of an address that has not yet been sent where it is now seen
CoverPoints::Tracked* CoverPoints::oldest(uint64_t line_addr, bool for_memory) {
  for (Tracked& line : tracked_) {
    if (line.line_addr != line_addr || line.memory) continue;
    if (for_memory || !line.on_slice) return &line;
  }
  return nullptr;
}

void CoverPoints::clear_ports() {
  tracked_.clear();
  for (auto& outstanding : slice_outstanding_) outstanding.clear();
  slice_offered_.fill(false);
  memory_aw_addresses_.clear();
  memory_w_unpaired_ = 0;
  memory_outstanding_ = 0;
  w_in_burst_ = false;
  open_records_ = 0;
  previous_b_ = false;
  b_held_ = false;
  first_beat_cycle_ = UINT64_MAX;
  unaccepted_.clear();
  port_lines_.clear();
  commit_cycle_ = UINT64_MAX;
  previous_port_taken_ = -1;
  alternate_run_ = 0;
}

// SAMPLE

void CoverPoints::sample(Bench& bench) {
  Vbss_top* top = bench.top();
  bool rst_n = top->rst_n;
  if (previous_rst_n_ && !rst_n) {
    if (!tracked_.empty()) hit(reset_under_traffic_);
    clear_ports();
    next_serial_ = bench.upstream().next_serial();
    held_lines_.clear();
    pointer_ = 0;
    for (int port = 0; port < kPorts; port++) {
      port_w_[port] = port_blocked_[port] = false;
      port_next_first_[port] = true;
      port_serial_[port] = next_serial_;
    }
    unlanded_before_ = landed_before_ = 0;
    known_serial_ = next_serial_;
  }
  previous_rst_n_ = rst_n;
  sample_ecc(bench);
  sample_scopes(bench);
  sample_read_hints(bench);
  if (!bench.active()) return;

  sample_apb(bench);
  sample_upstream(bench);
  sample_both_ports(bench);
  sample_slices(bench);
  sample_memory(bench);
  sample_ports(bench);

  // Decisions and landings from the model's view of each line
  for (auto it = tracked_.begin(); it != tracked_.end();) {
    const ModelLine* line = bench.model.line(it->serial);
    if (!line) {
      it = tracked_.erase(it);
      continue;
    }
    if (!it->decided && line->decided) {
      it->decided = true;
      it->decision = line->decision;
      count_decision(*line);
    }
    ++it;
  }
  if (tracked_.size() >= size_t(kTrackerEntries)) hit(tracker_full_);
}

// A line is certainly held when it loses the pointer, when 128 earlier lines have not landed (each holds a
// tracker entry or a holding register), or when the other port still holds the line it took a cycle before.
void CoverPoints::sample_both_ports(Bench& bench) {
  uint64_t cycle = bench.cycle();
  bool w_before[kPorts] = {port_w_[0], port_w_[1]};
  for (int port = 0; port < kPorts; port++) {
    const UpstreamPins& up = bench.pins(port);
    port_w_[port] = up.wvalid && up.wready;
    port_blocked_[port] = up.wvalid && !up.wready && !port_next_first_[port];
    if (port_w_[port]) port_next_first_[port] = up.wlast;
  }
  if (bench.pins(1).rvalid && bench.pins(1).rready) hit(r_beat_port_1_);

  // Held lines
  bool both = port_w_[0] && port_w_[1];
  if (both) hit(both_ports_w_);
  for (int order = 0; order < kPorts; order++) {
    int port = both ? (order == 0 ? pointer_ : 1 - pointer_) : order;
    if (!port_w_[port]) continue;
    bool second = both && order == 1;
    bool held = second || unlanded_before_ + uint64_t(second) >= uint64_t(kTrackerEntries) ||
                (w_before[1 - port] && port_blocked_[1 - port]);
    uint64_t line_addr = 0;
    bool found = false;
    for (uint64_t serial = port_serial_[port]; serial < bench.axi[port].next_serial(); serial++) {
      const ModelLine* line = bench.model.line(serial);
      if (!line || line->port != port) continue;
      line_addr = line->key.line_addr;
      port_serial_[port] = serial + 1;
      found = true;
      break;
    }
    if (!held || !found) continue;
    hit(held_line_[port]);
    held_lines_.push_back(HeldLine{port, line_addr, cycle, landed_before_});
  }
  if (both) pointer_ = 1 - pointer_;

  // An AR of the other port to a held line, while no entry can have been freed since the line was held
  uint64_t landed_now = bench.scoreboard.landed_lines();
  while (!held_lines_.empty() && held_lines_.front().cycle + 1 < cycle &&
         held_lines_.front().landed_before != landed_before_)
    held_lines_.pop_front();
  for (int port = 0; port < kPorts; port++) {
    const UpstreamPins& up = bench.pins(port);
    if (!(up.arvalid && up.arready)) continue;
    std::vector<uint64_t> addresses = read_beat_addresses(up.araddr, up.arlen, up.arsize, up.arburst);
    for (const HeldLine& held : held_lines_) {
      if (held.port == port || held.cycle >= cycle) continue;
      if (held.cycle + 1 < cycle && held.landed_before != landed_before_) continue;
      bool touches = false;
      for (uint64_t address : addresses) touches |= ((address >> 6) & kLineAddrMask) == held.line_addr;
      if (touches) hit(ar_waits_held_line_);
    }
  }
  unlanded_before_ = bench.scoreboard.unlanded();
  landed_before_ = landed_now;
}

void CoverPoints::sample_apb(Bench& bench) {
  Vbss_top* top = bench.top();
  if (!(top->apb_psel && top->apb_penable && top->apb_pready)) return;
  uint16_t addr = top->apb_paddr;
  uint32_t data = top->apb_prdata;
  if (top->apb_pwrite) {
    bool w_handshake = false;
    for (int port = 0; port < kPorts; port++) w_handshake |= bench.pins(port).wvalid && bench.pins(port).wready;
    bool commit = addr == reg::kCommit && (top->apb_pwdata & 1) && !top->apb_pslverr;
    if (commit && w_handshake) hit(commit_in_w_cycle_);
    if (commit) commit_cycle_ = bench.cycle();
    return;
  }
  if (addr == reg::kErrlogInfo && (data >> 31)) {
    int cause = int((data >> 24) & 0xF);
    if (cause > kCauseNone && cause <= kCauseScopeRange) hit(error_cause_[cause]);
  }
  if (addr == reg::kErrlogStatus && (data >> 16)) hit(errlog_lost_);
}

// The port that the test drives
void CoverPoints::sample_upstream(Bench& bench) {
  const UpstreamPins& up = bench.pins();

  // AW
  if (up.awvalid && up.awready) {
    hit(burst_[up.awburst & 3]);
    if (up.awsize < 6) hit(narrow_beat_);
    if (up.awsize == 7) hit(awsize_7_);
  }

  // W, one accepted line per handshake
  if (up.wvalid && up.wready) {
    bool first_beat = !w_in_burst_;
    if (first_beat) open_records_++;
    w_in_burst_ = !up.wlast;
    for (uint64_t serial = next_serial_; serial < bench.upstream().next_serial(); serial++) {
      const ModelLine* line = bench.model.line(serial);
      if (!line || line->port != bench.port()) continue;
      Tracked tracked;
      tracked.serial = serial;
      tracked.line_addr = line->key.line_addr;
      tracked_.push_back(tracked);
      next_serial_ = serial + 1;
      if (first_beat) {
        first_beat_cycle_ = bench.cycle();
        first_beat_id_ = line->key.awid;
      }
      break;
    }
  }

  // B
  bool b_handshake = up.bvalid && up.bready;
  if (b_handshake) {
    open_records_ = std::max(0, open_records_ - 1);
    if (previous_b_ && previous_b_id_ == up.bid) hit(b_back_to_back_);
    if (b_held_ && held_id_ == up.bid && first_beat_cycle_ + 1 == bench.cycle() &&
        first_beat_id_ == up.bid)
      hit(b_after_first_beat_);
  }
  previous_b_ = b_handshake;
  previous_b_id_ = up.bid;
  if (open_records_ >= kTrackerEntries && up.bvalid && !up.bready) hit(records_full_bready_low_);

  // Held B while a later burst of its ID completes
  if (up.bvalid && !up.bready) {
    int complete = bench.scoreboard.complete_bursts(bench.port(), up.bid);
    if (b_held_ && held_id_ == up.bid && complete > held_complete_) hit(b_held_record_complete_);
    b_held_ = true;
    held_id_ = up.bid;
    held_complete_ = complete;
  } else {
    b_held_ = false;
  }

  // AR behind a write that has not landed
  if (up.arvalid && up.arready) {
    LineRange range = read_line_range(up.araddr, up.arlen, up.arsize, up.arburst);
    for (const Tracked& line : tracked_) {
      if (range.contains(line.line_addr)) {
        hit(ar_held_by_write_);
        break;
      }
    }
  }
}

void CoverPoints::sample_slices(Bench& bench) {
  Vbss_top* top = bench.top();
  for (int s = 0; s < kSlices; s++) {
    bool valid = bit(top->slice_req_valid, s);
    uint64_t addr = get_bits(top->slice_req_line_addr, 42 * s, 42);

    // Responses come in request order
    if (bit(top->slice_rsp_valid, s) && !slice_outstanding_[size_t(s)].empty()) {
      auto& outstanding = slice_outstanding_[size_t(s)];
      uint64_t answered = outstanding.front();
      outstanding.pop_front();
      if (bit(top->slice_rsp_nack, s)) {
        if (!outstanding.empty() || valid) hit(nack_successor_queued_);
        bool same_line = valid && addr == answered;
        for (uint64_t other : outstanding) same_line = same_line || other == answered;
        if (same_line) hit(nack_same_line_queued_);
        if (valid) hit(nack_request_valid_);
      }
    }

    // First cycle of a request
    if (valid && !slice_offered_[size_t(s)]) {
      int partition = int(get_bits(top->slice_req_partition, 5 * s, 5));
      Tracked* line = oldest(addr, false);
      if (line) {
        line->on_slice = true;
        if (line->decided)
          for (const StashOption& option : line->decision.options)
            if (option.donor && option.slice == s && option.partition == partition) {
              hit(donor_fallback_);
              break;
            }
      }
    }
    slice_offered_[size_t(s)] = valid && !bit(top->slice_req_ready, s);

    if (valid && bit(top->slice_req_ready, s)) {
      slice_outstanding_[size_t(s)].push_back(addr);
      if (slice_outstanding_[size_t(s)].size() >= size_t(kSliceOutstanding)) hit(slice_outstanding_full_);
    }
  }
}

void CoverPoints::sample_memory(Bench& bench) {
  Vbss_top* top = bench.top();
  if (top->m_axi_awvalid && top->m_axi_awready) {
    memory_aw_addresses_.push_back((top->m_axi_awaddr >> 6) & kLineAddrMask);
    memory_outstanding_++;
    if (memory_outstanding_ >= kMemoryOutstanding) hit(memory_outstanding_full_);
  }
  if (top->m_axi_wvalid && top->m_axi_wready) memory_w_unpaired_++;
  while (!memory_aw_addresses_.empty() && memory_w_unpaired_ > 0) {
    on_memory_write(bench, memory_aw_addresses_.front());
    memory_aw_addresses_.pop_front();
    memory_w_unpaired_--;
  }
  if (top->m_axi_bvalid && top->m_axi_bready) {
    memory_outstanding_ = std::max(0, memory_outstanding_ - 1);
    if (top->m_axi_bresp == kRespSlverr) hit(memory_slverr_);
    if (top->m_axi_bresp == kRespDecerr) hit(memory_decerr_);
  }
}

void CoverPoints::on_memory_write(Bench& bench, uint64_t line_addr) {
  Tracked* line = oldest(line_addr, true);
  if (!line) return;
  line->memory = true;
  if (line->on_slice) {
    hit(nack_reissue_);
    return;
  }
  if (!line->decided) return;
  const Decision& decision = line->decision;
  const Classification& table = decision.table;
  if (table.error != kCauseNone || !table.stash) return;
  if (table.effective_mask == 0) {
    hit(zero_mask_fallback_);
  } else if (decision.shrink_memory) {
    hit(shrink_at_decision_);
  } else if (decision.throttled == Tri::kYes) {
    hit(regulator_throttled_);
  } else if (decision.memory_allowed) {
    hit(credit_fallback_);
  } else {
    bool shrunk = false;
    for (const StashOption& option : decision.options) shrunk = shrunk || bench.model.shrunk(option.partition);
    hit(shrunk ? shrink_redirect_ : drain_redirect_);
  }
}

// Lines of both ports, followed through the model from their acceptance until they land
void CoverPoints::sample_ports(Bench& bench) {
  uint64_t cycle = bench.cycle();

  // Strict alternation of the two ports, as two saturated ports share the pipeline
  int taken = -1;
  int handshakes = 0;
  for (int port = 0; port < kPorts; port++)
    if (bench.pins(port).wvalid && bench.pins(port).wready) {
      taken = port;
      handshakes++;
    }
  bool alternates = handshakes == 1 && previous_port_taken_ >= 0 && taken != previous_port_taken_;
  alternate_run_ = alternates ? alternate_run_ + 1 : 0;
  if (alternate_run_ == 1000) hit(ports_alternate_);
  previous_port_taken_ = handshakes == 1 ? taken : -1;

  // Serials are drawn when a burst is queued, so a line is taken up once the model has accepted it
  for (uint64_t next = bench.upstream().next_serial(); known_serial_ < next; known_serial_++)
    unaccepted_.insert(known_serial_);
  for (auto it = unaccepted_.begin(); it != unaccepted_.end();) {
    const ModelLine* line = bench.model.line(*it);
    if (!line) {
      ++it;
      continue;
    }
    for (const PortLine& other : port_lines_)
      if (other.port != line->port && other.line_addr == line->key.line_addr) {
        hit(same_line_other_port_);
        break;
      }
    if (line->port == 1 && line->table.ecc != EccResult::kClean)
      hit(ecc_port_1_[line->table.ecc == EccResult::kUncorrectable]);
    PortLine tracked;
    tracked.serial = *it;
    tracked.port = line->port;
    tracked.line_addr = line->key.line_addr;
    tracked.accept_cycle = line->accept_cycle;
    port_lines_.push_back(tracked);
    it = unaccepted_.erase(it);
  }

  // A commit whose own cycle accepted a line that then waited in a holding register
  bool commit_open = commit_cycle_ != UINT64_MAX && cycle <= commit_cycle_ + 2;
  for (auto it = port_lines_.begin(); it != port_lines_.end();) {
    const ModelLine* line = bench.model.line(it->serial);
    if (!line) {
      it = port_lines_.erase(it);
      continue;
    }
    if (commit_open && it->accept_cycle == commit_cycle_ && line->entry_low > it->accept_cycle) {
      hit(commit_held_line_);
      commit_open = false;
      commit_cycle_ = UINT64_MAX;
    }
    if (it->port == 1) {
      if (line->nacked && !it->nack_seen) hit(nack_port_1_);
      it->nack_seen = it->nack_seen || line->nacked;
      if (line->decided && !it->decision_seen && line->decision.throttled == Tri::kYes) hit(throttled_port_1_);
      it->decision_seen = it->decision_seen || line->decided;

      // A stash sent to memory without a NACK that its decision did not allow there
      if (line->on_memory && !it->memory_seen && !line->nacked && line->decided) {
        const Decision& decision = line->decision;
        const Classification& table = decision.table;
        if (table.error == kCauseNone && table.stash && table.effective_mask != 0 && !decision.memory_allowed &&
            !decision.shrink_memory && decision.throttled != Tri::kYes)
          hit(redirect_port_1_);
      }
      it->memory_seen = it->memory_seen || line->on_memory;
    }
    ++it;
  }
  if (commit_cycle_ != UINT64_MAX && cycle > commit_cycle_ + 2) commit_cycle_ = UINT64_MAX;
}

// The model counts what it saw of each ECC event, and each new count is a hit
// Steering mode of the line and the class of the rule it hit
void CoverPoints::count_decision(const ModelLine& line) {
  const Classification& table = line.decision.table;
  hit(steer_[table.steer]);
  if (table.scope >= 0) hit(scope_steer_[table.steer]);
  if (table.rule_skipped) hit(rule_skipped_by_class_);
  if (table.rule_class >= 0 && table.rule_class < kClassNone) hit(rule_class_hit_[table.rule_class]);
}

void CoverPoints::sample_scopes(Bench& bench) {
  const ScopeTracker& scopes = bench.model.scope_errors();
  hit(scope_range_offered_, scopes.offered() - scope_offered_seen_);
  hit(scope_range_filtered_, scopes.filtered() - scope_filtered_seen_);
  scope_offered_seen_ = scopes.offered();
  scope_filtered_seen_ = scopes.filtered();

  // NO_TPH and reserved actions of scoped lines held back, and a clear that let a line of a set bit through
  hit(scope_no_tph_filtered_, scopes.held_back(kCauseNoTph) - scope_no_tph_seen_);
  hit(scope_reserved_filtered_, scopes.held_back(kCauseReservedAction) - scope_reserved_seen_);
  hit(scope_clear_rearm_, scopes.rearmed() - scope_rearm_seen_);
  scope_no_tph_seen_ = scopes.held_back(kCauseNoTph);
  scope_reserved_seen_ = scopes.held_back(kCauseReservedAction);
  scope_rearm_seen_ = scopes.rearmed();
}

void CoverPoints::sample_read_hints(Bench& bench) {
  const ReadHintTracker& hints = bench.model.read_hints();
  auto take = [this](int point, uint64_t now, uint64_t& seen) {
    if (now > seen) hit(point, now - seen);
    seen = now;
  };
  for (int action = 0; action < 3; action++) take(hint_action_[action], hints.hinted(action), hint_seen_[action]);
  for (int reason = 1; reason < int(NoHint::kCount); reason++)
    take(no_hint_[reason], hints.no_hint(NoHint(reason)), no_hint_seen_[reason]);
  take(hint_redirect_, hints.redirects(), hint_redirect_seen_);
  take(hint_dropped_, hints.dropped_certain(), hint_dropped_seen_);
  take(hint_marked_, hints.marked(), hint_marked_seen_);
  take(hint_contention_, hints.contentions(), hint_contention_seen_);
  take(hint_negative_, bench.model.regulator().negative_reads(), hint_negative_seen_);
}

void CoverPoints::sample_ecc(Bench& bench) {
  const EccObserved& now = bench.model.ecc_observed();
  EccObserved& seen = ecc_seen_;
  for (int kind = 0; kind < 2; kind++) {
    for (int bank = 0; bank < 2; bank++)
      hit(ecc_lookup_[kind][bank], now.lookups[kind][bank] - seen.lookups[kind][bank]);
    hit(ecc_apb_read_[kind], now.apb_reads[kind] - seen.apb_reads[kind]);
    hit(ecc_flag_clear_[kind], now.flag_clears[kind] - seen.flag_clears[kind]);
    hit(ecc_counter_clear_[kind], now.counter_clears[kind] - seen.counter_clears[kind]);
    hit(ecc_irq_[kind], now.irq_raised[kind] - seen.irq_raised[kind]);
  }
  hit(ecc_check_bit_corrected_, now.check_bit_corrected - seen.check_bit_corrected);
  hit(ecc_filtered_, now.filtered - seen.filtered);
  hit(ecc_inject_applied_, now.injections_applied - seen.injections_applied);
  hit(ecc_inject_left_pending_, now.injections_left_pending - seen.injections_left_pending);
  seen = now;

  // Regulator bank switches that load a newly enabled bucket
  uint64_t loads = bench.model.regulator().loads();
  if (loads > regulator_loads_seen_) hit(regulator_load_, loads - regulator_loads_seen_);
  regulator_loads_seen_ = loads;
}

}  // namespace bss
