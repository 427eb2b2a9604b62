#include <algorithm>

#include "directed_support.h"
#include "performance_stream.h"
#include "read_hints_support.h"

using namespace bss;
using namespace bss::hints;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

// The 95% stream's tables with READ_HINT set in both banks
Bank hinted_stream_bank(Random& rng) {
  Bank bank = stream_bank(rng, 0.7, kStreamTags);
  bank.mode |= reg::kModeReadHint;
  return bank;
}

void feed(Bench& bench, const TrafficProfile& profile, bool& feeding, size_t depth) {
  bench.on_cycle = [&bench, &profile, &feeding, depth] {
    while (feeding && bench.upstream().queued_bursts() < depth) bench.send(make_burst(profile, bench.rng));
  };
}

}  // namespace

// Write latency with READ_HINT on and no reads
BSS_TEST(perf_latency_read_hint) {
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph | reg::kModeReadHint;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 100;
  for (int tag = 1; tag <= 8; tag++) bank.tag[tag] = TagEntry{kActionStashHome, false, 0, 0, 1, 0xFFFF}.encode();
  bench.configure(bank);
  bench.scoreboard.keep_history(true);
  uint64_t worst = 0;
  for (int i = 0; i < 8; i++) {
    uint64_t serial = bench.upstream().next_serial();
    bench.send(stream_line(uint8_t(i), 0x30000 + uint64_t(bench.rng.range(0, 1 << 20)), 1 + i));
    bench.drain();
    bench.step(10);
    const LineRecord* record = bench.scoreboard.record(serial);
    if (!record || record->first_channel < 0 || record->first_channel >= kSlices) {
      report().error("latency line %llu did not go to a slice", ull(serial));
      continue;
    }
    worst = std::max(worst, record->first_request_cycle - record->aw_cycle);
  }
  report().info("measured read-hint latency: %llu cycles (target at most %d)", ull(worst), kLatencyLimit);
  if (worst > uint64_t(kLatencyLimit)) report().error("latency %llu above the target with READ_HINT on", ull(worst));
}

// The 95% stream with READ_HINT on and no reads
BSS_TEST(perf_acceptance_read_hint) {
  bench.start();
  bench.configure(hinted_stream_bank(bench.rng));
  stream_neighbours(bench);
  TrafficProfile profile = stream_profile(256);
  bool feeding = true;
  feed(bench, profile, feeding, 8);
  bench.step(1);
  uint64_t before = bench.upstream().stats.w_handshakes;
  bench.step(kStreamCycles);
  double ratio = double(bench.upstream().stats.w_handshakes - before) / double(kStreamCycles);
  feeding = false;
  bench.on_cycle = nullptr;
  report().info("measured read-hint acceptance, 256 IDs: %.2f%% over %llu cycles (target at least %.0f%%)",
                100 * ratio, ull(kStreamCycles), 100 * kAcceptanceTarget);
  if (ratio < kAcceptanceTarget) report().error("acceptance %.2f%% below the target with READ_HINT on", 100 * ratio);
}

// Stalled W cycles in the 256 cycles after a commit with READ_HINT on
BSS_TEST(perf_stall_read_hint) {
  bench.start();
  Bank bank = hinted_stream_bank(bench.rng);
  bench.configure(bank);
  stream_neighbours(bench);
  bench.slices.configure(SliceConfig{1.0, 4, 12, 0, 1, 16, false});
  TrafficProfile profile = stream_profile(256);
  profile.len_max = 0;
  bench.upstream().config.aw_gap = 0.4;
  bool feeding = true;
  feed(bench, profile, feeding, 4);
  uint64_t worst = 0;
  for (int round = 0; round < 4; round++) {
    uint64_t before = bench.upstream().stats.w_stall_cycles;
    bench.step(1000);
    if (bench.upstream().stats.w_stall_cycles != before)
      report().error("the stream stalled W without a commit, so it cannot measure the commit stall");
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    for (int i = 0; i < 8; i++) {
      int index = int(bench.rng.range(0, kStreamTags - 1));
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
  report().info("measured read-hint commit stall: %llu cycles (target %d)", ull(worst), kCommitStallLimit);
  if (worst > uint64_t(kCommitStallLimit)) report().error("commit stall %llu cycles with READ_HINT on", ull(worst));
}

// Old bank release with hinted reads in flight: the lock does not wait for the reads
BSS_TEST(perf_release_read_hint) {
  bench.start();
  Bank bank = hint_bank();
  bank.tag[2] = TagEntry{kActionStashHome, false, 0, 0, 1, 0xFFFF}.encode();
  Bank smaller = bank;
  smaller.part_ways[kNearPartition] = 0x00F0;
  bench.configure(bank);
  stream_neighbours(bench);
  uint64_t worst = 0;
  for (int round = 0; round < 4; round++) {
    bench.load_shadow(round % 2 ? bank : smaller);
    uint64_t base = 0x50000 + uint64_t(round) * 0x100;
    for (int i = 0; i < 6; i++) bench.axi[0].read(hint_read(uint8_t(i), base + 0x40 + 4 * uint64_t(i), kNearTag, 4));
    uint64_t before = bench.scoreboard.accepted_lines();
    bench.send(stream_line(5, base, kMemoryTag));
    bench.send(stream_line(5, base + 16, 2, 7));
    bench.wait_until([&] { return bench.scoreboard.accepted_lines() == before + 9; }, 400, "nine lines accepted");
    bench.commit();
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    uint64_t unlocked = bench.wait_unlocked(2000);
    report().info("round %d: lock cleared by cycle %llu, %llu cycles after the last old-epoch line", round,
                  ull(unlocked), ull(unlocked - last_old));
    worst = std::max(worst, unlocked - last_old);
    bench.drain();
  }
  report().info("measured read-hint old bank release: %llu cycles (target at most %d)", ull(worst), kReleaseLimit);
  if (worst > uint64_t(kReleaseLimit)) report().error("old bank release %llu cycles with hinted reads", ull(worst));
}

// A mixed stream: one AR for every four bursts, hinted, beside the 95% stream. No target.
BSS_TEST(perf_mixed_read_hint) {
  bench.start();
  Bank bank = hinted_stream_bank(bench.rng);
  bench.configure(bank);
  stream_neighbours(bench);
  TrafficProfile profile = stream_profile(256);
  profile.read_chance = 0.25;
  profile.read_sideband = true;
  bool feeding = true;
  bench.on_cycle = [&] {
    while (feeding && bench.upstream().queued_bursts() < 8) {
      bench.send(make_burst(profile, bench.rng));
      if (bench.rng.chance(profile.read_chance) && bench.upstream().queued_reads() < 8)
        bench.read_lines(make_read(profile, bench.rng));
    }
  };
  bench.step(1);
  UpstreamStats start = bench.stats();
  size_t first = bench.memory.issued_reads().size();
  bench.step(kStreamCycles);
  UpstreamStats window = bench.stats() - start;
  feeding = false;
  bench.on_cycle = nullptr;
  report().info("measured mixed read-hint stream: %.2f%% write acceptance, %.3f ARs per cycle, %d hinted reads, "
                "over %llu cycles (no target)",
                100.0 * double(window.w_handshakes) / double(kStreamCycles),
                double(window.ar_handshakes) / double(kStreamCycles), hinted_since(bench, first), ull(kStreamCycles));
}

// Single-line reads of one port, ARVALID always high, with read hints off and on. No target.
BSS_TEST(perf_read_rate) {
  bench.start();
  stream_neighbours(bench);
  bench.memory.config.read_latency_min = 94;
  bench.memory.config.read_latency_max = 98;
  for (int hinted = 0; hinted < 2; hinted++) {
    Bank bank = hint_bank();
    if (!hinted) bank.mode &= ~reg::kModeReadHint;
    bench.configure(bank);
    bool feeding = true;
    uint64_t line = 0;
    bench.on_cycle = [&] {
      while (feeding && bench.upstream().queued_reads() < 4) {
        bench.read_lines(hint_read(uint8_t(line), directed::page_line(int(line / 64) % 256, int(line % 64)), kNearTag));
        line++;
      }
    };
    bench.step(200);
    UpstreamStats start = bench.stats();
    bench.step(kStreamCycles);
    UpstreamStats window = bench.stats() - start;
    feeding = false;
    bench.on_cycle = nullptr;
    bench.drain(60000);
    report().info("measured single-line read rate, hints %s: %.3f ARs per cycle over %llu cycles (no target)",
                  hinted ? "on" : "off", double(window.ar_handshakes) / double(kStreamCycles), ull(kStreamCycles));
  }
}
