#include <algorithm>
#include <map>

#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr int kHoldSlice = 6;   // lines the reads must not wait for
constexpr int kSlowSlice = 11;  // lines the crossing read must wait for
constexpr int kSlowLatency = 60;
constexpr uint64_t kReadWaitLimit = 400;

struct CrossCase {
  const char* name;
  int write_index;  // first line of the write in its page
  int write_offset;
  int write_size;
  int write_len;
  int read_index;
  int read_offset;
  int read_size;
  int read_len;
};

BurstRequest page_burst(uint8_t awid, int page, int index, int offset, int size, int len, int tag) {
  BurstRequest burst = line_burst(awid, page_line(page, index), tag);
  burst.addr += uint64_t(offset);
  burst.size = uint8_t(size);
  burst.len = uint8_t(len);
  return burst;
}

ReadRequest page_read(uint8_t arid, int page, int index, int offset, int size, int len) {
  ReadRequest read;
  read.arid = arid;
  read.addr = (page_line(page, index) << 6) + uint64_t(offset);
  read.size = uint8_t(size);
  read.len = uint8_t(len);
  return read;
}

// R beats of one port, by ARID
struct ReadLog {
  std::map<int, std::vector<MemoryImage::Line>> beats;
};

}  // namespace

// INCR bursts that cross their 4 KB page: the write's beats wrap to the start of the page, and a read of the
// same range waits only for lines of its own page up to the page end, while lines held on another slice sit at
// the page start, elsewhere in the page and at the start of the next page
BSS_TEST(page_cross_write_read) {
  begin(bench, "page_cross_write_read", 400000);
  bench.start();
  bench.configure(steering_bank());
  for (UpstreamMaster& master : bench.axi) master.config.page_crossing = true;
  bench.slices.slice[kSlowSlice].config.latency_min = kSlowLatency;
  bench.slices.slice[kSlowSlice].config.latency_max = kSlowLatency;
  Watch watch(bench);
  ExpectedLines expected(bench.image);

  ReadLog logs[kPorts];
  watch.each_cycle = [&](uint64_t) {
    for (int port = 0; port < kPorts; port++) {
      const UpstreamPins& up = bench.pins(port);
      if (!(up.rvalid && up.rready)) continue;
      MemoryImage::Line data;
      get_line(up.rdata, 0, data.data());
      logs[port].beats[up.rid].push_back(data);
    }
  };

  // Full lines from line 62, 32-byte beats from line 63, and 16-byte beats from an unaligned start in line 63
  const CrossCase cases[] = {
      {"full lines", 62, 0, 6, 3, 62, 0, 6, 3},
      {"32-byte beats", 63, 0, 5, 3, 63, 0, 5, 3},
      {"16-byte beats, unaligned start", 63, 52, 4, 2, 63, 52, 4, 2},
  };

  int scenario = 0;
  for (const CrossCase& item : cases) {
    for (int write_port = 0; write_port < kPorts; write_port++) {
      for (int read_port = 0; read_port < kPorts; read_port++) {
        scenario++;
        int page = 6000 + 2 * scenario;
        UpstreamMaster& writer = bench.axi[size_t(write_port)];
        UpstreamMaster& reader = bench.axi[size_t(read_port)];

        // Held lines: the first line of the page, which the write's wrapped beats follow, one line inside the
        // page, and the first line of the next page, which the crossing read touches
        watch.ready_low[kHoldSlice] = true;
        const uint64_t held_lines[] = {page_line(page, 0), page_line(page, 20), page_line(page + 1, 0)};
        std::vector<uint64_t> held_serials;
        for (size_t i = 0; i < 3; i++) {
          held_serials.push_back(writer.next_serial());
          writer.write(line_burst(uint8_t(40 + i), held_lines[i], slice_tag(kHoldSlice)));
          expected.write(held_serials.back(), held_lines[i] << 6, 6);
        }

        // The crossing write, whose beats stay in its page
        BurstRequest write = page_burst(43, page, item.write_index, item.write_offset, item.write_size,
                                        item.write_len, slice_tag(kSlowSlice));
        uint64_t first_serial = writer.next_serial();
        writer.write(write);
        std::vector<uint64_t> beats = beat_addresses(write.addr, write.len, write.size, write.burst);
        for (size_t i = 0; i < beats.size(); i++) expected.write(first_serial + i, beats[i], item.write_size);
        uint64_t last_serial = first_serial + beats.size() - 1;
        bench.wait_until([&] { return bench.scoreboard.record(last_serial) != nullptr; }, 400, "crossing write");

        // The crossing read of the same range, then a read of the page's first lines, a cycle after the last beat
        bench.step(1);
        uint8_t crossing_id = uint8_t(0x60 + scenario);
        uint8_t start_id = uint8_t(0xA0 + scenario);
        ReadRequest crossing = page_read(crossing_id, page, item.read_index, item.read_offset, item.read_size,
                                         item.read_len);
        ReadRequest start = page_read(start_id, page, 0, 0, 6, 1);
        size_t ar_before = watch.memory_ar_cycles.size();
        uint64_t read_offered = bench.cycle();
        reader.read(crossing);
        reader.read(start);

        // The crossing read goes once its own lines have landed, while the held lines stay unlanded
        bool forwarded = bench.wait_until([&] { return watch.memory_ar_cycles.size() > ar_before; }, kReadWaitLimit,
                                          "crossing read on the memory port");
        check(forwarded, "%s, write port %d, read port %d: the crossing read waited %llu cycles with lines of its "
              "range landed", item.name, write_port, read_port, ull(kReadWaitLimit));
        uint64_t crossing_cycle = forwarded ? watch.memory_ar_cycles[ar_before] : kNever;
        bench.step(20);
        check(watch.memory_ar_cycles.size() == ar_before + 1,
              "%s, write port %d, read port %d: the read of lines 0 and 1 went to memory while they were held",
              item.name, write_port, read_port);
        watch.ready_low[kHoldSlice] = false;
        settle(bench);

        // The wait compare mattered: the read was offered before the lines it waits for had landed
        uint64_t own_landed = 0;
        for (size_t i = 0; i < beats.size(); i++) {
          const LineRecord& line = history(bench, first_serial + i);
          int index = int((beats[i] >> 6) & 63);
          if (index >= item.read_index) own_landed = std::max(own_landed, line.land_cycle);
        }
        check(read_offered < own_landed, "%s: the read was offered in cycle %llu, after its lines landed in %llu",
              item.name, ull(read_offered), ull(own_landed));
        for (uint64_t serial : held_serials)
          check(history(bench, serial).land_cycle > crossing_cycle,
                "%s: held line %llu landed in cycle %llu, before the crossing read went in %llu", item.name,
                ull(serial), ull(history(bench, serial).land_cycle), ull(crossing_cycle));

        // Read data of the lines in the page, from the memory that the writes left
        ReadRequest reads[] = {crossing, start};
        for (const ReadRequest& read : reads) {
          std::vector<uint64_t> addresses = read_beat_addresses(read.addr, read.len, read.size, read.burst);
          const std::vector<MemoryImage::Line>& got = logs[read_port].beats[read.arid];
          check(got.size() == addresses.size(), "%s: read ARID 0x%02x returned %zu of %zu beats", item.name,
                read.arid, got.size(), addresses.size());
          for (size_t i = 0; i < got.size() && i < addresses.size(); i++) {
            uint64_t line_addr = (addresses[i] >> 6) & kLineAddrMask;
            if ((line_addr >> 6) != (page_line(page, 0) >> 6)) continue;
            check(got[i] == expected.line_at(line_addr), "%s: read ARID 0x%02x beat %zu (line %d of the page) does "
                  "not hold the latest write", item.name, read.arid, i, int(line_addr & 63));
          }
          logs[read_port].beats.erase(read.arid);
        }
        report().info("%s, write port %d, read port %d: read offered %llu, own lines landed by %llu, crossing read "
                      "forwarded %llu", item.name, write_port, read_port, ull(read_offered), ull(own_landed),
                      ull(crossing_cycle));
      }
    }
  }
  verdict("page_cross_write_read");
}
