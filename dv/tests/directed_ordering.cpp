#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

void configure_fixed_latency(Bench& bench, int slice, int latency) {
  SliceConfig& config = bench.slices.slice[slice].config;
  config.latency_min = latency;
  config.latency_max = latency;
}

}  // namespace

// DR1: A then B outstanding, C to B's line queued, A NACKed
BSS_TEST(dr1_nack_same_line_queued) {
  begin(bench, "dr1_nack_same_line_queued", 150000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 3;
  configure_fixed_latency(bench, slice, 12);
  Watch watch(bench);

  for (int offset = 2; offset <= 24; offset++) {
    uint64_t line_a = page_line(offset, 1);
    uint64_t line_b = page_line(offset, 2);
    uint64_t serial_a = bench.upstream().next_serial();
    bench.send(line_burst(1, line_a, slice_tag(slice)));
    watch.nack_lines[slice].insert(line_a);
    bench.step(1);
    uint64_t serial_b = bench.upstream().next_serial();
    bench.send(line_burst(2, line_b, slice_tag(slice)));
    bench.step(uint64_t(offset));
    uint64_t serial_c = bench.upstream().next_serial();
    bench.send(line_burst(3, line_b, slice_tag(slice)));
    settle(bench);

    const LineRecord& a = history(bench, serial_a);
    const LineRecord& b = history(bench, serial_b);
    const LineRecord& c = history(bench, serial_c);
    int index_a = watch.last_request(slice, line_a);
    uint64_t nack_cycle = index_a >= 0 ? watch.requests[slice][size_t(index_a)].response : kNever;
    check(index_a >= 0 && watch.requests[slice][size_t(index_a)].nack, "offset %d: A was not NACKed", offset);
    check(a.channel == kMemoryChannel, "offset %d: NACKed line A landed on channel %d, not memory", offset,
          a.channel);
    check_landed_after(bench, serial_b, serial_c, "same line B then C");
    if (c.channel != kMemoryChannel && c.channel >= 0) {
      check(c.first_request_cycle > b.land_cycle,
            "offset %d: C offered on slice %d in cycle %llu, before B landed in cycle %llu", offset, c.channel,
            ull(c.first_request_cycle), ull(b.land_cycle));
    }
    report().info("offset %2d: NACK cycle %llu, C accepted %llu first offered %llu on channel %d and landed on %d, "
                  "B landed %llu on %d",
                  offset, ull(nack_cycle), ull(c.accept_cycle), ull(c.first_request_cycle), c.first_channel,
                  c.channel, ull(b.land_cycle), b.channel);
  }
  check_restart_rule(watch, slice);
  verdict("dr1_nack_same_line_queued");
}

// DR2: the predecessor retires or is NACKed in the compare or link cycle, and its index is taken at once
BSS_TEST(dr2_retire_in_compare_cycle) {
  begin(bench, "dr2_retire_in_compare_cycle", 400000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 0;
  const int filler_slice = 5;
  const int latency = 10;
  configure_fixed_latency(bench, slice, latency);
  Watch watch(bench);

  int scenario = 0;
  const char* variants[] = {"Y ACKed, X on Y's slice", "Y NACKed, X on Y's slice", "Y ACKed, X to memory"};
  for (int variant = 0; variant < 3; variant++) {
    for (int offset = -6; offset <= 3; offset++) {
      scenario++;

      // Fill 126 entries with lines held on another slice
      watch.ready_low[filler_slice] = true;
      uint64_t filler_base = page_line(2000 + 2 * scenario, 0);
      for (int i = 0; i < 126; i += 4) {
        int beats = std::min(4, 126 - i);
        bench.send(line_burst(uint8_t(10 + i / 4), filler_base + uint64_t(i), slice_tag(filler_slice), beats));
      }
      bench.wait_until([&] { return bench.scoreboard.unlanded() == 126 && bench.upstream().idle(); }, 2000, "fillers");

      // Y, then X on the same ID and line, then W that can only take Y's entry
      uint64_t line = page_line(1900 + scenario, 7);
      if (variant == 1) watch.nack_lines[slice].insert(line);
      uint64_t serial_y = bench.upstream().next_serial();
      bench.send(line_burst(1, line, slice_tag(slice)));
      bench.wait_until([&] { return bench.scoreboard.record(serial_y) != nullptr; }, 200, "Y accepted");
      uint64_t accept_y = history(bench, serial_y).accept_cycle;
      uint64_t x_cycle = accept_y + 7 + uint64_t(latency + offset);
      step_to(bench, x_cycle);
      uint64_t serial_x = bench.upstream().next_serial();
      bench.send(line_burst(1, line, variant == 2 ? kMemoryTag : slice_tag(slice)));
      bench.step(1);
      uint64_t serial_w = bench.upstream().next_serial();
      bench.send(line_burst(1, line, slice_tag(slice)));

      bench.step(60);
      watch.ready_low[filler_slice] = false;
      settle(bench);

      const LineRecord& y = history(bench, serial_y);
      const LineRecord& x = history(bench, serial_x);
      const LineRecord& w = history(bench, serial_w);
      long long gap = 0;
      for (const Watch::SliceRequest& request : watch.requests[slice])
        if (request.line_addr == line && request.first_valid == y.first_request_cycle)
          gap = (long long)x.accept_cycle - (long long)request.response;
      check_landed_after(bench, serial_y, serial_x, "Y then X");
      check_landed_after(bench, serial_x, serial_w, "X then W");
      if (variant == 1) check(y.channel == kMemoryChannel, "NACKed Y landed on channel %d", y.channel);
      report().info("%s, offset %+d: Y responded %lld cycles before X's acceptance, landed %llu; X landed %llu on %d; "
                    "W accepted %llu landed %llu on %d",
                    variants[variant], offset, gap,
                    ull(y.land_cycle), ull(x.land_cycle), x.channel, ull(w.accept_cycle), ull(w.land_cycle),
                    w.channel);
    }
  }
  check_restart_rule(watch, slice);
  // One port in use: 128 lines in the tracker and one in the port's holding register
  check(watch.max_in_flight <= size_t(kTrackerEntries + 1), "more than 129 lines in flight");
  verdict("dr2_retire_in_compare_cycle");
}

// R1: a request already valid when the NACK arrives stays unchanged with restart 0
BSS_TEST(rv1_nack_with_picked_request) {
  begin(bench, "rv1_nack_with_picked_request", 200000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 3;
  configure_fixed_latency(bench, slice, 10);
  Watch watch(bench);

  int scenario = 0;
  for (int same_line = 1; same_line >= 0; same_line--) {
    for (int hold = 0; hold <= 8; hold++) {
      scenario++;
      uint64_t line_a = page_line(300 + scenario, 3);
      uint64_t line_b = same_line ? line_a : page_line(300 + scenario, 4);
      size_t first_request = watch.requests[slice].size();

      // Ready drops after A's handshake, so B waits valid through A's NACK
      watch.each_cycle = [&, first_request, hold](uint64_t cycle) {
        auto& list = watch.requests[slice];
        if (list.size() == first_request + 1 && list[first_request].handshake == cycle) watch.ready_low[slice] = true;
        if (list.size() > first_request && list[first_request].response != kNever &&
            cycle == list[first_request].response + uint64_t(hold))
          watch.ready_low[slice] = false;
      };
      watch.nack_lines[slice].insert(line_a);
      uint64_t serial_a = bench.upstream().next_serial();
      bench.send(line_burst(1, line_a, slice_tag(slice)));
      bench.step(1);
      uint64_t serial_b = bench.upstream().next_serial();
      bench.send(line_burst(2, line_b, slice_tag(slice)));
      bench.step(8);
      uint64_t serial_c = bench.upstream().next_serial();
      bench.send(line_burst(3, line_b, slice_tag(slice)));
      settle(bench);
      watch.each_cycle = nullptr;
      watch.ready_low[slice] = false;

      auto& list = watch.requests[slice];
      check(list.size() >= first_request + 2, "scenario %d: fewer than two requests on slice %d", scenario, slice);
      if (list.size() < first_request + 2) continue;
      const Watch::SliceRequest& a = list[first_request];
      const Watch::SliceRequest& b = list[first_request + 1];
      check(a.nack, "scenario %d: A was not NACKed", scenario);
      check(b.line_addr == line_b, "scenario %d: second request is not B", scenario);
      check(b.first_valid < a.response, "scenario %d: B first valid in cycle %llu, not before A's NACK in %llu",
            scenario, ull(b.first_valid), ull(a.response));
      check(!b.restart, "scenario %d: B, valid at the NACK, carries restart", scenario);
      check(b.nack, "scenario %d: B was not NACKed by the window", scenario);
      check(history(bench, serial_a).channel == kMemoryChannel && history(bench, serial_b).channel == kMemoryChannel,
            "scenario %d: A or B did not land in memory", scenario);
      check_landed_after(bench, serial_b, serial_c, "B then C");
      const LineRecord& c = history(bench, serial_c);
      if (c.channel != kMemoryChannel)
        check(c.first_request_cycle > history(bench, serial_b).land_cycle,
              "scenario %d: C offered in cycle %llu before B landed", scenario, ull(c.first_request_cycle));
      report().info("%s line, ready low %d cycles after the NACK: B taken %llu answered %llu; C offered %llu on %d, "
                    "landed on %d",
                    same_line ? "same" : "other", hold, ull(b.handshake), ull(b.response),
                    ull(c.first_request_cycle), c.first_channel, c.channel);
    }
  }
  check_restart_rule(watch, slice);
  verdict("rv1_nack_with_picked_request");
}

// A NACK on a line whose next write is already on its way to the same slice
BSS_TEST(cc_nack_next_queued_same_slice) {
  begin(bench, "cc_nack_next_queued_same_slice", 200000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 3;
  configure_fixed_latency(bench, slice, 10);
  Watch watch(bench);

  int scenario = 0;
  for (int same_id = 0; same_id <= 1; same_id++) {
    for (int offset = 1; offset <= 24; offset++) {
      scenario++;
      uint64_t line = page_line(400 + scenario, 9);
      watch.nack_lines[slice].insert(line);
      uint64_t serial_a = bench.upstream().next_serial();
      bench.send(line_burst(1, line, slice_tag(slice)));
      bench.step(uint64_t(offset));
      uint64_t serial_b = bench.upstream().next_serial();
      bench.send(line_burst(same_id ? 1 : 2, line, slice_tag(slice)));
      settle(bench);
      watch.nack_lines[slice].clear();

      const LineRecord& a = history(bench, serial_a);
      const LineRecord& b = history(bench, serial_b);
      check(a.channel == kMemoryChannel, "offset %d: NACKed A landed on channel %d", offset, a.channel);
      check_landed_after(bench, serial_a, serial_b, "A then B on one line");
      if (b.channel != kMemoryChannel)
        check(b.first_request_cycle > a.land_cycle, "offset %d: B offered on slice in cycle %llu before A landed in %llu",
              offset, ull(b.first_request_cycle), ull(a.land_cycle));
      report().info("%s ID, B %2d cycles after A: A landed %llu, B first offered %llu on %d, landed %llu on %d",
                    same_id ? "same" : "other", offset, ull(a.land_cycle), ull(b.first_request_cycle),
                    b.first_channel, ull(b.land_cycle), b.channel);
    }
  }
  check_restart_rule(watch, slice);
  verdict("cc_nack_next_queued_same_slice");
}
