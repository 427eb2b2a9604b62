#include <algorithm>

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

// Both ports saturated, each with a stream of its own drawn from its own generator
class DualFeed {
 public:
  DualFeed(Bench& bench, uint64_t seed) : bench_(bench) {
    for (int port = 0; port < kPorts; port++) rng_[port].seed(mix64(seed + uint64_t(port)));
  }

  bool feeding = true;
  size_t depth = 8;

  void operator()() {
    for (int port = 0; port < kPorts; port++)
      while (feeding && upstream(bench_, port).queued_bursts() < depth)
        upstream(bench_, port).write(port_burst(profile_, rng_[port], port));
  }

 private:
  Bench& bench_;
  TrafficProfile profile_ = stream_profile(256);
  Random rng_[kPorts];
};

}  // namespace

// ACCEPTANCE

BSS_TEST(perf_dual_acceptance) {
  bench.start();
  bench.configure(stream_bank(bench.rng, 0.7, kStreamTags));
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
  report().info("measured two-port acceptance, 256 IDs on each port: %.2f%% over %llu cycles (target at least %.0f%%)",
                100 * ratio, (unsigned long long)kStreamCycles, 100 * kAcceptanceTarget);
  if (ratio < kAcceptanceTarget) report().error("two-port acceptance %.2f%% below the target", 100 * ratio);

  for (int port = 0; port < kPorts; port++) {
    double share = total ? double(taken[port]) / double(total) : 0.0;
    report().info("measured port %d share: %.2f%% (%llu of %llu lines, target %.0f%% to %.0f%%)", port, 100 * share,
                  (unsigned long long)taken[port], (unsigned long long)total, 100 * kShareLow, 100 * kShareHigh);
    if (share < kShareLow || share > kShareHigh)
      report().error("port %d share %.2f%% outside %.0f%% to %.0f%%", port, 100 * share, 100 * kShareLow,
                     100 * kShareHigh);
  }
}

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
StallRun stall_run(Bench& bench, uint64_t seed, bool with_commit) {
  StallRun run;
  bench.rng.seed(seed);
  bench.start();
  Random tables(mix64(seed));
  bench.configure(stream_bank(tables, 0.7, kStreamTags));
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
  bench.drain();
  if (with_commit) bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, 0);
  return run;
}

}  // namespace

// Stalled cycles after a commit under both saturated ports, against the same run without the commit
BSS_TEST(perf_dual_commit_stall) {
  uint64_t worst = 0;
  uint64_t release_worst = 0;
  uint64_t base_seed = bench.rng.next();
  for (int round = 0; round < kStallRounds; round++) {
    uint64_t seed = mix64(base_seed + uint64_t(round));
    StallRun with_commit = stall_run(bench, seed, true);
    StallRun without = stall_run(bench, seed, false);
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
  report().info("measured two-port commit stall: %llu cycles (target %d)", (unsigned long long)worst,
                kCommitStallLimit);
  if (worst > uint64_t(kCommitStallLimit))
    report().error("two-port commit stall %llu cycles above the target", (unsigned long long)worst);
  report().info("measured two-port old bank release: %llu cycles (target at most %d)", (unsigned long long)release_worst,
                kReleaseLimit);
  if (release_worst > uint64_t(kReleaseLimit))
    report().error("two-port old bank release %llu cycles above the target", (unsigned long long)release_worst);
}
