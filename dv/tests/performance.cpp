#include <algorithm>
#include <cmath>

#include "directed_support.h"
#include "performance_stream.h"

using namespace bss;

namespace {

constexpr int kRegulatedPeriod = 128;

// Every listed entry is written again in the shadow with a random one-bit flip and made active
void flip_entries(Bench& bench, const Bank& bank, int first, int last) {
  namespace secded = bss::directed::tag_ecc;
  for (int index = first; index <= last; index++)
    secded::plant(bench, index, bank.tag[index],
                  secded::flip_bit(int(bench.rng.range(0, secded::kWordBits - 1))));
  bench.commit();
  bench.wait_unlocked();
}

// Every line of the stream found a corrected word
void check_all_corrected(Bench& bench, uint64_t accepted_before) {
  namespace secded = bss::directed::tag_ecc;
  bench.drain();
  bench.step(16);
  uint64_t lines = bench.scoreboard.accepted_lines() - accepted_before;
  uint32_t corrected = bench.read(secded::kCorrectedCount);
  uint32_t failed = bench.read(secded::kUncorrectableCount);
  report().info("%u corrected tag words counted for %llu lines", corrected, (unsigned long long)lines);
  if (corrected != lines || failed != 0)
    report().error("ECC_CORRECTED %u and ECC_UNCORRECTABLE %u after %llu lines on corrected words", corrected, failed,
                   (unsigned long long)lines);
}

// Every regulator on with RATE 1.25 times the partition's share of the stash lines in one period, counted at one
// line per cycle. BURST also holds one period's RATE, because a smaller bucket caps the rate at BURST per period.
void regulate_stream(Bank& bank) {
  int tags[kPartitions] = {};
  for (int i = 0; i < kStreamTags; i++) {
    TagEntry entry = TagEntry::decode(bank.tag[i]);
    if (entry.action == kActionStashNear || entry.action == kActionStashHome) tags[entry.partition]++;
  }
  bank.set_refill_period(kRegulatedPeriod);
  for (int p = 0; p < kPartitions; p++) {
    double share = double(tags[p]) / kStreamTags;
    int rate = std::max(1, int(std::ceil(1.25 * share * kRegulatedPeriod)));
    bank.set_regulator(p, true, rate, std::max(16, rate));
  }
}

// Throttled lines of every partition, each read checked by the model
uint64_t throttled_lines(Bench& bench) {
  uint64_t total = 0;
  for (int p = 0; p < kPartitions; p++) total += bench.read(reg::throttle_count(p));
  return total;
}

double acceptance(Bench& bench, int ids, bool flipped = false, bool regulated = false) {
  bench.start();
  Bank bank = stream_bank(bench.rng, 0.7, kStreamTags);
  if (regulated) regulate_stream(bank);
  bench.configure(bank);
  if (flipped) flip_entries(bench, bank, 0, 99);
  uint64_t accepted_before = bench.scoreboard.accepted_lines();
  stream_neighbours(bench);
  TrafficProfile profile = stream_profile(ids);
  bool feeding = true;
  bench.on_cycle = [&] {
    while (feeding && bench.upstream().queued_bursts() < 8) bench.send(make_burst(profile, bench.rng));
  };
  bench.step(1);
  uint64_t before = bench.upstream().stats.w_handshakes;
  uint64_t memory_before = bench.scoreboard.channel_landings(kMemoryChannel);
  uint64_t landed_before = bench.scoreboard.landed_lines();
  bench.step(kStreamCycles);
  double ratio = double(bench.upstream().stats.w_handshakes - before) / double(kStreamCycles);
  uint64_t landed = bench.scoreboard.landed_lines() - landed_before;
  report().info("%llu lines landed, %.1f%% of them in memory", (unsigned long long)landed,
                landed ? 100.0 * double(bench.scoreboard.channel_landings(kMemoryChannel) - memory_before) /
                             double(landed)
                       : 0.0);
  feeding = false;
  bench.on_cycle = nullptr;
  if (flipped) check_all_corrected(bench, accepted_before);
  if (regulated) {
    bench.drain();
    bench.step(16);
    report().info("%llu lines throttled, REGULATOR_EMPTY 0x%08x after the stream",
                  (unsigned long long)throttled_lines(bench), bench.read(reg::kRegulatorEmpty));
  }
  return ratio;
}

// The one-ID stream: single-line stashes of one AWID, all to one slice
double one_id_acceptance(Bench& bench) {
  const int slice = 9;
  const int partition = 3;
  const int tag = 5;
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  bank.part_limit[partition] = 0xFFF;
  bank.tag[tag] = TagEntry{kActionStashHome, true, slice, 0, partition, 0xFFFF}.encode();
  bench.configure(bank);

  SliceConfig config;
  config.ready = 1.0;
  config.latency_min = 4;
  config.latency_max = 4;
  config.nack = 0;
  config.credit_delay_min = 8;
  config.credit_delay_max = 8;
  bench.slices.configure(config);

  TrafficProfile profile = stream_profile(1);
  profile.len_max = 0;
  profile.tag_min = tag;
  profile.tag_max = tag;
  bool feeding = true;
  bench.on_cycle = [&] {
    while (feeding && bench.upstream().queued_bursts() < 8) bench.send(make_burst(profile, bench.rng));
  };
  bench.step(1);
  uint64_t before = bench.upstream().stats.w_handshakes;
  uint64_t b_before = bench.scoreboard.b_responses();
  uint64_t slice_before = bench.scoreboard.channel_landings(slice);
  uint64_t landed_before = bench.scoreboard.landed_lines();
  bench.step(kStreamCycles);
  double ratio = double(bench.upstream().stats.w_handshakes - before) / double(kStreamCycles);
  uint64_t landed = bench.scoreboard.landed_lines() - landed_before;
  uint64_t on_slice = bench.scoreboard.channel_landings(slice) - slice_before;
  report().info("%llu lines landed, %llu of them on slice %d, %llu B responses", (unsigned long long)landed,
                (unsigned long long)on_slice, slice, (unsigned long long)(bench.scoreboard.b_responses() - b_before));
  if (on_slice != landed) report().error("%llu lines of the one-ID stream landed off slice %d",
                                         (unsigned long long)(landed - on_slice), slice);
  feeding = false;
  bench.on_cycle = nullptr;
  return ratio;
}

BurstRequest single(uint8_t awid, uint64_t line, int tag, int len = 0) {
  BurstRequest burst;
  burst.awid = awid;
  burst.addr = line << 6;
  burst.len = uint8_t(len);
  burst.user.tph = true;
  burst.user.st = uint16_t(tag);
  return burst;
}

// AW handshake to the first slice request valid, on an idle block, with line i on tag 1 + i
uint64_t latency(Bench& bench, bool flipped, bool regulated = false) {
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 100;

  // A bucket that holds every line of the test, so none is throttled
  if (regulated) {
    bank.set_refill_period(int(bench.rng.range(1, 64)));
    for (int p = 0; p < kPartitions; p++) bank.set_regulator(p, true, int(bench.rng.range(1, 8)), 16);
  }
  for (int tag = 1; tag <= 8; tag++) bank.tag[tag] = TagEntry{kActionStashHome, false, 0, 0, 1, 0xFFFF}.encode();
  bench.configure(bank);
  if (flipped) flip_entries(bench, bank, 1, 8);
  uint64_t accepted_before = bench.scoreboard.accepted_lines();
  bench.scoreboard.keep_history(true);

  uint64_t worst = 0;
  for (int i = 0; i < 8; i++) {
    uint64_t serial = bench.upstream().next_serial();
    bench.send(single(uint8_t(i), 0x30000 + uint64_t(bench.rng.range(0, 1 << 20)), 1 + i));
    bench.drain();
    bench.step(10);
    const LineRecord* record = bench.scoreboard.record(serial);
    if (!record || record->first_channel < 0 || record->first_channel >= kSlices) {
      report().error("latency line %llu did not go to a slice", (unsigned long long)serial);
      continue;
    }
    if (record->accept_cycle != record->aw_cycle)
      report().error("first W beat taken %llu cycles after its AW on an idle block",
                     (unsigned long long)(record->accept_cycle - record->aw_cycle));
    worst = std::max(worst, record->first_request_cycle - record->aw_cycle);
  }
  if (flipped) check_all_corrected(bench, accepted_before);
  if (regulated && throttled_lines(bench) != 0) report().error("a line of the latency test was throttled");
  return worst;
}

void report_latency(uint64_t worst) {
  report().info("measured latency: %llu cycles (target at most %d)", (unsigned long long)worst, kLatencyLimit);
  if (worst > uint64_t(kLatencyLimit)) report().error("latency %llu above the target", (unsigned long long)worst);
}

void report_acceptance(double ratio, const char* stream = "") {
  report().info("measured %sacceptance, 256 IDs: %.2f%% over %llu cycles (target at least %.0f%%)", stream,
                100 * ratio, (unsigned long long)kStreamCycles, 100 * kAcceptanceTarget);
  if (ratio < kAcceptanceTarget) report().error("%sacceptance %.2f%% below the target", stream, 100 * ratio);
}

}  // namespace

BSS_TEST(perf_latency) { report_latency(latency(bench, false)); }

// The same with a corrected one-bit flip in every entry used
BSS_TEST(perf_latency_ecc) { report_latency(latency(bench, true)); }

// The 95% stream: 256 IDs
BSS_TEST(perf_acceptance) { report_acceptance(acceptance(bench, 256)); }

// The regulated 95% stream
BSS_TEST(perf_acceptance_regulated) { report_acceptance(acceptance(bench, 256, false, true), "regulated "); }

// The latency with every regulator on
BSS_TEST(perf_latency_regulated) { report_latency(latency(bench, false, true)); }

// The 95% stream with a corrected one-bit flip in every entry used
BSS_TEST(perf_acceptance_ecc) { report_acceptance(acceptance(bench, 256, true)); }

// The same stream on 16 IDs, reported without a target
BSS_TEST(perf_acceptance_16id) {
  double ratio = acceptance(bench, 16);
  report().info("measured acceptance, 16 IDs: %.2f%% over %llu cycles (no target)", 100 * ratio,
                (unsigned long long)kStreamCycles);
}

// The one-ID stream, under the same limit as the 95% stream
BSS_TEST(perf_acceptance_one_id) {
  double ratio = one_id_acceptance(bench);
  report().info("measured acceptance, one ID: %.2f%% over %llu cycles (target at least %.0f%%)", 100 * ratio,
                (unsigned long long)kStreamCycles, 100 * kAcceptanceTarget);
  if (ratio < kAcceptanceTarget) report().error("one-ID acceptance %.2f%% below the target", 100 * ratio);
}

// Stalled W cycles in the 256 cycles after a commit, under a stream that does not stall without one
BSS_TEST(perf_commit_stall) {
  bench.start();
  Bank bank = stream_bank(bench.rng, 0.7, 100);
  bench.configure(bank);
  stream_neighbours(bench);
  bench.slices.configure(SliceConfig{1.0, 4, 12, 0, 1, 16, false});
  TrafficProfile profile = stream_profile(256);
  profile.len_max = 0;
  bench.upstream().config.aw_gap = 0.4;
  bool feeding = true;
  bench.on_cycle = [&] {
    while (feeding && bench.upstream().queued_bursts() < 4) bench.send(make_burst(profile, bench.rng));
  };

  uint64_t worst = 0;
  for (int round = 0; round < 4; round++) {
    uint64_t before = bench.upstream().stats.w_stall_cycles;
    bench.step(1000);
    uint64_t baseline = bench.upstream().stats.w_stall_cycles - before;
    if (baseline != 0)
      report().error("the stream stalled W for %llu cycles without a commit, so it cannot measure the commit stall",
                     (unsigned long long)baseline);

    // Change some tags in the shadow and commit under the stream
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    for (int i = 0; i < 8; i++) {
      int index = int(bench.rng.range(0, 99));
      TagEntry entry = TagEntry::decode(next.tag[index]);
      entry.partition = int(bench.rng.range(0, kPartitions - 1));
      next.tag[index] = entry.encode();
    }
    bench.load_shadow(next);
    before = bench.upstream().stats.w_stall_cycles;
    uint64_t commit = bench.commit();
    bench.step(commit + 257 - bench.cycle());
    worst = std::max(worst, bench.upstream().stats.w_stall_cycles - before);
  }
  feeding = false;
  bench.on_cycle = nullptr;
  report().info("measured commit stall: %llu cycles (target %d)", (unsigned long long)worst, kCommitStallLimit);
  if (worst > uint64_t(kCommitStallLimit))
    report().error("commit stall %llu cycles above the target", (unsigned long long)worst);
}

// Old bank release after a commit whose last old-epoch write is an 8-line stash burst behind a memory write
BSS_TEST(perf_release) {
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 0xFFF;
  bank.tag[1] = TagEntry{kActionMemory, false, 0, 0, 0, 0xFFFF}.encode();
  bank.tag[2] = TagEntry{kActionStashHome, false, 0, 0, 1, 0xFFFF}.encode();
  bench.configure(bank);
  stream_neighbours(bench);

  uint64_t worst = 0;
  for (int round = 0; round < 4; round++) {
    uint64_t base = 0x50000 + uint64_t(round) * 0x100;
    uint64_t before = bench.scoreboard.accepted_lines();
    bench.send(single(5, base, 1));
    bench.send(single(5, base + 16, 2, 7));
    bench.wait_until([&] { return bench.scoreboard.accepted_lines() == before + 9; }, 200, "nine lines accepted");
    bench.commit();
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    uint64_t unlocked = bench.wait_unlocked(2000);
    uint64_t release = unlocked - last_old;
    report().info("round %d: lock cleared by cycle %llu, %llu cycles after the last old-epoch line", round,
                  (unsigned long long)unlocked, (unsigned long long)release);
    worst = std::max(worst, release);
    bench.drain();
    bench.load_shadow(bank);
  }
  report().info("measured old bank release: %llu cycles (target at most %d)", (unsigned long long)worst,
                kReleaseLimit);
  if (worst > uint64_t(kReleaseLimit))
    report().error("old bank release %llu cycles above the target", (unsigned long long)worst);
}
