#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <deque>
#include <vector>

#include "Vbss_top.h"
#include "signals.h"
#include "tests.h"

namespace bss {
namespace directed {

constexpr uint64_t kNever = UINT64_MAX;
constexpr int kMemoryTag = 1;
constexpr uint16_t kRid = 0x0155;

// TAGS AND TABLES
// Tag 1 goes to memory and tag 16 + s stashes on slice s in partition 1.
inline int slice_tag(int slice) { return 16 + slice; }

inline uint32_t stash_entry(int slice, int partition, uint16_t way_mask = 0xFFFF) {
  return TagEntry{kActionStashHome, true, slice, 0, partition, way_mask}.encode();
}

inline Bank steering_bank() {
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 0xFFF;
  bank.tag[kMemoryTag] = TagEntry{kActionMemory, false, 0, 0, 1, 0xFFFF}.encode();
  for (int s = 0; s < kSlices; s++) bank.tag[slice_tag(s)] = stash_entry(s, 1);
  return bank;
}

inline void set_rule(Bank& bank, int rule, const LineKey& value, const LineKey& mask, int tag_index) {
  uint32_t value_words[4];
  uint32_t mask_words[4];
  build_key(value, value_words);
  build_key(mask, mask_words);
  for (int i = 0; i < 4; i++) {
    bank.rule_value[rule][i] = value_words[i];
    bank.rule_mask[rule][i] = mask_words[i];
  }
  bank.rule_ctrl[rule] = 0x80000000u | uint32_t(tag_index);
}

// BURSTS
inline BurstRequest line_burst(uint8_t awid, uint64_t line_addr, int tag, int beats = 1) {
  BurstRequest burst;
  burst.awid = awid;
  burst.addr = (line_addr & kLineAddrMask) << 6;
  burst.len = uint8_t(beats - 1);
  burst.user.tph = true;
  burst.user.st = uint16_t(tag);
  burst.user.rid = kRid;
  return burst;
}

// Lines of one 4 KB page, away from any line another scenario uses
inline uint64_t page_line(int page, int index) { return (uint64_t(0x2A000 + page) << 6) | uint64_t(index & 63); }

// Expected contents of lines, built from the writes the test makes
class ExpectedLines {
 public:
  explicit ExpectedLines(const MemoryImage& initial) : initial_(initial) {}

  void write(uint64_t serial, uint64_t addr, int size) {
    uint64_t strobe = beat_strobe(addr, size);
    LineData data = LineData::signature(serial, strobe);
    uint64_t line_addr = (addr >> 6) & kLineAddrMask;
    MemoryImage::Line& line = line_at(line_addr);
    for (int i = 0; i < kLineBytes; i++)
      if ((strobe >> i) & 1) line[size_t(i)] = data.bytes[size_t(i)];
  }
  MemoryImage::Line& line_at(uint64_t line_addr) {
    auto found = lines_.find(line_addr);
    if (found == lines_.end()) found = lines_.emplace(line_addr, initial_.read(line_addr)).first;
    return found->second;
  }

 private:
  const MemoryImage& initial_;
  std::map<uint64_t, MemoryImage::Line> lines_;
};

// REPORTING
inline void check(bool condition, const char* format, ...) __attribute__((format(printf, 2, 3)));
inline void check(bool condition, const char* format, ...) {
  if (condition) return;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  report().error("%s", text);
}

inline const LineRecord& history(Bench& bench, uint64_t serial) {
  static LineRecord missing;
  const LineRecord* record = bench.scoreboard.record(serial);
  if (!record) {
    report().error("line %llu has no record", (unsigned long long)serial);
    return missing;
  }
  return *record;
}

// Both lines landed, the later one after the earlier one
inline void check_landed_after(Bench& bench, uint64_t earlier, uint64_t later, const char* what) {
  const LineRecord& first = history(bench, earlier);
  const LineRecord& second = history(bench, later);
  check(first.channel >= 0 && second.channel >= 0, "%s: line %llu or %llu did not land", what,
        (unsigned long long)earlier, (unsigned long long)later);
  check(second.land_cycle > first.land_cycle, "%s: line %llu landed in cycle %llu, not after line %llu (cycle %llu)",
        what, (unsigned long long)later, (unsigned long long)second.land_cycle, (unsigned long long)earlier,
        (unsigned long long)first.land_cycle);
}

// PORT WATCH
// Follows the ports cycle by cycle after the bench has sampled them, steers the slice
// models for the next cycle, and runs scheduled actions before the cycle they name.
class Watch {
 public:
  struct SliceRequest {
    uint64_t line_addr = 0;
    int tag = 0;
    int partition = 0;
    uint16_t way_mask = 0;
    bool restart = false;
    uint64_t first_valid = 0;
    uint64_t handshake = kNever;
    uint64_t response = kNever;
    bool nack = false;
  };
  struct MemoryWrite {
    uint64_t line_addr = 0;
    uint64_t first_valid = 0;
    uint64_t b_cycle = kNever;
    int resp = 0;
  };
  struct UpstreamB {
    uint64_t cycle;
    int id;
    int resp;
  };
  struct ReadBeat {
    uint64_t cycle;
    int id;
    std::array<uint8_t, kLineBytes> data;
    bool last;
  };

  explicit Watch(Bench& bench) : bench_(bench) {
    for (int s = 0; s < kSlices; s++) {
      ready_base[s] = bench.slices.slice[s].config.ready;
      nack_base[s] = bench.slices.slice[s].config.nack;
    }
    bench.on_cycle = [this] { update(); };
  }
  ~Watch() { bench_.on_cycle = nullptr; }

  // Steering of the slice models
  double ready_base[kSlices];
  double nack_base[kSlices];
  bool ready_low[kSlices] = {};
  std::multiset<uint64_t> nack_lines[kSlices];  // the next response to each of these lines is a NACK

  // Seen at the ports
  std::vector<SliceRequest> requests[kSlices];
  std::deque<size_t> outstanding[kSlices];
  std::vector<MemoryWrite> memory_writes;
  std::vector<uint64_t> memory_ar_cycles;
  std::vector<uint64_t> w_cycles;
  std::vector<uint64_t> ar_cycles;
  std::vector<UpstreamB> b_responses;
  std::vector<ReadBeat> read_beats;
  std::vector<uint64_t> irq_rises;
  std::vector<uint64_t> irq_falls;
  size_t max_in_flight = 0;

  std::function<void(uint64_t)> each_cycle;

  // Runs before the drive of the given cycle
  void at(uint64_t cycle, std::function<void()> action) { actions_.emplace(cycle, std::move(action)); }

  void clear() {
    for (int s = 0; s < kSlices; s++) {
      outstanding[s].clear();
      offered_[s] = false;
    }
    memory_pending_.clear();
    memory_aw_offered_ = memory_w_offered_ = memory_ar_offered_ = false;
    memory_aw_count_ = memory_w_count_ = 0;
  }

  // Index of the latest request on the slice for a line, or -1
  int last_request(int slice, uint64_t line_addr) const {
    for (int i = int(requests[slice].size()) - 1; i >= 0; i--)
      if (requests[slice][size_t(i)].line_addr == line_addr) return i;
    return -1;
  }

 private:
  void update() {
    Vbss_top* top = bench_.top();
    uint64_t cycle = bench_.cycle();
    if (bench_.active()) {
      sample_slices(top, cycle);
      sample_memory(top, cycle);
      sample_upstream(bench_.pins(), cycle);
      max_in_flight = std::max(max_in_flight, bench_.scoreboard.unlanded());
      // The tracker holds 128 lines, and each port's holding register one more
      if (bench_.scoreboard.unlanded() > size_t(kTrackerEntries + kPorts))
        report().error("%zu lines in flight, above the 128 the tracker and the two the holding registers hold",
                       bench_.scoreboard.unlanded());
    }
    bool irq = top->irq;
    if (irq && !irq_prev_) irq_rises.push_back(cycle);
    if (!irq && irq_prev_) irq_falls.push_back(cycle);
    irq_prev_ = irq;

    if (each_cycle) each_cycle(cycle);
    steer_slices();
    auto range = actions_.equal_range(cycle + 1);
    std::vector<std::function<void()>> due;
    for (auto it = range.first; it != range.second; ++it) due.push_back(it->second);
    actions_.erase(range.first, range.second);
    for (auto& action : due) action();
  }

  void sample_slices(Vbss_top* top, uint64_t cycle) {
    for (int s = 0; s < kSlices; s++) {
      bool valid = bit(top->slice_req_valid, s);
      bool ready = bit(top->slice_req_ready, s);
      if (valid && !offered_[s]) {
        SliceRequest request;
        request.line_addr = get_bits(top->slice_req_line_addr, 42 * s, 42);
        request.tag = int(get_bits(top->slice_req_tag, 7 * s, 7));
        request.partition = int(get_bits(top->slice_req_partition, 5 * s, 5));
        request.way_mask = uint16_t(get_bits(top->slice_req_way_mask, 16 * s, 16));
        request.restart = bit(top->slice_req_restart, s);
        request.first_valid = cycle;
        requests[s].push_back(request);
        offered_[s] = true;
      }
      if (valid && ready) {
        requests[s].back().handshake = cycle;
        outstanding[s].push_back(requests[s].size() - 1);
        offered_[s] = false;
      }
      if (!valid) offered_[s] = false;
      if (bit(top->slice_rsp_valid, s) && !outstanding[s].empty()) {
        SliceRequest& answered = requests[s][outstanding[s].front()];
        outstanding[s].pop_front();
        answered.response = cycle;
        answered.nack = bit(top->slice_rsp_nack, s);
        if (answered.nack) {
          auto found = nack_lines[s].find(answered.line_addr);
          if (found != nack_lines[s].end()) nack_lines[s].erase(found);
        }
      }
    }
  }

  void steer_slices() {
    for (int s = 0; s < kSlices; s++) {
      SliceConfig& config = bench_.slices.slice[s].config;
      config.ready = ready_low[s] ? 0.0 : ready_base[s];
      bool target = !outstanding[s].empty() && nack_lines[s].count(requests[s][outstanding[s].front()].line_addr);
      config.nack = target ? 1.0 : nack_base[s];
    }
  }

  void sample_memory(Vbss_top* top, uint64_t cycle) {
    if (top->m_axi_awvalid && !memory_aw_offered_) {
      MemoryWrite write;
      write.line_addr = (top->m_axi_awaddr >> 6) & kLineAddrMask;
      write.first_valid = cycle;
      memory_writes.push_back(write);
      memory_pending_.push_back(memory_writes.size() - 1);
    }
    memory_aw_offered_ = top->m_axi_awvalid && !top->m_axi_awready;
    if (top->m_axi_bvalid && top->m_axi_bready && !memory_pending_.empty()) {
      MemoryWrite& write = memory_writes[memory_pending_.front()];
      memory_pending_.pop_front();
      write.b_cycle = cycle;
      write.resp = top->m_axi_bresp;
    }
    if (top->m_axi_arvalid && !memory_ar_offered_) memory_ar_cycles.push_back(cycle);
    memory_ar_offered_ = top->m_axi_arvalid && !top->m_axi_arready;
  }

  void sample_upstream(const UpstreamPins& up, uint64_t cycle) {
    if (up.wvalid && up.wready) w_cycles.push_back(cycle);
    if (up.arvalid && up.arready) ar_cycles.push_back(cycle);
    if (up.bvalid && up.bready) b_responses.push_back(UpstreamB{cycle, up.bid, up.bresp});
    if (up.rvalid && up.rready) {
      ReadBeat beat;
      beat.cycle = cycle;
      beat.id = up.rid;
      get_line(up.rdata, 0, beat.data.data());
      beat.last = up.rlast;
      read_beats.push_back(beat);
    }
  }

  Bench& bench_;
  bool offered_[kSlices] = {};
  std::deque<size_t> memory_pending_;
  bool memory_aw_offered_ = false;
  bool memory_w_offered_ = false;
  bool memory_ar_offered_ = false;
  uint64_t memory_aw_count_ = 0;
  uint64_t memory_w_count_ = 0;
  bool irq_prev_ = false;
  std::multimap<uint64_t, std::function<void()>> actions_;
};

// GO-BACK-N
// Block side of go-back-N, from the requests seen on one port. A port holds at most six issued
// requests that the slice has not taken, so at most six requests without restart are taken after a NACK.
constexpr int kHeldAtNack = 6;

inline void check_restart_rule(const Watch& watch, int slice) {
  const auto& list = watch.requests[slice];
  bool pause = false;
  uint64_t pause_cycle = 0;
  int late = 0;
  for (size_t i = 0; i < list.size(); i++) {
    const Watch::SliceRequest& request = list[i];
    if (!pause) {
      check(!request.restart, "slice %d: request %zu carries restart with no NACK before it", slice, i);
    } else if (request.restart) {
      for (size_t k = 0; k < i; k++)
        check(list[k].response != kNever && list[k].response < request.first_valid,
              "slice %d: restart request valid in cycle %llu before request %zu was answered", slice,
              (unsigned long long)(request.first_valid), k);
      pause = false;
    } else if (request.handshake > pause_cycle) {
      late++;
      check(late <= kHeldAtNack, "slice %d: request %d without restart taken in cycle %llu, NACK seen in %llu", slice,
            late, (unsigned long long)(request.handshake), (unsigned long long)(pause_cycle));
    }

    // A NACK opens a pause unless one is open already
    if (request.nack && !pause) {
      pause = true;
      pause_cycle = request.response;
      late = 0;
    }
  }
}

// STEPPING
inline void step_to(Bench& bench, uint64_t cycle) {
  if (bench.cycle() < cycle) bench.step(cycle - bench.cycle());
}

// An APB access whose access phase is the given cycle; the port must be idle
inline ApbResult access_at(Bench& bench, uint64_t access_cycle, bool write, uint16_t addr, uint32_t data) {
  if (bench.apb.busy()) bench.wait_until([&] { return !bench.apb.busy(); }, 2000, "APB idle");
  check(bench.cycle() + 1 <= access_cycle, "access phase cycle %llu is already past",
        (unsigned long long)access_cycle);
  step_to(bench, access_cycle - 1);
  bench.apb.start(write, addr, data);
  bench.wait_until([&] { return bench.apb.done(); }, 2000, "APB access");
  return bench.apb.result();
}

// The same, planned by the cycle in which the access completes, for a transfer that the lock does not refuse
// after INIT_DONE
inline ApbResult complete_at(Bench& bench, uint64_t cycle, bool write, uint16_t addr, uint32_t data) {
  bool tag_read = !write && addr >= reg::tag_entry(0) && addr <= reg::tag_entry(kTags - 1);
  return access_at(bench, cycle - (tag_read ? kTagReadWaits : 0), write, addr, data);
}

inline void settle(Bench& bench, uint64_t limit = 30000) {
  bench.drain(limit);
  bench.step(8);
}

inline void begin(Bench& bench, const char* name, uint64_t cycle_budget) {
  bench.max_cycles = cycle_budget;
  bench.scoreboard.keep_history(true);
  report().info("%s: cycle budget %llu, watchdog %llu cycles without progress", name,
                (unsigned long long)cycle_budget, (unsigned long long)bench.watchdog_cycles);
}

// Last line of the test's own checks; main prints the verdict line after the end-of-test checks
inline void verdict(const char* name) {
  report().info("%s: scenario checks %s (%d errors so far)", name, report().errors ? "FAIL" : "PASS",
                report().errors);
}

// TAG-TABLE ECC
// The code is rebuilt here from the check masks of the specification, apart from the reference model,
// so the tests can say which word a line must find.
namespace tag_ecc {

constexpr uint16_t kErrlogTag = 0x0034;
constexpr uint16_t kStatus = 0x0060;
constexpr uint16_t kCorrectedCount = 0x0064;
constexpr uint16_t kUncorrectableCount = 0x0068;
constexpr uint16_t kInjectLo = 0x0070;
constexpr uint16_t kInjectHi = 0x0074;
constexpr uint32_t kIrqCorrected = 1u << 2;
constexpr uint32_t kIrqUncorrectable = 1u << 3;
constexpr int kCause = 9;
constexpr int kWordBits = 39;
constexpr int kCheckBits = 7;
constexpr uint32_t kCheckMasks[kCheckBits] = {0x00001FFF, 0x007FE00F, 0x1F81E0F0, 0x638E2311,
                                              0xACB24D22, 0xD5549644, 0xFA691888};
constexpr uint32_t kInverted = 0x03;  // C0 and C1 as stored
constexpr uint64_t kResetWord = uint64_t(0x03) << 32;
constexpr uint64_t kAllOnes = (uint64_t(1) << kWordBits) - 1;

// Cycles between an ECC_STATUS write and the handshake of a line whose log check must see it, with margin
constexpr uint64_t kStatusWindow = 9;

inline uint32_t check_bits(uint32_t entry) {
  uint32_t check = 0;
  for (int k = 0; k < kCheckBits; k++) check |= uint32_t(__builtin_parity(entry & kCheckMasks[k])) << k;
  return check;
}

inline uint64_t codeword(uint32_t entry) { return (uint64_t(check_bits(entry) ^ kInverted) << 32) | entry; }

// Syndrome of a single flipped bit
inline uint32_t column(int bit) {
  if (bit >= 32) return 1u << (bit - 32);
  uint32_t syndrome = 0;
  for (int k = 0; k < kCheckBits; k++) syndrome |= ((kCheckMasks[k] >> bit) & 1) << k;
  return syndrome;
}

inline uint64_t flip_bit(int bit) { return uint64_t(1) << bit; }
inline uint64_t flip_bits(int first, int second) { return flip_bit(first) | flip_bit(second); }

enum class Word { kClean, kCorrected, kUncorrectable };

struct Decoded {
  Word state;
  uint32_t entry;
};

inline uint32_t syndrome_of(uint64_t word) {
  return (uint32_t(word >> 32) & 0x7F) ^ kInverted ^ check_bits(uint32_t(word));
}

inline Decoded decode(uint64_t word) {
  uint32_t entry = uint32_t(word);
  uint32_t syndrome = syndrome_of(word);
  if (syndrome == 0) return Decoded{Word::kClean, entry};
  for (int bit = 0; bit < kWordBits; bit++)
    if (column(bit) == syndrome) return Decoded{Word::kCorrected, bit < 32 ? entry ^ (1u << bit) : entry};
  return Decoded{Word::kUncorrectable, entry};
}

// What a stored word does to a line that uses it
inline Word state_of(uint32_t entry, uint64_t flip) { return decode(codeword(entry) ^ flip).state; }

// Every column odd and distinct, as the specification states; the tests rest on it
inline void check_code() {
  for (int bit = 0; bit < kWordBits; bit++) {
    int weight = __builtin_popcount(column(bit));
    check(weight == (bit < 32 ? 3 : 1), "code column %d has weight %d", bit, weight);
    for (int other = 0; other < bit; other++)
      check(column(bit) != column(other), "code columns %d and %d are equal", other, bit);
  }

  // Stuck words and the reset sweep's word
  check(codeword(0) == kResetWord, "reset entry stored as 0x%010llx, expected 0x%010llx",
        (unsigned long long)codeword(0), (unsigned long long)kResetWord);
  check(syndrome_of(0) == 0x03 && decode(0).state == Word::kUncorrectable,
        "all-zero word has syndrome 0x%02x and is not uncorrectable", syndrome_of(0));
  check(syndrome_of(kAllOnes) == 0x75 && decode(kAllOnes).state == Word::kUncorrectable,
        "all-one word has syndrome 0x%02x and is not uncorrectable", syndrome_of(kAllOnes));
}

// ECC_STATUS as the test expects it
struct Status {
  bool corrected = false;
  int corr_bank = 0;
  int corr_index = 0;
  bool uncorrectable = false;
  int unc_bank = 0;
  int unc_index = 0;

  uint32_t pack() const {
    return uint32_t(corrected) | (uint32_t(uncorrectable) << 1) | (uint32_t(corr_index & 0x3FF) << 4) |
           (uint32_t(corr_bank & 1) << 15) | (uint32_t(unc_index & 0x3FF) << 20) | (uint32_t(unc_bank & 1) << 31);
  }
  void correct(int bank, int index) {
    corrected = true;
    corr_bank = bank;
    corr_index = index;
  }
  void fail(int bank, int index) {
    uncorrectable = true;
    unc_bank = bank;
    unc_index = index;
  }
};

inline uint32_t errlog_tag(int bank, int index) { return (uint32_t(bank & 1) << 16) | uint32_t(index & 0x3FF); }

// Sets the injection mask for the next TAG_ENTRY write that takes effect
inline void set_mask(Bench& bench, uint64_t flip) {
  check(!bench.write(kInjectLo, uint32_t(flip)).slverr, "ECC_INJECT_LO write refused");
  check(!bench.write(kInjectHi, uint32_t(flip >> 32)).slverr, "ECC_INJECT_HI write refused");
}

// The pending mask, from the 39 bits that the two registers hold
inline uint64_t pending_mask(Bench& bench) {
  return (uint64_t(bench.read(kInjectHi) & 0x7F) << 32) | bench.read(kInjectLo);
}

inline bool mask_clear(Bench& bench) { return bench.read(kInjectLo) == 0 && bench.read(kInjectHi) == 0; }

// Writes a shadow tag entry with the given flip mask pending, which must all be taken
inline void plant(Bench& bench, int index, uint32_t entry, uint64_t flip) {
  if (flip) set_mask(bench, flip);
  ApbResult result = bench.write(reg::tag_entry(index), entry);
  check(!result.slverr, "TAG_ENTRY[%d] write in cycle %llu refused", index, (unsigned long long)result.cycle);
}

inline void expect_status(Bench& bench, const Status& expected, const char* where) {
  uint32_t seen = bench.read(kStatus);
  check(seen == expected.pack(), "%s: ECC_STATUS 0x%08x, expected 0x%08x", where, seen, expected.pack());
}

inline void expect_counts(Bench& bench, uint64_t corrected, uint64_t uncorrectable, const char* where) {
  uint32_t seen_corrected = bench.read(kCorrectedCount);
  uint32_t seen_uncorrectable = bench.read(kUncorrectableCount);
  check(seen_corrected == corrected, "%s: ECC_CORRECTED %u, expected %llu", where, seen_corrected,
        (unsigned long long)corrected);
  check(seen_uncorrectable == uncorrectable, "%s: ECC_UNCORRECTABLE %u, expected %llu", where, seen_uncorrectable,
        (unsigned long long)uncorrectable);
}

// Clears both flags and both counters, then waits until every later line sees the clear
inline void clear(Bench& bench, Status& expected) {
  bench.write(kStatus, uint32_t(bench.rng.next()) | 3);
  bench.write(kCorrectedCount, uint32_t(bench.rng.next()));
  bench.write(kUncorrectableCount, uint32_t(bench.rng.next()));
  expected.corrected = false;
  expected.uncorrectable = false;
  bench.step(kStatusWindow + 1);
}

struct Logged {
  int cause;
  uint16_t source;
  uint64_t line_addr;
  uint32_t tag;
};

// Pops every entry of the error log, with ERRLOG_TAG read at the head before each pop
inline std::vector<Logged> pop_all(Bench& bench) {
  std::vector<Logged> entries;
  int level = int(bench.read(reg::kErrlogStatus) & 0x1F);
  for (int i = 0; i < level; i++) {
    uint32_t tag = bench.read(kErrlogTag);
    ErrlogEntry entry = bench.pop_errlog();
    if (!entry.valid) {
      report().error("ERRLOG_STATUS.LEVEL was %d but entry %d is not valid", level, i);
      break;
    }
    check(entry.cause == kCause || tag == 0, "ERRLOG_TAG 0x%08x with cause %d", tag, entry.cause);
    entries.push_back(Logged{entry.cause, entry.source, entry.line_addr, tag});
  }
  return entries;
}

inline int count_cause(const std::vector<Logged>& entries, int cause) {
  int count = 0;
  for (const Logged& entry : entries) count += entry.cause == cause;
  return count;
}

}  // namespace tag_ecc

}  // namespace directed
}  // namespace bss
