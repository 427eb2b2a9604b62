#include "reference_model.h"

#include <algorithm>
#include <cstring>

#include "report.h"

namespace bss {

namespace {

const char* tri_name(Tri value) {
  return value == Tri::kYes ? "1" : value == Tri::kNo ? "0" : "either";
}

bool tri_allows(Tri expected, bool seen) {
  return expected == Tri::kMaybe || (expected == Tri::kYes) == seen;
}

// A read may show the state of its setup cycle or of its access cycle
Tri either_cycle(Tri setup, Tri access) { return setup == access ? access : Tri::kMaybe; }

}  // namespace

// DECISION

bool Decision::allows_stash(int slice, int partition, uint16_t way_mask) const {
  for (const StashOption& option : options)
    if (option.slice == slice && option.partition == partition && option.way_mask == way_mask) return true;
  return false;
}

std::string Decision::describe() const {
  char text[256];
  std::string result;
  if (table.error != kCauseNone) {
    std::snprintf(text, sizeof(text), "memory (error cause %d)", table.error);
    return text;
  }
  if (!table.found) return "memory (no tag index)";
  if (table.ecc == EccResult::kUncorrectable) {
    std::snprintf(text, sizeof(text), "memory (uncorrectable word at tag %d)", table.tag_index);
    return text;
  }
  std::snprintf(text, sizeof(text), "tag %d action %d entry partition %d:", table.tag_index, table.entry.action,
                entry_partition);
  result = text;
  for (const StashOption& option : options) {
    std::snprintf(text, sizeof(text), " stash slice %d partition %d mask %04x%s", option.slice, option.partition,
                  option.way_mask, option.donor ? " (donor)" : "");
    result += text;
  }
  if (memory_allowed) result += options.empty() ? " memory" : " or memory";
  if (shrink_memory) result += " (shrunk)";
  if (throttled != Tri::kNo) result += throttled == Tri::kYes ? " (throttled)" : " (may be throttled)";
  if (table.ecc == EccResult::kCorrected) result += " (corrected word)";
  return result;
}

// RESET

ReferenceModel::ReferenceModel() {
  for (Bank& bank : banks_) std::memset(bank.fault, kTagReadsStored, sizeof(bank.fault));
  reset(0);
}

void ReferenceModel::reset(uint64_t cycle) {
  for (Bank& bank : banks_) {
    uint8_t fault[kTags];
    std::memcpy(fault, bank.fault, sizeof(fault));
    bank.reset();
    std::memcpy(bank.fault, fault, sizeof(fault));
  }
  active_bank_ = 0;
  lock_ = Lock();
  commit_done_ = Tri::kNo;
  commit_done_from_ = 0;
  commit_done_maybe_ = 0;
  irq_enable_ = 0;
  irq_enable_cycle_ = 0;
  irq_last_ = false;
  memory_writes_.clear();
  memory_held_ = 0;
  memory_last_done_ = 0;
  memory_any_done_ = false;
  reset_cycle_ = cycle;
  reset_release_cycle_ = UINT64_MAX / 2;
  init_seen_done_ = UINT64_MAX;
  init_seen_not_done_ = 0;
  init_seen_any_ = false;
  lines_.clear();
  undecided_.clear();
  pointer_ = 0;
  pointer_cycle_ = UINT64_MAX;
  ports_in_cycle_ = 0;
  any_line_ = false;
  last_entry_low_ = last_entry_high_ = 0;
  for (int port = 0; port < 2; port++) port_has_last_[port] = false;
  accepted_total_ = landed_total_ = 0;
  recent_landings_.clear();
  recent_decided_.clear();
  have_decided_last_ = false;
  std::memset(certain_, 0, sizeof(certain_));
  std::memset(maybe_, 0, sizeof(maybe_));
  events_.clear();
  for (int p = 0; p < kPartitions; p++) {
    stash_cycles_[p].clear();
    fallback_certain_[p].clear();
    fallback_maybe_[p].clear();
  }
  old_inflight_history_.clear();
  errors_.clear();
  ecc_.reset();
  scope_.reset();
  log_.reset(cycle);
  hints_.reset();
  inject_mask_ = 0;
  regulator_.reset();
  regulator_cycle_ = cycle;
}

Tri ReferenceModel::init_done_at(uint64_t cycle) const {
  if (cycle >= reset_release_cycle_ + kInitDoneLimit) return Tri::kYes;
  if (init_seen_done_ <= cycle) return Tri::kYes;
  if (init_seen_any_ && cycle <= init_seen_not_done_) return Tri::kNo;

  // The sweep starts in the first cycle out of reset
  if (cycle < reset_release_cycle_ + kResetReleaseEdges + kSweepCycles) return Tri::kNo;
  return Tri::kMaybe;
}


// RECONFIGURATION

uint64_t ReferenceModel::release_min() const {
  uint64_t first = lock_.commit_cycle + 2;
  return lock_.old_lines == 0 ? first : std::max(first, lock_.final_low + 2);
}

// Lines that were final before the commit cycle were not in flight at the commit
uint64_t ReferenceModel::release_max() const {
  uint64_t first = lock_.commit_cycle + 2;
  if (lock_.old_lines == 0 || lock_.final_high < lock_.commit_cycle) return first;
  return std::max(first, lock_.final_high + 5);
}

// Whether a line not yet seen on the memory port may already have been picked for it, and from which cycle
bool ReferenceModel::memory_candidate(const ModelLine& line, uint64_t* earliest) const {
  if (line.landed || line.on_memory) return false;
  if (line.on_slice && !line.nacked) return false;
  *earliest = line.entry_low + kDecisionLag;
  if (line.nacked) {
    *earliest = std::max(*earliest, line.nack_cycle);
    return true;
  }
  if (!line.decided) return true;
  return line.decision.memory_allowed || line.redirect_allowed;
}

// Whether every old-epoch line can have become final by cycle x, from what the ports showed until last_cycle_.
// Lines picked for memory and not yet offered are held between pick and handshake, at most four with the
// offered ones, and the first of them comes exactly two cycles before its AWVALID unless an earlier write
// was still in its handshakes.
bool ReferenceModel::may_be_final_by(uint64_t x) const {
  if (lock_.final_low > x) return false;
  int unseen = 0;
  for (const auto& [serial, line] : lines_) {
    if (!line.lock_counted) continue;
    uint64_t earliest = 0;
    if (!memory_candidate(line, &earliest) || earliest > x) return false;
    unseen++;
  }
  if (unseen == 0) return true;
  if (unseen + memory_held_ > 4) return false;
  if (x + 1 >= last_cycle_ || memory_held_ > 0) return true;
  uint64_t first = UINT64_MAX;
  for (const auto& [serial, line] : lines_) {
    uint64_t earliest = 0;
    if (memory_candidate(line, &earliest)) first = std::min(first, earliest);
  }
  return memory_any_done_ && first + 2 <= memory_last_done_;
}

Tri ReferenceModel::locked_at(uint64_t cycle) const {
  if (!lock_.engaged || cycle <= lock_.commit_cycle) return Tri::kNo;
  if (cycle < release_min()) return Tri::kYes;
  if (lock_.pending == 0) return cycle >= release_max() ? Tri::kNo : Tri::kMaybe;
  return may_be_final_by(cycle - 2) ? Tri::kMaybe : Tri::kYes;
}

Tri ReferenceModel::commit_done_at(uint64_t cycle) const {
  Tri earlier = commit_done_;
  if (!lock_.engaged) {
    if (earlier == Tri::kNo || cycle < commit_done_maybe_) return Tri::kNo;
    if (earlier == Tri::kMaybe || cycle < commit_done_from_) return Tri::kMaybe;
    return Tri::kYes;
  }
  if (earlier == Tri::kYes) return Tri::kYes;
  Tri locked = locked_at(cycle);
  Tri own = locked == Tri::kYes ? Tri::kNo : locked == Tri::kNo ? Tri::kYes : Tri::kMaybe;
  if (lock_.done_kept == Tri::kNo) own = Tri::kNo;
  if (lock_.done_kept == Tri::kMaybe && own == Tri::kYes) own = Tri::kMaybe;
  if (earlier == Tri::kMaybe && own == Tri::kNo) return Tri::kMaybe;
  return own;
}

bool ReferenceModel::may_redirect(const ModelLine& line) const {
  return lock_.engaged && line.epoch == lock_.old_bank;
}

void ReferenceModel::commit(uint64_t cycle) {
  int old = active_bank_;
  active_bank_ ^= 1;
  last_commit_cycle_ = cycle;
  if (commit_done_ != Tri::kNo) commit_done_maybe_ = commit_done_from_ = 0;
  lock_ = Lock();
  regulator_.committed(cycle);
  lock_.engaged = true;
  lock_.old_bank = old;
  lock_.commit_cycle = cycle;
  for (int p = 0; p < kPartitions; p++)
    lock_.shrunk[p] = (banks_[old].ways(p) & ~banks_[active_bank_].ways(p)) != 0;
  for (auto& [serial, line] : lines_) {
    if (line.landed || line.epoch != old || line.on_memory || line.final_by != UINT64_MAX) continue;
    line.lock_counted = true;
    lock_.pending++;

    // An old-epoch stash that has not been sent may now be redirected, so its credit becomes uncertain.
    if (line.decided && line.token == Token::kCertain && !line.on_slice) {
      auto [slice, partition] = line.pairs[0];
      certain_[slice][partition]--;
      maybe_[slice][partition]++;
      line.token = Token::kMaybe;
      line.redirect_candidate = true;
    }
  }
  lock_.old_lines = lock_.pending;
  hints_.on_commit(cycle, old, lock_.shrunk.data());

  // An old-epoch AR between C0 and C4 holds the lock until its decision
  uint64_t read_low = 0, read_high = 0;
  bool read_certain = false;
  if (hints_.old_read_window(cycle, old, &read_low, &read_high, &read_certain)) {
    lock_.old_lines++;
    lock_.final_high = std::max(lock_.final_high, read_high);
    if (read_certain) lock_.final_low = std::max(lock_.final_low, read_low);
  }
  for (auto& [serial, line] : lines_)
    if (line.redirect_candidate && !line.landed) add_pending_partition(line, line.pairs[0].second, cycle + 1);
  report().debug("model: commit, bank %d active, %d old lines in flight", active_bank_, lock_.pending);
}

void ReferenceModel::bound_final(ModelLine& line, uint64_t low, uint64_t high) {
  if (!line.lock_counted) return;
  line.lock_counted = false;
  lock_.pending--;
  lock_.final_low = std::max(lock_.final_low, low);
  lock_.final_high = std::max(lock_.final_high, high);
  lock_.finals.push_back(FinalWindow{low, high});
}

void ReferenceModel::disengage(uint64_t maybe_from, uint64_t certain_from) {
  lock_.engaged = false;
  if (lock_.done_kept == Tri::kNo) return;
  Tri own = lock_.done_kept;
  if (commit_done_ == Tri::kNo) {
    commit_done_ = own;
    commit_done_maybe_ = maybe_from;
    commit_done_from_ = certain_from;
  } else {
    commit_done_ = own == Tri::kYes ? Tri::kYes : Tri::kMaybe;
    commit_done_maybe_ = 0;
    commit_done_from_ = certain_from;
  }
}

// A read or an accepted access showed the lock clear in cycle r, so it cleared by the end of r - 1 and every
// old-epoch line was final by r - 2
void ReferenceModel::seen_clear(uint64_t cycle) {
  if (!lock_.engaged || cycle <= lock_.commit_cycle) return;
  for (auto& [serial, line] : lines_) {
    if (!line.lock_counted) continue;
    line.lock_counted = false;
    line.final_by = cycle - 2;
  }
  lock_.pending = 0;
  disengage(std::min(release_min(), cycle), cycle);
  report().debug("model: lock seen clear in cycle %llu", (unsigned long long)cycle);
}

void ReferenceModel::update_lock(uint64_t cycle) {
  if (!lock_.engaged || lock_.pending > 0 || cycle < release_max()) return;
  disengage(release_min(), release_max());
}

// Lines counted in OLD_INFLIGHT in a cycle: those certainly not final, and those that may not be
void ReferenceModel::inflight_range(uint64_t cycle, int* low, int* high) const {
  *low = *high = 0;
  if (!lock_.engaged || cycle <= lock_.commit_cycle) return;
  for (const FinalWindow& window : lock_.finals) {
    *low += window.low > cycle;
    *high += window.high > cycle;
  }
  for (const auto& [serial, line] : lines_) {
    if (!line.lock_counted) continue;
    uint64_t earliest = 0;
    (*high)++;
    if (!memory_candidate(line, &earliest) || earliest > cycle) (*low)++;
  }
}

void ReferenceModel::allow_redirect(uint64_t serial) {
  auto found = lines_.find(serial);
  if (found != lines_.end()) found->second.redirect_allowed = true;
}

void ReferenceModel::irq_sample(uint64_t cycle, bool irq) {
  bool rise = irq && !irq_last_;
  irq_last_ = irq;

  // irq follows the enabled ECC flags as a read in one of the two cycles before shows them, because an APB
  // access may change a flag at the end of its access cycle or a cycle later
  uint32_t ecc_enable = irq_enable_ & (reg::kIrqEccCorrected | reg::kIrqEccUncorrectable);
  if (ecc_enable && cycle >= irq_enable_cycle_ + 3) {
    bool others = irq_enable_ & (reg::kIrqErrlogNotEmpty | reg::kIrqCommitDone);
    Tri expected = Tri::kNo;
    for (int kind = 0; kind < 2; kind++) {
      if (!(ecc_enable & (reg::kIrqEccCorrected << kind))) continue;
      EccTracker::Kind flag_kind = EccTracker::Kind(kind);
      Tri flag = either_cycle(ecc_.flag(flag_kind, cycle - 2), ecc_.flag(flag_kind, cycle - 1));
      if (rise && !others && flag != Tri::kNo) ecc_observed_.irq_raised[kind]++;
      if (flag == Tri::kYes)
        expected = Tri::kYes;
      else if (flag == Tri::kMaybe && expected == Tri::kNo)
        expected = Tri::kMaybe;
    }
    if (!tri_allows(expected, irq) && !(others && irq))
      report().error("irq %d in cycle %llu, expected %s from the ECC_STATUS flags with IRQ_ENABLE 0x%x", irq,
                     (unsigned long long)cycle, tri_name(expected), irq_enable_);
  }
  if (!rise || irq_enable_ != reg::kIrqCommitDone || cycle < irq_enable_cycle_ + 3) return;
  if (!lock_.engaged || commit_done_ != Tri::kNo || lock_.done_kept == Tri::kNo) return;

  // irq is a flop of IRQ_STATUS, which shows COMMIT_DONE from the cycle after it is set
  if (locked_at(cycle - 1) == Tri::kYes)
    report().error("COMMIT_DONE interrupt in cycle %llu while the old bank must still be locked (commit in cycle "
                   "%llu, %d old lines not yet final)",
                   (unsigned long long)cycle, (unsigned long long)lock_.commit_cycle, lock_.pending);
  seen_clear(cycle - 1);
}

// MEMORY WRITES

void ReferenceModel::memory_offered(uint64_t number, uint64_t cycle) {
  MemoryWrite& write = memory_writes_[number];
  write.aw_cycle = cycle;
  memory_held_++;

  // A pick is at least two cycles before AWVALID, and no more than four writes are held between pick and
  // handshake, so the write four places earlier had completed by the pick
  if (number >= 4) {
    auto four = memory_writes_.find(number - 4);
    uint64_t done = four == memory_writes_.end() ? 0 : four->second.done_cycle;
    if (done == UINT64_MAX || done + 2 > cycle)
      report().error("memory write %llu first valid in cycle %llu, while write %llu %s: more than four writes held "
                     "between pick and handshake",
                     (unsigned long long)number, (unsigned long long)cycle, (unsigned long long)(number - 4),
                     done == UINT64_MAX ? "has not completed its handshakes"
                                        : "completed them less than two cycles before");
    else
      write.port_low = done;
  }

  // Exactly two cycles before AWVALID when every earlier write had completed by the end of the cycle after the
  // pick, so a pick after early_limit is AWVALID minus two
  int64_t last = int64_t(cycle) - 2;
  if (number == 0) {
    write.early_limit = INT64_MIN / 2;
  } else {
    auto previous = memory_writes_.find(number - 1);
    uint64_t done = previous == memory_writes_.end() ? 0 : previous->second.done_cycle;
    write.early_limit = done == UINT64_MAX || done >= cycle ? last : int64_t(done) - 2;
    if (previous != memory_writes_.end()) write.port_low = std::max(write.port_low, previous->second.pick_low);
  }
  write.pick_low = write.port_low;

  while (!memory_writes_.empty() && memory_writes_.begin()->first + 8 < number &&
         memory_writes_.begin()->second.done_cycle != UINT64_MAX)
    memory_writes_.erase(memory_writes_.begin());
}

void ReferenceModel::memory_completed(uint64_t number, uint64_t cycle) {
  auto found = memory_writes_.find(number);
  if (found == memory_writes_.end() || found->second.done_cycle != UINT64_MAX) return;
  found->second.done_cycle = cycle;
  memory_held_--;
  memory_last_done_ = std::max(memory_last_done_, cycle);
  memory_any_done_ = true;
}

FinalWindow ReferenceModel::memory_write_line(uint64_t serial, uint64_t number) {
  FinalWindow window;
  auto write = memory_writes_.find(number);
  if (write == memory_writes_.end()) return window;
  MemoryWrite& entry = write->second;
  auto found = lines_.find(serial);
  uint64_t low = entry.port_low;
  uint64_t high = entry.aw_cycle >= 2 ? entry.aw_cycle - 2 : 0;
  if (found != lines_.end()) {
    const ModelLine& line = found->second;
    low = std::max(low, line.entry_low + kDecisionLag);
    if (line.nacked) low = std::max(low, line.nack_cycle);
  }
  if (low > high) {
    report().error("memory write %llu of line %llu first valid in cycle %llu, but it cannot be picked before cycle "
                   "%llu",
                   (unsigned long long)number, (unsigned long long)serial, (unsigned long long)entry.aw_cycle,
                   (unsigned long long)low);
    low = high;
  }
  window.low = int64_t(low) <= std::min(int64_t(high), entry.early_limit) ? low : high;
  window.high = high;
  entry.pick_low = window.low;
  if (found == lines_.end()) return window;

  ModelLine& line = found->second;
  line.on_memory = true;
  if (line.final_by != UINT64_MAX && window.low > line.final_by)
    report().error("line %llu: old-epoch memory write picked no earlier than cycle %llu, but the lock was seen clear, "
                   "so it was final by cycle %llu",
                   (unsigned long long)serial, (unsigned long long)window.low, (unsigned long long)line.final_by);
  bound_final(line, window.low, window.high);
  return window;
}

// CREDITS

void ReferenceModel::add_event(uint64_t visible_from, const CreditEvent& event) {
  events_.emplace(visible_from, event);
}

void ReferenceModel::apply_events(uint64_t accept_cycle) {
  while (!events_.empty() && events_.begin()->first <= accept_cycle) {
    uint64_t visible_from = events_.begin()->first;
    CreditEvent event = events_.begin()->second;
    events_.erase(events_.begin());
    int& certain = certain_[event.slice][event.partition];
    int& maybe = maybe_[event.slice][event.partition];
    if (event.port_return) {
      if (certain > 0) {
        certain--;
      } else {
        add_error(kCauseCreditUnderflow, uint16_t(event.slice | (event.partition << 8)), 0, visible_from + 2,
                  maybe == 0);
        log_.side_error(visible_from + 2, maybe != 0);
      }
      continue;
    }
    certain += event.certain;
    maybe += event.maybe;
  }
}

Tri ReferenceModel::has_credit(int slice, int partition, int limit) const {
  int certain = certain_[slice][partition];
  int maybe = std::max(0, maybe_[slice][partition]);
  if (certain + maybe < limit) return Tri::kYes;
  if (certain >= limit) return Tri::kNo;
  return Tri::kMaybe;
}

// With an entry cycle anywhere from low to high, a line sees the returns that become visible by high at the
// latest and those visible by low at the earliest. Events only lower the bounds, so the used count lies between
// the lower bound at high and the upper bound at low. Events up to low are already applied.
Tri ReferenceModel::has_credit_window(int slice, int partition, int limit, uint64_t low, uint64_t high) const {
  if (high <= low) return has_credit(slice, partition, limit);
  int certain = certain_[slice][partition];
  int maybe = std::max(0, maybe_[slice][partition]);
  int least = certain;
  for (auto it = events_.upper_bound(low); it != events_.end() && it->first <= high; ++it) {
    const CreditEvent& event = it->second;
    if (event.slice != slice || event.partition != partition) continue;
    least += event.port_return ? -1 : std::min(0, event.certain);
  }
  least = std::max(0, least);
  if (certain + maybe < limit) return Tri::kYes;
  if (least >= limit) return Tri::kNo;
  return Tri::kMaybe;
}

void ReferenceModel::take_token(ModelLine& line) {
  const Decision& decision = line.decision;
  line.pairs.clear();
  if (decision.options.empty()) {
    line.token = Token::kNone;
    return;
  }
  for (const StashOption& option : decision.options) {
    std::pair<int, int> pair{option.slice, option.partition};
    if (std::find(line.pairs.begin(), line.pairs.end(), pair) == line.pairs.end()) line.pairs.push_back(pair);
  }
  bool single = line.pairs.size() == 1 && !decision.memory_allowed;
  if (single && !may_redirect(line)) {
    line.token = Token::kCertain;
    certain_[line.pairs[0].first][line.pairs[0].second]++;
    return;
  }
  line.token = Token::kMaybe;
  line.redirect_candidate = single;
  for (auto [slice, partition] : line.pairs) maybe_[slice][partition]++;
}

void ReferenceModel::drop_maybe(ModelLine& line, uint64_t visible_from) {
  for (auto [slice, partition] : line.pairs) {
    if (visible_from == 0)
      maybe_[slice][partition]--;
    else
      add_event(visible_from, CreditEvent{slice, partition, 0, -1, false});
  }
  line.pairs.clear();
  line.token = Token::kNone;
}

// LINES

// INGRESS ARBITRATION

uint64_t ReferenceModel::landed_by(uint64_t cycle) const {
  uint64_t later = 0;
  for (auto it = recent_landings_.rbegin(); it != recent_landings_.rend() && *it > cycle; ++it) later++;
  return landed_total_ - later;
}

void ReferenceModel::observe_wready(int port, uint64_t cycle, bool wready, bool other_conditions) {
  if (!port_has_last_[port]) return;
  auto found = lines_.find(port_last_[port]);
  if (found == lines_.end() || found->second.accept_cycle >= cycle) return;
  ModelLine& line = found->second;
  if (wready)
    bound_entry_high(line, cycle - 1, "its port's WREADY was high in the next cycle");
  else if (other_conditions)
    raise_entry_low(line, cycle);
}

void ReferenceModel::first_request(uint64_t serial, uint64_t cycle) {
  auto found = lines_.find(serial);
  if (found == lines_.end() || cycle < uint64_t(kRequestLag)) return;
  bound_entry_high(found->second, cycle - kRequestLag, "its first request came 8 cycles later");
}

void ReferenceModel::bound_entry_high(ModelLine& line, uint64_t high, const char* why) {
  if (line.decided || high >= line.entry_high) return;
  if (high < line.entry_low) {
    report().error("line %llu of port %d (accepted in cycle %llu) entered C0 no later than cycle %llu, because %s, but "
                   "the arbitration lets it enter no earlier than cycle %llu",
                   (unsigned long long)line.serial, line.port, (unsigned long long)line.accept_cycle,
                   (unsigned long long)high, why, (unsigned long long)line.entry_low);
    high = line.entry_low;
  }
  line.entry_high = high;
  propagate_entries();
}

// WREADY low with every other condition met shows the port's line still held
void ReferenceModel::raise_entry_low(ModelLine& line, uint64_t low) {
  if (low <= line.entry_low) return;
  if (line.decided || (line.entry_high != kEntryUnknown && low > line.entry_high)) {
    report().error("port %d: WREADY low in cycle %llu with an AW queued, a burst record free and WVALID high, but its "
                   "line %llu (accepted in cycle %llu) had entered C0 by cycle %llu%s",
                   line.port, (unsigned long long)low, (unsigned long long)line.serial,
                   (unsigned long long)line.accept_cycle, (unsigned long long)line.entry_high,
                   line.free_entry ? " with a tracker entry free" : "");
    return;
  }
  line.entry_low = low;
  propagate_entries();
}

// Lines enter C0 one per cycle in acceptance order, and with a free tracker entry a line enters in its
// acceptance cycle or in the cycle after the line before it
void ReferenceModel::propagate_entries() {
  bool have = have_decided_last_;
  uint64_t low = decided_last_low_;
  uint64_t high = decided_last_high_;
  std::vector<ModelLine*> open;
  for (uint64_t serial : undecided_) {
    auto found = lines_.find(serial);
    if (found == lines_.end() || found->second.decided) continue;
    ModelLine& line = found->second;
    if (have) {
      line.entry_low = std::max(line.entry_low, low + 1);
      if (line.free_entry && high != kEntryUnknown)
        line.entry_high =
            std::min(line.entry_high, after_reads(line.entry_low, std::max(line.accept_cycle, high + 1)));
    }
    low = line.entry_low;
    high = line.entry_high;
    have = true;
    open.push_back(&line);
  }
  uint64_t next_high = kEntryUnknown;
  for (auto it = open.rbegin(); it != open.rend(); ++it) {
    ModelLine& line = **it;
    if (next_high != kEntryUnknown) line.entry_high = std::min(line.entry_high, next_high - 1);
    if (line.entry_high < line.entry_low) {
      report().error("line %llu of port %d (accepted in cycle %llu) must enter C0 before a later line, by cycle %llu, "
                     "but the arbitration lets it enter no earlier than cycle %llu",
                     (unsigned long long)line.serial, line.port, (unsigned long long)line.accept_cycle,
                     (unsigned long long)line.entry_high, (unsigned long long)line.entry_low);
      line.entry_high = line.entry_low;
    }
    next_high = line.entry_high;
  }
  if (!open.empty()) {
    last_entry_low_ = open.back()->entry_low;
    last_entry_high_ = open.back()->entry_high;
  }
}

// A write candidate that wants C0 from some cycle enters no later than the next, because reads and writes take
// turns, so an AR that may enter within the window costs the line at most one cycle. The window ends at the
// latest cycle the line would enter without reads, even where the ports have since shown a later entry.
uint64_t ReferenceModel::after_reads(uint64_t low, uint64_t high) const {
  return hints_.may_contend(std::min(low, high), high) ? high + 1 : high;
}

// Every AR that enters C0 delays each later write line by at most one cycle
void ReferenceModel::read_may_enter(uint64_t low) {
  for (uint64_t serial : undecided_) {
    auto found = lines_.find(serial);
    if (found == lines_.end() || found->second.decided) continue;
    ModelLine& line = found->second;
    if (line.entry_high != kEntryUnknown && line.entry_high >= low) line.entry_high++;
  }
  if (any_line_ && last_entry_high_ != kEntryUnknown && last_entry_high_ >= low) last_entry_high_++;
  propagate_entries();
}

bool ReferenceModel::decidable(const ModelLine& line) const {
  return line.entry_high != kEntryUnknown && line.entry_high + kDecisionLag <= last_cycle_;
}

// LINES

int ReferenceModel::accept_line(uint64_t serial, uint64_t cycle, const LineKey& key, int port) {
  ModelLine& line = lines_[serial];
  line.serial = serial;
  line.port = port;
  line.accept_cycle = cycle;
  line.key = key;
  line.epoch = active_bank_;
  line.table = banks_[line.epoch].classify(key);
  undecided_.push_back(serial);

  // Entry window, exact while the tracker surely has a free entry
  line.entry_low = any_line_ ? std::max(cycle, last_entry_low_ + 1) : cycle;
  uint64_t in_flight =
      accepted_total_ - (line.entry_low >= uint64_t(kFreeLag) ? landed_by(line.entry_low - kFreeLag) : 0);
  line.free_entry = in_flight < uint64_t(kTrackerEntries);
  line.entry_high = kEntryUnknown;
  // An eligible AR may take C0 ahead of the line, which then waits in its holding register
  if (line.free_entry && (!any_line_ || last_entry_high_ != kEntryUnknown)) {
    uint64_t alone = any_line_ ? std::max(cycle, last_entry_high_ + 1) : cycle;
    line.entry_high = after_reads(line.entry_low, alone);
    if (line.entry_high != alone) hints_.count_contention();
  }
  last_entry_low_ = line.entry_low;
  last_entry_high_ = line.entry_high;
  any_line_ = true;
  accepted_total_++;
  port_last_[port] = serial;
  port_has_last_[port] = true;
  if (pointer_cycle_ != cycle) {
    pointer_cycle_ = cycle;
    ports_in_cycle_ = 0;
  }
  ports_in_cycle_++;

  // Filtered log entry and count until the filter is resolved
  const Classification& table = line.table;
  if (scope_filtered(table.error, table.scope)) {
    add_error(table.error, key.user.rid, key.line_addr, line.entry_low + kDecisionLag, false, port);
    errors_.back().scope = table.scope;
    errors_.back().scoped = true;
    errors_.back().pending = true;
    line.pending_error = errors_.size() - 1;
    uint64_t late = line.entry_high == kEntryUnknown ? ScopeTracker::kLateUnknown : line.entry_high;
    scope_.line(serial, table.scope, line.entry_low, late, errors_.size() - 1, table.error);
  }

  // ECC events of a line that uses an entry, and its log entry until the filter is resolved
  if (table.ecc != EccResult::kClean) {
    bool uncorrectable = table.ecc == EccResult::kUncorrectable;
    size_t error = SIZE_MAX;
    if (uncorrectable) {
      add_error(kCauseTagEccUncorrectable, key.user.rid, key.line_addr, line.entry_low + kDecisionLag, false, port);
      errors_.back().tag = reg::errlog_tag_word(line.epoch, table.tag_index);
      errors_.back().pending = true;
      error = errors_.size() - 1;
      line.pending_error = error;
    }
    EccTracker::Kind kind = uncorrectable ? EccTracker::kUncorrectable : EccTracker::kCorrected;
    uint64_t late = line.entry_high == kEntryUnknown ? EccTracker::kLateUnknown : line.entry_high;
    ecc_.lookup(line.entry_low, late, kind, line.epoch, table.tag_index, error, serial);
    ecc_observed_.lookups[kind][line.epoch]++;
    if (!uncorrectable && banks_[line.epoch].decode_tag(table.tag_index).flipped_bit >= 32)
      ecc_observed_.check_bit_corrected++;
  }
  return line.epoch;
}

Decision ReferenceModel::decide_in_bank(int bank_index, const LineKey& key) const {
  return decision_for(bank_index, banks_[bank_index].classify(key));
}

Decision ReferenceModel::decision_for(int bank_index, const Classification& table) const {
  Decision decision;
  decision.epoch = bank_index;
  decision.table = table;
  decision.stash_action = decision.table.stash;
  decision.entry_partition = decision.table.entry.partition;
  decision.memory_allowed = !decision.table.stash;
  return decision;
}

void ReferenceModel::decide(ModelLine& line) {
  if (line.entry_high == kEntryUnknown)
    line.entry_high = std::max(line.entry_low, last_cycle_ >= uint64_t(kDecisionLag) ? last_cycle_ - kDecisionLag : 0);
  apply_events(line.entry_low);
  Decision decision = decision_for(line.epoch, line.table);
  const Bank& bank = banks_[line.epoch];
  uint64_t low = line.entry_low;
  uint64_t high = line.entry_high;

  // Log entry of the line, in acceptance order for the LEVEL and LOST model
  bool filtered = scope_filtered(decision.table.error, decision.table.scope);
  if (filtered) scope_.settle(line.serial, low, high);
  if (decision.table.error != kCauseNone && !filtered) {
    add_error(decision.table.error, line.key.user.rid, line.key.line_addr, low + kDecisionLag, true, line.port);
    errors_.back().log_slot = log_.line_error(low + kDecisionLag, high + kDecisionLag, Tri::kYes);
  }
  if (line.pending_error != SIZE_MAX) {
    ExpectedError& error = errors_[line.pending_error];
    if (error.pending)
      error.log_slot = log_.line_error(low + kDecisionLag, high + kDecisionLag, Tri::kMaybe, false);
    else if (!error.excluded)
      error.log_slot =
          log_.line_error(low + kDecisionLag, high + kDecisionLag, error.group >= 0 ? Tri::kMaybe : Tri::kYes);
  }

  if (decision.table.stash) {
    int slice = decision.table.slice;
    int partition = decision.entry_partition;
    int donor_partition = bank.donor();
    bool shrink_applies =
        lock_.engaged && line.epoch == lock_.old_bank && high + kDecisionLag > lock_.commit_cycle;

    // Credits, then the regulators of the entry partition and the donor
    RegulatorTracker::Request request;
    request.serial = line.serial;
    request.cycle = high + kDecisionLag;
    request.window_open = high > low;
    request.latest = high + kDecisionLag;
    request.partition = partition;
    request.donor = donor_partition;
    request.primary_credit =
        decision.table.effective_mask == 0 ? Tri::kNo
                                           : has_credit_window(slice, partition, bank.limit(partition), low, high);
    request.donor_path = bank.donor_mode() && bank.ways(donor_partition) != 0;
    if (request.donor_path && request.primary_credit != Tri::kYes)
      request.donor_credit = has_credit_window(slice, donor_partition, bank.limit(donor_partition), low, high);
    request.primary_shrunk = shrink_applies && lock_.shrunk[partition];
    request.donor_shrunk = shrink_applies && lock_.shrunk[donor_partition];

    // A line in the range of a hinted read goes to memory without a token, after the throttle check
    Tri redirect = hints_.redirect(line.serial, line.accept_cycle, low, high, line.key.line_addr);
    if (redirect == Tri::kYes) {
      request.primary_credit = Tri::kNo;
      request.donor_path = false;
      line.hint_memory = true;
    } else if (redirect == Tri::kMaybe) {
      request.primary_shrunk = true;
      request.donor_shrunk = true;
    }
    RegulatorTracker::Choice choice = regulator_.decide(request, bank);
    decision.memory_allowed = choice.memory || redirect == Tri::kMaybe;
    decision.throttled = choice.throttled;
    if (choice.primary)
      decision.options.push_back(StashOption{slice, partition, decision.table.effective_mask, false});
    if (choice.donor)
      decision.options.push_back(StashOption{slice, donor_partition, bank.ways(donor_partition), true});

    // Old-epoch lines decided after a commit that shrank their partition go to memory.
    if (shrink_applies) {
      for (const StashOption& option : decision.options) {
        if (lock_.shrunk[option.partition]) {
          decision.memory_allowed = true;
          decision.shrink_memory = true;
        }
      }
    }
  }

  line.decision = decision;
  line.decided = true;
  take_token(line);
  if (line.table.ecc != EccResult::kClean) ecc_.settle(line.serial, low, high);
  recent_decided_.push_back(Decided{line.accept_cycle, low + kDecisionLag, high + kDecisionLag, line.epoch});
  if (high > low) open_windows_++;
  widest_window_ = std::max(widest_window_, high - low + 1);
  while (recent_decided_.size() > 64) recent_decided_.pop_front();
  have_decided_last_ = true;
  decided_last_low_ = low;
  decided_last_high_ = high;
  if (undecided_.empty() || undecided_.back() == line.serial) {
    last_entry_low_ = low;
    last_entry_high_ = high;
  }

  // FALLBACK_COUNT at the decision, certain or pending
  uint64_t decided = high + kDecisionLag;
  if (decision.stash_action && decision.options.empty()) {
    fallback_certain_[decision.entry_partition].push_back(decided);
  } else if (decision.stash_action && decision.memory_allowed) {
    add_pending_partition(line, decision.entry_partition, decided);
    for (const StashOption& option : decision.options) add_pending_partition(line, option.partition, decided);
  }
  if (line.redirect_candidate) add_pending_partition(line, line.pairs[0].second, decided);
  report().debug("model: line %llu epoch %d %s", (unsigned long long)line.serial, line.epoch,
                 decision.describe().c_str());
}

// Decides the lines that may be decided in this cycle. False when one of them still has an open entry window,
// which holds the regulator at this cycle until the ports bound it.
bool ReferenceModel::decide_due(uint64_t cycle) {
  while (!undecided_.empty()) {
    auto found = lines_.find(undecided_.front());
    if (found == lines_.end() || found->second.decided) {
      undecided_.pop_front();
      continue;
    }
    if (found->second.entry_low + kDecisionLag > cycle) break;
    if (!decidable(found->second)) return false;
    decide(found->second);
    undecided_.pop_front();
  }
  return true;
}

// R(c): the epoch of the oldest line accepted before c - 1 and not decided by the end of c - 1, else the bank of
// a line accepted in c - 2. A line decided somewhere in a window that covers c - 1 leaves it open.
int ReferenceModel::regulator_bank(uint64_t cycle, bool* uncertain) const {
  *uncertain = false;
  int maybe = -1;
  auto consider = [&](uint64_t accept, uint64_t low, uint64_t high, int epoch, int* result) {
    if (accept + 2 > cycle) return true;
    if (high < cycle) return false;
    if (low >= cycle) {
      *result = epoch;
      return true;
    }
    if (maybe < 0) maybe = epoch;
    if (maybe != epoch) *uncertain = true;
    return false;
  };
  int result = -1;
  bool stop = false;
  for (const Decided& decided : recent_decided_) {
    if ((stop = consider(decided.accept, decided.low, decided.high, decided.epoch, &result))) break;
  }
  if (!stop) {
    for (uint64_t serial : undecided_) {
      auto found = lines_.find(serial);
      if (found == lines_.end() || found->second.decided) continue;
      const ModelLine& line = found->second;
      uint64_t high = line.entry_high == kEntryUnknown ? kEntryUnknown : line.entry_high + kDecisionLag;
      if ((stop = consider(line.accept_cycle, line.entry_low + kDecisionLag, high, line.epoch, &result))) break;
    }
  }
  if (result < 0) result = regulator_.bank_for(cycle - 2, active_bank_);
  if (maybe >= 0 && maybe != result) *uncertain = true;
  return result;
}

// A line decided in cycle c sees the token counts of the start of c, and its take comes before the switch
// and refill at the end of c
void ReferenceModel::catch_up(uint64_t cycle) {
  for (; regulator_cycle_ <= cycle; regulator_cycle_++) {
    if (!hints_.decide_due(regulator_cycle_)) return;
    if (!decide_due(regulator_cycle_)) return;
    bool uncertain = false;
    int next = regulator_bank(regulator_cycle_ + 1, &uncertain);
    regulator_.end_cycle(regulator_cycle_, banks_, next, uncertain);
  }
}

void ReferenceModel::advance(uint64_t cycle) {
  last_cycle_ = cycle;
  if (pointer_cycle_ == cycle && ports_in_cycle_ > 1) pointer_ ^= 1;
  while (!recent_landings_.empty() && recent_landings_.front() + 2 * kFreeLag < cycle) recent_landings_.pop_front();
  update_lock(cycle);
  catch_up(cycle);
  for (const EccTracker::Resolved& resolved : ecc_.advance(cycle)) resolve_ecc(resolved);
  for (const ScopeTracker::Resolved& resolved : scope_.advance(cycle)) resolve_scope(resolved);
  if (cycle >= 3 && (undecided_.empty() || lines_.count(undecided_.front()) == 0 ||
                     lines_[undecided_.front()].entry_low > cycle - 3))
    apply_events(cycle - 3);

  // The log steps through a cycle once every error that can arise in it is known, and two cycles of APB after
  uint64_t horizon = cycle >= ErrorLog::kFree + 1 ? cycle - ErrorLog::kFree - 1 : 0;
  for (uint64_t serial : undecided_) {
    auto found = lines_.find(serial);
    if (found == lines_.end() || found->second.decided) continue;
    horizon = std::min(horizon, found->second.entry_low + kDecisionLag - 1);
    break;
  }
  for (const ModelRead& read : hints_.reads()) {
    if (!read.eligible || read.evaluated) continue;
    horizon = std::min(horizon, read.entry_low + kDecisionLag - 1);
    break;
  }
  uint64_t unresolved = log_.first_unresolved_low();
  if (unresolved != UINT64_MAX) horizon = std::min(horizon, unresolved - 1);

  // A credit return is known to underflow only once its event is applied, two cycles before its port cycle
  for (const auto& [visible_from, event] : events_) {
    if (!event.port_return) continue;
    uint64_t earliest = visible_from + 2 - ErrorLog::kSideEarly;
    if (earliest >= 1) horizon = std::min(horizon, earliest - 1);
    break;
  }
  log_.advance(horizon);

  InflightRange range{cycle, 0, 0};
  inflight_range(cycle, &range.low, &range.high);
  old_inflight_history_.push_back(range);
  while (old_inflight_history_.size() > 4) old_inflight_history_.pop_front();
}

const Decision& ReferenceModel::decision(uint64_t serial) {
  auto found = lines_.find(serial);
  static Decision none;
  if (found == lines_.end()) return none;
  if (!found->second.decided) catch_up(last_cycle_);

  // Only a line whose window the ports never closed is decided out of step
  while (!found->second.decided && !undecided_.empty()) {
    auto front = lines_.find(undecided_.front());
    undecided_.pop_front();
    if (front != lines_.end() && !front->second.decided) decide(front->second);
  }
  return found->second.decision;
}

const ModelLine* ReferenceModel::line(uint64_t serial) const {
  auto found = lines_.find(serial);
  return found == lines_.end() ? nullptr : &found->second;
}

// OBSERVATIONS

void ReferenceModel::slice_request(uint64_t serial, int slice, int partition, uint64_t cycle) {
  auto found = lines_.find(serial);
  if (found == lines_.end()) return;
  ModelLine& line = found->second;
  if (line.on_slice) return;
  regulator_.resolve_slice(serial, partition);
  if (line.hint_memory)
    report().error("line %llu (line 0x%llx) first valid on slice %d in cycle %llu, but a hinted read of its line "
                   "redirects it to memory",
                   (unsigned long long)serial, (unsigned long long)line.key.line_addr, slice,
                   (unsigned long long)cycle);
  if (line.final_by != UINT64_MAX)
    report().error("line %llu of an old epoch first valid on slice %d in cycle %llu, after its commit's lock was "
                   "seen clear (COMMIT_DONE set), so its path was final by cycle %llu",
                   (unsigned long long)serial, slice, (unsigned long long)cycle, (unsigned long long)line.final_by);
  line.on_slice = true;
  line.slice = slice;
  line.partition = partition;
  line.count_pending = false;
  line.count_partitions.clear();
  std::pair<int, int> chosen{slice, partition};
  if (line.token == Token::kCertain && line.pairs[0] == chosen) return;

  // Resolve an uncertain credit to the pair the block chose
  if (line.token == Token::kCertain) certain_[line.pairs[0].first][line.pairs[0].second]--;
  if (line.token == Token::kMaybe)
    for (auto [pair_slice, pair_partition] : line.pairs) maybe_[pair_slice][pair_partition]--;
  certain_[slice][partition]++;
  line.pairs.assign(1, chosen);
  line.token = Token::kCertain;
  line.redirect_candidate = false;
}

void ReferenceModel::memory_request(uint64_t serial, uint64_t cycle) {
  auto found = lines_.find(serial);
  if (found == lines_.end()) return;
  ModelLine& line = found->second;
  if (line.on_slice) return;
  regulator_.resolve_memory(serial, line.redirect_allowed);

  // A stash that goes to memory without a NACK was decided so or redirected, so it counts in the entry's
  // partition or in the partition of one of its stash options
  const Decision& decision = line.decision;
  if (decision.stash_action && !decision.options.empty()) {
    if (decision.memory_allowed) add_pending_partition(line, decision.entry_partition, cycle);
    for (const StashOption& option : decision.options) add_pending_partition(line, option.partition, cycle);
    if (line.count_partitions.size() == 1) {
      fallback_certain_[line.count_partitions[0]].push_back(cycle);
    } else {
      for (int partition : line.count_partitions) fallback_maybe_[partition].push_back(line.count_from);
    }
  }
  line.count_pending = false;
  line.count_partitions.clear();
  if (line.token == Token::kCertain) {
    auto [slice, partition] = line.pairs[0];
    certain_[slice][partition]--;
    maybe_[slice][partition]++;
    line.token = Token::kMaybe;
  }
  if (line.token == Token::kMaybe) drop_maybe(line, cycle + 8);
}

void ReferenceModel::nack(uint64_t serial, uint64_t cycle) {
  auto found = lines_.find(serial);
  if (found == lines_.end()) return;
  ModelLine& line = found->second;
  line.nacked = true;
  line.nack_cycle = cycle;
  if (line.decision.stash_action && line.partition >= 0) fallback_certain_[line.partition].push_back(cycle);
  if (line.token != Token::kCertain) return;
  auto [slice, partition] = line.pairs[0];
  add_event(cycle >= 4 ? cycle - 4 : 0, CreditEvent{slice, partition, -1, +1, false});
  add_event(cycle, CreditEvent{slice, partition, 0, -1, false});
  line.pairs.clear();
  line.token = Token::kNone;
}

void ReferenceModel::credit_return(int slice, int partition, uint64_t cycle) {
  add_event(cycle >= 2 ? cycle - 2 : 0, CreditEvent{slice, partition, -1, 0, true});
}

void ReferenceModel::landed(uint64_t serial, uint64_t cycle, bool in_memory, int ack_partition) {
  auto found = lines_.find(serial);
  if (found == lines_.end()) return;
  ModelLine& line = found->second;
  if (!line.decided) decision(serial);
  line.landed = true;
  landed_total_++;
  recent_landings_.push_back(cycle);

  // STASH_COUNT at the ACK
  if (line.decision.stash_action && !in_memory) stash_cycles_[ack_partition].push_back(cycle);

  // Lock bound of a stash at its ACK, and of a memory write never offered
  if (in_memory)
    bound_final(line, line.entry_low + kDecisionLag, cycle);
  else
    bound_final(line, cycle, cycle);
  lines_.erase(found);
}

void ReferenceModel::memory_error(uint64_t serial, uint64_t cycle) {
  auto found = lines_.find(serial);
  if (found == lines_.end()) return;
  add_error(kCauseMemWrite, found->second.key.user.rid, found->second.key.line_addr, cycle, true, found->second.port);
  log_.side_error(cycle);
}

void ReferenceModel::slice_error(int cause, int slice, int tag, uint64_t cycle) {
  add_error(cause, uint16_t(slice | (tag << 8)), 0, cycle, true);
  log_.side_error(cycle);
}

// COUNTERS AND ERRORS

void ReferenceModel::add_pending_partition(ModelLine& line, int partition, uint64_t from) {
  if (!line.count_pending) {
    line.count_pending = true;
    line.count_from = from;
  }
  line.count_from = std::min(line.count_from, from);
  if (std::find(line.count_partitions.begin(), line.count_partitions.end(), partition) ==
      line.count_partitions.end())
    line.count_partitions.push_back(partition);
}

void ReferenceModel::add_error(int cause, uint16_t source, uint64_t line_addr, uint64_t cycle, bool certain,
                               int port, bool read) {
  errors_.push_back(ExpectedError{cause, source, line_addr & kLineAddrMask, cycle, certain});
  errors_.back().port = port;
  errors_.back().read = read;
}

bool ReferenceModel::match_logged_error(int cause, uint16_t source, uint64_t line_addr, uint32_t tag, int port,
                                        int scope, bool scoped, bool read) {
  for (ExpectedError& error : errors_) {
    if (error.logged || error.excluded || error.cause != cause || error.source != source ||
        error.line_addr != line_addr || error.tag != tag || error.port != port || error.scope != scope ||
        error.scoped != scoped || error.read != read)
      continue;
    error.logged = true;
    return true;
  }
  return false;
}

void ReferenceModel::error_count_range(int* low, int* high) const {
  *low = 0;
  *high = 0;
  for (const ExpectedError& error : errors_) {
    if (error.excluded || (error.group >= 0 && !error.pending)) continue;
    (*high)++;
    if (error.certain) (*low)++;
  }
  for (int group = 0; group < ecc_.groups(); group++) {
    int group_low = 0, group_high = 0;
    ecc_.group_range(group, &group_low, &group_high);
    *low += group_low;
    *high += group_high;
  }
  for (int group = 0; group < scope_.groups(); group++) {
    int group_low = 0, group_high = 0;
    scope_.group_range(group, &group_low, &group_high);
    *low += group_low;
    *high += group_high;
  }
}

// A log entry already popped for a line that turned out filtered may belong to another line with the same
// fields. It moves to such a line, and false means none is left.
bool ReferenceModel::pass_log_entry(ExpectedError& error) {
  error.logged = false;
  for (ExpectedError& other : errors_) {
    if (&other == &error || other.logged || other.excluded || other.cause != error.cause ||
        other.source != error.source || other.line_addr != error.line_addr || other.tag != error.tag ||
        other.port != error.port || other.scope != error.scope || other.scoped != error.scoped ||
        other.read != error.read)
      continue;
    other.logged = true;
    return true;
  }
  return false;
}

// The scope filter of a line is known once its entry window is final and every clear it may see is seen
void ReferenceModel::resolve_scope(const ScopeTracker::Resolved& resolved) {
  ExpectedError& error = errors_[resolved.error];
  error.pending = false;
  if (error.log_slot != SIZE_MAX) log_.resolve_line(error.log_slot, resolved.logged);
  if (resolved.logged == Tri::kYes) {
    error.certain = true;
    return;
  }
  if (resolved.logged == Tri::kMaybe) {
    error.group = resolved.group;
    return;
  }
  error.excluded = true;
  if (!error.logged || pass_log_entry(error)) return;
  report().error("error cause %d logged for RID 0x%04x line 0x%llx scope %d, but its SCOPE_ERROR bit stood at 1 for "
                 "its offer at every entry cycle the ports allow",
                 error.cause, error.source, (unsigned long long)error.line_addr, error.scope);
}

// The log filter of an uncorrectable lookup is known once every APB access that it may see has been seen
void ReferenceModel::resolve_ecc(const EccTracker::Resolved& resolved) {
  ExpectedError& error = errors_[resolved.error];
  error.pending = false;
  if (error.log_slot != SIZE_MAX) log_.resolve_line(error.log_slot, resolved.logged);
  if (resolved.logged == Tri::kYes) {
    error.certain = true;
    return;
  }
  if (resolved.logged == Tri::kMaybe) {
    error.group = resolved.group;
    return;
  }
  error.excluded = true;
  ecc_observed_.filtered++;
  if (!error.logged || pass_log_entry(error)) return;
  report().error("TAG_ECC_UNCORRECTABLE logged for RID 0x%04x line 0x%llx bank %u index %u, but ECC_STATUS held "
                 "UNCORRECTABLE with that bank and index in every order the specification allows",
                 error.source, (unsigned long long)error.line_addr, (error.tag >> 16) & 1, error.tag & 0x3FF);
}

void ReferenceModel::counter_range(bool stash, int partition, uint64_t cycle, uint64_t* low, uint64_t* high) const {
  auto count_until = [](const std::vector<uint64_t>& cycles, uint64_t last) {
    return uint64_t(std::count_if(cycles.begin(), cycles.end(), [last](uint64_t c) { return c <= last; }));
  };
  uint64_t settled = cycle >= uint64_t(kCounterLag) ? cycle - kCounterLag : 0;
  if (stash) {
    *low = count_until(stash_cycles_[partition], settled);
    *high = count_until(stash_cycles_[partition], cycle);
  } else {
    *low = count_until(fallback_certain_[partition], settled);
    *high = count_until(fallback_certain_[partition], cycle) + count_until(fallback_maybe_[partition], cycle);
    for (const auto& [serial, line] : lines_) {
      if (!line.count_pending || line.count_from > cycle) continue;
      if (std::find(line.count_partitions.begin(), line.count_partitions.end(), partition) !=
          line.count_partitions.end())
        (*high)++;
    }
    *high += uint64_t(undecided_events(partition, cycle, false));
  }
}

// Stash lines that the model has not decided yet, because their entry window is open, but that the block may
// have decided by this cycle: fallbacks of their entry or donor partition, or throttles of the entry partition
int ReferenceModel::undecided_events(int partition, uint64_t cycle, bool throttle) const {
  int count = 0;
  for (uint64_t serial : undecided_) {
    auto found = lines_.find(serial);
    if (found == lines_.end() || found->second.decided) continue;
    const ModelLine& line = found->second;
    if (line.entry_low + kDecisionLag > cycle) break;
    if (!line.table.stash) continue;
    const Bank& bank = banks_[line.epoch];
    int entry = line.table.entry.partition;
    if (throttle)
      count += entry == partition && bank.regulated(entry);
    else
      count += entry == partition || (bank.donor_mode() && bank.donor() == partition);
  }
  return count;
}

// APB

void ReferenceModel::apb_timing(uint64_t setup_cycle, uint64_t cycle, bool write, uint16_t addr, bool pslverr) {
  // A transfer set up in reset is registered in the first cycle out of reset
  uint64_t setup = std::max(setup_cycle, reset_release_cycle_ + kResetReleaseEdges);
  bool tag = addr >= reg::tag_entry(0) && addr <= reg::tag_entry(kTags - 1);
  int waits = cycle > setup ? int(cycle - setup - 1) : -1;
  if (!tag) {
    if (waits != 0)
      report().error("APB %s 0x%04x set up in cycle %llu completed in cycle %llu, expected no wait state",
                     write ? "write" : "read", addr, (unsigned long long)setup_cycle, (unsigned long long)cycle);
    return;
  }

  // A write completes in its RAM cycle and a read in the cycle after it, unless the lock refuses the access
  Tri locked = locked_at(setup_cycle);
  bool refused = locked != Tri::kNo && pslverr && waits == 0;
  uint64_t ram_cycle = write ? cycle : cycle - 1;
  bool served = locked != Tri::kYes && tag_ram_cycle_allowed(setup, ram_cycle);
  if (served && !refused) init_seen_done_ = std::min(init_seen_done_, ram_cycle + 1);
  if (!refused && !served)
    report().error("APB %s TAG_ENTRY[%d] set up in cycle %llu completed in cycle %llu after %d wait states, expected "
                   "%s (INIT_DONE %s in the first access cycle, lock %s)",
                   write ? "write" : "read", (addr - reg::tag_entry(0)) / 4, (unsigned long long)setup_cycle,
                   (unsigned long long)cycle, waits, write ? "none after INIT_DONE" : "one after INIT_DONE",
                   tri_name(init_done_at(setup + 1)), tri_name(locked));
}

// The RAM access of a tag-table transfer comes in the first cycle after its setup phase in which the sweep is
// done. STATUS reads place the end of the sweep only to within a cycle, so that cycle may be one late.
bool ReferenceModel::tag_ram_cycle_allowed(uint64_t setup_cycle, uint64_t ram_cycle) const {
  if (ram_cycle <= setup_cycle) return false;
  if (init_done_at(setup_cycle + 1) == Tri::kYes) return ram_cycle == setup_cycle + 1;
  bool done = init_done_at(ram_cycle + 1) != Tri::kNo;
  bool done_before = ram_cycle > setup_cycle + 1 && init_done_at(ram_cycle - 1) == Tri::kYes;
  return done && !done_before;
}

void ReferenceModel::apb_access(uint64_t setup_cycle, uint64_t cycle, bool write, uint16_t addr, uint32_t wdata,
                                uint32_t prdata, bool pslverr) {
  const char* kind = write ? "write" : "read";
  Tri expect_error = Tri::kNo;
  bool check_read = !write;
  uint32_t expected = 0;
  uint32_t known_bits = 0xFFFFFFFF;  // bits of the read that are predicted

  auto report_error_mismatch = [&]() {
    report().error("APB %s 0x%04x: PSLVERR %d, expected %s", kind, addr, pslverr, tri_name(expect_error));
  };

  Bank& shadow = banks_[active_bank_ ^ 1];
  uint32_t writable = 0;
  uint32_t* shadow_word = shadow.word(addr, &writable);

  if (shadow_word && addr >= reg::tag_entry(0) && addr <= reg::tag_entry(kTags - 1)) {
    apb_tag_access(setup_cycle, cycle, write, (addr - reg::tag_entry(0)) / 4, wdata, prdata, pslverr);
    return;
  } else if (shadow_word) {
    // Shadow register or table, with the lock sampled in the setup phase
    expect_error = locked_at(setup_cycle);
    if (!tri_allows(expect_error, pslverr)) report_error_mismatch();
    if (!pslverr) seen_clear(setup_cycle);
    if (pslverr) {
      expected = 0;
    } else if (write) {
      *shadow_word = wdata & writable;
    } else {
      expected = *shadow_word;
    }
  } else if (addr == reg::kId || addr == reg::kVersion) {
    expected = addr == reg::kId ? reg::kIdValue : reg::kVersionValue;
  } else if (addr == reg::kStatus) {
    Tri init = either_cycle(init_done_at(cycle - 1), init_done_at(cycle));
    Tri locked = either_cycle(locked_at(cycle - 1), locked_at(cycle));
    if (!write) {
      bool init_seen = prdata & reg::kStatusInitDone;
      if (!tri_allows(init, init_seen)) report().error("STATUS.INIT_DONE %d, expected %s", init_seen, tri_name(init));
      if (init_seen) {
        init_seen_done_ = std::min(init_seen_done_, cycle);
      } else {
        init_seen_any_ = true;
        init_seen_not_done_ = cycle;
      }
      if (!tri_allows(locked, prdata & reg::kStatusShadowLocked))
        report().error("STATUS.SHADOW_LOCKED %d, expected %s (commit in cycle %llu, %d old lines not yet bounded, "
                       "last final from cycle %llu to %llu)",
                       bool(prdata & reg::kStatusShadowLocked), tri_name(locked),
                       (unsigned long long)lock_.commit_cycle, lock_.pending,
                       (unsigned long long)lock_.final_low, (unsigned long long)lock_.final_high);
      if (!(prdata & reg::kStatusShadowLocked)) seen_clear(cycle);
      expected = active_bank_ ? reg::kStatusActiveBank : 0;
      known_bits = ~(reg::kStatusInitDone | reg::kStatusShadowLocked | reg::kStatusHintDrain);

      // HINT_DRAIN as it stood at the start of the access cycle
      Tri drain = hints_.hint_drain(cycle);
      if (!tri_allows(drain, prdata & reg::kStatusHintDrain))
        report().error("STATUS.HINT_DRAIN %d, expected %s", bool(prdata & reg::kStatusHintDrain), tri_name(drain));
    }
  } else if (addr == reg::kCommit) {
    if (write) {
      Tri init = either_cycle(init_done_at(setup_cycle), init_done_at(cycle));
      Tri locked = locked_at(setup_cycle);
      if (init == Tri::kNo || locked == Tri::kYes)
        expect_error = Tri::kYes;
      else if (init == Tri::kMaybe || locked == Tri::kMaybe)
        expect_error = Tri::kMaybe;
      if (!tri_allows(expect_error, pslverr)) report_error_mismatch();
      if (!pslverr) seen_clear(setup_cycle);
      if (!pslverr && (wdata & 1)) commit(cycle);
    }
  } else if (addr == reg::kIrqStatus) {
    if (write) {
      // COMMIT_DONE set in the cycle of the W1C stays set
      if (wdata & reg::kIrqCommitDone) {
        if (lock_.engaged) {
          commit_done_ = Tri::kNo;
          if (locked_at(cycle) == Tri::kNo)
            lock_.done_kept = Tri::kNo;
          else if (locked_at(cycle + 1) != Tri::kYes && lock_.done_kept == Tri::kYes)
            lock_.done_kept = Tri::kMaybe;
        } else if (commit_done_ != Tri::kNo) {
          commit_done_ = cycle >= commit_done_from_ ? Tri::kNo : Tri::kMaybe;
        }
      }
    } else {
      Tri done = either_cycle(commit_done_at(cycle - 1), commit_done_at(cycle));
      if (!tri_allows(done, prdata & reg::kIrqCommitDone))
        report().error("IRQ_STATUS.COMMIT_DONE %d, expected %s", bool(prdata & reg::kIrqCommitDone), tri_name(done));
      if ((prdata & reg::kIrqCommitDone) && lock_.engaged && commit_done_ == Tri::kNo) seen_clear(cycle);
      known_bits = ~(reg::kIrqErrlogNotEmpty | reg::kIrqCommitDone);

      // The ECC causes are the ECC_STATUS flags
      for (int kind = 0; kind < 2; kind++) {
        uint32_t bit = reg::kIrqEccCorrected << kind;
        Tri flag = ecc_.flag(EccTracker::Kind(kind), cycle);
        if (flag == Tri::kMaybe) known_bits &= ~bit;
        if (flag == Tri::kYes) expected |= bit;
      }
    }
  } else if (addr == reg::kIrqEnable) {
    if (write) {
      irq_enable_ = wdata & reg::kIrqEnableMask;
      irq_enable_cycle_ = cycle;
    }
    expected = irq_enable_;
  } else if (addr == reg::kOldInflight) {
    if (!write) {
      int low = 255, high = 0;
      for (const InflightRange& range : old_inflight_history_) {
        low = std::min(low, range.low);
        high = std::max(high, range.high);
      }
      if (old_inflight_history_.empty()) low = high = 0;
      int value = int(prdata & 0xFF);
      if (value < low || value > high) report().error("OLD_INFLIGHT %d, expected %d to %d", value, low, high);
      known_bits = 0xFFFFFF00;
    }
  } else if (addr == reg::kRegulatorEmpty) {
    // Not checked while an open entry window holds the regulator behind the read
    if (!write && regulator_cycle_ >= cycle && !regulator_.empty_allows(cycle, prdata))
      report().error("REGULATOR_EMPTY 0x%08x, expected %s", prdata, regulator_.describe_empty(cycle).c_str());
    known_bits = 0;
  } else if (addr >= reg::throttle_count(0) && addr <= reg::throttle_count(kPartitions - 1) && !(addr & 3)) {
    int partition = (addr - reg::throttle_count(0)) / 4;
    if (write) {
      regulator_.throttle_clear(partition, cycle);
    } else {
      uint64_t low, high;
      regulator_.throttle_range(partition, cycle, &low, &high);
      high += uint64_t(undecided_events(partition, cycle, true));
      if (prdata < low || prdata > high)
        report().error("THROTTLE_COUNT[%d] %u, expected %llu to %llu", partition, prdata, (unsigned long long)low,
                       (unsigned long long)high);
      known_bits = 0;
    }
  } else if (addr == reg::kErrlogStatus) {
    if (write) {
      log_.clear_lost(cycle);
    } else {
      if ((prdata & 0x1F) > kErrlogDepth) report().error("ERRLOG_STATUS.LEVEL %u above 16", prdata & 0x1F);
      log_.status_read(cycle, prdata);
      known_bits = 0x0000FFE0;
    }
  } else if (addr == reg::kErrlogInfo) {
    known_bits = 0x70000000;
  } else if (addr == reg::kHintDropped ||
             (addr >= reg::read_hint_count(0) && addr <= reg::read_hint_count(kPartitions - 1) && !(addr & 3))) {
    bool dropped = addr == reg::kHintDropped;
    int partition = dropped ? 0 : (addr - reg::read_hint_count(0)) / 4;
    if (write) {
      if (dropped)
        hints_.dropped_clear(cycle);
      else
        hints_.count_clear(partition, cycle);
    } else {
      uint64_t low, high;
      if (dropped)
        hints_.dropped_range(cycle, &low, &high);
      else
        hints_.count_range(partition, cycle, &low, &high);
      if (prdata < low || prdata > high)
        report().error("%s %u, expected %llu to %llu", dropped ? "HINT_DROPPED" : "READ_HINT_COUNT", prdata,
                       (unsigned long long)low, (unsigned long long)high);
      known_bits = 0;
    }
  } else if (addr == reg::kErrlogAddrLo) {
    known_bits = 0;
  } else if (addr == reg::kErrlogAddrHi) {
    known_bits = 0xFFFFFC00;
  } else if (addr == reg::kErrlogPop) {
    if (write) log_.pop(cycle);
  } else if (addr == reg::kErrlogTag) {
    // the head entry's bank and index are checked where the entry is popped
    known_bits = 0xFFFEFC00;
  } else if (addr == reg::kScopeError) {
    if (write) {
      scope_.bits_clear(cycle, wdata);
    } else {
      if (!scope_.bits_allow(cycle, prdata))
        report().error("SCOPE_ERROR 0x%08x, expected %s", prdata, scope_.describe_bits(cycle).c_str());
      known_bits = 0;
    }
  } else if (addr >= reg::scope_error_count(0) && addr <= reg::scope_error_count(kScopes - 1) && !(addr & 3)) {
    int scope = (addr - reg::scope_error_count(0)) / 4;
    if (write) {
      scope_.count_clear(scope, cycle);
    } else {
      uint64_t low, high;
      scope_.count_range(scope, cycle, &low, &high);
      if (prdata < low || prdata > high)
        report().error("SCOPE_ERROR_COUNT[%d] %u, expected %llu to %llu", scope, prdata, (unsigned long long)low,
                       (unsigned long long)high);
      known_bits = 0;
    }
  } else if (addr >= reg::active_scope_rid(0) && addr <= reg::active_scope_ctrl(kScopes - 1) && !(addr & 3)) {
    expected = *banks_[active_bank_].word(uint16_t(addr - (reg::active_scope_rid(0) - reg::scope_rid(0))));
  } else if (addr == reg::kEccStatus) {
    if (write) {
      for (int kind = 0; kind < 2; kind++)
        if (((wdata >> kind) & 1) && ecc_.flag(EccTracker::Kind(kind), cycle) == Tri::kYes)
          ecc_observed_.flag_clears[kind]++;
      ecc_.status_clear(cycle, wdata & (reg::kEccStatusCorrected | reg::kEccStatusUncorrectable));
    } else {
      if (!ecc_.status_allows(cycle, prdata))
        report().error("ECC_STATUS 0x%08x, expected %s", prdata, ecc_.describe_status(cycle).c_str());
      known_bits = 0;
    }
  } else if (addr == reg::kEccCorrected || addr == reg::kEccUncorrectable) {
    EccTracker::Kind kind = addr == reg::kEccCorrected ? EccTracker::kCorrected : EccTracker::kUncorrectable;
    uint64_t low = 0, high = 0;
    ecc_.counter_range(kind, cycle, &low, &high);
    if (write) {
      if (low > 0) ecc_observed_.counter_clears[kind]++;
      ecc_.counter_clear(cycle, kind);
    } else {
      if (prdata < low || prdata > high)
        report().error("%s %u, expected %llu to %llu",
                       kind == EccTracker::kCorrected ? "ECC_CORRECTED" : "ECC_UNCORRECTABLE", prdata,
                       (unsigned long long)low, (unsigned long long)high);
      known_bits = 0;
    }
  } else if (addr == reg::kEccInjectLo || addr == reg::kEccInjectHi) {
    bool high_word = addr == reg::kEccInjectHi;
    if (write) {
      if (high_word)
        inject_mask_ = (inject_mask_ & 0xFFFFFFFFull) | (uint64_t(wdata & reg::kEccInjectHiMask) << 32);
      else
        inject_mask_ = (inject_mask_ & ~0xFFFFFFFFull) | wdata;
    }
    expected = high_word ? uint32_t(inject_mask_ >> 32) : uint32_t(inject_mask_);
  } else if (addr == reg::kActiveMode || addr == reg::kActiveClusterMapLo || addr == reg::kActiveClusterMapHi ||
             addr == reg::kActiveRefillPeriod || (addr >= 0x0200 && addr < 0x0300 && !(addr & 3)) ||
             (addr >= reg::active_regulator(0) && addr <= reg::active_regulator(kPartitions - 1) && !(addr & 3))) {
    uint16_t shadow_addr = addr < 0x0200 ? uint16_t(addr - 0x0010)
                           : addr < 0x0300 ? uint16_t(addr - 0x0100)
                                           : uint16_t(addr - 0x0080);
    expected = *banks_[active_bank_].word(shadow_addr);
  } else if (addr >= 0x0400 && addr < 0x0500 && !(addr & 3)) {
    if (!write) {
      bool stash = addr < 0x0480;
      int partition = ((addr - 0x0400) / 4) % kPartitions;
      uint64_t low, high;
      counter_range(stash, partition, cycle, &low, &high);
      if (prdata < low || prdata > high)
        report().error("%s_COUNT[%d] %u, expected %llu to %llu", stash ? "STASH" : "FALLBACK", partition, prdata,
                       (unsigned long long)low, (unsigned long long)high);
      known_bits = 0;
    }
  } else {
    expect_error = Tri::kYes;
    if (!pslverr) report_error_mismatch();
  }

  if (!shadow_word && expect_error == Tri::kNo && pslverr) report_error_mismatch();
  if (check_read && (prdata & known_bits) != (expected & known_bits))
    report().error("APB read 0x%04x: 0x%08x, expected 0x%08x (bits 0x%08x)", addr, prdata, expected & known_bits,
                   known_bits);
  report().debug("apb %s 0x%04x data 0x%08x err %d", kind, addr, write ? wdata : prdata, pslverr);
}

// A shadow tag word: a write stores the codeword with the pending flip mask, and a read decodes the word
void ReferenceModel::apb_tag_access(uint64_t setup_cycle, uint64_t cycle, bool write, int index, uint32_t wdata,
                                    uint32_t prdata, bool pslverr) {
  int shadow_bank = active_bank_ ^ 1;
  Bank& shadow = banks_[shadow_bank];
  Tri locked = locked_at(setup_cycle);
  EccDecoded word = shadow.decode_tag(index);
  bool uncorrectable = !write && word.result == EccResult::kUncorrectable;
  Tri expect_error = uncorrectable ? Tri::kYes : locked;
  if (!tri_allows(expect_error, pslverr))
    report().error("APB %s TAG_ENTRY[%d]: PSLVERR %d, expected %s", write ? "write" : "read", index, pslverr,
                   tri_name(expect_error));
  if (!pslverr) seen_clear(setup_cycle);

  if (write) {
    if (pslverr) {
      if (inject_mask_) ecc_observed_.injections_left_pending++;
    } else {
      shadow.store(index, ecc_codeword(wdata) ^ inject_mask_);
      if (inject_mask_) ecc_observed_.injections_applied++;
      inject_mask_ = 0;
    }
    return;
  }

  // Found errors set ECC_STATUS and are neither counted nor logged
  if (uncorrectable && locked != Tri::kYes) {
    ecc_.apb_read(cycle, EccTracker::kUncorrectable, shadow_bank, index, locked == Tri::kNo);
    ecc_observed_.apb_reads[EccTracker::kUncorrectable]++;
  }
  if (!pslverr && word.result == EccResult::kCorrected) {
    ecc_.apb_read(cycle, EccTracker::kCorrected, shadow_bank, index, true);
    ecc_observed_.apb_reads[EccTracker::kCorrected]++;
  }
  uint32_t expected = pslverr ? 0 : word.entry;
  if (prdata != expected)
    report().error("APB read TAG_ENTRY[%d]: 0x%08x, expected 0x%08x (stored word 0x%010llx)", index, prdata, expected,
                   (unsigned long long)shadow.codeword(index));
  report().debug("apb %s tag %d data 0x%08x err %d", write ? "write" : "read", index, write ? wdata : prdata,
                 pslverr);
}

}  // namespace bss
