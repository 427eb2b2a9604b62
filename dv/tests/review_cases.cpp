#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

}  // namespace

// One ID across a head that goes back to parking: Q on one channel, H a cycle later and N after H on another.
// Lines are distinct or all one address, and Q goes to memory or to the slice.
BSS_TEST(order_parked_head) {
  begin(bench, "order_parked_head", 400000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 2;
  bench.slices.slice[slice].config.latency_min = 30;
  bench.slices.slice[slice].config.latency_max = 30;
  Watch watch(bench);

  int number = 0;
  for (bool q_on_slice : {false, true}) {
    for (bool one_line : {false, true}) {
      for (int gap = 1; gap <= 6; gap++) {
        number++;
        uint64_t q = page_line(2400 + number, 0);
        uint64_t h = one_line ? q : page_line(2400 + number, 1);
        uint64_t n = one_line ? q : page_line(2400 + number, 2);
        int q_tag = q_on_slice ? slice_tag(slice) : kMemoryTag;
        int later_tag = q_on_slice ? kMemoryTag : slice_tag(slice);
        int later_channel = q_on_slice ? int(kMemoryChannel) : slice;
        uint64_t serial_q = bench.upstream().next_serial();
        uint64_t start = bench.cycle() + 2;
        watch.at(start, [&bench, q, q_tag] { bench.send(line_burst(3, q, q_tag)); });
        watch.at(start + 1, [&bench, h, later_tag] { bench.send(line_burst(3, h, later_tag)); });
        watch.at(start + 1 + uint64_t(gap), [&bench, n, later_tag] { bench.send(line_burst(3, n, later_tag)); });
        step_to(bench, start + uint64_t(gap) + 3);
        settle(bench);

        const LineRecord& line_q = history(bench, serial_q);
        const LineRecord& line_h = history(bench, serial_q + 1);
        const LineRecord& line_n = history(bench, serial_q + 2);
        check(line_h.accept_cycle == line_q.accept_cycle + 1 &&
                  line_n.accept_cycle == line_h.accept_cycle + uint64_t(gap),
              "case %d: W cycles %llu, %llu, %llu, not the planned spacing", number, ull(line_q.accept_cycle),
              ull(line_h.accept_cycle), ull(line_n.accept_cycle));
        check(line_h.channel == later_channel && line_n.channel == later_channel,
              "case %d: H and N landed on channels %d and %d, expected %d", number, line_h.channel, line_n.channel,
              later_channel);
        check_landed_after(bench, serial_q, serial_q + 1, "H after Q");
        check_landed_after(bench, serial_q + 1, serial_q + 2, "N after H");
        report().info("case %d (Q on %s, %s, gap %d): Q accepted %llu landed %llu, H %llu landed %llu, N %llu landed "
                      "%llu", number, q_on_slice ? "the slice" : "memory", one_line ? "one line" : "three lines", gap,
                      ull(line_q.accept_cycle), ull(line_q.land_cycle), ull(line_h.accept_cycle),
                      ull(line_h.land_cycle), ull(line_n.accept_cycle), ull(line_n.land_cycle));
      }
    }
  }
  verdict("order_parked_head");
}

// A held B of one ID taken around the first beat of the next burst of that ID
BSS_TEST(b_pick_successor_setup) {
  begin(bench, "b_pick_successor_setup", 200000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 4;
  const uint8_t awid = 6;
  Watch watch(bench);

  int number = 0;
  for (int beats : {1, 2}) {
    for (int offset = -2; offset <= 2; offset++) {
      number++;
      bench.upstream().config.bready = 0;
      uint64_t serial_p = bench.upstream().next_serial();
      bench.send(line_burst(awid, page_line(2500 + number, 0), slice_tag(slice)));
      bench.wait_until(
          [&] {
            const LineRecord* record = bench.scoreboard.record(serial_p);
            return record && record->channel >= 0 && bench.pins().bvalid;
          },
          400, "P landed with its B held");
      bench.step(3);

      // X is offered in cycle s and its first beat is taken there, BREADY rises for cycle s + 1 + offset
      size_t b_before = watch.b_responses.size();
      uint64_t serial_x = bench.upstream().next_serial();
      uint64_t s = bench.cycle() + 2;
      watch.at(s, [&bench, awid, number, beats] {
        bench.send(line_burst(awid, page_line(2500 + number, 8), slice_tag(slice), beats));
      });
      watch.at(s + 1 + uint64_t(offset + 2) - 2, [&bench] { bench.upstream().config.bready = 1; });
      step_to(bench, s + 6);
      settle(bench);

      uint64_t a = history(bench, serial_x).accept_cycle;
      check(watch.b_responses.size() == b_before + 2, "case %d: %zu B responses, expected 2", number,
            watch.b_responses.size() - b_before);
      if (watch.b_responses.size() >= b_before + 2) {
        const Watch::UpstreamB& first = watch.b_responses[b_before];
        const Watch::UpstreamB& second = watch.b_responses[b_before + 1];
        check(first.id == awid && second.id == awid, "case %d: B IDs %d and %d", number, first.id, second.id);
        report().info("case %d (%d beats, offset %+d): X first beat %llu, B of P %llu, B of X %llu", number, beats,
                      offset, ull(a), ull(first.cycle), ull(second.cycle));
      }
    }
  }
  verdict("b_pick_successor_setup");
}

// APB transfers set up while the block is held in reset and completed after the release
BSS_TEST(apb_across_reset) {
  begin(bench, "apb_across_reset", 200000);
  bench.start();
  Watch watch(bench);

  struct Transfer {
    bool write;
    uint16_t addr;
    uint32_t data;
    bool error;
    const char* name;
  };
  const Transfer transfers[] = {
      {true, reg::rule_ctrl(3), 0x80000000u | 17, false, "RULE_CTRL[3] write"},
      {true, reg::rule_value(3, 1), 0x5A5A1234u, false, "RULE_VALUE1[3] write"},
      {true, reg::tag_entry(7), stash_entry(9, 4), false, "TAG_ENTRY[7] write"},
      {false, reg::kId, 0, false, "ID read"},
      {false, reg::kClusterMapLo, 0, false, "CLUSTER_MAP_LO read"},
      {false, 0x003C, 0, true, "unmapped read"},
      {true, 0x003C, 0x12345678u, true, "unmapped write"},
  };
  for (const Transfer& transfer : transfers) {
    for (int setup_before_release = 1; setup_before_release <= 2; setup_before_release++) {
      bench.assert_reset();
      watch.clear();
      bench.step(4);
      bench.apb.start(transfer.write, transfer.addr, transfer.data);
      bench.step(uint64_t(setup_before_release));
      bench.release_reset();
      uint64_t release = bench.release_cycle();
      bench.wait_until([&] { return bench.apb.done(); }, 2000, "transfer across the reset");
      ApbResult result = bench.apb.result();
      bool tag = transfer.addr >= reg::tag_entry(0);
      uint64_t second = bench.out_of_reset_cycle() + 1;
      check(tag ? result.cycle >= second : result.cycle == second,
            "%s: released in cycle %llu, completed in cycle %llu", transfer.name, ull(release), ull(result.cycle));
      check(result.slverr == transfer.error, "%s: PSLVERR %d", transfer.name, result.slverr);
      if (transfer.addr == reg::kId) check(result.data == reg::kIdValue, "ID read 0x%08x", result.data);
      if (transfer.addr == reg::kClusterMapLo)
        check(result.data == reg::kClusterMapLoReset, "CLUSTER_MAP_LO read 0x%08x", result.data);
      if (!transfer.write && transfer.error) check(result.data == 0, "%s: PRDATA 0x%08x", transfer.name, result.data);

      // A write that was taken reads back, and the model checks every read
      bench.wait_init_done();
      if (transfer.write && !transfer.error) {
        uint32_t value = bench.read(transfer.addr);
        check(value == transfer.data, "%s: reads back 0x%08x, written 0x%08x", transfer.name, value, transfer.data);
      }
      report().info("%s, setup %d cycles before the release: completed in cycle %llu (release %llu), PSLVERR %d",
                    transfer.name, setup_before_release, ull(result.cycle), ull(release), result.slverr);
    }
  }
  verdict("apb_across_reset");
}
