#include <algorithm>

#include "directed_support.h"
#include "read_hints_support.h"

using namespace bss;
using namespace bss::hints;

namespace {

// Rules and windows apply to reads, writes or both
void random_directions(Bank& bank, Random& rng) {
  for (int r = 0; r < kRules; r++) bank.rule_dir[r] = uint32_t(rng.range(1, 3));
  for (int w = 0; w < kWindows; w++) bank.win_dir[w] = uint32_t(rng.range(1, 3));
}

// Takes ways from a partition with more than two, or gives them all back
void resize_partition(Bank& bank, Random& rng) {
  int partition = int(rng.range(0, kPartitions - 1));
  uint16_t ways = uint16_t(bank.part_ways[partition]);
  if (__builtin_popcount(ways) <= 2) {
    bank.part_ways[partition] = 0xFFFF;
    return;
  }
  uint16_t removed = uint16_t(rng.next()) & ways;
  if (removed == 0 || removed == ways) removed = uint16_t(ways & -ways);
  bank.part_ways[partition] = ways & ~removed;
}

// Both ports write and read lines of one small pool with READ_HINT set, under backpressure on every channel,
// with a commit every few hundred cycles that changes tags, directions and partition masks, and with hints_off
// a quarter of the commits turn READ_HINT off
void run_read_hint_random(Bench& bench, const char* name, bool hints_off) {
  directed::begin(bench, name, 900000);
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 3, 12);
  BankOptions options;
  options.tag_min = 0;
  options.tag_max = 47;
  options.limit_min = 2;
  options.limit_max = 16;
  Bank bank = random_bank(bench.rng, options, pool);
  bank.mode |= reg::kModeReadHint;
  random_directions(bank, bench.rng);
  bench.configure(bank);

  // Backpressure on every channel
  SliceConfig slice;
  slice.ready = 0.7;
  slice.latency_min = 2;
  slice.latency_max = 30;
  slice.nack = 0.02;
  slice.credit_delay_min = 1;
  slice.credit_delay_max = 40;
  bench.slices.configure(slice);
  bench.memory.config.aw_ready = 0.8;
  bench.memory.config.w_ready = 0.8;
  bench.memory.config.ar_ready = 0.7;
  bench.memory.config.r_gap = 0.2;
  bench.memory.config.read_latency_min = 20;
  bench.memory.config.read_latency_max = 140;
  bench.memory.config.reorder = 0.3;
  std::array<TrafficProfile, kPorts> profiles;
  for (int p = 0; p < kPorts; p++) {
    UpstreamConfig& config = bench.axi[size_t(p)].config;
    config.aw_gap = 0.1;
    config.w_gap = 0.1;
    config.bready = 0.8;
    config.rready = 0.85;
    config.ar_gap = 0.2;
    TrafficProfile& profile = profiles[size_t(p)];
    profile.lines = pool;
    profile.pool_chance = 0.8;
    profile.id_count = 16;
    profile.tag_min = options.tag_min;
    profile.tag_max = options.tag_max;
    profile.malformed = 0.01;
    profile.read_chance = 0.35;
    profile.read_sideband = true;
    profile.rid_base = 0x100 + 0x100 * p;
  }
  bool feeding = true;
  bench.on_cycle = [&] {
    for (int p = 0; p < kPorts && feeding; p++) {
      UpstreamMaster& axi = bench.axi[size_t(p)];
      if (axi.queued_bursts() >= 4) continue;
      axi.write(make_burst(profiles[size_t(p)], bench.rng));
      if (bench.rng.chance(profiles[size_t(p)].read_chance) && axi.queued_reads() < 6)
        axi.read(make_read(profiles[size_t(p)], bench.rng));
    }
  };

  size_t first = bench.memory.issued_reads().size();
  int commits = 0;
  for (int round = 0; round < 16; round++) {
    bench.step(uint64_t(bench.rng.range(200, 500)));
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    mutate_bank(next, bench.rng, 12, options, pool);
    if (bench.rng.chance(0.5)) random_directions(next, bench.rng);
    for (int i = 0; i < 3; i++) resize_partition(next, bench.rng);
    if (hints_off && bench.rng.chance(0.25)) {
      next.mode &= ~reg::kModeReadHint;
    } else {
      next.mode |= reg::kModeReadHint;
    }
    bench.load_shadow(next);
    bench.commit();
    commits++;
    if (bench.rng.chance(0.3)) bench.read(reg::kStatus);
  }
  feeding = false;
  bench.on_cycle = nullptr;
  bench.drain(60000);

  const ReadHintTracker& hints = bench.model.read_hints();
  int hinted = hinted_since(bench, first);
  size_t reads = bench.memory.issued_reads().size() - first;
  report().info("%zu reads, %d hinted, %llu writes redirected and %llu that may be, %llu fills, %d commits", reads,
                hinted, (unsigned long long)hints.redirects(), (unsigned long long)hints.maybe_redirects(),
                (unsigned long long)bench.memory.fills().size(), commits);
  directed::check(reads >= 200, "only %zu reads reached memory", reads);
  directed::check(hinted > 0, "no read was hinted, so the run checked no hint");
  directed::check(bench.memory.hidden_writes() == 0, "%llu fills hid a write",
                  (unsigned long long)bench.memory.hidden_writes());
  directed::verdict(name);
}

}  // namespace

BSS_TEST(read_hint_random) { run_read_hint_random(bench, "read_hint_random", false); }

BSS_TEST(read_hint_random_off) { run_read_hint_random(bench, "read_hint_random_off", true); }
