#include <algorithm>
#include <vector>

#include "directed_support.h"
#include "ram_faults.h"

using namespace bss;
using namespace bss::directed;
namespace secded = bss::directed::tag_ecc;

namespace {

// LINES
// Every directed line gets an address of its own
struct LineSource {
  int next = 0;
  uint64_t take() {
    int number = next++;
    return page_line(0x100 + number / 64, number % 64);
  }
};

struct SentLine {
  uint64_t serial;
  uint64_t line_addr;
  int tag;
};

SentLine send_line(Bench& bench, LineSource& lines, int tag, uint8_t awid = 7) {
  SentLine sent{bench.upstream().next_serial(), lines.take(), tag};
  bench.send(line_burst(awid, sent.line_addr, tag));
  return sent;
}

// Slice of a stash entry with the reset cluster map, which maps cluster c to slice c
int entry_slice(uint32_t word, uint64_t line_addr) {
  TagEntry entry = TagEntry::decode(word);
  if (entry.forced_valid) return entry.forced_slice;
  return entry.action == kActionStashNear ? entry.cluster : home_slice(line_addr);
}

bool entry_stashes(uint32_t word) {
  int action = TagEntry::decode(word).action;
  return action == kActionStashNear || action == kActionStashHome;
}

// The line's route for the word it found: a stash as the entry says, or memory. Partitions must have
// every way and ample credit.
void expect_route(Bench& bench, Watch& watch, const SentLine& line, uint32_t entry, secded::Word state,
                  const char* what) {
  const LineRecord& record = history(bench, line.serial);
  if (state == secded::Word::kUncorrectable || !entry_stashes(entry) || uint16_t(entry) == 0) {
    check(record.first_channel == kMemoryChannel && record.channel == kMemoryChannel,
          "%s: line 0x%llx (tag %d) went to channel %d, expected memory", what, (unsigned long long)line.line_addr,
          line.tag, record.first_channel);
    return;
  }
  TagEntry decoded = TagEntry::decode(entry);
  int slice = entry_slice(entry, line.line_addr);
  check(record.first_channel == slice, "%s: line 0x%llx (tag %d) went to channel %d, expected slice %d", what,
        (unsigned long long)line.line_addr, line.tag, record.first_channel, slice);
  int index = watch.last_request(slice, line.line_addr);
  check(index >= 0, "%s: no request for line 0x%llx seen on slice %d", what, (unsigned long long)line.line_addr, slice);
  if (index < 0) return;
  const Watch::SliceRequest& request = watch.requests[slice][size_t(index)];
  check(request.partition == decoded.partition && request.way_mask == decoded.way_mask,
        "%s: line 0x%llx on slice %d with partition %d and ways 0x%04x, expected %d and 0x%04x", what,
        (unsigned long long)line.line_addr, slice, request.partition, request.way_mask, decoded.partition,
        decoded.way_mask);
}

// A stash entry in which a flip of the given bit would show in the request. Entries for the cluster bits have
// no forced slice, and the others force a slice other than their cluster's.
uint32_t visible_entry(Random& rng, int bit) {
  TagEntry entry;
  entry.action = kActionStashNear;
  entry.forced_valid = !(bit >= 21 && bit <= 24);
  entry.forced_slice = int(rng.range(0, kSlices - 1));
  entry.cluster = (entry.forced_slice + int(rng.range(1, kSlices - 1))) % kSlices;
  entry.partition = int(rng.range(1, kPartitions - 1));
  entry.way_mask = uint16_t(rng.range(1, 0xFFFF));
  return entry.encode();
}

// Two distinct bits of the code: data and data, data and check, or check and check
uint64_t two_bits(Random& rng, int kind) {
  int first = kind == 2 ? int(rng.range(32, 38)) : int(rng.range(0, 31));
  int second = first;
  while (second == first) second = kind == 0 ? int(rng.range(0, 31)) : int(rng.range(32, 38));
  return secded::flip_bits(first, second);
}

uint64_t one_bit(Random& rng) { return secded::flip_bit(int(rng.range(0, secded::kWordBits - 1))); }

void wait_commit_done(Bench& bench) {
  bench.wait_until([&] { return (bench.read(reg::kIrqStatus) & reg::kIrqCommitDone) != 0; }, 4000, "COMMIT_DONE");
  bench.write(reg::kIrqStatus, reg::kIrqCommitDone);
}

// Commits the shadow bank and waits for the old bank's release; returns the new active bank
int commit_and_wait(Bench& bench) {
  bench.commit();
  bench.wait_unlocked();
  return bench.model.active_bank();
}

int shadow_bank(Bench& bench) { return bench.model.active_bank() ^ 1; }

// Cycles from a line's W handshake by which the ECC registers show its error
constexpr uint64_t kShowLimit = 12;

void expect_no_ecc_log(const std::vector<secded::Logged>& entries, const char* what) {
  check(secded::count_cause(entries, secded::kCause) == 0, "%s: %d TAG_ECC_UNCORRECTABLE entries, expected none",
        what, secded::count_cause(entries, secded::kCause));
}

// The one uncorrectable entry that a line must have logged
void expect_ecc_log(const std::vector<secded::Logged>& entries, int bank, int index, const SentLine& line,
                    const char* what) {
  int found = 0;
  for (const secded::Logged& entry : entries) {
    if (entry.cause != secded::kCause) continue;
    found++;
    check(entry.tag == secded::errlog_tag(bank, index) && entry.source == kRid && entry.line_addr == line.line_addr,
          "%s: TAG_ECC_UNCORRECTABLE with ERRLOG_TAG 0x%05x, RID 0x%04x, line 0x%llx; expected 0x%05x, 0x%04x, "
          "0x%llx",
          what, entry.tag, entry.source, (unsigned long long)entry.line_addr, secded::errlog_tag(bank, index), kRid,
          (unsigned long long)line.line_addr);
  }
  check(found == 1, "%s: %d TAG_ECC_UNCORRECTABLE entries, expected one", what, found);
}

}  // namespace

// A corrected and an uncorrectable word in the active bank, repaired in three steps across two commits
BSS_TEST(ecc_repair) {
  begin(bench, "ecc_repair", 400000);
  secded::check_code();
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  secded::Status status;
  const int good_tag = slice_tag(5);
  const int bad_tag = slice_tag(6);
  const uint32_t good_entry = stash_entry(5, 1);
  const uint32_t bad_entry = stash_entry(6, 1);

  // One line to each entry; the words found decide the routes, counts, status and log
  auto probe = [&](secded::Word good_state, secded::Word bad_state, const char* what) {
    SentLine good = send_line(bench, lines, good_tag);
    SentLine bad = send_line(bench, lines, bad_tag);
    settle(bench);
    int bank = bench.model.active_bank();
    expect_route(bench, watch, good, good_entry, good_state, what);
    expect_route(bench, watch, bad, bad_entry, bad_state, what);
    uint64_t corrected = (good_state == secded::Word::kCorrected) + (bad_state == secded::Word::kCorrected);
    uint64_t failed = (good_state == secded::Word::kUncorrectable) + (bad_state == secded::Word::kUncorrectable);
    if (good_state == secded::Word::kCorrected) status.correct(bank, good_tag);
    if (bad_state == secded::Word::kUncorrectable) status.fail(bank, bad_tag);
    secded::expect_counts(bench, corrected, failed, what);
    secded::expect_status(bench, status, what);
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    if (failed)
      expect_ecc_log(logged, bank, bad_tag, bad, what);
    else
      expect_no_ecc_log(logged, what);
    secded::clear(bench, status);
  };

  // Bad words planted in the shadow and made active
  auto plant_bad = [&] {
    secded::plant(bench, good_tag, good_entry, one_bit(bench.rng));
    secded::plant(bench, bad_tag, bad_entry, two_bits(bench.rng, int(bench.rng.range(0, 2))));
  };
  auto plant_clean = [&] {
    secded::plant(bench, good_tag, good_entry, 0);
    secded::plant(bench, bad_tag, bad_entry, 0);
  };

  plant_bad();
  commit_and_wait(bench);
  probe(secded::Word::kCorrected, secded::Word::kUncorrectable, "bad words active");

  // Repair: shadow write, commit, and after COMMIT_DONE the same write in the new shadow
  plant_clean();
  bench.commit();
  wait_commit_done(bench);
  probe(secded::Word::kClean, secded::Word::kClean, "after the repair commit");
  plant_clean();
  commit_and_wait(bench);
  probe(secded::Word::kClean, secded::Word::kClean, "repaired bank active again");
  commit_and_wait(bench);
  probe(secded::Word::kClean, secded::Word::kClean, "both banks after the repair");

  // Without the third step the bad words come back at the next commit
  plant_bad();
  commit_and_wait(bench);
  probe(secded::Word::kCorrected, secded::Word::kUncorrectable, "bad words active, second time");
  plant_clean();
  bench.commit();
  wait_commit_done(bench);
  probe(secded::Word::kClean, secded::Word::kClean, "after a repair commit without the third step");
  commit_and_wait(bench);
  probe(secded::Word::kCorrected, secded::Word::kUncorrectable, "bad words back without the third step");
  verdict("ecc_repair");
}

// A two-bit error in an entry that every line uses, with a slice protocol error during it
BSS_TEST(ecc_hot_entry_slice_error) {
  begin(bench, "ecc_hot_entry_slice_error", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  const int hot = slice_tag(3);
  const uint32_t entry = stash_entry(3, 1);
  const int error_slice = 2;
  const int total = 300;

  secded::plant(bench, hot, entry, two_bits(bench.rng, int(bench.rng.range(0, 2))));
  int bank = commit_and_wait(bench);

  // Lines to the hot entry, and a response with nothing outstanding a third of the way in
  std::vector<SentLine> sent;
  for (int i = 0; i < total; i++) sent.push_back(send_line(bench, lines, hot, uint8_t(i)));
  uint64_t before = bench.scoreboard.accepted_lines();
  bench.wait_until([&] { return bench.scoreboard.accepted_lines() >= before + total / 3; }, 5000,
                   "a third of the hot lines accepted");
  bench.slices.slice[error_slice].inject(SliceFault::kRspIdle);
  settle(bench);

  for (const SentLine& line : sent)
    expect_route(bench, watch, line, entry, secded::Word::kUncorrectable, "hot uncorrectable entry");
  secded::Status status;
  status.fail(bank, hot);
  secded::expect_status(bench, status, "hot uncorrectable entry");
  secded::expect_counts(bench, 0, total, "hot uncorrectable entry");
  for (int p = 0; p < kPartitions; p++) {
    check(bench.read(reg::stash_count(p)) == 0, "STASH_COUNT[%d] not 0 after uncorrectable lines", p);
    check(bench.read(reg::fallback_count(p)) == 0, "FALLBACK_COUNT[%d] not 0 after uncorrectable lines", p);
  }

  // One log entry for the entry, from the first line, and the slice error beside it
  uint32_t lost = bench.read(reg::kErrlogStatus) >> 16;
  check(lost == 0, "ERRLOG_STATUS.LOST %u, expected 0", lost);
  std::vector<secded::Logged> logged = secded::pop_all(bench);
  expect_ecc_log(logged, bank, hot, sent.front(), "hot uncorrectable entry");
  int slice_errors = 0;
  for (const secded::Logged& item : logged) {
    if (item.cause != kCauseRspIdle) continue;
    slice_errors++;
    check((item.source & 0xF) == error_slice && item.line_addr == 0,
          "SLICE_RSP_IDLE with source 0x%04x and line 0x%llx, expected slice %d and line 0", item.source,
          (unsigned long long)item.line_addr, error_slice);
  }
  check(slice_errors == 1, "%d SLICE_RSP_IDLE entries, expected one", slice_errors);
  check(logged.size() == 2, "%zu error log entries, expected two", logged.size());
  verdict("ecc_hot_entry_slice_error");
}

// Flipped words that lines without a tag entry would address raise nothing
BSS_TEST(ecc_miss_no_event) {
  begin(bench, "ecc_miss_no_event", 400000);
  bench.start();
  Watch watch(bench);
  LineSource lines;
  const int last_used = slice_tag(9);  // hit just before the misses
  const int malformed_target = 44;     // ST of malformed lines, and the tag of rules and windows they hit
  const int invalid_rule_tag = 41;
  const int invalid_window_tag = 43;
  const uint16_t range_st = uint16_t(kTags + malformed_target);

  // Rules and windows: rule 0 and window 0 give last_used, rule 1 and window 1 the malformed target,
  // and an invalid rule and window cover everything else
  Bank bank = steering_bank();
  LineKey value;
  LineKey mask;
  mask.awid = 0xFF;
  value.awid = 0x40;
  set_rule(bank, 0, value, mask, last_used);
  value.awid = 0x44;
  set_rule(bank, 1, value, mask, malformed_target);
  bank.rule_ctrl[2] = uint32_t(invalid_rule_tag);
  const uint64_t hit_page = 0x40;
  const uint64_t target_page = 0x44;
  auto set_window = [&](int w, uint64_t base, uint64_t limit, uint32_t control) {
    bank.win_base_lo[w] = uint32_t(base);
    bank.win_base_hi[w] = uint32_t(base >> 32) & 0x3FF;
    bank.win_limit_lo[w] = uint32_t(limit);
    bank.win_limit_hi[w] = uint32_t(limit >> 32) & 0x3FF;
    bank.win_ctrl[w] = control;
  };
  set_window(0, page_line(hit_page, 0), page_line(hit_page, 63), 0x80000000u | uint32_t(last_used));
  set_window(1, page_line(target_page, 0), page_line(target_page, 63), 0x80000000u | uint32_t(malformed_target));
  set_window(2, 0, kLineAddrMask, uint32_t(invalid_window_tag));
  bench.configure(bank);
  bench.write(reg::kIrqEnable, secded::kIrqCorrected | secded::kIrqUncorrectable);

  // The same flips in both banks
  struct Flip {
    int index;
    int bits;
  };
  const std::vector<Flip> flips = {{0, 2}, {kTags - 1, 1}, {last_used, 2}, {malformed_target, 2},
                                   {invalid_rule_tag, 2}, {invalid_window_tag, 1}};
  for (int round = 0; round < 2; round++) {
    for (const Flip& flip : flips) {
      uint32_t entry = stash_entry(flip.index % kSlices, 1);
      uint64_t word_flip = flip.bits == 1 ? one_bit(bench.rng) : two_bits(bench.rng, flip.index % 3);
      secded::plant(bench, flip.index, entry, word_flip);
    }
    commit_and_wait(bench);
  }

  auto tph_line = [&](bool tph, uint16_t st, uint8_t ph, uint8_t awid, uint64_t line_addr) {
    SentLine sent{bench.upstream().next_serial(), line_addr, st};
    BurstRequest burst = line_burst(awid, line_addr, st);
    burst.user.tph = tph;
    burst.user.ph = ph;
    bench.send(burst);
    return sent;
  };

  // Lines of one mode: an optional hit on the flipped last_used word, then lines that use no entry
  secded::Status status;
  auto batch = [&](int steer, bool hit, const char* what) {
    std::vector<SentLine> misses;
    SentLine first{};
    if (hit) {
      if (steer == kSteerTph) first = tph_line(true, uint16_t(last_used), 0, 7, lines.take());
      if (steer == kSteerRule) first = tph_line(true, 3, 0, 0x40, lines.take());
      if (steer == kSteerWindow) first = tph_line(true, 3, 0, 7, page_line(hit_page, int(lines.take() & 63)));
    }
    misses.push_back(tph_line(false, 0, 0, 7, lines.take()));                      // TPH = 0, index 0
    misses.push_back(tph_line(false, uint16_t(malformed_target), 0, 0x44, lines.take()));  // NO_TPH
    misses.push_back(tph_line(false, 0, 2, 0x44, page_line(target_page, int(lines.take() & 63))));  // NO_TPH on PH
    if (steer == kSteerTph) {
      misses.push_back(tph_line(true, range_st, 0, 7, lines.take()));  // ST_RANGE
      misses.push_back(tph_line(true, 0xFFFF, 0, 7, lines.take()));   // ST_RANGE at the last index
    }
    if (steer == kSteerRule) misses.push_back(tph_line(true, uint16_t(last_used), 0, 0x50, lines.take()));
    if (steer == kSteerWindow) misses.push_back(tph_line(true, uint16_t(last_used), 0, 7, lines.take()));
    if (steer == kSteerOff) {
      misses.push_back(tph_line(true, uint16_t(last_used), 0, 0x40, page_line(hit_page, 1)));
      misses.push_back(tph_line(true, 0, 0, 0x44, lines.take()));
      misses.push_back(tph_line(true, uint16_t(kTags - 1), 0, 7, lines.take()));
    }
    size_t rises = watch.irq_rises.size();
    settle(bench);
    int active = bench.model.active_bank();
    for (const SentLine& line : misses) expect_route(bench, watch, line, 0, secded::Word::kClean, what);
    if (hit) {
      expect_route(bench, watch, first, 0, secded::Word::kUncorrectable, what);
      status.fail(active, last_used);
    }
    secded::expect_counts(bench, 0, hit ? 1 : 0, what);
    secded::expect_status(bench, status, what);
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    if (hit) {
      expect_ecc_log(logged, active, last_used, first, what);
    } else {
      expect_no_ecc_log(logged, what);
      check(watch.irq_rises.size() == rises, "%s: irq rose with only ECC interrupts enabled", what);
      uint32_t irq_status = bench.read(reg::kIrqStatus);
      check((irq_status & (secded::kIrqCorrected | secded::kIrqUncorrectable)) == 0,
            "%s: IRQ_STATUS 0x%x shows an ECC cause", what, irq_status);
    }
    secded::clear(bench, status);
  };

  static const char* const names[] = {"TPH mode", "RULE mode", "WINDOW mode", "OFF mode"};
  for (int steer = kSteerTph; steer <= kSteerOff; steer++) {
    bench.wait_unlocked();
    bench.write(reg::kMode, uint32_t(steer));
    commit_and_wait(bench);
    if (steer != kSteerOff) batch(steer, true, names[steer]);
    batch(steer, false, names[steer]);
    batch(steer, false, names[steer]);
  }
  verdict("ecc_miss_no_event");
}

// A one-bit flip at each codeword position, in both banks
BSS_TEST(ecc_single_bit_all) {
  begin(bench, "ecc_single_bit_all", 600000);
  secded::check_code();
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  secded::Status status;
  const int first_index = 100;

  for (int round = 0; round < 2; round++) {
    std::vector<uint32_t> entries;
    for (int bit = 0; bit < secded::kWordBits; bit++) {
      entries.push_back(visible_entry(bench.rng, bit));
      secded::plant(bench, first_index + bit, entries.back(), secded::flip_bit(bit));
    }
    int bank = commit_and_wait(bench);

    uint64_t corrected = 0;
    for (int bit = 0; bit < secded::kWordBits; bit++) {
      int index = first_index + bit;
      SentLine line = send_line(bench, lines, index, uint8_t(bit));
      char what[64];
      std::snprintf(what, sizeof(what), "bank %d, bit %d flipped", bank, bit);

      // The status and the count show the error 12 cycles after the W handshake
      uint64_t before = bench.scoreboard.accepted_lines();
      bench.wait_until([&] { return bench.scoreboard.accepted_lines() > before; }, 400, "line accepted");
      uint64_t shown = history(bench, line.serial).accept_cycle + kShowLimit;
      status.correct(bank, index);
      corrected++;
      if (bit & 1) {
        uint32_t seen = access_at(bench, shown, false, secded::kStatus, 0).data;
        check(seen == status.pack(), "%s: ECC_STATUS 0x%08x %llu cycles after the handshake, expected 0x%08x", what,
              seen, (unsigned long long)kShowLimit, status.pack());
      } else {
        uint32_t seen = access_at(bench, shown, false, secded::kCorrectedCount, 0).data;
        check(seen == corrected, "%s: ECC_CORRECTED %u %llu cycles after the handshake, expected %llu", what, seen,
              (unsigned long long)kShowLimit, (unsigned long long)corrected);
      }
      settle(bench);
      expect_route(bench, watch, line, entries[size_t(bit)], secded::Word::kCorrected, what);
      secded::expect_status(bench, status, what);
      secded::expect_counts(bench, corrected, 0, what);
    }
    expect_no_ecc_log(secded::pop_all(bench), "single-bit flips");
    secded::clear(bench, status);
  }
  verdict("ecc_single_bit_all");
}

// The uncorrectable entry against a slice error in the same cycle, and against a full log
BSS_TEST(ecc_log_priority) {
  begin(bench, "ecc_log_priority", 400000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  const int error_slice = 6;
  const int first_index = 500;
  const int offsets = 20;
  for (int d = 0; d < offsets; d++)
    secded::plant(bench, first_index + d, stash_entry(error_slice, 1), two_bits(bench.rng, d % 3));
  int bank = commit_and_wait(bench);

  // The slice error arises one cycle later on each round, so exactly one round can meet the entry's cycle.
  // UNCORRECTABLE is cleared first, because a held flag keeps every later entry out of the log.
  int collisions = 0;
  for (int d = 0; d < offsets; d++) {
    int index = first_index + d;
    bench.write(secded::kStatus, 2);
    bench.step(secded::kStatusWindow + 1);
    SentLine line = send_line(bench, lines, index);
    uint64_t before = bench.scoreboard.accepted_lines();
    bench.wait_until([&] { return bench.scoreboard.accepted_lines() > before; }, 400, "line accepted");
    uint64_t accepted = history(bench, line.serial).accept_cycle;
    watch.at(accepted + 2 + uint64_t(d), [&] { bench.slices.slice[error_slice].inject(SliceFault::kRspIdle); });
    settle(bench);
    uint32_t lost = bench.read(reg::kErrlogStatus) >> 16;
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    check(logged.size() + lost == 2, "offset %d: %zu entries logged and %u lost, expected two errors", d,
          logged.size(), lost);
    if (lost == 1 && logged.size() == 1) {
      collisions++;
      report().info("offset %d: both errors in one cycle, cause %d logged", d, logged[0].cause);
      check(logged[0].cause == secded::kCause && logged[0].tag == secded::errlog_tag(bank, index),
            "offset %d: cause %d logged over the other error of its cycle, expected the uncorrectable entry", d,
            logged[0].cause);
    } else {
      expect_ecc_log(logged, bank, index, line, "separate cycles");
    }
    bench.errlog_lost();
  }
  report().info("%d of %d offsets put both errors in one cycle", collisions, offsets);
  check(collisions == 1, "%d offsets put both errors in one cycle, expected exactly one", collisions);

  // An uncorrectable error that finds the log full is lost, and the flag it sets keeps later lines out of it
  const int full_index = first_index;
  secded::Status status;
  secded::clear(bench, status);
  for (int i = 0; i < kErrlogDepth; i++) {
    BurstRequest burst = line_burst(uint8_t(i), lines.take(), 0);
    burst.user.tph = false;
    burst.user.st = 5;
    bench.send(burst);
  }
  settle(bench);
  send_line(bench, lines, full_index);
  settle(bench);
  uint32_t errlog_status = bench.read(reg::kErrlogStatus);
  check((errlog_status & 0x1F) == kErrlogDepth && (errlog_status >> 16) == 1,
        "ERRLOG_STATUS 0x%08x after an uncorrectable error on a full log, expected LEVEL 16 and LOST 1",
        errlog_status);
  bench.errlog_lost();
  std::vector<secded::Logged> logged = secded::pop_all(bench);
  expect_no_ecc_log(logged, "full log");
  send_line(bench, lines, full_index);
  settle(bench);
  expect_no_ecc_log(secded::pop_all(bench), "held entry after the log emptied");
  status.fail(bank, full_index);
  secded::expect_status(bench, status, "uncorrectable error on a full log");
  secded::expect_counts(bench, 0, 2, "uncorrectable error on a full log");
  verdict("ecc_log_priority");
}

// The log check of a line against clears and APB reads around its C3 and C4, nine cycles off and exactly
BSS_TEST(ecc_status_window) {
  begin(bench, "ecc_status_window", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  const int bad = slice_tag(10);
  const int good = slice_tag(11);
  const int shadow_bad = 600;
  const int shadow_good = 601;
  secded::plant(bench, bad, stash_entry(10, 1), two_bits(bench.rng, int(bench.rng.range(0, 2))));
  secded::plant(bench, good, stash_entry(11, 1), one_bit(bench.rng));
  int bank = commit_and_wait(bench);
  secded::plant(bench, shadow_bad, stash_entry(1, 1), two_bits(bench.rng, int(bench.rng.range(0, 2))));
  secded::plant(bench, shadow_good, stash_entry(1, 1), one_bit(bench.rng));
  SentLine first = send_line(bench, lines, bad);
  settle(bench);
  expect_ecc_log(secded::pop_all(bench), bank, bad, first, "first line");
  uint64_t failed = 1;

  auto accepted = [&](const SentLine& line) {
    bench.wait_until([&] { return bench.scoreboard.record(line.serial) != nullptr; }, 400, "line accepted");
    return history(bench, line.serial).accept_cycle;
  };
  for (int round = 0; round < 4; round++) {
    // Nine cycles before the handshake: seen, so the line is logged again
    ApbResult clear = bench.write(secded::kStatus, 2);
    step_to(bench, clear.cycle + secded::kStatusWindow);
    SentLine line = send_line(bench, lines, bad);
    uint64_t handshake = accepted(line);
    report().info("round %d: clear %llu cycles before the handshake", round,
                  (unsigned long long)(handshake - clear.cycle));
    check(handshake >= clear.cycle + secded::kStatusWindow, "line accepted %llu cycles after the clear",
          (unsigned long long)(handshake - clear.cycle));
    settle(bench);
    expect_ecc_log(secded::pop_all(bench), bank, bad, line, "clear nine cycles before the handshake");
    failed++;

    // Nine cycles after the handshake: never seen, so the held flag keeps the line out of the log
    SentLine late = send_line(bench, lines, bad);
    handshake = accepted(late);
    ApbResult after = access_at(bench, handshake + secded::kStatusWindow, true, secded::kStatus, 2);
    check(after.cycle == handshake + secded::kStatusWindow, "clear in cycle %llu, not nine cycles after %llu",
          (unsigned long long)after.cycle, (unsigned long long)handshake);
    settle(bench);
    expect_no_ecc_log(secded::pop_all(bench), "clear nine cycles after the handshake");
    failed++;
    expect_route(bench, watch, line, 0, secded::Word::kUncorrectable, "window");
    expect_route(bench, watch, late, 0, secded::Word::kUncorrectable, "window");
  }

  // A line accepted in cycle h checks the status left by the end of h+3 and updates it at the end of h+4,
  // where its set wins over a clear and its bank and index over an APB read's. An access is placed by the cycle
  // it completes in, which is when a tag read updates the status.
  secded::Status status;
  status.fail(bank, bad);
  auto line_with_access = [&](int tag, uint64_t offset, bool write, uint16_t addr, uint32_t data) {
    SentLine line = send_line(bench, lines, tag);
    uint64_t handshake = accepted(line);
    ApbResult result = complete_at(bench, handshake + offset, write, addr, data);
    check(result.cycle == handshake + offset, "access completed in cycle %llu, not %llu cycles after the handshake "
          "%llu", (unsigned long long)result.cycle, (unsigned long long)offset, (unsigned long long)handshake);
    settle(bench);
    return line;
  };
  const int shadow = bank ^ 1;
  char what[96];
  SentLine primer = send_line(bench, lines, bad);
  settle(bench);
  failed++;
  expect_ecc_log(secded::pop_all(bench), bank, bad, primer, "line after the last late clear");
  secded::expect_status(bench, status, "line after the last late clear");
  for (uint64_t offset : {3, 4}) {
    SentLine line = line_with_access(bad, offset, true, secded::kStatus, 2);
    failed++;
    std::snprintf(what, sizeof(what), "UNCORRECTABLE cleared %llu cycles after the handshake",
                  (unsigned long long)offset);
    if (offset == 3)
      expect_ecc_log(secded::pop_all(bench), bank, bad, line, what);
    else
      expect_no_ecc_log(secded::pop_all(bench), what);
    secded::expect_status(bench, status, what);
  }
  // With the flag cleared, an uncorrectable shadow read sets it and holds back the line whose check sees it
  for (uint64_t offset : {3, 4, 5}) {
    bench.write(secded::kStatus, 2);
    bench.step(secded::kStatusWindow + 1);
    SentLine line = line_with_access(bad, offset, false, reg::tag_entry(shadow_bad), 0);
    failed++;
    std::snprintf(what, sizeof(what), "uncorrectable shadow read %llu cycles after the handshake",
                  (unsigned long long)offset);
    if (offset == 3)
      expect_no_ecc_log(secded::pop_all(bench), what);
    else
      expect_ecc_log(secded::pop_all(bench), bank, bad, line, what);
    if (offset == 5)
      status.fail(shadow, shadow_bad);
    else
      status.fail(bank, bad);
    secded::expect_status(bench, status, what);
  }
  uint64_t corrected = 0;
  for (uint64_t offset : {4, 5}) {
    line_with_access(good, offset, false, reg::tag_entry(shadow_good), 0);
    corrected++;
    std::snprintf(what, sizeof(what), "corrected shadow read %llu cycles after the handshake",
                  (unsigned long long)offset);
    if (offset == 5)
      status.correct(shadow, shadow_good);
    else
      status.correct(bank, good);
    secded::expect_status(bench, status, what);
  }
  secded::expect_counts(bench, corrected, failed, "window");
  verdict("ecc_status_window");
}

// Three or more flipped bits in words that lines use: the decode rule decides, so some lines take another entry
BSS_TEST(ecc_multi_bit) {
  begin(bench, "ecc_multi_bit", 400000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  secded::Status status;
  const int first_index = 400;
  const int words = 32;

  std::vector<uint32_t> written;
  std::vector<uint64_t> masks;
  for (int i = 0; i < words; i++) {
    int weight = i < words / 2 ? 3 : int(bench.rng.range(4, secded::kWordBits));
    uint64_t mask = 0;
    while (__builtin_popcountll(mask) < weight)
      mask |= secded::flip_bit(int(bench.rng.range(0, secded::kWordBits - 1)));
    written.push_back(uint32_t(bench.rng.next()));
    masks.push_back(mask);
    secded::plant(bench, first_index + i, written.back(), mask);
  }
  int bank = commit_and_wait(bench);

  uint64_t corrected = 0;
  uint64_t failed = 0;
  for (int i = 0; i < words; i++) {
    int index = first_index + i;
    secded::Decoded decoded = secded::decode(secded::codeword(written[size_t(i)]) ^ masks[size_t(i)]);
    SentLine line = send_line(bench, lines, index, uint8_t(i));
    settle(bench);
    char what[80];
    std::snprintf(what, sizeof(what), "%d bits flipped (0x%010llx) at index %d", __builtin_popcountll(masks[size_t(i)]),
                  (unsigned long long)masks[size_t(i)], index);
    expect_route(bench, watch, line, decoded.entry, decoded.state, what);
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    if (decoded.state == secded::Word::kUncorrectable) {
      failed++;
      status.fail(bank, index);
      expect_ecc_log(logged, bank, index, line, what);
    } else {
      if (decoded.state == secded::Word::kCorrected) {
        corrected++;
        status.correct(bank, index);
      }
      expect_no_ecc_log(logged, what);
    }
    secded::expect_counts(bench, corrected, failed, what);
    secded::expect_status(bench, status, what);

    // Re-arm the log for the next uncorrectable word
    if (status.uncorrectable) {
      bench.write(secded::kStatus, 2);
      status.uncorrectable = false;
      bench.step(secded::kStatusWindow + 1);
    }
  }
  report().info("%d words with three or more flipped bits: %llu decoded as corrected, %llu as uncorrectable", words,
                (unsigned long long)corrected, (unsigned long long)failed);
  check(corrected > 0 && failed > 0, "the flips gave no corrected or no uncorrectable word");
  verdict("ecc_multi_bit");
}

// Two-bit flips of each kind go to memory without a credit, counted and logged by the filter rule
BSS_TEST(ecc_double_bit) {
  begin(bench, "ecc_double_bit", 400000);
  bench.start();
  const int slice = 7;
  const int partition = 2;
  const int clean_tag = 220;
  const int first_index = 200;
  const int per_kind = 4;
  Bank bank = steering_bank();
  bank.part_limit[partition] = 1;
  bank.tag[clean_tag] = stash_entry(slice, partition);
  bench.configure(bank);
  SliceConfig config;
  config.credit_delay_min = 1;
  config.credit_delay_max = 1;
  bench.slices.configure(config);
  Watch watch(bench);
  LineSource lines;
  secded::Status status;

  // Every bad entry stashes to the pair whose one credit a clean line takes after it
  const uint32_t entry = stash_entry(slice, partition);
  std::vector<int> indexes;
  for (int kind = 0; kind < 3; kind++) {
    for (int i = 0; i < per_kind; i++) {
      int index = first_index + kind * per_kind + i;
      uint64_t flip = two_bits(bench.rng, kind);
      check(secded::state_of(entry, flip) == secded::Word::kUncorrectable, "flip 0x%llx of index %d not double",
            (unsigned long long)flip, index);
      secded::plant(bench, index, entry, flip);
      indexes.push_back(index);
    }
  }
  const int corrected_tag = 230;
  const uint32_t memory_entry = TagEntry{kActionMemory, false, 0, 0, partition, 0xFFFF}.encode();
  secded::plant(bench, corrected_tag, memory_entry, one_bit(bench.rng));
  int active = commit_and_wait(bench);

  uint64_t failed = 0;
  uint64_t stashed = 0;
  std::vector<std::pair<int, SentLine>> expected_log;
  bool held = false;  // UNCORRECTABLE as the next line's log check sees it
  auto bad_then_clean = [&](int index, const char* what) {
    SentLine bad = send_line(bench, lines, index);
    settle(bench);
    bench.step(20);
    SentLine clean = send_line(bench, lines, clean_tag);
    settle(bench);
    bench.step(20);
    expect_route(bench, watch, bad, entry, secded::Word::kUncorrectable, what);
    expect_route(bench, watch, clean, entry, secded::Word::kClean, what);
    failed++;
    stashed++;
    if (!held) expected_log.push_back({index, bad});
    held = true;
    status.fail(active, index);
    secded::expect_counts(bench, 0, failed, what);
    secded::expect_status(bench, status, what);
    check(bench.read(reg::fallback_count(partition)) == 0, "%s: FALLBACK_COUNT[%d] not 0", what, partition);
    uint32_t stash_count = bench.read(reg::stash_count(partition));
    check(stash_count == stashed, "%s: STASH_COUNT[%d] %u, expected %llu", what, partition, stash_count,
          (unsigned long long)stashed);
  };
  auto check_log = [&](const char* what) {
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    check(logged.size() == expected_log.size(), "%s: %zu log entries, expected %zu", what, logged.size(),
          expected_log.size());
    for (size_t i = 0; i < std::min(logged.size(), expected_log.size()); i++) {
      const secded::Logged& entry_seen = logged[i];
      const SentLine& line = expected_log[i].second;
      uint32_t tag = secded::errlog_tag(active, expected_log[i].first);
      check(entry_seen.cause == secded::kCause && entry_seen.tag == tag && entry_seen.source == kRid &&
                entry_seen.line_addr == line.line_addr,
            "%s: log entry %zu cause %d ERRLOG_TAG 0x%05x RID 0x%04x line 0x%llx, expected cause 9 0x%05x 0x%04x "
            "0x%llx",
            what, i, entry_seen.cause, entry_seen.tag, entry_seen.source, (unsigned long long)entry_seen.line_addr,
            tag, kRid, (unsigned long long)line.line_addr);
    }
    expected_log.clear();
  };

  auto clear_flag = [&] {
    bench.write(secded::kStatus, 2);
    status.uncorrectable = false;
    held = false;
    bench.step(secded::kStatusWindow + 1);
  };

  // Each kind of flip in turn, one line each, and only the first logged
  for (int index : indexes) bad_then_clean(index, "two-bit flip");
  check_log("one line per bad word");

  // The filter: while the flag is set, neither the held index nor another one is logged
  int first = indexes[0];
  int second = indexes[5];
  for (int index : {first, first, second, first, first}) bad_then_clean(index, "filter");
  check_log("filter");

  // A clear of UNCORRECTABLE re-arms the log for one line, whatever its index
  clear_flag();
  bad_then_clean(first, "after the clear");
  check_log("after the clear");
  clear_flag();
  bad_then_clean(second, "after a second clear");
  bad_then_clean(first, "after a second clear");
  check_log("after a second clear");

  // Back to back, each line's log check sees the status left by the line before it, so only the first bad
  // line is logged. A corrected word between two bad ones leaves the flag alone.
  clear_flag();
  int a = indexes[2];
  int b = indexes[7];
  int c = corrected_tag;
  std::vector<int> pattern = {a, b, a, b, c, a, a, c, b, b, a, c, b};
  std::vector<SentLine> sent;
  for (int index : pattern) sent.push_back(send_line(bench, lines, index, uint8_t(sent.size())));
  settle(bench);
  uint64_t span = history(bench, sent.back().serial).accept_cycle - history(bench, sent.front().serial).accept_cycle;
  report().info("%zu lines accepted over %llu cycles", sent.size(), (unsigned long long)(span + 1));
  check(span + 1 == sent.size(), "the back-to-back lines took %llu cycles, not one each",
        (unsigned long long)(span + 1));
  uint64_t corrected = 0;
  for (const SentLine& line : sent) {
    if (line.tag == c) {
      expect_route(bench, watch, line, memory_entry, secded::Word::kCorrected, "back to back");
      corrected++;
      status.correct(active, c);
      continue;
    }
    expect_route(bench, watch, line, entry, secded::Word::kUncorrectable, "back to back");
    failed++;
    if (!held) expected_log.push_back({line.tag, line});
    held = true;
    status.fail(active, line.tag);
  }
  secded::expect_counts(bench, corrected, failed, "back to back");
  secded::expect_status(bench, status, "back to back");
  check_log("back to back");
  verdict("ecc_double_bit");
}

// Injection into the shadow bank on an entry that commits make active while traffic hits it
BSS_TEST(ecc_inject_commit_traffic) {
  begin(bench, "ecc_inject_commit_traffic", 400000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  const int hot = slice_tag(2);

  // Contents that each activation gave the active bank at the hot index
  struct Activation {
    uint64_t cycle;
    int bank;
    uint32_t entry;
    uint64_t flip;
  };
  std::vector<Activation> activations = {{0, bench.model.active_bank(), stash_entry(2, 1), 0}};
  std::vector<SentLine> sent;
  bool feeding = false;
  watch.each_cycle = [&](uint64_t) {
    if (feeding && bench.upstream().queued_bursts() < 4)
      sent.push_back(send_line(bench, lines, hot, uint8_t(bench.rng.range(0, 255))));
  };
  auto commit_under_traffic = [&](uint32_t entry, uint64_t flip) {
    uint64_t cycle = bench.commit();
    activations.push_back(Activation{cycle, bench.model.active_bank(), entry, flip});
  };

  // Expected counts, status and log from every line's epoch and acceptance cycle
  secded::Status status;
  auto check_lines = [&](const char* what) {
    settle(bench);
    uint64_t corrected = 0;
    uint64_t failed = 0;
    uint64_t new_epoch = 0;
    const SentLine* first_failed = nullptr;
    int first_failed_bank = 0;
    for (const SentLine& line : sent) {
      const LineRecord& record = history(bench, line.serial);
      const Activation* found = nullptr;
      for (const Activation& activation : activations)
        if (activation.cycle < record.accept_cycle) found = &activation;
      if (!found) continue;
      check(found->bank == record.epoch, "%s: line accepted in cycle %llu has epoch %d, expected %d", what,
            (unsigned long long)record.accept_cycle, record.epoch, found->bank);
      secded::Decoded decoded = secded::decode(secded::codeword(found->entry) ^ found->flip);
      expect_route(bench, watch, line, decoded.entry, decoded.state, what);
      corrected += decoded.state == secded::Word::kCorrected;
      failed += decoded.state == secded::Word::kUncorrectable;
      new_epoch += found != &activations.front();
      if (decoded.state == secded::Word::kCorrected) status.correct(found->bank, hot);
      if (decoded.state == secded::Word::kUncorrectable) {
        status.fail(found->bank, hot);
        if (!first_failed) {
          first_failed = &line;
          first_failed_bank = found->bank;
        }
      }
    }
    report().info("%s: %zu lines, %llu corrected, %llu uncorrectable", what, sent.size(),
                  (unsigned long long)corrected, (unsigned long long)failed);
    check(corrected + failed > 0 && new_epoch > 0, "%s: no line found an injected word", what);
    secded::expect_counts(bench, corrected, failed, what);
    secded::expect_status(bench, status, what);
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    if (first_failed)
      expect_ecc_log(logged, first_failed_bank, hot, *first_failed, what);
    else
      expect_no_ecc_log(logged, what);
  };

  // A one-bit flip and a new entry, committed under traffic
  feeding = true;
  bench.step(300);
  bench.wait_unlocked();
  uint32_t corrected_entry = stash_entry(7, 1);
  uint64_t corrected_flip = one_bit(bench.rng);
  secded::plant(bench, hot, corrected_entry, corrected_flip);
  commit_under_traffic(corrected_entry, corrected_flip);
  bench.step(300);
  feeding = false;
  check_lines("one-bit injection committed under traffic");
  secded::clear(bench, status);

  // A two-bit flip, then a one-bit injection whose write may meet the lock and must stay pending if refused
  sent.clear();
  activations.erase(activations.begin(), activations.end() - 1);
  feeding = true;
  bench.step(200);
  bench.wait_unlocked();
  uint32_t failed_entry = stash_entry(11, 1);
  uint64_t failed_flip = two_bits(bench.rng, int(bench.rng.range(0, 2)));
  secded::plant(bench, hot, failed_entry, failed_flip);
  commit_under_traffic(failed_entry, failed_flip);
  int failed_bank = bench.model.active_bank();

  uint32_t next_entry = stash_entry(13, 1);
  uint64_t next_flip = one_bit(bench.rng);
  secded::set_mask(bench, next_flip);
  ApbResult early = bench.write(reg::tag_entry(hot), next_entry);
  report().info("TAG_ENTRY write %llu cycles after the commit %s",
                (unsigned long long)(early.cycle - activations.back().cycle),
                early.slverr ? "refused by the lock" : "taken");
  if (early.slverr) {
    uint64_t pending = secded::pending_mask(bench);
    check(pending == next_flip, "injection mask 0x%010llx after a refused write, expected 0x%010llx still pending",
          (unsigned long long)pending, (unsigned long long)next_flip);
    bench.wait_unlocked();
    check(!bench.write(reg::tag_entry(hot), next_entry).slverr, "TAG_ENTRY write after the release refused");
  }
  check(secded::mask_clear(bench),
        "injection mask not cleared by the TAG_ENTRY write that took it");
  bench.step(200);
  feeding = false;
  check_lines("two-bit injection committed under traffic");

  // The pending one-bit flip went into the shadow word, which a read and a commit under traffic show
  ApbResult read = bench.access(false, reg::tag_entry(hot), 0);
  check(!read.slverr && read.data == next_entry, "shadow TAG_ENTRY[%d] read 0x%08x (PSLVERR %d), expected 0x%08x",
        hot, read.data, read.slverr, next_entry);
  status.correct(failed_bank ^ 1, hot);
  secded::expect_status(bench, status, "shadow read of the injected word");
  secded::clear(bench, status);
  sent.clear();
  activations.erase(activations.begin(), activations.end() - 1);
  feeding = true;
  bench.step(200);
  commit_under_traffic(next_entry, next_flip);
  bench.step(300);
  feeding = false;
  check_lines("pending injection committed under traffic");
  verdict("ecc_inject_commit_traffic");
}

// APB reads of clean, corrected and uncorrectable shadow words
BSS_TEST(ecc_apb_read) {
  begin(bench, "ecc_apb_read", 200000);
  bench.start();
  bench.configure(steering_bank());
  secded::Status status;

  for (int round = 0; round < 2; round++) {
    int shadow = shadow_bank(bench);
    struct Case {
      int index;
      uint64_t flip;
      const char* name;
    };
    std::vector<Case> cases = {
        {300, 0, "clean"},
        {301, secded::flip_bit(int(bench.rng.range(0, 31))), "one data bit"},
        {302, secded::flip_bit(int(bench.rng.range(32, 38))), "one check bit"},
        {303, two_bits(bench.rng, 0), "two data bits"},
        {304, two_bits(bench.rng, 1), "data and check bits"},
        {305, two_bits(bench.rng, 2), "two check bits"},
        {306, 0, "clean after errors"},
    };
    for (const Case& item : cases) {
      uint32_t entry = uint32_t(bench.rng.next());
      secded::plant(bench, item.index, entry, item.flip);
      check(secded::mask_clear(bench),
            "%s: injection mask not cleared by the TAG_ENTRY write", item.name);
      ApbResult result = bench.access(false, reg::tag_entry(item.index), 0);
      secded::Word state = secded::state_of(entry, item.flip);
      if (state == secded::Word::kUncorrectable) {
        check(result.slverr && result.data == 0, "%s: read PSLVERR %d PRDATA 0x%08x, expected PSLVERR and 0",
              item.name, result.slverr, result.data);
        status.fail(shadow, item.index);
      } else {
        check(!result.slverr && result.data == entry, "%s: read PSLVERR %d PRDATA 0x%08x, expected 0x%08x",
              item.name, result.slverr, result.data, entry);
        if (state == secded::Word::kCorrected) status.correct(shadow, item.index);
      }
      secded::expect_status(bench, status, item.name);
    }

    // A second read of the same bad word changes nothing; then each flag clears alone
    ApbResult again = bench.access(false, reg::tag_entry(303), 0);
    check(again.slverr && again.data == 0, "second read of an uncorrectable word: PSLVERR %d PRDATA 0x%08x",
          again.slverr, again.data);
    status.fail(shadow, 303);
    secded::expect_status(bench, status, "second uncorrectable read");
    bench.write(secded::kStatus, 1);
    status.corrected = false;
    secded::expect_status(bench, status, "CORRECTED cleared");
    bench.write(secded::kStatus, 2);
    status.uncorrectable = false;
    secded::expect_status(bench, status, "UNCORRECTABLE cleared");
    secded::expect_counts(bench, 0, 0, "APB reads");
    expect_no_ecc_log(secded::pop_all(bench), "APB reads");

    // Clean the words again and make the other bank the shadow
    for (const Case& item : cases) secded::plant(bench, item.index, 0, 0);
    commit_and_wait(bench);
  }

  // A pending mask waits through other shadow writes and tag reads for the next tag write
  int shadow = shadow_bank(bench);
  uint64_t flip = one_bit(bench.rng);
  secded::set_mask(bench, flip);
  bench.write(reg::kMode, kSteerTph);
  bench.write(reg::part_limit(3), 0xFFF);
  bench.read(reg::tag_entry(300));
  uint64_t pending = (uint64_t(bench.read(secded::kInjectHi)) << 32) | bench.read(secded::kInjectLo);
  check(pending == flip, "injection mask 0x%010llx after other accesses, expected 0x%010llx pending",
        (unsigned long long)pending, (unsigned long long)flip);
  uint32_t entry = uint32_t(bench.rng.next());
  secded::plant(bench, 307, entry, 0);
  ApbResult result = bench.access(false, reg::tag_entry(307), 0);
  check(!result.slverr && result.data == entry, "word written with a pending mask read 0x%08x (PSLVERR %d)",
        result.data, result.slverr);
  status.correct(shadow, 307);
  secded::expect_status(bench, status, "word written with a pending mask");

  // Reserved bits of ECC_INJECT_HI, and every check bit flipped
  bench.write(secded::kInjectHi, 0xFFFFFFFF);
  uint32_t high = bench.read(secded::kInjectHi);
  check(high == 0x7F, "ECC_INJECT_HI read 0x%08x after a write of all ones, expected 0x0000007f", high);
  bench.write(reg::tag_entry(308), entry);
  result = bench.access(false, reg::tag_entry(308), 0);
  check(result.slverr && result.data == 0, "word with every check bit flipped read 0x%08x (PSLVERR %d)", result.data,
        result.slverr);
  status.fail(shadow, 308);
  secded::expect_status(bench, status, "every check bit flipped");

  // Three or more flipped bits decode by the same rule, so some are corrected to another entry
  for (int i = 0; i < 24; i++) {
    int index = 320 + i;
    int weight = i < 12 ? 3 : int(bench.rng.range(4, secded::kWordBits));
    uint64_t mask = 0;
    while (__builtin_popcountll(mask) < weight)
      mask |= secded::flip_bit(int(bench.rng.range(0, secded::kWordBits - 1)));
    uint32_t written = uint32_t(bench.rng.next());
    secded::Decoded decoded = secded::decode(secded::codeword(written) ^ mask);
    secded::plant(bench, index, written, mask);
    result = bench.access(false, reg::tag_entry(index), 0);
    if (decoded.state == secded::Word::kUncorrectable) {
      check(result.slverr && result.data == 0, "%d flipped bits 0x%010llx: read 0x%08x (PSLVERR %d), expected PSLVERR",
            weight, (unsigned long long)mask, result.data, result.slverr);
      status.fail(shadow, index);
    } else {
      check(!result.slverr && result.data == decoded.entry,
            "%d flipped bits 0x%010llx: read 0x%08x (PSLVERR %d), expected 0x%08x", weight, (unsigned long long)mask,
            result.data, result.slverr, decoded.entry);
      status.correct(shadow, index);
    }
    secded::expect_status(bench, status, "three or more flipped bits");
  }

  // With UNCORRECTABLE cleared, a read that finds a bad word sets it again, so a later lookup is not logged
  bench.write(secded::kStatus, 2);
  status.uncorrectable = false;
  const int held = slice_tag(12);
  secded::plant(bench, held, stash_entry(12, 1), two_bits(bench.rng, 0));
  result = bench.access(false, reg::tag_entry(held), 0);
  check(result.slverr, "uncorrectable word read without PSLVERR");
  status.fail(shadow, held);
  bench.step(secded::kStatusWindow + 1);
  int active = commit_and_wait(bench);
  check(active == shadow, "bank %d active after the commit, expected %d", active, shadow);
  Watch watch(bench);
  LineSource lines;
  SentLine line = send_line(bench, lines, held);
  settle(bench);
  expect_route(bench, watch, line, stash_entry(12, 1), secded::Word::kUncorrectable, "word held by a read");
  secded::expect_counts(bench, 0, 1, "word held by a read");
  expect_no_ecc_log(secded::pop_all(bench), "word held by a read");
  bench.write(secded::kStatus, 2);
  status.uncorrectable = false;
  bench.step(secded::kStatusWindow + 1);
  SentLine again = send_line(bench, lines, held);
  settle(bench);
  status.fail(active, held);
  secded::expect_status(bench, status, "word held by a read, after the clear");
  secded::expect_counts(bench, 0, 2, "word held by a read, after the clear");
  expect_ecc_log(secded::pop_all(bench), active, held, again, "word held by a read, after the clear");
  verdict("ecc_apb_read");
}

// A bad hot entry hit on every cycle for thousands of cycles
BSS_TEST(ecc_hot_entry_long) {
  begin(bench, "ecc_hot_entry_long", 400000);
  bench.start();
  bench.configure(steering_bank());
  bench.memory.config.write_latency = 8;
  bench.memory.config.write_jitter = 0;
  Watch watch(bench);
  LineSource lines;
  const int bad_hot = slice_tag(4);
  const int good_hot = slice_tag(8);
  const uint32_t bad_entry = stash_entry(4, 1);
  const uint32_t good_entry = stash_entry(8, 1);
  secded::plant(bench, bad_hot, bad_entry, two_bits(bench.rng, int(bench.rng.range(0, 2))));
  secded::plant(bench, good_hot, good_entry, one_bit(bench.rng));
  int bank = commit_and_wait(bench);
  bench.write(reg::kIrqEnable, secded::kIrqCorrected | secded::kIrqUncorrectable);
  secded::Status status;

  std::vector<SentLine> sent;
  int tag = bad_hot;
  bool feeding = false;
  watch.each_cycle = [&](uint64_t) {
    while (feeding && bench.upstream().queued_bursts() < 8)
      sent.push_back(send_line(bench, lines, tag, uint8_t(bench.rng.range(0, 255))));
  };
  auto run = [&](uint64_t cycles) {
    sent.clear();
    feeding = true;
    uint64_t start = bench.cycle();
    uint64_t accepted = bench.upstream().stats.w_handshakes;
    bench.step(cycles / 2);

    // The status holds its flag and entry under the traffic
    uint32_t seen = bench.read(secded::kStatus);
    bool flag = tag == bad_hot ? (seen >> 1) & 1 : seen & 1;
    int index = tag == bad_hot ? int((seen >> 20) & 0x3FF) : int((seen >> 4) & 0x3FF);
    check(flag && index == tag, "ECC_STATUS 0x%08x under traffic to tag %d", seen, tag);
    step_to(bench, start + cycles);
    feeding = false;
    report().info("tag %d hit by %llu lines in %llu cycles", tag,
                  (unsigned long long)(bench.upstream().stats.w_handshakes - accepted), (unsigned long long)cycles);
    settle(bench);
  };

  // Uncorrectable hot entry: every line counted, one log entry
  run(4000);
  uint64_t failed = sent.size();
  for (const SentLine& line : sent)
    expect_route(bench, watch, line, bad_entry, secded::Word::kUncorrectable, "uncorrectable hot entry");
  status.fail(bank, bad_hot);
  secded::expect_counts(bench, 0, failed, "uncorrectable hot entry");
  secded::expect_status(bench, status, "uncorrectable hot entry");
  check(bench.top()->irq, "irq low with UNCORRECTABLE set and enabled");
  uint32_t irq_status = bench.read(reg::kIrqStatus) & (secded::kIrqCorrected | secded::kIrqUncorrectable);
  check(irq_status == secded::kIrqUncorrectable, "IRQ_STATUS ECC bits 0x%x with only UNCORRECTABLE set", irq_status);
  SentLine first = sent.front();
  expect_ecc_log(secded::pop_all(bench), bank, bad_hot, first, "uncorrectable hot entry");

  // Clearing UNCORRECTABLE re-arms exactly one more entry
  bench.write(secded::kStatus, 2);
  status.uncorrectable = false;
  bench.step(3);
  check(!bench.top()->irq, "irq high after UNCORRECTABLE was cleared");
  bench.step(secded::kStatusWindow);
  run(2000);
  failed += sent.size();
  status.fail(bank, bad_hot);
  secded::expect_counts(bench, 0, failed, "uncorrectable hot entry after the clear");
  secded::expect_status(bench, status, "uncorrectable hot entry after the clear");
  expect_ecc_log(secded::pop_all(bench), bank, bad_hot, sent.front(), "uncorrectable hot entry after the clear");

  // Corrected hot entry: every line counted, nothing logged, and only the CORRECTED interrupt enabled
  bench.write(reg::kIrqEnable, secded::kIrqCorrected);
  bench.step(3);
  check(!bench.top()->irq, "irq high with UNCORRECTABLE set and only the CORRECTED interrupt enabled");
  tag = good_hot;
  run(3000);
  check(bench.top()->irq, "irq low with CORRECTED set and enabled");
  for (const SentLine& line : sent)
    expect_route(bench, watch, line, good_entry, secded::Word::kCorrected, "corrected hot entry");
  status.correct(bank, good_hot);
  secded::expect_counts(bench, sent.size(), failed, "corrected hot entry");
  secded::expect_status(bench, status, "corrected hot entry");
  expect_no_ecc_log(secded::pop_all(bench), "corrected hot entry");
  bench.write(secded::kStatus, 3);
  bench.step(3);
  check(!bench.top()->irq, "irq high after both ECC flags were cleared");
  verdict("ecc_hot_entry_long");
}

// Reset in mid-traffic with flipped words in both banks; the sweep leaves every word clean
BSS_TEST(ecc_reset_traffic) {
  begin(bench, "ecc_reset_traffic", 600000);
  bench.start();
  Watch watch(bench);
  LineSource lines;
  std::vector<int> tags = {kMemoryTag};
  for (int s = 0; s < kSlices; s++) tags.push_back(slice_tag(s));

  bool feeding = false;
  std::vector<SentLine> sent;
  watch.each_cycle = [&](uint64_t) {
    if (feeding && bench.upstream().queued_bursts() < 4)
      sent.push_back(send_line(bench, lines, bench.rng.pick(tags), uint8_t(bench.rng.range(0, 255))));
  };

  for (int round = 0; round < 2; round++) {
    bench.configure(steering_bank());
    for (int bank = 0; bank < 2; bank++) {
      for (int tag : tags) {
        uint64_t flip = bench.rng.chance(0.5) ? one_bit(bench.rng) : two_bits(bench.rng, int(bench.rng.range(0, 2)));
        uint32_t entry = tag == kMemoryTag ? TagEntry{kActionMemory, false, 0, 0, 1, 0xFFFF}.encode()
                                           : stash_entry(tag - slice_tag(0), 1);
        secded::plant(bench, tag, entry, flip);
      }
      commit_and_wait(bench);
    }

    // Traffic on the flipped words, a pending injection, then reset
    feeding = true;
    bench.step(uint64_t(bench.rng.range(300, 600)));
    bench.write(secded::kInjectLo, 0x3);
    bench.step(uint64_t(bench.rng.range(0, 20)));
    report().info("reset in cycle %llu with %zu lines in flight", (unsigned long long)bench.cycle(),
                  bench.scoreboard.unlanded());
    bench.assert_reset();
    watch.clear();
    sent.clear();
    bench.step(uint64_t(bench.rng.range(1, 6)));
    bench.release_reset();

    // Lines offered from the release on are taken in the first cycle the sweep allows
    for (int i = 0; i < 4; i++) sent.push_back(send_line(bench, lines, bench.rng.pick(tags), uint8_t(i)));
    bench.step(kResetReleaseEdges);
    secded::Status clean;
    secded::expect_status(bench, clean, "first access after reset");
    secded::expect_counts(bench, 0, 0, "after reset");
    check(secded::mask_clear(bench),
          "injection mask not reset");
    uint64_t init_done = bench.wait_init_done();
    feeding = true;
    bench.step(400);
    feeding = false;
    settle(bench);
    const LineRecord& first = history(bench, sent.front().serial);
    report().info("reset released in cycle %llu, INIT_DONE read 1 in cycle %llu, first line accepted in cycle %llu",
                  (unsigned long long)bench.release_cycle(), (unsigned long long)init_done,
                  (unsigned long long)first.accept_cycle);
    for (const SentLine& line : sent) expect_route(bench, watch, line, 0, secded::Word::kClean, "swept entry");
    secded::expect_counts(bench, 0, 0, "lines on swept entries");

    // Every word of both banks reads as the clean reset entry
    for (int bank = 0; bank < 2; bank++) {
      int errors = 0;
      for (int index = 0; index < kTags; index++) {
        ApbResult result = bench.access(false, reg::tag_entry(index), 0);
        if (result.slverr || result.data != 0) errors++;
        if (errors == 1 && (result.slverr || result.data != 0))
          report().error("swept TAG_ENTRY[%d] of bank %d read 0x%08x with PSLVERR %d", index,
                         shadow_bank(bench), result.data, result.slverr);
      }
      check(errors == 0, "%d swept words of bank %d not clean", errors, shadow_bank(bench));
      secded::expect_status(bench, clean, "reads of the swept banks");
      commit_and_wait(bench);
    }

    // The mask pending at reset is gone: a write stores a clean word
    uint32_t entry = stash_entry(3, 1);
    secded::plant(bench, 5, entry, 0);
    ApbResult read = bench.access(false, reg::tag_entry(5), 0);
    check(!read.slverr && read.data == entry, "TAG_ENTRY[5] read 0x%08x (PSLVERR %d) after reset, expected 0x%08x",
          read.data, read.slverr, entry);
    secded::expect_status(bench, clean, "first write after reset");
    expect_no_ecc_log(secded::pop_all(bench), "after reset");
    sent.clear();
  }
  verdict("ecc_reset_traffic");
}

// Random stream with random commits and random one- and two-bit injections, checked by the model
BSS_TEST(random_ecc) {
  begin(bench, "random_ecc", 600000);
  bench.scoreboard.keep_history(false);
  bench.start();
  std::vector<uint64_t> pool = make_line_pool(bench.rng, 3, 20);
  BankOptions options;
  options.reserved = 0.02;
  TrafficProfile profile;
  profile.lines = pool;
  profile.id_count = 64;
  profile.malformed = 0.01;
  profile.read_chance = 0.05;
  SliceConfig slice;
  slice.ready = 0.8;
  slice.latency_min = 2;
  slice.latency_max = 30;
  slice.nack = 0.03;
  slice.credit_delay_max = 40;
  bench.slices.configure(slice);
  bench.memory.config.aw_ready = 0.8;
  bench.memory.config.w_ready = 0.8;
  bench.upstream().config.w_gap = 0.1;
  bench.upstream().config.bready = 0.8;
  bench.configure(random_bank(bench.rng, options, pool));
  bench.write(reg::kIrqEnable, uint32_t(bench.rng.range(0, 15)));

  bool feeding = true;
  bench.on_cycle = [&] {
    if (!feeding || bench.upstream().queued_bursts() >= 4) return;
    bench.send(make_burst(profile, bench.rng));
    if (bench.rng.chance(profile.read_chance)) bench.read_lines(make_read(profile, bench.rng));
  };

  const uint64_t end = bench.cycle() + 12000;
  int commits = 0;
  int injections[2] = {0, 0};
  uint64_t counted[2] = {0, 0};
  while (bench.cycle() < end) {
    bench.step(uint64_t(bench.rng.range(100, 400)));
    bench.wait_unlocked();
    Bank next = bench.model.bank(shadow_bank(bench));
    mutate_bank(next, bench.rng, 12, options, pool);
    bench.load_shadow(next);

    // Injections into words the tables can reach, with entries of the same kind as the tables use
    int count = int(bench.rng.range(1, 4));
    for (int i = 0; i < count; i++) {
      int index = int(bench.rng.range(options.tag_min, options.tag_max));
      bool two = bench.rng.chance(0.4);
      uint64_t flip = two ? two_bits(bench.rng, int(bench.rng.range(0, 2))) : one_bit(bench.rng);
      TagEntry entry;
      entry.action = bench.rng.chance(0.7) ? int(bench.rng.range(kActionStashNear, kActionStashHome)) : kActionMemory;
      entry.forced_valid = bench.rng.chance(0.3);
      entry.forced_slice = int(bench.rng.range(0, kSlices - 1));
      entry.cluster = int(bench.rng.range(0, kClusters - 1));
      entry.partition = int(bench.rng.range(0, kPartitions - 1));
      entry.way_mask = uint16_t(bench.rng.next());
      secded::plant(bench, index, entry.encode(), flip);
      injections[two]++;
    }
    bench.commit();
    commits++;

    // Register reads under traffic, checked by the model within the window the specification leaves
    if (bench.rng.chance(0.5)) bench.read(secded::kStatus);
    if (bench.rng.chance(0.3)) bench.read(reg::tag_entry(int(bench.rng.range(options.tag_min, options.tag_max))));
    if (bench.rng.chance(0.3)) bench.write(secded::kStatus, uint32_t(bench.rng.range(1, 3)));
    if (bench.rng.chance(0.2)) {
      counted[0] += bench.read(secded::kCorrectedCount);
      bench.write(secded::kCorrectedCount, 0);
    }
    if (bench.rng.chance(0.2)) {
      counted[1] += bench.read(secded::kUncorrectableCount);
      bench.write(secded::kUncorrectableCount, 0);
    }
    for (int i = int(bench.rng.range(0, 3)); i > 0; i--) bench.pop_errlog();
  }
  feeding = false;
  bench.on_cycle = nullptr;
  settle(bench);
  counted[0] += bench.read(secded::kCorrectedCount);
  counted[1] += bench.read(secded::kUncorrectableCount);
  report().info("%d commits, %d one-bit and %d two-bit injections, %llu corrected and %llu uncorrectable lookups "
                "counted",
                commits, injections[0], injections[1], (unsigned long long)counted[0], (unsigned long long)counted[1]);
  check(counted[0] > 0 && counted[1] > 0, "the stream found no corrected or no uncorrectable word");
  verdict("random_ecc");
}

// A TAG_ENTRY write refused by the lock keeps the injection mask for the next write that takes effect. A slice
// that holds its ready low keeps an old-epoch stash in flight, so the write certainly meets the lock.
BSS_TEST(ecc_inject_locked) {
  begin(bench, "ecc_inject_locked", 200000);
  bench.start();
  const int slice = 9;
  const int index = 321;
  bench.configure(steering_bank());
  LineSource lines;

  bench.slices.slice[slice].config.ready = 0.0;
  send_line(bench, lines, slice_tag(slice));
  uint64_t before = bench.scoreboard.accepted_lines();
  bench.wait_until([&] { return bench.scoreboard.accepted_lines() > before; }, 400, "line accepted");
  bench.commit();
  int shadow = shadow_bank(bench);

  const uint32_t entry = stash_entry(4, 3);
  const uint64_t flip = one_bit(bench.rng);
  secded::set_mask(bench, flip);
  ApbResult refused = bench.write(reg::tag_entry(index), entry);
  check(refused.slverr, "TAG_ENTRY write while an old-epoch stash waits on slice %d was taken", slice);
  uint64_t pending = secded::pending_mask(bench);
  check(pending == flip, "injection mask 0x%010llx after a refused write, expected 0x%010llx still pending",
        (unsigned long long)pending, (unsigned long long)flip);

  bench.slices.slice[slice].config.ready = 1.0;
  bench.wait_unlocked();
  check(!bench.write(reg::tag_entry(index), entry).slverr, "TAG_ENTRY write after the release refused");
  check(secded::mask_clear(bench),
        "injection mask not cleared by the TAG_ENTRY write that took it");

  ApbResult read = bench.access(false, reg::tag_entry(index), 0);
  check(!read.slverr && read.data == entry, "TAG_ENTRY[%d] read 0x%08x (PSLVERR %d), expected the corrected 0x%08x",
        index, read.data, read.slverr, entry);
  secded::Status status;
  status.correct(shadow, index);
  secded::expect_status(bench, status, "read of the word written with the kept mask");
  verdict("ecc_inject_locked");
}

// Two uncorrectable entries in turn: one log entry until software clears UNCORRECTABLE, and one after
BSS_TEST(ecc_alternating_entries) {
  begin(bench, "ecc_alternating_entries", 300000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  LineSource lines;
  const int total = 200;

  // One bad word in each half of the table, so the two sit in different macros
  const int tags[2] = {int(bench.rng.range(32, kTags / 2 - 1)), int(bench.rng.range(kTags / 2, kTags - 1))};
  const uint32_t entries[2] = {stash_entry(4, 1), stash_entry(12, 1)};
  for (int i = 0; i < 2; i++) {
    uint64_t flip = two_bits(bench.rng, int(bench.rng.range(0, 2)));
    check(secded::state_of(entries[i], flip) == secded::Word::kUncorrectable, "flip 0x%010llx of tag %d not double",
          (unsigned long long)flip, tags[i]);
    secded::plant(bench, tags[i], entries[i], flip);
  }
  int bank = commit_and_wait(bench);
  report().info("uncorrectable words at tags %d and %d of bank %d", tags[0], tags[1], bank);

  secded::Status status;
  uint64_t failed = 0;
  auto alternate = [&](int first, bool armed, const char* what) {
    std::vector<SentLine> sent;
    for (int i = 0; i < total; i++) sent.push_back(send_line(bench, lines, tags[(first + i) & 1], uint8_t(i)));
    settle(bench);
    failed += total;

    // The earliest line is logged when the flag was clear, and the latest one is left in ECC_STATUS
    const SentLine* earliest = &sent.front();
    const SentLine* latest = &sent.front();
    for (const SentLine& line : sent) {
      expect_route(bench, watch, line, 0, secded::Word::kUncorrectable, what);
      uint64_t accepted = history(bench, line.serial).accept_cycle;
      if (accepted < history(bench, earliest->serial).accept_cycle) earliest = &line;
      if (accepted > history(bench, latest->serial).accept_cycle) latest = &line;
    }
    status.fail(bank, latest->tag);
    secded::expect_counts(bench, 0, failed, what);
    secded::expect_status(bench, status, what);
    uint32_t errlog_status = bench.read(reg::kErrlogStatus);
    check((errlog_status >> 16) == 0, "%s: ERRLOG_STATUS 0x%08x, expected LOST 0", what, errlog_status);
    std::vector<secded::Logged> logged = secded::pop_all(bench);
    check(logged.size() == (armed ? 1u : 0u), "%s: %zu error log entries, expected %d", what, logged.size(),
          armed ? 1 : 0);
    if (armed)
      expect_ecc_log(logged, bank, earliest->tag, *earliest, what);
    else
      expect_no_ecc_log(logged, what);
  };

  alternate(0, true, "alternating entries");
  alternate(1, false, "alternating entries, flag still set");

  // The clear keeps the bank and index and re-arms exactly one entry
  bench.write(secded::kStatus, 2);
  status.uncorrectable = false;
  bench.step(secded::kStatusWindow + 1);
  secded::expect_status(bench, status, "UNCORRECTABLE cleared");
  alternate(1, true, "alternating entries after the clear");
  verdict("ecc_alternating_entries");
}

// After reset every word of both banks holds the reset entry, found clean by reads and by lines
BSS_TEST(ecc_reset_sweep) {
  begin(bench, "ecc_reset_sweep", 600000);
  secded::check_code();
  bench.start();
  Watch watch(bench);
  LineSource lines;
  const secded::Status clean;

  auto check_swept = [&](const char* what) {
    for (int round = 0; round < 2; round++) {
      int shadow = shadow_bank(bench);
      int bad = 0;
      for (int index = 0; index < kTags; index++) {
        ApbResult result = bench.access(false, reg::tag_entry(index), 0);
        if (!result.slverr && result.data == 0) continue;
        if (bad++ == 0)
          report().error("%s: TAG_ENTRY[%d] of bank %d read 0x%08x with PSLVERR %d, expected the reset entry", what,
                         index, shadow, result.data, result.slverr);
      }
      check(bad == 0, "%s: %d words of bank %d not read as the reset entry", what, bad, shadow);
      secded::expect_status(bench, clean, what);

      // A line on every word of the bank once it is active; only MODE is written
      bench.write(reg::kMode, kSteerTph);
      int active = commit_and_wait(bench);
      check(active == shadow, "%s: bank %d active after the commit, expected %d", what, active, shadow);
      std::vector<SentLine> sent;
      for (int index = 0; index < kTags; index++) sent.push_back(send_line(bench, lines, index, uint8_t(index)));
      settle(bench);
      for (const SentLine& line : sent) expect_route(bench, watch, line, 0, secded::Word::kClean, what);
      secded::expect_counts(bench, 0, 0, what);
      secded::expect_status(bench, clean, what);
      uint32_t irq_status = bench.read(reg::kIrqStatus) & (secded::kIrqCorrected | secded::kIrqUncorrectable);
      check(irq_status == 0, "%s: IRQ_STATUS ECC bits 0x%x after lines on swept words", what, irq_status);
      std::vector<secded::Logged> logged = secded::pop_all(bench);
      check(logged.empty(), "%s: %zu error log entries after lines on swept words", what, logged.size());
    }
  };

  // From the random start contents of the macros
  check_swept("first reset");

  // Bad and corrected words in every macro of both banks, and a pending mask, then reset again
  for (int round = 0; round < 2; round++) {
    for (int macro = 0; macro < kTagMacrosPerBank; macro++) {
      const std::vector<int> words = tag_macro_indices(shadow_bank(bench), macro);
      int index = words[size_t(bench.rng.range(0, int64_t(words.size()) - 2))];
      secded::plant(bench, index, stash_entry(macro, 1), two_bits(bench.rng, int(bench.rng.range(0, 2))));
      secded::plant(bench, index + 1, stash_entry(macro, 1), one_bit(bench.rng));
    }
    commit_and_wait(bench);
  }
  secded::set_mask(bench, secded::kAllOnes);
  bench.assert_reset();
  watch.clear();
  bench.step(uint64_t(bench.rng.range(1, 6)));
  bench.release_reset();
  bench.wait_init_done();
  check(secded::mask_clear(bench), "injection mask not reset");
  secded::expect_counts(bench, 0, 0, "second reset");
  check_swept("reset over bad words");
  verdict("ecc_reset_sweep");
}

namespace {

// A tag-table macro of one bank whose read data is stuck at 0 or at 1, hit by a stream that also uses clean
// entries, with a slice protocol error in the middle of it
void stuck_macro(Bench& bench, const char* name, int stuck_bank, int macro, int value) {
  begin(bench, name, 400000);
  bench.start();
  Watch watch(bench);
  LineSource lines;
  const int error_slice = 5;
  const int total = 600;

  // Stash entries in every word of the macro, so a lookup that missed the fault would stash
  Bank tables = steering_bank();
  const std::vector<int> stuck_tags = tag_macro_indices(stuck_bank, macro);
  for (int index : stuck_tags) {
    check(index > slice_tag(kSlices - 1), "tag %d of macro %d is one of the clean entries", index, macro);
    tables.tag[index] = stash_entry(index % kSlices, 1);
  }
  bench.configure(tables);
  if (bench.model.active_bank() != stuck_bank) commit_and_wait(bench);
  bench.stick_tag_macro(stuck_bank, macro, value);
  bench.step(2);
  report().info("macro %d of bank %d stuck at %d, tags %d to %d", macro, stuck_bank, value, stuck_tags.front(),
                stuck_tags.back());

  // Two lines in three to the stuck macro, the rest to the clean stash entries
  std::vector<SentLine> sent;
  std::vector<bool> stuck_line;
  std::set<int> stuck_hit;
  for (int i = 0; i < total; i++) {
    bool stuck = bench.rng.range(0, 2) != 0;
    int tag = stuck ? bench.rng.pick(stuck_tags) : slice_tag(int(bench.rng.range(0, kSlices - 1)));
    sent.push_back(send_line(bench, lines, tag, uint8_t(bench.rng.range(0, 255))));
    stuck_line.push_back(stuck);
    if (stuck) stuck_hit.insert(tag);
  }
  uint64_t before = bench.scoreboard.accepted_lines();
  bench.wait_until([&] { return bench.scoreboard.accepted_lines() >= before + total / 3; }, 8000,
                   "a third of the lines accepted");
  bench.slices.slice[error_slice].inject(SliceFault::kRspIdle);
  settle(bench);

  // Every stuck line counted and sent to memory, the latest left in ECC_STATUS
  uint64_t failed = 0;
  const SentLine* earliest = nullptr;
  const SentLine* latest = nullptr;
  for (size_t i = 0; i < sent.size(); i++) {
    const SentLine& line = sent[i];
    if (!stuck_line[i]) {
      int slice = line.tag - slice_tag(0);
      expect_route(bench, watch, line, stash_entry(slice, 1), secded::Word::kClean, "clean entry");
      continue;
    }
    expect_route(bench, watch, line, 0, secded::Word::kUncorrectable, "stuck macro");
    failed++;
    uint64_t accepted = history(bench, line.serial).accept_cycle;
    if (!earliest || accepted < history(bench, earliest->serial).accept_cycle) earliest = &line;
    if (!latest || accepted > history(bench, latest->serial).accept_cycle) latest = &line;
  }
  report().info("%llu lines on %zu words of the stuck macro", (unsigned long long)failed, stuck_hit.size());
  check(stuck_hit.size() >= stuck_tags.size() / 2, "only %zu words of the stuck macro hit", stuck_hit.size());
  secded::Status status;
  status.fail(stuck_bank, latest->tag);
  secded::expect_counts(bench, 0, failed, "stuck macro");
  secded::expect_status(bench, status, "stuck macro");

  // One entry for the macro, from the earliest line, and the slice error beside it
  uint32_t lost = bench.read(reg::kErrlogStatus) >> 16;
  check(lost == 0, "ERRLOG_STATUS.LOST %u, expected 0", lost);
  std::vector<secded::Logged> logged = secded::pop_all(bench);
  expect_ecc_log(logged, stuck_bank, earliest->tag, *earliest, "stuck macro");
  int slice_errors = 0;
  for (const secded::Logged& item : logged) {
    if (item.cause != kCauseRspIdle) continue;
    slice_errors++;
    check((item.source & 0xF) == error_slice && item.line_addr == 0,
          "SLICE_RSP_IDLE with source 0x%04x and line 0x%llx, expected slice %d and line 0", item.source,
          (unsigned long long)item.line_addr, error_slice);
  }
  check(slice_errors == 1, "%d SLICE_RSP_IDLE entries, expected one", slice_errors);
  check(logged.size() == 2, "%zu error log entries, expected two", logged.size());

  // As the shadow bank the macro fails APB reads, and once released its words read as written
  commit_and_wait(bench);
  const int probe = bench.rng.pick(stuck_tags);
  ApbResult result = bench.access(false, reg::tag_entry(probe), 0);
  check(result.slverr && result.data == 0, "read of stuck TAG_ENTRY[%d]: PSLVERR %d PRDATA 0x%08x", probe,
        result.slverr, result.data);
  status.fail(stuck_bank, probe);
  secded::expect_status(bench, status, "read of the stuck macro");
  bench.stick_tag_macro(stuck_bank, macro, -1);
  result = bench.access(false, reg::tag_entry(probe), 0);
  check(!result.slverr && result.data == stash_entry(probe % kSlices, 1),
        "read of released TAG_ENTRY[%d]: PSLVERR %d PRDATA 0x%08x", probe, result.slverr, result.data);
  secded::expect_status(bench, status, "read of the released macro");
  verdict(name);
}

}  // namespace

// Macro 0 holds the clean entries, and the four cases take four of the others
BSS_TEST(ecc_stuck_zero_bank0) { stuck_macro(bench, "ecc_stuck_zero_bank0", 0, 1, 0); }
BSS_TEST(ecc_stuck_zero_bank1) { stuck_macro(bench, "ecc_stuck_zero_bank1", 1, 3, 0); }
BSS_TEST(ecc_stuck_one_bank0) { stuck_macro(bench, "ecc_stuck_one_bank0", 0, 5, 1); }
BSS_TEST(ecc_stuck_one_bank1) { stuck_macro(bench, "ecc_stuck_one_bank1", 1, kTagMacrosPerBank - 1, 1); }
