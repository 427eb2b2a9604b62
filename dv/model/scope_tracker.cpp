#include "scope_tracker.h"

#include <algorithm>
#include <cstdio>

namespace bss {

void ScopeTracker::reset() {
  for (Filter& filter : filters_) {
    filter = Filter();
    filter.worlds.assign(1, World{false, 0, 0});
  }
  pending_.clear();
  groups_.clear();
  now_ = 0;
}

// EVENTS

void ScopeTracker::line(uint64_t serial, int scope, uint64_t early, uint64_t late, size_t error, int cause) {
  Filter& filter = filters_[scope];
  bool settled = late == early;
  pending_.push_back(Pending{serial, scope, early, late, settled, error, cause});
  filter.sets.push_back(Set{serial, early, late, Tri::kMaybe});
  filter.counts.push_back(CountEvent{serial, early, late});
}

void ScopeTracker::settle(uint64_t serial, uint64_t early, uint64_t late) {
  for (Pending& pending : pending_) {
    if (pending.serial != serial) continue;
    pending.early = early;
    pending.late = late;
    pending.settled = true;
    Filter& filter = filters_[pending.scope];
    for (Set& set : filter.sets)
      if (set.serial == serial) set.early = early, set.late = late;
    for (CountEvent& event : filter.counts)
      if (event.serial == serial) event.early = early, event.late = late;
  }
}

void ScopeTracker::bits_clear(uint64_t cycle, uint32_t mask) {
  for (int s = 0; s < kScopes; s++) {
    if (!((mask >> s) & 1)) continue;
    Filter& filter = filters_[s];
    filter.clears.push_back(cycle);
    filter.last_clear = int64_t(cycle);

    // A set certainly before the clear no longer shows
    filter.sets.erase(std::remove_if(filter.sets.begin(), filter.sets.end(),
                                     [cycle](const Set& set) {
                                       return set.late != kLateUnknown && set.late + kOfferLag < cycle;
                                     }),
                      filter.sets.end());
  }
}

// Events up to eight cycles before the clear may count before or after it, and the rest are wiped
void ScopeTracker::count_clear(int scope, uint64_t cycle) {
  Filter& filter = filters_[scope];
  filter.count_clear = int64_t(cycle);
  filter.count_base = 0;
  filter.counts.erase(std::remove_if(filter.counts.begin(), filter.counts.end(),
                                     [cycle](const CountEvent& event) {
                                       return event.late != kLateUnknown &&
                                              event.late + kOfferLag + kCountLag < cycle;
                                     }),
                      filter.counts.end());
}

// LOG FILTER

void ScopeTracker::expand(const Filter& filter, World world, uint64_t last_cycle, World* out) const {
  while (world.applied - filter.clear_base < filter.clears.size() &&
         filter.clears[world.applied - filter.clear_base] <= last_cycle) {
    world.bit = false;
    world.applied++;
  }
  *out = world;
}

// Only entry cycles whose h + 3 or h + 4 reaches a clear can change the outcome, so those and the window's low
// end cover the whole window
ScopeTracker::Resolved ScopeTracker::resolve(Filter& filter, const Pending& pending) {
  std::vector<uint64_t> entries{pending.early};
  for (uint64_t clear : filter.clears) {
    for (uint64_t lag : {kOfferLag - 1, kOfferLag}) {
      if (clear < lag) continue;
      uint64_t entry = clear - lag;
      if (entry > pending.early && entry <= pending.late &&
          std::find(entries.begin(), entries.end(), entry) == entries.end())
        entries.push_back(entry);
    }
  }
  if (pending.late > pending.early) open_checks_++;

  // Only an offer sets the bit, so a clear in h + 4 stands when the line is held back
  std::vector<std::pair<World, bool>> checked;
  for (uint64_t entry : entries) {
    for (const World& start : filter.worlds) {
      World seen;
      expand(filter, start, entry + kOfferLag - 1, &seen);
      bool offered = !seen.bit;
      World updated;
      expand(filter, seen, entry + kOfferLag, &updated);
      if (offered) updated.bit = true;
      checked.emplace_back(updated, offered);
    }
  }

  bool all = true, none = true;
  for (const auto& [world, offered] : checked) {
    all &= offered;
    none &= !offered;
  }
  Tri outcome = all ? Tri::kYes : none ? Tri::kNo : Tri::kMaybe;
  if (outcome == Tri::kMaybe && filter.open_group < 0) {
    filter.open_group = int(groups_.size());
    groups_.emplace_back();
  }

  std::vector<World> next;
  for (auto [world, offered] : checked) {
    if (outcome == Tri::kMaybe && offered) world.logs++;
    if (std::find(next.begin(), next.end(), world) == next.end()) next.push_back(world);
  }
  filter.worlds.swap(next);
  Resolved resolved{pending.error, outcome, outcome == Tri::kMaybe ? filter.open_group : -1};
  close_group_if_settled(filter);
  prune(filter);

  for (Set& set : filter.sets)
    if (set.serial == pending.serial) set.offered = outcome;
  if (outcome == Tri::kNo)
    filter.sets.erase(std::remove_if(filter.sets.begin(), filter.sets.end(),
                                     [&pending](const Set& set) { return set.serial == pending.serial; }),
                      filter.sets.end());
  if (outcome != Tri::kNo) offered_++;
  if (outcome != Tri::kYes) filtered_++;
  if (outcome != Tri::kYes) held_back_[pending.cause & 0xF]++;
  // An offer after lines that the bit held back was let through by a clear
  if (outcome != Tri::kNo && filter.held_since_offer) rearmed_++;
  if (outcome != Tri::kNo) filter.held_since_offer = false;
  if (outcome == Tri::kNo) filter.held_since_offer = true;
  return resolved;
}

void ScopeTracker::close_group_if_settled(Filter& filter) {
  if (filter.open_group < 0) return;
  Group& group = groups_[size_t(filter.open_group)];
  group.low = group.high = filter.worlds.front().logs;
  bool settled = true;
  for (const World& world : filter.worlds) {
    group.low = std::min(group.low, world.logs);
    group.high = std::max(group.high, world.logs);
    settled &= world.same_state(filter.worlds.front());
  }
  if (!settled) return;
  World merged = filter.worlds.front();
  merged.logs = 0;
  filter.worlds.assign(1, merged);
  filter.open_group = -1;
}

void ScopeTracker::prune(Filter& filter) {
  size_t lowest = filter.worlds.front().applied;
  for (const World& world : filter.worlds) lowest = std::min(lowest, world.applied);
  while (filter.clear_base < lowest && !filter.clears.empty()) {
    filter.clears.pop_front();
    filter.clear_base++;
  }
}

std::vector<ScopeTracker::Resolved> ScopeTracker::advance(uint64_t cycle) {
  now_ = cycle;
  std::vector<Resolved> resolved;
  while (!pending_.empty() && pending_.front().settled && pending_.front().late + kOfferLag <= cycle) {
    Pending pending = pending_.front();
    pending_.pop_front();
    resolved.push_back(resolve(filters_[pending.scope], pending));
  }

  // A set that every later read shows makes the earlier ones redundant
  for (Filter& filter : filters_) {
    size_t latest = SIZE_MAX;
    for (size_t i = 0; i < filter.sets.size(); i++) {
      const Set& set = filter.sets[i];
      if (set.offered == Tri::kYes && set.late != kLateUnknown && set.late + kShowLag <= cycle) latest = i;
    }
    if (latest == SIZE_MAX || latest == 0) continue;
    std::vector<Set> kept;
    for (size_t i = 0; i < filter.sets.size(); i++)
      if (i >= latest || filter.sets[i].late == kLateUnknown || filter.sets[i].offered != Tri::kYes)
        kept.push_back(filter.sets[i]);
    filter.sets.swap(kept);
  }

  // Count events that no later clear can move fold into the base count
  for (Filter& filter : filters_) {
    auto folded = [&](const CountEvent& event) {
      return event.late != kLateUnknown && event.late + kOfferLag + kCountLag < cycle &&
             int64_t(event.early + kOfferLag) > filter.count_clear;
    };
    uint64_t count = uint64_t(std::count_if(filter.counts.begin(), filter.counts.end(), folded));
    if (count == 0) continue;
    filter.count_base += count;
    filter.counts.erase(std::remove_if(filter.counts.begin(), filter.counts.end(), folded), filter.counts.end());
  }
  return resolved;
}

void ScopeTracker::group_range(int group, int* low, int* high) const {
  *low = groups_[size_t(group)].low;
  *high = groups_[size_t(group)].high;
}

// PREDICTIONS

// A clear shows from the next transfer on, a set within 12 cycles of the line's entry cycle
Tri ScopeTracker::bit(int scope, uint64_t cycle) const {
  const Filter& filter = filters_[scope];
  int64_t clear = filter.last_clear < int64_t(cycle) ? filter.last_clear : -1;
  bool certain = false, possible = false;
  for (const Set& set : filter.sets) {
    bool known = set.late != kLateUnknown;
    if (set.offered == Tri::kYes && known && int64_t(set.early + kOfferLag) >= clear && set.late + kShowLag <= cycle)
      certain = true;
    if (set.offered != Tri::kNo && (!known || int64_t(set.late + kOfferLag) >= clear) && set.early <= cycle)
      possible = true;
  }
  return certain ? Tri::kYes : possible ? Tri::kMaybe : Tri::kNo;
}

bool ScopeTracker::bits_allow(uint64_t cycle, uint32_t value) const {
  for (int s = 0; s < kScopes; s++) {
    Tri expected = bit(s, cycle);
    bool seen = (value >> s) & 1;
    if (expected != Tri::kMaybe && (expected == Tri::kYes) != seen) return false;
  }
  return true;
}

std::string ScopeTracker::describe_bits(uint64_t cycle) const {
  uint32_t certain = 0, maybe = 0;
  for (int s = 0; s < kScopes; s++) {
    Tri expected = bit(s, cycle);
    if (expected == Tri::kYes) certain |= 1u << s;
    if (expected == Tri::kMaybe) maybe |= 1u << s;
  }
  char text[96];
  std::snprintf(text, sizeof(text), "0x%08x with bits 0x%08x either way", certain, maybe);
  return text;
}

// THROTTLE_COUNT timing with the decision cycle as the event
void ScopeTracker::count_range(int scope, uint64_t cycle, uint64_t* low, uint64_t* high) const {
  const Filter& filter = filters_[scope];
  int64_t clear = filter.count_clear;
  *low = *high = filter.count_base;
  for (const CountEvent& event : filter.counts) {
    uint64_t first = event.early + kOfferLag;
    bool known = event.late != kLateUnknown;
    uint64_t last = known ? event.late + kOfferLag : kLateUnknown;
    if (first <= cycle && (clear < 0 || !known || int64_t(last + kCountLag) >= clear)) (*high)++;
    if (known && last + kCountLag <= cycle && int64_t(first) > clear) (*low)++;
  }
  *low = std::min<uint64_t>(*low, reg::kScopeErrorCountMax);
  *high = std::min<uint64_t>(*high, reg::kScopeErrorCountMax);
}

}  // namespace bss
