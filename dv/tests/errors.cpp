#include "tests.h"

using namespace bss;

namespace {

BurstRequest tagged_write(uint8_t awid, uint64_t line, int tag, int len = 0) {
  BurstRequest burst;
  burst.awid = awid;
  burst.addr = line << 6;
  burst.len = uint8_t(len);
  burst.user.tph = true;
  burst.user.st = uint16_t(tag);
  burst.user.rid = uint16_t(0x300 + awid);
  return burst;
}

// Feeds the upstream master from the cycle hook until stopped
struct Feeder {
  Bench& bench;
  TrafficProfile profile;
  bool on = false;
  Feeder(Bench& bench_in, const TrafficProfile& profile_in) : bench(bench_in), profile(profile_in) {
    bench.on_cycle = [this] {
      if (!on || bench.upstream().queued_bursts() >= 4) return;
      bench.send(make_burst(profile, bench.rng));
      if (bench.rng.chance(profile.read_chance)) bench.read_lines(make_read(profile, bench.rng));
    };
  }
  ~Feeder() { bench.on_cycle = nullptr; }
};

}  // namespace

// Narrow, FIXED, WRAP, burst type 3 and AWSIZE 7, with reads to the same lines
BSS_TEST(burst_types) {
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 2, 12);
  BankOptions options;
  options.steer = kSteerTph;
  options.limit_min = 20;
  options.limit_max = 60;
  bench.configure(random_bank(bench.rng, options, pool));
  bench.upstream().config.w_gap = 0.2;
  bench.upstream().config.bready = 0.7;
  bench.upstream().config.rready = 0.7;
  bench.slices.configure(SliceConfig{0.8, 2, 20, 0.02, 1, 30, false});

  TrafficProfile profile;
  profile.lines = pool;
  profile.pool_chance = 0.9;
  profile.id_count = 16;
  profile.narrow = 0.3;
  profile.fixed = 0.2;
  profile.wrap = 0.25;
  profile.odd = 0.1;
  profile.read_chance = 0.3;
  Feeder feeder(bench, profile);
  feeder.on = true;
  bench.step(6000);
  feeder.on = false;
}

// Malformed sideband and the reserved action in every steering mode
BSS_TEST(sideband) {
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 2, 16);
  TrafficProfile profile;
  profile.lines = pool;
  profile.malformed = 0.15;
  profile.tph_absent = 0.1;
  profile.id_count = 32;
  Feeder feeder(bench, profile);

  for (int steer = kSteerTph; steer <= kSteerOff; steer++) {
    BankOptions options;
    options.steer = steer;
    options.reserved = 0.15;
    bench.configure(random_bank(bench.rng, options, pool));
    feeder.on = true;
    for (int round = 0; round < 6; round++) {
      bench.step(200);
      for (int i = 0; i < 6; i++) bench.pop_errlog();
    }
    feeder.on = false;
    bench.drain();
    bench.errlog_lost();
  }
}

// Memory SLVERR and DECERR, including an error on the first line of a burst whose later beats come late
BSS_TEST(memory_errors) {
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 40;
  bank.tag[1] = TagEntry{kActionMemory, false, 0, 0, 0, 0xFFFF}.encode();
  bank.tag[2] = TagEntry{kActionStashHome, false, 0, 0, 2, 0xFFFF}.encode();
  bench.configure(bank);

  // First beat in error, the rest much later
  bench.upstream().config.w_lead = -1;
  bench.upstream().config.w_delay_max = 0;
  for (int resp : {kRespSlverr, kRespDecerr}) {
    uint64_t line = resp == kRespSlverr ? 0x9000 : 0x9100;
    bench.memory.inject_error(line, resp);
    uint64_t before = bench.scoreboard.accepted_lines();
    bench.send(tagged_write(3, line, 1, 3));
    bench.wait_until([&] { return bench.scoreboard.accepted_lines() > before; }, 400, "first beat");
    bench.upstream().config.w_gap = 0.99;
    bench.step(150);
    bench.upstream().config.w_gap = 0;
    bench.drain();
  }

  // Mixed bursts, stash and memory lines, with random errors
  bench.upstream().config.w_lead = 0;
  bench.memory.config.slverr = 0.05;
  bench.memory.config.decerr = 0.03;
  for (int i = 0; i < 200; i++) {
    uint64_t line = 0xA000 + uint64_t(bench.rng.range(0, 200));
    int len = i % 4;
    if (int(line & 63) + len > 63) line -= uint64_t(int(line & 63) + len - 63);
    bench.send(tagged_write(uint8_t(i % 9), line, 1 + i % 2, len));
  }
  bench.drain();
  bench.memory.config.slverr = bench.memory.config.decerr = 0;
}

// Slice protocol errors, error log order, LOST and the interrupt
BSS_TEST(errlog_counters) {
  bench.start();
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 40;
  for (int s = 0; s < kSlices; s++) bank.tag[s] = TagEntry{kActionStashHome, true, s, 0, s % 8, 0xFFFF}.encode();
  bank.tag[20] = TagEntry{kActionReserved, false, 0, 0, 0, 0}.encode();
  bank.tag[21] = TagEntry{kActionMemory, false, 0, 0, 0, 0}.encode();
  bench.configure(bank);
  bench.write(reg::kIrqEnable, 3);
  bench.check_irq();

  // One error of each cause, far apart, read back in order
  SliceConfig slow;
  slow.latency_min = 20;
  slow.latency_max = 30;
  bench.slices.configure(slow);

  bench.slices.slice[3].inject(SliceFault::kRspIdle);
  bench.step(20);
  bench.check_irq();
  bench.send(tagged_write(1, 0xB000, 5, 3));
  bench.step(12);
  bench.slices.slice[5].inject(SliceFault::kRspTag);
  bench.drain();

  bench.slices.slice[7].config.nack = 1.0;
  bench.slices.slice[7].inject(SliceFault::kAckInWindow);
  for (int i = 0; i < 4; i++) bench.send(tagged_write(uint8_t(10 + i), 0xB100 + uint64_t(i), 7));
  bench.step(60);
  bench.slices.slice[7].config.nack = 0;
  bench.drain();

  bench.slices.slice[9].inject_credit(30);
  bench.step(20);
  BurstRequest malformed = tagged_write(2, 0xB200, 0);
  malformed.user.tph = false;
  malformed.user.ph = 2;
  bench.send(malformed);
  bench.step(20);
  BurstRequest range = tagged_write(2, 0xB201, 0);
  range.user.st = 4000;
  bench.send(range);
  bench.step(20);
  bench.send(tagged_write(2, 0xB202, 20));
  bench.step(20);
  bench.memory.inject_error(0xB203, kRespSlverr);
  bench.send(tagged_write(2, 0xB203, 21));
  bench.drain();
  bench.step(20);
  bench.check_irq();

  int level = int(bench.read(reg::kErrlogStatus) & 0x1F);
  if (level != 8) report().error("ERRLOG_STATUS.LEVEL %d after eight separate errors", level);
  static const int order[] = {kCauseRspIdle, kCauseRspTag, kCauseAckInWindow, kCauseCreditUnderflow,
                              kCauseNoTph, kCauseStRange, kCauseReservedAction, kCauseMemWrite};
  for (int cause : order) {
    ErrlogEntry entry = bench.pop_errlog();
    if (!entry.valid || entry.cause != cause)
      report().error("error log entry cause %d, expected %d", entry.valid ? entry.cause : -1, cause);
  }
  bench.step(4);
  bench.check_irq();

  // Overflow: forty malformed lines back to back
  for (int i = 0; i < 10; i++) {
    BurstRequest burst = tagged_write(uint8_t(40 + i), 0xC000 + uint64_t(4 * i), 0, 3);
    burst.user.tph = false;
    burst.user.st = 9;
    bench.send(burst);
  }
  bench.drain();
  uint32_t status = bench.read(reg::kErrlogStatus);
  if ((status & 0x1F) != kErrlogDepth || (status >> 16) != 24)
    report().error("ERRLOG_STATUS 0x%08x after 40 errors, expected LEVEL 16 and LOST 24", status);
  bench.errlog_lost();
  for (int i = 0; i < 5; i++) bench.pop_errlog();

  // Counters read under traffic
  TrafficProfile profile;
  profile.tag_max = 15;
  profile.id_count = 64;
  for (int i = 0; i < 100; i++) bench.send(make_burst(profile, bench.rng));
  for (int p = 0; p < 8; p++) {
    bench.read(reg::stash_count(p));
    bench.read(reg::fallback_count(p));
  }
}
