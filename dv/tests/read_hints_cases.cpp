#include <algorithm>

#include "directed_support.h"
#include "read_hints_support.h"

using namespace bss;
using namespace bss::directed;
using namespace bss::hints;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

bool landed(Bench& bench, uint64_t serial) {
  const LineRecord* record = bench.scoreboard.record(serial);
  return record && record->channel >= 0;
}

// Reads STATUS until HINT_DRAIN is 0 and returns the access cycle of that read
uint64_t wait_drained(Bench& bench) {
  for (int i = 0; i < 2000; i++) {
    ApbResult status = bench.access(false, reg::kStatus, 0);
    if (!(status.data & reg::kStatusHintDrain)) return status.cycle;
  }
  report().error("STATUS.HINT_DRAIN still 1 after 2,000 reads");
  return bench.cycle();
}

// Every fill of the partition from the given cycle on keeps to its ways
void check_fills_within(Bench& bench, int partition, uint16_t ways, uint64_t from, const char* what) {
  for (const Fill& fill : bench.memory.fills()) {
    if (fill.partition != partition || fill.cycle < from) continue;
    check((fill.way_mask & ~ways) == 0 && ((ways >> fill.way) & 1),
          "%s: fill of line 0x%llx in cycle %llu uses way %d of mask 0x%04x, partition %d holds 0x%04x from cycle "
          "%llu",
          what, ull(fill.line_addr), ull(fill.cycle), fill.way, fill.way_mask, partition, ways, ull(from));
  }
}

}  // namespace

// R36: writes to a line of an outstanding hinted read go to memory, from another ID and from the other port, and
// the fill never hides them; the same write after the read's last beat is stashed
BSS_TEST(read_hint_r36) {
  begin(bench, "read_hint_r36", 200000);
  bench.start();
  bench.configure(hint_bank());
  bench.memory.config.read_latency_min = 150;
  bench.memory.config.read_latency_max = 150;
  const int slice = 7;

  for (int round = 0; round < 3; round++) {
    uint64_t first_line = page_line(10 + round, 8);
    size_t index = bench.memory.issued_reads().size();
    bench.axi[0].read(hint_read(5, first_line, kNearTag, 4));
    wait_issued(bench, index, "the hinted read on the memory port");
    const MemoryRead& read = bench.memory.issued_reads()[index];
    check(read.hint == near_hint(), "round %d: the read went out with %s", round,
          HintWord::describe(read.hint).c_str());

    // Writes while the read is outstanding, each after a few cycles
    bench.step(uint64_t(round * 5));
    uint64_t same_port = bench.axi[0].next_serial();
    bench.axi[0].write(line_burst(9, first_line + 1, slice_tag(slice)));
    BurstRequest other = line_burst(9, first_line + 3, slice_tag(slice));
    other.user.rid = kRid + 0x100;
    uint64_t other_port = bench.axi[1].next_serial();
    bench.axi[1].write(other);
    bench.wait_until([&] { return landed(bench, same_port) && landed(bench, other_port); }, 3000,
                     "both writes landed");
    check(history(bench, same_port).channel == kMemoryChannel,
          "round %d: the write from another ID landed on channel %d while the hinted read was outstanding", round,
          history(bench, same_port).channel);
    check(history(bench, other_port).channel == kMemoryChannel,
          "round %d: the write from the other port landed on channel %d while the hinted read was outstanding", round,
          history(bench, other_port).channel);
    check(bench.memory.issued_reads()[index].last_beat == 0 ||
              bench.memory.issued_reads()[index].last_beat > history(bench, same_port).accept_cycle,
          "round %d: the read ended before the writes were accepted, so the case was not made", round);

    // After the last beat the same write is stashed
    bench.wait_until([&] { return bench.memory.issued_reads()[index].last_beat != 0; }, 3000, "the read's last beat");
    uint64_t after = bench.axi[0].next_serial();
    bench.axi[0].write(line_burst(9, first_line + 1, slice_tag(slice)));
    bench.drain();
    check(history(bench, after).channel == slice, "round %d: the write after the last beat landed on channel %d",
          round, history(bench, after).channel);
  }
  check(bench.memory.hidden_writes() == 0, "%llu fills hid a write", ull(bench.memory.hidden_writes()));
  bench.step(16);
  check(bench.read(reg::fallback_count(1)) == 6, "FALLBACK_COUNT[1] %u, the six redirected writes expected",
        bench.read(reg::fallback_count(1)));
  verdict("read_hint_r36");
}

// R37: commits with both ports saturated, a line held every cycle, an AR waiting for C0 and regulators changed by
// the commit, at every offset between the AR and the COMMIT
BSS_TEST(read_hint_r37) {
  begin(bench, "read_hint_r37", 400000);
  bench.start();
  Bank bank = hint_bank();
  bank.set_refill_period(16);
  bank.set_regulator(kRegulatedPartition, true, 2, 8);
  bank.set_regulator(1, true, 8, 64);
  bench.configure(bank);
  bench.memory.config.read_latency_min = 20;
  bench.memory.config.read_latency_max = 30;

  std::array<TrafficProfile, kPorts> profiles;
  for (int p = 0; p < kPorts; p++) {
    profiles[size_t(p)].tag_min = slice_tag(0);
    profiles[size_t(p)].tag_max = slice_tag(15);
    profiles[size_t(p)].tph_absent = 0;
    profiles[size_t(p)].len_max = 1;
    profiles[size_t(p)].rid_base = 0x100 + 0x100 * p;
  }
  bool feeding = true;
  bench.on_cycle = [&] {
    for (int p = 0; p < kPorts && feeding; p++)
      while (bench.axi[size_t(p)].queued_bursts() < 4)
        bench.axi[size_t(p)].write(make_burst(profiles[size_t(p)], bench.rng));
  };
  bench.step(300);

  size_t first = bench.memory.issued_reads().size();
  int rounds = 8;
  int held_at_commit = 0;
  for (int round = 0; round < rounds; round++) {
    bench.wait_unlocked();
    Bank next = bench.model.bank(bench.model.active_bank() ^ 1);
    bool enable = round % 2 == 0;
    next.set_regulator(kRegulatedPartition, true, 1 + round % 3, enable ? 4 : 12);
    next.set_regulator(1, enable, 4, 32);
    bench.load_shadow(next);

    // The AR, then the COMMIT a few cycles later
    bench.axi[0].read(hint_read(uint8_t(round), page_line(20, round), kRegulatedTag, 1 + round % 3));
    bench.step(uint64_t(round % 4));
    uint64_t commit = bench.commit();
    bool held = !bench.pins(0).wready || !bench.pins(1).wready;
    held_at_commit += held;
    report().info("round %d: COMMIT in cycle %llu, a port held %d", round, ull(commit), held);
    bench.step(200);
  }
  feeding = false;
  bench.on_cycle = nullptr;
  bench.drain();
  check(bench.memory.issued_reads().size() == first + size_t(rounds), "%zu of %d reads reached memory",
        bench.memory.issued_reads().size() - first, rounds);
  check(held_at_commit > 0, "no line was held at any commit, so the case was not made");
  report().info("%d of %d reads hinted, %llu decisions with an open C0 window", hinted_since(bench, first), rounds,
                ull(bench.model.read_hints().open_entries()));
  verdict("read_hint_r37");
}

// R38: 64-line hinted reads of a regulated partition take a token per line, the count goes below zero and later
// refills repay it, so the fill rate over many periods stays at RATE
BSS_TEST(read_hint_r38) {
  begin(bench, "read_hint_r38", 400000);
  bench.start();
  constexpr int kPeriod = 64;
  constexpr int kRate = 4;
  constexpr int kBurst = 16;
  Bank bank = hint_bank();
  bank.set_refill_period(kPeriod);
  bank.set_regulator(kRegulatedPartition, true, kRate, kBurst);
  bench.configure(bank);
  bench.step(uint64_t(kPeriod * (kBurst / kRate + 2)));

  // The first read finds a full bucket and takes 64 tokens, the second finds -48 or so and is throttled
  size_t first = bench.memory.issued_reads().size();
  uint64_t start = bench.cycle();
  constexpr int kReads = 20;
  for (int i = 0; i < kReads; i++) {
    bench.axi[0].read(hint_read(uint8_t(i), page_line(30 + i, 0), kRegulatedTag, 64));
    bench.step(i == 0 ? 70 : 200);
  }
  bench.drain();
  uint64_t end = bench.cycle();
  const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
  check(issued.size() == first + kReads, "%zu of %d reads reached memory", issued.size() - first, kReads);
  if (issued.size() < first + 2) return;
  check(HintWord::valid(issued[first].hint), "the first 64-line read found a full bucket but went out with %s",
        HintWord::describe(issued[first].hint).c_str());
  check(!HintWord::valid(issued[first + 1].hint),
        "the second read came one refill after a 64-line read took the count below zero, but was hinted");

  // Fills over the run: at most the bucket, the refills of the run and one read's excess
  uint64_t filled = 0;
  for (const Fill& fill : bench.memory.fills())
    if (fill.partition == kRegulatedPartition && fill.cycle >= start) filled++;
  uint64_t periods = (end - start) / kPeriod + 1;
  uint64_t bound = kBurst + kRate * periods + 63;
  int hinted = hinted_since(bench, first);
  report().info("%llu lines filled by %d hinted reads over %llu periods, bound %llu", ull(filled), hinted,
                ull(periods), ull(bound));
  check(filled <= bound, "%llu lines filled over %llu periods, above RATE %d per period with BURST %d", ull(filled),
        ull(periods), kRate, kBurst);
  check(hinted >= 3, "only %d reads hinted, so the negative count was not repaid by the refills", hinted);
  check(filled == uint64_t(hinted) * 64, "%llu lines filled by %d hinted 64-line reads", ull(filled), hinted);
  bench.step(16);
  uint32_t throttled = bench.read(reg::throttle_count(kRegulatedPartition));
  check(throttled == uint32_t(kReads - hinted), "THROTTLE_COUNT %u, expected %d unhinted reads", throttled,
        kReads - hinted);
  check(bench.read(reg::read_hint_count(kRegulatedPartition)) == uint32_t(hinted), "READ_HINT_COUNT not %d", hinted);
  verdict("read_hint_r38");
}

// R39: a commit that takes ways from a partition while its hinted reads are decided, held by ARREADY low, or
// outstanding. HINT_DRAIN covers the reads that left their gate, and once it reads 0 no fill of the partition
// uses the ways that software then gives away.
BSS_TEST(read_hint_r39) {
  begin(bench, "read_hint_r39", 600000);
  bench.start();
  Bank base = hint_bank();
  constexpr uint16_t kSmaller = 0x00F0;
  constexpr int kOther = 9;
  bench.configure(base);

  for (int round = 0; round < 18; round++) {
    int mode = round < 10 ? 0 : round < 14 ? 1 : 2;
    const char* names[] = {"commit near the decision", "AR held by ARREADY low", "reads outstanding"};
    bench.configure(base);
    bench.memory.config.read_latency_min = mode == 2 ? 200 : 20;
    bench.memory.config.read_latency_max = mode == 2 ? 200 : 40;
    Bank shrunk = base;
    shrunk.part_ways[kNearPartition] = kSmaller;
    bench.load_shadow(shrunk);

    // Reads of the partition, then the COMMIT that takes ways from it
    size_t first = bench.memory.issued_reads().size();
    int reads = mode == 2 ? 4 : 1;
    if (mode == 1) bench.memory.config.ar_ready = 0;
    for (int i = 0; i < reads; i++) bench.axi[0].read(hint_read(uint8_t(i), page_line(40 + round, 8 * i), kNearTag, 2));
    if (mode == 2) wait_issued(bench, first + size_t(reads) - 1, "the reads on the memory port");
    bench.step(mode == 0 ? uint64_t(round) : mode == 1 ? 30 : 5);
    uint64_t commit = bench.commit();
    if (mode >= 1) {
      ApbResult status = bench.access(false, reg::kStatus, 0);
      check(status.data & reg::kStatusHintDrain, "%s: STATUS.HINT_DRAIN 0 in cycle %llu after the commit in %llu",
            names[mode], ull(status.cycle), ull(commit));
    }
    if (mode == 1) {
      bench.step(20);
      bench.memory.config.ar_ready = 1;
    }
    bench.wait_unlocked();
    uint64_t drained = wait_drained(bench);

    // Every marked read has ended, and filled with the mask it carried
    const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
    for (size_t i = first; i < issued.size(); i++) {
      if (issued[i].hint != near_hint()) continue;
      check(issued[i].last_beat != 0 && issued[i].last_beat < drained,
            "%s: HINT_DRAIN read 0 in cycle %llu before the last beat of a hinted read (cycle %llu)", names[mode],
            ull(drained), ull(issued[i].last_beat));
      if (mode >= 1)
        check(issued[i].hint == near_hint(), "%s: a read that left its gate before the commit went out with %s",
              names[mode], HintWord::describe(issued[i].hint).c_str());
    }

    // Software gives the taken ways to another partition, and no later fill of the first uses them
    Bank reuse = shrunk;
    reuse.part_ways[kOther] = uint16_t(0x3FF0 & ~kSmaller);
    bench.load_shadow(reuse);
    bench.commit();
    bench.axi[0].read(hint_read(9, page_line(40 + round, 60), kNearTag));
    bench.drain();
    check_fills_within(bench, kNearPartition, kSmaller, drained, names[mode]);
    report().info("round %d (%s): COMMIT in cycle %llu, HINT_DRAIN 0 from cycle %llu, %d of %d reads hinted", round,
                  names[mode], ull(commit), ull(drained), hinted_since(bench, first), reads);
    bench.wait_unlocked();
  }
  verdict("read_hint_r39");
}

// Read order per ARID with hinted and unhinted reads of one ID, 128 outstanding reads with the 129th waiting, and
// 32 busy hint slots dropping the hints of later reads
BSS_TEST(read_hint_capacity) {
  begin(bench, "read_hint_capacity", 400000);
  bench.start();
  bench.configure(hint_bank());
  Watch watch(bench);

  // One ARID, hinted and unhinted in turn, on both ports, among reads of other IDs that the memory returns out
  // of order. Each last beat must end the oldest read of its port and ID, in the model's slots as in the block's.
  bench.memory.config.read_latency_min = 10;
  bench.memory.config.read_latency_max = 60;
  bench.memory.config.reorder = 0.5;
  for (int i = 0; i < 60; i++) {
    uint8_t arid = i % 3 == 2 ? uint8_t(0x40 + i) : 0x33;
    bench.axi[size_t(i % 2)].read(hint_read(arid, page_line(50, i), i % 4 ? kNearTag : kMemoryTag, 1 + i % 4));
  }
  bench.drain();
  bench.memory.config.reorder = 0;

  // 140 unhinted reads with a long memory latency: at most 128 outstanding, and the 129th after a last beat
  bench.memory.config.read_latency_min = 600;
  bench.memory.config.read_latency_max = 600;
  size_t first = bench.memory.issued_reads().size();
  size_t first_valid = watch.memory_ar_cycles.size();
  int most = 0;
  watch.each_cycle = [&](uint64_t) {
    int outstanding = 0;
    const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
    for (size_t i = first; i < issued.size(); i++) outstanding += issued[i].last_beat == 0;
    most = std::max(most, outstanding);
  };
  for (int i = 0; i < 140; i++) bench.axi[size_t(i % 2)].read(hint_read(uint8_t(i), page_line(51 + i / 64, i), 0));
  bench.drain(60000);
  const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
  check(most == kReadTable, "at most %d reads outstanding, expected exactly %d", most, kReadTable);
  uint64_t first_end = UINT64_MAX;
  for (size_t i = first; i < first + kReadTable && i < issued.size(); i++)
    first_end = std::min(first_end, issued[i].last_beat);
  if (watch.memory_ar_cycles.size() > first_valid + kReadTable)
    check(watch.memory_ar_cycles[first_valid + kReadTable] > first_end,
          "the 129th read was valid on the memory port in cycle %llu, before the first last beat in cycle %llu",
          ull(watch.memory_ar_cycles[first_valid + kReadTable]), ull(first_end));

  // 48 hinted reads outstanding at once: 32 slots, the other 16 go out without a hint
  bench.memory.config.read_latency_min = 400;
  bench.memory.config.read_latency_max = 400;
  bench.step(16);
  bench.write(reg::kHintDropped, 0);
  bench.write(reg::read_hint_count(kNearPartition), 0);
  first = issued.size();
  for (int i = 0; i < 48; i++) bench.axi[size_t(i % 2)].read(hint_read(uint8_t(i), page_line(54, i), kNearTag));
  bench.drain(60000);
  watch.each_cycle = nullptr;
  int hinted = hinted_since(bench, first);
  check(hinted == kHintSlots, "%d of 48 reads hinted with every slot held, expected %d", hinted, kHintSlots);
  bench.step(16);
  check(bench.read(reg::kHintDropped) == uint32_t(48 - hinted), "HINT_DROPPED not %d", 48 - hinted);
  check(bench.read(reg::read_hint_count(kNearPartition)) == uint32_t(hinted), "READ_HINT_COUNT not %d", hinted);
  verdict("read_hint_capacity");
}

// Reset under hinted read traffic on both ports, with a write and a read offered on each port in the first cycle
// after the sweep, and hints again once software sets READ_HINT
BSS_TEST(read_hint_reset) {
  begin(bench, "read_hint_reset", 400000);
  bench.start();
  std::array<TrafficProfile, kPorts> profiles;
  for (int p = 0; p < kPorts; p++) {
    TrafficProfile& profile = profiles[size_t(p)];
    profile.lines = make_line_pool(bench.rng, 2, 16);
    profile.tag_min = kNearTag;
    profile.tag_max = kRegulatedTag;
    profile.read_chance = 0.5;
    profile.read_sideband = true;
    profile.rid_base = 0x100 + 0x100 * p;
  }
  bool feeding = false;
  bench.on_cycle = [&] {
    for (int p = 0; p < kPorts && feeding; p++) {
      UpstreamMaster& axi = bench.axi[size_t(p)];
      if (axi.queued_bursts() >= 3) continue;
      axi.write(make_burst(profiles[size_t(p)], bench.rng));
      if (bench.rng.chance(profiles[size_t(p)].read_chance) && axi.queued_reads() < 4)
        axi.read(make_read(profiles[size_t(p)], bench.rng));
    }
  };

  for (int round = 0; round < 3; round++) {
    bench.configure(hint_bank());
    bench.memory.config.read_latency_min = 20;
    bench.memory.config.read_latency_max = 120;
    feeding = true;
    bench.step(uint64_t(bench.rng.range(400, 900)));
    report().info("reset in cycle %llu with %zu lines in flight", ull(bench.cycle()), bench.scoreboard.unlanded());
    bench.assert_reset();
    feeding = false;
    bench.step(uint64_t(bench.rng.range(1, 6)));
    bench.release_reset();

    // A write and a read on each port, offered from the release on and taken in the first ready cycle
    size_t first = bench.memory.issued_reads().size();
    for (int p = 0; p < kPorts; p++) {
      BurstRequest burst = line_burst(uint8_t(p), page_line(60 + round, p), kNearTag);
      burst.user.rid = uint16_t(0x100 + 0x100 * p);
      bench.axi[size_t(p)].write(burst);
      ReadRequest read = hint_read(uint8_t(p), page_line(60 + round, 8 + p), kNearTag);
      read.user.rid = burst.user.rid;
      bench.axi[size_t(p)].read(read);
    }
    uint64_t handshakes[kPorts] = {bench.stats(0).ar_handshakes, bench.stats(1).ar_handshakes};
    uint64_t done = bench.wait_init_done();
    uint64_t taken[kPorts] = {0, 0};
    bench.wait_until(
        [&] {
          for (int p = 0; p < kPorts; p++)
            if (!taken[p] && bench.stats(p).ar_handshakes > handshakes[p]) taken[p] = bench.cycle();
          return taken[0] && taken[1];
        },
        400, "both reads taken after the sweep");
    report().info("INIT_DONE read in cycle %llu, ARs taken in cycles %llu and %llu", ull(done), ull(taken[0]),
                  ull(taken[1]));
    bench.drain();

    // No hint survives the reset: READ_HINT is 0 again, and so are the counts
    const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
    for (size_t i = first; i < issued.size(); i++)
      check(issued[i].hint == 0, "round %d: a read after reset went out with %s", round,
            HintWord::describe(issued[i].hint).c_str());
    check(bench.read(reg::read_hint_count(kNearPartition)) == 0, "READ_HINT_COUNT not 0 after reset");
    check(!(bench.read(reg::kStatus) & reg::kStatusHintDrain), "HINT_DRAIN not 0 after reset");

    // With READ_HINT set again reads are hinted
    bench.configure(hint_bank());
    first = issued.size();
    bench.axi[0].read(hint_read(1, page_line(63, round), kNearTag));
    bench.drain();
    check(issued.size() > first && issued[first].hint == near_hint(), "round %d: no hint after reset and setup",
          round);
  }
  bench.on_cycle = nullptr;
  verdict("read_hint_reset");
}
