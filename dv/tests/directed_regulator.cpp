#include <algorithm>
#include <unordered_map>
#include <vector>

#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr uint64_t kLineBase = 0x300000;
constexpr int kDecisionDelay = 4;  // a line is decided four cycles after its W handshake

// TABLES
// Tag 64 + 16p + s stashes on slice s in partition p, for partitions 0 to 15
int part_tag(int partition, int slice) { return 64 + 16 * partition + slice; }

Bank regulated_bank() {
  Bank bank = steering_bank();
  for (int p = 0; p < 16; p++)
    for (int s = 0; s < kSlices; s++) bank.tag[part_tag(p, s)] = stash_entry(s, p);
  return bank;
}

Bank donor_bank(int donor) {
  Bank bank = regulated_bank();
  bank.mode = kSteerTph | (1u << 4) | (uint32_t(donor) << 8);
  return bank;
}

// Loads a bank into the shadow, commits it and copies it into the other bank; returns the commit cycle
uint64_t configure_at(Bench& bench, const Bank& bank) {
  bench.wait_unlocked();
  bench.load_shadow(bank);
  uint64_t cycle = bench.commit();
  bench.wait_unlocked();
  bench.load_shadow(bank);
  return cycle;
}

// Commits a bank without copying it, under whatever traffic is running
uint64_t switch_to(Bench& bench, const Bank& bank) {
  bench.wait_unlocked();
  bench.load_shadow(bank);
  return bench.commit();
}

// TRAFFIC
struct Sent {
  uint64_t serial;
  int partition;
  uint64_t line_addr;
};

// Single-line writes to random slices, each line to a new address, fed from the port watch
class Traffic {
 public:
  Traffic(Bench& bench, Watch& watch) : bench_(bench), watch_(watch) {
    watch.each_cycle = [this](uint64_t) { feed(); };
  }
  ~Traffic() { watch_.each_cycle = nullptr; }

  std::vector<int> partitions;  // drawn uniformly, so a repeated partition gets a larger share
  size_t depth = 4;
  bool on = false;
  std::vector<Sent> sent;

  // One INCR burst of consecutive lines in one partition, on one slice or each on a random one
  void send(int partition, int beats = 1, int slice = -1) {
    if (next_line_ % 64 + uint64_t(beats) > 64) next_line_ = (next_line_ | 63) + 1;
    int chosen = slice >= 0 ? slice : int(bench_.rng.range(0, kSlices - 1));
    BurstRequest burst = line_burst(uint8_t(bench_.rng.range(0, 255)), next_line_, part_tag(partition, chosen), beats);
    uint64_t serial = bench_.upstream().next_serial();
    for (int beat = 0; beat < beats; beat++)
      sent.push_back(Sent{serial + uint64_t(beat), partition, next_line_ + uint64_t(beat)});
    next_line_ += uint64_t(beats);
    bench_.send(burst);
  }

  // Back-to-back lines, in bursts of up to 16
  void send_lines(int partition, int lines, int slice = -1) {
    while (lines > 0) {
      int beats = std::min(lines, 16);
      send(partition, beats, slice);
      lines -= beats;
    }
  }

 private:
  void feed() {
    while (on && !partitions.empty() && bench_.upstream().queued_bursts() < depth) send(bench_.rng.pick(partitions));
  }

  Bench& bench_;
  Watch& watch_;
  uint64_t next_line_ = kLineBase;
};

// OUTCOMES
struct Landed {
  uint64_t accept_cycle;
  uint64_t land_cycle;
  int epoch;
  bool stashed;
  int partition;  // partition on the slice request, -1 for memory
};

class Outcomes {
 public:
  Outcomes(Bench& bench, const Watch& watch, const Traffic& traffic) {
    std::unordered_map<uint64_t, int> request_partition;
    for (int s = 0; s < kSlices; s++)
      for (const Watch::SliceRequest& request : watch.requests[s])
        request_partition[request.line_addr] = request.partition;
    for (const Sent& sent : traffic.sent) {
      const LineRecord& record = history(bench, sent.serial);
      Landed line;
      line.accept_cycle = record.accept_cycle;
      line.land_cycle = record.land_cycle;
      line.epoch = record.epoch;
      line.stashed = record.channel >= 0 && record.channel != kMemoryChannel;
      auto found = request_partition.find(sent.line_addr);
      line.partition = line.stashed && found != request_partition.end() ? found->second : -1;
      lines_.emplace_back(sent.partition, line);
    }
  }

  // Lines sent to one partition and accepted in cycles from..to, in acceptance order
  std::vector<Landed> of(int partition, uint64_t from = 0, uint64_t to = kNever) const {
    std::vector<Landed> result;
    for (const auto& entry : lines_)
      if (entry.first == partition && entry.second.accept_cycle >= from && entry.second.accept_cycle <= to)
        result.push_back(entry.second);
    std::sort(result.begin(), result.end(),
              [](const Landed& a, const Landed& b) { return a.accept_cycle < b.accept_cycle; });
    return result;
  }

  // Acceptance cycles of every line stashed in the given partition, whichever partition it was sent to
  std::vector<uint64_t> stashed_in(int partition, uint64_t from = 0, uint64_t to = kNever) const {
    std::vector<uint64_t> cycles;
    for (const auto& entry : lines_)
      if (entry.second.partition == partition && entry.second.accept_cycle >= from && entry.second.accept_cycle <= to)
        cycles.push_back(entry.second.accept_cycle);
    std::sort(cycles.begin(), cycles.end());
    return cycles;
  }

 private:
  std::vector<std::pair<int, Landed>> lines_;
};

int count_stashed(const std::vector<Landed>& lines) {
  int count = 0;
  for (const Landed& line : lines) count += line.stashed;
  return count;
}

// Lines that landed by the given cycle. A commit may redirect older stashes that wait behind a line on another
// channel, so a line of an unregulated partition can reach memory unthrottled only after the next commit.
std::vector<Landed> landed_by(std::vector<Landed> lines, uint64_t cycle) {
  auto late = [cycle](const Landed& line) { return line.land_cycle > cycle; };
  lines.erase(std::remove_if(lines.begin(), lines.end(), late), lines.end());
  return lines;
}

std::vector<uint64_t> stash_cycles(const std::vector<Landed>& lines) {
  std::vector<uint64_t> cycles;
  for (const Landed& line : lines)
    if (line.stashed) cycles.push_back(line.accept_cycle);
  return cycles;
}

// BUCKET BOUND
// Between the decisions of two stashes of one bucket, the bucket holds at most BURST tokens at the start and
// gains RATE at each refill, of which n cycles hold at most n / PERIOD + 1. Valid while the settings stand.
void check_bucket(const std::vector<uint64_t>& accepts, int rate, int burst, int period, const char* what) {
  uint64_t cycles = uint64_t(std::max(period, 1));
  for (size_t i = 0; i < accepts.size(); i++)
    for (size_t j = i + 1; j < accepts.size(); j++) {
      uint64_t refills = (accepts[j] - accepts[i]) / cycles + 1;
      uint64_t allowed = uint64_t(burst) + uint64_t(rate) * refills;
      if (j - i + 1 > allowed) {
        report().error("%s: %zu stashes accepted in cycles %llu to %llu, the bucket allows %llu (RATE %d, BURST %d, "
                       "PERIOD %d)",
                       what, j - i + 1, ull(accepts[i]), ull(accepts[j]), ull(allowed), rate, burst, period);
        return;
      }
    }
}

// COUNTERS
struct Counts {
  uint32_t stash = 0;
  uint32_t fallback = 0;
  uint32_t throttle = 0;

  Counts operator-(const Counts& other) const {
    return Counts{stash - other.stash, fallback - other.fallback, throttle - other.throttle};
  }
};

Counts read_counts(Bench& bench, int partition) {
  Counts counts;
  counts.stash = bench.read(reg::stash_count(partition));
  counts.fallback = bench.read(reg::fallback_count(partition));
  counts.throttle = bench.read(reg::throttle_count(partition));
  return counts;
}

void show(const char* what, int partition, int lines, const Counts& counts) {
  report().info("%s: partition %d, %d lines, STASH_COUNT %u, FALLBACK_COUNT %u, THROTTLE_COUNT %u", what, partition,
                lines, counts.stash, counts.fallback, counts.throttle);
}

// Every line of an unregulated partition with ample credit is stashed
void expect_unthrottled(const char* what, int partition, int lines, const Counts& counts) {
  show(what, partition, lines, counts);
  check(counts.stash == uint32_t(lines) && counts.fallback == 0 && counts.throttle == 0,
        "%s: partition %d sent %d lines, STASH_COUNT %u FALLBACK_COUNT %u THROTTLE_COUNT %u", what, partition, lines,
        counts.stash, counts.fallback, counts.throttle);
}

// A regulated partition with ample credit: every line that did not stash was throttled
void expect_throttled(const char* what, int partition, int lines, int stashed, const Counts& counts) {
  show(what, partition, lines, counts);
  check(counts.stash == uint32_t(stashed), "%s: partition %d has %d lines on slices, STASH_COUNT %u", what, partition,
        stashed, counts.stash);
  check(counts.stash + counts.fallback == uint32_t(lines), "%s: partition %d sent %d lines, STASH_COUNT %u and "
        "FALLBACK_COUNT %u", what, partition, lines, counts.stash, counts.fallback);
  check(counts.throttle == counts.fallback, "%s: partition %d THROTTLE_COUNT %u differs from FALLBACK_COUNT %u", what,
        partition, counts.throttle, counts.fallback);
}

uint32_t empty_bits(Bench& bench) { return bench.read(reg::kRegulatorEmpty); }

void expect_read(Bench& bench, uint16_t addr, uint32_t expected, const char* what) {
  uint32_t value = bench.read(addr);
  check(value == expected, "%s: 0x%04x reads 0x%08x, expected 0x%08x", what, addr, value, expected);
}

// Idle for the given cycles with a STATUS read now and then, which the watchdog counts as progress
void idle(Bench& bench, uint64_t cycles) {
  for (uint64_t done = 0; done < cycles; done += 500) {
    bench.step(std::min<uint64_t>(500, cycles - done));
    bench.status();
  }
}

// Sends lines back to back and waits until they have landed
void send_and_settle(Bench& bench, Traffic& traffic, int partition, int lines) {
  traffic.send_lines(partition, lines);
  settle(bench);
}

}  // namespace

// One regulated partition under 20,000 cycles of steady traffic, beside an unregulated and a loosely
// regulated partition
BSS_TEST(reg_one_partition) {
  begin(bench, "reg_one_partition", 200000);
  bench.start();
  Watch watch(bench);
  constexpr int kPart = 2;
  constexpr int kPeriod = 100;
  constexpr int kRate = 10;
  constexpr int kBurst = 32;
  constexpr uint64_t kCycles = 20000;

  Bank bank = regulated_bank();
  bank.set_refill_period(kPeriod);
  bank.set_regulator(kPart, true, kRate, kBurst);
  bank.set_regulator(4, true, 200, 400);
  configure_at(bench, bank);

  Traffic traffic(bench, watch);
  traffic.partitions = {1, 1, kPart, kPart, kPart, 3, 3, 4, 4, 1};
  traffic.on = true;
  bench.step(kCycles);
  traffic.on = false;
  settle(bench);

  Outcomes outcomes(bench, watch, traffic);
  for (int p : {1, 3, 4}) expect_unthrottled("steady stream", p, int(outcomes.of(p).size()), read_counts(bench, p));

  // Regulated partition
  std::vector<Landed> lines = outcomes.of(kPart);
  int stashed = count_stashed(lines);
  Counts counts = read_counts(bench, kPart);
  expect_throttled("steady stream", kPart, int(lines.size()), stashed, counts);
  check(counts.throttle > 0, "no line of partition %d was throttled", kPart);
  check_bucket(stash_cycles(lines), kRate, kBurst, kPeriod, "steady stream");

  // Total against the refills over the stream, which found the bucket full
  uint64_t span = lines.empty() ? 0 : lines.back().accept_cycle - lines.front().accept_cycle;
  int64_t periods = int64_t(span) / kPeriod;
  int64_t expected = kBurst + kRate * periods;
  report().info("%d of %zu lines stashed over %lld refill periods, RATE x periods + BURST = %lld", stashed,
                lines.size(), (long long)periods, (long long)expected);
  check(stashed <= expected + kRate && stashed >= expected - kBurst - kRate,
        "%d stashes over %lld periods, expected within BURST of %lld", stashed, (long long)periods,
        (long long)expected);
  expect_read(bench, reg::kRegulatorEmpty, 0, "REGULATOR_EMPTY long after the stream");
  verdict("reg_one_partition");
}

// R25: DONOR mode with a throttled partition and an unregulated donor. Throttled lines go to memory.
BSS_TEST(reg_donor_unregulated) {
  begin(bench, "reg_donor_unregulated", 200000);
  bench.start();
  Watch watch(bench);
  constexpr int kPart = 4;
  constexpr int kDonor = 9;
  constexpr int kPeriod = 200;
  constexpr int kRate = 4;
  constexpr int kBurst = 8;

  Bank bank = donor_bank(kDonor);
  bank.set_refill_period(kPeriod);
  bank.set_regulator(kPart, true, kRate, kBurst);
  configure_at(bench, bank);

  // Ample credit: nothing may reach the donor
  Traffic traffic(bench, watch);
  traffic.partitions = {kPart, kPart, 1};
  traffic.on = true;
  bench.step(3000);
  traffic.on = false;
  settle(bench);
  uint64_t phase_end = bench.cycle();
  Outcomes first(bench, watch, traffic);
  std::vector<Landed> lines = first.of(kPart);
  Counts counts = read_counts(bench, kPart);
  expect_throttled("ample credit", kPart, int(lines.size()), count_stashed(lines), counts);
  check(counts.throttle > 0, "no line of partition %d was throttled", kPart);
  Counts donor = read_counts(bench, kDonor);
  check(donor.stash == 0 && donor.fallback == 0 && donor.throttle == 0,
        "the donor took lines while the partition had credit: STASH_COUNT %u FALLBACK_COUNT %u THROTTLE_COUNT %u",
        donor.stash, donor.fallback, donor.throttle);
  check(first.stashed_in(kDonor).empty(), "%zu slice requests in the donor partition", first.stashed_in(kDonor).size());
  check_bucket(first.stashed_in(kPart), kRate, kBurst, kPeriod, "ample credit");

  // One held credit per slice, so lines with tokens spill into the donor and throttled lines still go to memory
  for (SliceModel& slice : bench.slices.slice) slice.config.hold_credits = true;
  bank.part_limit[kPart] = 1;
  configure_at(bench, bank);
  Counts before = read_counts(bench, kPart);
  Counts donor_before = read_counts(bench, kDonor);
  traffic.on = true;
  bench.step(3000);
  traffic.on = false;
  settle(bench);
  Outcomes second(bench, watch, traffic);
  lines = second.of(kPart, phase_end);
  Counts spent = read_counts(bench, kPart) - before;
  Counts donor_spent = read_counts(bench, kDonor) - donor_before;
  show("held credits", kPart, int(lines.size()), spent);
  show("held credits, donor", kDonor, 0, donor_spent);
  check(spent.stash + donor_spent.stash + spent.fallback == uint32_t(lines.size()),
        "partition %d sent %zu lines, STASH_COUNT %u, donor STASH_COUNT %u, FALLBACK_COUNT %u", kPart, lines.size(),
        spent.stash, donor_spent.stash, spent.fallback);
  check(spent.fallback == spent.throttle, "the unregulated donor has ample credit, so every line sent to memory must "
        "have been throttled: FALLBACK_COUNT %u, THROTTLE_COUNT %u", spent.fallback, spent.throttle);
  check(spent.throttle > 0 && donor_spent.stash > 0, "the test reached no throttle (%u) or no donor stash (%u)",
        spent.throttle, donor_spent.stash);
  check(donor_spent.throttle == 0 && donor_spent.fallback == 0, "donor THROTTLE_COUNT %u FALLBACK_COUNT %u",
        donor_spent.throttle, donor_spent.fallback);
  check(spent.stash <= kSlices, "%u stashes in partition %d with one held credit per slice", spent.stash, kPart);
  check_bucket(second.stashed_in(kPart, phase_end), kRate, kBurst, kPeriod, "held credits");
  for (SliceModel& slice : bench.slices.slice) slice.release_credits();
  verdict("reg_donor_unregulated");
}

// R25: a regulated donor takes credit-refused lines only while it has tokens, shared with its own lines
BSS_TEST(reg_donor_regulated) {
  begin(bench, "reg_donor_regulated", 200000);
  bench.start();
  Watch watch(bench);
  constexpr int kPart = 4;
  constexpr int kDonor = 9;
  constexpr int kPeriod = 300;
  constexpr int kRate = 2;
  constexpr int kBurst = 3;

  Bank bank = donor_bank(kDonor);
  bank.set_refill_period(kPeriod);
  bank.part_limit[kPart] = 1;
  bank.set_regulator(kDonor, true, kRate, kBurst);
  bank.set_regulator(kPart, true, 1000, 2000);
  uint64_t commit = configure_at(bench, bank);
  for (SliceModel& slice : bench.slices.slice) slice.config.hold_credits = true;

  Traffic traffic(bench, watch);
  traffic.partitions = {kPart, kPart, kPart, kDonor, 1};
  traffic.on = true;
  bench.step(4000);
  traffic.on = false;
  settle(bench);

  Outcomes outcomes(bench, watch, traffic);
  std::vector<Landed> lines = outcomes.of(kPart);
  std::vector<Landed> own = outcomes.of(kDonor);
  Counts counts = read_counts(bench, kPart);
  Counts donor = read_counts(bench, kDonor);
  show("regulated donor", kPart, int(lines.size()), counts);
  show("regulated donor", kDonor, int(own.size()), donor);
  expect_unthrottled("regulated donor", 1, int(outcomes.of(1).size()), read_counts(bench, 1));

  // One held credit per slice in the partition, the rest by the donor's tokens or memory
  check(counts.stash <= uint32_t(kSlices), "STASH_COUNT %u of partition %d with one held credit per slice",
        counts.stash, kPart);
  check(counts.throttle == 0, "partition %d is regulated far above its traffic, THROTTLE_COUNT %u", kPart,
        counts.throttle);
  check(counts.stash + counts.fallback + uint32_t(outcomes.stashed_in(kDonor).size()) - uint32_t(count_stashed(own)) ==
            uint32_t(lines.size()),
        "partition %d: %zu lines, STASH_COUNT %u, FALLBACK_COUNT %u, %zu donor stashes of which %d its own", kPart,
        lines.size(), counts.stash, counts.fallback, outcomes.stashed_in(kDonor).size(), count_stashed(own));
  check(counts.fallback > 0, "no line of partition %d was refused by the donor's regulator", kPart);

  // The donor's own lines are throttled, and lines it refuses count in no THROTTLE_COUNT of theirs
  check(donor.stash == uint32_t(outcomes.stashed_in(kDonor).size()), "donor STASH_COUNT %u, %zu donor stashes seen",
        donor.stash, outcomes.stashed_in(kDonor).size());
  check(donor.throttle == donor.fallback && donor.throttle == uint32_t(own.size() - size_t(count_stashed(own))),
        "donor's own lines: %zu sent, %d stashed, FALLBACK_COUNT %u THROTTLE_COUNT %u", own.size(), count_stashed(own),
        donor.fallback, donor.throttle);

  // One bucket for both
  std::vector<uint64_t> donor_stashes = outcomes.stashed_in(kDonor);
  check_bucket(donor_stashes, kRate, kBurst, kPeriod, "donor bucket");
  uint64_t end = donor_stashes.empty() ? commit : donor_stashes.back() + kDecisionDelay;
  int64_t allowed = kBurst + kRate * (int64_t(end - commit) / kPeriod + 1);
  check(int64_t(donor_stashes.size()) <= allowed, "%zu donor stashes, the bucket allows %lld", donor_stashes.size(),
        (long long)allowed);
  report().info("%zu stashes in the donor, at most %lld allowed", donor_stashes.size(), (long long)allowed);
  for (SliceModel& slice : bench.slices.slice) slice.release_credits();
  verdict("reg_donor_regulated");
}

// R24: commits that change REFILL_PERIOD, RATE, BURST and the enables while both epochs are in the pipeline
BSS_TEST(reg_commit_switch) {
  begin(bench, "reg_commit_switch", 400000);
  bench.start();
  Watch watch(bench);

  Bank slow = regulated_bank();
  slow.set_refill_period(1000);
  slow.set_regulator(2, true, 10, 30);
  slow.set_regulator(3, true, 5, 10);
  slow.set_regulator(6, true, 20, 40);
  Bank fast = slow;
  fast.set_refill_period(100);
  fast.set_regulator(2, true, 5, 20);
  fast.set_regulator(3, false, 5, 10);
  fast.set_regulator(5, true, 3, 6);

  uint64_t start = configure_at(bench, slow);
  Traffic traffic(bench, watch);
  traffic.partitions = {1, 2, 2, 3, 3, 5, 5, 6};
  traffic.on = true;

  // Slow to fast with the period counter near 500, well past the new period
  bench.load_shadow(fast);
  step_to(bench, start + 2500 - 2);
  uint64_t to_fast = bench.commit();
  int fast_bank = bench.model.active_bank();
  bench.step(1500);

  // Back to slow, which turns partition 3 on again and partition 5 off
  uint64_t to_slow = switch_to(bench, slow);
  int slow_bank = bench.model.active_bank();
  bench.step(1500);
  uint64_t slow_end = bench.cycle();

  // Random settings every few hundred cycles
  for (int round = 0; round < 8; round++) {
    Bank next = slow;
    static const int kPeriods[] = {0, 1, 7, 100, 1000};
    next.set_refill_period(kPeriods[bench.rng.range(0, 4)]);
    for (int p : {2, 3, 5, 6})
      next.set_regulator(p, bench.rng.chance(0.7), int(bench.rng.range(0, 40)), int(bench.rng.range(0, 60)));
    switch_to(bench, next);
    bench.step(uint64_t(bench.rng.range(150, 600)));
  }
  traffic.on = false;
  settle(bench);
  report().info("commits in cycles %llu (slow to fast) and %llu (fast to slow)", ull(to_fast), ull(to_slow));

  Outcomes outcomes(bench, watch, traffic);
  auto in_epoch = [](std::vector<Landed> lines, int epoch) {
    lines.erase(std::remove_if(lines.begin(), lines.end(), [epoch](const Landed& line) { return line.epoch != epoch; }),
                lines.end());
    return lines;
  };

  // Fast epoch: partition 5 turned on with a full bucket, partition 3 off, partition 2 clamped to 20
  std::vector<Landed> part5 = in_epoch(outcomes.of(5, to_fast + 1, to_slow), fast_bank);
  std::vector<Landed> part3 = in_epoch(outcomes.of(3, to_fast + 1, to_slow), fast_bank);
  std::vector<Landed> part2 = in_epoch(outcomes.of(2, to_fast + 1, to_slow), fast_bank);
  for (size_t i = 0; i < part5.size() && i < 6; i++)
    check(part5[i].stashed || part5[i].land_cycle > to_slow,
          "fast epoch: line %zu of partition 5, turned on with BURST 6, accepted in cycle %llu went to memory", i,
          ull(part5[i].accept_cycle));
  std::vector<Landed> final3 = landed_by(part3, to_slow);
  check(count_stashed(final3) == int(final3.size()), "fast epoch: %d of %zu lines of unregulated partition 3 that "
        "landed before the next commit stashed", count_stashed(final3), final3.size());
  check_bucket(stash_cycles(part2), 5, 20, 100, "fast epoch, partition 2");
  check_bucket(stash_cycles(part5), 3, 6, 100, "fast epoch, partition 5");
  int fast_stashes = count_stashed(part2);
  int64_t fast_floor = 5 * (int64_t(to_slow - to_fast) / 100 - 2);
  report().info("fast epoch: partition 2 stashed %d of %zu lines, at least %lld expected at RATE 5 per 100 cycles",
                fast_stashes, part2.size(), (long long)fast_floor);
  check(fast_stashes >= fast_floor, "fast epoch: partition 2 stashed %d lines, fewer than %lld, so the shorter period "
        "did not take effect", fast_stashes, (long long)fast_floor);

  // Slow epoch again: partition 3 turned on with a full bucket, partition 5 off
  std::vector<Landed> again3 = in_epoch(outcomes.of(3, to_slow + 1, slow_end), slow_bank);
  std::vector<Landed> again5 = in_epoch(outcomes.of(5, to_slow + 1, slow_end), slow_bank);
  for (size_t i = 0; i < again3.size() && i < 10; i++)
    check(again3[i].stashed || again3[i].land_cycle > slow_end,
          "slow epoch: line %zu of partition 3, turned on with BURST 10, accepted in cycle %llu went to memory", i,
          ull(again3[i].accept_cycle));
  std::vector<Landed> final5 = landed_by(again5, slow_end);
  check(count_stashed(final5) == int(final5.size()), "slow epoch: %d of %zu lines of unregulated partition 5 that "
        "landed before the next commit stashed", count_stashed(final5), final5.size());
  check_bucket(stash_cycles(in_epoch(outcomes.of(2, to_slow + 1, slow_end), slow_bank)), 10, 30, 1000,
               "slow epoch, partition 2");

  // Both epochs met in the pipeline at each of the two commits
  for (uint64_t commit : {to_fast, to_slow}) {
    bool old_epoch = false;
    bool new_epoch = false;
    for (uint64_t w : watch.w_cycles) {
      old_epoch |= w + 3 >= commit && w <= commit;
      new_epoch |= w > commit && w <= commit + 4;
    }
    check(old_epoch && new_epoch, "commit in cycle %llu: lines of the old epoch in the pipeline %d, of the new %d",
          ull(commit), old_epoch, new_epoch);
  }
  verdict("reg_commit_switch");
}

// R26: a commit lowers BURST from 4095 to 16 with REFILL_PERIOD 65535 and a full bucket
BSS_TEST(reg_lower_burst) {
  begin(bench, "reg_lower_burst", 200000);
  bench.start();
  Watch watch(bench);
  Traffic traffic(bench, watch);
  constexpr int kPart = 2;

  Bank full = regulated_bank();
  full.set_refill_period(65535);
  full.set_regulator(kPart, true, 4095, 4095);
  Bank low = full;
  low.set_regulator(kPart, true, 1, 16);
  configure_at(bench, full);

  // A full bucket takes 100 lines without a throttle
  Counts before = read_counts(bench, kPart);
  send_and_settle(bench, traffic, kPart, 100);
  Counts spent = read_counts(bench, kPart) - before;
  check(spent.stash == 100 && spent.throttle == 0, "full bucket: 100 lines, STASH_COUNT %u THROTTLE_COUNT %u",
        spent.stash, spent.throttle);

  // Lowered to 16: at most 16 more before the next refill, 65535 cycles away
  switch_to(bench, low);
  bench.step(8);
  before = read_counts(bench, kPart);
  send_and_settle(bench, traffic, kPart, 200);
  spent = read_counts(bench, kPart) - before;
  show("BURST lowered to 16", kPart, 200, spent);
  check(spent.stash == 16 && spent.throttle == 184 && spent.fallback == 184,
        "BURST lowered to 16: 200 lines, STASH_COUNT %u THROTTLE_COUNT %u FALLBACK_COUNT %u, expected 16, 184, 184",
        spent.stash, spent.throttle, spent.fallback);
  expect_read(bench, reg::kRegulatorEmpty, 1u << kPart, "REGULATOR_EMPTY with the partition drained");

  // Raising BURST again adds no token, because a switch only limits a count that stays enabled
  switch_to(bench, full);
  bench.step(8);
  before = read_counts(bench, kPart);
  send_and_settle(bench, traffic, kPart, 20);
  spent = read_counts(bench, kPart) - before;
  check(spent.stash == 0 && spent.throttle == 20, "BURST raised on an empty bucket: STASH_COUNT %u THROTTLE_COUNT %u",
        spent.stash, spent.throttle);

  // Under traffic: refill by a turn-off and turn-on, then lower BURST while lines stream
  Bank off = full;
  off.set_regulator(kPart, false, 4095, 4095);
  switch_to(bench, off);
  configure_at(bench, full);
  traffic.partitions = {1, kPart, kPart};
  traffic.on = true;
  bench.step(300);
  uint64_t lowered = switch_to(bench, low);
  int low_bank = bench.model.active_bank();
  bench.step(600);
  traffic.on = false;
  settle(bench);
  Outcomes outcomes(bench, watch, traffic);
  std::vector<Landed> after = outcomes.of(kPart, lowered + 1);
  int stashed = 0;
  int in_low = 0;
  for (const Landed& line : after)
    if (line.epoch == low_bank) {
      in_low++;
      stashed += line.stashed;
    }
  report().info("BURST lowered under traffic in cycle %llu: %d of %d new-epoch lines stashed", ull(lowered), stashed,
                in_low);
  check(in_low > 16 && stashed == 16, "BURST lowered to 16 under traffic with a nearly full bucket: %d of %d new-epoch "
        "lines stashed, expected 16", stashed, in_low);
  verdict("reg_lower_burst");
}

// R26: a partition turned on by a commit starts with a full bucket, every time it is turned on
BSS_TEST(reg_turn_on) {
  begin(bench, "reg_turn_on", 200000);
  bench.start();
  Watch watch(bench);
  Traffic traffic(bench, watch);
  constexpr int kPart = 2;

  Bank off = regulated_bank();
  off.set_refill_period(65535);
  off.set_regulator(3, true, 0, 0);
  Bank on = off;
  on.set_regulator(kPart, true, 1, 10);
  configure_at(bench, off);

  struct Step {
    const Bank* bank;
    int lines;
    int stashed;
    const char* what;
  };
  const Step steps[] = {
      {&off, 30, 30, "off"},
      {&on, 40, 10, "turned on with BURST 10"},
      {&off, 20, 20, "turned off with an empty bucket"},
      {&on, 40, 10, "turned on again"},
  };
  for (const Step& step : steps) {
    switch_to(bench, *step.bank);
    bench.step(8);
    Counts before = read_counts(bench, kPart);
    send_and_settle(bench, traffic, kPart, step.lines);
    Counts spent = read_counts(bench, kPart) - before;
    show(step.what, kPart, step.lines, spent);
    check(spent.stash == uint32_t(step.stashed) && spent.throttle == uint32_t(step.lines - step.stashed),
          "%s: %d lines, STASH_COUNT %u THROTTLE_COUNT %u, expected %d stashed", step.what, step.lines, spent.stash,
          spent.throttle, step.stashed);
  }

  // Turned on with BURST 0: loaded empty, so every line is throttled
  Counts zero_before = read_counts(bench, 3);
  send_and_settle(bench, traffic, 3, 12);
  Counts zero = read_counts(bench, 3) - zero_before;
  check(zero.stash == 0 && zero.throttle == 12, "BURST 0: 12 lines, STASH_COUNT %u THROTTLE_COUNT %u", zero.stash,
        zero.throttle);

  // Turned on under traffic: old-epoch lines stash, the new epoch stashes exactly its BURST of 12
  Bank twelve = off;
  twelve.set_regulator(kPart, true, 1, 12);
  switch_to(bench, off);
  bench.wait_unlocked();
  bench.load_shadow(twelve);
  traffic.partitions = {1, kPart, kPart};
  uint64_t traffic_start = bench.cycle();
  Counts before = read_counts(bench, kPart);
  traffic.on = true;
  bench.step(200);
  uint64_t turned_on = bench.commit();
  int new_bank = bench.model.active_bank();
  bench.step(400);
  traffic.on = false;
  settle(bench);
  Counts spent = read_counts(bench, kPart) - before;
  Outcomes outcomes(bench, watch, traffic);
  int old_lines = 0;
  int old_stashed = 0;
  int new_lines = 0;
  int new_stashed = 0;
  for (const Landed& line : outcomes.of(kPart, traffic_start)) {
    if (line.epoch == new_bank && line.accept_cycle > turned_on) {
      new_lines++;
      new_stashed += line.stashed;
    } else if (line.accept_cycle <= turned_on) {
      old_lines++;
      old_stashed += line.stashed;
    }
  }
  report().info("turned on under traffic in cycle %llu: old epoch %d of %d stashed, new epoch %d of %d",
                ull(turned_on), old_stashed, old_lines, new_stashed, new_lines);
  check(new_lines > 12 && new_stashed == 12, "%d of %d new-epoch lines stashed, expected 12", new_stashed, new_lines);

  // Old-epoch lines may be redirected by the commit's drain, but none is throttled
  check(spent.throttle == uint32_t(new_lines - new_stashed), "THROTTLE_COUNT rose by %u with %d new-epoch lines "
        "throttled", spent.throttle, new_lines - new_stashed);
  check(old_lines - old_stashed <= int(bench.scoreboard.redirects()), "%d old-epoch lines in memory, %llu redirects",
        old_lines - old_stashed, ull(bench.scoreboard.redirects()));
  verdict("reg_turn_on");
}

// REFILL_PERIOD 0, 1, 2 and 65535, RATE 0, BURST 0, and a take with a refill in one cycle
BSS_TEST(reg_period_edges) {
  begin(bench, "reg_period_edges", 200000);
  bench.start();
  Watch watch(bench);
  Traffic traffic(bench, watch);
  constexpr int kPart = 2;
  constexpr int kLines = 64;

  struct Edge {
    int period;
    int rate;
    int burst;
    int exact;  // stashes of 64 lines, or -1 where it depends on the refill phase
    const char* what;
  };
  const Edge edges[] = {
      {0, 1, 1, kLines, "PERIOD 0 acts as 1, a take and a refill every cycle"},
      {1, 1, 1, kLines, "PERIOD 1, a take and a refill every cycle"},
      {2, 1, 1, -1, "PERIOD 2"},
      {3, 1, 2, -1, "PERIOD 3 and BURST 2"},
      {65535, 5, 5, 5, "PERIOD 65535"},
      {1, 0, 7, 7, "RATE 0"},
      {1, 100, 0, 0, "BURST 0"},
      {0, 4095, 4095, kLines, "RATE and BURST 4095"},
  };
  for (const Edge& edge : edges) {
    Bank off = regulated_bank();
    off.set_refill_period(edge.period);
    Bank on = off;
    on.set_regulator(kPart, true, edge.rate, edge.burst);
    switch_to(bench, off);
    switch_to(bench, on);
    bench.step(8);
    uint32_t active_period = bench.read(reg::kActiveRefillPeriod);
    check(active_period == uint32_t(edge.period), "%s: ACTIVE_REFILL_PERIOD 0x%x", edge.what, active_period);

    size_t first = traffic.sent.size();
    Counts before = read_counts(bench, kPart);
    send_and_settle(bench, traffic, kPart, kLines);
    Counts spent = read_counts(bench, kPart) - before;
    show(edge.what, kPart, kLines, spent);
    check(spent.throttle == uint32_t(kLines) - spent.stash && spent.fallback == spent.throttle,
          "%s: %d lines, STASH_COUNT %u THROTTLE_COUNT %u FALLBACK_COUNT %u", edge.what, kLines, spent.stash,
          spent.throttle, spent.fallback);

    std::vector<uint64_t> accepts;
    uint64_t first_accept = kNever;
    uint64_t last_accept = 0;
    for (size_t i = first; i < traffic.sent.size(); i++) {
      const LineRecord& record = history(bench, traffic.sent[i].serial);
      first_accept = std::min(first_accept, record.accept_cycle);
      last_accept = std::max(last_accept, record.accept_cycle);
      if (record.channel != kMemoryChannel) accepts.push_back(record.accept_cycle);
    }
    std::sort(accepts.begin(), accepts.end());
    check(accepts.size() == spent.stash, "%s: %zu lines on slices, STASH_COUNT %u", edge.what, accepts.size(),
          spent.stash);
    check_bucket(accepts, edge.rate, edge.burst, edge.period, edge.what);
    uint64_t span = last_accept - first_accept;
    report().info("%s: lines accepted in cycles %llu to %llu", edge.what, ull(first_accept), ull(last_accept));
    if (edge.exact >= 0) {
      check(spent.stash == uint32_t(edge.exact), "%s: %u of %d lines stashed, expected %d", edge.what, spent.stash,
            kLines, edge.exact);
    } else if (span == kLines - 1) {
      // Back to back, every refill is taken by the next line
      uint64_t low = uint64_t(edge.rate) * (span / uint64_t(edge.period));
      check(spent.stash >= low, "%s: %u of %d back-to-back lines stashed, at least %llu expected", edge.what,
            spent.stash, kLines, ull(low));
    }
  }
  verdict("reg_period_edges");
}

// Regulator registers: read-back, active copies, lock, THROTTLE_COUNT clear, REGULATOR_EMPTY and VERSION
BSS_TEST(reg_registers) {
  begin(bench, "reg_registers", 200000);
  bench.start();
  Watch watch(bench);
  Traffic traffic(bench, watch);
  expect_read(bench, reg::kVersion, 0x00010500u, "VERSION");
  expect_read(bench, reg::kRegulatorEmpty, 0, "REGULATOR_EMPTY after reset");

  // Shadow read-back with reserved bits, active copies unchanged until the commit
  uint32_t written[kPartitions];
  for (int p = 0; p < kPartitions; p++) {
    written[p] = uint32_t(bench.rng.next());
    bench.write(reg::regulator(p), written[p]);
    expect_read(bench, reg::regulator(p), written[p] & 0x8FFF0FFFu, "REGULATOR read-back");
    expect_read(bench, reg::active_regulator(p), 0, "ACTIVE_REGULATOR before the commit");
  }
  bench.write(reg::kRefillPeriod, 0xFFFFFFFFu);
  expect_read(bench, reg::kRefillPeriod, 0xFFFFu, "REFILL_PERIOD after writing all ones");
  expect_read(bench, reg::kActiveRefillPeriod, 0, "ACTIVE_REFILL_PERIOD before the commit");
  bench.commit();
  bench.wait_unlocked();
  for (int p = 0; p < kPartitions; p++) {
    expect_read(bench, reg::active_regulator(p), written[p] & 0x8FFF0FFFu, "ACTIVE_REGULATOR after the commit");
    expect_read(bench, reg::regulator(p), 0, "REGULATOR in the new shadow, the old active value");
  }
  expect_read(bench, reg::kActiveRefillPeriod, 0xFFFFu, "ACTIVE_REFILL_PERIOD after the commit");
  expect_read(bench, reg::kRefillPeriod, 0, "REFILL_PERIOD in the new shadow");

  // Every regulator off, then known settings: partition 2 drains, partition 3 keeps tokens, partition 6 is
  // loaded empty. Turning them on from off loads every bucket to its BURST.
  configure_at(bench, regulated_bank());
  Bank bank = regulated_bank();
  bank.set_refill_period(3000);
  bank.set_regulator(2, true, 1, 4);
  bank.set_regulator(3, true, 1, 50);
  bank.set_regulator(6, true, 9, 0);
  configure_at(bench, bank);
  bench.step(8);
  expect_read(bench, reg::kRegulatorEmpty, 1u << 6, "REGULATOR_EMPTY with only partition 6 (BURST 0) empty");

  send_and_settle(bench, traffic, 2, 10);
  send_and_settle(bench, traffic, 3, 10);
  Counts drained = read_counts(bench, 2);
  check(drained.stash == 4 && drained.throttle == 6 && drained.fallback == 6,
        "BURST 4: 10 lines, STASH_COUNT %u THROTTLE_COUNT %u FALLBACK_COUNT %u", drained.stash, drained.throttle,
        drained.fallback);
  expect_read(bench, reg::kRegulatorEmpty, (1u << 2) | (1u << 6), "REGULATOR_EMPTY with partitions 2 and 6 drained");

  // THROTTLE_COUNT is cleared by any write, FALLBACK_COUNT is kept
  bench.write(reg::throttle_count(3), uint32_t(bench.rng.next()));
  expect_read(bench, reg::throttle_count(2), 6, "THROTTLE_COUNT[2] after a write to THROTTLE_COUNT[3]");
  bench.write(reg::throttle_count(2), uint32_t(bench.rng.next()));
  expect_read(bench, reg::throttle_count(2), 0, "THROTTLE_COUNT[2] after a write");
  expect_read(bench, reg::fallback_count(2), 6, "FALLBACK_COUNT[2] after the THROTTLE_COUNT write");
  send_and_settle(bench, traffic, 2, 3);
  expect_read(bench, reg::throttle_count(2), 3, "THROTTLE_COUNT[2] counting again after the clear");

  // A refill empties the bit, the next stash sets it again
  idle(bench, 3100);
  expect_read(bench, reg::kRegulatorEmpty, 1u << 6, "REGULATOR_EMPTY after a refill");
  send_and_settle(bench, traffic, 2, 1);
  expect_read(bench, reg::kRegulatorEmpty, (1u << 2) | (1u << 6), "REGULATOR_EMPTY after the refilled token was taken");

  // Lock: old-epoch stashes held on slice 4 keep the shadow locked
  watch.ready_low[4] = true;
  traffic.send(1, 4, 4);
  bench.step(12);
  Bank next = bank;
  next.set_regulator(2, false, 0, 0);
  bench.load_shadow(next);
  uint64_t commit = bench.commit();
  uint32_t status = bench.status();
  check(status & reg::kStatusShadowLocked, "STATUS 0x%x, not locked with lines held on slice 4", status);
  for (uint16_t addr : {reg::regulator(2), reg::regulator(31), reg::kRefillPeriod}) {
    ApbResult write = bench.write(addr, 0x80010001u);
    ApbResult read = bench.access(false, addr, 0);
    check(write.slverr, "write 0x%04x in cycle %llu while locked (commit in %llu) got no PSLVERR", addr,
          ull(write.cycle), ull(commit));
    check(read.slverr && read.data == 0, "read 0x%04x while locked: PSLVERR %d data 0x%08x", addr, read.slverr,
          read.data);
  }
  const uint16_t unlocked[] = {reg::active_regulator(2), reg::kActiveRefillPeriod, reg::throttle_count(2),
                               reg::kRegulatorEmpty};
  for (uint16_t addr : unlocked) {
    ApbResult read = bench.access(false, addr, 0);
    check(!read.slverr, "read 0x%04x while locked got PSLVERR", addr);
  }
  expect_read(bench, reg::active_regulator(2), 0, "ACTIVE_REGULATOR[2] of the committed bank");
  watch.ready_low[4] = false;
  settle(bench);
  bench.wait_unlocked();
  expect_read(bench, reg::regulator(2), bank.regulator[2], "REGULATOR[2] after writes refused by the lock");
  expect_read(bench, reg::kRefillPeriod, 3000, "REFILL_PERIOD after writes refused by the lock");
  expect_read(bench, reg::kRegulatorEmpty, 1u << 6, "REGULATOR_EMPTY with partition 2 turned off");
  verdict("reg_registers");
}

// Reset in mid-traffic with regulators on, then an AXI write and an APB read in the first cycle after it
BSS_TEST(reg_reset_traffic) {
  begin(bench, "reg_reset_traffic", 200000);
  bench.start();
  Watch watch(bench);
  Traffic traffic(bench, watch);

  Bank bank = regulated_bank();
  bank.set_refill_period(50);
  bank.set_regulator(2, true, 3, 6);
  bank.set_regulator(3, true, 100, 200);
  bank.set_regulator(7, true, 0, 0);
  for (int round = 0; round < 3; round++) {
    configure_at(bench, bank);
    traffic.partitions = {1, 2, 2, 3, 7};
    traffic.on = true;
    bench.step(uint64_t(bench.rng.range(400, 900)));
    bench.load_shadow(regulated_bank(), 20 + round * 10);
    uint32_t throttled = bench.read(reg::throttle_count(2)) + bench.read(reg::throttle_count(7));
    check(throttled > 0, "round %d: nothing throttled before the reset", round);

    // Reset under traffic, with a register read begun in reset
    report().info("round %d: reset in cycle %llu with %zu lines in flight", round, ull(bench.cycle()),
                  bench.scoreboard.unlanded());
    bench.assert_reset();
    watch.clear();
    traffic.on = false;
    bench.step(uint64_t(bench.rng.range(1, 6)));
    static const uint16_t kFirst[] = {reg::throttle_count(2), reg::kRegulatorEmpty, reg::active_regulator(2)};
    bench.apb.start(false, kFirst[round], 0);
    traffic.send(2, 2);
    bench.step(1);
    bench.release_reset();
    uint64_t release = bench.cycle();
    bench.wait_until([&] { return bench.apb.done(); }, 20, "APB read begun in reset");
    ApbResult first = bench.apb.result();
    check(!first.slverr && first.data == 0, "round %d: read 0x%04x begun in reset: PSLVERR %d data 0x%08x", round,
          kFirst[round], first.slverr, first.data);
    check(first.cycle == bench.out_of_reset_cycle() + 1, "round %d: read begun in reset completed in cycle %llu, "
          "released in %llu", round, ull(first.cycle), ull(release));
    report().info("round %d: reset released in cycle %llu, first read done in %llu", round, ull(release),
                  ull(first.cycle));

    // The write offered from the release is taken in the first cycle that INIT_DONE allows
    uint64_t init_done = bench.wait_init_done();
    bench.wait_until([&] { return !watch.w_cycles.empty() && watch.w_cycles.back() > release; }, 400,
                     "first write after reset");
    report().info("round %d: INIT_DONE read in cycle %llu, first W handshake in %llu", round, ull(init_done),
                  watch.w_cycles.empty() ? 0ull : ull(watch.w_cycles.back()));

    // Every regulator off, every count and setting zero
    expect_read(bench, reg::kRegulatorEmpty, 0, "REGULATOR_EMPTY after reset");
    for (int p : {1, 2, 3, 7}) {
      expect_read(bench, reg::regulator(p), 0, "REGULATOR after reset");
      expect_read(bench, reg::active_regulator(p), 0, "ACTIVE_REGULATOR after reset");
      expect_read(bench, reg::throttle_count(p), 0, "THROTTLE_COUNT after reset");
    }
    expect_read(bench, reg::kRefillPeriod, 0, "REFILL_PERIOD after reset");
    expect_read(bench, reg::kActiveRefillPeriod, 0, "ACTIVE_REFILL_PERIOD after reset");

    // The same tables without regulators: nothing is throttled
    configure_at(bench, regulated_bank());
    size_t first_line = traffic.sent.size();
    traffic.send_lines(2, 40);
    traffic.send_lines(7, 10);
    settle(bench);
    for (int p : {2, 7}) {
      int lines = 0;
      for (size_t i = first_line; i < traffic.sent.size(); i++) lines += traffic.sent[i].partition == p;
      expect_unthrottled("after reset", p, lines, read_counts(bench, p));
    }
  }
  verdict("reg_reset_traffic");
}
