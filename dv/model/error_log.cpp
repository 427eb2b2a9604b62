#include "error_log.h"

#include <algorithm>
#include <cstring>

#include "report.h"

namespace bss {

namespace {

constexpr uint32_t kLostMax = 0xFFFF;

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

}  // namespace

bool ErrorLog::State::operator<(const State& other) const {
  if (level != other.level) return level < other.level;
  if (lost != other.lost) return lost < other.lost;
  if (next_line != other.next_line) return next_line < other.next_line;
  if (next_pop != other.next_pop) return next_pop < other.next_pop;
  return arisen < other.arisen;
}

bool ErrorLog::State::operator==(const State& other) const {
  return level == other.level && lost == other.lost && next_line == other.next_line && next_pop == other.next_pop &&
         arisen == other.arisen;
}

void ErrorLog::reset(uint64_t cycle) {
  states_.assign(1, State());
  lines_.clear();
  line_base_ = 0;
  pops_.clear();
  pop_base_ = 0;
  sides_.fill(SideSlot());
  clears_.clear();
  reads_.clear();
  history_.clear();
  history_.push_back(Summary{cycle, 0, 0, 0, 0});
  next_ = cycle + 1;
  overflow_ = false;
}

// ERRORS

size_t ErrorLog::line_error(uint64_t low, uint64_t high, Tri offered, bool resolved) {
  if (low < next_) {
    report().error("error log model: a line error of cycle %llu was reported after cycle %llu was stepped", ull(low),
                   ull(next_ - 1));
    overflow_ = true;
  }
  lines_.push_back(LineError{low, high, offered, resolved});
  return size_t(line_base_ + lines_.size() - 1);
}

void ErrorLog::resolve_line(size_t handle, Tri offered) {
  if (handle < line_base_ || handle - line_base_ >= lines_.size()) return;
  LineError& error = lines_[handle - line_base_];
  error.offered = offered;
  error.resolved = true;
}

uint64_t ErrorLog::first_unresolved_low() const {
  for (const LineError& error : lines_)
    if (!error.resolved) return error.low;
  return UINT64_MAX;
}

void ErrorLog::side_error(uint64_t cycle, bool optional) {
  side_window(cycle >= kSideEarly ? cycle - kSideEarly : 0, cycle + kSideLate, optional);
}

void ErrorLog::side_window(uint64_t low, uint64_t high, bool optional) {
  uint64_t cycle = low;
  if (low < next_) {
    report().error("error log model: an error of cycle %llu was reported after cycle %llu was stepped", ull(cycle),
                   ull(next_ - 1));
    overflow_ = true;
    return;
  }
  for (SideSlot& slot : sides_) {
    if (slot.count > 0 && slot.low == low && slot.high == high && slot.optional == optional && slot.count < 255) {
      slot.count++;
      return;
    }
  }
  for (SideSlot& slot : sides_) {
    if (slot.count == 0) {
      slot = SideSlot{low, high, 1, optional};
      return;
    }
  }
  report().error("error log model: more than %d cycles of slice and memory errors open at once in cycle %llu",
                 kSideSlots, ull(cycle));
  overflow_ = true;
}

// APB

void ErrorLog::pop(uint64_t cycle) { pops_.push_back(cycle); }

void ErrorLog::clear_lost(uint64_t cycle) { clears_.push_back(cycle); }

void ErrorLog::status_read(uint64_t cycle, uint32_t value) { reads_.push_back(Read{cycle, value}); }

// STEPPING

bool ErrorLog::in_clear_window(uint64_t cycle) const {
  for (uint64_t clear : clears_)
    if (clear <= cycle + kFree && cycle <= clear + kFree) return true;
  return false;
}

// Pops in order, each applied in one cycle from two before its access to two after it
void ErrorLog::branch_pops(uint64_t cycle, State state, std::vector<State>* out) const {
  int available = 0, forced = 0;
  for (uint64_t index = state.next_pop; index - pop_base_ < pops_.size(); index++) {
    uint64_t pop = pops_[size_t(index - pop_base_)];
    if (pop > cycle + kFree) break;
    available++;
    if (pop + kFree <= cycle) forced = available;
  }
  for (int applied = 0; applied <= available; applied++) {
    if (applied >= forced) out->push_back(state);
    state.level = std::max(0, state.level - 1);
    state.next_pop++;
  }
}

// At most one line is decided per cycle, and line errors arise in acceptance order
void ErrorLog::branch_lines(uint64_t cycle, const State& state, std::vector<State>* out) const {
  uint64_t index = state.next_line;
  bool have = index - line_base_ < lines_.size();
  const LineError* error = have ? &lines_[size_t(index - line_base_)] : nullptr;
  if (!error || error->low > cycle) {
    branch_sides(cycle, state, 0, 0, out);
    return;
  }
  if (cycle < error->high) branch_sides(cycle, state, 0, 0, out);
  State next = state;
  next.next_line++;
  if (error->offered != Tri::kNo) branch_sides(cycle, next, 0, 1, out);
  if (error->offered != Tri::kYes) branch_sides(cycle, next, 0, 0, out);
}

void ErrorLog::branch_sides(uint64_t cycle, const State& state, int slot, int errors, std::vector<State>* out) const {
  if (slot == kSideSlots) {
    land(cycle, state, errors, out);
    return;
  }
  const SideSlot& side = sides_[size_t(slot)];
  if (side.count == 0 || side.low > cycle || side.high < cycle) {
    branch_sides(cycle, state, slot + 1, errors, out);
    return;
  }
  int remaining = side.count - state.arisen[size_t(slot)];
  int forced = cycle == side.high && !side.optional ? remaining : 0;
  for (int now = forced; now <= remaining; now++) {
    State next = state;
    next.arisen[size_t(slot)] = uint8_t(next.arisen[size_t(slot)] + now);
    branch_sides(cycle, next, slot + 1, errors + now, out);
  }
}

// One error of the cycle is logged when there is room, and the others add to LOST
void ErrorLog::land(uint64_t cycle, State state, int errors, std::vector<State>* out) const {
  if (errors == 0) {
    out->push_back(state);
    return;
  }
  int lost = errors;
  if (state.level < kErrlogDepth) {
    state.level++;
    lost--;
  }
  bool either = lost > 0 && in_clear_window(cycle);
  if (either) losses_at_clears_++;
  int least = either ? 0 : lost;
  for (int counted = least; counted <= lost; counted++) {
    State next = state;
    next.lost = std::min<uint32_t>(kLostMax, next.lost + uint32_t(counted));
    out->push_back(next);
  }
}

void ErrorLog::step(uint64_t cycle) {
  // A clear wipes every loss before two cycles ahead of its access
  bool wipe = false;
  for (uint64_t clear : clears_) wipe |= clear == cycle + kFree;

  std::vector<State> next;
  std::vector<State> popped;
  for (State state : states_) {
    if (wipe) state.lost = 0;
    popped.clear();
    branch_pops(cycle, state, &popped);
    for (const State& each : popped) branch_lines(cycle, each, &next);
  }

  // Side errors whose window ends here have arisen in every state
  for (int slot = 0; slot < kSideSlots; slot++) {
    if (sides_[size_t(slot)].count == 0 || sides_[size_t(slot)].high != cycle) continue;
    sides_[size_t(slot)].count = 0;
    for (State& state : next) state.arisen[size_t(slot)] = 0;
  }
  std::sort(next.begin(), next.end());
  next.erase(std::unique(next.begin(), next.end()), next.end());
  states_.swap(next);
  widest_ = std::max(widest_, states_.size());
  if (states_.size() > kStateLimit && !overflow_) {
    report().error("error log model: %zu states in cycle %llu, so LEVEL and LOST can no longer be checked",
                   states_.size(), ull(cycle));
    overflow_ = true;
  }
  if (overflow_ && states_.size() > kStateLimit) states_.resize(kStateLimit);

  // Drop what no state can still use
  uint64_t lowest_line = UINT64_MAX, lowest_pop = UINT64_MAX;
  for (const State& state : states_) {
    lowest_line = std::min(lowest_line, state.next_line);
    lowest_pop = std::min(lowest_pop, state.next_pop);
  }
  while (!lines_.empty() && line_base_ < lowest_line) {
    lines_.pop_front();
    line_base_++;
  }
  while (!pops_.empty() && pop_base_ < lowest_pop) {
    pops_.pop_front();
    pop_base_++;
  }
  while (!clears_.empty() && clears_.front() + kFree < cycle) clears_.pop_front();

  Summary summary{cycle, kErrlogDepth, 0, kLostMax, 0};
  for (const State& state : states_) {
    summary.level_low = std::min(summary.level_low, state.level);
    summary.level_high = std::max(summary.level_high, state.level);
    summary.lost_low = std::min(summary.lost_low, state.lost);
    summary.lost_high = std::max(summary.lost_high, state.lost);
  }
  history_.push_back(summary);
  while (history_.size() > 40) history_.pop_front();
}

void ErrorLog::advance(uint64_t last) {
  while (next_ <= last) {
    step(next_);
    next_++;
    check_reads();
  }
}

// A read shows the log as it stood at the end of a cycle from eight before its access to two after it
void ErrorLog::check_reads() {
  while (!reads_.empty() && reads_.front().cycle + kFree < next_) {
    Read read = reads_.front();
    reads_.pop_front();
    int level_low = kErrlogDepth, level_high = 0;
    uint32_t lost_low = kLostMax, lost_high = 0;
    bool any = false;
    for (const Summary& summary : history_) {
      if (summary.cycle + kShowLag < read.cycle || summary.cycle > read.cycle + kFree) continue;
      any = true;
      level_low = std::min(level_low, summary.level_low);
      level_high = std::max(level_high, summary.level_high);
      lost_low = std::min(lost_low, summary.lost_low);
      lost_high = std::max(lost_high, summary.lost_high);
    }
    int level = int(read.value & 0x1F);
    uint32_t lost = read.value >> 16;
    if (!any) {
      report().error("error log model: no state kept for the ERRLOG_STATUS read in cycle %llu", ull(read.cycle));
      continue;
    }
    reads_checked_++;
    if (level_low == level_high && lost_low == lost_high) reads_exact_++;
    if (lost) lost_reads_++;
    if (overflow_) continue;
    if (level < level_low || level > level_high || lost < lost_low || lost > lost_high) {
      int64_t seen = -1;
      for (const Summary& summary : history_)
        if (level >= summary.level_low && level <= summary.level_high && lost >= summary.lost_low &&
            lost <= summary.lost_high)
          seen = int64_t(summary.cycle);
      report().error("ERRLOG_STATUS in cycle %llu: LEVEL %d and LOST %u, expected LEVEL %d to %d and LOST %u to %u "
                     "(the state at the end of cycle %lld)",
                     ull(read.cycle), level, lost, level_low, level_high, lost_low, lost_high, (long long)seen);
    }
  }
}

}  // namespace bss
