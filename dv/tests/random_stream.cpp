#include <algorithm>

#include "random_regulators.h"
#include "random_scopes.h"
#include "tests.h"

using namespace bss;

namespace {

struct StreamOptions {
  uint64_t cycles = 12000;
  int commit_min = 200;  // cycles between commits, 0 for none
  int commit_max = 600;
  int changes = 24;      // shadow words changed before each commit
  double nack = 0.03;
  double slice_ready = 0.7;
  int slice_latency_min = 2;
  int slice_latency_max = 30;
  double memory_ready = 0.8;
  bool backpressure = true;
  double bready_stall = 0;
  int bready_stall_max = 0;
  double memory_slverr = 0;
  double memory_decerr = 0;
  int burst_lines_max = 0;  // lines per burst, 0 for no limit
  bool regulators = false;  // random regulator settings, changed at every commit
  bool both_ports = false;  // the same stream on both ports, port 1 with its own requester IDs
  double scopes = 0;        // chance that a configuration has a random scope table, else none
  BankOptions bank;
  TrafficProfile profile;
};

// REGULATOR_EMPTY and a few THROTTLE_COUNT reads under traffic, with a clear now and then
void probe_regulators(Bench& bench) {
  bench.read(reg::kRegulatorEmpty);
  for (int i = 0; i < 3; i++) {
    int p = int(bench.rng.range(0, kPartitions - 1));
    bench.read(reg::throttle_count(p));
    if (bench.rng.chance(0.2)) bench.write(reg::throttle_count(p), uint32_t(bench.rng.next()));
  }
  bench.read(reg::kRegulatorEmpty);
}

void run_stream(Bench& bench, StreamOptions options) {
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 3, 20);
  options.profile.lines = pool;

  // Neighbours
  SliceConfig slice;
  slice.ready = options.slice_ready;
  slice.latency_min = options.slice_latency_min;
  slice.latency_max = options.slice_latency_max;
  slice.nack = options.nack;
  slice.credit_delay_min = 1;
  slice.credit_delay_max = 40;
  bench.slices.configure(slice);
  bench.memory.config.aw_ready = options.memory_ready;
  bench.memory.config.w_ready = options.memory_ready;
  bench.memory.config.ar_ready = options.memory_ready;
  bench.memory.config.write_jitter = 8;
  bench.memory.config.r_gap = options.backpressure ? 0.2 : 0;
  bench.memory.config.slverr = options.memory_slverr;
  bench.memory.config.decerr = options.memory_decerr;
  std::vector<int> ports = {bench.port()};
  if (options.both_ports) ports = {0, 1};
  for (int port : ports) {
    UpstreamConfig& config = bench.axi[size_t(port)].config;
    if (options.backpressure) {
      config.aw_gap = 0.1;
      config.w_gap = 0.1;
      config.bready = 0.8;
      config.rready = 0.8;
      config.w_lead = int(bench.rng.range(-1, 2));
      config.w_delay_max = 4;
    }
    config.bready_stall = options.bready_stall;
    config.bready_stall_max = options.bready_stall_max;
  }
  std::array<TrafficProfile, kPorts> profiles = {options.profile, options.profile};
  profiles[1].rid_base = 0x200;

  ScopeDraw scope_draw = stream_scope_draw(options.bank, options.profile);
  Bank bank = random_bank(bench.rng, options.bank, pool);
  if (options.regulators) randomize_regulators(bank, bench.rng, kPartitions);
  int scoped = 0;
  if (options.scopes > 0) scoped += draw_scopes_or_none(bank, bench.rng, scope_draw, options.scopes);
  bench.configure(bank);

  // Traffic runs from the cycle hook while the test talks to the registers
  bool feeding = true;
  bench.on_cycle = [&] {
    if (!feeding) return;
    for (int port : ports) {
      UpstreamMaster& master = bench.axi[size_t(port)];
      const TrafficProfile& profile = profiles[size_t(port)];
      if (master.queued_bursts() >= 4) continue;
      BurstRequest burst = make_burst(profile, bench.rng);
      while (options.burst_lines_max > 0 && burst.beat_count() > options.burst_lines_max)
        burst = make_burst(profile, bench.rng);
      master.write(burst);
      if (bench.rng.chance(profile.read_chance)) master.read(make_read(profile, bench.rng));
    }
  };

  uint64_t end = bench.cycle() + options.cycles;
  int commits = 0;
  size_t deepest = 0;
  uint64_t release_worst = 0;
  uint64_t release_total = 0;
  auto feed = bench.on_cycle;
  bench.on_cycle = [&, feed] {
    feed();
    deepest = std::max(deepest, bench.scoreboard.unlanded());
  };
  while (bench.cycle() < end) {
    if (options.commit_min == 0) {
      bench.step(500);
      continue;
    }
    bench.step(uint64_t(bench.rng.range(options.commit_min, options.commit_max)));
    if (options.regulators) probe_regulators(bench);
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    mutate_bank(next, bench.rng, options.changes, options.bank, pool);
    if (options.regulators) randomize_regulators(next, bench.rng, int(bench.rng.range(1, 8)));
    if (options.scopes > 0) scoped += draw_scopes_or_none(next, bench.rng, scope_draw, options.scopes);
    bench.load_shadow(next);
    uint64_t commit = bench.commit();
    commits++;

    // Release under backpressure is measured and reported, not bounded
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    uint64_t release = bench.wait_unlocked() - last_old;
    release_worst = std::max(release_worst, release);
    release_total += release;
    report().info("commit %d in cycle %llu: old bank release %llu cycles after the last old-epoch acceptance "
                  "(target %d with every port ready, not bounded under backpressure)",
                  commits, (unsigned long long)commit, (unsigned long long)release, kReleaseLimit);
  }
  feeding = false;
  bench.on_cycle = nullptr;
  report().info("%d commits, at most %zu lines in flight", commits, deepest);
  if (options.scopes > 0) report().info("%d of %d configurations with scopes", scoped, commits + 1);
  if (commits > 0)
    report().info("measured old bank release under backpressure: worst %llu, mean %.1f cycles over %d commits "
                  "(target %d with every port ready, not bounded here)",
                  (unsigned long long)release_worst, double(release_total) / commits, commits, kReleaseLimit);
}

}  // namespace

// Every mode, random tables, backpressure on every channel, NACKs and commits
BSS_TEST(random_stream) {
  StreamOptions options;
  options.profile.narrow = 0.1;
  options.profile.fixed = 0.05;
  options.profile.wrap = 0.05;
  options.profile.malformed = 0.02;
  options.profile.read_chance = 0.1;
  run_stream(bench, options);
}

// Frequent NACKs and slow slices with few credits
BSS_TEST(random_nack) {
  StreamOptions options;
  options.nack = 0.15;
  options.slice_ready = 0.5;
  options.bank.limit_min = 1;
  options.bank.limit_max = 6;
  options.bank.stash = 0.9;
  options.profile.id_count = 8;
  options.profile.pool_chance = 0.8;
  options.profile.read_chance = 0.05;
  run_stream(bench, options);
}

// A commit every hundred cycles or so with large table changes, a third of them with scopes
BSS_TEST(random_commit) {
  StreamOptions options;
  options.commit_min = 60;
  options.commit_max = 200;
  options.changes = 40;
  options.scopes = 1.0 / 3;
  options.bank.narrow_ways = 0.3;
  options.profile.id_count = 32;
  run_stream(bench, options);
}

// Rule mode only
BSS_TEST(random_rule) {
  StreamOptions options;
  options.bank.steer = kSteerRule;
  options.profile.id_count = 64;
  run_stream(bench, options);
}

// Window mode only, reads to the same pages
BSS_TEST(random_window) {
  StreamOptions options;
  options.bank.steer = kSteerWindow;
  options.profile.pool_chance = 0.9;
  options.profile.read_chance = 0.3;
  run_stream(bench, options);
}

// The tracker at full depth: slow slices and memory, many IDs and lines
BSS_TEST(random_deep) {
  StreamOptions options;
  options.commit_min = 0;
  options.nack = 0.05;
  options.backpressure = false;
  options.slice_ready = 1.0;
  options.slice_latency_min = 30;
  options.slice_latency_max = 90;
  options.bank.steer = kSteerTph;
  options.bank.limit_min = 30;
  options.bank.limit_max = 60;
  options.profile.pool_chance = 0.1;
  options.profile.len_min = 2;
  options.profile.len_max = 7;
  run_stream(bench, options);
}

// Two to four IDs, memory errors and long BREADY stalls, so B order per ID shows in BRESP
BSS_TEST(random_bready_few_ids) {
  StreamOptions options;
  options.commit_min = 0;
  options.nack = 0.04;
  options.bready_stall = 0.04;
  options.bready_stall_max = 60;
  options.memory_slverr = 0.04;
  options.memory_decerr = 0.02;
  options.burst_lines_max = 4;
  options.bank.steer = kSteerTph;
  options.bank.stash = 0.6;
  options.profile.id_count = int(bench.rng.range(2, 4));
  options.profile.narrow = 0.1;
  options.profile.fixed = 0.1;
  options.profile.wrap = 0.1;
  options.profile.odd = 0.05;
  options.profile.pool_chance = 0.3;
  report().info("%d AXI IDs", options.profile.id_count);
  uint64_t b_before = bench.scoreboard.b_responses();
  uint64_t errors_before = bench.scoreboard.b_error_responses();
  run_stream(bench, options);
  bench.drain();

  uint64_t responses = bench.scoreboard.b_responses() - b_before;
  uint64_t error_responses = bench.scoreboard.b_error_responses() - errors_before;
  report().info("%llu B responses checked, %llu of them SLVERR or DECERR, %llu NACKs", (unsigned long long)responses,
                (unsigned long long)error_responses, (unsigned long long)bench.scoreboard.nacks());
  if (responses < 300) report().error("only %llu B responses in the run", (unsigned long long)responses);
  if (error_responses == 0) report().error("no B carried an error, so BRESP order was not exercised");
  if (bench.scoreboard.nacks() == 0) report().error("no NACK in the run");
}

// Random regulator settings changed by every commit, with NACKs and backpressure on every channel
BSS_TEST(random_regulator) {
  StreamOptions options;
  options.regulators = true;
  options.commit_min = 80;
  options.commit_max = 400;
  options.nack = 0.05;
  options.bank.stash = 0.85;
  options.bank.limit_min = 8;
  options.bank.limit_max = 60;
  options.profile.id_count = 64;
  options.profile.read_chance = 0.05;
  run_stream(bench, options);
  bench.drain();
  bench.step(16);

  uint64_t counted = 0;
  for (int p = 0; p < kPartitions; p++) counted += bench.read(reg::throttle_count(p));
  bench.read(reg::kRegulatorEmpty);
  const RegulatorTracker& regulator = bench.model.regulator();
  report().info("%llu lines throttled for certain and %llu maybe, %llu counted since the last clears, %llu lines "
                "the donor's regulator may refuse, %llu decisions open in the model, %llu bank switches (%llu "
                "loading a bucket), %llu merges of the model's worlds",
                (unsigned long long)regulator.throttled_certain(),
                (unsigned long long)(regulator.throttled_lines() - regulator.throttled_certain()),
                (unsigned long long)counted, (unsigned long long)regulator.donor_refusals(),
                (unsigned long long)regulator.open_decisions(), (unsigned long long)regulator.switches(),
                (unsigned long long)regulator.loads(), (unsigned long long)regulator.merges());
  if (regulator.throttled_lines() == 0) report().error("no line was throttled, so the regulators went unchecked");
  if (regulator.loads() == 0) report().error("no bank switch of the regulator loaded a bucket");
}

// Both ports at once with commits, NACKs, reads and backpressure, the same line pool on both
BSS_TEST(random_two_ports) {
  StreamOptions options;
  options.both_ports = true;
  options.profile.narrow = 0.1;
  options.profile.fixed = 0.05;
  options.profile.wrap = 0.05;
  options.profile.malformed = 0.02;
  options.profile.read_chance = 0.1;
  options.profile.id_count = 16;
  run_stream(bench, options);
}

// Both ports with the tracker at full depth, so lines wait in the holding registers
BSS_TEST(random_two_ports_deep) {
  StreamOptions options;
  options.both_ports = true;
  options.commit_min = 150;
  options.commit_max = 500;
  options.nack = 0.05;
  options.backpressure = false;
  options.slice_ready = 1.0;
  options.slice_latency_min = 30;
  options.slice_latency_max = 90;
  options.bank.steer = kSteerTph;
  options.bank.limit_min = 30;
  options.bank.limit_max = 60;
  options.profile.pool_chance = 0.3;
  options.profile.len_min = 1;
  options.profile.len_max = 5;
  options.profile.read_chance = 0.05;
  run_stream(bench, options);
}

// Regulators that commits change, on both ports, so decisions of held lines meet refills and switches
BSS_TEST(random_ports_regulator) {
  StreamOptions options;
  options.both_ports = true;
  options.regulators = true;
  options.commit_min = 80;
  options.commit_max = 400;
  options.nack = 0.05;
  options.slice_latency_min = 20;
  options.slice_latency_max = 60;
  options.bank.stash = 0.85;
  options.bank.limit_min = 8;
  options.bank.limit_max = 60;
  options.profile.id_count = 64;
  options.profile.read_chance = 0.05;
  run_stream(bench, options);
}
