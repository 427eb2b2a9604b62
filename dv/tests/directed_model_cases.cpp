#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr int kStashTag = 20;

}  // namespace

// A stash parks behind a memory write to its line and a shrinking commit arrives while it is parked
BSS_TEST(mc_shrink_parked_stash) {
  begin(bench, "mc_shrink_parked_stash", 300000);
  bench.start();
  const int slice = 6;
  const int partition = 2;

  // One credit on the pair, so a credit that is not returned shows as a fallback of the next stash
  Bank old_bank = steering_bank();
  old_bank.tag[kStashTag] = stash_entry(slice, partition);
  old_bank.part_limit[partition] = 1;
  Bank new_bank = old_bank;
  new_bank.part_ways[partition] = 0x00FF;
  bench.memory.config.write_latency = 150;
  bench.memory.config.write_jitter = 0;
  Watch watch(bench);

  // A to memory, then B on the same line stashed to the slice, both offered from cycle h
  auto send_pair = [&](uint64_t h, uint64_t line, uint64_t& serial_a, uint64_t& serial_b) {
    serial_a = bench.upstream().next_serial();
    serial_b = serial_a + 1;
    watch.at(h, [&bench, line] {
      bench.send(line_burst(1, line, kMemoryTag));
      bench.send(line_burst(2, line, kStashTag));
    });
  };

  // B's acceptance on an idle block, to place the commit
  bench.configure(old_bank);
  uint64_t serial_a = 0;
  uint64_t serial_b = 0;
  uint64_t h = bench.cycle() + 4;
  send_pair(h, page_line(1700, 5), serial_a, serial_b);
  step_to(bench, h + 1);
  settle(bench);
  uint64_t lag = history(bench, serial_b).accept_cycle - h;
  report().info("calibration: pair offered from %llu, B accepted %llu, B landed %llu", ull(h),
                ull(history(bench, serial_b).accept_cycle), ull(history(bench, serial_b).land_cycle));

  const int offsets[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 20, 40, 80};
  int scenario = 0;
  for (int offset : offsets) {
    scenario++;
    bench.configure(old_bank);
    bench.load_shadow(new_bank);
    uint32_t stash_before = bench.read(reg::stash_count(partition));
    uint32_t fallback_before = bench.read(reg::fallback_count(partition));
    size_t requests_before = watch.requests[slice].size();

    uint64_t line = page_line(1700 + scenario, 5);
    h = bench.cycle() + 4;
    send_pair(h, line, serial_a, serial_b);
    ApbResult commit = access_at(bench, h + lag + uint64_t(offset), true, reg::kCommit, 1);
    check(!commit.slverr, "offset %d: COMMIT refused", offset);
    uint64_t accept_b = history(bench, serial_b).accept_cycle;
    check(commit.cycle == accept_b + uint64_t(offset), "offset %d: B accepted in cycle %llu, commit in %llu", offset,
          ull(accept_b), ull(commit.cycle));
    bool a_landed_at_commit = history(bench, serial_a).channel >= 0;
    settle(bench);
    bench.wait_unlocked();

    const LineRecord& a = history(bench, serial_a);
    const LineRecord& b = history(bench, serial_b);
    check(!a_landed_at_commit, "offset %d: A landed before the commit, so B was not parked", offset);
    check(a.channel == kMemoryChannel, "offset %d: A landed on channel %d, not memory", offset, a.channel);
    check(b.channel == kMemoryChannel, "offset %d: parked stash B landed on channel %d, not memory", offset,
          b.channel);
    check_landed_after(bench, serial_a, serial_b, "A then B on one line");
    for (size_t i = requests_before; i < watch.requests[slice].size(); i++)
      check(watch.requests[slice][i].line_addr != line, "offset %d: B sent to slice %d in cycle %llu", offset, slice,
            ull(watch.requests[slice][i].first_valid));
    uint32_t fallback_after = bench.read(reg::fallback_count(partition));
    check(fallback_after - fallback_before == 1, "offset %d: FALLBACK_COUNT[%d] rose by %u, expected 1", offset,
          partition, fallback_after - fallback_before);

    // The pair's only credit must be back, so a new-epoch stash to the pair is taken by the slice
    uint64_t serial_d = bench.upstream().next_serial();
    uint64_t line_d = page_line(1700 + scenario, 9);
    bench.send(line_burst(3, line_d, kStashTag));
    settle(bench);
    const LineRecord& d = history(bench, serial_d);
    check(d.channel == slice, "offset %d: next stash to slice %d partition %d landed on channel %d, B's credit was "
          "not returned", offset, slice, partition, d.channel);
    int index_d = watch.last_request(slice, line_d);
    if (index_d >= 0)
      check(watch.requests[slice][size_t(index_d)].way_mask == (new_bank.part_ways[partition] & 0xFFFF),
            "offset %d: next stash sent with way mask %04x, the new bank gives %04x", offset,
            watch.requests[slice][size_t(index_d)].way_mask, new_bank.part_ways[partition] & 0xFFFF);
    check(bench.read(reg::stash_count(partition)) - stash_before == 1 &&
              bench.read(reg::fallback_count(partition)) - fallback_before == 1,
          "offset %d: counters of partition %d moved by %u stashes and %u fallbacks, expected 1 and 1", offset,
          partition, bench.read(reg::stash_count(partition)) - stash_before,
          bench.read(reg::fallback_count(partition)) - fallback_before);
    report().info("offset %2d: B accepted %llu, commit %llu, A landed %llu, B landed %llu on %d, next stash on %d",
                  offset, ull(accept_b), ull(commit.cycle), ull(a.land_cycle), ull(b.land_cycle), b.channel,
                  d.channel);
  }
  verdict("mc_shrink_parked_stash");
}

// A and B on one ID to one slice are both NACKed, and C, on B's line, is decided between the two NACKs
BSS_TEST(mc_nack_between) {
  begin(bench, "mc_nack_between", 300000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 1;
  const int latency = 10;
  SliceConfig& config = bench.slices.slice[slice].config;
  config.latency_min = latency;
  config.latency_max = latency;
  Watch watch(bench);

  int scenario = 0;
  int between = 0;
  for (int hold : {6, 14}) {
    for (int delay = -6; delay <= hold + 8; delay++) {
      scenario++;
      uint64_t line_a = page_line(1800 + scenario, 0);
      uint64_t line_b = page_line(1800 + scenario, 1);
      size_t first = watch.requests[slice].size();
      uint64_t serial_c = 0;

      // Ready drops after A's handshake so B is still waiting at A's NACK, and rises hold cycles later.
      // C is offered delay cycles after A's NACK, which comes a fixed latency after A's handshake.
      watch.each_cycle = [&, first, hold, delay](uint64_t cycle) {
        auto& list = watch.requests[slice];
        if (list.size() <= first || list[first].handshake == kNever) return;
        if (list.size() == first + 1 && list[first].handshake == cycle) watch.ready_low[slice] = true;
        if (int64_t(cycle) == int64_t(list[first].handshake) + latency + delay && !serial_c) {
          serial_c = bench.upstream().next_serial();
          bench.send(line_burst(0, line_b, slice_tag(slice)));
        }
        if (list[first].response != kNever && cycle == list[first].response + uint64_t(hold))
          watch.ready_low[slice] = false;
      };
      watch.nack_lines[slice].insert(line_a);
      watch.nack_lines[slice].insert(line_b);
      uint64_t serial_a = bench.upstream().next_serial();
      bench.send(line_burst(0, line_a, slice_tag(slice)));
      bench.step(1);
      uint64_t serial_b = bench.upstream().next_serial();
      bench.send(line_burst(0, line_b, slice_tag(slice)));
      bench.wait_until([&] { return serial_c != 0; }, 400, "C sent");
      settle(bench);
      watch.each_cycle = nullptr;
      watch.ready_low[slice] = false;
      watch.nack_lines[slice].clear();

      auto& list = watch.requests[slice];
      check(list.size() >= first + 2, "scenario %d: fewer than two requests on slice %d", scenario, slice);
      if (list.size() < first + 2 || !serial_c) continue;
      const Watch::SliceRequest& a = list[first];
      const Watch::SliceRequest& b = list[first + 1];
      check(a.line_addr == line_a && b.line_addr == line_b, "scenario %d: first two requests are not A and B",
            scenario);
      check(a.nack && b.nack, "scenario %d: A NACK %d, B NACK %d, both expected", scenario, a.nack, b.nack);
      const LineRecord& line_record_a = history(bench, serial_a);
      const LineRecord& line_record_b = history(bench, serial_b);
      const LineRecord& c = history(bench, serial_c);
      check(line_record_a.channel == kMemoryChannel && line_record_b.channel == kMemoryChannel,
            "scenario %d: A landed on %d and B on %d, both NACKed", scenario, line_record_a.channel,
            line_record_b.channel);
      check_landed_after(bench, serial_a, serial_b, "A then B");
      check_landed_after(bench, serial_b, serial_c, "B then C");

      // C decided after A's NACK was not issued before it, so it goes to the slice only once B has landed
      uint64_t decision_c = c.accept_cycle + 4;
      bool after_a = decision_c > a.response;
      if (after_a && decision_c < b.response) between++;
      for (size_t i = first + 2; i < list.size(); i++) {
        if (list[i].line_addr != line_b || !after_a) continue;
        check(list[i].first_valid > line_record_b.land_cycle,
              "scenario %d: C decided in cycle %llu (A NACKed %llu, B NACKed %llu) sent to the slice in %llu, "
              "before B landed in %llu",
              scenario, ull(decision_c), ull(a.response), ull(b.response), ull(list[i].first_valid),
              ull(line_record_b.land_cycle));
      }
      if (c.channel == slice)
        check(c.first_request_cycle > line_record_b.land_cycle,
              "scenario %d: C's final request valid in %llu, before B landed in memory in %llu", scenario,
              ull(c.first_request_cycle), ull(line_record_b.land_cycle));
      report().info("hold %2d, delay %+3d: A NACKed %llu, B NACKed %llu, C decided %llu%s, B landed %llu, C first "
                    "offered %llu on %d, landed %llu on %d",
                    hold, delay, ull(a.response), ull(b.response), ull(decision_c),
                    after_a && decision_c < b.response ? " (between)" : "", ull(line_record_b.land_cycle),
                    ull(c.first_request_cycle), c.first_channel, ull(c.land_cycle), c.channel);
    }
  }
  check(between >= 4, "only %d scenarios decided C between the two NACKs", between);
  check_restart_rule(watch, slice);
  verdict("mc_nack_between");
}
