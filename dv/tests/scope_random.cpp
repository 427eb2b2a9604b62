#include <algorithm>

#include "random_scopes.h"
#include "tests.h"

using namespace bss;

namespace {

constexpr uint16_t kRidBase[kPorts] = {0x100, 0x200};
constexpr int kRidCount = 8;
constexpr int kNamedRids = 6;  // scope entries name these, so the last two of each port are out of scope unless masked
constexpr int kPasids = 6;

// Both ports fed from one line pool, with PASIDs that scope entries name on about half of the lines and some
// steering tags past every scope's range
class ScopeStreams {
 public:
  ScopeStreams(Bench& bench, const TrafficProfile& profile, const std::vector<uint32_t>& pasids)
      : bench_(bench), pasids_(pasids) {
    for (int port = 0; port < kPorts; port++) {
      profile_[port] = profile;
      profile_[port].rid_base = kRidBase[port];
      profile_[port].rid_count = kRidCount;
    }
  }

  bool feeding = true;
  uint64_t bursts = 0;
  uint64_t scoped = 0;  // bursts in a scope of the bank active when they were drawn

  void operator()() {
    if (!feeding) return;
    Random& rng = bench_.rng;
    for (int port = 0; port < kPorts; port++) {
      UpstreamMaster& master = bench_.axi[size_t(port)];
      if (master.queued_bursts() >= 4) continue;
      BurstRequest burst = make_burst(profile_[port], rng);
      if (rng.chance(0.5)) burst.user.pasid = rng.pick(pasids_) ^ (rng.chance(0.2) ? 1u << rng.range(0, 19) : 0);
      if (burst.user.tph && rng.chance(0.06)) burst.user.st = uint16_t(rng.range(64, 1100));
      const Bank& active = bench_.model.bank(bench_.model.active_bank());
      scoped += active.scope_of(burst.user.rid, burst.user.pasid) >= 0;
      bursts++;
      master.write(burst);
      if (rng.chance(profile_[port].read_chance)) master.read(make_read(profile_[port], rng));
    }
  }

 private:
  Bench& bench_;
  std::vector<uint32_t> pasids_;
  TrafficProfile profile_[kPorts];
};

void random_neighbours(Bench& bench) {
  SliceConfig slice;
  slice.ready = 0.7;
  slice.latency_min = 2;
  slice.latency_max = 30;
  slice.nack = 0.04;
  slice.credit_delay_min = 1;
  slice.credit_delay_max = 40;
  bench.slices.configure(slice);
  bench.memory.config.aw_ready = 0.8;
  bench.memory.config.w_ready = 0.8;
  bench.memory.config.ar_ready = 0.8;
  bench.memory.config.write_jitter = 8;
  bench.memory.config.r_gap = 0.2;
  for (int port = 0; port < kPorts; port++) {
    UpstreamConfig& config = bench.axi[size_t(port)].config;
    config.aw_gap = 0.1;
    config.w_gap = 0.1;
    config.bready = 0.8;
    config.rready = 0.8;
    config.w_lead = int(bench.rng.range(-1, 2));
    config.w_delay_max = 4;
  }
}

struct ScopeTally {
  uint64_t counted = 0;  // SCOPE_ERROR_COUNT values read before a clear, and at the end
  int scope_entries = 0;  // SIDEBAND_SCOPE_RANGE entries popped from the log
  int error_clears = 0;
  int count_clears = 0;
  int lost_clears = 0;  // LOST read nonzero and cleared under traffic
};

// Reads and clears under traffic, each read checked by the model
void probe_scope_registers(Bench& bench, ScopeTally& tally) {
  Random& rng = bench.rng;
  bench.read(reg::kScopeError);
  if (rng.chance(0.4)) {
    uint32_t bits = rng.chance(0.5) ? uint32_t(rng.next()) : rng.chance(0.5) ? 0xFFFFFFFFu : 1u << rng.range(0, 31);
    bench.write(reg::kScopeError, bits);
    tally.error_clears++;
  }

  std::vector<int> scopes = valid_scopes(bench.model.bank(bench.model.active_bank()));
  for (int i = 0; i < 3; i++) {
    int s = scopes.empty() || rng.chance(0.2) ? int(rng.range(0, kScopes - 1)) : rng.pick(scopes);
    uint32_t count = bench.read(reg::scope_error_count(s));
    if (rng.chance(0.2)) {
      bench.write(reg::scope_error_count(s), uint32_t(rng.next()));
      tally.counted += count;
      tally.count_clears++;
    }
  }

  // Empty the log now and then, so new scope errors find room, but seldom enough for it to fill and lose errors
  int pops = rng.chance(0.2) ? int(bench.read(reg::kErrlogStatus) & 0x1F) : int(rng.range(0, 2));
  for (int i = 0; i < pops; i++) {
    ErrlogEntry entry = bench.pop_errlog();
    if (entry.valid && entry.scoped) tally.scope_entries++;
  }
  if (rng.chance(0.5)) tally.lost_clears += bench.errlog_lost() != 0;
}

}  // namespace

// Random scope tables and rule classes on both ports, changed by commits under backpressure and NACKs
BSS_TEST(scope_random) {
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 3, 20);
  std::vector<uint32_t> pasids;
  for (int i = 0; i < kPasids; i++) pasids.push_back(uint32_t(bench.rng.next()) & 0xFFFFF);

  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = 32;
  profile.narrow = 0.08;
  profile.fixed = 0.04;
  profile.wrap = 0.04;
  profile.malformed = 0.02;
  profile.read_chance = 0.08;

  BankOptions options;
  options.limit_min = 4;
  options.limit_max = 40;
  options.narrow_ways = 0.1;

  ScopeDraw draw;
  for (int port = 0; port < kPorts; port++)
    for (int k = 0; k < kNamedRids; k++) draw.rids.push_back(uint16_t(kRidBase[port] + k));
  draw.pasids = pasids;
  draw.tag_span = profile.tag_max + 1;
  draw.tags = options;

  random_neighbours(bench);
  Bank bank = random_bank(bench.rng, options, pool);
  randomize_scopes(bank, bench.rng, draw);
  bench.configure(bank);

  ScopeStreams streams(bench, profile, pasids);
  uint64_t lines_before[kPorts];
  for (int port = 0; port < kPorts; port++) lines_before[port] = bench.axi[size_t(port)].stats.w_handshakes;
  uint64_t nacks_before = bench.scoreboard.nacks();
  bench.on_cycle = [&] { streams(); };

  ScopeTally tally;
  const uint64_t end = bench.cycle() + 15000;
  int commits = 0;
  uint64_t release_worst = 0;
  while (bench.cycle() < end) {
    bench.step(uint64_t(bench.rng.range(150, 450)));
    probe_scope_registers(bench, tally);

    // New scopes and classes, with a few other words changed as well
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    mutate_bank(next, bench.rng, 12, options, pool);
    if (bench.rng.chance(0.05))
      clear_scopes(next);
    else if (bench.rng.chance(0.2))
      randomize_scopes(next, bench.rng, draw);
    else
      mutate_scopes(next, bench.rng, draw, int(bench.rng.range(1, 6)));
    bench.load_shadow(next);
    uint64_t commit = bench.commit();
    commits++;

    // Release under backpressure is reported, not bounded
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    uint64_t release = bench.wait_unlocked() - last_old;
    release_worst = std::max(release_worst, release);
    report().info("commit %d in cycle %llu: %zu valid scopes, old bank released %llu cycles after the last "
                  "old-epoch acceptance",
                  commits, (unsigned long long)commit, valid_scopes(next).size(), (unsigned long long)release);
  }
  streams.feeding = false;
  bench.on_cycle = nullptr;
  bench.drain();
  bench.step(16);
  for (int s = 0; s < kScopes; s++) tally.counted += bench.read(reg::scope_error_count(s));
  bench.read(reg::kScopeError);

  uint64_t nacks = bench.scoreboard.nacks() - nacks_before;
  report().info("%d commits, %llu NACKs, worst release under backpressure %llu cycles (not bounded here)", commits,
                (unsigned long long)nacks, (unsigned long long)release_worst);
  const ScopeTracker& filter = bench.model.scope_errors();
  report().info("%llu of %llu bursts drawn in a scope of the active bank", (unsigned long long)streams.scoped,
                (unsigned long long)streams.bursts);
  report().info("%llu scope errors counted, %llu offered to the log and %llu filtered in the model, %d logged entries "
                "popped, %d SCOPE_ERROR and %d SCOPE_ERROR_COUNT clears",
                (unsigned long long)tally.counted, (unsigned long long)filter.offered(),
                (unsigned long long)filter.filtered(), tally.scope_entries, tally.error_clears, tally.count_clears);
  for (int port = 0; port < kPorts; port++) {
    uint64_t count = bench.axi[size_t(port)].stats.w_handshakes - lines_before[port];
    report().info("port %d: %llu lines accepted", port, (unsigned long long)count);
    if (count < 1000) report().error("port %d accepted only %llu lines", port, (unsigned long long)count);
  }
  if (commits < 10) report().error("only %d commits in the run", commits);
  if (nacks == 0) report().error("no NACK in the run");
  if (streams.scoped == 0 || streams.scoped == streams.bursts)
    report().error("%llu of %llu bursts scoped, so scoped and unscoped lines did not both occur",
                   (unsigned long long)streams.scoped, (unsigned long long)streams.bursts);
  if (tally.counted == 0) report().error("no scope error was counted, so the range check went unchecked");
  if (filter.filtered() == 0) report().error("no scope error was held back by its SCOPE_ERROR bit");
  if (tally.scope_entries == 0) report().error("no scope error reached the log, so the filter went unchecked");
  const ErrorLog& log = bench.model.error_log();
  report().info("LOST read nonzero and cleared %d times under traffic, %llu of %llu ERRLOG_STATUS reads exact",
                tally.lost_clears, (unsigned long long)log.reads_exact(), (unsigned long long)log.reads_checked());
  if (tally.lost_clears == 0) report().error("LOST never read nonzero under traffic, so its check went unexercised");
}
