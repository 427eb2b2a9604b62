#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

// A read set up in the cycle after the previous transfer completed
ApbResult read_next(Bench& bench, const ApbResult& previous, uint16_t addr) {
  ApbResult read = bench.access(false, addr, 0);
  check(read.cycle == previous.cycle + 2 + uint64_t(read.wait_states),
        "read of 0x%04x completed in cycle %llu after %d wait states, not set up in cycle %llu", addr, ull(read.cycle),
        read.wait_states, ull(previous.cycle + 1));
  return read;
}

void check_write(const ApbResult& write, int index, const char* where) {
  check(!write.slverr && write.wait_states == 0, "%s: TAG_ENTRY[%d] write PSLVERR %d after %d wait states, expected "
        "none", where, index, write.slverr, write.wait_states);
}

void check_read(const ApbResult& read, int index, uint32_t entry, const char* where) {
  check(!read.slverr && read.data == entry && read.wait_states == kTagReadWaits,
        "%s: TAG_ENTRY[%d] read 0x%08x PSLVERR %d after %d wait states, expected 0x%08x after %d", where, index,
        read.data, read.slverr, read.wait_states, entry, kTagReadWaits);
}

}  // namespace

// A TAG_ENTRY write set up in the first cycle after reset waits for the sweep, and a read of the entry in the
// next transfer returns it; after INIT_DONE a write has no wait state and a read has one, and an access that
// the lock refuses has none
BSS_TEST(tag_write_after_reset) {
  begin(bench, "tag_write_after_reset", 200000);
  bench.start();

  // Write in the first cycle out of reset, then the read back to back
  for (int round = 0; round < 6; round++) {
    bench.reset(int(bench.rng.range(1, 6)));
    uint64_t release = bench.release_cycle();
    int index = round == 0 ? 0 : round == 1 ? kTags - 1 : int(bench.rng.range(0, kTags - 1));
    uint32_t entry = uint32_t(bench.rng.next());
    uint64_t first = bench.out_of_reset_cycle();
    step_to(bench, first);
    check(bench.active(), "round %d: block not out of reset in cycle %llu", round, ull(bench.cycle()));
    bench.apb.start(true, reg::tag_entry(index), entry);
    bench.wait_until([&] { return bench.apb.done(); }, 2 * kInitDoneLimit, "TAG_ENTRY write after reset");
    ApbResult write = bench.apb.result();
    check(!write.slverr && write.wait_states > 0 && write.cycle <= release + kInitDoneLimit,
          "round %d: TAG_ENTRY[%d] write set up in cycle %llu (reset released in %llu) completed in cycle %llu "
          "after %d wait states, PSLVERR %d", round, index, ull(first), ull(release), ull(write.cycle),
          write.wait_states, write.slverr);

    ApbResult read = read_next(bench, write, reg::tag_entry(index));
    check_read(read, index, entry, "after reset");
    if (round % 2) {
      int other = (index + 1 + int(bench.rng.range(0, kTags - 2))) % kTags;
      check_read(read_next(bench, read, reg::tag_entry(other)), other, 0, "other entry after reset");
    }
    check(bench.status() & reg::kStatusInitDone, "round %d: INIT_DONE reads 0 after the tag write completed", round);
    report().info("round %d: released in %llu, write of TAG_ENTRY[%d] set up in %llu completed in %llu after %d "
                  "wait states, read completed in %llu", round, ull(release), index, ull(first),
                  ull(write.cycle), write.wait_states, ull(read.cycle));
  }
  bench.configure(steering_bank());

  // Write then read back to back after INIT_DONE, of one entry and of a neighbour
  for (int i = 0; i < 48; i++) {
    int index = int(bench.rng.range(0, kTags - 1));
    uint32_t entry = uint32_t(bench.rng.next());
    ApbResult write = bench.write(reg::tag_entry(index), entry);
    check_write(write, index, "after INIT_DONE");
    ApbResult read = read_next(bench, write, reg::tag_entry(index));
    check_read(read, index, entry, "after INIT_DONE");
    if (i % 4 == 3) {
      ApbResult rule = read_next(bench, read, reg::rule_ctrl(i % kRules));
      check(rule.wait_states == 0, "RULE_CTRL read after a tag read took %d wait states", rule.wait_states);
      ApbResult second = bench.write(reg::tag_entry(index), ~entry);
      check_write(second, index, "second write");
      check_read(read_next(bench, second, reg::tag_entry(index)), index, ~entry, "second write");
    }
  }

  // A corrected word read back to back sets CORRECTED, which ECC_STATUS shows in the next transfer
  int shadow = bench.model.active_bank() ^ 1;
  int corrected_index = 777;
  uint32_t corrected_entry = uint32_t(bench.rng.next());
  bench.inject(uint64_t(1) << bench.rng.range(0, 31));
  ApbResult planted = bench.write(reg::tag_entry(corrected_index), corrected_entry);
  check_write(planted, corrected_index, "corrected word");
  ApbResult found = read_next(bench, planted, reg::tag_entry(corrected_index));
  check_read(found, corrected_index, corrected_entry, "corrected word");
  tag_ecc::Status status;
  status.correct(shadow, corrected_index);
  ApbResult shown = read_next(bench, found, tag_ecc::kStatus);
  check(shown.data == status.pack(), "ECC_STATUS 0x%08x in the transfer after the corrected read, expected 0x%08x",
        shown.data, status.pack());
  bench.write(tag_ecc::kStatus, 3);

  // Refused by the lock: PSLVERR without a wait state
  Bank bank = steering_bank();
  bench.configure(bank);
  const int slice = 5;
  Watch watch(bench);
  watch.ready_low[slice] = true;
  uint64_t serial = bench.upstream().next_serial();
  bench.send(line_burst(9, page_line(7000, 3), slice_tag(slice)));
  bench.wait_until([&] { return bench.scoreboard.record(serial) != nullptr; }, 200, "old-epoch line accepted");
  bench.commit();
  for (int index : {3, 900}) {
    ApbResult write = bench.write(reg::tag_entry(index), 0x12345678u);
    check(write.slverr && write.wait_states == 0, "locked TAG_ENTRY[%d] write: PSLVERR %d after %d wait states",
          index, write.slverr, write.wait_states);
    ApbResult read = read_next(bench, write, reg::tag_entry(index));
    check(read.slverr && read.data == 0 && read.wait_states == 0,
          "locked TAG_ENTRY[%d] read: 0x%08x PSLVERR %d after %d wait states", index, read.data, read.slverr,
          read.wait_states);
  }
  watch.ready_low[slice] = false;
  settle(bench);
  bench.wait_unlocked();
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  for (int index : {3, 900}) {
    uint32_t entry = uint32_t(bench.rng.next());
    ApbResult write = bench.write(reg::tag_entry(index), entry);
    check_write(write, index, "after the release");
    check_read(read_next(bench, write, reg::tag_entry(index)), index, entry, "after the release");
  }
  verdict("tag_write_after_reset");
}
