#include <algorithm>

#include "random_regulators.h"
#include "random_scopes.h"
#include "directed_support.h"

using namespace bss;

namespace {

namespace secded = directed::tag_ecc;

// Each port takes half of the eight requester IDs that the rules name, so the ports never share one
constexpr uint16_t kRidBase = 0x100;
constexpr int kRidsPerPort = 4;

UpstreamMaster& upstream(Bench& bench, int port) { return bench.axi[port]; }

// Both ports fed from one line pool, so lines of the two ports meet on one address
class PortStreams {
 public:
  PortStreams(Bench& bench, const TrafficProfile& profile) : bench_(bench) {
    for (int port = 0; port < kPorts; port++) profile_[port] = profile;
  }

  TrafficProfile profile_[kPorts];
  bool feeding = true;
  size_t depth = 4;

  void operator()() {
    if (!feeding) return;
    for (int port = 0; port < kPorts; port++) {
      UpstreamMaster& master = upstream(bench_, port);
      if (master.queued_bursts() >= depth) continue;
      BurstRequest burst = make_burst(profile_[port], bench_.rng);
      burst.user.rid = uint16_t(kRidBase + port * kRidsPerPort + (burst.user.rid % kRidsPerPort));
      master.write(burst);
      if (bench_.rng.chance(profile_[port].read_chance)) master.read(make_read(profile_[port], bench_.rng));
    }
  }

 private:
  Bench& bench_;
};

// Lines accepted on each port since the counts were taken
struct PortLines {
  uint64_t start[kPorts] = {};
  void take(Bench& bench) {
    for (int port = 0; port < kPorts; port++) start[port] = upstream(bench, port).stats.w_handshakes;
  }
  uint64_t since(Bench& bench, int port) const { return upstream(bench, port).stats.w_handshakes - start[port]; }
};

void check_both_ports(Bench& bench, const PortLines& lines, uint64_t minimum) {
  for (int port = 0; port < kPorts; port++) {
    uint64_t count = lines.since(bench, port);
    report().info("port %d: %llu lines accepted", port, (unsigned long long)count);
    if (count < minimum)
      report().error("port %d accepted %llu lines, fewer than the %llu the run needs", port, (unsigned long long)count,
                     (unsigned long long)minimum);
  }
}

// BACKPRESSURE

void random_neighbours(Bench& bench, double nack) {
  SliceConfig slice;
  slice.ready = 0.7;
  slice.latency_min = 2;
  slice.latency_max = 30;
  slice.nack = nack;
  slice.credit_delay_min = 1;
  slice.credit_delay_max = 40;
  bench.slices.configure(slice);
  bench.memory.config.aw_ready = 0.8;
  bench.memory.config.w_ready = 0.8;
  bench.memory.config.ar_ready = 0.8;
  bench.memory.config.write_latency = int(bench.rng.range(60, 130));
  bench.memory.config.write_jitter = 8;
  bench.memory.config.r_gap = 0.2;
  for (int port = 0; port < kPorts; port++) {
    UpstreamConfig& config = upstream(bench, port).config;
    config.aw_gap = 0.1;
    config.w_gap = 0.1;
    config.bready = 0.8;
    config.rready = 0.8;
    config.w_lead = int(bench.rng.range(-1, 2));
    config.w_delay_max = 4;
    config.bready_stall = 0.01;
    config.bready_stall_max = 40;
  }
}

// SHRINKS AND INJECTIONS

// Removes ways from a partition that has more than two, or gives every way back to one that has two or fewer
bool shrink_or_grow(Bank& bank, Random& rng, int partition) {
  uint16_t ways = uint16_t(bank.part_ways[partition]);
  if (__builtin_popcount(ways) <= 2) {
    bank.part_ways[partition] = 0xFFFF;
    return false;
  }
  uint16_t removed = uint16_t(rng.next()) & ways;
  if (removed == 0 || removed == ways) removed = uint16_t(ways & -ways);
  bank.part_ways[partition] = ways & ~removed;
  return true;
}

// Partitions that some stash entry of the tag range names
std::vector<int> stash_partitions(const Bank& bank, int first, int last) {
  std::vector<int> partitions;
  for (int i = first; i <= last; i++) {
    TagEntry entry = TagEntry::decode(bank.tag[i]);
    if (entry.action != kActionStashNear && entry.action != kActionStashHome) continue;
    if (std::find(partitions.begin(), partitions.end(), entry.partition) == partitions.end())
      partitions.push_back(entry.partition);
  }
  return partitions;
}

uint64_t one_flip(Random& rng) { return secded::flip_bit(int(rng.range(0, secded::kWordBits - 1))); }

uint64_t two_flips(Random& rng) {
  int first = int(rng.range(0, secded::kWordBits - 1));
  int second = first;
  while (second == first) second = int(rng.range(0, secded::kWordBits - 1));
  return secded::flip_bits(first, second);
}

}  // namespace

// Random streams on both ports with commits, NACKs, regulators, scopes and backpressure on every channel
BSS_TEST(random_dual) {
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 3, 20);
  static const int kIdCounts[] = {4, 16, 64, 256};
  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = kIdCounts[bench.rng.range(0, 3)];
  profile.narrow = 0.08;
  profile.fixed = 0.04;
  profile.wrap = 0.04;
  profile.malformed = 0.01;
  profile.read_chance = 0.08;
  report().info("%d AXI IDs on each port", profile.id_count);

  BankOptions options;
  options.limit_min = 4;
  options.limit_max = 40;
  options.narrow_ways = 0.15;
  random_neighbours(bench, 0.04);
  bench.memory.config.slverr = 0.005;
  bench.memory.config.decerr = 0.005;

  // A third of the configurations have scopes, drawn against the requester IDs that the ports use
  ScopeDraw scopes;
  for (int k = 0; k < kPorts * kRidsPerPort; k++) scopes.rids.push_back(uint16_t(kRidBase + k));
  scopes.tag_span = profile.tag_max + 1;
  scopes.tags = options;

  Bank bank = random_bank(bench.rng, options, pool);
  randomize_regulators(bank, bench.rng, kPartitions);
  int scoped = draw_scopes_or_none(bank, bench.rng, scopes, 1.0 / 3);
  bench.configure(bank);

  PortStreams streams(bench, profile);
  PortLines lines;
  lines.take(bench);
  uint64_t nacks_before = bench.scoreboard.nacks();
  bench.on_cycle = [&] { streams(); };

  const uint64_t end = bench.cycle() + 12000;
  int commits = 0;
  int lost_clears = 0;
  uint64_t release_worst = 0;
  while (bench.cycle() < end) {
    bench.step(uint64_t(bench.rng.range(150, 500)));

    // Registers under traffic, each read checked by the model, LOST exactly outside a clear's free cycles
    bench.read(reg::kRegulatorEmpty);
    int p = int(bench.rng.range(0, kPartitions - 1));
    bench.read(reg::throttle_count(p));
    if (bench.rng.chance(0.2)) bench.write(reg::throttle_count(p), uint32_t(bench.rng.next()));
    if (bench.rng.chance(0.3)) bench.pop_errlog();
    if (bench.rng.chance(0.5)) lost_clears += bench.errlog_lost() != 0;

    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    mutate_bank(next, bench.rng, 24, options, pool);
    randomize_regulators(next, bench.rng, int(bench.rng.range(1, 8)));
    scoped += draw_scopes_or_none(next, bench.rng, scopes, 1.0 / 3);
    bench.load_shadow(next);
    uint64_t commit = bench.commit();
    commits++;

    // Release under backpressure is reported, not bounded
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    uint64_t release = bench.wait_unlocked() - last_old;
    release_worst = std::max(release_worst, release);
    report().info("commit %d in cycle %llu: old bank released %llu cycles after the last old-epoch acceptance",
                  commits, (unsigned long long)commit, (unsigned long long)release);
  }
  streams.feeding = false;
  bench.on_cycle = nullptr;
  bench.drain();

  uint64_t nacks = bench.scoreboard.nacks() - nacks_before;
  report().info("%d commits, %llu NACKs, %llu redirects, worst release under backpressure %llu cycles (not bounded "
                "here)",
                commits, (unsigned long long)nacks, (unsigned long long)bench.scoreboard.redirects(),
                (unsigned long long)release_worst);
  const RegulatorTracker& regulator = bench.model.regulator();
  report().info("%llu lines throttled for certain and %llu maybe, %llu bank switches of the regulator",
                (unsigned long long)regulator.throttled_certain(),
                (unsigned long long)(regulator.throttled_lines() - regulator.throttled_certain()),
                (unsigned long long)regulator.switches());
  report().info("%d of %d configurations with scopes", scoped, commits + 1);
  const ErrorLog& log = bench.model.error_log();
  report().info("LOST read nonzero and cleared %d times under traffic, %llu of %llu ERRLOG_STATUS reads exact",
                lost_clears, (unsigned long long)log.reads_exact(), (unsigned long long)log.reads_checked());
  if (lost_clears == 0) report().error("LOST never read nonzero under traffic, so its check went unexercised");
  check_both_ports(bench, lines, 1000);
  if (nacks == 0) report().error("no NACK in the run");
  if (commits < 10) report().error("only %d commits in the run", commits);
  if (regulator.throttled_lines() == 0) report().error("no line was throttled, so the regulators went unchecked");
}

// NACKs, shrinking commits and one- and two-bit flips in the entries the stream uses, with both ports busy
BSS_TEST(dual_nack_shrink_ecc) {
  constexpr int kTagLast = 63;
  constexpr int kRounds = 20;
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 4, 16);
  TrafficProfile profile;
  profile.lines = pool;
  profile.pool_chance = 0.4;
  profile.id_count = 32;
  profile.tph_absent = 0;
  profile.tag_min = 0;
  profile.tag_max = kTagLast;
  profile.read_chance = 0.05;

  BankOptions options;
  options.steer = kSteerTph;
  options.tag_max = kTagLast;
  options.stash = 0.8;
  options.forced = 0.1;
  options.limit_min = 8;
  options.limit_max = 40;
  options.narrow_ways = 0;
  random_neighbours(bench, 0.05);
  bench.slices.configure(SliceConfig{0.6, 4, 30, 0.05, 1, 40, false});
  Bank bank = random_bank(bench.rng, options, pool);
  bench.configure(bank);
  bench.write(reg::kIrqEnable, reg::kIrqEccUncorrectable);

  PortStreams streams(bench, profile);
  PortLines lines;
  lines.take(bench);
  uint64_t nacks_before = bench.scoreboard.nacks();
  uint64_t redirects_before = bench.scoreboard.redirects();
  bench.write(secded::kCorrectedCount, 0);
  bench.write(secded::kUncorrectableCount, 0);
  bench.on_cycle = [&] { streams(); };

  int shrinks = 0;
  int injected[2] = {0, 0};
  uint64_t counted[2] = {0, 0};
  for (int round = 0; round < kRounds; round++) {
    bench.step(uint64_t(bench.rng.range(250, 500)));
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);

    // Shrink one to three partitions that the stream stashes into
    std::vector<int> used = stash_partitions(next, 0, kTagLast);
    int shrunk = 0;
    for (int i = int(bench.rng.range(1, 3)); i > 0 && !used.empty(); i--)
      shrunk += shrink_or_grow(next, bench.rng, bench.rng.pick(used));
    shrinks += shrunk > 0;
    bench.load_shadow(next);

    // Flip one or two bits of entries the stream uses, keeping the entry that the tables hold
    for (int i = int(bench.rng.range(1, 3)); i > 0; i--) {
      int index = int(bench.rng.range(0, kTagLast));
      bool two = bench.rng.chance(0.4);
      secded::plant(bench, index, next.tag[index], two ? two_flips(bench.rng) : one_flip(bench.rng));
      injected[two]++;
    }
    bench.commit();

    // Re-arm the log for the next uncorrectable word and keep room in it
    if (bench.rng.chance(0.5)) bench.write(secded::kStatus, 3);
    for (int i = int(bench.rng.range(0, 3)); i > 0; i--) bench.pop_errlog();
    if (bench.rng.chance(0.3)) {
      counted[0] += bench.read(secded::kCorrectedCount);
      counted[1] += bench.read(secded::kUncorrectableCount);
      bench.write(secded::kCorrectedCount, 0);
      bench.write(secded::kUncorrectableCount, 0);
    }
  }
  streams.feeding = false;
  bench.on_cycle = nullptr;
  directed::settle(bench);
  counted[0] += bench.read(secded::kCorrectedCount);
  counted[1] += bench.read(secded::kUncorrectableCount);

  uint64_t nacks = bench.scoreboard.nacks() - nacks_before;
  uint64_t redirects = bench.scoreboard.redirects() - redirects_before;
  report().info("%d shrinking commits of %d, %d one-bit and %d two-bit words planted, %llu corrected and %llu "
                "uncorrectable lookups counted, %llu NACKs, %llu redirects",
                shrinks, kRounds, injected[0], injected[1], (unsigned long long)counted[0],
                (unsigned long long)counted[1], (unsigned long long)nacks, (unsigned long long)redirects);
  check_both_ports(bench, lines, 1000);
  if (nacks == 0) report().error("no NACK in the run");
  if (shrinks == 0) report().error("no commit shrank a partition");
  if (redirects == 0) report().error("no stash was redirected to memory");
  if (counted[0] == 0) report().error("no lookup found a corrected word");
  if (counted[1] == 0) report().error("no lookup found an uncorrectable word");
}
