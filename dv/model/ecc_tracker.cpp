#include "ecc_tracker.h"

#include <algorithm>
#include <cstdio>

namespace bss {

namespace {

constexpr int64_t kNoClear = INT64_MIN / 2;
constexpr uint32_t kStatusFields = 0xBFF0BFF3;
constexpr size_t kKeptSets = 24;

Tri merge(Tri a, Tri b) { return a == b ? a : Tri::kMaybe; }

const char* tri_text(Tri value) { return value == Tri::kYes ? "1" : value == Tri::kNo ? "0" : "either"; }

}  // namespace

void EccTracker::reset() {
  for (int kind = 0; kind < 2; kind++) {
    sets_[kind].clear();
    clears_[kind].clear();
    counted_[kind].clear();
    counter_clear_[kind] = kNoClear;
  }
  filter_events_.clear();
  filter_base_ = 0;
  pending_.clear();
  worlds_.assign(1, World{false, 0, 0});
  groups_.clear();
  open_group_ = -1;
  now_ = 0;
}

// EVENTS

void EccTracker::lookup(uint64_t cycle, uint64_t late, Kind kind, int bank, int index, size_t error,
                        uint64_t serial) {
  add_set(kind, SetEvent{true, cycle, bank, index, true, late, serial});
  counted_[kind].push_back(Counted{cycle, late, serial});
  if (kind == kUncorrectable) pending_.push_back(PendingLookup{cycle, late, late == cycle, error, serial});
}

void EccTracker::settle(uint64_t serial, uint64_t early, uint64_t late) {
  for (PendingLookup& pending : pending_) {
    if (pending.serial != serial) continue;
    pending.early = early;
    pending.late = late;
    pending.settled = true;
  }
  for (int kind = 0; kind < 2; kind++) {
    for (SetEvent& event : sets_[kind])
      if (event.lookup && event.serial == serial) event.late = late;
    for (Counted& counted : counted_[kind])
      if (counted.serial == serial) counted.late = late;
  }
}

void EccTracker::apb_read(uint64_t cycle, Kind kind, int bank, int index, bool certain) {
  add_set(kind, SetEvent{false, cycle, bank, index, certain, cycle, 0});
  if (kind == kUncorrectable) filter_events_.push_back(FilterEvent{cycle, false, certain});
}

void EccTracker::status_clear(uint64_t cycle, uint32_t mask) {
  for (int kind = 0; kind < 2; kind++) {
    if (!((mask >> kind) & 1)) continue;
    clears_[kind].push_back(int64_t(cycle));
    if (clears_[kind].size() > 4) clears_[kind].erase(clears_[kind].begin());
  }
  if (mask & 2) filter_events_.push_back(FilterEvent{cycle, true, true});
}

void EccTracker::counter_clear(uint64_t cycle, Kind kind) {
  counter_clear_[kind] = int64_t(cycle);
  auto& counted = counted_[kind];
  counted.erase(std::remove_if(counted.begin(), counted.end(),
                               [cycle](const Counted& h) { return h.late + kShowLag <= cycle; }),
                counted.end());
}

void EccTracker::add_set(Kind kind, const SetEvent& event) {
  sets_[kind].push_back(event);
  if (sets_[kind].size() > kKeptSets) prune_sets(kind, std::max(now_, event.cycle));
}

// ORDER RULES

bool EccTracker::certainly_visible(const SetEvent& event, uint64_t cycle) const {
  return event.lookup ? event.late + kShowLag <= cycle : event.certain && event.cycle < cycle;
}

bool EccTracker::possibly_visible(const SetEvent& event, uint64_t cycle) const { return event.cycle <= cycle; }

// A lookup updates the status at the end of C4, an APB read at the end of the cycle it completes in and a clear at
// the end of its access cycle. In one cycle a set wins over a clear and a lookup over an APB read, so the lookup
// counts as the later update.
uint64_t EccTracker::update_cycle(const SetEvent& event) {
  return event.lookup ? event.cycle + kLookupUpdate : event.cycle;
}

uint64_t EccTracker::latest_update(const SetEvent& event) {
  return event.lookup ? event.late + kLookupUpdate : event.cycle;
}

bool EccTracker::after_clear(const SetEvent& event, int64_t clear) {
  return event.lookup ? int64_t(update_cycle(event)) >= clear : int64_t(event.cycle) > clear;
}

bool EccTracker::may_follow_clear(const SetEvent& event, int64_t clear) {
  return event.lookup ? int64_t(latest_update(event)) >= clear : int64_t(event.cycle) > clear;
}

// Certainly later: the earliest update of one after the latest of the other
bool EccTracker::after(const SetEvent& later, const SetEvent& earlier) {
  uint64_t later_cycle = update_cycle(later);
  uint64_t earlier_cycle = latest_update(earlier);
  return later_cycle > earlier_cycle || (later_cycle == earlier_cycle && later.lookup && !earlier.lookup);
}

// An event can go once a later one is certainly shown to every later read
void EccTracker::prune_sets(Kind kind, uint64_t cycle) {
  auto& sets = sets_[kind];
  std::vector<SetEvent> kept;
  for (size_t i = 0; i < sets.size(); i++) {
    bool superseded = false;
    for (size_t j = i + 1; j < sets.size() && !superseded; j++)
      superseded = certainly_visible(sets[j], cycle) && after(sets[j], sets[i]);
    if (!superseded) kept.push_back(sets[i]);
  }
  sets.swap(kept);
}

// PREDICTIONS

Tri EccTracker::flag(Kind kind, uint64_t cycle) const {
  auto at_clear = [&](int64_t clear) {
    bool certain = false, possible = false;
    for (const SetEvent& event : sets_[kind]) {
      certain |= certainly_visible(event, cycle) && after_clear(event, clear);
      possible |= possibly_visible(event, cycle) && may_follow_clear(event, clear);
    }
    return certain ? Tri::kYes : possible ? Tri::kMaybe : Tri::kNo;
  };

  // A clear shows from the cycle after its access
  int64_t shown = kNoClear;
  bool same_cycle = false;
  for (int64_t clear : clears_[kind]) {
    if (clear < int64_t(cycle)) shown = std::max(shown, clear);
    if (clear == int64_t(cycle)) same_cycle = true;
  }
  Tri result = at_clear(shown);
  return same_cycle ? merge(result, at_clear(int64_t(cycle))) : result;
}

void EccTracker::candidates(Kind kind, uint64_t cycle, std::vector<std::pair<int, int>>* result) const {
  const auto& sets = sets_[kind];
  result->clear();
  bool any_certain = false;
  for (const SetEvent& event : sets) any_certain |= certainly_visible(event, cycle);
  if (!any_certain) result->emplace_back(0, 0);
  for (size_t i = 0; i < sets.size(); i++) {
    if (!possibly_visible(sets[i], cycle)) continue;
    bool superseded = false;
    for (size_t j = 0; j < sets.size() && !superseded; j++)
      superseded = j != i && certainly_visible(sets[j], cycle) && after(sets[j], sets[i]);
    std::pair<int, int> value(sets[i].bank, sets[i].index);
    if (!superseded && std::find(result->begin(), result->end(), value) == result->end()) result->push_back(value);
  }
}

bool EccTracker::status_allows(uint64_t cycle, uint32_t value) const {
  if (value & ~kStatusFields) return false;
  for (int kind = 0; kind < 2; kind++) {
    Tri expected = flag(Kind(kind), cycle);
    bool seen = (value >> kind) & 1;
    if (expected != Tri::kMaybe && (expected == Tri::kYes) != seen) return false;
    int index = kind == kCorrected ? int((value >> 4) & 0x3FF) : int((value >> 20) & 0x3FF);
    int bank = kind == kCorrected ? int((value >> 15) & 1) : int(value >> 31);
    std::vector<std::pair<int, int>> allowed;
    candidates(Kind(kind), cycle, &allowed);
    if (std::find(allowed.begin(), allowed.end(), std::make_pair(bank, index)) == allowed.end()) return false;
  }
  return true;
}

std::string EccTracker::describe_status(uint64_t cycle) const {
  std::string text;
  const char* names[2] = {"CORRECTED", "UNCORRECTABLE"};
  for (int kind = 0; kind < 2; kind++) {
    char part[64];
    std::snprintf(part, sizeof(part), "%s%s %s, bank and index", kind ? "; " : "", names[kind],
                  tri_text(flag(Kind(kind), cycle)));
    text += part;
    std::vector<std::pair<int, int>> allowed;
    candidates(Kind(kind), cycle, &allowed);
    for (size_t i = 0; i < allowed.size(); i++) {
      std::snprintf(part, sizeof(part), "%s %d/%d", i ? " or" : "", allowed[i].first, allowed[i].second);
      text += part;
    }
  }
  return text;
}

void EccTracker::counter_range(Kind kind, uint64_t cycle, uint64_t* low, uint64_t* high) const {
  int64_t clear = counter_clear_[kind];
  *low = *high = 0;
  for (const Counted& h : counted_[kind]) {
    if (int64_t(h.cycle) > clear && h.late + kShowLag <= cycle) (*low)++;
    if (int64_t(h.late + kShowLag) > clear && h.cycle <= cycle) (*high)++;
  }
  *low = std::min<uint64_t>(*low, 0xFFFFFFFFu);
  *high = std::min<uint64_t>(*high, 0xFFFFFFFFu);
}

// LOG FILTER

void EccTracker::apply(const FilterEvent& event, World world, std::vector<World>* out) const {
  world.applied++;
  if (!event.certain) out->push_back(world);
  world.flag = !event.clear;
  out->push_back(world);
}

// Applies every filter event up to the given cycle, in both ways where an event may not have taken effect
void EccTracker::expand(const World& world, uint64_t last_cycle, std::vector<World>* out) const {
  std::vector<World> work{world};
  while (!work.empty()) {
    World current = work.back();
    work.pop_back();
    size_t next = current.applied - filter_base_;
    if (next < filter_events_.size() && filter_events_[next].cycle <= last_cycle)
      apply(filter_events_[next], current, &work);
    else
      out->push_back(current);
  }
}

// The log check of a line with entry cycle h sees the status left by the end of cycle h + 3. APB updates in
// cycle h + 4 come before the line's own update, which wins over them. The outcome can change only where h + 3
// or h + 4 reaches a filter event, so those entry cycles and the window's low end cover the whole window.
EccTracker::Resolved EccTracker::resolve(const PendingLookup& lookup) {
  std::vector<uint64_t> entries{lookup.early};
  for (const FilterEvent& event : filter_events_) {
    for (uint64_t lag : {kLookupUpdate - 1, kLookupUpdate}) {
      if (event.cycle < lag) continue;
      uint64_t entry = event.cycle - lag;
      if (entry > lookup.early && entry <= lookup.late &&
          std::find(entries.begin(), entries.end(), entry) == entries.end())
        entries.push_back(entry);
    }
  }
  if (lookup.late > lookup.early) open_log_checks_++;

  std::vector<std::pair<World, bool>> checked;
  for (uint64_t entry : entries) {
    for (const World& start : worlds_) {
      std::vector<World> seen;
      expand(start, entry + kLookupUpdate - 1, &seen);
      for (const World& world : seen) {
        bool logged = !world.flag;
        std::vector<World> updated;
        expand(world, entry + kLookupUpdate, &updated);
        for (const World& after_update : updated) checked.emplace_back(after_update, logged);
      }
    }
  }

  bool all = true, none = true;
  for (const auto& [world, logged] : checked) {
    all &= logged;
    none &= !logged;
  }
  Tri outcome = all ? Tri::kYes : none ? Tri::kNo : Tri::kMaybe;
  if (outcome == Tri::kMaybe && open_group_ < 0) {
    open_group_ = int(groups_.size());
    groups_.emplace_back();
  }

  std::vector<World> next;
  for (auto [world, logged] : checked) {
    if (outcome == Tri::kMaybe && logged) world.logs++;
    world.flag = true;
    if (std::find(next.begin(), next.end(), world) == next.end()) next.push_back(world);
  }
  worlds_.swap(next);
  Resolved resolved{lookup.error, outcome, outcome == Tri::kMaybe ? open_group_ : -1};
  close_group_if_settled();
  prune_filter_events();
  return resolved;
}

void EccTracker::close_group_if_settled() {
  if (open_group_ < 0) return;
  Group& group = groups_[size_t(open_group_)];
  group.low = group.high = worlds_.front().logs;
  bool settled = true;
  for (const World& world : worlds_) {
    group.low = std::min(group.low, world.logs);
    group.high = std::max(group.high, world.logs);
    settled &= world.same_state(worlds_.front());
  }
  if (!settled) return;
  World merged = worlds_.front();
  merged.logs = 0;
  worlds_.assign(1, merged);
  open_group_ = -1;
}

void EccTracker::prune_filter_events() {
  size_t lowest = worlds_.front().applied;
  for (const World& world : worlds_) lowest = std::min(lowest, world.applied);
  while (filter_base_ < lowest && !filter_events_.empty()) {
    filter_events_.pop_front();
    filter_base_++;
  }
}

std::vector<EccTracker::Resolved> EccTracker::advance(uint64_t cycle) {
  now_ = cycle;
  std::vector<Resolved> resolved;
  while (!pending_.empty() && pending_.front().settled && pending_.front().late + kLookupUpdate <= cycle) {
    resolved.push_back(resolve(pending_.front()));
    pending_.pop_front();
  }
  return resolved;
}

void EccTracker::group_range(int group, int* low, int* high) const {
  *low = groups_[size_t(group)].low;
  *high = groups_[size_t(group)].high;
}

}  // namespace bss
