#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

// Every register of the shadow bank in view, and the active copies, hold their reset values
void check_reset_bank(Bench& bench, const char* what) {
  Bank reset;
  reset.reset();
  const uint16_t control[] = {reg::kMode, reg::kClusterMapLo, reg::kClusterMapHi};
  for (uint16_t addr : control) {
    uint32_t value = bench.read(addr);
    check(value == *reset.word(addr), "%s: shadow 0x%04x reads 0x%08x, reset value 0x%08x", what, addr, value,
          *reset.word(addr));
    uint32_t active = bench.read(uint16_t(addr + 0x10));
    check(active == *reset.word(addr), "%s: active copy 0x%04x reads 0x%08x", what, addr + 0x10, active);
  }
  for (int p = 0; p < kPartitions; p++) {
    check(bench.read(reg::part_ways(p)) == 0xFFFF && bench.read(reg::part_limit(p)) == 0,
          "%s: shadow partition %d not at reset", what, p);
    check(bench.read(reg::active_part_ways(p)) == 0xFFFF && bench.read(reg::active_part_limit(p)) == 0,
          "%s: active partition %d not at reset", what, p);
  }
  for (int w = 0; w < 4; w++)
    check(bench.read(reg::win_ctrl(w)) == 0 && bench.read(reg::win_base_lo(w)) == 0, "%s: window %d not at reset",
          what, w);
  for (int r = 0; r < 8; r++)
    check(bench.read(reg::rule_ctrl(r)) == 0 && bench.read(reg::rule_mask(r, 0)) == 0, "%s: rule %d not at reset",
          what, r);
  for (int i = 0; i < 64; i++) {
    uint32_t value = bench.read(reg::tag_entry(i));
    check(value == 0, "%s: shadow TAG_ENTRY[%d] reads 0x%08x after the sweep", what, i, value);
  }
}

void check_reset_status(Bench& bench, const char* what) {
  check((bench.status() & ~reg::kStatusInitDone) == 0, "%s: STATUS not at reset", what);
  check(bench.read(reg::kIrqStatus) == 0 && bench.read(reg::kIrqEnable) == 0, "%s: interrupt registers not at reset",
        what);
  check(bench.read(reg::kErrlogStatus) == 0 && !(bench.read(reg::kErrlogInfo) >> 31), "%s: error log not empty",
        what);
  check(bench.read(reg::kOldInflight) == 0, "%s: OLD_INFLIGHT not zero", what);
  for (int p = 0; p < kPartitions; p++)
    check(bench.read(reg::stash_count(p)) == 0 && bench.read(reg::fallback_count(p)) == 0,
          "%s: counters of partition %d not zero", what, p);
}

}  // namespace

// Reset under traffic with both banks half-written, and accesses in the first cycles after it
BSS_TEST(cc_reset_half_written) {
  begin(bench, "cc_reset_half_written", 400000);
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 4, 16);
  BankOptions options;
  options.steer = kSteerTph;
  bench.configure(random_bank(bench.rng, options, pool));
  Watch watch(bench);
  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = 16;

  for (int round = 0; round < 3; round++) {
    SliceConfig config;
    config.nack = 0.05;
    config.latency_min = 10;
    config.latency_max = 40;
    bench.slices.configure(config);
    for (int s = 0; s < kSlices; s++) watch.nack_base[s] = config.nack;
    Bank target = random_bank(bench.rng, options, pool);

    // Half the shadow bank, a commit, then half the new shadow bank, all under traffic
    for (int i = 0; i < 60; i++) bench.send(make_burst(profile, bench.rng));
    for (int i = 0; i < 32; i++) bench.write(reg::tag_entry(i), target.tag[i]);
    if (round >= 1) {
      bench.write(reg::part_ways(3), 0x000F);
      bench.commit();
      if (round == 1) bench.wait_unlocked();
      for (int i = 0; i < 40; i++) bench.send(make_burst(profile, bench.rng));
      bench.step(20);
      if (round == 1)
        for (int i = 32; i < 48; i++) bench.write(reg::tag_entry(i), target.tag[i]);
    }

    // Reset in the middle of an APB write
    bench.apb.start(true, reg::tag_entry(50), 0xC0000000u);
    bench.step(1);
    size_t in_flight = bench.scoreboard.unlanded();
    check(in_flight > 0, "round %d: no line in flight at the reset", round);
    bool locked = bench.model.lock_engaged();
    bench.assert_reset();
    watch.clear();
    for (bool& low : watch.ready_low) low = false;
    for (auto& lines : watch.nack_lines) lines.clear();

    // ID read under way in reset, set up with rst_n low, in the release cycle or the cycle after it
    uint64_t low_cycles = uint64_t(3 + round);
    if (round == 0) {
      bench.step(low_cycles - 1);
      bench.apb.start(false, reg::kId, 0);
      bench.step(1);
      bench.release_reset();
    } else {
      bench.step(low_cycles);
      bench.release_reset();
      if (round == 2) bench.step(1);
      bench.apb.start(false, reg::kId, 0);
    }
    uint64_t release = bench.release_cycle();
    uint64_t id_setup = bench.cycle() - (round == 0 ? 1 : 0);
    report().info("round %d: reset with %zu lines in flight%s, released in cycle %llu", round, in_flight,
                  locked ? " and the old bank locked" : "", ull(release));

    // Writes and a read offered from the release on
    size_t w_before = watch.w_cycles.size();
    size_t ar_before = watch.ar_cycles.size();
    for (int i = 0; i < 3; i++) bench.send(line_burst(uint8_t(i), page_line(1600 + round, i), 0, 2));
    ReadRequest read;
    read.arid = 7;
    read.addr = page_line(1600 + round, 1) << 6;
    bench.read_lines(read);

    // The read completes in the second cycle out of reset
    bench.wait_until([&] { return bench.apb.done(); }, 100, "ID read across the reset");
    ApbResult id = bench.apb.result();
    check(id.cycle == bench.out_of_reset_cycle() + 1 && !id.slverr && id.data == reg::kIdValue,
          "round %d: ID read set up in cycle %llu, reset released in %llu: answered in cycle %llu, waits %d, "
          "error %d, data 0x%08x",
          round, ull(id_setup), ull(release), ull(id.cycle), id.wait_states, id.slverr, id.data);
    if (round == 1) {
      ApbResult commit = bench.write(reg::kCommit, 1);
      check(commit.slverr, "round %d: COMMIT before INIT_DONE was taken", round);
    }
    if (round == 2) {
      ApbResult tag = bench.access(false, reg::tag_entry(5), 0);
      check(tag.wait_states > 0 && tag.data == 0 && !tag.slverr,
            "round %d: tag read before INIT_DONE: waits %d data 0x%08x err %d", round, tag.wait_states, tag.data,
            tag.slverr);
    }
    uint64_t last_zero = 0;
    uint64_t first_one = 0;
    while (!first_one) {
      ApbResult status = bench.access(false, reg::kStatus, 0);
      if (status.data & reg::kStatusInitDone)
        first_one = status.cycle;
      else
        last_zero = status.cycle;
      if (bench.cycle() > release + 2 * kInitDoneLimit) break;
    }
    check(first_one && first_one <= release + kInitDoneLimit, "round %d: INIT_DONE read 1 first in cycle %llu, "
          "reset released in %llu", round, ull(first_one), ull(release));
    bench.step(4);
    check(watch.w_cycles.size() > w_before && watch.ar_cycles.size() > ar_before,
          "round %d: nothing accepted after INIT_DONE", round);
    if (watch.w_cycles.size() > w_before && watch.ar_cycles.size() > ar_before) {
      uint64_t first_w = watch.w_cycles[w_before];
      uint64_t first_ar = watch.ar_cycles[ar_before];
      check(first_w > last_zero && first_ar > last_zero,
            "round %d: W in %llu or AR in %llu accepted while STATUS read INIT_DONE 0 in %llu", round, ull(first_w),
            ull(first_ar), ull(last_zero));
      check(first_w <= first_one && first_ar <= first_one,
            "round %d: W offered since the release was taken in %llu and AR in %llu, INIT_DONE read 1 in %llu", round,
            ull(first_w), ull(first_ar), ull(first_one));
      report().info("round %d: INIT_DONE between %llu and %llu, first W %llu, first AR %llu", round, ull(last_zero),
                    ull(first_one), ull(first_w), ull(first_ar));
    }
    settle(bench);

    // Both banks at reset: the shadow now, the other after a commit
    check_reset_status(bench, "after reset");
    check_reset_bank(bench, "first bank");
    bench.commit();
    bench.wait_unlocked();
    check_reset_bank(bench, "second bank");
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);

    // Traffic after the reset
    bench.configure(random_bank(bench.rng, options, pool));
    bench.stream(profile, 600);
    settle(bench);
  }
  verdict("cc_reset_half_written");
}
