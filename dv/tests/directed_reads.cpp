#include <algorithm>

#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

// The beats of one read, in order, from the R channel
std::vector<Watch::ReadBeat> beats_of_read(const Watch& watch, size_t first_beat, size_t count) {
  std::vector<Watch::ReadBeat> beats;
  for (size_t i = first_beat; i < watch.read_beats.size() && beats.size() < count; i++)
    beats.push_back(watch.read_beats[i]);
  return beats;
}

void check_read_data(const Watch& watch, size_t first_beat, const ReadRequest& read, ExpectedLines& expected,
                     uint64_t line_of_interest, const char* what) {
  std::vector<uint64_t> addresses = read_beat_addresses(read.addr, read.len, read.size, read.burst);
  std::vector<Watch::ReadBeat> beats = beats_of_read(watch, first_beat, addresses.size());
  check(beats.size() == addresses.size(), "%s: %zu of %zu R beats", what, beats.size(), addresses.size());
  for (size_t i = 0; i < beats.size(); i++) {
    uint64_t line_addr = (addresses[i] >> 6) & kLineAddrMask;
    if (line_of_interest != kNever && line_addr != line_of_interest) continue;
    check(beats[i].data == expected.line_at(line_addr), "%s: R beat %zu (line 0x%llx) does not hold the latest write",
          what, i, ull(line_addr));
  }
}

ReadRequest read_of(uint64_t line_addr, int len, int burst, uint8_t arid) {
  ReadRequest read;
  read.arid = arid;
  read.addr = line_addr << 6;
  read.len = uint8_t(len);
  read.burst = uint8_t(burst);
  return read;
}

}  // namespace

// DR3: an AR in the cycle after a W to the same line waits for that line
BSS_TEST(dr3_ar_after_w) {
  begin(bench, "dr3_ar_after_w", 300000);
  bench.start();
  bench.configure(steering_bank());
  const int slice = 4;
  bench.slices.slice[slice].config.latency_min = 30;
  bench.slices.slice[slice].config.latency_max = 30;
  Watch watch(bench);
  ExpectedLines expected(bench.image);

  int scenario = 0;
  const char* shapes[] = {"one line", "four lines around it", "WRAP of four"};
  for (int target : {slice, int(kMemoryChannel)}) {
    for (int shape = 0; shape < 3; shape++) {
      for (int k = 0; k <= 3; k++) {
        scenario++;
        uint64_t line = page_line(900 + scenario, 10);
        ReadRequest read = shape == 0   ? read_of(line, 0, kBurstIncr, 3)
                           : shape == 1 ? read_of(line - 2, 3, kBurstIncr, 3)
                                        : read_of(line + 1, 3, kBurstWrap, 3);
        uint64_t h = bench.cycle() + 4;
        uint64_t serial = bench.upstream().next_serial();
        BurstRequest write = line_burst(5, line, target == slice ? slice_tag(slice) : kMemoryTag);
        watch.at(h, [&bench, write] { bench.send(write); });
        watch.at(h + uint64_t(k), [&bench, read] { bench.read_lines(read); });
        size_t ar_before = watch.ar_cycles.size();
        size_t memory_ar_before = watch.memory_ar_cycles.size();
        size_t beats_before = watch.read_beats.size();
        step_to(bench, h + uint64_t(k) + 2);
        settle(bench);

        const LineRecord& written = history(bench, serial);
        expected.write(serial, line << 6, 6);
        check(watch.ar_cycles.size() == ar_before + 1 && watch.memory_ar_cycles.size() == memory_ar_before + 1,
              "scenario %d: the AR was not taken and forwarded once", scenario);
        if (watch.ar_cycles.size() <= ar_before || watch.memory_ar_cycles.size() <= memory_ar_before) continue;
        uint64_t ar_cycle = watch.ar_cycles[ar_before];
        uint64_t forwarded = watch.memory_ar_cycles[memory_ar_before];
        long long delta = (long long)ar_cycle - (long long)written.accept_cycle;
        if (delta >= 1) {
          check(forwarded > written.land_cycle,
                "%s, %s: AR %lld cycles after the W reached memory in cycle %llu, the line landed in cycle %llu",
                target == slice ? "stash" : "memory write", shapes[shape], delta, ull(forwarded),
                ull(written.land_cycle));
          check_read_data(watch, beats_before, read, expected, line, "read after write");
        }
        report().info("%s, %s: W accepted %llu, AR taken %llu (%+lld), line landed %llu, AR forwarded %llu",
                      target == slice ? "stash" : "memory write", shapes[shape], ull(written.accept_cycle),
                      ull(ar_cycle), delta, ull(written.land_cycle), ull(forwarded));
      }
    }
  }
  verdict("dr3_ar_after_w");
}

// R2: stash and memory copies of one line read back as one coherent memory
BSS_TEST(rv2_coherent_downstream) {
  begin(bench, "rv2_coherent_downstream", 200000);
  bench.start();
  Bank bank = steering_bank();
  bench.configure(bank);
  Watch watch(bench);
  ExpectedLines expected(bench.image);
  const uint64_t line = page_line(1000, 5);

  struct Step {
    int tag;
    int size;
    int offset;
    bool nack;
    bool settle_before_read;
  };
  const Step steps[] = {
      {slice_tag(4), 6, 0, false, true},   {kMemoryTag, 3, 16, false, true}, {slice_tag(7), 6, 0, false, true},
      {slice_tag(7), 5, 32, true, true},   {kMemoryTag, 6, 0, false, false}, {slice_tag(4), 4, 0, false, true},
      {slice_tag(11), 2, 60, false, false}, {kMemoryTag, 0, 63, false, true},
  };
  int number = 0;
  for (const Step& step : steps) {
    number++;
    BurstRequest write = line_burst(uint8_t(number), line, step.tag);
    write.size = uint8_t(step.size);
    write.addr = (line << 6) | uint64_t(step.offset);
    if (step.nack) watch.nack_lines[7].insert(line);
    uint64_t serial = bench.upstream().next_serial();
    bench.send(write);
    expected.write(serial, write.addr, step.size);
    bench.wait_until([&] { return bench.scoreboard.record(serial) != nullptr; }, 200, "write accepted");
    if (!step.settle_before_read) continue;

    // The read follows the write by one cycle and covers the line and its neighbour
    ReadRequest read = read_of(line, 1, kBurstIncr, uint8_t(number));
    size_t beats_before = watch.read_beats.size();
    bench.read_lines(read);
    settle(bench);
    char what[64];
    std::snprintf(what, sizeof(what), "read after write %d", number);
    check_read_data(watch, beats_before, read, expected, kNever, what);
    const LineRecord& written = history(bench, serial);
    report().info("write %d (size %d at offset %d) landed on channel %d; read back %s", number, step.size,
                  step.offset, written.channel,
                  watch.read_beats.size() >= beats_before + 2 &&
                          watch.read_beats[beats_before].data == expected.line_at(line)
                      ? "matches"
                      : "differs");
  }
  verdict("rv2_coherent_downstream");
}

// A read to a line whose write is on its way to memory as a fallback
BSS_TEST(cc_read_pending_fallback) {
  begin(bench, "cc_read_pending_fallback", 200000);
  bench.start();
  Bank bank = steering_bank();
  bank.tag[25] = stash_entry(3, 5);
  bank.part_limit[5] = 0;
  bench.configure(bank);
  const int slice = 3;
  bench.slices.slice[slice].config.latency_min = 30;
  bench.slices.slice[slice].config.latency_max = 30;
  Watch watch(bench);
  ExpectedLines expected(bench.image);

  int scenario = 0;
  const char* names[] = {"NACK fallback, AR after the NACK", "credit fallback, AR after the W",
                         "NACK fallback, AR while the stash is outstanding", "later write to the line held"};
  for (int variant = 0; variant < 4; variant++) {
    for (int k = 1; k <= 3; k++) {
      scenario++;
      uint64_t line = page_line(1100 + scenario, 20);
      uint64_t serial = bench.upstream().next_serial();
      bool nack = variant == 0 || variant == 2 || variant == 3;
      if (nack) watch.nack_lines[slice].insert(line);
      BurstRequest write = line_burst(8, line, variant == 1 ? 25 : slice_tag(slice));
      bench.send(write);
      expected.write(serial, line << 6, 6);
      bench.wait_until([&] { return bench.scoreboard.record(serial) != nullptr; }, 200, "write accepted");
      uint64_t accept = history(bench, serial).accept_cycle;

      ReadRequest read = read_of(line, 0, kBurstIncr, 9);
      size_t ar_before = watch.ar_cycles.size();
      size_t memory_ar_before = watch.memory_ar_cycles.size();
      size_t beats_before = watch.read_beats.size();
      uint64_t later_serial = 0;
      if (variant == 0) {
        bench.wait_until([&] { return watch.nack_lines[slice].empty(); }, 300, "NACK");
        bench.step(uint64_t(k));
      } else if (variant == 1) {
        step_to(bench, accept + uint64_t(k));
      } else {
        step_to(bench, accept + 8 + uint64_t(k));
      }
      bench.read_lines(read);

      // A write to the line accepted after the AR must not hold it
      if (variant == 3) {
        bench.step(1);
        watch.ready_low[6] = true;
        later_serial = bench.upstream().next_serial();
        bench.send(line_burst(10, line, slice_tag(6)));
        bench.wait_until([&] { return watch.memory_ar_cycles.size() > memory_ar_before; }, 2000, "AR forwarded");
        watch.ready_low[6] = false;
      }
      settle(bench);
      watch.nack_lines[slice].clear();

      const LineRecord& written = history(bench, serial);
      check(written.channel == kMemoryChannel, "%s: the write landed on channel %d, not memory", names[variant],
            written.channel);
      if (watch.ar_cycles.size() <= ar_before || watch.memory_ar_cycles.size() <= memory_ar_before) {
        report().error("%s: AR not taken or not forwarded", names[variant]);
        continue;
      }
      uint64_t ar_cycle = watch.ar_cycles[ar_before];
      uint64_t forwarded = watch.memory_ar_cycles[memory_ar_before];
      check(ar_cycle > written.accept_cycle, "%s: AR not after the W", names[variant]);
      check(forwarded > written.land_cycle, "%s: AR reached memory in cycle %llu, the fallback write landed in %llu",
            names[variant], ull(forwarded), ull(written.land_cycle));
      if (variant == 3) {
        const LineRecord& later = history(bench, later_serial);
        check(later.accept_cycle > ar_cycle, "%s: later write not accepted after the AR", names[variant]);
        check(forwarded < later.land_cycle, "%s: the AR waited for a write accepted after it (landed %llu)",
              names[variant], ull(later.land_cycle));
      }
      check_read_data(watch, beats_before, read, expected, kNever, names[variant]);
      if (variant == 3) expected.write(later_serial, line << 6, 6);
      report().info("%s, k %d: W accepted %llu landed %llu, AR taken %llu forwarded %llu", names[variant], k,
                    ull(written.accept_cycle), ull(written.land_cycle), ull(ar_cycle), ull(forwarded));
    }
  }
  verdict("cc_read_pending_fallback");
}

// Narrow, WRAP and odd reads of every ARSIZE against a pending write at each end of their line range
BSS_TEST(read_range_every_size) {
  begin(bench, "read_range_every_size", 400000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  const int base_index = 16;  // a page offset of 1 KB aligns every WRAP container

  struct Shape {
    int size;
    int len;
    int burst;
    int offset;
  };
  std::vector<Shape> shapes;
  for (int size = 0; size <= 7; size++) {
    int bytes = 1 << std::min(size, 6);
    int last_slot = kLineBytes - bytes;
    for (int lines = 1; lines <= 3; lines++)
      shapes.push_back({size, std::min(255, lines * kLineBytes / bytes), kBurstIncr, last_slot});
    shapes.push_back({size, std::min(255, kLineBytes / bytes), kBurstIncr, last_slot + (bytes > 1 ? 1 : 0)});
    for (int len : {3, 7, 15}) shapes.push_back({size, len, kBurstWrap, bytes * (len + 1) / 2});
    shapes.push_back({size, std::min(255, 2 * kLineBytes / bytes), kBurstReserved, last_slot});
    shapes.push_back({size, 2, kBurstWrap, last_slot});
  }

  int scenario = 0;
  int held = 0, free_reads = 0;
  for (const Shape& shape : shapes) {
    int low = 64, high = -1;
    uint64_t start = (page_line(0, base_index) << 6) + uint64_t(shape.offset);
    for (uint64_t address : read_beat_addresses(start, shape.len, shape.size, shape.burst)) {
      int index = int((address >> 6) & 63);
      low = std::min(low, index);
      high = std::max(high, index);
    }

    for (int target : {low, high, low - 1, high + 1}) {
      if (target < 0 || target > 63) continue;
      scenario++;
      int page = 3000 + scenario;
      bool inside = target >= low && target <= high;
      uint64_t line = page_line(page, target);
      uint64_t serial = bench.upstream().next_serial();
      bench.send(line_burst(5, line, kMemoryTag));
      bench.wait_until([&] { return bench.scoreboard.record(serial) != nullptr; }, 200, "write accepted");
      bench.step(2);

      ReadRequest read;
      read.arid = uint8_t(scenario);
      read.addr = (page_line(page, base_index) << 6) + uint64_t(shape.offset);
      read.len = uint8_t(shape.len);
      read.size = uint8_t(shape.size);
      read.burst = uint8_t(shape.burst);
      size_t ar_before = watch.ar_cycles.size();
      size_t memory_ar_before = watch.memory_ar_cycles.size();
      bench.read_lines(read);
      settle(bench);

      if (watch.ar_cycles.size() <= ar_before || watch.memory_ar_cycles.size() <= memory_ar_before) {
        report().error("ARSIZE %d ARLEN %d burst %d: AR not taken or not forwarded", shape.size, shape.len,
                       shape.burst);
        continue;
      }
      const LineRecord& written = history(bench, serial);
      uint64_t forwarded = watch.memory_ar_cycles[memory_ar_before];
      if (inside) {
        held++;
        check(forwarded > written.land_cycle,
              "ARSIZE %d ARLEN %d burst %d, lines %d to %d: AR reached memory in cycle %llu before the write to "
              "line %d landed in cycle %llu",
              shape.size, shape.len, shape.burst, low, high, ull(forwarded), target, ull(written.land_cycle));
      } else {
        free_reads++;
        check(forwarded < written.land_cycle,
              "ARSIZE %d ARLEN %d burst %d, lines %d to %d: AR waited for the write to line %d outside its range "
              "(forwarded %llu, landed %llu)",
              shape.size, shape.len, shape.burst, low, high, target, ull(forwarded), ull(written.land_cycle));
      }
    }
  }
  report().info("%d reads held by a write in their range, %d reads with the write just outside", held, free_reads);
  verdict("read_range_every_size");
}
