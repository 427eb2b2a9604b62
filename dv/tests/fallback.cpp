#include "tests.h"

using namespace bss;

namespace {

BurstRequest line_write(uint8_t awid, uint64_t line, int tag, int len = 0) {
  BurstRequest burst;
  burst.awid = awid;
  burst.addr = line << 6;
  burst.len = uint8_t(len);
  burst.user.tph = true;
  burst.user.st = uint16_t(tag);
  burst.user.rid = uint16_t(0x200 + tag);
  return burst;
}

Bank fallback_bank() {
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 32;

  // Partition 4 holds three lines per slice
  bank.part_limit[4] = 3;
  bank.tag[1] = TagEntry{kActionStashNear, false, 0, 2, 4, 0xFFFF}.encode();

  // Entry mask and partition mask do not overlap
  bank.part_ways[5] = 0x0F00;
  bank.tag[2] = TagEntry{kActionStashHome, false, 0, 0, 5, 0x00F0}.encode();

  // Zero limit
  bank.part_limit[6] = 0;
  bank.tag[3] = TagEntry{kActionStashHome, true, 11, 0, 6, 0xFFFF}.encode();
  return bank;
}

}  // namespace

// Full partitions fall back to memory, and take stashes again once credits return
BSS_TEST(fallback_full) {
  bench.start();
  SliceConfig slice;
  slice.latency_min = 4;
  slice.latency_max = 12;
  slice.hold_credits = true;
  bench.slices.configure(slice);
  bench.configure(fallback_bank());

  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 12; i++) bench.send(line_write(uint8_t(i), 0x4000 + uint64_t(round * 64 + i), 1));
    for (int i = 0; i < 4; i++) bench.send(line_write(uint8_t(20 + i), 0x5000 + uint64_t(round * 64 + i), 2 + i % 2));
    bench.drain();

    // Credits come back one a cycle from here
    for (SliceModel& model : bench.slices.slice) model.release_credits();
    bench.step(80);
    for (SliceModel& model : bench.slices.slice) model.config.hold_credits = true;
  }

  // Back to back on one ID while credits trickle back
  for (SliceModel& model : bench.slices.slice) model.config = SliceConfig();
  for (int i = 0; i < 40; i++) bench.send(line_write(7, 0x6000 + uint64_t(i), 1));
  bench.drain();
  if (bench.scoreboard.fallbacks() == 0) report().error("no stash fell back, so the test did not reach a full partition");
}

// Donor mode: the donor takes what the entry's partition cannot, then memory
BSS_TEST(donor_fallback) {
  bench.start();
  Bank bank = fallback_bank();
  int donor = 9;
  bank.mode = kSteerTph | (1u << 4) | (uint32_t(donor) << 8);
  bank.part_ways[donor] = 0x000F;
  bank.part_limit[donor] = 4;
  bank.part_limit[4] = 2;
  bank.tag[1] = TagEntry{kActionStashNear, true, 6, 2, 4, 0xFFFF}.encode();
  bench.configure(bank);

  SliceConfig slice;
  slice.latency_min = 6;
  slice.latency_max = 14;
  slice.hold_credits = true;
  bench.slices.configure(slice);

  // Primary pair, then donor pair, then memory
  for (int i = 0; i < 10; i++) bench.send(line_write(uint8_t(i), 0x7000 + uint64_t(i), 1));
  for (int i = 0; i < 4; i++) bench.send(line_write(uint8_t(30 + i), 0x7100 + uint64_t(i), 2));
  bench.drain();
  for (SliceModel& model : bench.slices.slice) model.release_credits();
  bench.step(100);

  // NACKed donor stashes count in the donor's fallback counter
  for (SliceModel& model : bench.slices.slice) {
    model.config.hold_credits = false;
    model.config.nack = 0.3;
  }
  for (int i = 0; i < 30; i++) bench.send(line_write(uint8_t(i % 3), 0x7200 + uint64_t(i), 1));
  bench.drain();

  // A donor without ways sends everything that misses to memory
  bank.part_ways[donor] = 0;
  bench.wait_unlocked();
  bench.load_shadow(bank);
  bench.commit();
  for (SliceModel& model : bench.slices.slice) model.config.nack = 0;
  for (int i = 0; i < 20; i++) bench.send(line_write(uint8_t(i), 0x7300 + uint64_t(i), 1 + i % 2));
  bench.drain();
  if (bench.scoreboard.fallbacks() == 0) report().error("no stash fell back");
}
