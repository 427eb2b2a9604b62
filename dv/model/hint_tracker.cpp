#include "hint_tracker.h"

#include <algorithm>
#include <cstdio>

#include "reference_model.h"
#include "report.h"

namespace bss {

namespace {

constexpr uint64_t kReadSerialBase = uint64_t(1) << 62;  // read ids beside line serials in the trackers
constexpr uint64_t kNever = UINT64_MAX;
constexpr int kDecisionLag = 4;  // C0 to C4
constexpr int kGateLag = 6;      // a decision is written into the gate at the end of C5
constexpr size_t kKeptReads = 4096;

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

Tri combine(bool yes, bool no) { return yes && no ? Tri::kMaybe : yes ? Tri::kYes : Tri::kNo; }

}  // namespace

LineRange read_line_range(uint64_t addr, int len, int size, int burst) {
  addr &= kAddrMask;
  size = std::min(size, 6);
  if (burst == kBurstReserved) burst = kBurstIncr;
  int beats = len + 1;
  if (burst == kBurstWrap && beats != 2 && beats != 4 && beats != 8 && beats != 16) burst = kBurstIncr;

  LineRange range;
  range.page = addr >> 12;
  uint64_t bytes = uint64_t(1) << size;
  uint64_t first = addr;
  uint64_t last = addr;
  if (burst == kBurstWrap) {
    uint64_t container = bytes * uint64_t(beats);
    first = addr & ~(container - 1);
    last = first + container - 1;
  } else if (burst == kBurstIncr) {
    last = (addr & ~(bytes - 1)) + uint64_t(len) * bytes;
  }
  range.first = int((first >> 6) & 63);
  range.last = (last >> 12) != range.page ? 63 : int((last >> 6) & 63);
  return range;
}

std::string HintWord::describe(uint32_t word) {
  if (!valid(word)) return word ? "invalid word with HINT = 0" : "no hint";
  char text[96];
  std::snprintf(text, sizeof(text), "hint %s slice %d partition %d ways 0x%04x", home(word) ? "HOME" : "SLICE",
                slice(word), partition(word), way_mask(word));
  return text;
}

// An event in the eight cycles before a clear, or in its cycle, may count before or after it
void WindowCounter::range(uint64_t cycle, uint64_t* low, uint64_t* high) const {
  *low = *high = 0;
  for (const Event& event : events_) {
    if (event.low > cycle) continue;
    bool before = cleared_ && event.high + kShowLag < clear_;
    bool after = !cleared_ || event.low > clear_;
    if (!before) (*high)++;
    if (event.certain && after && event.high + kShowLag <= cycle) (*low)++;
  }
  *low = std::min<uint64_t>(*low, reg::kHintCountMax);
  *high = std::min<uint64_t>(*high, reg::kHintCountMax);
}

void ReadHintTracker::reset() {
  reads_.clear();
  open_ = 0;
  commits_.clear();
  any_eligible_[0] = any_eligible_[1] = false;
  for (WindowCounter& counter : read_hint_count_) counter.reset();
  dropped_.reset();
}

int ReadHintTracker::active_at(uint64_t cycle) const {
  int later = 0;
  for (const Commit& commit : commits_) later += commit.cycle >= cycle;
  return model_.active_bank_ ^ (later & 1);
}

// OBSERVATIONS

void ReadHintTracker::on_ar(int port, const LineKey& key, const LineRange& range, uint64_t cycle) {
  ModelRead read;
  read.id = kReadSerialBase + next_id_++;
  read.port = port;
  read.ar_cycle = cycle;
  read.key = key;
  read.range = range;
  read.eligible = model_.banks_[model_.active_bank_].read_hint();
  if (read.eligible) {
    // Offered from the cycle after the handshake, once the port's earlier AR has entered, and in C0 within
    // three cycles of the first offer
    uint64_t offer_low = any_eligible_[port] ? std::max(cycle + 1, entry_low_[port] + 1) : cycle + 1;
    uint64_t offer_high = any_eligible_[port] ? std::max(cycle + 1, entry_high_[port] + 1) : cycle + 1;
    read.entry_low = offer_low;
    read.entry_high = offer_high + 3;
    entry_low_[port] = read.entry_low;
    entry_high_[port] = read.entry_high;
    any_eligible_[port] = true;
    eligible_++;
  }
  report().debug("model: read %llu port %d ARID %d page 0x%llx lines %d to %d, %s, C0 in %llu to %llu",
                 ull(read.id), port, key.awid, ull(range.page), range.first, range.last,
                 read.eligible ? "eligible" : "not eligible", ull(read.entry_low), ull(read.entry_high));
  reads_.push_back(read);
  if (read.eligible) model_.read_may_enter(read.entry_low);
  prune(cycle);
}

void ReadHintTracker::prune(uint64_t cycle) {
  while (reads_.size() > kKeptReads && reads_.front().done && reads_.front().last_beat + 256 < cycle &&
         open_ > 0) {
    reads_.pop_front();
    open_--;
  }
}

const ModelRead* ReadHintTracker::last_issued(int port) const {
  for (auto it = reads_.rbegin(); it != reads_.rend(); ++it)
    if (it->port == port && it->issued) return &*it;
  return nullptr;
}

void ReadHintTracker::on_commit(uint64_t cycle, int old_bank, const bool shrunk[kPartitions]) {
  Commit commit{cycle, old_bank, 0};
  for (int p = 0; p < kPartitions; p++) commit.shrunk |= uint32_t(shrunk[p]) << p;
  commits_.push_back(commit);
  if (commits_.size() > 64) commits_.erase(commits_.begin());
  for (const ModelRead& read : reads_)
    if (read.issued && !read.done && HintWord::valid(read.hint) && shrunk[HintWord::partition(read.hint)]) marked_++;
}

// Hint slots held in a gate cycle: those of hinted reads that left before it and whose last beat is not earlier
void ReadHintTracker::slot_range(uint64_t gate, const ModelRead& except, int* low, int* high) const {
  *low = *high = 0;
  for (const ModelRead& other : reads_) {
    if (&other == &except || !other.issued || !HintWord::valid(other.hint)) continue;
    if (other.done && other.last_beat < gate) continue;
    if (other.gate_low < gate) (*high)++;
    if (other.gate_high < gate) (*low)++;
  }
}

ReadOutcome ReadHintTracker::outcome_in(const ModelRead& read, int epoch) const {
  ReadOutcome outcome;
  outcome.epoch = epoch;
  const Bank& bank = model_.banks_[epoch];
  outcome.table = bank.classify(read.key, true);
  const Classification& table = outcome.table;
  if (!bank.read_hint()) {
    outcome.reason = NoHint::kDisabled;
  } else if (table.error == kCauseStRange || table.error == kCauseNoTph || table.error == kCauseScopeRange) {
    outcome.reason = NoHint::kSideband;
  } else if (table.found && table.ecc == EccResult::kUncorrectable) {
    outcome.reason = NoHint::kUncorrectable;
  } else if (!table.found) {
    outcome.reason = NoHint::kNoEntry;
  } else if (table.error == kCauseReservedAction) {
    outcome.reason = NoHint::kReserved;
  } else if (!table.stash) {
    outcome.reason = NoHint::kMemory;
  } else {
    const TagEntry& entry = table.entry;
    outcome.candidate = entry.partition;
    if (table.effective_mask == 0) {
      outcome.reason = NoHint::kZeroMask;
    } else {
      bool home = entry.action == kActionStashHome && !entry.forced_valid;
      outcome.hint = HintWord::make(home, table.slice, entry.partition, table.effective_mask);
    }

    // Rule 6c. An AR holds its own epoch's lock from C0 to its decision, so an old-epoch AR decided after the
    // commit always finds the old bank locked.
    uint64_t decide_low = read.entry_low + kDecisionLag;
    uint64_t decide_high = read.entry_high + kDecisionLag;
    const Commit* before = nullptr;
    for (const Commit& commit : commits_) {
      if (commit.cycle >= decide_high) continue;
      bool applies = commit.old_bank == epoch && ((commit.shrunk >> entry.partition) & 1);
      if (commit.cycle < decide_low) {
        before = &commit;
      } else if (applies) {
        outcome.shrink = true;
      }
    }
    if (before && before->old_bank == epoch && ((before->shrunk >> entry.partition) & 1)) {
      outcome.hint = 0;
      outcome.reason = NoHint::kShrink;
    }
  }
  return outcome;
}

// The epochs an AR may take: the active bank in each cycle of its entry window, and the old epoch of a line
// that may still be held after a commit
// A write candidate may want C0 in the cycle: a line accepted then, or one that may still be held
bool ReadHintTracker::write_may_want(uint64_t cycle) const {
  for (const auto& [serial, line] : model_.lines_) {
    if (line.accept_cycle == cycle) return true;
    if (line.accept_cycle < cycle && (line.entry_high == kEntryUnknown || line.entry_high >= cycle)) return true;
  }
  return false;
}

// The entry window from the port's previous eligible AR, which is decided first. With no write candidate and
// no AR of the other gate in its first offer cycle, the AR enters then.
void ReadHintTracker::refine_entry(ModelRead& read) {
  const ModelRead* previous = nullptr;
  for (const ModelRead& other : reads_) {
    if (&other == &read) break;
    if (other.port == read.port && other.eligible) previous = &other;
  }
  uint64_t offer_low = previous ? std::max(read.ar_cycle + 1, previous->entry_low + 1) : read.ar_cycle + 1;
  uint64_t offer_high = previous ? std::max(read.ar_cycle + 1, previous->entry_high + 1) : read.ar_cycle + 1;
  read.entry_low = std::max(read.entry_low, offer_low);
  read.entry_high = std::min(read.entry_high, offer_high + 3);
  if (offer_low != offer_high) return;
  bool other_gate = false;
  for (const ModelRead& other : reads_) {
    if (other.port != read.port && other.eligible && other.entry_low <= offer_low && offer_low <= other.entry_high &&
        other.ar_cycle < offer_low)
      other_gate = true;
  }
  if (!other_gate && !write_may_want(offer_low)) read.entry_high = offer_low;
}

// A line of the commit's old epoch may still wait in a holding register when the AR enters C0, which a full
// tracker can make last far beyond the commit
bool ReadHintTracker::old_line_held(const Commit& commit, const ModelRead& read) const {
  uint64_t first = std::max(read.entry_low, commit.cycle + 1);
  for (const auto& [serial, line] : model_.lines_) {
    if (line.accept_cycle > commit.cycle || line.epoch != commit.old_bank) continue;
    if (line.entry_high == kEntryUnknown || line.entry_high >= first) return true;
  }
  return false;
}

void ReadHintTracker::evaluate(ModelRead& read, uint64_t latest) {
  if (read.evaluated) return;
  read.evaluated = true;
  refine_entry(read);
  if (latest < read.entry_high && latest >= read.entry_low) read.entry_high = latest;
  if (read.entry_high > read.entry_low) open_entries_++;

  std::vector<int> epochs;
  for (uint64_t cycle = read.entry_low; cycle <= read.entry_high; cycle++) epochs.push_back(active_at(cycle));
  for (const Commit& commit : commits_)
    if (commit.cycle < read.entry_high && (commit.cycle + 3 >= read.entry_low || old_line_held(commit, read)))
      epochs.push_back(commit.old_bank);
  std::sort(epochs.begin(), epochs.end());
  epochs.erase(std::unique(epochs.begin(), epochs.end()), epochs.end());
  for (int epoch : epochs) read.outcomes.push_back(outcome_in(read, epoch));

  uint64_t decide_low = read.entry_low + kDecisionLag;
  uint64_t decide_high = read.entry_high + kDecisionLag;
  bool single = read.outcomes.size() == 1;

  // Regulator of the candidate's partition, exact for one epoch
  for (ReadOutcome& outcome : read.outcomes) {
    if (outcome.candidate < 0 || outcome.reason == NoHint::kDisabled) continue;
    const Bank& bank = model_.banks_[outcome.epoch];
    if (!bank.regulated(outcome.candidate)) continue;
    if (!single) {
      outcome.throttled = Tri::kMaybe;
      continue;
    }
    bool charge = outcome.hint != 0;
    outcome.throttled = model_.regulator_.decide_read(read.id, decide_high, outcome.candidate, read.range.lines(),
                                                      charge, bank, decide_high > decide_low, decide_high);
    read.charge_open = true;
    if (outcome.throttled == Tri::kYes) outcome.reason = NoHint::kThrottled;
  }

  // Events of the line that the AR is classified as, logged with READ = 1
  for (const ReadOutcome& outcome : read.outcomes) {
    if (outcome.reason == NoHint::kDisabled) continue;
    const Classification& table = outcome.table;
    uint16_t rid = read.key.user.rid;
    uint64_t line_addr = read.key.line_addr;
    if (scope_filtered(table.error, table.scope)) {
      model_.add_error(table.error, rid, line_addr, decide_low, false, read.port, true);
      model_.errors_.back().scope = table.scope;
      model_.errors_.back().scoped = true;
      model_.errors_.back().pending = single;
      model_.log_.side_window(decide_low, decide_high, true);
      if (single) {
        model_.scope_.line(read.id, table.scope, read.entry_low, read.entry_high, model_.errors_.size() - 1,
                           table.error);
        model_.scope_.settle(read.id, read.entry_low, read.entry_high);
      }
    } else if (table.error != kCauseNone) {
      model_.add_error(table.error, rid, line_addr, decide_low, single, read.port, true);
      model_.log_.side_window(decide_low, decide_high, !single);
    }
    if (table.found && table.ecc != EccResult::kClean && table.error == kCauseNone) {
      bool uncorrectable = table.ecc == EccResult::kUncorrectable;
      size_t error = SIZE_MAX;
      if (uncorrectable) {
        model_.add_error(kCauseTagEccUncorrectable, rid, line_addr, decide_low, false, read.port, true);
        model_.errors_.back().tag = reg::errlog_tag_word(outcome.epoch, table.tag_index);
        model_.errors_.back().pending = single;
        error = model_.errors_.size() - 1;
        model_.log_.side_window(decide_low, decide_high, true);
      }
      if (single) {
        EccTracker::Kind kind = uncorrectable ? EccTracker::kUncorrectable : EccTracker::kCorrected;
        model_.ecc_.lookup(read.entry_low, read.entry_high, kind, outcome.epoch, table.tag_index, error, read.id);
        model_.ecc_.settle(read.id, read.entry_low, read.entry_high);
      }
    }
  }
}

bool ReadHintTracker::decide_due(uint64_t cycle) {
  while (open_ < reads_.size() && (!reads_[open_].eligible || reads_[open_].evaluated)) open_++;
  for (size_t i = open_; i < reads_.size(); i++) {
    ModelRead& read = reads_[i];
    if (read.ar_cycle + 1 + kDecisionLag > cycle) break;
    if (!read.eligible || read.evaluated || read.entry_low + kDecisionLag > cycle) continue;
    if (read.entry_high + kDecisionLag > model_.last_cycle_) return false;
    evaluate(read, read.entry_high);
  }
  return true;
}

void ReadHintTracker::on_issue(int port, uint32_t aruser, uint64_t cycle, uint32_t stalls) {
  ModelRead* found = nullptr;
  for (ModelRead& read : reads_) {
    if (read.port == port && !read.issued) {
      found = &read;
      break;
    }
  }
  if (!found) return;  // the scoreboard reports a memory AR without an upstream read
  ModelRead& read = *found;
  report().debug("model: read %llu of port %d on the memory port with %s", ull(read.id), port,
                 HintWord::describe(aruser).c_str());
  read.issued = true;
  read.valid_cycle = cycle;
  read.hint = aruser;
  // A read that left its gate in g is offered from g + 1 unless the channel stalled in g. While the read ahead
  // stalls this one can wait in the second place for any number of cycles, so every cycle of the stall counts.
  read.gate_high = cycle - 1;
  read.gate_low = cycle - 1 - std::min<uint64_t>(stalls, cycle - 1);
  if (read.eligible) read.gate_low = std::max(read.gate_low, read.entry_low + kGateLag);
  read.gate_low = std::min(read.gate_low, read.gate_high);

  if (!HintWord::valid(aruser) && aruser != 0)
    report().error("port %d read 0x%llx: m_axi_aruser 0x%07x has fields with HINT = 0", port,
                   ull(read.key.line_addr << 6), aruser);
  if (HintWord::valid(aruser) && HintWord::way_mask(aruser) == 0)
    report().error("port %d read 0x%llx: hint with an empty way mask", port, ull(read.key.line_addr << 6));
  if (!read.eligible) {
    if (aruser != 0)
      report().error("port %d read 0x%llx (AR in cycle %llu, READ_HINT 0): m_axi_aruser 0x%07x, expected 0", port,
                     ull(read.key.line_addr << 6), ull(read.ar_cycle), aruser);
    return;
  }

  // The decision is back in the gate no earlier than C6, so the entry was no later than seven cycles before
  evaluate(read, cycle >= 7 ? cycle - 7 : 0);

  int slots_low = kHintSlots, slots_high = 0;
  for (uint64_t gate = read.gate_low; gate <= read.gate_high; gate++) {
    int low = 0, high = 0;
    slot_range(gate, read, &low, &high);
    slots_low = std::min(slots_low, low);
    slots_high = std::max(slots_high, high);
  }
  held_slots_max_ = std::max(held_slots_max_, slots_high);
  bool drop_possible = slots_high >= kHintSlots;
  bool drop_certain = slots_low >= kHintSlots;

  // A commit that takes a way from the partition clears an old-epoch hint still in its gate in cycle t + 1, and
  // the hint stays cleared whenever the AR leaves. The lock always holds in t + 1.
  auto clear_state = [&](const ReadOutcome& outcome) {
    Tri state = Tri::kNo;
    if (outcome.candidate < 0) return state;
    for (const Commit& commit : commits_) {
      if (commit.old_bank != outcome.epoch || !((commit.shrunk >> outcome.candidate) & 1)) continue;
      if (read.ar_cycle > commit.cycle || commit.cycle + 1 > read.gate_high) continue;
      if (commit.cycle + 1 <= read.gate_low) return Tri::kYes;
      state = Tri::kMaybe;
    }
    return state;
  };

  bool allowed = false;
  bool hint_possible = false, drop_explains = false, other_explains = false;
  std::string expected;
  for (const ReadOutcome& outcome : read.outcomes) {
    Tri cleared = clear_state(outcome);
    bool zero = outcome.hint == 0 || outcome.throttled != Tri::kNo || outcome.shrink || drop_possible ||
                cleared != Tri::kNo;
    bool hinted = outcome.hint != 0 && outcome.throttled != Tri::kYes && !drop_certain && cleared != Tri::kYes;
    if (hinted && aruser == outcome.hint) allowed = true;
    if (zero && aruser == 0) allowed = true;
    if (hinted) hint_possible = true;
    if (outcome.hint != 0 && drop_possible) drop_explains = true;
    if (outcome.hint == 0 || outcome.throttled != Tri::kNo || outcome.shrink || cleared != Tri::kNo)
      other_explains = true;
    if (!expected.empty()) expected += " or ";
    expected += hinted ? HintWord::describe(outcome.hint) : "no hint";
    if (hinted && zero) expected += " or no hint";
  }
  if (!allowed)
    report().error("port %d read 0x%llx ARID %d (AR in cycle %llu, C0 in %llu to %llu): m_axi_aruser %s, expected %s "
                   "(hint slots held %d to %d)",
                   port, ull(read.key.line_addr << 6), read.key.awid, ull(read.ar_cycle), ull(read.entry_low),
                   ull(read.entry_high), HintWord::describe(aruser).c_str(), expected.c_str(), slots_low, slots_high);

  if (HintWord::valid(aruser)) {
    int partition = HintWord::partition(aruser);
    read_hint_count_[partition].add(read.gate_low, read.gate_high, true);
    const ReadOutcome* chosen = nullptr;
    for (const ReadOutcome& outcome : read.outcomes)
      if (outcome.hint == aruser) chosen = &outcome;
    if (chosen) {
      const TagEntry& entry = chosen->table.entry;
      hinted_by_action_[entry.forced_valid ? 0 : entry.action == kActionStashNear ? 1 : 2]++;
    }
    if (read.charge_open) model_.regulator_.resolve_read(read.id, true);
    check_obligations(read);
    return;
  }

  // No hint: a dropped one counts in HINT_DROPPED
  if (drop_explains) {
    bool certain = !other_explains;
    dropped_.add(read.gate_low, read.gate_high, certain);
    if (certain) {
      dropped_certain_++;
      no_hint_[int(NoHint::kDropped)]++;
      if (read.charge_open) model_.regulator_.resolve_read(read.id, true);
    }
  } else if (!hint_possible || !other_explains || read.outcomes.size() == 1) {
    if (read.charge_open && !drop_possible) {
      bool cleared = false;
      for (const ReadOutcome& outcome : read.outcomes) cleared |= clear_state(outcome) != Tri::kNo || outcome.shrink;
      if (!cleared) model_.regulator_.resolve_read(read.id, false);
    }
  }
  // The reason counts when every epoch that can give no hint gives the same one. An AR whose window
  // straddles a commit that turned the hints off is hinted in the old epoch, so no hint settles it.
  NoHint counted = NoHint::kNone;
  bool agreed = true;
  for (const ReadOutcome& outcome : read.outcomes) {
    NoHint reason = outcome.reason;
    if (reason == NoHint::kNone && outcome.throttled != Tri::kNo) reason = NoHint::kThrottled;
    if (reason == NoHint::kNone && clear_state(outcome) != Tri::kNo) reason = NoHint::kCleared;
    if (reason == NoHint::kNone && outcome.shrink) reason = NoHint::kShrink;
    if (reason == NoHint::kNone && read.outcomes.size() > 1) continue;
    if (counted == NoHint::kNone) {
      counted = reason;
    } else if (counted != reason) {
      agreed = false;
    }
  }
  if (agreed && counted != NoHint::kNone && (read.outcomes.size() == 1 || !drop_possible)) no_hint_[int(counted)]++;
}

void ReadHintTracker::on_last_beat(int port, uint8_t arid, uint64_t cycle) {
  for (ModelRead& read : reads_) {
    if (read.port == port && read.issued && !read.done && read.key.awid == arid) {
      read.done = true;
      read.last_beat = cycle;
      report().debug("model: read %llu of port %d ended", ull(read.id), port);
      return;
    }
  }
}

// DECISIONS

// A hinted read redirects writes with entry cycles from its AR handshake to the cycle before its last beat. An
// unhinted eligible AR may redirect those before its first ARVALID, and a write of the AR's own cycle may go
// either way.
Tri ReadHintTracker::redirect(uint64_t serial, uint64_t accept_cycle, uint64_t entry_low, uint64_t entry_high,
                              uint64_t line_addr) {
  bool yes = false, maybe = false;
  for (ModelRead& read : reads_) {
    if (!read.eligible || !read.range.contains(line_addr)) continue;
    uint64_t a = read.ar_cycle;
    if (entry_high < a) continue;
    if (accept_cycle == a) {
      maybe = true;
      continue;
    }
    if (!read.issued) {
      maybe = true;
      if (entry_low >= a) read.obliged.push_back(serial);
      continue;
    }
    if (HintWord::valid(read.hint)) {
      uint64_t last = read.done ? read.last_beat : kNever;
      if (entry_low >= last) continue;
      if (entry_low >= a && entry_high < last)
        yes = true;
      else
        maybe = true;
      continue;
    }
    if (entry_low < read.valid_cycle) maybe = true;
  }
  if (yes) {
    redirects_++;
    return Tri::kYes;
  }
  if (maybe) maybe_redirects_++;
  return maybe ? Tri::kMaybe : Tri::kNo;
}

void ReadHintTracker::check_obligations(ModelRead& read) {
  for (uint64_t serial : read.obliged) {
    auto found = model_.lines_.find(serial);
    if (found == model_.lines_.end()) continue;
    ModelLine& line = found->second;
    if (line.on_slice && !line.nacked) {
      report().error("line %llu (entry cycle %llu to %llu, line 0x%llx) was stashed on slice %d, but the read of port "
                     "%d in cycle %llu to its line went out hinted, so the write had to go to memory",
                     ull(serial), ull(line.entry_low), ull(line.entry_high), ull(line.key.line_addr), line.slice,
                     read.port, ull(read.ar_cycle));
    }
    line.hint_memory = true;
    redirects_++;
  }
  read.obliged.clear();
}

bool ReadHintTracker::may_contend(uint64_t low, uint64_t high) const {
  for (auto it = reads_.rbegin(); it != reads_.rend(); ++it) {
    if (it->ar_cycle + 64 < low) break;
    if (it->eligible && it->entry_low <= high && low <= it->entry_high) return true;
  }
  return false;
}

bool ReadHintTracker::old_read_window(uint64_t commit_cycle, int old_bank, uint64_t* low, uint64_t* high,
                                      bool* certain) const {
  bool any = false;
  *low = *high = 0;
  *certain = false;
  for (const ModelRead& read : reads_) {
    if (!read.eligible || read.entry_low > commit_cycle || read.entry_high + kDecisionLag <= commit_cycle) continue;
    if (read.evaluated) {
      bool old = false;
      for (const ReadOutcome& outcome : read.outcomes) old |= outcome.epoch == old_bank;
      if (!old) continue;
    }
    any = true;
    *high = std::max(*high, read.entry_high + kDecisionLag);
    if (read.entry_high <= commit_cycle) {
      *certain = true;
      *low = std::max(*low, read.entry_low + kDecisionLag);
    }
  }
  return any;
}

// REGISTERS

// Reads at or after t + 2 show the slots marked at the end of t + 1 until the cycle after the last marked
// read's last beat
Tri ReadHintTracker::hint_drain(uint64_t cycle) const {
  bool yes = false, maybe = false;
  for (const Commit& commit : commits_) {
    if (commit.shrunk == 0 || cycle < commit.cycle + 2) continue;
    uint64_t mark = commit.cycle + 1;
    for (const ModelRead& read : reads_) {
      if (!read.eligible) continue;
      if (read.issued && HintWord::valid(read.hint)) {
        if (!((commit.shrunk >> HintWord::partition(read.hint)) & 1)) continue;
        bool possible = read.gate_low <= mark && (!read.done || read.last_beat >= mark);
        bool certain = read.gate_high <= mark && (!read.done || read.last_beat > mark);
        if (certain && (!read.done || cycle <= read.last_beat)) yes = true;
        if (possible && (!read.done || cycle <= read.last_beat + 1)) maybe = true;
        continue;
      }
      if (read.issued && read.valid_cycle > mark + 1) {
        // left its gate after the mark, so not marked
        continue;
      }
      if (read.issued) continue;

      // Not yet on the memory port: it may have left its gate before the mark
      if (read.entry_low + kGateLag > mark) continue;
      bool candidate = !read.evaluated;
      for (const ReadOutcome& outcome : read.outcomes)
        candidate |= outcome.hint != 0 && ((commit.shrunk >> outcome.candidate) & 1);
      if (candidate) maybe = true;
    }
  }
  if (yes) return Tri::kYes;
  return maybe ? Tri::kMaybe : Tri::kNo;
}

}  // namespace bss
