#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

}  // namespace

// One ID across a head that goes back to parking: Q to memory, H to slice 2 a cycle later, N to slice 2 after H
BSS_TEST(order_parked_head) {
  begin(bench, "order_parked_head", 200000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 2;
  Watch watch(bench);

  for (int gap = 1; gap <= 6; gap++) {
    uint64_t q = page_line(2400 + gap, 0);
    uint64_t h = page_line(2400 + gap, 1);
    uint64_t n = page_line(2400 + gap, 2);
    uint64_t serial_q = bench.axi.next_serial();
    uint64_t start = bench.cycle() + 2;
    watch.at(start, [&bench, q] { bench.send(line_burst(3, q, kMemoryTag)); });
    watch.at(start + 1, [&bench, h] { bench.send(line_burst(3, h, slice_tag(slice))); });
    watch.at(start + 1 + uint64_t(gap), [&bench, n] { bench.send(line_burst(3, n, slice_tag(slice))); });
    step_to(bench, start + uint64_t(gap) + 3);
    settle(bench);

    const LineRecord& line_q = history(bench, serial_q);
    const LineRecord& line_h = history(bench, serial_q + 1);
    const LineRecord& line_n = history(bench, serial_q + 2);
    check(line_h.accept_cycle == line_q.accept_cycle + 1 && line_n.accept_cycle == line_h.accept_cycle + uint64_t(gap),
          "gap %d: W cycles %llu, %llu, %llu, not the planned spacing", gap, ull(line_q.accept_cycle),
          ull(line_h.accept_cycle), ull(line_n.accept_cycle));
    check(line_q.channel == kMemoryChannel && line_h.channel == slice && line_n.channel == slice,
          "gap %d: channels %d, %d, %d", gap, line_q.channel, line_h.channel, line_n.channel);
    check_landed_after(bench, serial_q, serial_q + 1, "H after Q");
    check_landed_after(bench, serial_q + 1, serial_q + 2, "N after H");
    report().info("gap %d: Q accepted %llu landed %llu, H accepted %llu landed %llu, N accepted %llu landed %llu", gap,
                  ull(line_q.accept_cycle), ull(line_q.land_cycle), ull(line_h.accept_cycle), ull(line_h.land_cycle),
                  ull(line_n.accept_cycle), ull(line_n.land_cycle));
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
      bench.axi.config.bready = 0;
      uint64_t serial_p = bench.axi.next_serial();
      bench.send(line_burst(awid, page_line(2500 + number, 0), slice_tag(slice)));
      bench.wait_until(
          [&] {
            const LineRecord* record = bench.scoreboard.record(serial_p);
            return record && record->channel >= 0 && bench.top()->s_axi_bvalid;
          },
          400, "P landed with its B held");
      bench.step(3);

      // X is offered in cycle s and its first beat is taken there, BREADY rises for cycle s + 1 + offset
      size_t b_before = watch.b_responses.size();
      uint64_t serial_x = bench.axi.next_serial();
      uint64_t s = bench.cycle() + 2;
      watch.at(s, [&bench, awid, number, beats] {
        bench.send(line_burst(awid, page_line(2500 + number, 8), slice_tag(slice), beats));
      });
      watch.at(s + 1 + uint64_t(offset + 2) - 2, [&bench] { bench.axi.config.bready = 1; });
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
