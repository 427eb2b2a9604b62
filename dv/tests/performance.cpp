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

// SCOPED STREAM
// Ten scopes take every line of the stream, split by requester ID and PASID, and each holds a copy of the
// stream's tags at its own base. MODE.STEER is OFF, so a line that the lookup leaves unscoped goes to memory.
constexpr int kStreamScopes = 10;
constexpr int kStreamScopeBase = 1000;  // the first range wraps past entry 1023
constexpr int kStreamScopeEntry = 1;    // entry 0 would take every line but is invalid

int stream_scope_base(int scope) { return (kStreamScopeBase + 100 * scope) % kTags; }

// Scope entries only. A nonzero turn moves every scope to another scope's range and swaps the PASID split.
void set_stream_scopes(Bank& bank, int turn) {
  bank.mode = (bank.mode & ~3u) | kSteerOff;
  bank.set_scope(0, false, kSteerTph, 0, kStreamTags, 0, 0, 0, 0);
  for (int scope = 0; scope < kStreamScopes; scope++) {
    int entry = kStreamScopeEntry + scope;
    int base = stream_scope_base((scope + turn) % kStreamScopes);
    uint32_t split = uint32_t(turn & 1);
    if (scope < 8)
      bank.set_scope(entry, true, kSteerTph, base, kStreamTags, uint16_t(0x100 + scope), 0xFFFF, split, 1);
    else if (scope == 8)
      bank.set_scope(entry, true, kSteerTph, base, kStreamTags, 0x100, 0xFFF8, split ^ 1, 3);
    else
      bank.set_scope(entry, true, kSteerTph, base, kStreamTags, 0, 0, 0, 0);
  }
}

void scope_stream(Bank& bank) {
  uint32_t tags[kStreamTags];
  std::copy(bank.tag, bank.tag + kStreamTags, tags);
  for (int scope = 0; scope < kStreamScopes; scope++)
    for (int k = 0; k < kStreamTags; k++) bank.tag[(stream_scope_base(scope) + k) % kTags] = tags[k];
  set_stream_scopes(bank, 0);
}

// The stream must have stashed most lines, which only scoped lines can
void check_scoped_share(uint64_t landed, uint64_t in_memory) {
  if (landed == 0 || 2 * in_memory > landed)
    report().error("%llu of %llu lines went to memory, so the stream's lines were not scoped",
                   (unsigned long long)in_memory, (unsigned long long)landed);
}

// Throttled lines of every partition, each read checked by the model
uint64_t throttled_lines(Bench& bench) {
  uint64_t total = 0;
  for (int p = 0; p < kPartitions; p++) total += bench.read(reg::throttle_count(p));
  return total;
}

double acceptance(Bench& bench, int ids, bool flipped = false, bool regulated = false, bool scoped = false) {
  bench.start();
  Bank bank = stream_bank(bench.rng, 0.7, kStreamTags);
  if (regulated) regulate_stream(bank);
  if (scoped) scope_stream(bank);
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
  uint64_t in_memory = bench.scoreboard.channel_landings(kMemoryChannel) - memory_before;
  report().info("%llu lines landed, %.1f%% of them in memory", (unsigned long long)landed,
                landed ? 100.0 * double(in_memory) / double(landed) : 0.0);
  if (scoped) check_scoped_share(landed, in_memory);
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

// Lines with an even PASID fall in a TPH scope whose range wraps past entry 1023, and lines with an odd PASID in a
// RULE scope. An UNSCOPED rule to a MEMORY entry comes first and must be skipped. MODE.STEER is OFF, so an
// unscoped line goes to memory.
void scope_latency(Bank& bank) {
  constexpr int kBase = 1020;
  constexpr int kRuleTag = 600;
  constexpr int kSkippedTag = 700;
  uint32_t stash = bank.tag[1];
  for (int tag = 1; tag <= 8; tag++) bank.tag[(kBase + tag) % kTags] = stash;
  bank.tag[kRuleTag] = stash;
  bank.mode = kSteerOff;
  bank.set_scope(3, true, kSteerTph, kBase, 16, 0, 0xFFFF, 0, 1);
  bank.set_scope(5, true, kSteerRule, 0, 0, 0, 0xFFFF, 1, 1);
  LineKey any;
  directed::set_rule(bank, 0, any, any, kSkippedTag);
  directed::set_rule(bank, 1, any, any, kRuleTag);
  bank.set_rule_class(0, kClassUnscoped, 0);
  bank.set_rule_class(1, kClassScope, 5);
}

// AW handshake to the first slice request valid, on an idle block, with line i on tag 1 + i
uint64_t latency(Bench& bench, bool flipped, bool regulated = false, bool scoped = false) {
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
  if (scoped) scope_latency(bank);
  bench.configure(bank);
  if (flipped) flip_entries(bench, bank, 1, 8);
  uint64_t accepted_before = bench.scoreboard.accepted_lines();
  bench.scoreboard.keep_history(true);

  uint64_t worst = 0;
  for (int i = 0; i < 8; i++) {
    uint64_t serial = bench.upstream().next_serial();
    BurstRequest burst = stream_line(uint8_t(i), 0x30000 + uint64_t(bench.rng.range(0, 1 << 20)), 1 + i);
    if (scoped) burst.user.pasid = uint32_t(i);
    bench.send(burst);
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

void report_latency(uint64_t worst, const char* stream = "") {
  report().info("measured %slatency: %llu cycles (target at most %d)", stream, (unsigned long long)worst,
                kLatencyLimit);
  if (worst > uint64_t(kLatencyLimit))
    report().error("%slatency %llu above the target", stream, (unsigned long long)worst);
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

namespace {

// Stalled W cycles in the 256 cycles after a commit, under a stream that does not stall without one
uint64_t commit_stall(Bench& bench, bool scoped) {
  bench.start();
  Bank bank = stream_bank(bench.rng, 0.7, 100);
  if (scoped) scope_stream(bank);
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
    if (scoped) set_stream_scopes(next, round + 1);
    bench.load_shadow(next);
    before = bench.upstream().stats.w_stall_cycles;
    uint64_t commit = bench.commit();
    bench.step(commit + 257 - bench.cycle());
    worst = std::max(worst, bench.upstream().stats.w_stall_cycles - before);
  }
  feeding = false;
  bench.on_cycle = nullptr;
  return worst;
}

void report_commit_stall(uint64_t worst, const char* stream = "") {
  report().info("measured %scommit stall: %llu cycles (target %d)", stream, (unsigned long long)worst,
                kCommitStallLimit);
  if (worst > uint64_t(kCommitStallLimit))
    report().error("%scommit stall %llu cycles above the target", stream, (unsigned long long)worst);
}

// The eight stash lines count in partition 1 whether they land on a slice or are redirected by the drain. A line
// left unscoped goes to memory under MODE.STEER OFF and counts nowhere.
void check_scoped_stashes(Bench& bench, int round, uint64_t& counted) {
  bench.step(16);
  uint64_t total = uint64_t(bench.read(reg::stash_count(1))) + bench.read(reg::fallback_count(1));
  if (total != counted + 8)
    report().error("round %d: %llu stash lines counted in partition 1, not 8", round,
                   (unsigned long long)(total - counted));
  counted = total;
}

// Old bank release after a commit whose last old-epoch write is an 8-line stash burst behind a memory write. With
// scopes, every line is scoped and each commit moves the scope's range between two places in the tag table.
uint64_t release(Bench& bench, bool scoped) {
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 0xFFF;
  bank.tag[1] = TagEntry{kActionMemory, false, 0, 0, 0, 0xFFFF}.encode();
  bank.tag[2] = TagEntry{kActionStashHome, false, 0, 0, 1, 0xFFFF}.encode();
  Bank configs[2] = {bank, bank};
  if (scoped) {
    static const int kBases[2] = {1022, 510};
    for (Bank& config : configs) {
      config.mode = kSteerOff;
      for (int base : kBases) {
        config.tag[(base + 1) % kTags] = bank.tag[1];
        config.tag[(base + 2) % kTags] = bank.tag[2];
      }
    }
    for (int i = 0; i < 2; i++) configs[i].set_scope(7, true, kSteerTph, kBases[i], 3, 0, 0, 0, 0);
  }
  bench.configure(configs[0]);
  stream_neighbours(bench);

  uint64_t worst = 0;
  uint64_t counted = 0;
  for (int round = 0; round < 4; round++) {
    bench.load_shadow(configs[(round + 1) % 2]);
    uint64_t base = 0x50000 + uint64_t(round) * 0x100;
    uint64_t before = bench.scoreboard.accepted_lines();
    bench.send(stream_line(5, base, 1));
    bench.send(stream_line(5, base + 16, 2, 7));
    bench.wait_until([&] { return bench.scoreboard.accepted_lines() == before + 9; }, 200, "nine lines accepted");
    bench.commit();
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    uint64_t unlocked = bench.wait_unlocked(2000);
    uint64_t release = unlocked - last_old;
    report().info("round %d: lock cleared by cycle %llu, %llu cycles after the last old-epoch line", round,
                  (unsigned long long)unlocked, (unsigned long long)release);
    worst = std::max(worst, release);
    bench.drain();
    if (scoped) check_scoped_stashes(bench, round, counted);
  }
  return worst;
}

void report_release(uint64_t worst, const char* stream = "") {
  report().info("measured %sold bank release: %llu cycles (target at most %d)", stream, (unsigned long long)worst,
                kReleaseLimit);
  if (worst > uint64_t(kReleaseLimit))
    report().error("%sold bank release %llu cycles above the target", stream, (unsigned long long)worst);
}

}  // namespace

BSS_TEST(perf_commit_stall) { report_commit_stall(commit_stall(bench, false)); }

BSS_TEST(perf_release) { report_release(release(bench, false)); }

// EVERY LINE SCOPED

BSS_TEST(perf_latency_scoped) { report_latency(latency(bench, false, false, true), "scoped "); }

BSS_TEST(perf_acceptance_scoped) { report_acceptance(acceptance(bench, 256, false, false, true), "scoped "); }

// The commit moves every scope to another range and swaps the PASID split
BSS_TEST(perf_commit_stall_scoped) { report_commit_stall(commit_stall(bench, true), "scoped "); }

BSS_TEST(perf_release_scoped) { report_release(release(bench, true), "scoped "); }
