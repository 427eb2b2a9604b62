#include "regulator.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <map>

namespace bss {

namespace {

constexpr int kNotAssumed = INT_MIN;
constexpr uint64_t kShowLag = 8;  // a THROTTLE_COUNT event shows within this many cycles

Tri tri_of(bool yes, bool no) { return yes && no ? Tri::kMaybe : yes ? Tri::kYes : Tri::kNo; }

}  // namespace

// WORLDS

bool RegulatorTracker::World::operator==(const World& other) const {
  return low == other.low && high == other.high && assumed == other.assumed;
}

bool RegulatorTracker::World::operator<(const World& other) const {
  if (low != other.low) return low < other.low;
  if (high != other.high) return high < other.high;
  return assumed < other.assumed;
}

int RegulatorTracker::World::outcome(uint64_t serial) const {
  for (const auto& [line, outcome] : assumed)
    if (line == serial) return outcome;
  return kNotAssumed;
}

void RegulatorTracker::reset() {
  worlds_.assign(1, World());
  counter_ = 0;
  bank_ = 0;
  commits_.clear();
  pinned_.clear();
  counter_known_ = true;
  pending_.clear();
  empty_history_.clear();
  for (int p = 0; p < kPartitions; p++) {
    throttles_[p].clear();
    throttle_clear_[p] = 0;
    throttle_cleared_[p] = false;
  }
}

// Duplicates removed, and worlds merged into ranges while there are too many
void RegulatorTracker::tidy() {
  std::sort(worlds_.begin(), worlds_.end());
  worlds_.erase(std::unique(worlds_.begin(), worlds_.end()), worlds_.end());
  if (worlds_.size() <= kMaxWorlds) return;
  merges_++;

  // First worlds that assume the same outcomes, then all of them, which gives up narrowing for the open lines
  auto merge_into = [](World& into, const World& from) {
    for (int p = 0; p < kPartitions; p++) {
      into.low[p] = std::min(into.low[p], from.low[p]);
      into.high[p] = std::max(into.high[p], from.high[p]);
    }
  };
  std::map<std::vector<std::pair<uint64_t, int>>, World> by_assumption;
  for (const World& world : worlds_) {
    auto [slot, fresh] = by_assumption.emplace(world.assumed, world);
    if (!fresh) merge_into(slot->second, world);
  }
  worlds_.clear();
  for (auto& [assumed, world] : by_assumption) worlds_.push_back(world);
  if (worlds_.size() <= kMaxWorlds) return;
  World all = worlds_[0];
  all.assumed.clear();
  for (const World& world : worlds_) merge_into(all, world);
  worlds_.assign(1, all);
}

// BANK

void RegulatorTracker::committed(uint64_t cycle) {
  commits_.push_back(cycle);
  while (commits_.size() > 64) commits_.pop_front();
}

// The bank that a line accepted in the given cycle takes: a commit in cycle t changes it from t + 1
int RegulatorTracker::bank_for(uint64_t cycle, int active_bank) const {
  int later = 0;
  for (uint64_t commit : commits_) later += commit >= cycle;
  return active_bank ^ (later & 1);
}

// DECISIONS

RegulatorTracker::Choice RegulatorTracker::decide(const Request& request, const Bank& bank) {
  Choice choice;
  const int primary = request.partition;
  const int donor = request.donor;
  const bool primary_enabled = bank.regulated(primary);
  const bool donor_enabled = bank.regulated(donor);
  const int primary_token = primary_enabled ? primary : kNoToken;
  const int donor_token = donor_enabled ? donor : kNoToken;
  bool throttled_yes = false;
  bool throttled_no = false;
  bool donor_refused = false;

  struct Branch {
    World world;
    int outcome;
  };
  std::vector<Branch> branches;
  // A take somewhere in an open window leaves the count between zero and what it would be without the take
  // until the window ends, because the refills before the take may be clipped at BURST
  const bool window = request.window_open;
  if (window) {
    if (primary_enabled) pinned_.push_back(Pin{primary, request.latest, 0});
    if (donor_enabled && request.donor_path) pinned_.push_back(Pin{donor, request.latest, 0});
  }
  auto take = [window](World world, int token) {
    if (token >= 0 && window) {
      world.low[token] = std::min<int16_t>(world.low[token], 0);
    } else if (token >= 0) {
      world.low[token]--;
      world.high[token]--;
    }
    return world;
  };

  for (const World& world : worlds_) {
    for (int throttled = 0; throttled < 2; throttled++) {
      // Split on the entry partition's count
      World base = world;
      if (primary_enabled && throttled) {
        if (base.low[primary] > 0) continue;
        base.high[primary] = std::min<int16_t>(base.high[primary], 0);
      } else if (primary_enabled) {
        // In an open window a refill before the decision may fill an empty bucket
        if (base.high[primary] <= 0 && !window) continue;
        if (!window) base.low[primary] = std::max<int16_t>(base.low[primary], 1);
      } else if (throttled) {
        continue;
      }
      if (throttled) {
        throttled_yes = true;
        choice.memory = true;
        branches.push_back({base, kThrottled});
        continue;
      }
      throttled_no = true;

      // Credit and donor as without regulators, with the donor's own check
      if (request.primary_credit != Tri::kNo) {
        choice.primary = true;
        branches.push_back({take(base, primary_token), primary_token});
        if (request.primary_shrunk) branches.push_back({base, kNoToken});
      }
      if (request.primary_credit == Tri::kYes) continue;
      if (!request.donor_path || request.donor_credit != Tri::kYes) {
        choice.memory = true;
        branches.push_back({base, kNoToken});
      }
      if (!request.donor_path || request.donor_credit == Tri::kNo) continue;
      for (int refused = 0; refused < 2; refused++) {
        World split = base;
        if (donor_enabled && refused) {
          if (split.low[donor] > 0) continue;
          split.high[donor] = std::min<int16_t>(split.high[donor], 0);
        } else if (donor_enabled) {
          if (split.high[donor] <= 0 && !window) continue;
          if (!window) split.low[donor] = std::max<int16_t>(split.low[donor], 1);
        } else if (refused) {
          continue;
        }
        if (refused) {
          choice.memory = true;
          donor_refused = true;
          branches.push_back({split, kNoToken});
          continue;
        }
        choice.donor = true;
        branches.push_back({take(split, donor_token), donor_token});
        if (request.donor_shrunk) branches.push_back({split, kNoToken});
      }
    }
  }
  choice.throttled = tri_of(throttled_yes, throttled_no);
  if (choice.throttled != Tri::kNo) throttled_lines_++;
  if (choice.throttled == Tri::kYes) throttled_certain_++;
  if (donor_refused) donor_refusals_++;

  // Outcomes are kept only where worlds differ in them
  bool differ = false;
  for (const Branch& branch : branches) differ |= branch.outcome != branches[0].outcome;
  if (differ) open_decisions_++;
  worlds_.clear();
  for (Branch& branch : branches) {
    if (differ) branch.world.assumed.emplace_back(request.serial, branch.outcome);
    worlds_.push_back(std::move(branch.world));
  }
  if (worlds_.empty()) worlds_.push_back(World());
  tidy();

  // THROTTLE_COUNT event, open until the line's first request when it may go either way
  size_t event = SIZE_MAX;
  if (choice.throttled != Tri::kNo) {
    throttles_[primary].push_back(ThrottleEvent{request.cycle, choice.throttled});
    event = throttles_[primary].size() - 1;
  }
  if (differ) {
    Pending& line = pending_[request.serial];
    for (int p = 0; p < kPartitions; p++) line.enabled |= uint32_t(bank.regulated(p)) << p;
    line.partition = primary;
    line.event = choice.throttled == Tri::kMaybe ? event : SIZE_MAX;
  }
  return choice;
}

// Every enabled count may lie anywhere up to its BURST, and a refill period taken from either bank leaves the
// period counter unknown from here on
void RegulatorTracker::blur(const Bank banks[2]) {
  blurs_++;
  for (World& world : worlds_) {
    for (int p = 0; p < kPartitions; p++) {
      if (!banks[0].regulated(p) && !banks[1].regulated(p)) continue;
      world.low[p] = std::min<int16_t>(world.low[p], 0);
      world.high[p] = int16_t(std::max({int(world.high[p]), banks[0].burst(p), banks[1].burst(p)}));
    }
  }
  if (banks[0].period() != banks[1].period()) counter_known_ = false;
}

void RegulatorTracker::end_cycle(uint64_t cycle, const Bank banks[2], int next, bool uncertain) {
  const Bank& now = banks[bank_];
  const Bank& after = banks[next];

  // Switch
  bool switched = next != bank_;
  if (switched) {
    switches_++;
    for (int p = 0; p < kPartitions; p++) {
      if (after.regulated(p) && !now.regulated(p)) {
        loads_++;
        break;
      }
    }
    for (World& world : worlds_) {
      for (int p = 0; p < kPartitions; p++) {
        int16_t burst = int16_t(after.burst(p));
        if (after.regulated(p) && !now.regulated(p)) {
          world.low[p] = world.high[p] = burst;
        } else {
          world.low[p] = std::min(world.low[p], burst);
          world.high[p] = std::min(world.high[p], burst);
        }
      }
    }
  }
  bank_ = next;

  if (uncertain) blur(banks);

  // Refill, which may or may not come while the period counter is unknown
  if (!counter_known_) {
    for (World& world : worlds_) {
      for (int p = 0; p < kPartitions; p++) {
        if (!after.regulated(p)) continue;
        world.high[p] = int16_t(std::min(world.high[p] + after.rate(p), after.burst(p)));
      }
    }
  } else if (counter_ + 1 >= uint32_t(after.period())) {
    counter_ = 0;
    for (World& world : worlds_) {
      for (int p = 0; p < kPartitions; p++) {
        if (!after.regulated(p)) continue;
        int burst = after.burst(p);
        world.low[p] = int16_t(std::min(world.low[p] + after.rate(p), burst));
        world.high[p] = int16_t(std::min(world.high[p] + after.rate(p), burst));
      }
    }
  } else {
    counter_++;
  }
  for (const Pin& pin : pinned_)
    for (World& world : worlds_) world.low[pin.partition] = std::min(world.low[pin.partition], pin.floor);
  pinned_.erase(
      std::remove_if(pinned_.begin(), pinned_.end(), [cycle](const Pin& pin) { return pin.until <= cycle; }),
      pinned_.end());
  if (switched || worlds_.size() > 1) tidy();
  record_empty(cycle + 1, after, uncertain ? &banks[next ^ 1] : nullptr);
}

void RegulatorTracker::record_empty(uint64_t cycle, const Bank& bank, const Bank* other) {
  Empty entry{cycle, {}};
  for (int p = 0; p < kPartitions; p++) {
    bool yes = false, no = false;
    bool enabled = bank.regulated(p) || (other && other->regulated(p));
    bool maybe_off = !bank.regulated(p) || (other && !other->regulated(p));
    for (const World& world : worlds_) {
      if (!enabled || world.low[p] > 0) {
        no = true;
      } else if (world.high[p] <= 0) {
        yes = true;
      } else {
        yes = no = true;
      }
    }
    if (maybe_off) no = true;
    entry.state[p] = tri_of(yes, no);
  }
  empty_history_.push_back(entry);
  while (empty_history_.size() > 8) empty_history_.pop_front();
}

// The first request of a line keeps the worlds that assumed an outcome that it shows
void RegulatorTracker::resolve(uint64_t serial, bool (*allowed)(int outcome, int token), int token) {
  auto found = pending_.find(serial);
  if (found == pending_.end()) return;
  Pending line = found->second;
  pending_.erase(found);

  std::vector<World> kept;
  for (const World& world : worlds_) {
    int outcome = world.outcome(serial);
    if (outcome == kNotAssumed || allowed(outcome, token)) kept.push_back(world);
  }

  // No world left means the request broke the decision, which the scoreboard reports
  if (!kept.empty()) worlds_.swap(kept);

  bool throttled = false, other = false;
  for (World& world : worlds_) {
    int outcome = world.outcome(serial);
    throttled |= outcome == kThrottled || outcome == kNotAssumed;
    other |= outcome != kThrottled;
    world.assumed.erase(std::remove_if(world.assumed.begin(), world.assumed.end(),
                                       [serial](const std::pair<uint64_t, int>& item) { return item.first == serial; }),
                        world.assumed.end());
  }
  if (line.event != SIZE_MAX) throttles_[line.partition][line.event].state = tri_of(throttled, other);
  tidy();
}

void RegulatorTracker::resolve_slice(uint64_t serial, int partition) {
  auto found = pending_.find(serial);
  if (found == pending_.end()) return;
  int token = (found->second.enabled >> partition) & 1 ? partition : kNoToken;
  resolve(serial, [](int outcome, int shown) { return outcome == shown; }, token);
}

// A redirected stash reaches memory after it took its token, so a memory write narrows nothing while a redirect
// is allowed
void RegulatorTracker::resolve_memory(uint64_t serial, bool redirected) {
  if (redirected)
    resolve(serial, [](int, int) { return true; }, 0);
  else
    resolve(serial, [](int outcome, int) { return outcome < 0; }, 0);
}

// READS

Tri RegulatorTracker::decide_read(uint64_t serial, uint64_t cycle, int partition, int lines, bool charge,
                                  const Bank& bank, bool window_open, uint64_t latest) {
  if (!bank.regulated(partition)) return Tri::kNo;
  const int16_t take = int16_t(charge ? lines : 0);
  bool throttled_yes = false, throttled_no = false;
  std::vector<World> kept;
  std::vector<int> outcomes;
  for (const World& world : worlds_) {
    if (world.low[partition] <= 0 || window_open) {
      World base = world;
      base.high[partition] = std::min<int16_t>(base.high[partition], 0);
      kept.push_back(base);
      outcomes.push_back(kThrottled);
      throttled_yes = true;
    }
    if (world.high[partition] > 0 || window_open) {
      World base = world;
      int16_t low = window_open ? std::min<int16_t>(base.low[partition], 1) : std::max<int16_t>(base.low[partition], 1);
      base.low[partition] = int16_t(std::max<int>(low - take, kTokenFloor));
      if (!window_open) base.high[partition] = int16_t(base.high[partition] - take);
      kept.push_back(base);
      outcomes.push_back(take ? partition : kNoToken);
      throttled_no = true;
    }
  }
  if (window_open) pinned_.push_back(Pin{partition, latest, int16_t(std::max(1 - take, kTokenFloor))});
  bool differ = false;
  for (int outcome : outcomes) differ |= outcome != outcomes[0];
  if (differ) open_decisions_++;
  for (size_t i = 0; i < kept.size(); i++)
    if (differ) kept[i].assumed.emplace_back(serial, outcomes[i]);
  worlds_.swap(kept);
  if (worlds_.empty()) worlds_.push_back(World());
  tidy();
  bool negative = !worlds_.empty();
  for (const World& world : worlds_) negative &= world.high[partition] < 0;
  negative_reads_ += negative;

  Tri throttled = tri_of(throttled_yes, throttled_no);
  if (throttled != Tri::kNo) throttled_lines_++;
  if (throttled == Tri::kYes) throttled_certain_++;
  size_t event = SIZE_MAX;
  if (throttled != Tri::kNo) {
    throttles_[partition].push_back(ThrottleEvent{cycle, throttled});
    event = throttles_[partition].size() - 1;
  }
  if (differ) {
    Pending& read = pending_[serial];
    read.enabled = 1u << partition;
    read.partition = partition;
    read.event = throttled == Tri::kMaybe ? event : SIZE_MAX;
  }
  return throttled;
}

void RegulatorTracker::resolve_read(uint64_t serial, bool took) {
  auto found = pending_.find(serial);
  if (found == pending_.end()) return;
  int partition = found->second.partition;
  if (took)
    resolve(serial, [](int outcome, int shown) { return outcome == shown; }, partition);
  else
    resolve(serial, [](int outcome, int shown) { return outcome != shown; }, partition);
}

// REGISTERS

// A read in access cycle a shows the state at the start of one of the cycles a-3 to a
bool RegulatorTracker::empty_allows(uint64_t cycle, uint32_t value) const {
  bool any = false;
  for (const Empty& entry : empty_history_) {
    if (entry.cycle + 3 < cycle || entry.cycle > cycle) continue;
    any = true;
    bool matches = true;
    for (int p = 0; p < kPartitions && matches; p++) {
      bool bit = (value >> p) & 1;
      matches = entry.state[p] == Tri::kMaybe || (entry.state[p] == Tri::kYes) == bit;
    }
    if (matches) return true;
  }
  return !any && value == 0;
}

std::string RegulatorTracker::describe_empty(uint64_t cycle) const {
  std::string text;
  for (const Empty& entry : empty_history_) {
    if (entry.cycle + 3 < cycle || entry.cycle > cycle) continue;
    uint32_t yes = 0, maybe = 0;
    for (int p = 0; p < kPartitions; p++) {
      yes |= uint32_t(entry.state[p] == Tri::kYes) << p;
      maybe |= uint32_t(entry.state[p] == Tri::kMaybe) << p;
    }
    char item[96];
    std::snprintf(item, sizeof(item), "%s0x%08x (either 0x%08x) at cycle %llu", text.empty() ? "" : ", ", yes, maybe,
                  (unsigned long long)entry.cycle);
    text += item;
  }
  return text.empty() ? "0" : text;
}

// An event from eight cycles before a clear to its cycle may count before or after it
void RegulatorTracker::throttle_range(int partition, uint64_t cycle, uint64_t* low, uint64_t* high) const {
  *low = *high = 0;
  bool cleared = throttle_cleared_[partition];
  uint64_t clear = throttle_clear_[partition];
  for (const ThrottleEvent& event : throttles_[partition]) {
    if (event.state == Tri::kNo || event.cycle > cycle) continue;
    if (!cleared || event.cycle + kShowLag >= clear) (*high)++;
    if (event.state == Tri::kYes && event.cycle + kShowLag <= cycle && (!cleared || event.cycle > clear)) (*low)++;
  }
  *low = std::min<uint64_t>(*low, reg::kThrottleCountMax);
  *high = std::min<uint64_t>(*high, reg::kThrottleCountMax);
}

void RegulatorTracker::throttle_clear(int partition, uint64_t cycle) {
  throttle_cleared_[partition] = true;
  throttle_clear_[partition] = cycle;
}

}  // namespace bss
