#include <vector>

#include "Vbss_top.h"
#include "tests.h"

using namespace bss;

namespace {

// Registers that must read their reset value as soon as the logic leaves reset
void read_reset_values(Bench& bench) {
  bench.read(reg::kStatus);
  bench.read(reg::kMode);
  bench.read(reg::kClusterMapLo);
  bench.read(reg::kClusterMapHi);
  bench.read(reg::kActiveMode);
  bench.read(reg::kActiveClusterMapHi);
  bench.read(reg::kIrqStatus);
  bench.read(reg::kIrqEnable);
  bench.read(reg::kErrlogStatus);
  bench.read(reg::kErrlogInfo);
  for (int p = 0; p < kPartitions; p += 7) {
    bench.read(reg::part_ways(p));
    bench.read(reg::active_part_limit(p));
    bench.read(reg::stash_count(p));
    bench.read(reg::fallback_count(p));
  }
  bench.read(reg::win_ctrl(3));
  bench.read(reg::rule_ctrl(5));
  bench.read(reg::rule_mask(63, 3));
}

}  // namespace

// Reset in mid-traffic with both banks half-written, then traffic again
BSS_TEST(reset_traffic) {
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 2, 16);
  BankOptions options;
  options.limit_min = 2;
  options.limit_max = 12;
  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = 16;
  profile.read_chance = 0.1;
  profile.narrow = 0.1;
  SliceConfig slice;
  slice.ready = 0.8;
  slice.nack = 0.05;
  slice.latency_max = 40;

  bool feeding = false;
  bench.on_cycle = [&] {
    if (!feeding || bench.upstream().queued_bursts() >= 4) return;
    bench.send(make_burst(profile, bench.rng));
    if (bench.rng.chance(profile.read_chance)) bench.read_lines(make_read(profile, bench.rng));
  };

  for (int round = 0; round < 3; round++) {
    bench.slices.configure(slice);
    bench.configure(random_bank(bench.rng, options, pool));
    feeding = true;
    bench.step(uint64_t(bench.rng.range(600, 1200)));

    // Half of a new shadow, commit under traffic, then half of the next
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    mutate_bank(next, bench.rng, 40, options, pool);
    bench.load_shadow(next, 20);
    bench.commit();
    bench.wait_unlocked();
    next = bench.model.bank(bench.model.active_bank() ^ 1);
    mutate_bank(next, bench.rng, 40, options, pool);
    bench.load_shadow(next, 20);
    bench.step(uint64_t(bench.rng.range(0, 60)));

    // Reset with an APB write to the tag table in progress
    bench.apb.start(true, reg::tag_entry(int(bench.rng.range(0, 63))), uint32_t(bench.rng.next()));
    bench.step(1);
    report().info("reset in cycle %llu with %zu lines in flight", (unsigned long long)bench.cycle(),
                  bench.scoreboard.unlanded());
    bench.assert_reset();
    bench.step(uint64_t(bench.rng.range(1, 6)));
    bench.release_reset();
    bench.step(kResetReleaseEdges);
    read_reset_values(bench);
    bench.wait_init_done();
    bench.read(reg::tag_entry(int(bench.rng.range(0, kTags - 1))));
    feeding = false;
    bench.drain();
  }
  bench.on_cycle = nullptr;
}

// Accesses in the first cycle after reset and in the first cycle after the sweep
BSS_TEST(first_access) {
  std::vector<uint8_t> ready_seen;
  bench.on_cycle = [&] {
    const UpstreamPins& up = bench.pins();
    uint64_t cycle = bench.cycle();
    if (ready_seen.size() <= cycle) ready_seen.resize(cycle + 1, 0);
    ready_seen[cycle] = up.awready || up.wready || up.arready;
  };

  for (int round = 0; round < 4; round++) {
    bench.reset(int(bench.rng.range(1, 5)));
    uint64_t release = bench.cycle();

    // Offered from the release on, taken only after the sweep
    BurstRequest burst;
    burst.awid = uint8_t(round);
    burst.addr = (0x2000 + uint64_t(round)) << 6;
    burst.len = 1;
    bench.send(burst);
    ReadRequest read;
    read.arid = uint8_t(round);
    read.addr = burst.addr;
    bench.read_lines(read);

    // Round 3 starts its transfer in reset, and it must complete in the second cycle out of reset
    ApbResult first;
    if (round == 3) {
      bench.apb.start(false, reg::kVersion, 0);
      bench.wait_until([&] { return bench.apb.done(); }, 20, "APB transfer begun in reset");
      first = bench.apb.result();
    }
    uint64_t first_cycle = bench.out_of_reset_cycle();
    bench.step(first_cycle > bench.cycle() ? first_cycle - bench.cycle() : 0);
    if (round == 0) first = bench.access(false, reg::kId, 0);
    if (round == 1) first = bench.access(false, reg::tag_entry(17), 0);
    if (round == 2) first = bench.access(true, reg::kCommit, 1);
    report().info("first access completed in cycle %llu, %d wait states, reset released in cycle %llu",
                  (unsigned long long)first.cycle, first.wait_states, (unsigned long long)release);

    // STATUS read back to back: the AXI ready outputs stay low while INIT_DONE reads 0
    uint64_t done = 0;
    while (true) {
      ApbResult status = bench.access(false, reg::kStatus, 0);
      if (status.data & reg::kStatusInitDone) {
        done = status.cycle;
        break;
      }
      if (status.cycle < ready_seen.size() && ready_seen[status.cycle])
        report().error("an AXI ready output high in cycle %llu while INIT_DONE reads 0",
                       (unsigned long long)status.cycle);
      if (bench.cycle() > release + 2 * kInitDoneLimit) break;
    }
    report().info("INIT_DONE read 1 in cycle %llu, %llu cycles after the release", (unsigned long long)done,
                  (unsigned long long)(done - release));
    bench.drain();
  }
  bench.on_cycle = nullptr;
}
