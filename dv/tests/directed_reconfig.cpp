#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr int kOldTag = 20;
constexpr uint8_t kRuleId = 0x33;
constexpr int kPortHeld = 6;  // issued requests a slice port holds before the slice takes them

// Landing channel that a bank gives the test's lines
struct Route {
  Bank bank;
  int channel;
};

// The lock clears and COMMIT_DONE is set at the end of a cycle from L + 1 to L + 4, where L is the cycle in
// which the last old-epoch line became final (a stash at its ACK, a memory write at its pick, which the model
// bounds from the memory port). IRQ_STATUS shows it a cycle later and irq, a flop of it, one more cycle later.
void check_release_window(uint64_t irq_rise, uint64_t final_low, uint64_t final_high, int k) {
  check(irq_rise >= final_low + 3 && irq_rise <= final_high + 6,
        "k %d: irq rose in cycle %llu, the last old-epoch line became final in cycle %llu to %llu (expected %llu to "
        "%llu)",
        k, ull(irq_rise), ull(final_low), ull(final_high), ull(final_low + 3), ull(final_high + 6));
}

// No old-epoch line is sent to a slice once COMMIT_DONE is set, at the end of the cycle two before irq rises
void check_no_slice_after_done(Watch& watch, const std::set<uint64_t>& old_lines, uint64_t irq_rise,
                               const char* what) {
  for (int s = 0; s < kSlices; s++)
    for (const Watch::SliceRequest& request : watch.requests[s])
      check(!old_lines.count(request.line_addr) || request.first_valid + 1 < irq_rise,
            "%s: old-epoch line 0x%llx first valid on slice %d in cycle %llu, COMMIT_DONE set by the end of %llu",
            what, ull(request.line_addr), s, ull(request.first_valid), ull(irq_rise - 2));
}

// COMMIT RACE
// A four-beat burst meets a COMMIT whose access phase falls k cycles after its first beat.
// Beats accepted in the commit cycle or earlier take the old bank.
void commit_race(Bench& bench, Watch& watch, const Route routes[2], const BurstRequest& pattern, int page_base,
                 bool shadow_write) {
  bench.configure(routes[0].bank);
  bench.load_shadow(routes[1].bank);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);
  int active = 0;

  for (int k = -3; k <= 6; k++) {
    const Route& old_route = routes[active];
    const Route& new_route = routes[active ^ 1];
    if (old_route.channel != kMemoryChannel) watch.ready_low[old_route.channel] = true;

    // Burst at cycle h, commit access phase at h + k
    uint64_t h = bench.cycle() + 6;
    uint64_t t = uint64_t(int64_t(h) + k);
    uint64_t first_serial = bench.upstream().next_serial();
    BurstRequest burst = pattern;
    burst.addr = page_line(page_base + k + 3, 0) << 6;
    burst.len = 3;
    watch.at(h, [&bench, burst] { bench.send(burst); });
    size_t rises = watch.irq_rises.size();
    ApbResult commit = access_at(bench, t, true, reg::kCommit, 1);
    check(!commit.slverr, "k %d: COMMIT refused", k);
    check(commit.cycle == t, "k %d: COMMIT access phase in cycle %llu, planned %llu", k, ull(commit.cycle), ull(t));
    t = commit.cycle;

    // Shadow write set up in cycle t + 1, when the lock is set whether or not an old-epoch line is in flight
    if (shadow_write) {
      ApbResult write = bench.write(reg::tag_entry(kOldTag), 0x5A5A5A5Au);
      check(write.cycle == t + 2, "k %d: shadow write access phase in cycle %llu, planned %llu", k, ull(write.cycle),
            ull(t + 2));
      check(write.slverr, "k %d: shadow write set up in cycle %llu, the cycle after the commit, got no PSLVERR", k,
            ull(write.cycle - 1));
    }
    step_to(bench, h + 4);
    if (k >= 0) {
      uint32_t status = bench.status();
      check(status & reg::kStatusShadowLocked, "k %d: SHADOW_LOCKED clear with old-epoch lines held on slice %d", k,
            old_route.channel);
    }
    bench.step(40);
    for (bool& low : watch.ready_low) low = false;
    settle(bench);
    bench.wait_unlocked();

    // A shadow write that was let through (no old-epoch line) is undone
    bench.load_shadow(old_route.bank);

    // Epoch of every beat by its acceptance cycle
    uint64_t last_old_land = 0;
    uint64_t final_low = 0;
    uint64_t final_high = 0;
    for (int beat = 0; beat < 4; beat++) {
      const LineRecord& line = history(bench, first_serial + uint64_t(beat));
      bool old_epoch = line.accept_cycle <= t;
      const Route& route = old_epoch ? old_route : new_route;
      check(line.channel == route.channel,
            "k %d: beat %d accepted in cycle %llu (commit in %llu) landed on channel %d, the %s bank gives %d", k,
            beat, ull(line.accept_cycle), ull(t), line.channel, old_epoch ? "old" : "new", route.channel);
      if (!old_epoch) continue;
      last_old_land = std::max(last_old_land, line.land_cycle);
      final_low = std::max(final_low, line.final_low);
      final_high = std::max(final_high, line.final_high);
    }
    check(watch.irq_rises.size() > rises, "k %d: no COMMIT_DONE interrupt", k);
    if (watch.irq_rises.size() > rises) {
      uint64_t rise = watch.irq_rises[rises];
      if (last_old_land)
        check_release_window(rise, final_low, final_high, k);
      else
        check(rise == t + 3, "k %d: no old-epoch line, irq rose in cycle %llu, expected %llu (lock clear at the end "
              "of cycle %llu)", k, ull(rise), ull(t + 3), ull(t + 1));
    }
    report().info("k %+d: commit in %llu, beats accepted %llu..%llu, last old-epoch landing %llu, final %llu..%llu, "
                  "irq rose %llu",
                  k, ull(t), ull(history(bench, first_serial).accept_cycle),
                  ull(history(bench, first_serial + 3).accept_cycle), ull(last_old_land), ull(final_low),
                  ull(final_high), watch.irq_rises.size() > rises ? ull(watch.irq_rises[rises]) : 0ull);

    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
    active ^= 1;
  }
}

// Cycles from the last old-epoch acceptance to the lock clearing, seen as the COMMIT_DONE interrupt.
// irq is a flop of IRQ_STATUS, so the lock cleared one cycle before its rising edge.
uint64_t release_time(Bench& bench, Watch& watch, size_t rises_before, uint64_t last_old_accept, const char* what) {
  bench.wait_until([&] { return watch.irq_rises.size() > rises_before; }, 2000, "COMMIT_DONE interrupt");
  if (watch.irq_rises.size() <= rises_before) return kNever;
  uint64_t unlocked = watch.irq_rises[rises_before] - 1;
  uint64_t cycles = unlocked - last_old_accept;
  uint32_t status = bench.status();
  check(!(status & reg::kStatusShadowLocked), "%s: SHADOW_LOCKED still set after COMMIT_DONE", what);
  check(cycles <= uint64_t(kReleaseLimit), "%s: old bank released %llu cycles after the last old-epoch acceptance, "
        "limit %d", what, ull(cycles), kReleaseLimit);
  report().info("%s: old bank release %llu cycles (last old-epoch acceptance %llu, lock clear %llu, limit %d)", what,
                ull(cycles), ull(last_old_accept), ull(unlocked), kReleaseLimit);
  return cycles;
}

// A memory write is final only at its pick, so while an old-epoch line bound for memory is in the lookup stages
// shadow accesses and a COMMIT are refused. Once it is picked the lock clears, long before its B.
void lookup_stage_accesses(Bench& bench, Watch& watch) {
  Bank memory_bank = steering_bank();
  memory_bank.tag[kOldTag] = TagEntry{kActionMemory, false, 0, 0, 2, 0xFFFF}.encode();
  Bank stash_bank = steering_bank();
  stash_bank.tag[kOldTag] = stash_entry(9, 3);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);
  for (int round = 0; round < 4; round++) {
    bench.configure(memory_bank);
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
    bench.load_shadow(stash_bank);
    uint64_t h = bench.cycle() + 6;
    uint64_t serial = bench.upstream().next_serial();
    BurstRequest burst = line_burst(8, page_line(40 + round, round), kOldTag);
    watch.at(h, [&bench, burst] { bench.send(burst); });
    size_t rises = watch.irq_rises.size();
    ApbResult commit = access_at(bench, h, true, reg::kCommit, 1);
    check(!commit.slverr, "lookup round %d: COMMIT refused", round);
    uint64_t t = commit.cycle;
    const LineRecord* line = bench.scoreboard.record(serial);
    check(line && line->accept_cycle == t, "lookup round %d: the line was not accepted in the commit cycle %llu",
          round, ull(t));

    // Set up while the line is in C1, C3 and C5
    ApbResult write = access_at(bench, t + 2, true, reg::tag_entry(kOldTag + 1 + round), 0x12345678u);
    ApbResult read = access_at(bench, t + 4, false, reg::part_ways(2), 0);
    ApbResult again = access_at(bench, t + 6, true, reg::kCommit, 1);
    check(write.slverr, "lookup round %d: shadow write set up in cycle %llu, the line in C1, got no PSLVERR", round,
          ull(t + 1));
    check(read.slverr && read.data == 0, "lookup round %d: shadow read set up in cycle %llu, the line in C3, got "
          "PSLVERR %d data 0x%08x", round, ull(t + 3), read.slverr, read.data);
    check(again.slverr, "lookup round %d: COMMIT set up in cycle %llu, the line in C5, got no PSLVERR", round,
          ull(t + 5));

    bench.wait_until([&] { return watch.irq_rises.size() > rises; }, 400, "COMMIT_DONE interrupt");
    settle(bench);
    const LineRecord& landed = history(bench, serial);
    check(landed.channel == kMemoryChannel, "lookup round %d: old-epoch line landed on channel %d, not memory",
          round, landed.channel);
    if (watch.irq_rises.size() > rises) {
      uint64_t rise = watch.irq_rises[rises];
      check_release_window(rise, landed.final_low, landed.final_high, round);
      check(rise < landed.land_cycle, "lookup round %d: COMMIT_DONE interrupt in cycle %llu, not before the memory "
            "B in cycle %llu", round, ull(rise), ull(landed.land_cycle));
      report().info("lookup round %d: commit in %llu, memory write picked in %llu..%llu, irq rose %llu, B in %llu",
                    round, ull(t), ull(landed.final_low), ull(landed.final_high), ull(rise), ull(landed.land_cycle));
    }
    check(bench.read(reg::tag_entry(kOldTag + 1 + round)) == memory_bank.tag[kOldTag + 1 + round],
          "lookup round %d: a shadow write while locked took effect", round);
  }
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
}

}  // namespace

// DR3: COMMIT access phase in the cycle of a W handshake, then a shadow write at once
BSS_TEST(dr3_commit_in_w_cycle) {
  begin(bench, "dr3_commit_in_w_cycle", 200000);
  bench.start();
  Watch watch(bench);
  Route routes[2] = {{steering_bank(), 4}, {steering_bank(), 9}};
  routes[0].bank.tag[kOldTag] = stash_entry(4, 2);
  routes[1].bank.tag[kOldTag] = stash_entry(9, 3);
  BurstRequest pattern = line_burst(5, 0, kOldTag);
  commit_race(bench, watch, routes, pattern, 10, true);
  lookup_stage_accesses(bench, watch);
  verdict("dr3_commit_in_w_cycle");
}

// A commit in the cycle that a rule being deleted hits
BSS_TEST(cc_commit_hits_deleted_rule) {
  begin(bench, "cc_commit_hits_deleted_rule", 200000);
  bench.start();
  Watch watch(bench);

  Bank with_rule = steering_bank();
  with_rule.mode = kSteerRule;
  with_rule.tag[kOldTag] = stash_entry(4, 2);
  LineKey value;
  LineKey mask;
  value.awid = kRuleId;
  mask.awid = 0xFF;
  set_rule(with_rule, 5, value, mask, kOldTag);
  set_rule(with_rule, kRules - 1, LineKey(), LineKey(), kMemoryTag);
  Bank without_rule = with_rule;
  without_rule.rule_ctrl[5] &= ~0x80000000u;

  Route routes[2] = {{with_rule, 4}, {without_rule, kMemoryChannel}};
  BurstRequest pattern = line_burst(kRuleId, 0, 0);
  commit_race(bench, watch, routes, pattern, 30, false);
  verdict("cc_commit_hits_deleted_rule");
}

// DR4: every shadow access gets PSLVERR while old-epoch lines still read the old bank
BSS_TEST(dr4_shadow_access_after_commit) {
  begin(bench, "dr4_shadow_access_after_commit", 200000);
  bench.start();
  Watch watch(bench);
  Bank old_bank = steering_bank();
  old_bank.tag[kOldTag] = stash_entry(4, 2);
  old_bank.part_ways[2] = 0xF0F0;
  old_bank.mode = kSteerTph | (1u << 4) | (7u << 8);
  Bank new_bank = steering_bank();
  new_bank.tag[kOldTag] = stash_entry(9, 3);

  for (int round = 0; round < 2; round++) {
    bench.configure(old_bank);
    bench.load_shadow(new_bank);

    // Old-epoch lines up to the commit cycle keep the old tag macros busy; slice 4 holds them
    watch.ready_low[4] = true;
    uint64_t h = bench.cycle() + 4;
    uint64_t first_serial = bench.upstream().next_serial();
    BurstRequest burst = line_burst(6, page_line(500 + round, 0), kOldTag, 16);
    watch.at(h, [&bench, burst] { bench.send(burst); });
    uint64_t t = h + 15 + uint64_t(round);
    ApbResult commit = access_at(bench, t, true, reg::kCommit, 1);
    check(!commit.slverr, "COMMIT refused");

    // New-epoch traffic keeps flowing
    for (int i = 0; i < 8; i++) bench.send(line_burst(uint8_t(40 + i), page_line(510 + round, i), kOldTag));

    struct Access {
      bool write;
      uint16_t addr;
    };
    const Access accesses[] = {
        {false, reg::tag_entry(kOldTag)}, {true, reg::tag_entry(kOldTag)}, {false, reg::tag_entry(1)},
        {false, reg::part_ways(2)},       {true, reg::part_ways(2)},       {false, reg::kMode},
        {true, reg::kMode},               {false, reg::rule_ctrl(5)},      {true, reg::rule_value(5, 3)},
        {false, reg::win_ctrl(3)},        {true, reg::win_limit_hi(3)},    {false, reg::kClusterMapLo},
        {true, reg::part_limit(2)},       {false, reg::tag_entry(1023)},   {true, reg::tag_entry(0)},
    };
    uint64_t first_access = 0;
    for (const Access& access : accesses) {
      ApbResult result = bench.access(access.write, access.addr, 0x00000001u);
      if (!first_access) first_access = result.cycle;
      check(result.slverr, "%s 0x%04x in cycle %llu (commit in %llu) while locked got no PSLVERR",
            access.write ? "write" : "read", access.addr, ull(result.cycle), ull(commit.cycle));
      if (!access.write)
        check(result.data == 0, "read 0x%04x while locked returned 0x%08x, not 0", access.addr, result.data);
      check(result.wait_states == 0, "access 0x%04x while locked took %d wait states", access.addr,
            result.wait_states);
    }
    ApbResult second = bench.write(reg::kCommit, 1);
    check(second.slverr, "COMMIT while locked got no PSLVERR");
    uint32_t status = bench.status();
    check((status & reg::kStatusShadowLocked) && bool(status & reg::kStatusActiveBank) == bool(bench.model.active_bank()),
          "STATUS 0x%x while locked", status);
    uint32_t held = 0;
    for (int i = 0; i < 16; i++) {
      const LineRecord* line = bench.scoreboard.record(first_serial + uint64_t(i));
      held += line && line->accept_cycle <= commit.cycle;
    }
    uint32_t inflight = bench.read(reg::kOldInflight) & 0xFF;
    check(inflight == held, "OLD_INFLIGHT %u with %u old-epoch lines held", inflight, held);
    check(bench.read(reg::kActiveMode) == new_bank.mode, "ACTIVE_MODE does not show the new bank");
    report().info("round %d: commit in %llu, first shadow access in %llu", round, ull(commit.cycle),
                  ull(first_access));

    // After the release the shadow bank is the old configuration, untouched
    watch.ready_low[4] = false;
    settle(bench);
    bench.wait_unlocked();
    ApbResult tag = bench.access(false, reg::tag_entry(kOldTag), 0);
    check(!tag.slverr && tag.data == old_bank.tag[kOldTag] && tag.wait_states == kTagReadWaits,
          "shadow TAG_ENTRY[%d] after release: 0x%08x err %d waits %d, expected 0x%08x", kOldTag, tag.data, tag.slverr,
          tag.wait_states, old_bank.tag[kOldTag]);
    check(bench.read(reg::part_ways(2)) == old_bank.part_ways[2], "shadow PART_WAYS[2] changed while locked");
    check(bench.read(reg::kMode) == old_bank.mode, "shadow MODE changed while locked");
    check(bench.read(reg::rule_value(5, 3)) == 0 && bench.read(reg::win_limit_hi(3)) == 0 &&
              bench.read(reg::part_limit(2)) == old_bank.part_limit[2] && bench.read(reg::tag_entry(0)) == 0,
          "a shadow write while locked took effect");
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  }
  verdict("dr4_shadow_access_after_commit");
}

// DR8: the last old-epoch write is an eight-line STASH_HOME burst behind a memory write of its ID
BSS_TEST(dr8_drain_chain) {
  begin(bench, "dr8_drain_chain", 200000);
  bench.start();
  Bank bank = steering_bank();
  bank.tag[kOldTag] = TagEntry{kActionStashHome, false, 0, 0, 2, 0xFFFF}.encode();
  bench.configure(bank);
  for (SliceModel& slice : bench.slices.slice) {
    slice.config.latency_min = 20;
    slice.config.latency_max = 24;
  }
  Watch watch(bench);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);

  uint64_t worst = 0;
  for (int variant = 0; variant < 4; variant++) {
    bool commit_in_last_cycle = variant & 1;
    uint64_t page = 600 + uint64_t(variant);
    uint64_t serial_p = bench.upstream().next_serial();
    int memory_lines = variant < 2 ? 1 : 4;
    bench.send(line_burst(7, page_line(int(page), 0), kMemoryTag, memory_lines));
    uint64_t serial_q = bench.upstream().next_serial();
    uint64_t line_q = page_line(int(page), 16);
    bench.send(line_burst(7, line_q, kOldTag, 8));
    int lines = memory_lines + 8;

    // COMMIT setup is started so the access phase falls one cycle after the last beat, or on it
    size_t w_before = watch.w_cycles.size();
    int trigger = commit_in_last_cycle ? lines - 2 : lines;
    bool started = false;
    watch.each_cycle = [&](uint64_t) {
      if (!started && watch.w_cycles.size() >= w_before + size_t(trigger)) {
        bench.apb.start(true, reg::kCommit, 1);
        started = true;
      }
    };
    size_t rises = watch.irq_rises.size();
    bench.wait_until([&] { return bench.apb.done() && started; }, 500, "COMMIT");
    watch.each_cycle = nullptr;
    check(!bench.apb.result().slverr, "COMMIT refused");
    uint64_t t = bench.apb.result().cycle;
    uint64_t last_old = 0;
    bench.wait_until([&] { return bench.scoreboard.record(serial_q + 7) != nullptr; }, 200, "last beat");
    for (int i = 0; i < 8; i++) {
      const LineRecord& line = history(bench, serial_q + uint64_t(i));
      if (line.accept_cycle <= t) last_old = std::max(last_old, line.accept_cycle);
    }
    check(last_old == history(bench, serial_q + 7).accept_cycle, "variant %d: last beat not in the old epoch",
          variant);
    uint64_t cycles = release_time(bench, watch, rises, last_old, commit_in_last_cycle ? "commit in the last W cycle"
                                                                                       : "commit after the last W");
    if (cycles != kNever) worst = std::max(worst, cycles);
    settle(bench);

    int home_slices = 0;
    uint32_t seen = 0;
    for (int i = 0; i < 8; i++) {
      int slice = home_slice(line_q + uint64_t(i));
      if (!(seen >> slice & 1)) home_slices++;
      seen |= 1u << slice;
      const LineRecord& line = history(bench, serial_q + uint64_t(i));
      check(line.channel == kMemoryChannel,
            "variant %d: old-epoch stash %d waiting behind memory landed on channel %d, not redirected to memory",
            variant, i, line.channel);
    }
    check(history(bench, serial_p).channel == kMemoryChannel, "memory predecessor did not land in memory");
    report().info("variant %d: %d memory lines then 8 stashes over %d home slices, commit in %llu", variant,
                  memory_lines, home_slices, ull(t));
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  }
  report().info("dr8_drain_chain: worst old bank release %llu cycles, limit %d", ull(worst), kReleaseLimit);
  verdict("dr8_drain_chain");
}

// R4: an alternating memory and stash chain of one ID, all parked before the commit
BSS_TEST(rv4_drain_parked) {
  begin(bench, "rv4_drain_parked", 200000);
  bench.start();
  bench.configure(steering_bank());
  for (SliceModel& slice : bench.slices.slice) {
    slice.config.latency_min = 20;
    slice.config.latency_max = 24;
  }
  Watch watch(bench);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);

  const int gaps[] = {2, 12, 40};
  uint64_t worst = 0;
  int variant = 0;
  for (int length : {8, 16}) {
    for (int gap : gaps) {
      variant++;
      std::vector<uint64_t> serials;
      for (int i = 0; i < length; i++) {
        serials.push_back(bench.upstream().next_serial());
        int tag = (i & 1) ? slice_tag(2 + 4 * ((i / 2) % 4)) : kMemoryTag;
        bench.send(line_burst(9, page_line(700 + variant, i), tag));
      }
      bench.wait_until([&] { return bench.scoreboard.record(serials.back()) != nullptr; }, 500, "chain accepted");
      uint64_t last_accept = history(bench, serials.back()).accept_cycle;
      size_t rises = watch.irq_rises.size();
      ApbResult commit = access_at(bench, last_accept + uint64_t(gap), true, reg::kCommit, 1);
      check(!commit.slverr, "COMMIT refused");
      char what[96];
      std::snprintf(what, sizeof(what), "chain of %d, commit %d cycles after the last acceptance", length, gap);
      uint64_t cycles = release_time(bench, watch, rises, last_accept, what);
      if (cycles != kNever) worst = std::max(worst, cycles);
      settle(bench);
      for (int i = 1; i < length; i += 2) {
        const LineRecord& line = history(bench, serials[size_t(i)]);
        check(line.channel == kMemoryChannel,
              "%s: parked stash %d landed on channel %d, not redirected to memory", what, i, line.channel);
      }
      bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
    }
  }
  report().info("rv4_drain_parked: worst old bank release %llu cycles, limit %d", ull(worst), kReleaseLimit);
  verdict("rv4_drain_parked");
}

// A partition shrinks while its stashes wait for a slice that is not ready or has no room
BSS_TEST(cc_shrink_waiting_stashes) {
  begin(bench, "cc_shrink_waiting_stashes", 300000);
  bench.start();
  Watch watch(bench);
  const int slice = 4;

  for (int variant = 0; variant < 3; variant++) {
    const char* names[] = {"slice not ready", "slice outstanding limit", "donor partition"};
    int partition = variant == 2 ? 6 : 2;
    Bank old_bank = steering_bank();
    old_bank.tag[kOldTag] = stash_entry(slice, 2, 0xFFFF);
    if (variant == 2) {
      old_bank.mode = kSteerTph | (1u << 4) | (6u << 8);
      old_bank.part_limit[2] = 0;
      old_bank.part_ways[6] = 0x0FF0;
    }
    Bank new_bank = old_bank;
    new_bank.part_ways[partition] &= 0x00FF;
    bench.configure(old_bank);
    bench.load_shadow(new_bank);

    int count = 10;
    SliceConfig& config = bench.slices.slice[slice].config;
    if (variant == 1) {
      config.latency_min = config.latency_max = 150;
      count = 40;
    } else {
      watch.ready_low[slice] = true;
    }
    std::vector<uint64_t> old_serials;
    for (int i = 0; i < count; i++) {
      old_serials.push_back(bench.upstream().next_serial());
      bench.send(line_burst(uint8_t(20 + i), page_line(800 + variant, i), kOldTag));
    }
    bench.step(uint64_t(count) + 40);
    uint64_t fallback_before = bench.read(reg::fallback_count(partition));
    ApbResult commit = bench.write(reg::kCommit, 1);
    check(!commit.slverr, "COMMIT refused");
    uint64_t t = commit.cycle;

    std::vector<uint64_t> new_serials;
    for (int i = 0; i < 4; i++) {
      new_serials.push_back(bench.upstream().next_serial());
      bench.send(line_burst(uint8_t(60 + i), page_line(810 + variant, i), kOldTag));
    }
    bench.step(30);
    watch.ready_low[slice] = false;
    settle(bench, 60000);
    config.latency_min = 4;
    config.latency_max = 24;
    bench.wait_unlocked();

    auto is_old_line = [&](uint64_t line_addr) {
      for (int i = 0; i < count; i++)
        if (line_addr == page_line(800 + variant, i)) return true;
      return false;
    };

    // A port holds at most six issued requests not yet taken and sends them in issue order, so an
    // old-epoch stash first valid after t + 2 is one of the first six requests made valid after t.
    int valid_after_commit = 0;
    int late_old = 0;
    for (const Watch::SliceRequest& request : watch.requests[slice]) {
      if (request.first_valid > t) valid_after_commit++;
      if (!is_old_line(request.line_addr)) continue;
      check(request.partition == partition, "%s: old-epoch stash sent with partition %d, expected %d", names[variant],
            request.partition, partition);
      check(request.way_mask == (0xFFFF & old_bank.part_ways[partition]),
            "%s: old-epoch stash sent in cycle %llu with way mask %04x, not its old mask %04x", names[variant],
            ull(request.first_valid), request.way_mask, old_bank.part_ways[partition] & 0xFFFF);
      if (request.first_valid <= t + 2) continue;
      late_old++;
      check(valid_after_commit <= kPortHeld,
            "%s: old-epoch stash for shrunk partition %d first valid in cycle %llu as request %d after the commit in "
            "%llu, beyond the %d a port holds",
            names[variant], partition, ull(request.first_valid), valid_after_commit, ull(t), kPortHeld);
    }

    int on_slice = 0;
    int in_memory = 0;
    for (uint64_t serial : old_serials) {
      const LineRecord& line = history(bench, serial);
      check(line.channel == slice || line.channel == kMemoryChannel, "%s: old-epoch stash landed on channel %d",
            names[variant], line.channel);
      if (line.channel == kMemoryChannel)
        in_memory++;
      else
        on_slice++;
    }
    for (uint64_t serial : new_serials) {
      const LineRecord& line = history(bench, serial);
      check(line.channel == slice, "%s: new-epoch line landed on channel %d", names[variant], line.channel);
    }
    for (const Watch::SliceRequest& request : watch.requests[slice]) {
      if (request.first_valid <= t + 2) continue;
      for (int i = 0; i < 4; i++)
        if (request.line_addr == page_line(810 + variant, i))
          check(request.way_mask == (0xFFFF & new_bank.part_ways[partition]),
                "%s: new-epoch stash has way mask %04x, the new bank gives %04x", names[variant], request.way_mask,
                new_bank.part_ways[partition] & 0xFFFF);
    }
    uint64_t fallback_after = bench.read(reg::fallback_count(partition));
    check(fallback_after - fallback_before == uint64_t(in_memory),
          "%s: FALLBACK_COUNT[%d] rose by %llu, %d stashes were redirected", names[variant], partition,
          ull(fallback_after - fallback_before), in_memory);
    report().info("%s: commit in %llu, %d old stashes on slice %d (%d first valid after t + 2), %d redirected to "
                  "memory", names[variant], ull(t), on_slice, slice, late_old, in_memory);
  }
  verdict("cc_shrink_waiting_stashes");
}

namespace {

// Old bank release after a one-ID chain of single-line stashes that alternate between two slices, with the
// commit in the cycle of the last old-epoch acceptance
void release_after_chain(Bench& bench, const char* name, int target) {
  begin(bench, name, 200000);
  bench.start();
  bench.configure(steering_bank());
  for (SliceModel& slice : bench.slices.slice) {
    slice.config.latency_min = 4;
    slice.config.latency_max = 4;
  }
  Watch watch(bench);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);

  int sent = 0;
  bool started = false;
  size_t in_flight = 0;
  auto send_next = [&] {
    bench.send(line_burst(3, page_line(2200 + sent / 64, sent % 64), slice_tag(sent % 2)));
    sent++;
  };
  watch.each_cycle = [&](uint64_t) {
    if (started) return;
    if (bench.scoreboard.unlanded() + 2 >= size_t(target)) {
      bench.apb.start(true, reg::kCommit, 1);
      while (bench.upstream().queued_bursts() < 2) send_next();
      in_flight = bench.scoreboard.unlanded();
      started = true;
      return;
    }
    while (bench.upstream().queued_bursts() < 1) send_next();
  };
  size_t rises = watch.irq_rises.size();
  bench.wait_until([&] { return started && bench.apb.done(); }, 4000, "COMMIT");
  watch.each_cycle = nullptr;
  check(!bench.apb.result().slverr, "%s: COMMIT refused", name);
  uint64_t t = bench.apb.result().cycle;
  bench.wait_until([&] { return bench.upstream().idle(); }, 200, "last bursts accepted");
  uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
  size_t old_lines = 0;
  for (uint64_t serial = bench.upstream().next_serial() - uint64_t(sent); serial < bench.upstream().next_serial(); serial++)
    if (history(bench, serial).accept_cycle <= t) old_lines++;
  check(last_old == t, "%s: last old-epoch acceptance in cycle %llu, commit in %llu", name, ull(last_old), ull(t));
  uint64_t cycles = release_time(bench, watch, rises, last_old, name);
  report().info("%s: %zu lines in flight at the commit setup, %zu old-epoch lines, commit in %llu", name, in_flight,
                old_lines, ull(t));
  report().info("measured old bank release, %d-line chain: %llu cycles (target at most %d)", target, ull(cycles),
                kReleaseLimit);
  verdict(name);
}

}  // namespace

BSS_TEST(perf_release_chain_80) { release_after_chain(bench, "perf_release_chain_80", 80); }

BSS_TEST(perf_release_chain_126) { release_after_chain(bench, "perf_release_chain_126", 126); }

// Old bank release with the tracker full of old-epoch lines bound for memory: 64 writes are outstanding at
// the commit and the rest are picked one per B
BSS_TEST(perf_release_full_memory) {
  const char* name = "perf_release_full_memory";
  begin(bench, name, 200000);
  bench.start();
  bench.configure(steering_bank());
  bench.memory.config = MemoryConfig();
  bench.memory.config.write_jitter = 2;
  Watch watch(bench);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);

  uint64_t worst = 0;
  for (int round = 0; round < 3; round++) {
    int sent = 0;
    bool feeding = true;
    bool started = false;
    uint64_t fill_from = bench.cycle() + 400;
    watch.each_cycle = [&](uint64_t cycle) {
      if (!feeding) return;
      if (!started && cycle >= fill_from && bench.scoreboard.unlanded() >= size_t(kTrackerEntries)) {
        bench.apb.start(true, reg::kCommit, 1);
        started = true;
      }
      while (bench.upstream().queued_bursts() < 2) {
        bench.send(line_burst(uint8_t(sent % 200), page_line(3000 + 100 * round + sent / 64, sent % 64),
                              kMemoryTag));
        sent++;
      }
    };
    size_t rises = watch.irq_rises.size();
    bench.wait_until([&] { return started && bench.apb.done(); }, 4000, "COMMIT");
    check(!bench.apb.result().slverr, "%s: COMMIT refused", name);
    uint64_t t = bench.apb.result().cycle;
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    size_t old_in_flight = bench.scoreboard.unlanded();

    char what[64];
    std::snprintf(what, sizeof(what), "%s round %d", name, round);
    uint64_t cycles = release_time(bench, watch, rises, last_old, what);
    if (cycles != kNever) worst = std::max(worst, cycles);
    feeding = false;
    watch.each_cycle = nullptr;
    check(old_in_flight >= size_t(kTrackerEntries) - 2, "%s: only %zu old-epoch lines in flight at the commit", what,
          old_in_flight);
    report().info("%s: commit in %llu, %zu old-epoch lines in flight, last old-epoch acceptance %llu", what, ull(t),
                  old_in_flight, ull(last_old));
    settle(bench);
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  }
  report().info("measured old bank release, full tracker of memory lines: %llu cycles (target at most %d)",
                ull(worst), kReleaseLimit);
  verdict(name);
}

// Old bank release with the tracker full of old-epoch stashes to one slice that answers in 24 cycles, with
// four NACKs spread over the drain. The backlog is built with the slice ready low before the commit, or with
// all ports ready and random NACKs. From the commit every port is ready.
BSS_TEST(perf_release_nack) {
  const char* name = "perf_release_nack";
  begin(bench, name, 300000);
  bench.start();
  const int slice = 6;
  bench.configure(steering_bank());
  SliceConfig config;
  config.latency_min = 24;
  config.latency_max = 24;
  config.credit_delay_min = 1;
  config.credit_delay_max = 16;
  bench.slices.configure(config);
  bench.memory.config = MemoryConfig();
  bench.memory.config.write_jitter = 2;
  Watch watch(bench);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  bench.write(reg::kIrqEnable, reg::kIrqCommitDone);

  uint64_t worst = 0;
  for (int round = 0; round < 4; round++) {
    bool held = round % 2 == 0;
    int sent = 0;
    bool feeding = true;
    bool started = false;
    std::vector<std::pair<uint64_t, uint64_t>> sent_lines;  // serial and line address
    uint64_t fill_from = bench.cycle() + 150;
    if (held)
      watch.ready_low[slice] = true;
    else
      watch.nack_base[slice] = 0.08;
    watch.each_cycle = [&](uint64_t cycle) {
      if (!feeding) return;
      if (!started && cycle >= fill_from && bench.scoreboard.unlanded() >= size_t(kTrackerEntries) - 1) {
        bench.apb.start(true, reg::kCommit, 1);
        started = true;
        feeding = false;
        return;
      }
      while (bench.upstream().queued_bursts() < 2) {
        uint64_t line = page_line(3400 + 100 * round + sent / 64, sent % 64);
        sent_lines.emplace_back(bench.upstream().next_serial(), line);
        bench.send(line_burst(uint8_t(sent % 200), line, slice_tag(slice)));
        sent++;
      }
    };
    size_t rises = watch.irq_rises.size();
    bench.wait_until([&] { return started && bench.apb.done(); }, 6000, "COMMIT");
    check(!bench.apb.result().slverr, "%s: COMMIT refused", name);
    uint64_t t = bench.apb.result().cycle;
    watch.each_cycle = nullptr;
    watch.ready_low[slice] = false;
    watch.nack_base[slice] = 0;
    uint64_t last_old = bench.scoreboard.last_accept_cycle(bench.model.old_bank());
    size_t old_in_flight = bench.scoreboard.unlanded();

    // Four NACKs on old-epoch stashes not yet sent, spread over the drain
    std::set<uint64_t> on_slice;
    for (const Watch::SliceRequest& request : watch.requests[slice]) on_slice.insert(request.line_addr);
    std::set<uint64_t> old_lines;
    std::vector<uint64_t> waiting;
    for (auto [serial, line] : sent_lines) {
      const LineRecord* record = bench.scoreboard.record(serial);
      if (!record || record->accept_cycle > t) continue;
      old_lines.insert(line);
      if (!on_slice.count(line)) waiting.push_back(line);
    }
    for (int i = 0; i < 4 && !waiting.empty(); i++)
      watch.nack_lines[slice].insert(waiting[waiting.size() * size_t(2 * i + 1) / 8]);
    uint64_t nacks_before = bench.scoreboard.nacks();

    char what[64];
    std::snprintf(what, sizeof(what), "%s round %d (%s)", name, round, held ? "ready held" : "random NACKs");
    uint64_t cycles = release_time(bench, watch, rises, last_old, what);
    if (cycles != kNever) worst = std::max(worst, cycles);
    if (watch.irq_rises.size() > rises) check_no_slice_after_done(watch, old_lines, watch.irq_rises[rises], what);
    settle(bench);
    watch.nack_lines[slice].clear();
    check(old_in_flight >= size_t(kTrackerEntries) - 4, "%s: only %zu old-epoch lines in flight at the commit", what,
          old_in_flight);
    report().info("%s: commit in %llu, %zu old-epoch lines in flight (%zu not yet sent), %llu NACKs after it, %llu "
                  "redirects so far",
                  what, ull(t), old_in_flight, waiting.size(), ull(bench.scoreboard.nacks() - nacks_before),
                  ull(bench.scoreboard.redirects()));
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  }
  report().info("measured old bank release, stashes to one slice with four NACKs: %llu cycles (target at most %d)",
                ull(worst), kReleaseLimit);
  verdict(name);
}
