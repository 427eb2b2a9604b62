#include <algorithm>

#include "../../include/bss_regs.h"
#include "directed_support.h"
#include "read_hints_support.h"

using namespace bss;
using namespace bss::directed;
using namespace bss::hints;

// The software header gives the read hint registers where the specification puts them
BSS_TEST(read_hint_header) {
  struct Pair {
    uint32_t header;
    uint32_t spec;
    const char* name;
  };
  const Pair pairs[] = {
      {BSS_VERSION_VALUE, reg::kVersionValue, "VERSION"},
      {BSS_REG_HINT_DROPPED, reg::kHintDropped, "HINT_DROPPED"},
      {bss_reg_read_hint_count(7), reg::read_hint_count(7), "READ_HINT_COUNT[7]"},
      {bss_reg_win_dir(5), reg::win_dir(5), "WIN_DIR[5]"},
      {bss_reg_rule_dir(63), reg::rule_dir(63), "RULE_DIR[63]"},
      {BSS_MODE_READ_HINT_MASK, reg::kModeReadHint, "MODE.READ_HINT"},
      {BSS_STATUS_HINT_DRAIN_MASK, reg::kStatusHintDrain, "STATUS.HINT_DRAIN"},
      {BSS_ERRLOG_INFO_READ_MASK, reg::kErrlogInfoRead, "ERRLOG_INFO.READ"},
      {BSS_DIR_READ_MASK, reg::kDirRead, "DIR.READ"},
      {BSS_DIR_WRITE_MASK, reg::kDirWrite, "DIR.WRITE"},
  };
  for (const Pair& pair : pairs)
    directed::check(pair.header == pair.spec, "register header gives 0x%x for %s, the specification 0x%x",
                    pair.header, pair.name, pair.spec);
  bench.start();
  directed::check(bench.read(reg::kVersion) == reg::kVersionValue, "VERSION not 0x%08x", reg::kVersionValue);
  directed::check(bench.read(reg::win_dir(5)) == reg::kDirWrite, "WIN_DIR[5] not at its reset value");
  directed::check(bench.read(reg::rule_dir(63)) == reg::kDirWrite, "RULE_DIR[63] not at its reset value");
  directed::check((bench.read(reg::kMode) & reg::kModeReadHint) == 0, "MODE.READ_HINT not 0 after reset");
}

// Every action and every reason for no hint, one read at a time, with the hint checked against the words
// built here from the tag entries
BSS_TEST(read_hint_actions) {
  begin(bench, "read_hint_actions", 200000);
  bench.start();
  Bank bank = hint_bank();
  bank.tag[kBadTag] = TagEntry{kActionStashNear, false, 0, 5, kNearPartition, 0x0FF0}.encode();
  bench.configure(bank);
  bench.write_tag(kBadTag, bank.tag[kBadTag], tag_ecc::flip_bits(3, 17));
  bench.commit();
  bench.wait_unlocked();
  bench.write_tag(kBadTag, bank.tag[kBadTag], 0);
  UpstreamMaster& axi = bench.upstream();

  struct Case {
    const char* name;
    ReadRequest read;
    uint32_t hint;
    int cause;
  };
  uint64_t line = page_line(1, 5);
  ReadRequest no_tph = hint_read(3, line, 0);
  no_tph.user.tph = false;
  no_tph.user.ph = 1;
  ReadRequest absent = hint_read(3, line, 0);
  absent.user.tph = false;
  std::vector<Case> cases = {
      {"STASH_NEAR", hint_read(1, line, kNearTag), near_hint(), 0},
      {"STASH_HOME", hint_read(1, page_line(2, 9), kHomeTag, 2), home_hint(page_line(2, 9)), 0},
      {"STASH_HOME, another home slice", hint_read(2, page_line(3, 33), kHomeTag), home_hint(page_line(3, 33)), 0},
      {"forced slice", hint_read(1, line, kForcedTag), forced_hint(), 0},
      {"MEMORY", hint_read(1, line, kMemoryTag), 0, 0},
      {"TPH absent", absent, 0, 0},
      {"reserved action", hint_read(4, line, kReservedTag), 0, kCauseReservedAction},
      {"zero effective mask", hint_read(1, line, kZeroTag), 0, 0},
      {"ST out of range", hint_read(5, line, 1500), 0, kCauseStRange},
      {"PH without TPH", no_tph, 0, kCauseNoTph},
      {"uncorrectable tag word", hint_read(6, line, kBadTag), 0, kCauseTagEccUncorrectable},
  };

  size_t first = bench.memory.issued_reads().size();
  for (const Case& item : cases) {
    axi.read(item.read);
    bench.drain();
  }
  const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
  check(issued.size() == first + cases.size(), "%zu reads on the memory port, expected %zu",
        issued.size() - first, cases.size());
  for (size_t i = 0; i < cases.size() && first + i < issued.size(); i++)
    check(issued[first + i].hint == cases[i].hint, "%s: m_axi_aruser %s, expected %s", cases[i].name,
          HintWord::describe(issued[first + i].hint).c_str(), HintWord::describe(cases[i].hint).c_str());

  // Each read's error, logged with READ = 1
  std::vector<int> causes;
  for (const Case& item : cases)
    if (item.cause) causes.push_back(item.cause);
  for (int cause : causes) {
    ErrlogEntry entry = bench.pop_errlog();
    check(entry.valid && entry.read, "log entry of cause %d with READ %d", entry.cause, entry.read);
    auto found = std::find(causes.begin(), causes.end(), entry.cause);
    check(found != causes.end(), "unexpected log entry of cause %d", entry.cause);
  }

  // READ_HINT_COUNT of each partition and no dropped hint
  bench.step(16);
  check(bench.read(reg::read_hint_count(kNearPartition)) == 1, "READ_HINT_COUNT[%d] not 1", kNearPartition);
  check(bench.read(reg::read_hint_count(kHomePartition)) == 2, "READ_HINT_COUNT[%d] not 2", kHomePartition);
  check(bench.read(reg::read_hint_count(kForcedPartition)) == 1, "READ_HINT_COUNT[%d] not 1", kForcedPartition);
  check(bench.read(reg::read_hint_count(kZeroPartition)) == 0, "READ_HINT_COUNT[%d] not 0", kZeroPartition);
  check(bench.read(reg::kHintDropped) == 0, "HINT_DROPPED not 0");
  bench.write(reg::read_hint_count(kHomePartition), 0);
  check(bench.read(reg::read_hint_count(kHomePartition)) == 0, "READ_HINT_COUNT[%d] not cleared", kHomePartition);

  // With READ_HINT off no AR is classified: no hint and no log entry for bad sideband
  Bank off = bank;
  off.mode &= ~reg::kModeReadHint;
  bench.load_shadow(off);
  bench.commit();
  bench.wait_unlocked();
  first = issued.size();
  axi.read(hint_read(1, line, kNearTag));
  axi.read(no_tph);
  bench.drain();
  bench.step(16);
  for (size_t i = first; i < issued.size(); i++)
    check(issued[i].hint == 0, "READ_HINT 0: read %zu went out with %s", i - first,
          HintWord::describe(issued[i].hint).c_str());
  check((bench.read(reg::kErrlogStatus) & 0x1F) == 0, "READ_HINT 0: a read raised a log entry");
  check((bench.read(reg::kActiveMode) & reg::kModeReadHint) == 0, "ACTIVE_MODE.READ_HINT not 0");
  verdict("read_hint_actions");
}

// READ and WRITE enables of rules and windows, and a scoped read in TPH mode against its TAG_SIZE
BSS_TEST(read_hint_directions) {
  begin(bench, "read_hint_directions", 200000);
  bench.start();
  UpstreamMaster& axi = bench.upstream();
  const uint8_t kId = 0x21;
  const uint8_t kBothId = 0x22;
  const uint8_t kMissId = 0x23;

  // RULE mode: rule 0 only for writes, rule 1 only for reads, rule 2 for both
  Bank bank = hint_bank();
  bank.mode = (bank.mode & ~3u) | kSteerRule;
  LineKey value, mask;
  mask.awid = 0xFF;
  value.awid = kId;
  set_rule(bank, 0, value, mask, kNearTag);
  set_rule(bank, 1, value, mask, kHomeTag);
  bank.rule_dir[1] = reg::kDirRead;
  value.awid = kBothId;
  set_rule(bank, 2, value, mask, kForcedTag);
  bank.rule_dir[2] = reg::kDirRead | reg::kDirWrite;
  bench.configure(bank);
  check(bench.read(reg::rule_dir(1)) == reg::kDirRead, "RULE_DIR[1] reads back wrong");
  check(bench.read(reg::rule_dir(5)) == reg::kDirWrite, "RULE_DIR[5] not at its reset value");

  uint64_t line = page_line(4, 7);
  size_t first = bench.memory.issued_reads().size();
  ReadRequest read = hint_read(kId, line, 0);
  axi.read(read);
  read.arid = kBothId;
  axi.read(read);
  read.arid = kMissId;
  axi.read(read);
  bench.drain();
  uint64_t write_serial = axi.next_serial();
  axi.write(line_burst(kId, page_line(5, 1), 0));
  uint64_t both_serial = axi.next_serial();
  axi.write(line_burst(kBothId, page_line(5, 2), 0));
  bench.drain();
  const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
  uint32_t expected[3] = {home_hint(line), forced_hint(), 0};
  const char* names[3] = {"read-only rule", "rule for both", "rule miss"};
  for (size_t i = 0; i < 3 && first + i < issued.size(); i++)
    check(issued[first + i].hint == expected[i], "RULE mode, %s: %s, expected %s", names[i],
          HintWord::describe(issued[first + i].hint).c_str(), HintWord::describe(expected[i]).c_str());
  check(history(bench, write_serial).channel == 5, "write-only rule: the write landed on channel %d, not slice 5",
        history(bench, write_serial).channel);
  check(history(bench, both_serial).channel == 9, "rule for both: the write landed on channel %d, not slice 9",
        history(bench, both_serial).channel);

  // WINDOW mode: window 0 only for writes and window 1 only for reads, over the same lines
  bank.mode = (bank.mode & ~3u) | kSteerWindow;
  uint64_t base = page_line(6, 0);
  for (int w = 0; w < 2; w++) {
    bank.win_base_lo[w] = uint32_t(base);
    bank.win_base_hi[w] = uint32_t(base >> 32);
    bank.win_limit_lo[w] = uint32_t(base + 63);
    bank.win_limit_hi[w] = uint32_t((base + 63) >> 32);
    bank.win_ctrl[w] = 0x80000000u | uint32_t(w == 0 ? kNearTag : kHomeTag);
  }
  bank.win_dir[1] = reg::kDirRead;
  bench.load_shadow(bank);
  bench.commit();
  bench.wait_unlocked();
  check(bench.read(reg::win_dir(1)) == reg::kDirWrite, "WIN_DIR[1] of the new shadow bank not at its reset value");
  first = issued.size();
  axi.read(hint_read(1, base + 3, 0));
  axi.read(hint_read(1, page_line(7, 3), 0));
  bench.drain();
  write_serial = axi.next_serial();
  axi.write(line_burst(1, base + 4, 0));
  bench.drain();
  if (issued.size() >= first + 2) {
    check(issued[first].hint == home_hint(base + 3), "WINDOW mode, read-only window: %s, expected %s",
          HintWord::describe(issued[first].hint).c_str(), HintWord::describe(home_hint(base + 3)).c_str());
    check(issued[first + 1].hint == 0, "WINDOW mode, no window: %s", HintWord::describe(issued[first + 1].hint).c_str());
  }
  check(history(bench, write_serial).channel == 5, "write-only window: the write landed on channel %d, not slice 5",
        history(bench, write_serial).channel);

  // A scoped read in TPH mode: ST below TAG_SIZE indexes from TAG_BASE, ST at or above it is SCOPE_RANGE
  const uint16_t kScopedRid = 0x0777;
  bank.mode = (bank.mode & ~3u) | kSteerRule;
  bank.set_scope(0, true, kSteerTph, 100, 8, kScopedRid, 0xFFFF, 0, 0);
  bank.tag[102] = TagEntry{kActionStashNear, false, 0, 12, 7, 0xF000}.encode();
  bench.load_shadow(bank);
  bench.commit();
  bench.wait_unlocked();
  first = issued.size();
  ReadRequest scoped = hint_read(1, line, 2);
  scoped.user.rid = kScopedRid;
  axi.read(scoped);
  scoped.user.st = 8;
  axi.read(scoped);
  bench.drain();
  if (issued.size() >= first + 2) {
    uint32_t hint = HintWord::make(false, 12, 7, 0xF000);
    check(issued[first].hint == hint, "scoped TPH read, ST 2: %s, expected %s",
          HintWord::describe(issued[first].hint).c_str(), HintWord::describe(hint).c_str());
    check(issued[first + 1].hint == 0, "scoped TPH read, ST 8 with TAG_SIZE 8: %s",
          HintWord::describe(issued[first + 1].hint).c_str());
  }
  ErrlogEntry entry = bench.pop_errlog();
  check(entry.valid && entry.cause == kCauseScopeRange && entry.read && entry.source == kScopedRid,
        "SCOPE_RANGE read: log entry valid %d cause %d READ %d source 0x%04x", entry.valid, entry.cause, entry.read,
        entry.source);
  bench.step(16);
  check(bench.read(reg::scope_error_count(0)) == 1, "SCOPE_ERROR_COUNT[0] not 1 after the read");
  verdict("read_hint_directions");
}

// A commit that turns READ_HINT off while ARs accepted with it on still wait for C0: each such AR is
// decided with its own epoch's bank, so the ones that enter C0 after the flip get no hint and raise nothing
BSS_TEST(read_hint_disabled_epoch) {
  begin(bench, "read_hint_disabled_epoch", 200000);
  bench.start();
  Bank bank = hint_bank();
  bench.configure(bank);
  Bank off = bank;
  off.mode &= ~reg::kModeReadHint;
  bench.load_shadow(off);

  // Sixteen ARs on the two ports enter C0 one per cycle, so the later ones wait behind the commit
  size_t first = bench.memory.issued_reads().size();
  for (int i = 0; i < 8; i++)
    for (int p = 0; p < kPorts; p++) bench.axi[size_t(p)].read(hint_read(1, page_line(4 + p, 2 * i), kNearTag));
  bench.step(6);
  bench.commit();
  bench.drain();
  bench.step(16);

  const std::vector<MemoryRead>& issued = bench.memory.issued_reads();
  check(issued.size() == first + 16, "%zu reads on the memory port, expected 16", issued.size() - first);
  size_t hinted = 0;
  for (size_t i = first; i < issued.size(); i++) {
    if (issued[i].hint == 0) continue;
    hinted++;
    check(issued[i].hint == near_hint(), "read %zu went out with %s, expected %s or none", i - first,
          HintWord::describe(issued[i].hint).c_str(), HintWord::describe(near_hint()).c_str());
  }
  check(hinted < 16, "every read was hinted, so none was decided with the bank the commit turned off");
  check((bench.read(reg::kErrlogStatus) & 0x1F) == 0, "a read raised a log entry");
  verdict("read_hint_disabled_epoch");
}
