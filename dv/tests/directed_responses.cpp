#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

uint32_t errlog_level(Bench& bench) { return bench.read(reg::kErrlogStatus) & 0x1F; }

// Pops one entry and checks it against what the case raised
void expect_entry(Bench& bench, int cause, int source, uint16_t source_mask, uint64_t line_addr, const char* what) {
  uint32_t irq_status = bench.read(reg::kIrqStatus);
  check(irq_status & reg::kIrqErrlogNotEmpty, "%s: ERRLOG_NOT_EMPTY clear with an entry logged", what);
  ErrlogEntry entry = bench.pop_errlog();
  check(entry.valid, "%s: no valid entry in the error log", what);
  if (!entry.valid) return;
  check(entry.cause == cause, "%s: CAUSE %d, expected %d", what, entry.cause, cause);
  check((entry.source & source_mask) == source, "%s: SOURCE 0x%04x, expected 0x%04x in bits 0x%04x", what,
        entry.source, source, source_mask);
  check(entry.line_addr == line_addr, "%s: line address 0x%llx, expected 0x%llx", what, ull(entry.line_addr),
        ull(line_addr));
  report().info("%s: cause %d source 0x%04x line 0x%llx", what, entry.cause, entry.source, ull(entry.line_addr));
}

void wait_level(Bench& bench, uint32_t level, const char* what) {
  uint64_t end = bench.cycle() + 400;
  while (errlog_level(bench) < level && bench.cycle() < end) bench.step(4);
  check(errlog_level(bench) == level, "%s: LEVEL %u, expected %u", what, errlog_level(bench), level);
}

}  // namespace

// DR5: SLVERR on an early beat while later beats of the burst are still to come
BSS_TEST(dr5_slverr_early_beat) {
  begin(bench, "dr5_slverr_early_beat", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);

  struct Case {
    int early_beats;  // beats accepted before the pause
    int resp[4];
    int expected;
  };
  const Case cases[] = {
      {1, {kRespSlverr, kRespOkay, kRespOkay, kRespOkay}, kRespSlverr},
      {1, {kRespSlverr, kRespOkay, kRespDecerr, kRespOkay}, kRespDecerr},
      {1, {kRespDecerr, kRespOkay, kRespOkay, kRespSlverr}, kRespDecerr},
      {2, {kRespOkay, kRespSlverr, kRespOkay, kRespOkay}, kRespSlverr},
  };
  int number = 0;
  for (const Case& test_case : cases) {
    number++;
    uint64_t line = page_line(1200 + number, 0);
    for (int beat = 0; beat < 4; beat++)
      if (test_case.resp[beat] != kRespOkay) bench.memory.inject_error(line + uint64_t(beat), test_case.resp[beat]);
    uint64_t serial = bench.upstream().next_serial();
    size_t w_before = watch.w_cycles.size();
    size_t b_before = watch.b_responses.size();
    watch.each_cycle = [&](uint64_t) {
      if (watch.w_cycles.size() == w_before + size_t(test_case.early_beats)) bench.upstream().config.w_gap = 1.0;
    };
    bench.send(line_burst(6, line, kMemoryTag, 4));

    // The later beats follow well after the early lines got their memory B
    bench.wait_until([&] { return bench.upstream().config.w_gap == 1.0; }, 200, "early beats");
    watch.each_cycle = nullptr;
    uint64_t last_early = serial + uint64_t(test_case.early_beats) - 1;
    bench.wait_until([&] { return history(bench, last_early).channel >= 0; }, 400, "early lines landed");
    bench.step(60);
    check(watch.b_responses.size() == b_before, "case %d: B sent before the later beats were accepted", number);
    bench.upstream().config.w_gap = 0;
    settle(bench);

    check(watch.b_responses.size() == b_before + 1, "case %d: %zu B responses, expected 1", number,
          watch.b_responses.size() - b_before);
    if (watch.b_responses.size() > b_before) {
      const Watch::UpstreamB& b = watch.b_responses[b_before];
      uint64_t last_land = 0;
      for (int beat = 0; beat < 4; beat++)
        last_land = std::max(last_land, history(bench, serial + uint64_t(beat)).land_cycle);
      check(b.id == 6 && b.resp == test_case.expected, "case %d: B id %d resp %d, expected id 6 resp %d", number, b.id,
            b.resp, test_case.expected);
      check(b.cycle > last_land, "case %d: B in cycle %llu, last line landed in %llu", number, ull(b.cycle),
            ull(last_land));
      check(history(bench, serial).land_cycle < history(bench, serial + 3).accept_cycle,
            "case %d: the first line did not land before the last beat was accepted", number);
      report().info("case %d: first line landed %llu, last beat accepted %llu, B resp %d in %llu", number,
                    ull(history(bench, serial).land_cycle), ull(history(bench, serial + 3).accept_cycle), b.resp,
                    ull(b.cycle));
    }
    for (int beat = 0; beat < 4; beat++)
      if (test_case.resp[beat] != kRespOkay)
        expect_entry(bench, kCauseMemWrite, kRid, 0xFFFF, line + uint64_t(beat), "MEM_WRITE");
  }
  verdict("dr5_slverr_early_beat");
}

// R3: with BREADY low, lines land and free their entries, and records stop bursts at 128
BSS_TEST(rv3_bready_low_records) {
  begin(bench, "rv3_bready_low_records", 200000);
  bench.start();
  bench.configure(steering_bank());
  bench.slices.slice[4].config.latency_min = 4;
  bench.slices.slice[4].config.latency_max = 8;
  Watch watch(bench);

  for (int beats : {1, 4}) {
    bench.upstream().config.bready = 0;
    size_t w_before = watch.w_cycles.size();
    int bursts = 150;
    for (int i = 0; i < bursts; i++)
      bench.send(line_burst(uint8_t(i % 8), page_line(1300 + 200 * beats + i, 0), i % 3 == 0 ? kMemoryTag : slice_tag(4),
                            beats));
    // Accepted lines land while their records stay held
    uint64_t last_w = bench.cycle();
    size_t seen = watch.w_cycles.size();
    uint64_t limit = bench.cycle() + 20000;
    while ((bench.cycle() < last_w + 400 || bench.scoreboard.unlanded() > 0) && bench.cycle() < limit) {
      bench.step(10);
      if (watch.w_cycles.size() != seen) {
        seen = watch.w_cycles.size();
        last_w = bench.cycle();
      }
    }
    size_t lines = watch.w_cycles.size() - w_before;
    check(lines == size_t(128 * beats), "%d-line bursts: %zu lines accepted with BREADY low, expected %d (128 bursts)",
          beats, lines, 128 * beats);
    check(bench.scoreboard.unlanded() == 0, "%d-line bursts: %zu lines not landed with BREADY low", beats,
          bench.scoreboard.unlanded());
    check(bench.pins().bvalid, "%d-line bursts: no B offered", beats);
    report().info("%d-line bursts with BREADY low: %zu lines accepted, most in flight %zu", beats, lines,
                  watch.max_in_flight);
    bench.upstream().config.bready = 1;
    settle(bench);
  }
  verdict("rv3_bready_low_records");
}

// One error of every cause, read back from the log, then overflow and a same-cycle loss
BSS_TEST(err_log_causes) {
  begin(bench, "err_log_causes", 200000);
  bench.start();
  Bank bank = steering_bank();
  bank.tag[30] = TagEntry{kActionReserved, false, 0, 0, 1, 0xFFFF}.encode();
  bench.configure(bank);
  Watch watch(bench);
  check(errlog_level(bench) == 0 && !(bench.read(reg::kErrlogInfo) >> 31), "error log not empty after reset");

  // Sideband and reserved action
  uint64_t line = page_line(1400, 1);
  BurstRequest burst = line_burst(1, line, 0);
  burst.user.st = 0x0500;
  burst.user.rid = 0x0101;
  bench.send(burst);
  wait_level(bench, 1, "SIDEBAND_ST_RANGE");
  expect_entry(bench, kCauseStRange, 0x0101, 0xFFFF, line, "SIDEBAND_ST_RANGE");

  line = page_line(1400, 2);
  burst = line_burst(1, line, 0);
  burst.user.tph = false;
  burst.user.ph = 2;
  burst.user.rid = 0x0102;
  bench.send(burst);
  wait_level(bench, 1, "SIDEBAND_NO_TPH");
  expect_entry(bench, kCauseNoTph, 0x0102, 0xFFFF, line, "SIDEBAND_NO_TPH");

  line = page_line(1400, 3);
  burst = line_burst(1, line, 30);
  burst.user.rid = 0x0103;
  bench.send(burst);
  wait_level(bench, 1, "RESERVED_ACTION");
  expect_entry(bench, kCauseReservedAction, 0x0103, 0xFFFF, line, "RESERVED_ACTION");

  // Slice protocol errors
  bench.slices.slice[6].inject(SliceFault::kRspIdle);
  wait_level(bench, 1, "SLICE_RSP_IDLE");
  expect_entry(bench, kCauseRspIdle, 6, 0x000F, 0, "SLICE_RSP_IDLE");

  bench.slices.slice[4].inject(SliceFault::kRspTag);
  bench.send(line_burst(2, page_line(1400, 4), slice_tag(4)));
  wait_level(bench, 1, "SLICE_RSP_TAG");
  expect_entry(bench, kCauseRspTag, 4, 0x000F, 0, "SLICE_RSP_TAG");

  bench.slices.slice[4].config.latency_min = 10;
  bench.slices.slice[4].config.latency_max = 10;
  watch.nack_lines[4].insert(page_line(1400, 5));
  bench.slices.slice[4].inject(SliceFault::kAckInWindow);
  bench.send(line_burst(3, page_line(1400, 5), slice_tag(4)));
  bench.step(1);
  bench.send(line_burst(4, page_line(1400, 6), slice_tag(4)));
  wait_level(bench, 1, "SLICE_ACK_IN_WINDOW");
  expect_entry(bench, kCauseAckInWindow, 4, 0x000F, 0, "SLICE_ACK_IN_WINDOW");
  settle(bench);

  bench.slices.slice[7].inject_credit(9);
  wait_level(bench, 1, "CREDIT_UNDERFLOW");
  expect_entry(bench, kCauseCreditUnderflow, 7 | (9 << 8), 0x1F0F, 0, "CREDIT_UNDERFLOW");

  // Memory write error
  line = page_line(1400, 7);
  bench.memory.inject_error(line, kRespDecerr);
  burst = line_burst(5, line, kMemoryTag);
  burst.user.rid = 0x0108;
  bench.send(burst);
  settle(bench);
  wait_level(bench, 1, "MEM_WRITE");
  expect_entry(bench, kCauseMemWrite, 0x0108, 0xFFFF, line, "MEM_WRITE");

  // Twenty malformed lines in twenty cycles: sixteen logged, four lost
  line = page_line(1401, 0);
  burst = line_burst(6, line, 0, 20);
  burst.user.tph = false;
  burst.user.st = 3;
  burst.user.rid = 0x0120;
  bench.send(burst);
  settle(bench);
  uint32_t status = bench.read(reg::kErrlogStatus);
  check((status & 0x1F) == 16 && (status >> 16) == 4, "overflow: LEVEL %u LOST %u, expected 16 and 4", status & 0x1F,
        status >> 16);
  for (int i = 0; i < 16; i++) {
    char what[48];
    std::snprintf(what, sizeof(what), "overflow entry %d", i);
    expect_entry(bench, kCauseNoTph, 0x0120, 0xFFFF, line + uint64_t(i), what);
  }
  check(bench.errlog_lost() == 4, "LOST did not read 4");
  check((bench.read(reg::kErrlogStatus) >> 16) == 0, "LOST not cleared by the write");

  // Two slices answer with nothing outstanding in the same cycle: the lower slice is logged
  watch.each_cycle = [&](uint64_t) {
    bench.slices.slice[2].inject(SliceFault::kRspIdle);
    bench.slices.slice[5].inject(SliceFault::kRspIdle);
    watch.each_cycle = nullptr;
  };
  bench.step(2);
  wait_level(bench, 1, "same-cycle errors");
  bench.step(20);
  status = bench.read(reg::kErrlogStatus);
  check((status & 0x1F) == 1 && (status >> 16) == 1, "same-cycle errors: LEVEL %u LOST %u, expected 1 and 1",
        status & 0x1F, status >> 16);
  expect_entry(bench, kCauseRspIdle, 2, 0x000F, 0, "same-cycle errors");
  bench.errlog_lost();

  // POP on an empty log does nothing
  bench.write(reg::kErrlogPop, 1);
  status = bench.read(reg::kErrlogStatus);
  check(status == 0, "ERRLOG_STATUS 0x%08x after a POP of the empty log", status);
  check(!(bench.read(reg::kIrqStatus) & reg::kIrqErrlogNotEmpty), "ERRLOG_NOT_EMPTY set with the log empty");
  verdict("err_log_causes");
}

// Both interrupt causes, each enabled, cleared and masked, with the irq edge timed
BSS_TEST(irq_enable_clear) {
  begin(bench, "irq_enable_clear", 100000);
  bench.start();
  check(bench.read(reg::kIrqEnable) == 0 && bench.read(reg::kIrqStatus) == 0 && !bench.top()->irq,
        "interrupt registers or irq not zero after reset");
  bench.configure(steering_bank());
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  Watch watch(bench);

  // irq after an APB write whose access phase was in cycle e, expected to change in e + 2 if at all
  auto expect_after = [&](const ApbResult& write, bool level, const char* what) {
    step_to(bench, write.cycle + 4);
    const std::vector<uint64_t>& edges = level ? watch.irq_rises : watch.irq_falls;
    uint64_t changed = 0;
    for (uint64_t edge : edges)
      if (edge > write.cycle && edge <= write.cycle + 4) changed = edge;
    check(bool(bench.top()->irq) == level, "%s: irq %d, expected %d", what, bench.top()->irq, level);
    if (changed)
      check(changed == write.cycle + 2, "%s: irq changed in cycle %llu, write access phase in %llu (expected +2)", what,
            ull(changed), ull(write.cycle));
    report().info("%s: irq %d, edge %lld cycles after the write", what, level,
                  changed ? (long long)(changed - write.cycle) : -1LL);
  };

  // COMMIT_DONE, masked first
  bench.commit();
  bench.wait_unlocked();
  bench.step(4);
  check(bench.read(reg::kIrqStatus) & reg::kIrqCommitDone, "COMMIT_DONE not set after the lock cleared");
  check(!bench.top()->irq, "irq high with IRQ_ENABLE 0");
  expect_after(bench.write(reg::kIrqEnable, reg::kIrqCommitDone), true, "enable COMMIT_DONE");
  expect_after(bench.write(reg::kIrqStatus, reg::kIrqErrlogNotEmpty), true, "write 1 to the read-only bit");
  expect_after(bench.write(reg::kIrqStatus, reg::kIrqCommitDone), false, "clear COMMIT_DONE");
  check(!(bench.read(reg::kIrqStatus) & reg::kIrqCommitDone), "COMMIT_DONE not cleared by W1C");

  // COMMIT_DONE under traffic: irq follows the lock
  bench.slices.slice[4].config.latency_min = 60;
  bench.slices.slice[4].config.latency_max = 60;
  for (int i = 0; i < 6; i++) bench.send(line_burst(uint8_t(i), page_line(1500, i), slice_tag(4)));
  bench.step(10);
  size_t rises = watch.irq_rises.size();
  uint64_t commit = bench.commit();
  bench.wait_until([&] { return watch.irq_rises.size() > rises; }, 1000, "COMMIT_DONE interrupt");
  uint64_t last_land = 0;
  for (int s = 0; s < kSlices; s++)
    for (const Watch::SliceRequest& request : watch.requests[s])
      if (request.response != kNever && !request.nack) last_land = std::max(last_land, request.response);
  // Lock clear from L + 1 to L + 4, IRQ_STATUS a cycle later, irq one more
  if (watch.irq_rises.size() > rises)
    check(watch.irq_rises[rises] >= last_land + 3 && watch.irq_rises[rises] <= last_land + 6,
          "irq rose in cycle %llu, last old-epoch line landed in %llu (expected %llu to %llu)",
          ull(watch.irq_rises[rises]), ull(last_land), ull(last_land + 3), ull(last_land + 6));
  check(!(bench.status() & reg::kStatusShadowLocked), "SHADOW_LOCKED set after COMMIT_DONE");
  report().info("commit in %llu, last line landed %llu, irq rose %llu", ull(commit), ull(last_land),
                watch.irq_rises.size() > rises ? ull(watch.irq_rises[rises]) : 0ull);
  expect_after(bench.write(reg::kIrqEnable, 0), false, "mask COMMIT_DONE");
  expect_after(bench.write(reg::kIrqEnable, reg::kIrqCommitDone), true, "unmask COMMIT_DONE");
  expect_after(bench.write(reg::kIrqStatus, reg::kIrqCommitDone), false, "clear COMMIT_DONE again");

  // ERRLOG_NOT_EMPTY
  expect_after(bench.write(reg::kIrqEnable, reg::kIrqErrlogNotEmpty | reg::kIrqCommitDone), false,
               "enable ERRLOG_NOT_EMPTY with the log empty");
  BurstRequest burst = line_burst(9, page_line(1501, 0), 0);
  burst.user.tph = false;
  burst.user.ph = 1;
  size_t before = watch.irq_rises.size();
  bench.send(burst);
  bench.wait_until([&] { return watch.irq_rises.size() > before; }, 300, "ERRLOG_NOT_EMPTY interrupt");
  check(bench.read(reg::kIrqStatus) == reg::kIrqErrlogNotEmpty, "IRQ_STATUS is not ERRLOG_NOT_EMPTY alone");
  expect_after(bench.write(reg::kIrqStatus, reg::kIrqErrlogNotEmpty), true, "W1C of the level bit");
  uint32_t info = bench.read(reg::kErrlogInfo);
  check(info >> 31, "no valid error entry");
  bench.pop_errlog();
  ApbResult pop;
  pop.cycle = bench.cycle() - 1;
  expect_after(pop, false, "pop the only entry");
  verdict("irq_enable_clear");
}

// Counters after random traffic with NACKs, donors, reserved actions, malformed sideband and a shrinking
// commit, each line counted from what was seen at the ports
BSS_TEST(counters_with_nacks) {
  begin(bench, "counters_with_nacks", 400000);
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 6, 16);
  BankOptions options;
  options.steer = kSteerTph;
  options.limit_min = 2;
  options.limit_max = 10;
  options.reserved = 0.05;
  options.narrow_ways = 0.3;
  options.donor_mode = 1;
  Bank banks[2];
  banks[0] = random_bank(bench.rng, options, pool);
  options.donor_mode = 0;
  banks[1] = random_bank(bench.rng, options, pool);
  bench.configure(banks[0]);
  SliceConfig config;
  config.nack = 0.08;
  bench.slices.configure(config);
  Watch watch(bench);

  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = 32;
  profile.malformed = 0.02;
  struct Sent {
    uint64_t first_serial;
    int beats;
    Sideband user;
  };
  std::vector<Sent> sent;
  auto run = [&](uint64_t cycles) {
    uint64_t end = bench.cycle() + cycles;
    while (bench.cycle() < end) {
      while (bench.upstream().queued_bursts() < 4) {
        BurstRequest burst = make_burst(profile, bench.rng);
        sent.push_back(Sent{bench.upstream().next_serial(), burst.beat_count(), burst.user});
        bench.send(burst);
      }
      bench.step();
    }
  };

  // ACKs seen so far per partition; a counter may lag them but never lead
  auto acks_until = [&](int partition, uint64_t cycle) {
    uint64_t acks = 0;
    for (int s = 0; s < kSlices; s++)
      for (const Watch::SliceRequest& request : watch.requests[s])
        if (request.response <= cycle && !request.nack && request.partition == partition) acks++;
    return acks;
  };
  struct Sample {
    int partition;
    bool stash;
    uint32_t value;
  };
  std::vector<Sample> samples;
  auto sample_counters = [&]() {
    for (int p = 0; p < 8; p++) {
      ApbResult stash = bench.access(false, reg::stash_count(p), 0);
      check(stash.data <= acks_until(p, stash.cycle), "STASH_COUNT[%d] read %u in cycle %llu, ahead of %llu ACKs", p,
            stash.data, ull(stash.cycle), ull(acks_until(p, stash.cycle)));
      samples.push_back(Sample{p, true, stash.data});
      samples.push_back(Sample{p, false, bench.read(reg::fallback_count(p))});
    }
  };

  run(3000);
  sample_counters();
  bench.load_shadow(banks[1]);
  uint64_t commit = bench.commit();
  run(3000);
  sample_counters();
  settle(bench);

  // Expected counts, from each line's epoch, sideband and requests
  uint64_t stash_expected[kPartitions] = {};
  uint64_t fallback_certain[kPartitions] = {};
  uint64_t fallback_either[kPartitions] = {};
  uint64_t either_total = 0;
  uint64_t stash_lines = 0;
  for (const Sent& burst : sent) {
    for (int beat = 0; beat < burst.beats; beat++) {
      const LineRecord& line = history(bench, burst.first_serial + uint64_t(beat));
      if (!burst.user.tph || burst.user.st >= kTags) continue;
      const Bank& bank = banks[line.accept_cycle <= commit ? 0 : 1];
      TagEntry entry = TagEntry::decode(bank.tag[burst.user.st]);
      if (entry.action != kActionStashNear && entry.action != kActionStashHome) continue;
      stash_lines++;
      if (line.channel >= 0 && line.channel < kSlices) {
        int partition = -1;
        for (const Watch::SliceRequest& request : watch.requests[line.channel])
          if (request.response == line.land_cycle && !request.nack) partition = request.partition;
        check(partition >= 0, "line %llu landed on slice %d with no ACK seen", ull(burst.first_serial + beat),
              line.channel);
        if (partition >= 0) stash_expected[partition]++;
      } else if (line.first_channel >= 0 && line.first_channel < kSlices) {
        int partition = -1;
        for (const Watch::SliceRequest& request : watch.requests[line.first_channel])
          if (request.first_valid == line.first_request_cycle) partition = request.partition;
        check(partition >= 0, "line %llu NACKed on slice %d with no request seen", ull(burst.first_serial + beat),
              line.first_channel);
        if (partition >= 0) fallback_certain[partition]++;
      } else {
        // A decision fallback counts in the entry's partition, a redirected donor stash in the donor
        int donor = int((bank.mode >> 8) & 0x1F);
        bool donor_mode = (bank.mode >> 4) & 1;
        if (donor_mode && donor != entry.partition) {
          fallback_either[entry.partition]++;
          fallback_either[donor]++;
          either_total++;
        } else {
          fallback_certain[entry.partition]++;
        }
      }
    }
  }

  uint64_t fallback_total = 0;
  uint64_t certain_total = 0;
  uint32_t final_stash[kPartitions];
  uint32_t final_fallback[kPartitions];
  for (int p = 0; p < kPartitions; p++) {
    final_stash[p] = bench.read(reg::stash_count(p));
    final_fallback[p] = bench.read(reg::fallback_count(p));
    check(final_stash[p] == stash_expected[p], "STASH_COUNT[%d] %u when idle, %llu ACKed stashes", p, final_stash[p],
          ull(stash_expected[p]));
    check(final_fallback[p] >= fallback_certain[p] && final_fallback[p] <= fallback_certain[p] + fallback_either[p],
          "FALLBACK_COUNT[%d] %u when idle, expected %llu to %llu", p, final_fallback[p], ull(fallback_certain[p]),
          ull(fallback_certain[p] + fallback_either[p]));
    fallback_total += final_fallback[p];
    certain_total += fallback_certain[p];
  }
  check(fallback_total == certain_total + either_total, "FALLBACK_COUNT total %llu, %llu stash lines went to memory",
        ull(fallback_total), ull(certain_total + either_total));
  for (const Sample& sample : samples) {
    uint32_t final_value = sample.stash ? final_stash[sample.partition] : final_fallback[sample.partition];
    check(sample.value <= final_value, "%s[%d] read %u under traffic, above its final %u",
          sample.stash ? "STASH_COUNT" : "FALLBACK_COUNT", sample.partition, sample.value, final_value);
  }

  uint64_t stash_total = 0;
  for (int p = 0; p < kPartitions; p++) stash_total += stash_expected[p];
  check(bench.scoreboard.nacks() > 20, "only %llu NACKs in the run", ull(bench.scoreboard.nacks()));
  check(either_total < stash_lines, "every fallback line was ambiguous");
  report().info("%llu stash lines: %llu ACKed, %llu to memory (%llu of them either entry or donor partition), "
                "NACKs %llu, redirects %llu",
                ull(stash_lines), ull(stash_total), ull(certain_total + either_total), ull(either_total),
                ull(bench.scoreboard.nacks()), ull(bench.scoreboard.redirects()));
  verdict("counters_with_nacks");
}
