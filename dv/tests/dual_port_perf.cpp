#include <algorithm>
#include <vector>

#include "directed_support.h"
#include "performance_stream.h"

using namespace bss;

namespace {

constexpr double kShareLow = 0.48;
constexpr double kShareHigh = 0.52;
constexpr uint64_t kStallWindow = 256;
constexpr int kStallRounds = 4;
constexpr uint64_t kWarmUp = 1000;

// Port 1 draws its requester IDs from 0x200 up, so the two ports never share one
constexpr uint16_t kPort1Rids = 0x200;

UpstreamMaster& upstream(Bench& bench, int port) { return bench.axi[port]; }

BurstRequest port_burst(const TrafficProfile& profile, Random& rng, int port) {
  BurstRequest burst = make_burst(profile, rng);
  if (port == 1) burst.user.rid = uint16_t(kPort1Rids | (burst.user.rid & 0xFF));
  return burst;
}

// SCOPED STREAMS
// Four scopes for each port by exact requester ID, and one scope by an RID mask that takes the other four IDs of
// both ports. Each scope holds a copy of the stream's tags at its own base. MODE.STEER is OFF, so a line that the
// lookup leaves unscoped goes to memory.
constexpr int kPortScopes = 4;
constexpr int kSharedScope = 20;
constexpr int kDualScopeBase = 1010;  // the first range wraps past entry 1023

// Ranges of 100 entries 110 apart, the shared scope's in the place of entry 1, so no two overlap
int dual_scope_base(int scope) { return (kDualScopeBase + 110 * (scope == kSharedScope ? 1 : scope)) % kTags; }

// Scope entry of a port's own requester ID k, or of the shared scope for k of 4 and up
int dual_scope_of(int port, int k) { return k < kPortScopes ? 2 + port * kPortScopes + k : kSharedScope; }

void dual_scopes(Bank& bank) {
  uint32_t tags[kStreamTags];
  std::copy(bank.tag, bank.tag + kStreamTags, tags);
  bank.mode = (bank.mode & ~3u) | kSteerOff;
  std::vector<int> entries;
  for (int port = 0; port < kPorts; port++) {
    for (int k = 0; k < kPortScopes; k++) {
      int scope = dual_scope_of(port, k);
      uint16_t rid = uint16_t((port ? kPort1Rids : 0x100) + k);
      bank.set_scope(scope, true, kSteerTph, dual_scope_base(scope), kStreamTags, rid, 0xFFFF, 0, 0);
      entries.push_back(scope);
    }
  }
  bank.set_scope(kSharedScope, true, kSteerTph, dual_scope_base(kSharedScope), kStreamTags, 0x0004, 0x00FC, 0, 0);
  entries.push_back(kSharedScope);
  for (int scope : entries)
    for (int k = 0; k < kStreamTags; k++) bank.tag[(dual_scope_base(scope) + k) % kTags] = tags[k];
}

// Both ports saturated, each with a stream of its own drawn from its own generator
class DualFeed {
 public:
  DualFeed(Bench& bench, uint64_t seed) : bench_(bench) {
    for (int port = 0; port < kPorts; port++) rng_[port].seed(mix64(seed + uint64_t(port)));
  }

  bool feeding = true;
  size_t depth = 8;
  uint64_t bursts[kPorts] = {};
  uint64_t scoped[kPorts] = {};  // bursts in a scope of the active bank
  uint64_t shared[kPorts] = {};  // of them in the shared scope

  void operator()() {
    for (int port = 0; port < kPorts; port++) {
      while (feeding && upstream(bench_, port).queued_bursts() < depth) {
        BurstRequest burst = port_burst(profile_, rng_[port], port);
        int scope = bench_.model.bank(bench_.model.active_bank()).scope_of(burst.user.rid, burst.user.pasid);
        bursts[port]++;
        scoped[port] += scope >= 0;
        shared[port] += scope == kSharedScope;
        upstream(bench_, port).write(burst);
      }
    }
  }

 private:
  Bench& bench_;
  TrafficProfile profile_ = stream_profile(256);
  Random rng_[kPorts];
};

// Every burst of both ports scoped, and the shared scope reached from both
void check_dual_scoped(const DualFeed& feed) {
  for (int port = 0; port < kPorts; port++) {
    report().info("port %d: %llu of %llu bursts scoped, %llu in the shared scope", port,
                  (unsigned long long)feed.scoped[port], (unsigned long long)feed.bursts[port],
                  (unsigned long long)feed.shared[port]);
    if (feed.bursts[port] == 0 || feed.scoped[port] != feed.bursts[port] || feed.shared[port] == 0)
      report().error("port %d: %llu of %llu bursts scoped and %llu in the shared scope, expected every burst scoped "
                     "and some in the shared scope",
                     port, (unsigned long long)feed.scoped[port], (unsigned long long)feed.bursts[port],
                     (unsigned long long)feed.shared[port]);
  }
}

}  // namespace

// ACCEPTANCE

namespace {

void dual_acceptance(Bench& bench, bool scoped) {
  const char* stream = scoped ? "scoped " : "";
  bench.start();
  Bank bank = stream_bank(bench.rng, 0.7, kStreamTags);
  if (scoped) dual_scopes(bank);
  bench.configure(bank);
  stream_neighbours(bench);
  DualFeed feed(bench, bench.rng.next());
  bench.on_cycle = [&] { feed(); };
  bench.step(1);

  uint64_t before[kPorts];
  for (int port = 0; port < kPorts; port++) before[port] = upstream(bench, port).stats.w_handshakes;
  uint64_t memory_before = bench.scoreboard.channel_landings(kMemoryChannel);
  uint64_t landed_before = bench.scoreboard.landed_lines();
  bench.step(kStreamCycles);

  uint64_t taken[kPorts];
  uint64_t total = 0;
  for (int port = 0; port < kPorts; port++) {
    taken[port] = upstream(bench, port).stats.w_handshakes - before[port];
    total += taken[port];
  }
  uint64_t landed = bench.scoreboard.landed_lines() - landed_before;
  uint64_t memory = bench.scoreboard.channel_landings(kMemoryChannel) - memory_before;
  feed.feeding = false;
  bench.on_cycle = nullptr;

  double ratio = double(total) / double(kStreamCycles);
  report().info("%llu lines landed, %.1f%% of them in memory", (unsigned long long)landed,
                landed ? 100.0 * double(memory) / double(landed) : 0.0);
  if (scoped) {
    check_dual_scoped(feed);
    if (landed == 0 || 2 * memory > landed)
      report().error("%llu of %llu lines went to memory, so the stream's lines were not scoped",
                     (unsigned long long)memory, (unsigned long long)landed);
  }
  report().info("measured %stwo-port acceptance, 256 IDs on each port: %.2f%% over %llu cycles (target at least "
                "%.0f%%)",
                stream, 100 * ratio, (unsigned long long)kStreamCycles, 100 * kAcceptanceTarget);
  if (ratio < kAcceptanceTarget) report().error("%stwo-port acceptance %.2f%% below the target", stream, 100 * ratio);

  for (int port = 0; port < kPorts; port++) {
    double share = total ? double(taken[port]) / double(total) : 0.0;
    report().info("measured %sport %d share: %.2f%% (%llu of %llu lines, target %.0f%% to %.0f%%)", stream, port,
                  100 * share, (unsigned long long)taken[port], (unsigned long long)total, 100 * kShareLow,
                  100 * kShareHigh);
    if (share < kShareLow || share > kShareHigh)
      report().error("%sport %d share %.2f%% outside %.0f%% to %.0f%%", stream, port, 100 * share, 100 * kShareLow,
                     100 * kShareHigh);
  }
}

}  // namespace

BSS_TEST(perf_dual_acceptance) { dual_acceptance(bench, false); }

// Every line of both ports scoped, by a scope of its own port or by the shared one
BSS_TEST(perf_dual_acceptance_scoped) { dual_acceptance(bench, true); }

// COMMIT STALL

namespace {

struct StallRun {
  uint64_t stalled = 0;      // both ports offer W and neither is accepted
  uint64_t stalled_port[kPorts] = {};
  uint64_t lines = 0;
  uint64_t release = 0;      // last old-epoch acceptance to the lock seen clear
  bool released = false;
};

// One run from reset of both saturated streams. With a commit, the COMMIT write has its access phase at the same
// offset from the reset as the IRQ_ENABLE write that takes its place without one. Both runs start from the same
// generator state and make the same APB transfers, so they differ only by the commit.
StallRun stall_run(Bench& bench, uint64_t seed, bool with_commit, bool scoped) {
  StallRun run;
  bench.rng.seed(seed);
  bench.start();
  Random tables(mix64(seed));
  Bank bank = stream_bank(tables, 0.7, kStreamTags);
  if (scoped) dual_scopes(bank);
  bench.configure(bank);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);
  stream_neighbours(bench);

  // W handshakes and stalls are read from the ports after each cycle is sampled
  DualFeed feed(bench, seed);
  Vbss_top* top = bench.top();
  uint64_t first = UINT64_MAX;
  uint64_t irq_rise = 0;
  bool irq_before = true;
  bench.on_cycle = [&] {
    feed();
    uint64_t cycle = bench.cycle();
    bool offered[kPorts];
    bool taken[kPorts];
    for (int port = 0; port < kPorts; port++) {
      offered[port] = bench.pins(port).wvalid;
      taken[port] = offered[port] && bench.pins(port).wready;
    }
    if (cycle >= first && cycle <= first + kStallWindow) {
      if (offered[0] && offered[1] && !taken[0] && !taken[1]) run.stalled++;
      for (int port = 0; port < kPorts; port++) run.stalled_port[port] += offered[port] && !taken[port];
      run.lines += uint64_t(taken[0]) + uint64_t(taken[1]);
    }
    if (cycle >= first && top->irq && !irq_before && !irq_rise) irq_rise = cycle;
    irq_before = bool(top->irq);
  };
  bench.step(kWarmUp);

  // The commit, or the write that stands in for it, with its access phase starting the window
  uint64_t access = bench.cycle() + 2;
  first = access;
  directed::step_to(bench, access - 1);
  bench.apb.start(true, with_commit ? reg::kCommit : reg::kIrqEnable, with_commit ? 1 : reg::kIrqCommitDone);
  bench.wait_until([&] { return bench.apb.done(); }, 16, "commit window access");
  ApbResult result = bench.apb.result();
  directed::check(!result.slverr, "%s in cycle %llu refused", with_commit ? "COMMIT" : "IRQ_ENABLE write",
                  (unsigned long long)result.cycle);
  directed::check(result.cycle == access, "window access in cycle %llu, not %llu", (unsigned long long)result.cycle,
                  (unsigned long long)access);
  directed::step_to(bench, access + kStallWindow + 1);

  // COMMIT_DONE shows in IRQ_STATUS one cycle before irq rises
  if (with_commit) {
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    bench.wait_until([&] { return irq_rise != 0; }, 4000, "COMMIT_DONE interrupt");
    if (irq_rise) {
      run.released = true;
      run.release = irq_rise - 1 - last_old;
    }
  }
  feed.feeding = false;
  bench.on_cycle = nullptr;
  if (scoped) check_dual_scoped(feed);
  bench.drain();
  if (with_commit) bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, 0);
  return run;
}

// Stalled cycles after a commit under both saturated ports, against the same run without the commit
void dual_commit_stall(Bench& bench, bool scoped) {
  const char* stream = scoped ? "scoped " : "";
  uint64_t worst = 0;
  uint64_t release_worst = 0;
  uint64_t base_seed = bench.rng.next();
  for (int round = 0; round < kStallRounds; round++) {
    uint64_t seed = mix64(base_seed + uint64_t(round));
    StallRun with_commit = stall_run(bench, seed, true, scoped);
    StallRun without = stall_run(bench, seed, false, scoped);
    uint64_t stall = with_commit.stalled > without.stalled ? with_commit.stalled - without.stalled : 0;
    report().info("round %d: %llu stalled cycles with the commit and %llu without (port stalls %llu and %llu against "
                  "%llu and %llu), %llu and %llu lines taken, old bank released %llu cycles after the last old-epoch "
                  "acceptance",
                  round, (unsigned long long)with_commit.stalled, (unsigned long long)without.stalled,
                  (unsigned long long)with_commit.stalled_port[0], (unsigned long long)with_commit.stalled_port[1],
                  (unsigned long long)without.stalled_port[0], (unsigned long long)without.stalled_port[1],
                  (unsigned long long)with_commit.lines, (unsigned long long)without.lines,
                  (unsigned long long)with_commit.release);
    if (with_commit.stalled != without.stalled)
      report().error("round %d: %llu stalled cycles after the commit, %llu in the same cycles without it", round,
                     (unsigned long long)with_commit.stalled, (unsigned long long)without.stalled);
    if (!with_commit.released) report().error("round %d: COMMIT_DONE never raised irq", round);
    worst = std::max(worst, stall);
    release_worst = std::max(release_worst, with_commit.release);
  }
  report().info("measured %stwo-port commit stall: %llu cycles (target %d)", stream, (unsigned long long)worst,
                kCommitStallLimit);
  if (worst > uint64_t(kCommitStallLimit))
    report().error("%stwo-port commit stall %llu cycles above the target", stream, (unsigned long long)worst);
  report().info("measured %stwo-port old bank release: %llu cycles (target at most %d)", stream,
                (unsigned long long)release_worst, kReleaseLimit);
  if (release_worst > uint64_t(kReleaseLimit))
    report().error("%stwo-port old bank release %llu cycles above the target", stream,
                   (unsigned long long)release_worst);
}

}  // namespace

BSS_TEST(perf_dual_commit_stall) { dual_commit_stall(bench, false); }

// The same with every line of both ports scoped, the shared scope included
BSS_TEST(perf_dual_commit_stall_scoped) { dual_commit_stall(bench, true); }
