#include <algorithm>
#include <deque>

#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr uint16_t kPortRid[kPorts] = {0x0155, 0x0A2B};  // disjoint, as one PCIe segment gives them
constexpr uint64_t kFullStrobe = ~uint64_t(0);

// PORT ACCESS
BurstRequest line_on(int port, uint8_t awid, uint64_t line_addr, int tag, int beats = 1) {
  BurstRequest burst = line_burst(awid, line_addr, tag, beats);
  burst.user.rid = kPortRid[port];
  return burst;
}

// Serial of the burst's first line
uint64_t send_on(Bench& bench, int port, const BurstRequest& burst) {
  uint64_t serial = bench.axi[port].next_serial();
  bench.axi[port].write(burst);
  return serial;
}

ReadRequest read_of(uint64_t line_addr, int len, uint8_t arid) {
  ReadRequest read;
  read.arid = arid;
  read.addr = line_addr << 6;
  read.len = uint8_t(len);
  return read;
}

// BOTH PORTS SEEN
struct Response {
  uint64_t cycle;
  int id;
  int resp;
};

struct ReadBeat {
  uint64_t cycle;
  int id;
  MemoryImage::Line data;
  bool last;
};

struct Forwarded {
  uint64_t cycle;
  int id;  // 9-bit memory ID
  uint64_t addr;
};

// A W handshake, with whether the line is certainly held at the end of its cycle
struct Acceptance {
  uint64_t cycle;
  int port;
  bool held;
  const char* reason;
};

struct PortLog {
  std::vector<uint64_t> w_cycles;
  std::vector<uint64_t> ar_cycles;
  std::vector<Response> b;
  std::vector<ReadBeat> r;
  uint64_t r_stall_cycles = 0;   // RVALID high, RREADY low
  uint64_t ar_stall_cycles = 0;  // ARVALID high, ARREADY low
  bool next_first = true;        // the next W beat opens a burst
  bool w_now = false;
  bool w_blocked_mid_burst = false;  // WVALID high and WREADY low on a beat that does not open a burst
};

// Samples both upstream ports and the memory AR channel, follows the round-robin pointer and marks
// the lines that the ports show to be held.
class Trace {
 public:
  Trace(Bench& bench, Watch& watch) : bench_(bench) {
    watch.each_cycle = [this](uint64_t cycle) {
      sample(cycle);
      if (extra) extra(cycle);
    };
  }

  PortLog port[kPorts];
  std::vector<Forwarded> memory_reads;
  std::vector<Acceptance> acceptances;
  int pointer = 0;                    // port the round-robin pointer names in the next cycle
  std::function<void(uint64_t)> extra;

  // Pointer in a cycle in which both ports took a W
  int pointer_in(uint64_t cycle) const {
    auto found = pointer_at_.find(cycle);
    return found == pointer_at_.end() ? -1 : found->second;
  }

  // First acceptance of a port at or after a cycle
  Acceptance accepted(int port_index, uint64_t from) const {
    for (const Acceptance& acceptance : acceptances)
      if (acceptance.port == port_index && acceptance.cycle >= from) return acceptance;
    return Acceptance{kNever, port_index, false, "not seen"};
  }

 private:
  void sample(uint64_t cycle) {
    Vbss_top* top = bench_.top();
    if (!bench_.active()) {
      pointer = 0;
      for (PortLog& log : port) {
        log.next_first = true;
        log.w_now = false;
        log.w_blocked_mid_burst = false;
      }
      unlanded_before_ = 0;
      return;
    }

    bool w_before[kPorts] = {port[0].w_now, port[1].w_now};
    for (int p = 0; p < kPorts; p++) {
      const UpstreamPins& pin = bench_.pins(p);
      PortLog& log = port[p];
      log.w_now = pin.wvalid && pin.wready;
      log.w_blocked_mid_burst = pin.wvalid && !pin.wready && !log.next_first;
      if (log.w_now) {
        log.w_cycles.push_back(cycle);
        log.next_first = pin.wlast;
      }
      if (pin.arvalid && pin.arready) log.ar_cycles.push_back(cycle);
      if (pin.arvalid && !pin.arready) log.ar_stall_cycles++;
      if (pin.bvalid && pin.bready) log.b.push_back(Response{cycle, pin.bid, pin.bresp});
      if (pin.rvalid && !pin.rready) log.r_stall_cycles++;
      if (pin.rvalid && pin.rready) {
        ReadBeat beat;
        beat.cycle = cycle;
        beat.id = pin.rid;
        get_line(pin.rdata, 0, beat.data.data());
        beat.last = pin.rlast;
        log.r.push_back(beat);
      }
    }
    if (top->m_axi_arvalid && top->m_axi_arready)
      memory_reads.push_back(Forwarded{cycle, int(top->m_axi_arid), uint64_t(top->m_axi_araddr)});

    // Held lines
    // Every accepted line that has not landed holds a tracker entry or a holding register, so a line that
    // finds 128 earlier lines unlanded cannot enter C0 in its cycle.
    bool both = port[0].w_now && port[1].w_now;
    if (both) pointer_at_[cycle] = pointer;
    for (int order = 0; order < kPorts; order++) {
      int p = both ? (order == 0 ? pointer : 1 - pointer) : order;
      if (!port[p].w_now) continue;
      int other = 1 - p;
      uint64_t earlier = unlanded_before_ + uint64_t(both && order == 1);
      Acceptance acceptance{cycle, p, false, "not shown"};
      if (both && order == 1) {
        acceptance.held = true;
        acceptance.reason = "lost the pointer";
      } else if (earlier >= uint64_t(kTrackerEntries)) {
        acceptance.held = true;
        acceptance.reason = "tracker full";
      } else if (w_before[other] && port[other].w_blocked_mid_burst) {
        acceptance.held = true;
        acceptance.reason = "behind a held line";
      }
      acceptances.push_back(acceptance);
    }
    if (both) pointer = 1 - pointer;
    unlanded_before_ = bench_.scoreboard.unlanded();
  }

  Bench& bench_;
  std::map<uint64_t, int> pointer_at_;
  uint64_t unlanded_before_ = 0;
};

// EXPECTED LINES
// Full-line writes in acceptance order, over the image as it stood before the test touched each line
class Expected {
 public:
  explicit Expected(const MemoryImage& image) : image_(image) {}

  void write(uint64_t line_addr, uint64_t serial) {
    MemoryImage::Line& line = at(line_addr);
    LineData data = LineData::signature(serial, kFullStrobe);
    for (int i = 0; i < kLineBytes; i++) line[size_t(i)] = data.bytes[size_t(i)];
  }

  MemoryImage::Line& at(uint64_t line_addr) {
    auto found = lines_.find(line_addr);
    if (found == lines_.end()) found = lines_.emplace(line_addr, image_.read(line_addr)).first;
    return found->second;
  }

 private:
  const MemoryImage& image_;
  std::map<uint64_t, MemoryImage::Line> lines_;
};

// READ CHECK
// Matches the R beats of one port to its reads, per ARID in AR order, and checks their data
struct IssuedRead {
  ReadRequest request;
  uint64_t first_beat = kNever;
  uint64_t last_beat = kNever;
  int beats = 0;
};

int check_reads(const PortLog& log, int port_index, std::vector<IssuedRead>& reads, Expected& expected,
                const char* what) {
  std::map<int, std::deque<size_t>> waiting;
  for (size_t i = 0; i < reads.size(); i++) waiting[reads[i].request.arid].push_back(i);
  int bad = 0;
  for (const ReadBeat& beat : log.r) {
    auto& queue = waiting[beat.id];
    if (queue.empty()) {
      report().error("%s: R beat with RID %d on port %d in cycle %llu matches no read of the port", what, beat.id,
                     port_index, ull(beat.cycle));
      bad++;
      continue;
    }
    IssuedRead& read = reads[queue.front()];
    std::vector<uint64_t> addresses =
        read_beat_addresses(read.request.addr, read.request.len, read.request.size, read.request.burst);
    uint64_t line_addr = (addresses[size_t(read.beats)] >> 6) & kLineAddrMask;
    if (beat.data != expected.at(line_addr)) {
      report().error("%s: port %d read ARID %d beat %d (line 0x%llx) in cycle %llu does not hold the line's data",
                     what, port_index, beat.id, read.beats, ull(line_addr), ull(beat.cycle));
      bad++;
    }
    if (read.beats == 0) read.first_beat = beat.cycle;
    read.beats++;
    bool last = read.beats == int(addresses.size());
    if (beat.last != last) {
      report().error("%s: port %d read ARID %d beat %d has RLAST %d", what, port_index, beat.id, read.beats - 1,
                     beat.last);
      bad++;
    }
    if (last) {
      read.last_beat = beat.cycle;
      queue.pop_front();
    }
  }
  for (const IssuedRead& read : reads)
    if (read.last_beat == kNever) {
      report().error("%s: port %d read ARID %d of 0x%llx got %d beats", what, port_index, read.request.arid,
                     ull(read.request.addr), read.beats);
      bad++;
    }
  return bad;
}

PortLog beats_since(const PortLog& log, size_t first) {
  PortLog part;
  if (first < log.r.size()) part.r.assign(log.r.begin() + long(first), log.r.end());
  return part;
}

// Every forwarded read carries its port above the ARID
void check_forwarded(const Trace& trace, const std::map<uint64_t, int>& page_port, const char* what) {
  for (const Forwarded& read : trace.memory_reads) {
    auto found = page_port.find(read.addr >> 12);
    if (found == page_port.end()) continue;
    check(read.id >> 8 == found->second, "%s: read of 0x%llx from port %d forwarded with ARID 0x%03x", what,
          ull(read.addr), found->second, read.id);
  }
}

// One-line bursts to memory, one per cycle on one port, until the tracker holds 128 lines; memory B is held
// back by a long write latency, so no line lands until it ends.
std::vector<uint64_t> fill_tracker(Bench& bench, int port, int first_page) {
  std::vector<uint64_t> serials;
  for (int i = 0; i < kTrackerEntries; i++)
    serials.push_back(send_on(bench, port, line_on(port, uint8_t(i), page_line(first_page + i / 64, i % 64),
                                                   kMemoryTag)));
  bench.wait_until([&] { return bench.scoreboard.unlanded() >= size_t(kTrackerEntries); }, 400, "tracker full");
  return serials;
}

void slice_latency(Bench& bench, int slice, int cycles) {
  bench.slices.slice[slice].config.latency_min = cycles;
  bench.slices.slice[slice].config.latency_max = cycles;
}

const char* port_name(int port) { return port == 0 ? "port 0" : "port 1"; }

}  // namespace

// WRITES TO ONE LINE FROM BOTH PORTS
BSS_TEST(dual_same_line_same_cycle) {
  begin(bench, "dual_same_line_same_cycle", 200000);
  bench.start();
  bench.configure(steering_bank());
  const int slow = 3;
  const int fast = 9;
  slice_latency(bench, slow, 40);
  slice_latency(bench, fast, 4);
  Watch watch(bench);
  Trace trace(bench, watch);
  Expected expected(bench.image);

  // Same cycle
  // The first line of each pair goes to the slow channel, so a line that overtakes it shows.
  struct Pair {
    int tag[kPorts];
    bool same_id;
    bool nack;  // the first line's stash is NACKed and written to memory
  };
  const Pair pairs[] = {
      {{slice_tag(slow), kMemoryTag}, false, false},      {{kMemoryTag, slice_tag(fast)}, false, false},
      {{slice_tag(slow), slice_tag(fast)}, true, false},  {{slice_tag(fast), slice_tag(slow)}, false, false},
      {{slice_tag(slow), slice_tag(slow)}, false, false}, {{kMemoryTag, kMemoryTag}, true, false},
      {{slice_tag(fast), kMemoryTag}, false, false},      {{slice_tag(slow), slice_tag(fast)}, false, false},
      {{slice_tag(slow), slice_tag(fast)}, false, true},  {{slice_tag(slow), slice_tag(slow)}, true, true},
  };
  int first_port_seen[kPorts] = {0, 0};
  int round = 0;
  for (const Pair& pair : pairs) {
    round++;
    uint64_t line = page_line(2000 + round, 7);
    int winner = trace.pointer;
    uint64_t serial[kPorts];
    if (pair.nack) watch.nack_lines[slow].insert(line);
    for (int p = 0; p < kPorts; p++) {
      int tag = pair.tag[p == winner ? 0 : 1];
      serial[p] = send_on(bench, p, line_on(p, uint8_t(pair.same_id ? 0x40 : 0x40 + p), line, tag));
    }
    settle(bench);
    const LineRecord& first = history(bench, serial[winner]);
    const LineRecord& second = history(bench, serial[1 - winner]);
    check(first.accept_cycle == second.accept_cycle, "round %d: W accepted in cycles %llu and %llu, offered together",
          round, ull(history(bench, serial[0]).accept_cycle), ull(history(bench, serial[1]).accept_cycle));
    check(trace.pointer_in(first.accept_cycle) == winner, "round %d: pointer on port %d, expected port %d", round,
          trace.pointer_in(first.accept_cycle), winner);
    check_landed_after(bench, serial[winner], serial[1 - winner], "same cycle");
    expected.write(line, serial[winner]);
    expected.write(line, serial[1 - winner]);
    check(bench.image.read(line) == expected.at(line), "round %d: the image does not hold port %d's line", round,
          1 - winner);
    first_port_seen[winner]++;
    report().info("round %d: both W in cycle %llu, pointer on %s, landed on %d in %llu then on %d in %llu", round,
                  ull(first.accept_cycle), port_name(winner), first.channel, ull(first.land_cycle), second.channel,
                  ull(second.land_cycle));
  }
  check(first_port_seen[0] >= 1 && first_port_seen[1] >= 1, "the pointer named port 0 in %d and port 1 in %d pairs",
        first_port_seen[0], first_port_seen[1]);

  // Consecutive cycles
  for (int direction = 0; direction < kPorts; direction++) {
    for (int gap = 1; gap <= 2; gap++) {
      round++;
      uint64_t line = page_line(2000 + round, 9);
      int early = direction;
      uint64_t h = bench.cycle() + 4;
      uint64_t serial[kPorts] = {};
      watch.at(h, [&, early, line] {
        serial[early] = send_on(bench, early, line_on(early, 0x41, line, slice_tag(slow)));
      });
      watch.at(h + uint64_t(gap), [&, early, line] {
        serial[1 - early] = send_on(bench, 1 - early, line_on(1 - early, 0x41, line, kMemoryTag));
      });
      step_to(bench, h + uint64_t(gap) + 1);
      settle(bench);
      const LineRecord& first = history(bench, serial[early]);
      const LineRecord& second = history(bench, serial[1 - early]);
      check(second.accept_cycle == first.accept_cycle + uint64_t(gap),
            "round %d: W accepted in cycles %llu and %llu, offered %d cycles apart", round, ull(first.accept_cycle),
            ull(second.accept_cycle), gap);
      check_landed_after(bench, serial[early], serial[1 - early], "consecutive cycles");
      expected.write(line, serial[early]);
      expected.write(line, serial[1 - early]);
      check(bench.image.read(line) == expected.at(line), "round %d: the image does not hold the later line", round);
      report().info("round %d: %s W in %llu, %s W in %llu, landed in %llu and %llu", round, port_name(early),
                    ull(first.accept_cycle), port_name(1 - early), ull(second.accept_cycle), ull(first.land_cycle),
                    ull(second.land_cycle));
    }
  }

  // Two-line bursts together
  // The line that loses waits one cycle, and its port takes its next beat a cycle after that, while the
  // winner's second line waits behind it.
  for (int pass = 0; pass < 2; pass++) {
    round++;
    uint64_t line = page_line(2000 + round, 20);
    int winner = trace.pointer;
    uint64_t serial[kPorts];
    for (int p = 0; p < kPorts; p++)
      serial[p] = send_on(bench, p, line_on(p, 0x42, line, p == winner ? slice_tag(slow) : slice_tag(fast), 2));
    settle(bench);
    uint64_t start = history(bench, serial[winner]).accept_cycle;
    check(history(bench, serial[winner] + 1).accept_cycle == start + 1,
          "round %d: the winner's second beat accepted in cycle %llu, first in %llu", round,
          ull(history(bench, serial[winner] + 1).accept_cycle), ull(start));
    check(history(bench, serial[1 - winner]).accept_cycle == start &&
              history(bench, serial[1 - winner] + 1).accept_cycle == start + 2,
          "round %d: the loser's beats accepted in cycles %llu and %llu, the winner's first in %llu", round,
          ull(history(bench, serial[1 - winner]).accept_cycle),
          ull(history(bench, serial[1 - winner] + 1).accept_cycle), ull(start));
    report().info("round %d: two-line bursts, %s beats accepted in %llu and %llu, %s beats in %llu and %llu", round,
                  port_name(winner), ull(start), ull(history(bench, serial[winner] + 1).accept_cycle),
                  port_name(1 - winner), ull(history(bench, serial[1 - winner]).accept_cycle),
                  ull(history(bench, serial[1 - winner] + 1).accept_cycle));
    for (int k = 0; k < 2; k++) {
      check_landed_after(bench, serial[winner] + uint64_t(k), serial[1 - winner] + uint64_t(k), "two-line bursts");
      expected.write(line + uint64_t(k), serial[winner] + uint64_t(k));
      expected.write(line + uint64_t(k), serial[1 - winner] + uint64_t(k));
      check(bench.image.read(line + uint64_t(k)) == expected.at(line + uint64_t(k)),
            "round %d: the image does not hold the later write of line %d", round, k);
    }
  }

  // Read every line back through both ports
  std::vector<IssuedRead> reads[kPorts];
  for (int r = 1; r <= round; r++) {
    for (int p = 0; p < kPorts; p++) {
      int pairs_end = int(sizeof(pairs) / sizeof(pairs[0]));
      uint64_t line = page_line(2000 + r, r <= pairs_end ? 7 : r <= pairs_end + 4 ? 9 : 20);
      ReadRequest read = read_of(line, r > pairs_end + 4 ? 1 : 0, uint8_t(r));
      bench.axi[p].read(read);
      reads[p].push_back(IssuedRead{read});
    }
  }
  settle(bench);
  for (int p = 0; p < kPorts; p++) check_reads(trace.port[p], p, reads[p], expected, "read back");
  verdict("dual_same_line_same_cycle");
}

// THE SAME AWID ON BOTH PORTS
BSS_TEST(dual_same_awid) {
  begin(bench, "dual_same_awid", 200000);
  bench.start();
  bench.configure(steering_bank());
  const int slow = 5;
  const int fast = 12;
  const int slow_cycles = 400;
  slice_latency(bench, slow, slow_cycles);
  slice_latency(bench, fast, 4);
  Watch watch(bench);
  Trace trace(bench, watch);
  const uint8_t awid = 0x2C;

  for (int round = 0; round < 4; round++) {
    int slow_port = round % 2;
    int fast_port = 1 - slow_port;
    bool together = round >= 2;
    size_t b_before[kPorts] = {trace.port[0].b.size(), trace.port[1].b.size()};

    // A slow burst, then the same AWID on the other port, then a fast burst behind the slow one
    uint64_t slow_serial = send_on(bench, slow_port, line_on(slow_port, awid, page_line(2100 + round, 0),
                                                             slice_tag(slow), 2));
    if (!together) bench.step(3);
    uint64_t other_serial =
        send_on(bench, fast_port, line_on(fast_port, awid, page_line(2200 + round, 0), slice_tag(fast)));
    uint64_t other_memory =
        send_on(bench, fast_port, line_on(fast_port, awid, page_line(2200 + round, 1), kMemoryTag));
    bench.step(2);
    uint64_t behind_serial =
        send_on(bench, slow_port, line_on(slow_port, awid, page_line(2100 + round, 8), slice_tag(fast)));
    settle(bench, 60000);

    // B order per port, and none across the ports
    const PortLog& slow_log = trace.port[slow_port];
    const PortLog& fast_log = trace.port[fast_port];
    check(slow_log.b.size() == b_before[slow_port] + 2 && fast_log.b.size() == b_before[fast_port] + 2,
          "round %d: %zu B on %s and %zu on %s, expected 2 each", round, slow_log.b.size() - b_before[slow_port],
          port_name(slow_port), fast_log.b.size() - b_before[fast_port], port_name(fast_port));
    if (slow_log.b.size() < b_before[slow_port] + 2 || fast_log.b.size() < b_before[fast_port] + 2) continue;
    const Response& slow_b = slow_log.b[b_before[slow_port]];
    const Response& behind_b = slow_log.b[b_before[slow_port] + 1];
    const Response& other_b = fast_log.b[b_before[fast_port]];
    const Response& other_memory_b = fast_log.b[b_before[fast_port] + 1];
    const LineRecord& slow_line = history(bench, slow_serial + 1);
    const LineRecord& behind_line = history(bench, behind_serial);
    const LineRecord& other_line = history(bench, other_serial);
    check(slow_b.id == awid && behind_b.id == awid && other_b.id == awid && other_memory_b.id == awid,
          "round %d: B IDs 0x%02x 0x%02x 0x%02x 0x%02x", round, slow_b.id, behind_b.id, other_b.id,
          other_memory_b.id);
    check(behind_b.cycle > slow_b.cycle, "round %d: %s B of the later burst in %llu, the earlier in %llu", round,
          port_name(slow_port), ull(behind_b.cycle), ull(slow_b.cycle));
    check(behind_line.land_cycle > slow_line.land_cycle, "round %d: %s later line landed in %llu before %llu", round,
          port_name(slow_port), ull(behind_line.land_cycle), ull(slow_line.land_cycle));

    // The other port's lines are not ordered behind the slow burst, so they must not wait for its slice
    const LineRecord& other_memory_line = history(bench, other_memory);
    check(other_line.land_cycle < slow_line.land_cycle && other_memory_line.land_cycle < slow_line.land_cycle,
          "round %d: %s lines landed in %llu and %llu, after %s slow line (%llu)", round, port_name(fast_port),
          ull(other_line.land_cycle), ull(other_memory_line.land_cycle), port_name(slow_port),
          ull(slow_line.land_cycle));
    check(other_b.cycle < slow_b.cycle && other_memory_b.cycle < slow_b.cycle,
          "round %d: %s B in %llu and %llu, not before %s B of the earlier burst in %llu", round,
          port_name(fast_port), ull(other_b.cycle), ull(other_memory_b.cycle), port_name(slow_port),
          ull(slow_b.cycle));
    check(!together || history(bench, slow_serial).accept_cycle == other_line.accept_cycle,
          "round %d: the two first beats were offered together and accepted in %llu and %llu", round,
          ull(history(bench, slow_serial).accept_cycle), ull(other_line.accept_cycle));
    report().info("round %d: %s slow burst accepted %llu, B %llu; %s bursts accepted %llu, B %llu and %llu; %s "
                  "later burst B %llu",
                  round, port_name(slow_port), ull(history(bench, slow_serial).accept_cycle), ull(slow_b.cycle),
                  port_name(fast_port), ull(other_line.accept_cycle), ull(other_b.cycle), ull(other_memory_b.cycle),
                  port_name(slow_port), ull(behind_b.cycle));
  }
  verdict("dual_same_awid");
}

// R30: AN AR TO A LINE HELD IN THE OTHER PORT'S HOLDING REGISTER
BSS_TEST(dual_read_held) {
  begin(bench, "dual_read_held", 300000);
  bench.start();
  bench.configure(steering_bank());
  bench.watchdog_cycles = 4000;
  Watch watch(bench);
  Trace trace(bench, watch);
  Expected expected(bench.image);
  const int held_cycles = 600;

  int round = 0;
  for (int filler = 0; filler < kPorts; filler++) {
    for (int target : {kMemoryTag, slice_tag(6)}) {
      round++;
      int other = 1 - filler;
      uint64_t line = page_line(2300 + round, 33);

      // Tracker full of memory writes whose B is held back
      bench.memory.config.write_latency = held_cycles;
      std::vector<uint64_t> fill = fill_tracker(bench, filler, 2400 + 4 * round);
      bench.memory.config.write_latency = 96;
      check(bench.scoreboard.unlanded() == size_t(kTrackerEntries), "round %d: %zu lines in flight after the fill",
            round, bench.scoreboard.unlanded());

      // A W on the other port is held, and the same port's next W waits behind it. The AR on the filling
      // port follows one or three cycles after the W, while nothing has landed.
      uint64_t landed_before = bench.scoreboard.landed_lines();
      uint64_t h = bench.cycle() + 2;
      uint64_t delay = round % 2 ? 1 : 3;
      uint64_t held = 0;
      uint64_t after = 0;
      ReadRequest read = read_of(line - 1, 2, 0x33);
      std::vector<IssuedRead> reads{IssuedRead{read}};
      size_t ar_before = trace.port[filler].ar_cycles.size();
      size_t beats_before = trace.port[filler].r.size();
      watch.at(h, [&, other, line, target, round] {
        held = send_on(bench, other, line_on(other, 0x51, line, target));
        after = send_on(bench, other, line_on(other, 0x52, page_line(2300 + round, 40), kMemoryTag));
      });
      watch.at(h + delay, [&, filler] { bench.axi[filler].read(read); });
      step_to(bench, h + delay + 1);
      bench.wait_until([&] { return trace.port[filler].ar_cycles.size() > ar_before; }, 50, "AR accepted");
      Acceptance held_acceptance = trace.accepted(other, h);
      check(held_acceptance.held && held_acceptance.cycle == h,
            "round %d: the W to the line offered in %llu was not held in that cycle (%s)", round, ull(h),
            held_acceptance.reason);
      check(trace.port[filler].ar_cycles.size() > ar_before && trace.port[filler].ar_cycles[ar_before] == h + delay,
            "round %d: AR offered in %llu not taken in that cycle", round, ull(h + delay));
      check(bench.scoreboard.landed_lines() == landed_before, "round %d: a line landed before the AR was taken",
            round);
      expected.write(line, held);

      // Memory goes on at the end of the held latency
      settle(bench, 20000);
      const LineRecord& held_line = history(bench, held);
      const LineRecord& after_line = history(bench, after);
      check(after_line.accept_cycle > history(bench, fill.front()).land_cycle,
            "round %d: %s took its next W in cycle %llu, before any line landed (%llu)", round, port_name(other),
            ull(after_line.accept_cycle), ull(history(bench, fill.front()).land_cycle));
      if (trace.port[filler].ar_cycles.size() > ar_before) {
        uint64_t ar_cycle = trace.port[filler].ar_cycles[ar_before];
        uint64_t forwarded = kNever;
        for (const Forwarded& forward : trace.memory_reads)
          if (forward.cycle >= ar_cycle && forward.addr == (read.addr & kAddrMask) &&
              (forward.id & 0xFF) == read.arid) {
            forwarded = forward.cycle;
            break;
          }
        check(forwarded != kNever && forwarded > held_line.land_cycle,
              "round %d: AR taken in %llu went to memory in %llu, the held line landed in %llu", round,
              ull(ar_cycle), ull(forwarded), ull(held_line.land_cycle));
        int bad = check_reads(beats_since(trace.port[filler], beats_before), filler, reads, expected,
                              "read of the held line");
        report().info("round %d: %s W held from %llu (%s), %s AR taken %llu, line landed on %d in %llu, AR "
                      "forwarded %llu, read %s",
                      round, port_name(other), ull(held_line.accept_cycle), held_acceptance.reason, port_name(filler),
                      ull(ar_cycle), held_line.channel, ull(held_line.land_cycle), ull(forwarded),
                      bad ? "returned old data" : "returned the new data");
      }
    }
  }

  // Held for a cycle by the pointer
  // Both ports write in one cycle, and the port that wins reads the losing line zero to three cycles later.
  // The losing line goes to a slow slice, so a read that does not wait finds the old data.
  slice_latency(bench, 6, 60);
  for (int delay = 0; delay <= 3; delay++) {
    for (int pass = 0; pass < kPorts; pass++) {
      round++;
      int winner = trace.pointer;
      int loser = 1 - winner;
      uint64_t line = page_line(2300 + round, 33);
      uint64_t h = bench.cycle() + 2;
      uint64_t serial[kPorts] = {};
      ReadRequest read = read_of(line, 0, 0x34);
      std::vector<IssuedRead> reads{IssuedRead{read}};
      size_t ar_before = trace.port[winner].ar_cycles.size();
      size_t beats_before = trace.port[winner].r.size();
      watch.at(h, [&, winner, loser, line, round] {
        serial[winner] = send_on(bench, winner, line_on(winner, 0x53, page_line(2300 + round, 50), kMemoryTag));
        serial[loser] = send_on(bench, loser, line_on(loser, 0x53, line, slice_tag(6)));
      });
      watch.at(h + uint64_t(delay), [&, winner] { bench.axi[winner].read(read); });
      step_to(bench, h + uint64_t(delay) + 1);
      settle(bench);

      Acceptance held_acceptance = trace.accepted(loser, h);
      const LineRecord& held_line = history(bench, serial[loser]);
      uint64_t ar_cycle = trace.port[winner].ar_cycles.size() > ar_before ? trace.port[winner].ar_cycles[ar_before]
                                                                         : kNever;
      check(held_acceptance.held && held_acceptance.cycle == h && ar_cycle == h + uint64_t(delay),
            "round %d: W offered in %llu taken in %llu (%s), AR offered %d cycles later taken in %llu", round, ull(h),
            ull(held_acceptance.cycle), held_acceptance.reason, delay, ull(ar_cycle));
      uint64_t forwarded = kNever;
      for (const Forwarded& forward : trace.memory_reads)
        if (forward.cycle >= ar_cycle && forward.addr == (read.addr & kAddrMask) && (forward.id & 0xFF) == read.arid) {
          forwarded = forward.cycle;
          break;
        }

      // In the W cycle the AR may or may not wait, so there the data follows the cycle it reached memory
      bool waited = forwarded != kNever && forwarded > held_line.land_cycle;
      bool new_data = forwarded != kNever && forwarded >= held_line.land_cycle;
      check(delay == 0 || waited, "round %d: AR taken %d cycles after the W went to memory in %llu, the held line "
            "landed in %llu", round, delay, ull(forwarded), ull(held_line.land_cycle));
      if (new_data) expected.write(line, serial[loser]);
      int bad = check_reads(beats_since(trace.port[winner], beats_before), winner, reads, expected,
                            "read of a line that lost the pointer");
      if (!new_data) expected.write(line, serial[loser]);
      report().info("round %d: %s W taken %llu (%s), %s AR taken %llu, line landed in %llu, AR forwarded %llu, "
                    "read %s",
                    round, port_name(loser), ull(held_acceptance.cycle), held_acceptance.reason, port_name(winner),
                    ull(ar_cycle), ull(held_line.land_cycle), ull(forwarded),
                    bad ? "wrong" : new_data ? "the new data" : "the old data");
    }
  }
  verdict("dual_read_held");
}

// A HELD LINE AS THE LAST OLD-EPOCH ACCEPTANCE
BSS_TEST(dual_release_held) {
  begin(bench, "dual_release_held", 400000);
  bench.start();
  Bank bank = steering_bank();
  bench.configure(bank);
  Watch watch(bench);
  Trace trace(bench, watch);

  // Both ports saturated, with four-line bursts so that a blocked beat shows a held line
  bool feeding = false;
  bool memory_only = false;
  uint64_t next_page = 0x30000;
  trace.extra = [&](uint64_t) {
    if (!feeding) return;
    for (int p = 0; p < kPorts; p++) {
      while (bench.axi[p].queued_bursts() < 4) {
        int tag = memory_only || bench.rng.chance(0.3) ? kMemoryTag : slice_tag(int(bench.rng.range(0, 15)));
        uint64_t line = (next_page++ << 6) | uint64_t(bench.rng.range(0, 60));
        bench.axi[p].write(line_on(p, uint8_t(bench.rng.range(0, 255)), line, tag, 4));
      }
    }
  };

  uint64_t worst = 0;
  int shown[2] = {0, 0};
  for (int round = 0; round < 8; round++) {
    memory_only = round >= 4;
    feeding = true;
    bench.step(memory_only ? 400 : 200);

    // Commit, then find the last old-epoch acceptance and whether the ports show it held
    uint64_t commit = bench.commit();
    int old_bank = bench.model.old_bank();
    uint64_t last_old = bench.scoreboard.last_accept_cycle(old_bank);
    uint64_t unlocked = bench.wait_unlocked(2000);
    feeding = false;
    uint64_t release = unlocked - last_old;
    worst = std::max(worst, release);
    const Acceptance* last = nullptr;
    for (const Acceptance& acceptance : trace.acceptances)
      if (acceptance.cycle == last_old) last = &acceptance;
    bool held = last && last->held;
    if (held) shown[memory_only ? 1 : 0]++;
    report().info("round %d (%s): commit in %llu, last old-epoch acceptance %llu on %s%s%s, lock clear by %llu, "
                  "%llu cycles",
                  round, memory_only ? "memory lines, tracker full" : "mixed lines", ull(commit), ull(last_old),
                  last ? port_name(last->port) : "no port", held ? ", held: " : ", not shown held",
                  held ? last->reason : "", ull(unlocked), ull(release));
    check(release <= uint64_t(kReleaseLimit), "round %d: old bank released %llu cycles after the last old-epoch "
          "acceptance", round, ull(release));
    settle(bench);
    bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
    bench.load_shadow(bank);
  }
  check(shown[0] >= 1 && shown[1] >= 1,
        "a held line was the last old-epoch acceptance in %d mixed and %d memory rounds, at least one of each wanted",
        shown[0], shown[1]);
  report().info("measured old bank release after a held line: %llu cycles (target at most %d)", ull(worst),
                kReleaseLimit);
  verdict("dual_release_held");
}

// R32: EQUAL ARIDS ON BOTH PORTS
BSS_TEST(dual_equal_arid) {
  begin(bench, "dual_equal_arid", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  Trace trace(bench, watch);
  Expected expected(bench.image);
  const int lines_per_page = 16;
  std::map<uint64_t, int> page_port;

  // Each port writes a page of its own
  for (int p = 0; p < kPorts; p++) {
    page_port[page_line(2500 + p, 0) >> 6] = p;
    for (int i = 0; i < lines_per_page; i++) {
      uint64_t line = page_line(2500 + p, i);
      int tag = i % 3 == 0 ? kMemoryTag : slice_tag(i % kSlices);
      expected.write(line, send_on(bench, p, line_on(p, uint8_t(i), line, tag)));
    }
  }
  settle(bench);

  // Reads with the same ARIDs on both ports, in the same cycle and a cycle apart, with R backpressure
  bench.memory.config.r_gap = 0.3;
  bench.memory.config.read_latency_min = 5;
  bench.memory.config.read_latency_max = 60;
  for (int p = 0; p < kPorts; p++) bench.axi[p].config.rready = 0.7;
  std::vector<IssuedRead> reads[kPorts];
  for (int i = 0; i < 40; i++) {
    uint8_t arid = uint8_t(i % 3);
    for (int p = 0; p < kPorts; p++) {
      int start = int(bench.rng.range(0, lines_per_page - 4));
      ReadRequest read = read_of(page_line(2500 + p, start), int(bench.rng.range(0, 3)), arid);
      bench.axi[p].read(read);
      reads[p].push_back(IssuedRead{read});
    }
    bench.step(uint64_t(bench.rng.range(0, 3)));
  }
  settle(bench, 40000);
  for (int p = 0; p < kPorts; p++) bench.axi[p].config.rready = 1.0;

  int bad = 0;
  for (int p = 0; p < kPorts; p++) bad += check_reads(trace.port[p], p, reads[p], expected, "equal ARIDs");
  check_forwarded(trace, page_port, "equal ARIDs");
  report().info("%zu reads on port 0 and %zu on port 1 with ARIDs 0 to 2, %zu and %zu R beats, %d wrong",
                reads[0].size(), reads[1].size(), trace.port[0].r.size(), trace.port[1].r.size(), bad);
  verdict("dual_equal_arid");
}

// R33: ERROR LOG ENTRIES OF BOTH PORTS
BSS_TEST(dual_errlog_ports) {
  begin(bench, "dual_errlog_ports", 200000);
  bench.start();
  Bank bank = steering_bank();
  bench.configure(bank);
  Watch watch(bench);
  Trace trace(bench, watch);

  // Expected port of each logged line, by line address
  std::map<uint64_t, int> line_port;
  auto sideband = [&](int port, uint64_t line, bool no_tph) {
    BurstRequest burst = line_on(port, 0x60, line, slice_tag(2));
    if (no_tph) {
      burst.user.tph = false;
      burst.user.ph = 1;
    } else {
      burst.user.st = uint16_t(1024 + port * 300);
    }
    line_port[line] = port;
    return burst;
  };

  // Sideband errors, one port at a time and both in one cycle
  for (int p = 0; p < kPorts; p++) {
    send_on(bench, p, sideband(p, page_line(2600 + p, 1), true));
    bench.step(20);
    send_on(bench, p, sideband(p, page_line(2600 + p, 2), false));
    bench.step(20);
  }
  uint64_t pair[kPorts];
  for (int p = 0; p < kPorts; p++) pair[p] = send_on(bench, p, sideband(p, page_line(2600 + p, 3), p == 0));
  settle(bench);
  check(history(bench, pair[0]).accept_cycle == history(bench, pair[1]).accept_cycle,
        "malformed lines offered together accepted in cycles %llu and %llu", ull(history(bench, pair[0]).accept_cycle),
        ull(history(bench, pair[1]).accept_cycle));

  // Memory write errors, with a clean burst of the same AWID on the other port
  size_t b_before[kPorts] = {trace.port[0].b.size(), trace.port[1].b.size()};
  const int error_resp[kPorts] = {kRespDecerr, kRespSlverr};
  for (int p = 0; p < kPorts; p++) {
    uint64_t line = page_line(2610 + p, 4);
    line_port[line] = p;
    bench.memory.inject_error(line, error_resp[p]);
    send_on(bench, p, line_on(p, 0x61, line, kMemoryTag, 2));
    send_on(bench, 1 - p, line_on(1 - p, 0x61, page_line(2620 + p, 4), kMemoryTag));
    settle(bench);
  }
  for (int p = 0; p < kPorts; p++) {
    const PortLog& log = trace.port[p];
    check(log.b.size() == b_before[p] + 2, "%s: %zu B for two bursts", port_name(p), log.b.size() - b_before[p]);
    if (log.b.size() < b_before[p] + 2) continue;
    // Port 0's error burst is sent before its clean one, port 1's after it
    const Response& error_b = log.b[b_before[p] + (p == 0 ? 0 : 1)];
    const Response& clean_b = log.b[b_before[p] + (p == 0 ? 1 : 0)];
    check(error_b.resp == error_resp[p] && clean_b.resp == kRespOkay,
          "%s: BRESP %d for the burst with the memory error (expected %d), %d for the clean one", port_name(p),
          error_b.resp, error_resp[p], clean_b.resp);
  }

  // A slice error has no port
  bench.slices.slice[2].inject(SliceFault::kRspIdle);
  bench.step(40);
  settle(bench);

  // Pop the log
  int level = int(bench.read(reg::kErrlogStatus) & 0x1F);
  check(level == 9, "ERRLOG_STATUS.LEVEL %d, expected 9 entries", level);
  check((bench.read(reg::kErrlogStatus) >> 16) == 0, "errors lost with one error per cycle at most");
  int per_port[kPorts] = {0, 0};
  int pair_seen = 0;
  for (int i = 0; i < level; i++) {
    ErrlogEntry entry = bench.pop_errlog();
    if (!entry.valid) break;
    int port_field = entry.port;
    bool rid_source = entry.cause == kCauseStRange || entry.cause == kCauseNoTph || entry.cause == kCauseMemWrite;
    if (!rid_source) {
      check(port_field == 0, "entry %d, cause %d: PORT %d, expected 0", i, entry.cause, port_field);
      continue;
    }
    auto found = line_port.find(entry.line_addr);
    check(found != line_port.end(), "entry %d: line 0x%llx is none of the test's", i, ull(entry.line_addr));
    if (found == line_port.end()) continue;
    check(port_field == found->second && entry.source == kPortRid[found->second],
          "entry %d, cause %d, line 0x%llx: PORT %d and SOURCE 0x%04x, expected %d and 0x%04x", i, entry.cause,
          ull(entry.line_addr), port_field, entry.source, found->second, kPortRid[found->second]);
    per_port[port_field]++;

    // The pair lands in the log in acceptance order
    if ((entry.line_addr & 63) == 3) {
      int expected_port = trace.pointer_in(history(bench, pair[0]).accept_cycle);
      if (pair_seen == 1) expected_port = 1 - expected_port;
      check(port_field == expected_port, "same-cycle pair: entry from port %d logged %s", port_field,
            pair_seen == 0 ? "first" : "second");
      pair_seen++;
    }
  }
  check(per_port[0] == 4 && per_port[1] == 4, "entries with a requester ID: %d of port 0, %d of port 1", per_port[0],
        per_port[1]);
  report().info("%d log entries, %d with PORT 0 and %d with PORT 1 from lines, the same-cycle pair in %s order", level,
                per_port[0], per_port[1], pair_seen == 2 ? "acceptance" : "no");

  // A rule on AWID alone matches both ports
  Bank rules = bank;
  rules.mode = kSteerRule;
  LineKey value;
  value.awid = 0x2;
  LineKey mask;
  mask.awid = 0xFF;
  set_rule(rules, 0, value, mask, slice_tag(7));
  bench.configure(rules);
  uint64_t hit[kPorts], miss[kPorts];
  for (int p = 0; p < kPorts; p++) {
    hit[p] = send_on(bench, p, line_on(p, 0x2, page_line(2630 + p, 5), kMemoryTag));
    miss[p] = send_on(bench, p, line_on(p, 0x3, page_line(2630 + p, 6), slice_tag(7)));
  }
  settle(bench);
  report().info("rule on AWID 2: lines landed on channels %d and %d, AWID 3 lines on %d and %d",
                history(bench, hit[0]).channel, history(bench, hit[1]).channel, history(bench, miss[0]).channel,
                history(bench, miss[1]).channel);
  for (int p = 0; p < kPorts; p++) {
    check(history(bench, hit[p]).channel == 7, "%s AWID 2 line landed on channel %d, the rule stashes on 7",
          port_name(p), history(bench, hit[p]).channel);
    check(history(bench, miss[p]).channel == kMemoryChannel, "%s AWID 3 line landed on channel %d, expected memory",
          port_name(p), history(bench, miss[p]).channel);
  }
  verdict("dual_errlog_ports");
}

// R31: ONE PORT HOLDS RREADY LOW
BSS_TEST(dual_rready_stall) {
  begin(bench, "dual_rready_stall", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  Trace trace(bench, watch);
  Expected expected(bench.image);
  const uint64_t stall_cycles = 200;
  const uint64_t after_limit = 400;
  std::map<uint64_t, int> page_port;

  for (int p = 0; p < kPorts; p++) {
    page_port[page_line(2700 + p, 0) >> 6] = p;
    for (int i = 0; i < 32; i++) {
      uint64_t line = page_line(2700 + p, i);
      expected.write(line, send_on(bench, p, line_on(p, uint8_t(i), line, i % 2 ? kMemoryTag : slice_tag(i % 16))));
    }
  }
  settle(bench);

  for (int stalled = 0; stalled < kPorts; stalled++) {
    int other = 1 - stalled;
    std::vector<IssuedRead> reads[kPorts];
    size_t r_before[kPorts] = {trace.port[0].r.size(), trace.port[1].r.size()};
    uint64_t ar_stall_before = trace.port[other].ar_stall_cycles;
    uint64_t r_stall_before = trace.port[stalled].r_stall_cycles;

    // Baseline: the other port alone
    UpstreamStats stats_before = bench.stats(other);
    uint64_t baseline_start = bench.cycle();
    for (int i = 0; i < 4; i++) {
      ReadRequest read = read_of(page_line(2700 + other, 4 * i), 1, uint8_t(0x10 + i));
      bench.axi[other].read(read);
      reads[other].push_back(IssuedRead{read});
    }
    settle(bench);
    uint64_t baseline = bench.cycle() - baseline_start;

    // Reads pending on the stalled port, then the other port's reads behind them
    bench.axi[stalled].config.rready = 0;
    for (int i = 0; i < 4; i++) {
      ReadRequest read = read_of(page_line(2700 + stalled, 8 * i), 3, uint8_t(0x20 + i));
      bench.axi[stalled].read(read);
      reads[stalled].push_back(IssuedRead{read});
    }
    bench.wait_until([&] { return bench.pins(stalled).rvalid != 0; }, 200, "read data pending");
    uint64_t stall_start = bench.cycle();
    for (int i = 0; i < 12; i++) {
      ReadRequest read = read_of(page_line(2700 + other, 2 * i), 1, uint8_t(0x30 + i % 4));
      bench.axi[other].read(read);
      reads[other].push_back(IssuedRead{read});
    }
    step_to(bench, stall_start + stall_cycles);
    bench.axi[stalled].config.rready = 1.0;
    uint64_t stall_end = bench.cycle();
    settle(bench);

    // Nothing lost or misrouted, and the other port's reads done soon after the stall
    PortLog logs[kPorts] = {beats_since(trace.port[0], r_before[0]), beats_since(trace.port[1], r_before[1])};
    int bad = 0;
    for (int p = 0; p < kPorts; p++) bad += check_reads(logs[p], p, reads[p], expected, "RREADY stall");
    uint64_t last_done = 0;
    int done_in_stall = 0;
    for (size_t i = 4; i < reads[other].size(); i++) {
      const IssuedRead& read = reads[other][i];
      if (read.last_beat == kNever) continue;
      last_done = std::max(last_done, read.last_beat);
      done_in_stall += read.last_beat < stall_end;
    }
    uint64_t first_after = kNever;
    for (const ReadBeat& beat : logs[other].r)
      if (beat.cycle > stall_start) first_after = std::min(first_after, beat.cycle);
    check(last_done != 0 && last_done <= stall_end + after_limit,
          "%s reads done by cycle %llu, the stall ended in %llu", port_name(other), ull(last_done), ull(stall_end));
    UpstreamStats window = bench.stats(other) - stats_before;
    report().info("measured read stall of %s while %s holds RREADY low for %llu cycles (%llu cycles with RVALID "
                  "high and RREADY low): first R beat %llu cycles after the stall began, %llu cycles with a beat waiting behind the "
                  "stalled port, reads done %llu cycles after it ended (%d of 12 during it), ARREADY low for %llu "
                  "cycles with ARVALID high; %llu cycles for four reads alone, %d wrong beats",
                  port_name(other), port_name(stalled), ull(stall_cycles),
                  ull(trace.port[stalled].r_stall_cycles - r_stall_before),
                  first_after == kNever ? 0 : ull(first_after - stall_start), ull(window.r_blocked_cycles),
                  last_done >= stall_end ? ull(last_done - stall_end) : 0ull, done_in_stall,
                  ull(trace.port[other].ar_stall_cycles - ar_stall_before), ull(baseline), bad);
  }
  check_forwarded(trace, page_port, "RREADY stall");
  verdict("dual_rready_stall");
}

// RESET IN MID-TRAFFIC ON BOTH PORTS
BSS_TEST(dual_reset_mid_traffic) {
  begin(bench, "dual_reset_mid_traffic", 400000);
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 4, 16);
  BankOptions options;
  options.steer = kSteerTph;
  Watch watch(bench);
  Trace trace(bench, watch);
  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = 16;
  profile.read_chance = 0.15;
  bool feeding = false;
  trace.extra = [&](uint64_t) {
    if (!feeding) return;
    for (int p = 0; p < kPorts; p++) {
      if (bench.axi[p].queued_bursts() >= 4) continue;
      BurstRequest burst = make_burst(profile, bench.rng);
      burst.user.rid = kPortRid[p];
      bench.axi[p].write(burst);
      if (bench.rng.chance(profile.read_chance)) bench.axi[p].read(make_read(profile, bench.rng));
    }
  };

  for (int round = 0; round < 3; round++) {
    SliceConfig slices;
    slices.nack = 0.05;
    slices.latency_min = 10;
    slices.latency_max = 40;
    bench.slices.configure(slices);
    for (int s = 0; s < kSlices; s++) watch.nack_base[s] = slices.nack;
    bench.configure(random_bank(bench.rng, options, pool));
    feeding = true;
    bench.step(uint64_t(bench.rng.range(300, 900)));

    // Reset with both ports busy
    size_t in_flight = bench.scoreboard.unlanded();
    check(in_flight > 0, "round %d: no line in flight at the reset", round);
    int pointer_at_reset = trace.pointer;
    feeding = false;
    bench.assert_reset();
    watch.clear();
    for (auto& lines : watch.nack_lines) lines.clear();
    bench.step(uint64_t(3 + round));
    bench.release_reset();
    uint64_t release = bench.release_cycle();
    size_t b_before[kPorts] = {trace.port[0].b.size(), trace.port[1].b.size()};
    size_t w_before[kPorts] = {trace.port[0].w_cycles.size(), trace.port[1].w_cycles.size()};
    size_t ar_before[kPorts] = {trace.port[0].ar_cycles.size(), trace.port[1].ar_cycles.size()};
    size_t r_before[kPorts] = {trace.port[0].r.size(), trace.port[1].r.size()};

    // AW, W and AR on each port from the release on, the writes to one line
    uint64_t line = page_line(2800 + round, 3);
    uint64_t serial[kPorts];
    std::vector<IssuedRead> reads[kPorts];
    Expected expected(bench.image);
    for (int p = 0; p < kPorts; p++) {
      serial[p] = send_on(bench, p, line_on(p, uint8_t(p), line, p == 0 ? slice_tag(4) : kMemoryTag));
      ReadRequest read = read_of(page_line(2810 + round, 8 * p), 0, 0x11);
      bench.axi[p].read(read);
      reads[p].push_back(IssuedRead{read});
    }

    // STATUS polled until INIT_DONE reads 1
    uint64_t last_zero = 0;
    uint64_t first_one = 0;
    while (!first_one && bench.cycle() <= release + 2 * kInitDoneLimit) {
      ApbResult status = bench.access(false, reg::kStatus, 0);
      if (status.data & reg::kStatusInitDone)
        first_one = status.cycle;
      else
        last_zero = status.cycle;
    }
    check(first_one && first_one <= release + kInitDoneLimit, "round %d: INIT_DONE first read 1 in %llu, released "
          "in %llu", round, ull(first_one), ull(release));
    bench.step(4);
    uint64_t w_cycle[kPorts] = {kNever, kNever};
    uint64_t ar_cycle[kPorts] = {kNever, kNever};
    for (int p = 0; p < kPorts; p++) {
      if (trace.port[p].w_cycles.size() > w_before[p]) w_cycle[p] = trace.port[p].w_cycles[w_before[p]];
      if (trace.port[p].ar_cycles.size() > ar_before[p]) ar_cycle[p] = trace.port[p].ar_cycles[ar_before[p]];
      check(w_cycle[p] != kNever && w_cycle[p] > last_zero && w_cycle[p] <= first_one,
            "round %d: %s W taken in %llu, INIT_DONE read 0 in %llu and 1 in %llu", round, port_name(p),
            ull(w_cycle[p]), ull(last_zero), ull(first_one));
      check(ar_cycle[p] != kNever && ar_cycle[p] > last_zero && ar_cycle[p] <= first_one,
            "round %d: %s AR taken in %llu, INIT_DONE read 0 in %llu and 1 in %llu", round, port_name(p),
            ull(ar_cycle[p]), ull(last_zero), ull(first_one));
    }
    check(w_cycle[0] == w_cycle[1] && ar_cycle[0] == ar_cycle[1],
          "round %d: W taken in %llu and %llu, AR in %llu and %llu, both offered since the release", round,
          ull(w_cycle[0]), ull(w_cycle[1]), ull(ar_cycle[0]), ull(ar_cycle[1]));
    settle(bench);

    // Port 0 first after reset, so port 1's write is the one left in the line
    check_landed_after(bench, serial[0], serial[1], "first writes after reset");
    expected.write(line, serial[0]);
    expected.write(line, serial[1]);
    check(bench.image.read(line) == expected.at(line), "round %d: the image does not hold port 1's write", round);
    for (int p = 0; p < kPorts; p++) {
      check_reads(beats_since(trace.port[p], r_before[p]), p, reads[p], expected, "read after reset");
      check(trace.port[p].b.size() == b_before[p] + 1, "round %d: %s gave %zu B after the reset for one burst", round,
            port_name(p), trace.port[p].b.size() - b_before[p]);
    }
    report().info("round %d: reset with %zu lines in flight, pointer on %s, released %llu, INIT_DONE read 0 in %llu "
                  "and 1 in %llu, W taken %llu and %llu, AR %llu and %llu",
                  round, in_flight, port_name(pointer_at_reset), ull(release), ull(last_zero), ull(first_one),
                  ull(w_cycle[0]), ull(w_cycle[1]), ull(ar_cycle[0]), ull(ar_cycle[1]));
  }
  verdict("dual_reset_mid_traffic");
}

// ACCESSES IN THE FIRST CYCLE OUT OF RESET
BSS_TEST(dual_first_access) {
  begin(bench, "dual_first_access", 200000);
  bench.start();
  Watch watch(bench);
  Trace trace(bench, watch);

  // Port 0 alone, port 1 alone, then both, with the pointer left on port 1 before the last reset
  const int users[3] = {1, 2, 3};
  for (int round = 0; round < 3; round++) {
    bench.configure(steering_bank());
    slice_latency(bench, 4, 30);
    if (round == 2) {
      for (int k = 0; k < 3 && trace.pointer == 0; k++) {
        uint64_t line = page_line(2900, k);
        for (int p = 0; p < kPorts; p++) send_on(bench, p, line_on(p, 0x70, line, kMemoryTag));
        settle(bench);
      }
      check(trace.pointer == 1, "the pointer was not moved to port 1 before the reset");
    }
    bench.assert_reset();
    watch.clear();
    bench.step(4);
    bench.release_reset();
    uint64_t release = bench.release_cycle();
    uint64_t first = bench.out_of_reset_cycle();
    size_t w_before[kPorts] = {trace.port[0].w_cycles.size(), trace.port[1].w_cycles.size()};
    size_t ar_before[kPorts] = {trace.port[0].ar_cycles.size(), trace.port[1].ar_cycles.size()};
    size_t r_before[kPorts] = {trace.port[0].r.size(), trace.port[1].r.size()};

    // Offered from the first cycle out of reset, with a STATUS read set up in it
    uint64_t line = page_line(2910 + round, 2);
    uint64_t serial[kPorts] = {kNever, kNever};
    std::vector<IssuedRead> reads[kPorts];
    Expected expected(bench.image);
    watch.at(first, [&] {
      for (int p = 0; p < kPorts; p++) {
        if (!((users[round] >> p) & 1)) continue;
        serial[p] = send_on(bench, p, line_on(p, uint8_t(p), line, p == 0 ? slice_tag(4) : kMemoryTag));
        ReadRequest read = read_of(page_line(2920 + round, 8 * p), 0, 0x12);
        bench.axi[p].read(read);
        reads[p].push_back(IssuedRead{read});
      }
    });
    step_to(bench, first - 1);
    uint64_t last_zero = 0;
    uint64_t first_one = 0;
    while (!first_one && bench.cycle() <= release + 2 * kInitDoneLimit) {
      ApbResult status = bench.access(false, reg::kStatus, 0);
      if (status.data & reg::kStatusInitDone)
        first_one = status.cycle;
      else
        last_zero = status.cycle;
    }
    bench.step(4);
    uint64_t w_cycle[kPorts] = {kNever, kNever};
    for (int p = 0; p < kPorts; p++) {
      if (!((users[round] >> p) & 1)) {
        check(trace.port[p].w_cycles.size() == w_before[p], "round %d: idle %s took a W", round, port_name(p));
        continue;
      }
      if (trace.port[p].w_cycles.size() > w_before[p]) w_cycle[p] = trace.port[p].w_cycles[w_before[p]];
      uint64_t ar = trace.port[p].ar_cycles.size() > ar_before[p] ? trace.port[p].ar_cycles[ar_before[p]] : kNever;
      check(w_cycle[p] != kNever && w_cycle[p] > last_zero && w_cycle[p] <= first_one && ar != kNever &&
                ar > last_zero && ar <= first_one,
            "round %d: %s W taken in %llu and AR in %llu, offered from %llu, INIT_DONE read 0 in %llu and 1 in %llu",
            round, port_name(p), ull(w_cycle[p]), ull(ar), ull(first), ull(last_zero), ull(first_one));
    }
    settle(bench);

    for (int p = 0; p < kPorts; p++)
      if (serial[p] != kNever) expected.write(line, serial[p]);
    if (round == 2) {
      check(w_cycle[0] == w_cycle[1], "both ports' first W taken in cycles %llu and %llu", ull(w_cycle[0]),
            ull(w_cycle[1]));
      check(trace.pointer_in(w_cycle[0]) == 0, "pointer on port %d in the first cycle after reset",
            trace.pointer_in(w_cycle[0]));
      check_landed_after(bench, serial[0], serial[1], "first writes of both ports");
    }
    check(bench.image.read(line) == expected.at(line), "round %d: the image does not hold the expected write", round);
    for (int p = 0; p < kPorts; p++) {
      if (!reads[p].empty()) check_reads(beats_since(trace.port[p], r_before[p]), p, reads[p], expected, "first read");
    }
    report().info("round %d: released %llu, offered from %llu, INIT_DONE read 0 in %llu and 1 in %llu, W taken %llu "
                  "(port 0) and %llu (port 1)",
                  round, ull(release), ull(first), ull(last_zero), ull(first_one),
                  w_cycle[0] == kNever ? 0ull : ull(w_cycle[0]), w_cycle[1] == kNever ? 0ull : ull(w_cycle[1]));
    bench.wait_init_done();
  }
  verdict("dual_first_access");
}
