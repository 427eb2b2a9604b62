#include <algorithm>
#include <vector>

#include "../../include/bss_regs.h"
#include "directed_support.h"

using namespace bss;
using namespace bss::directed;
namespace secded = bss::directed::tag_ecc;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr uint16_t kHostRid = 0x0100;

// LINES
// Every line gets an address of its own, so its landing can be found by address as well as by serial
struct LineSource {
  int page;
  int next = 0;
  explicit LineSource(int first_page) : page(first_page) {}
  uint64_t take() {
    int number = next++;
    return page_line(page + number / 64, number % 64);
  }
};

struct Sent {
  uint64_t serial;
  uint64_t line_addr;
  uint16_t rid;
  int port;
};

BurstRequest scoped_burst(uint8_t awid, uint64_t line_addr, uint16_t rid, uint32_t pasid, uint16_t st,
                          int beats = 1) {
  BurstRequest burst = line_burst(awid, line_addr, st, beats);
  burst.user.rid = rid;
  burst.user.pasid = pasid;
  return burst;
}

Sent send_burst(Bench& bench, int port, const BurstRequest& burst) {
  Sent sent{bench.axi[size_t(port)].next_serial(), (burst.addr >> 6) & kLineAddrMask, burst.user.rid, port};
  bench.axi[size_t(port)].write(burst);
  return sent;
}

Sent send(Bench& bench, LineSource& lines, uint16_t rid, uint32_t pasid, uint16_t st, uint8_t awid = 7) {
  return send_burst(bench, bench.port(), scoped_burst(awid, lines.take(), rid, pasid, st));
}

// ROUTES
// Where a line must land: a slice with the partition of its entry, or memory (slice -1)
struct Route {
  int slice;
  int partition;
};

constexpr Route kMemory{-1, 0};

// A stash entry whose slice and partition name the tag index that a line found
void plant(Bank& bank, int index, Route route) { bank.tag[index] = stash_entry(route.slice, route.partition); }

void expect_route(Bench& bench, Watch& watch, const Sent& sent, Route route, const char* what) {
  const LineRecord& record = history(bench, sent.serial);
  if (route.slice < 0) {
    check(record.first_channel == kMemoryChannel && record.channel == kMemoryChannel,
          "%s: line 0x%llx (RID 0x%04x) went to channel %d, expected memory", what, ull(sent.line_addr), sent.rid,
          record.first_channel);
    return;
  }
  check(record.first_channel == route.slice && record.channel == route.slice,
        "%s: line 0x%llx (RID 0x%04x) went to channel %d, expected slice %d", what, ull(sent.line_addr), sent.rid,
        record.first_channel, route.slice);
  int index = watch.last_request(route.slice, sent.line_addr);
  if (index < 0) return;
  const Watch::SliceRequest& request = watch.requests[route.slice][size_t(index)];
  check(request.partition == route.partition && request.way_mask == 0xFFFF,
        "%s: line 0x%llx on slice %d with partition %d and ways 0x%04x, expected partition %d and ways 0xffff", what,
        ull(sent.line_addr), route.slice, request.partition, request.way_mask, route.partition);
}

// RULES
void rule_on_st(Bank& bank, int rule, uint16_t st, int tag_index, int rule_class, int scope = 0) {
  LineKey value;
  LineKey mask;
  value.user.st = st;
  mask.user.st = 0xFFFF;
  set_rule(bank, rule, value, mask, tag_index);
  bank.set_rule_class(rule, rule_class, scope);
}

void rule_on_awid(Bank& bank, int rule, uint8_t awid, int tag_index, int rule_class, int scope = 0) {
  LineKey value;
  LineKey mask;
  value.awid = awid;
  mask.awid = 0xFF;
  set_rule(bank, rule, value, mask, tag_index);
  bank.set_rule_class(rule, rule_class, scope);
}

void set_window(Bank& bank, int w, uint64_t base, uint64_t limit, bool valid, int tag_index) {
  bank.win_base_lo[w] = uint32_t(base);
  bank.win_base_hi[w] = uint32_t(base >> 32) & 0x3FF;
  bank.win_limit_lo[w] = uint32_t(limit);
  bank.win_limit_hi[w] = uint32_t(limit >> 32) & 0x3FF;
  bank.win_ctrl[w] = (valid ? 0x80000000u : 0u) | uint32_t(tag_index);
}

// A scope that compares every RID bit and no PASID bit
void rid_scope(Bank& bank, int scope, int steer, int tag_base, int tag_size, uint16_t rid, bool valid = true) {
  bank.set_scope(scope, valid, steer, tag_base, tag_size, rid, 0xFFFF, 0, 0);
}

// ERROR LOG
std::vector<ErrlogEntry> pop_all(Bench& bench) {
  std::vector<ErrlogEntry> entries;
  int level = int(bench.read(reg::kErrlogStatus) & 0x1F);
  for (int i = 0; i < level; i++) {
    ErrlogEntry entry = bench.pop_errlog();
    if (!entry.valid) {
      report().error("ERRLOG_STATUS.LEVEL was %d but entry %d is not valid", level, i);
      break;
    }
    entries.push_back(entry);
  }
  return entries;
}

int count_cause(const std::vector<ErrlogEntry>& entries, int cause) {
  return int(std::count_if(entries.begin(), entries.end(), [cause](const ErrlogEntry& e) { return e.cause == cause; }));
}

// The one SCOPE_RANGE entry of a scope, from the given line
void expect_scope_entry(const std::vector<ErrlogEntry>& entries, int scope, const Sent& line, const char* what) {
  int found = 0;
  for (const ErrlogEntry& entry : entries) {
    if (entry.cause != kCauseScopeRange || entry.scope != scope) continue;
    found++;
    check(entry.source == line.rid && entry.line_addr == line.line_addr && entry.port == line.port,
          "%s: SCOPE_RANGE entry of scope %d with RID 0x%04x line 0x%llx port %d, expected 0x%04x 0x%llx port %d",
          what, scope, entry.source, ull(entry.line_addr), entry.port, line.rid, ull(line.line_addr), line.port);
  }
  check(found == 1, "%s: %d SCOPE_RANGE entries of scope %d, expected one", what, found, scope);
}

void expect_scope_counts(Bench& bench, const std::vector<uint32_t>& counts, const char* what) {
  for (int s = 0; s < kScopes; s++) {
    uint32_t seen = bench.read(reg::scope_error_count(s));
    uint32_t expected = size_t(s) < counts.size() ? counts[size_t(s)] : 0;
    check(seen == expected, "%s: SCOPE_ERROR_COUNT[%d] %u, expected %u", what, s, seen, expected);
  }
}

void expect_scope_bits(Bench& bench, uint32_t expected, const char* what) {
  uint32_t seen = bench.read(reg::kScopeError);
  check(seen == expected, "%s: SCOPE_ERROR 0x%08x, expected 0x%08x", what, seen, expected);
}

// Commits the shadow bank and waits for the old bank's release; returns the new active bank
int commit_and_wait(Bench& bench) {
  bench.commit();
  bench.wait_unlocked();
  return int((bench.status() & reg::kStatusActiveBank) != 0);
}

}  // namespace

// R34: host rules at the reset class never reach a scoped line, an ALL rule reaches every line
BSS_TEST(scope_rule_classes) {
  begin(bench, "scope_rule_classes", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3000);
  const uint16_t guest = 0x0204;
  const Route host_rule{2, 0};
  const Route catch_all{9, 0};
  const Route guest_rule{7, 3};
  const Route all_rule{11, 5};
  const Route early_all_rule{12, 6};
  const Route skipped_class{14, 8};
  const Route other_scope{15, 9};

  Bank bank = steering_bank();
  bank.mode = kSteerRule;
  rid_scope(bank, 4, kSteerRule, 0, 0, guest);
  const int tags[] = {40, 41, 42, 43, 44, 46, 47};
  const Route routes[] = {host_rule, catch_all, guest_rule, all_rule, early_all_rule, skipped_class, other_scope};
  for (int i = 0; i < 7; i++) plant(bank, tags[i], routes[i]);
  rule_on_st(bank, 2, 8, 46, kClassNone);
  rule_on_st(bank, 3, 7, 44, kClassAll);
  rule_on_st(bank, 4, 9, 47, kClassScope, 5);
  rule_on_st(bank, 10, 5, 40, kClassUnscoped);
  rule_on_st(bank, 20, 5, 42, kClassScope, 4);
  rule_on_st(bank, 21, 7, 42, kClassScope, 4);
  set_rule(bank, kRules - 1, LineKey(), LineKey(), 41);
  bench.configure(bank);

  struct Case {
    uint16_t rid;
    uint16_t st;
    Route route;
    const char* what;
  };
  auto run = [&](const std::vector<Case>& cases, const char* phase) {
    std::vector<Sent> sent;
    for (const Case& c : cases) sent.push_back(send(bench, lines, c.rid, 0, c.st));
    settle(bench);
    for (size_t i = 0; i < cases.size(); i++) {
      char what[160];
      std::snprintf(what, sizeof(what), "%s, %s", phase, cases[i].what);
      expect_route(bench, watch, sent[i], cases[i].route, what);
    }
  };

  run({{guest, 5, guest_rule, "scoped ST 5 skips UNSCOPED rule 10 and hits its SCOPE rule 20"},
       {guest, 6, kMemory, "scoped ST 6 skips the UNSCOPED catch-all and misses"},
       {kHostRid, 5, host_rule, "unscoped ST 5 hits rule 10"},
       {kHostRid, 6, catch_all, "unscoped ST 6 hits the catch-all"},
       {guest, 7, early_all_rule, "scoped ST 7 hits ALL rule 3 ahead of its SCOPE rule 21"},
       {kHostRid, 7, early_all_rule, "unscoped ST 7 hits ALL rule 3"},
       {guest, 8, kMemory, "scoped ST 8 skips class-3 rule 2 and the catch-all"},
       {kHostRid, 8, catch_all, "unscoped ST 8 skips class-3 rule 2"},
       {guest, 9, kMemory, "scoped ST 9 skips rule 4 of scope 5"},
       {kHostRid, 9, catch_all, "unscoped ST 9 skips rule 4 of scope 5"},
       {guest, 2000, kMemory, "scoped ST 2000 in RULE mode misses without an error"},
       {kHostRid, 2000, catch_all, "unscoped ST 2000 in RULE mode hits the catch-all without an error"}},
      "reset classes");

  // Software opts the host in: an ALL rule on ST 6, then rule 10 moved to ALL
  rule_on_st(bank, 30, 6, 43, kClassAll);
  bench.configure(bank);
  run({{guest, 6, all_rule, "scoped ST 6 hits ALL rule 30"},
       {kHostRid, 6, all_rule, "unscoped ST 6 hits ALL rule 30 ahead of the catch-all"},
       {guest, 5, guest_rule, "scoped ST 5 still skips rule 10"}},
      "ALL rule added");
  bank.set_rule_class(10, kClassAll, 0);
  bench.configure(bank);
  run({{guest, 5, host_rule, "scoped ST 5 hits rule 10, now ALL, ahead of rule 20"},
       {kHostRid, 5, host_rule, "unscoped ST 5 hits rule 10"}},
      "rule 10 moved to ALL");

  check(bench.read(reg::kErrlogStatus) == 0, "error log not empty after lines without sideband errors");
  expect_scope_bits(bench, 0, "rule classes");
  verdict("scope_rule_classes");
}

// R35: bad STs of one scope at line rate with a slice protocol error among them
BSS_TEST(scope_error_filter) {
  begin(bench, "scope_error_filter", 300000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3100);
  const int scope = 6;
  const uint16_t guest = 0x0306;
  const int error_slice = 2;
  const Route good{5, 2};
  const int bursts = 20;
  const int beats = 16;

  Bank bank = steering_bank();
  rid_scope(bank, scope, kSteerTph, 100, 16, guest);
  plant(bank, 103, good);
  bench.configure(bank);

  // Sixteen-beat bursts keep W offered every cycle
  std::vector<Sent> bad;
  for (int i = 0; i < bursts; i++) {
    uint64_t first = lines.take();
    for (int beat = 1; beat < beats; beat++) lines.take();
    Sent sent = send_burst(bench, bench.port(), scoped_burst(uint8_t(i), first, guest, 0, 40, beats));
    for (int beat = 0; beat < beats; beat++)
      bad.push_back(Sent{sent.serial + uint64_t(beat), first + uint64_t(beat), guest, bench.port()});
  }
  uint64_t before = bench.scoreboard.accepted_lines();
  bench.wait_until([&] { return bench.scoreboard.accepted_lines() >= before + bursts * beats / 2; }, 5000,
                   "half of the bad lines accepted");
  bench.slices.slice[error_slice].inject(SliceFault::kRspIdle);
  Sent good_line = send(bench, lines, guest, 0, 3);
  settle(bench);

  const uint32_t total = bursts * beats;
  for (const Sent& line : bad) expect_route(bench, watch, line, kMemory, "bad ST");
  expect_route(bench, watch, good_line, good, "scoped ST below the size");
  uint32_t lost = bench.read(reg::kErrlogStatus) >> 16;
  check(lost == 0, "ERRLOG_STATUS.LOST %u, expected 0", lost);
  expect_scope_bits(bench, 1u << scope, "after the stream");
  std::vector<uint32_t> counts(kScopes, 0);
  counts[scope] = total;
  expect_scope_counts(bench, counts, "after the stream");
  for (int p = 0; p < kPartitions; p++) {
    uint32_t stashes = bench.read(reg::stash_count(p));
    uint32_t fallbacks = bench.read(reg::fallback_count(p));
    check(stashes == (p == good.partition ? 1u : 0u) && fallbacks == 0,
          "partition %d: STASH_COUNT %u and FALLBACK_COUNT %u after the stream", p, stashes, fallbacks);
  }

  // One entry for the scope, from its first bad line, and the slice error beside it
  std::vector<ErrlogEntry> logged = pop_all(bench);
  expect_scope_entry(logged, scope, bad.front(), "stream");
  int slice_errors = 0;
  for (const ErrlogEntry& entry : logged) {
    if (entry.cause != kCauseRspIdle) continue;
    slice_errors++;
    check((entry.source & 0xF) == error_slice && entry.line_addr == 0 && entry.scope == 0,
          "SLICE_RSP_IDLE with source 0x%04x line 0x%llx scope %d, expected slice %d, line 0 and scope 0",
          entry.source, ull(entry.line_addr), entry.scope, error_slice);
  }
  check(slice_errors == 1, "%d SLICE_RSP_IDLE entries, expected one", slice_errors);
  check(logged.size() == 2, "%zu error log entries after the stream, expected two", logged.size());

  // Writes of 0 to bit 6 leave it set, and writing 1 re-arms the log
  bench.write(reg::kScopeError, ~(1u << scope));
  expect_scope_bits(bench, 1u << scope, "after a write of 0 to the bit");
  bench.write(reg::kScopeError, 1u << scope);
  expect_scope_bits(bench, 0, "after the clear");
  bench.step(8);
  std::vector<Sent> again;
  for (int i = 0; i < 4; i++) again.push_back(send(bench, lines, guest, 0, uint16_t(16 + i)));
  settle(bench);
  logged = pop_all(bench);
  expect_scope_entry(logged, scope, again.front(), "after the clear");
  check(logged.size() == 1, "%zu error log entries after the clear, expected one", logged.size());
  expect_scope_bits(bench, 1u << scope, "after the second batch");
  counts[scope] = total + 4;
  expect_scope_counts(bench, counts, "after the second batch");

  // Any write clears the count
  bench.write(reg::scope_error_count(scope), uint32_t(bench.rng.next()));
  counts[scope] = 0;
  expect_scope_counts(bench, counts, "after the count was cleared");
  verdict("scope_error_filter");
}

// TAG_SIZE at its edges, and TAG_BASE + ST past the last entry
BSS_TEST(scope_tag_size) {
  begin(bench, "scope_tag_size", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3200);
  const uint16_t rid[6] = {0x0700, 0x0701, 0x0702, 0x0703, 0x0704, 0x0705};
  const uint16_t host = 0x0010;

  Bank bank = steering_bank();
  rid_scope(bank, 0, kSteerTph, 200, 8, rid[0]);
  rid_scope(bank, 1, kSteerTph, 50, 0, rid[1]);
  rid_scope(bank, 2, kSteerTph, 1000, 1024, rid[2]);
  rid_scope(bank, 3, kSteerTph, 0, 2047, rid[3]);
  rid_scope(bank, 4, kSteerTph, 1020, 8, rid[4]);
  rid_scope(bank, 5, kSteerTph, 12, 1025, rid[5]);
  const int tags[] = {207, 999, 6, 1023, 0, 3, 11};
  const Route routes[] = {{1, 2}, {2, 3}, {3, 4}, {4, 5}, {5, 6}, {6, 7}, {7, 8}};
  for (int i = 0; i < 7; i++) plant(bank, tags[i], routes[i]);
  bench.configure(bank);
  auto route_of = [&](int tag) {
    for (int i = 0; i < 7; i++)
      if (tags[i] == tag) return routes[i];
    return kMemory;
  };

  struct Case {
    uint16_t rid;
    uint16_t st;
    bool tph;
    int tag;  // -1: memory
    int cause;
    const char* what;
  };
  const std::vector<Case> cases = {
      {rid[0], 7, true, 207, 0, "ST = TAG_SIZE - 1"},
      {rid[0], 8, true, -1, kCauseScopeRange, "ST = TAG_SIZE"},
      {rid[1], 0, true, -1, kCauseScopeRange, "TAG_SIZE 0"},
      {rid[1], 0, false, -1, 0, "TAG_SIZE 0 without TPH"},
      {rid[1], 3, false, -1, kCauseNoTph, "TAG_SIZE 0, no TPH with ST nonzero"},
      {rid[2], 1023, true, 999, 0, "TAG_SIZE 1024, ST 1023 wraps"},
      {rid[2], 30, true, 6, 0, "TAG_SIZE 1024, ST 30 wraps"},
      {rid[2], 1024, true, -1, kCauseScopeRange, "TAG_SIZE 1024, ST 1024"},
      {rid[3], 1023, true, 1023, 0, "TAG_SIZE 2047, ST 1023"},
      {rid[3], 1024, true, -1, kCauseScopeRange, "TAG_SIZE 2047 acts as 1024, ST 1024"},
      {rid[3], 2000, true, -1, kCauseScopeRange, "TAG_SIZE 2047 acts as 1024, ST 2000"},
      {rid[4], 3, true, 1023, 0, "TAG_BASE 1020, ST 3"},
      {rid[4], 4, true, 0, 0, "TAG_BASE 1020, ST 4 wraps to 0"},
      {rid[4], 7, true, 3, 0, "TAG_BASE 1020, ST 7 wraps to 3"},
      {rid[5], 1023, true, 11, 0, "TAG_SIZE 1025, ST 1023 wraps"},
      {rid[5], 1024, true, -1, kCauseScopeRange, "TAG_SIZE 1025 acts as 1024, ST 1024"},
      {host, 1023, true, 1023, 0, "unscoped ST 1023"},
      {host, 1024, true, -1, kCauseStRange, "unscoped ST 1024"},
  };

  std::vector<Sent> sent;
  for (const Case& c : cases) {
    BurstRequest burst = scoped_burst(7, lines.take(), c.rid, 0, c.st);
    burst.user.tph = c.tph;
    sent.push_back(send_burst(bench, bench.port(), burst));
  }
  settle(bench);

  std::vector<uint32_t> counts(kScopes, 0);
  uint32_t bits = 0;
  std::vector<ErrlogEntry> logged = pop_all(bench);
  size_t expected_entries = 0;
  for (size_t i = 0; i < cases.size(); i++) {
    const Case& c = cases[i];
    expect_route(bench, watch, sent[i], c.tag < 0 ? kMemory : route_of(c.tag), c.what);
    int scope = int(c.rid - rid[0]);

    // A scoped NO_TPH line is filtered by its scope's bit, as a SCOPE_RANGE line is
    bool filtered = c.cause == kCauseScopeRange || (c.cause == kCauseNoTph && c.rid != host);
    if (filtered) {
      counts[size_t(scope)]++;
      if (!((bits >> scope) & 1)) {
        if (c.cause == kCauseScopeRange) {
          expect_scope_entry(logged, scope, sent[i], c.what);
        } else {
          bool found = false;
          for (const ErrlogEntry& entry : logged)
            found |= entry.cause == c.cause && entry.line_addr == sent[i].line_addr && entry.scoped &&
                     entry.scope == scope;
          check(found, "%s: no entry of cause %d with scope %d", c.what, c.cause, scope);
        }
        expected_entries++;
      }
      bits |= 1u << scope;
    } else if (c.cause != 0) {
      expected_entries++;
      bool found = false;
      for (const ErrlogEntry& entry : logged)
        found |= entry.cause == c.cause && entry.line_addr == sent[i].line_addr && entry.scope == 0;
      check(found, "%s: no entry of cause %d with scope 0 for line 0x%llx", c.what, c.cause,
            ull(sent[i].line_addr));
    }
  }
  check(logged.size() == expected_entries, "%zu error log entries, expected %zu", logged.size(), expected_entries);
  expect_scope_bits(bench, bits, "TAG_SIZE edges");
  expect_scope_counts(bench, counts, "TAG_SIZE edges");
  verdict("scope_tag_size");
}

// Overlapping entries: the lowest valid match is the scope
BSS_TEST(scope_overlap) {
  begin(bench, "scope_overlap", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3300);
  const Route group{1, 10}, shadowed{2, 11}, revived{3, 12}, late{4, 13}, host{5, 14};

  Bank bank = steering_bank();
  bank.set_scope(2, true, kSteerTph, 300, 64, 0x0400, 0xFF00, 0, 0);
  rid_scope(bank, 5, kSteerTph, 400, 128, 0x0410);
  rid_scope(bank, 1, kSteerTph, 500, 64, 0x0420, false);
  rid_scope(bank, 3, kSteerTph, 600, 64, 0x0500, false);
  rid_scope(bank, 7, kSteerTph, 700, 64, 0x0500);
  plant(bank, 305, group);
  plant(bank, 405, shadowed);
  plant(bank, 505, revived);
  plant(bank, 705, late);
  plant(bank, 605, shadowed);
  plant(bank, 5, host);
  bench.configure(bank);

  Sent a = send(bench, lines, 0x0410, 0, 5);
  Sent b = send(bench, lines, 0x0420, 0, 5);
  Sent c = send(bench, lines, 0x0500, 0, 5);
  Sent d = send(bench, lines, 0x0410, 0, 100);
  Sent e = send(bench, lines, 0x0600, 0, 5);
  settle(bench);
  expect_route(bench, watch, a, group, "RID 0x0410 takes scope 2, not its own entry 5");
  expect_route(bench, watch, b, group, "RID 0x0420 skips invalid entry 1 for scope 2");
  expect_route(bench, watch, c, late, "RID 0x0500 skips invalid entry 3 for entry 7");
  expect_route(bench, watch, d, kMemory, "ST 100 is outside scope 2 although entry 5 is larger");
  expect_route(bench, watch, e, host, "RID 0x0600 is unscoped");
  std::vector<ErrlogEntry> logged = pop_all(bench);
  expect_scope_entry(logged, 2, d, "overlap");
  check(logged.size() == 1, "%zu error log entries, expected one", logged.size());
  expect_scope_bits(bench, 1u << 2, "overlap");
  std::vector<uint32_t> counts(kScopes, 0);
  counts[2] = 1;
  expect_scope_counts(bench, counts, "overlap");

  // Entry 1 made valid takes RID 0x0420 from scope 2
  rid_scope(bank, 1, kSteerTph, 500, 64, 0x0420);
  bench.configure(bank);
  Sent f = send(bench, lines, 0x0420, 0, 5);
  Sent g = send(bench, lines, 0x0410, 0, 5);
  settle(bench);
  expect_route(bench, watch, f, revived, "RID 0x0420 takes entry 1 once it is valid");
  expect_route(bench, watch, g, group, "RID 0x0410 still takes scope 2");

  // Scope 2 in RULE mode: the SCOPE rules of the shadowed entry 5 play no part
  bank.set_scope(2, true, kSteerRule, 300, 64, 0x0400, 0xFF00, 0, 0);
  rule_on_awid(bank, 0, 0x50, 405, kClassScope, 5);
  rule_on_awid(bank, 1, 0x51, 305, kClassScope, 2);
  bench.configure(bank);
  Sent shadowed_rule = send(bench, lines, 0x0410, 0, 5, 0x50);
  Sent own_rule = send(bench, lines, 0x0410, 0, 5, 0x51);
  settle(bench);
  expect_route(bench, watch, shadowed_rule, kMemory, "RID 0x0410 skips the SCOPE rule of entry 5");
  expect_route(bench, watch, own_rule, group, "RID 0x0410 hits the SCOPE rule of scope 2");
  verdict("scope_overlap");
}

// One VF by its RID, a group of VFs by an RID mask, and PASID tenants under one RID
BSS_TEST(scope_masks) {
  begin(bench, "scope_masks", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3400);
  const Route vf{1, 16}, vf_group{2, 17}, tenant{3, 18}, device{4, 19}, host{5, 20}, pasid_only{6, 21},
      tenant_group{7, 22};

  Bank bank = steering_bank();
  bank.set_scope(0, true, kSteerTph, 100, 16, 0x0811, 0xFFFF, 0, 0);
  bank.set_scope(1, true, kSteerTph, 200, 16, 0x0820, 0xFFF8, 0, 0);
  bank.set_scope(2, true, kSteerTph, 300, 16, 0x0830, 0xFFFF, 0x12345, 0xFFFFF);
  bank.set_scope(3, true, kSteerTph, 400, 16, 0x0830, 0xFFFF, 0, 0);
  bank.set_scope(4, true, kSteerTph, 500, 16, 0, 0, 0x00777, 0xFFFFF);
  bank.set_scope(6, true, kSteerTph, 600, 16, 0x0840, 0xFFFF, 0x0A000, 0xFF000);
  plant(bank, 103, vf);
  plant(bank, 203, vf_group);
  plant(bank, 303, tenant);
  plant(bank, 403, device);
  plant(bank, 3, host);
  plant(bank, 503, pasid_only);
  plant(bank, 603, tenant_group);
  bench.configure(bank);

  struct Case {
    uint16_t rid;
    uint32_t pasid;
    Route route;
  };
  std::vector<Case> cases = {{0x0811, 0, vf},         {0x0811, 0x55, vf},          {0x0810, 0, host},
                             {0x0812, 0, host},       {0x0828, 0, host},           {0x081F, 0, host},
                             {0x0830, 0x12345, tenant}, {0x0830, 0x12344, device}, {0x0830, 0x92345, device},
                             {0x0831, 0x12345, host}, {0x0900, 0x777, pasid_only}, {0x0811, 0x777, vf},
                             {0x0840, 0x0A123, tenant_group}, {0x0840, 0x0B123, host},
                             {0x0840, 0x0AFFF, tenant_group}};
  for (uint16_t rid = 0x0820; rid <= 0x0827; rid++) cases.push_back({rid, uint32_t(rid), vf_group});
  std::vector<Sent> sent;
  for (const Case& c : cases) sent.push_back(send(bench, lines, c.rid, c.pasid, 3));
  settle(bench);
  for (size_t i = 0; i < cases.size(); i++) {
    char what[96];
    std::snprintf(what, sizeof(what), "RID 0x%04x PASID 0x%05x", cases[i].rid, cases[i].pasid);
    expect_route(bench, watch, sent[i], cases[i].route, what);
  }
  check(bench.read(reg::kErrlogStatus) == 0, "error log not empty");
  verdict("scope_masks");
}

// A scope's own steering mode inside a bank of another mode
BSS_TEST(scope_modes) {
  begin(bench, "scope_modes", 300000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3500);
  const uint16_t rule_guest = 0x0A01, window_guest = 0x0A02, off_guest = 0x0A03, tph_guest = 0x0A04;
  const uint16_t host = 0x0011;
  const Route scope_rule{1, 23}, all_rule{2, 24}, host_rule{3, 25}, window{4, 26}, tph_scope{5, 27};
  const Route host_tph_17{1, 1}, host_tph_18{2, 1};
  const uint64_t window_page = 700;

  Bank bank = steering_bank();
  rid_scope(bank, 1, kSteerRule, 0, 0, rule_guest);
  rid_scope(bank, 2, kSteerWindow, 0, 0, window_guest);
  rid_scope(bank, 3, kSteerOff, 0, 16, off_guest);
  rid_scope(bank, 4, kSteerTph, 900, 10, tph_guest);
  plant(bank, 60, scope_rule);
  plant(bank, 61, all_rule);
  plant(bank, 62, host_rule);
  plant(bank, 63, window);
  plant(bank, 64, Route{6, 28});
  plant(bank, 903, tph_scope);
  rule_on_awid(bank, 5, 0x33, 60, kClassScope, 1);
  rule_on_awid(bank, 6, 0x34, 61, kClassAll);
  rule_on_awid(bank, 7, 0x35, 62, kClassUnscoped);
  set_window(bank, 0, page_line(int(window_page), 0), page_line(int(window_page), 63), true, 63);
  set_window(bank, 1, page_line(int(window_page) + 1, 0), page_line(int(window_page) + 1, 63), false, 64);

  struct Case {
    uint16_t rid;
    uint8_t awid;
    uint16_t st;
    bool tph;
    uint64_t line_addr;  // 0: a fresh line
    Route route;
    int cause;
    const char* what;
  };
  auto run = [&](const std::vector<Case>& cases, const char* phase) {
    std::vector<Sent> sent;
    for (const Case& c : cases) {
      BurstRequest burst = scoped_burst(c.awid, c.line_addr ? c.line_addr : lines.take(), c.rid, 0, c.st);
      burst.user.tph = c.tph;
      sent.push_back(send_burst(bench, bench.port(), burst));
    }
    settle(bench);
    std::vector<ErrlogEntry> logged = pop_all(bench);
    size_t errors = 0;
    for (size_t i = 0; i < cases.size(); i++) {
      char what[160];
      std::snprintf(what, sizeof(what), "%s, %s", phase, cases[i].what);
      expect_route(bench, watch, sent[i], cases[i].route, what);
      if (!cases[i].cause) continue;
      errors++;
      bool found = false;
      for (const ErrlogEntry& entry : logged) found |= entry.cause == cases[i].cause && entry.line_addr == sent[i].line_addr;
      check(found, "%s: no entry of cause %d", what, cases[i].cause);
    }
    check(logged.size() == errors, "%s: %zu error log entries, expected %zu", phase, logged.size(), errors);
  };

  // TPH bank
  auto in_window = [&](int index) { return page_line(int(window_page), index); };
  auto past_window = [&](int index) { return page_line(int(window_page) + 1, index); };
  bench.configure(bank);
  run({{rule_guest, 0x33, 2000, true, 0, scope_rule, 0, "RULE scope, its SCOPE rule, ST 2000 unchecked"},
       {rule_guest, 0x34, 5, true, 0, all_rule, 0, "RULE scope, ALL rule"},
       {rule_guest, 0x35, 5, true, 0, kMemory, 0, "RULE scope skips the UNSCOPED rule"},
       {rule_guest, 0x36, 5, true, 0, kMemory, 0, "RULE scope, no rule"},
       {rule_guest, 0x33, 3, false, 0, kMemory, kCauseNoTph, "RULE scope, no TPH with ST nonzero"},
       {host, 0x33, 17, true, 0, host_tph_17, 0, "unscoped line in the TPH bank"},
       {window_guest, 0x10, 5000, true, in_window(1), window, 0, "WINDOW scope inside window 0, ST unchecked"},
       {window_guest, 0x10, 5, true, past_window(1), kMemory, 0, "WINDOW scope in an invalid window"},
       {window_guest, 0x10, 5, true, 0, kMemory, 0, "WINDOW scope outside every window"},
       {host, 0x10, 18, true, in_window(2), host_tph_18, 0, "unscoped line inside window 0 uses TPH"},
       {off_guest, 0x10, 17, true, 0, kMemory, 0, "OFF scope"},
       {off_guest, 0x10, 5, false, 0, kMemory, kCauseNoTph, "OFF scope, no TPH with ST nonzero"},
       {tph_guest, 0x10, 3, true, 0, tph_scope, 0, "TPH scope"},
       {tph_guest, 0x10, 10, true, 0, kMemory, kCauseScopeRange, "TPH scope, ST = TAG_SIZE"}},
      "TPH bank");

  // RULE bank with the same scopes
  bank.mode = kSteerRule;
  bench.configure(bank);
  run({{host, 0x35, 5, true, 0, host_rule, 0, "unscoped line, UNSCOPED rule"},
       {host, 0x33, 5, true, 0, kMemory, 0, "unscoped line skips rule 5 of scope 1"},
       {host, 0x34, 2000, true, 0, all_rule, 0, "unscoped line, ALL rule, ST 2000 unchecked"},
       {tph_guest, 0x35, 3, true, 0, tph_scope, 0, "TPH scope inside the RULE bank"},
       {tph_guest, 0x35, 12, true, 0, kMemory, 0, "TPH scope, ST past the size, bit still set"},
       {window_guest, 0x35, 5, true, in_window(3), window, 0, "WINDOW scope inside the RULE bank"},
       {rule_guest, 0x33, 5, true, 0, scope_rule, 0, "RULE scope in the RULE bank"}},
      "RULE bank");

  // The NO_TPH lines of the RULE and OFF scopes are filtered and counted, and each is offered and sets its bit
  std::vector<uint32_t> counts(kScopes, 0);
  counts[1] = 1;
  counts[3] = 1;
  counts[4] = 2;
  expect_scope_counts(bench, counts, "modes");
  expect_scope_bits(bench, (1u << 1) | (1u << 3) | (1u << 4), "modes");
  verdict("scope_modes");
}

namespace {

// A four-beat burst meets a COMMIT whose access phase falls k cycles after the burst is offered. Beats accepted
// in the commit cycle or earlier take the old bank's scope, rules and tag entries.
void commit_race(Bench& bench, Watch& watch, const Bank banks[2], const Route routes[2], BurstRequest pattern,
                 int first_page, const char* what) {
  bench.configure(banks[0]);
  bench.load_shadow(banks[1]);
  int active = 0;
  for (int k = -3; k <= 6; k++) {
    uint64_t h = bench.cycle() + 6;
    uint64_t t = uint64_t(int64_t(h) + k);
    BurstRequest burst = pattern;
    burst.addr = page_line(first_page + k + 3, 0) << 6;
    burst.len = 3;
    uint64_t first_serial = bench.upstream().next_serial();
    watch.at(h, [&bench, burst] { bench.send(burst); });
    ApbResult commit = access_at(bench, t, true, reg::kCommit, 1);
    check(!commit.slverr && commit.cycle == t, "%s k %d: COMMIT in cycle %llu, planned %llu, PSLVERR %d", what, k,
          ull(commit.cycle), ull(t), commit.slverr);
    t = commit.cycle;
    step_to(bench, h + 1);
    settle(bench);
    bench.wait_unlocked();
    for (int beat = 0; beat < 4; beat++) {
      const LineRecord& line = history(bench, first_serial + uint64_t(beat));
      bool old_epoch = line.accept_cycle <= t;
      Route route = routes[old_epoch ? active : active ^ 1];
      int channel = route.slice < 0 ? kMemoryChannel : route.slice;
      check(line.channel == channel,
            "%s k %d: beat %d accepted in cycle %llu (COMMIT in %llu) landed on channel %d, the %s bank gives %d", what,
            k, beat, ull(line.accept_cycle), ull(t), line.channel, old_epoch ? "old" : "new", channel);
    }
    active ^= 1;
  }
}

}  // namespace

// Commits in the cycle that a line matches a scope entry being deleted, and that a scoped rule being deleted
// or moved to another class hits
BSS_TEST(scope_commit_race) {
  begin(bench, "scope_commit_race", 400000);
  bench.start();
  Watch watch(bench);
  const uint16_t guest = 0x0A00;
  const Route old_route{4, 2}, new_route{9, 3};

  // Scope 3 deleted, the RID moving to entry 9
  Bank banks[2] = {steering_bank(), steering_bank()};
  rid_scope(banks[0], 3, kSteerTph, 700, 32, guest);
  rid_scope(banks[1], 3, kSteerTph, 700, 32, guest, false);
  rid_scope(banks[1], 9, kSteerTph, 800, 32, guest);
  for (Bank& bank : banks) {
    plant(bank, 705, old_route);
    plant(bank, 805, new_route);
  }
  Route routes[2] = {old_route, new_route};
  commit_race(bench, watch, banks, routes, scoped_burst(0x21, 0, guest, 0, 5), 3600, "scope deleted");

  // Scope 3 deleted with no other entry, so the line's ST is a plain tag index
  banks[1] = steering_bank();
  plant(banks[1], 705, old_route);
  plant(banks[1], 5, new_route);
  rid_scope(banks[1], 3, kSteerTph, 700, 32, guest, false);
  commit_race(bench, watch, banks, routes, scoped_burst(0x22, 0, guest, 0, 5), 3620, "scope deleted, unscoped");

  // A scoped rule deleted
  Bank with_rule = steering_bank();
  with_rule.mode = kSteerRule;
  rid_scope(with_rule, 3, kSteerRule, 0, 0, guest);
  plant(with_rule, 20, old_route);
  rule_on_awid(with_rule, 5, 0x33, 20, kClassScope, 3);
  set_rule(with_rule, kRules - 1, LineKey(), LineKey(), kMemoryTag);
  with_rule.set_rule_class(kRules - 1, kClassScope, 3);
  banks[0] = with_rule;
  banks[1] = with_rule;
  banks[1].rule_ctrl[5] &= ~0x80000000u;
  routes[1] = kMemory;
  commit_race(bench, watch, banks, routes, scoped_burst(0x33, 0, guest, 0, 5), 3640, "scoped rule deleted");

  // A scoped rule moved to another scope number, then to UNSCOPED
  banks[1] = with_rule;
  banks[1].set_rule_class(5, kClassScope, 4);
  commit_race(bench, watch, banks, routes, scoped_burst(0x33, 0, guest, 0, 5), 3660, "scoped rule to scope 4");
  banks[1].set_rule_class(5, kClassUnscoped, 0);
  commit_race(bench, watch, banks, routes, scoped_burst(0x33, 0, guest, 0, 5), 3680, "scoped rule to UNSCOPED");
  verdict("scope_commit_race");
}

// A scoped line's tag entry with a corrected and with an uncorrectable word
BSS_TEST(scope_ecc) {
  begin(bench, "scope_ecc", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3700);
  const uint16_t guest = 0x0C05;
  const int scope = 5;
  const int base = 200;
  const Route corrected_route{6, 9}, clean_route{7, 10}, unscoped_route{8, 11};

  Bank bank = steering_bank();
  rid_scope(bank, scope, kSteerTph, base, 64, guest);
  plant(bank, base + 10, corrected_route);
  plant(bank, base + 20, clean_route);
  plant(bank, base + 64, clean_route);
  plant(bank, 10, unscoped_route);
  bench.configure(bank);

  // Flipped words in the shadow bank, then made active
  int data_bit = int(bench.rng.range(0, 31));
  secded::plant(bench, base + 10, bank.tag[base + 10], secded::flip_bit(data_bit));
  secded::plant(bench, base + 20, bank.tag[base + 20], secded::flip_bits(3, 17));
  secded::plant(bench, base + 64, bank.tag[base + 64], secded::flip_bits(5, 33));
  int active = commit_and_wait(bench);
  bench.write(secded::kStatus, 3);
  bench.write(secded::kCorrectedCount, 0);
  bench.write(secded::kUncorrectableCount, 0);
  bench.step(secded::kStatusWindow + 1);

  Sent corrected = send(bench, lines, guest, 0, 10);
  Sent unscoped = send(bench, lines, kHostRid, 0, 10);
  Sent failed = send(bench, lines, guest, 0, 20);
  Sent out_of_scope = send(bench, lines, guest, 0, 64);
  settle(bench);

  expect_route(bench, watch, corrected, corrected_route, "scoped line on a corrected word");
  expect_route(bench, watch, unscoped, unscoped_route, "unscoped line with the same ST");
  expect_route(bench, watch, failed, kMemory, "scoped line on an uncorrectable word");
  expect_route(bench, watch, out_of_scope, kMemory, "scoped line past the size, its word never read");
  secded::Status status;
  status.correct(active, base + 10);
  status.fail(active, base + 20);
  secded::expect_status(bench, status, "scoped lookups");
  secded::expect_counts(bench, 1, 1, "scoped lookups");

  std::vector<ErrlogEntry> logged = pop_all(bench);
  int ecc_entries = 0;
  for (const ErrlogEntry& entry : logged) {
    if (entry.cause != kCauseTagEccUncorrectable) continue;
    ecc_entries++;
    check(entry.tag == secded::errlog_tag(active, base + 20) && entry.source == guest &&
              entry.line_addr == failed.line_addr && entry.scope == 0,
          "TAG_ECC_UNCORRECTABLE with ERRLOG_TAG 0x%05x RID 0x%04x line 0x%llx scope %d, expected 0x%05x 0x%04x "
          "0x%llx scope 0",
          entry.tag, entry.source, ull(entry.line_addr), entry.scope, secded::errlog_tag(active, base + 20), guest,
          ull(failed.line_addr));
  }
  check(ecc_entries == 1, "%d TAG_ECC_UNCORRECTABLE entries, expected one", ecc_entries);
  expect_scope_entry(logged, scope, out_of_scope, "ECC");
  check(logged.size() == 2, "%zu error log entries, expected two", logged.size());
  verdict("scope_ecc");
}

// Scoped lines of both ports, with errors of two scopes in one cycle and one scope spanning both ports
BSS_TEST(scope_two_ports) {
  begin(bench, "scope_two_ports", 300000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3800);
  const uint16_t rid[kPorts] = {0x0D00, 0x0D80};
  const uint16_t shared[kPorts] = {0x0E01, 0x0E81};
  const Route tph_route{3, 4}, rule_route{10, 12};

  Bank bank = steering_bank();
  rid_scope(bank, 1, kSteerTph, 100, 32, rid[0]);
  rid_scope(bank, 2, kSteerRule, 0, 0, rid[1]);
  bank.set_scope(3, true, kSteerTph, 100, 32, 0x0E00, 0xFF00, 0, 0);
  plant(bank, 105, tph_route);
  plant(bank, 40, rule_route);
  rule_on_awid(bank, 0, 0x44, 40, kClassScope, 2);
  bench.configure(bank);

  // Good lines of both ports in the same cycles
  std::vector<Sent> good[kPorts];
  for (int i = 0; i < 16; i++) {
    good[0].push_back(send_burst(bench, 0, scoped_burst(uint8_t(i), lines.take(), rid[0], 0, 5)));
    good[1].push_back(send_burst(bench, 1, scoped_burst(0x44, lines.take(), rid[1], 0, 5)));
  }
  settle(bench);
  for (int i = 0; i < 16; i++) {
    expect_route(bench, watch, good[0][size_t(i)], tph_route, "port 0, scope 1");
    expect_route(bench, watch, good[1][size_t(i)], rule_route, "port 1, scope 2");
  }

  // Bad STs of scopes 1 and 3 on the two ports in one cycle, then scope 3 on port 1 after port 0
  Sent scope_one = send_burst(bench, 0, scoped_burst(1, lines.take(), rid[0], 0, 40));
  Sent scope_three = send_burst(bench, 1, scoped_burst(1, lines.take(), shared[1], 0, 50));
  settle(bench);
  Sent first = send_burst(bench, 0, scoped_burst(2, lines.take(), shared[0], 0, 60));
  bench.step(3);
  Sent second = send_burst(bench, 1, scoped_burst(2, lines.take(), shared[1], 0, 60));
  settle(bench);
  for (const Sent& line : {scope_one, scope_three, first, second}) expect_route(bench, watch, line, kMemory, "bad ST");

  std::vector<ErrlogEntry> logged = pop_all(bench);
  expect_scope_entry(logged, 1, scope_one, "two scopes in one cycle");
  expect_scope_entry(logged, 3, scope_three, "two scopes in one cycle");
  check(logged.size() == 2, "%zu error log entries, expected two", logged.size());
  expect_scope_bits(bench, (1u << 1) | (1u << 3), "two ports");
  std::vector<uint32_t> counts(kScopes, 0);
  counts[1] = 1;
  counts[3] = 3;
  expect_scope_counts(bench, counts, "two ports");

  // Scope 3 re-armed: the port 0 line comes first and is the one logged
  bench.write(reg::kScopeError, 1u << 3);
  bench.step(8);
  Sent again = send_burst(bench, 0, scoped_burst(3, lines.take(), shared[0], 0, 61));
  bench.step(3);
  send_burst(bench, 1, scoped_burst(3, lines.take(), shared[1], 0, 61));
  settle(bench);
  logged = pop_all(bench);
  expect_scope_entry(logged, 3, again, "scope 3 re-armed");
  check(logged.size() == 1, "%zu error log entries after the re-arm, expected one", logged.size());
  verdict("scope_two_ports");
}

// Reset under scoped traffic on both ports, then lines and an APB read from the first cycle out of reset
BSS_TEST(scope_reset_traffic) {
  begin(bench, "scope_reset_traffic", 400000);
  bench.start();
  Watch watch(bench);
  LineSource lines(3900);
  const uint16_t rid[kPorts] = {0x0F00, 0x0F80};
  const Route route{6, 7};

  Bank bank = steering_bank();
  for (int p = 0; p < kPorts; p++) rid_scope(bank, p, kSteerTph, 100, 8, rid[p]);
  rid_scope(bank, 2, kSteerRule, 0, 0, 0x0F40);
  plant(bank, 103, route);
  rule_on_awid(bank, 9, 0x12, 103, kClassScope, 2);

  for (int round = 0; round < 2; round++) {
    SliceConfig slices;
    slices.latency_min = 10;
    slices.latency_max = 40;
    bench.slices.configure(slices);
    bench.configure(bank);

    // Good and bad STs of both scopes until the reset
    uint64_t end = bench.cycle() + 200 + uint64_t(round) * 37;
    int sent = 0;
    while (bench.cycle() < end) {
      for (int p = 0; p < kPorts; p++) {
        if (bench.axi[size_t(p)].queued_bursts() >= 3) continue;
        uint16_t st = uint16_t(sent % 3 == 0 ? 20 : 3);
        uint64_t first_line = lines.take();
        for (int extra = 0; extra < 3; extra++) lines.take();
        send_burst(bench, p, scoped_burst(uint8_t(sent), first_line, rid[p], 0, st, 1 + sent % 4));
        sent++;
      }
      bench.step();
    }
    check(bench.scoreboard.unlanded() > 0, "round %d: no line in flight at the reset", round);
    bench.assert_reset();
    watch.clear();
    bench.step(uint64_t(3 + round));
    bench.release_reset();
    uint64_t first = bench.out_of_reset_cycle();

    // From the first cycle out of reset every scope is invalid, so ST 20 is a plain tag index
    Sent after[kPorts];
    watch.at(first, [&] {
      for (int p = 0; p < kPorts; p++) after[p] = send_burst(bench, p, scoped_burst(0x30, lines.take(), rid[p], 0, 20));
    });
    step_to(bench, first - 1);
    ApbResult read = bench.access(false, reg::scope_ctrl(0), 0);
    check(read.cycle <= first + 1 && !read.slverr && read.data == 0,
          "round %d: SCOPE_CTRL[0] read completed in cycle %llu (first cycle out of reset %llu), PSLVERR %d, data "
          "0x%08x, expected 0 with no error",
          round, ull(read.cycle), ull(first), read.slverr, read.data);
    bench.wait_init_done();
    settle(bench);
    for (int p = 0; p < kPorts; p++)
      expect_route(bench, watch, after[p], kMemory, "line from the first cycle out of reset, reset tag entry");
    check(bench.read(reg::kErrlogStatus) == 0, "round %d: error log not empty after the reset", round);
    expect_scope_bits(bench, 0, "after the reset");
    expect_scope_counts(bench, {}, "after the reset");
    for (int s = 0; s < 3; s++) {
      check(bench.read(reg::active_scope_rid(s)) == 0 && bench.read(reg::active_scope_ctrl(s)) == 0 &&
                bench.read(reg::scope_rid(s)) == 0,
            "round %d: scope %d not at reset", round, s);
    }
    check(bench.read(reg::rule_ctrl(9)) == 0, "round %d: RULE_CTRL[9] not at reset", round);

    // Scopes work again once written
    bench.configure(bank);
    Sent good = send_burst(bench, bench.port(), scoped_burst(0x31, lines.take(), rid[0], 0, 3));
    Sent ruled = send_burst(bench, bench.port(), scoped_burst(0x12, lines.take(), 0x0F40, 0, 3));
    settle(bench);
    expect_route(bench, watch, good, route, "scoped line after the reset");
    expect_route(bench, watch, ruled, route, "scoped rule after the reset");
  }
  verdict("scope_reset_traffic");
}

// Shadow and active scope registers across a commit, the lock, SCOPE_ERROR and the RULE_CTRL fields
BSS_TEST(scope_registers) {
  begin(bench, "scope_registers", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(4000);

  // Register header
  struct Pair {
    uint32_t header;
    uint32_t spec;
  };
  std::vector<Pair> pairs = {{BSS_REG_SCOPE_ERROR, reg::kScopeError}, {BSS_VERSION_VALUE, reg::kVersionValue},
                             {BSS_ERR_SIDEBAND_SCOPE_RANGE, uint32_t(kCauseScopeRange)},
                             {BSS_NUM_SCOPES, uint32_t(kScopes)}};
  for (uint32_t s = 0; s < uint32_t(kScopes); s += 7) {
    pairs.push_back({bss_reg_scope_rid(s), reg::scope_rid(int(s))});
    pairs.push_back({bss_reg_scope_pasid(s), reg::scope_pasid(int(s))});
    pairs.push_back({bss_reg_scope_pasid_mask(s), reg::scope_pasid_mask(int(s))});
    pairs.push_back({bss_reg_scope_ctrl(s), reg::scope_ctrl(int(s))});
    pairs.push_back({bss_reg_active_scope_rid(s), reg::active_scope_rid(int(s))});
    pairs.push_back({bss_reg_active_scope_ctrl(s), reg::active_scope_ctrl(int(s))});
    pairs.push_back({bss_reg_scope_error_count(s), reg::scope_error_count(int(s))});
  }
  for (size_t i = 0; i < pairs.size(); i++)
    check(pairs[i].header == pairs[i].spec, "register header gives 0x%x where the specification gives 0x%x (pair %zu)",
          pairs[i].header, pairs[i].spec, i);
  check(bench.read(reg::kVersion) == 0x00010500u, "VERSION not 0x00010500");

  // Reset values
  for (int s = 0; s < kScopes; s++) {
    for (int word = 0; word < 4; word++) {
      uint16_t offset = uint16_t(4 * word);
      check(bench.read(uint16_t(reg::scope_rid(s) + offset)) == 0, "shadow scope %d word %d not 0", s, word);
      check(bench.read(uint16_t(reg::active_scope_rid(s) + offset)) == 0, "active scope %d word %d not 0", s, word);
    }
  }
  expect_scope_bits(bench, 0, "reset");
  expect_scope_counts(bench, {}, "reset");

  // Writable bits, then the values active after a commit
  const uint32_t writable[4] = {0xFFFFFFFFu, 0x000FFFFFu, 0x000FFFFFu, 0xB7FF03FFu};
  for (int word = 0; word < 4; word++) {
    bench.write(uint16_t(reg::scope_rid(9) + 4 * word), 0xFFFFFFFFu);
    uint32_t seen = bench.read(uint16_t(reg::scope_rid(9) + 4 * word));
    check(seen == writable[word], "scope 9 word %d reads 0x%08x after all ones, expected 0x%08x", word, seen,
          writable[word]);
  }
  const uint32_t words[4] = {0x00FF0A20u, 0x00012345u, 0x000FFFFFu, 0x9040010Au};
  for (int word = 0; word < 4; word++) bench.write(uint16_t(reg::scope_rid(9) + 4 * word), words[word]);
  bench.write(reg::rule_ctrl(12), 0xFFFFFFFFu);
  check(bench.read(reg::rule_ctrl(12)) == 0x81F303FFu, "RULE_CTRL reads 0x%08x after all ones, expected 0x81F303FF",
        bench.read(reg::rule_ctrl(12)));
  uint32_t rule_word = (1u << 31) | (9u << 20) | (2u << 16) | 0x155u;
  bench.write(reg::rule_ctrl(12), rule_word);
  check(bench.read(reg::rule_ctrl(12)) == rule_word, "RULE_CTRL fields do not read back");
  for (int word = 0; word < 4; word++)
    check(bench.read(uint16_t(reg::active_scope_rid(9) + 4 * word)) == 0, "active scope 9 word %d changed before the "
          "commit", word);
  commit_and_wait(bench);
  for (int word = 0; word < 4; word++) {
    uint32_t active = bench.read(uint16_t(reg::active_scope_rid(9) + 4 * word));
    uint32_t shadow = bench.read(uint16_t(reg::scope_rid(9) + 4 * word));
    check(active == words[word] && shadow == 0, "after the commit scope 9 word %d reads 0x%08x active and 0x%08x "
          "shadow, expected 0x%08x and 0", word, active, shadow, words[word]);
  }
  check(bench.read(reg::rule_ctrl(12)) == 0, "shadow RULE_CTRL[12] not the old active 0 after the commit");

  // Writes to active copies are ignored without an error
  ApbResult ignored = bench.write(reg::active_scope_ctrl(9), 0);
  check(!ignored.slverr && bench.read(reg::active_scope_ctrl(9)) == words[3],
        "ACTIVE_SCOPE_CTRL write took effect or got PSLVERR");
  check(bench.write(uint16_t(reg::scope_error_count(kScopes - 1) + 4), 0).slverr,
        "write past SCOPE_ERROR_COUNT[31] got no PSLVERR");
  check(bench.write(uint16_t(reg::kScopeError + 4), 0).slverr, "write to 0x003C got no PSLVERR");

  // Locked: old-epoch lines held on a slice
  Bank old_bank = steering_bank();
  plant(old_bank, 30, Route{5, 3});
  bench.configure(old_bank);
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
  watch.ready_low[5] = true;
  for (int i = 0; i < 4; i++) send(bench, lines, kHostRid, 0, 30);
  bench.step(12);
  bench.write(reg::scope_ctrl(4), reg::scope_ctrl_word(true, kSteerTph, 5, 5));
  bench.commit();
  ApbResult locked_write = bench.write(reg::scope_ctrl(4), reg::scope_ctrl_word(true, kSteerRule, 1, 1));
  ApbResult locked_read = bench.access(false, reg::scope_rid(4), 0);
  ApbResult active_read = bench.access(false, reg::active_scope_ctrl(4), 0);
  ApbResult count_read = bench.access(false, reg::scope_error_count(4), 0);
  ApbResult bits_read = bench.access(false, reg::kScopeError, 0);
  check(locked_write.slverr, "SCOPE_CTRL write while locked got no PSLVERR");
  check(locked_read.slverr && locked_read.data == 0, "SCOPE_RID read while locked: PSLVERR %d data 0x%08x",
        locked_read.slverr, locked_read.data);
  check(!active_read.slverr && active_read.data == reg::scope_ctrl_word(true, kSteerTph, 5, 5),
        "ACTIVE_SCOPE_CTRL read while locked: PSLVERR %d data 0x%08x", active_read.slverr, active_read.data);
  check(!count_read.slverr && !bits_read.slverr, "SCOPE_ERROR_COUNT or SCOPE_ERROR read while locked got PSLVERR");
  watch.ready_low[5] = false;
  settle(bench);
  bench.wait_unlocked();
  check(bench.read(reg::scope_ctrl(4)) == 0, "a SCOPE_CTRL write refused by the lock took effect");

  // SCOPE_ERROR bits of two scopes and their W1C
  Bank scoped = steering_bank();
  rid_scope(scoped, 9, kSteerTph, 0, 4, 0x0B09);
  rid_scope(scoped, 10, kSteerTph, 0, 4, 0x0B0A);
  bench.configure(scoped);
  Sent nine = send(bench, lines, 0x0B09, 0, 4);
  Sent ten = send(bench, lines, 0x0B0A, 0, 4);
  settle(bench);
  expect_scope_bits(bench, (1u << 9) | (1u << 10), "two scopes");
  bench.write(reg::kScopeError, 0);
  expect_scope_bits(bench, (1u << 9) | (1u << 10), "after a write of 0");
  bench.write(reg::kScopeError, (1u << 9) | (1u << 3));
  expect_scope_bits(bench, 1u << 10, "after clearing bit 9");
  uint32_t info = bench.read(reg::kErrlogInfo);
  check((info >> 31) && ((info >> 24) & 0xF) == uint32_t(kCauseScopeRange) && ((info >> 18) & 0x1F) == 9 &&
            (info & 0xFFFF) == 0x0B09 && ((info >> 23) & 1) && (info & 0x70020000u) == 0,
        "ERRLOG_INFO 0x%08x, expected cause 10, SCOPED 1, scope 9, RID 0x0B09", info);
  std::vector<ErrlogEntry> logged = pop_all(bench);
  expect_scope_entry(logged, 9, nine, "registers");
  expect_scope_entry(logged, 10, ten, "registers");
  verdict("scope_registers");
}

// The exact filter timing: a bad line with entry cycle h against a SCOPE_ERROR clear in cycle h + k
BSS_TEST(scope_error_timing) {
  begin(bench, "scope_error_timing", 300000);
  bench.start();
  Watch watch(bench);
  LineSource lines(4100);
  const uint16_t guest = 0x0C0C;
  const int scope = 12;
  Bank bank = steering_bank();
  rid_scope(bank, scope, kSteerTph, 0, 1, guest);
  bench.configure(bank);

  uint32_t expected_count = 0;
  bool bit = false;
  for (int set_before = 0; set_before < 2; set_before++) {
    for (int k = -2; k <= 7; k++) {
      // The bit as the round needs it
      if (set_before && !bit) {
        Sent seed = send(bench, lines, guest, 0, 9);
        settle(bench);
        expected_count++;
        std::vector<ErrlogEntry> logged = pop_all(bench);
        expect_scope_entry(logged, scope, seed, "seed");
        bit = true;
      }
      if (!set_before && bit) {
        bench.write(reg::kScopeError, 1u << scope);
        bench.step(8);
        bit = false;
      }

      // Line offered in cycle x, which an idle port takes at once, and the clear planned for x + k
      uint64_t x = bench.cycle() + 6;
      Sent line{bench.upstream().next_serial(), lines.take(), guest, bench.port()};
      BurstRequest burst = scoped_burst(0x20, line.line_addr, guest, 0, 2);
      watch.at(x, [&bench, burst] { bench.send(burst); });
      ApbResult clear = access_at(bench, uint64_t(int64_t(x) + k), true, reg::kScopeError, 1u << scope);
      settle(bench);
      expected_count++;

      // Offered when the bit stood 0 at the end of h + 3. Only an offered line sets it, at the end of h + 4, and
      // the set wins over a clear in that cycle.
      uint64_t h = history(bench, line.serial).accept_cycle;
      int64_t a = int64_t(clear.cycle);
      bool zero_at_check = !bit || a <= int64_t(h) + 3;
      bool after = zero_at_check && a <= int64_t(h) + 4;
      std::vector<ErrlogEntry> logged = pop_all(bench);
      char what[96];
      std::snprintf(what, sizeof(what), "bit %d before, clear at h%+lld", set_before, (long long)(a - int64_t(h)));
      if (zero_at_check)
        expect_scope_entry(logged, scope, line, what);
      else
        check(logged.empty(), "%s: %zu log entries, expected none", what, logged.size());
      expect_scope_bits(bench, after ? 1u << scope : 0, what);
      bit = after;
      report().info("%s: offered %d", what, zero_at_check);
    }
  }
  std::vector<uint32_t> counts(kScopes, 0);
  counts[scope] = expected_count;
  expect_scope_counts(bench, counts, "timing");
  verdict("scope_error_timing");
}

// An offer that finds the log full counts in LOST and still sets the bit
BSS_TEST(scope_error_log_full) {
  begin(bench, "scope_error_log_full", 200000);
  bench.start();
  Watch watch(bench);
  LineSource lines(4200);
  const uint16_t guest = 0x0C0D;
  const int scope = 13;
  Bank bank = steering_bank();
  rid_scope(bank, scope, kSteerTph, 0, 8, guest);
  bench.configure(bank);

  // Sixteen NO_TPH entries fill the log
  std::vector<Sent> fill;
  for (int i = 0; i < kErrlogDepth; i++) {
    BurstRequest burst = scoped_burst(7, lines.take(), kHostRid, 0, 1);
    burst.user.tph = false;
    fill.push_back(send_burst(bench, bench.port(), burst));
  }
  settle(bench);
  check((bench.read(reg::kErrlogStatus) & 0x1F) == uint32_t(kErrlogDepth), "log not full after 16 NO_TPH lines");

  Sent lost_line = send(bench, lines, guest, 0, 8);
  Sent filtered = send(bench, lines, guest, 0, 9);
  settle(bench);
  uint32_t status = bench.read(reg::kErrlogStatus);
  check((status >> 16) == 1 && (status & 0x1F) == uint32_t(kErrlogDepth),
        "ERRLOG_STATUS 0x%08x, expected LOST 1 and LEVEL 16 after an offer to a full log and a filtered line", status);
  expect_scope_bits(bench, 1u << scope, "offer lost to a full log");
  std::vector<uint32_t> counts(kScopes, 0);
  counts[scope] = 2;
  expect_scope_counts(bench, counts, "offer lost to a full log");
  expect_route(bench, watch, lost_line, kMemory, "lost offer");
  expect_route(bench, watch, filtered, kMemory, "filtered line");

  // Room again, but the bit still holds the scope back until it is cleared
  std::vector<ErrlogEntry> logged = pop_all(bench);
  check(count_cause(logged, kCauseNoTph) == kErrlogDepth && logged.size() == size_t(kErrlogDepth),
        "%zu entries popped, %d of cause NO_TPH, expected 16 of them", logged.size(), count_cause(logged, kCauseNoTph));
  bench.errlog_lost();
  Sent held_back = send(bench, lines, guest, 0, 10);
  settle(bench);
  check(bench.read(reg::kErrlogStatus) == 0, "a line of scope %d was logged while its bit was set", scope);
  expect_route(bench, watch, held_back, kMemory, "line held back by the bit");
  bench.write(reg::kScopeError, 1u << scope);
  bench.step(8);
  Sent logged_line = send(bench, lines, guest, 0, 11);
  settle(bench);
  logged = pop_all(bench);
  expect_scope_entry(logged, scope, logged_line, "after the clear");
  check(logged.size() == 1, "%zu entries after the clear, expected one", logged.size());
  counts[scope] = 4;
  expect_scope_counts(bench, counts, "after the clear");
  verdict("scope_error_log_full");
}

// SCOPE_RANGE lines held behind a full tracker, with a clear of their bit among them
BSS_TEST(scope_error_held_lines) {
  begin(bench, "scope_error_held_lines", 300000);
  bench.start();
  Watch watch(bench);
  LineSource lines(4300);
  const uint16_t guest = 0x0C0E;
  const int scope = 14;
  const int bad_lines = 24;
  Bank bank = steering_bank();
  rid_scope(bank, scope, kSteerTph, 0, 4, guest);
  bench.configure(bank);
  bench.memory.config.write_latency = 400;
  bench.memory.config.write_jitter = 0;

  // Memory lines that fill the tracker, then bad lines that wait in the holding register
  for (int burst = 0; burst < 9; burst++) {
    uint64_t first = lines.take();
    for (int beat = 1; beat < 16; beat++) lines.take();
    send_burst(bench, bench.port(), scoped_burst(uint8_t(burst), first, kHostRid, 0, kMemoryTag, 16));
  }
  std::vector<Sent> bad;
  for (int i = 0; i < bad_lines; i++) bad.push_back(send(bench, lines, guest, 0, uint16_t(4 + i), uint8_t(0x40 + i)));
  bench.wait_until([&] { return bench.scoreboard.accepted_lines() >= 144 + bad_lines / 2; }, 20000,
                   "half of the bad lines accepted");

  // Only an offered line sets the bit, so the clear re-arms the log for the first bad line after it, and half
  // of the bad lines are still to come
  bench.write(reg::kScopeError, 1u << scope);
  settle(bench, 60000);

  for (const Sent& line : bad) expect_route(bench, watch, line, kMemory, "held bad line");
  std::vector<ErrlogEntry> logged = pop_all(bench);
  int entries = count_cause(logged, kCauseScopeRange);
  check(entries == 2 && logged.size() == 2, "%zu log entries, %d of them SCOPE_RANGE, expected two SCOPE_RANGE entries",
        logged.size(), entries);
  if (!logged.empty())
    check(logged.front().line_addr == bad.front().line_addr, "first SCOPE_RANGE entry for line 0x%llx, expected 0x%llx",
          ull(logged.front().line_addr), ull(bad.front().line_addr));
  if (logged.size() == 2) {
    auto later = std::find_if(bad.begin() + 1, bad.end(),
                              [&](const Sent& line) { return line.line_addr == logged[1].line_addr; });
    check(later != bad.end(), "second SCOPE_RANGE entry for line 0x%llx, expected a later bad line",
          ull(logged[1].line_addr));
  }
  std::vector<uint32_t> counts(kScopes, 0);
  counts[scope] = bad_lines;
  expect_scope_counts(bench, counts, "held lines");
  check(bench.model.scope_errors().open_checks() > 0, "no SCOPE_RANGE line was decided with an open entry window");
  report().info("%d SCOPE_RANGE entries, %llu filter checks over an open entry window", entries,
                ull(bench.model.scope_errors().open_checks()));
  verdict("scope_error_held_lines");
}
