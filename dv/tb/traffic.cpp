#include "traffic.h"

#include <algorithm>

namespace bss {

namespace {

Sideband make_sideband(const TrafficProfile& profile, Random& rng) {
  Sideband user;
  user.pasid = uint32_t(rng.next() & 0xFFFFF);
  user.rid = uint16_t(profile.rid_base + rng.range(0, profile.rid_count - 1));
  if (rng.chance(profile.malformed)) {
    if (rng.chance(0.5)) {
      user.tph = false;
      user.ph = uint8_t(rng.range(0, 3));
      user.st = uint16_t(rng.range(0, 3) == 0 ? 0 : rng.range(1, 0xFFFF));
      if (user.ph == 0 && user.st == 0) user.st = 1;
    } else {
      user.tph = true;
      user.ph = uint8_t(rng.range(0, 3));
      user.st = uint16_t(rng.range(kTags, 0xFFFF));
    }
  } else if (rng.chance(profile.tph_absent)) {
    user.tph = false;
  } else {
    user.tph = true;
    user.ph = uint8_t(rng.range(0, 3));
    user.st = uint16_t(rng.range(profile.tag_min, profile.tag_max));
  }
  return user;
}

uint64_t pick_line(const TrafficProfile& profile, Random& rng) {
  if (!profile.lines.empty() && rng.chance(profile.pool_chance)) return rng.pick(profile.lines);
  return rng.next() & kLineAddrMask;
}

}  // namespace

BurstRequest make_burst(const TrafficProfile& profile, Random& rng) {
  BurstRequest burst;
  burst.awid = uint8_t(rng.range(0, profile.id_count - 1));
  burst.cache = uint8_t(rng.range(0, 15));
  burst.prot = uint8_t(rng.range(0, 7));
  burst.lock = rng.chance(0.05);
  burst.user = make_sideband(profile, rng);
  uint64_t line = pick_line(profile, rng);
  uint64_t page_offset = (line & 63) << 6;

  if (rng.chance(profile.narrow)) {
    burst.size = uint8_t(rng.range(0, 5));
    uint64_t bytes = uint64_t(1) << burst.size;
    uint64_t offset = uint64_t(rng.range(0, 63)) & ~(bytes - 1);
    if (rng.chance(0.2)) offset = uint64_t(rng.range(0, 63));  // unaligned first beat
    burst.len = uint8_t(rng.range(0, 7));
    while (burst.len > 0 && page_offset + offset + (uint64_t(burst.len) + 1) * bytes > 4096) burst.len--;
    burst.addr = (line << 6) | offset;
  } else if (rng.chance(profile.fixed)) {
    burst.burst = kBurstFixed;
    burst.size = uint8_t(rng.chance(0.5) ? 6 : rng.range(0, 5));
    uint64_t bytes = uint64_t(1) << burst.size;
    burst.addr = (line << 6) | (uint64_t(rng.range(0, 63)) & ~(bytes - 1));
    burst.len = uint8_t(rng.range(0, 3));
  } else if (rng.chance(profile.wrap)) {
    burst.burst = kBurstWrap;
    burst.size = uint8_t(rng.range(3, 6));
    static const int lengths[] = {1, 3, 7, 15};
    burst.len = uint8_t(lengths[rng.range(0, 3)]);
    uint64_t bytes = uint64_t(1) << burst.size;
    burst.addr = (line << 6) | (uint64_t(rng.range(0, 63)) & ~(bytes - 1));
  } else {
    burst.len = uint8_t(rng.range(profile.len_min, profile.len_max));
    uint64_t index = line & 63;
    if (index + burst.len > 63) line -= index + burst.len - 63;
    burst.addr = line << 6;
  }

  if (rng.chance(profile.odd)) {
    if (burst.burst == kBurstIncr && rng.chance(0.5))
      burst.burst = kBurstReserved;
    else if (burst.size == 6)
      burst.size = 7;
  }
  return burst;
}

ReadRequest make_read(const TrafficProfile& profile, Random& rng) {
  ReadRequest read;
  read.arid = uint8_t(rng.range(0, 255));
  read.cache = uint8_t(rng.range(0, 15));
  read.prot = uint8_t(rng.range(0, 7));
  uint64_t line = pick_line(profile, rng);
  if (rng.chance(0.2)) {
    read.burst = kBurstWrap;
    read.len = uint8_t(rng.chance(0.5) ? 3 : 1);
    read.addr = line << 6;
  } else {
    read.len = uint8_t(rng.range(0, 3));
    uint64_t index = line & 63;
    if (index + read.len > 63) line -= index + read.len - 63;
    read.addr = line << 6;
  }
  if (profile.read_sideband) read.user = make_sideband(profile, rng);
  return read;
}

std::vector<uint64_t> make_line_pool(Random& rng, int pages, int lines_per_page) {
  std::vector<uint64_t> pool;
  for (int page = 0; page < pages; page++) {
    uint64_t base = (rng.next() & (kLineAddrMask >> 6)) << 6;
    for (int i = 0; i < lines_per_page; i++) pool.push_back(base | uint64_t(rng.range(0, 63)));
  }
  return pool;
}

Bank random_bank(Random& rng, const BankOptions& options, const std::vector<uint64_t>& pool) {
  Bank bank;
  bank.reset();
  int steer = options.steer >= 0 ? options.steer : int(rng.range(0, 2));
  bool donor_mode = options.donor_mode >= 0 ? options.donor_mode != 0 : rng.chance(0.5);
  int donor = int(rng.range(0, kPartitions - 1));
  bank.mode = uint32_t(steer) | (uint32_t(donor_mode) << 4) | (uint32_t(donor) << 8);
  bank.cluster_lo = uint32_t(rng.next());
  bank.cluster_hi = uint32_t(rng.next());

  // Partitions
  for (int p = 0; p < kPartitions; p++) {
    uint16_t ways = uint16_t(rng.next() | rng.next());
    if (rng.chance(options.narrow_ways)) ways = rng.chance(0.3) ? 0 : uint16_t(1u << rng.range(0, 15));
    if (p == donor && ways == 0) ways = 0x00F0;
    bank.part_ways[p] = ways;
    bank.part_limit[p] = uint32_t(rng.range(options.limit_min, options.limit_max));
  }

  // Tag entries
  for (int i = options.tag_min; i <= options.tag_max; i++) {
    TagEntry entry{};
    if (rng.chance(options.reserved))
      entry.action = kActionReserved;
    else if (rng.chance(options.stash))
      entry.action = rng.chance(0.5) ? kActionStashNear : kActionStashHome;
    else
      entry.action = kActionMemory;
    entry.forced_valid = rng.chance(options.forced);
    entry.forced_slice = int(rng.range(0, 15));
    entry.cluster = int(rng.range(0, 15));
    entry.partition = int(rng.range(0, 7));
    entry.way_mask = rng.chance(0.7) ? 0xFFFF : uint16_t(rng.next());
    bank.tag[i] = entry.encode();
  }

  // Windows
  for (int w = 0; w < kWindows; w++) {
    if (rng.chance(0.2) || pool.empty()) continue;
    uint64_t base = rng.pick(pool) - uint64_t(rng.range(0, 3));
    uint64_t limit = base + uint64_t(rng.range(0, 24));
    if (w == kWindows - 1) {
      base = 0;
      limit = kLineAddrMask;
    }
    bank.win_base_lo[w] = uint32_t(base);
    bank.win_base_hi[w] = uint32_t(base >> 32) & 0x3FF;
    bank.win_limit_lo[w] = uint32_t(limit);
    bank.win_limit_hi[w] = uint32_t(limit >> 32) & 0x3FF;
    bank.win_ctrl[w] = 0x80000000u | uint32_t(rng.range(options.tag_min, options.tag_max));
  }

  // Rules on AWID, RID, page or steering tag, with a catch-all last
  for (int r = 0; r < kRules; r++) {
    if (rng.chance(0.3)) continue;
    LineKey value;
    LineKey mask;
    switch (rng.range(0, 3)) {
      case 0:
        value.awid = uint8_t(rng.range(0, 255));
        mask.awid = uint8_t(rng.chance(0.5) ? 0xFF : 0x0F);
        break;
      case 1:
        value.user.rid = uint16_t(0x100 + rng.range(0, 7));
        mask.user.rid = 0xFFFF;
        break;
      case 2:
        value.line_addr = pool.empty() ? 0 : rng.pick(pool);
        mask.line_addr = kLineAddrMask & ~uint64_t(63);
        break;
      default:
        value.user.st = uint16_t(rng.range(0, 63));
        mask.user.st = 0x003F;
        value.user.tph = true;
        mask.user.tph = true;
        break;
    }
    if (r == kRules - 1) mask = LineKey();
    uint32_t value_words[4];
    uint32_t mask_words[4];
    build_key(value, value_words);
    build_key(mask, mask_words);
    for (int i = 0; i < 4; i++) {
      bank.rule_value[r][i] = value_words[i];
      bank.rule_mask[r][i] = mask_words[i];
    }
    bank.rule_ctrl[r] = 0x80000000u | uint32_t(rng.range(options.tag_min, options.tag_max));
  }
  return bank;
}

void mutate_bank(Bank& bank, Random& rng, int changes, const BankOptions& options, const std::vector<uint64_t>& pool) {
  Bank fresh = random_bank(rng, options, pool);
  for (int change = 0; change < changes; change++) {
    switch (rng.range(0, 5)) {
      case 0:
      case 1: {
        int index = int(rng.range(options.tag_min, options.tag_max));
        bank.tag[index] = fresh.tag[index];
        break;
      }
      case 2: {
        int p = int(rng.range(0, kPartitions - 1));
        bank.part_ways[p] = fresh.part_ways[p];
        bank.part_limit[p] = fresh.part_limit[p];
        break;
      }
      case 3:
        bank.mode = (bank.mode & 3) | (fresh.mode & ~3u);
        if (options.steer < 0 && rng.chance(0.3)) bank.mode = fresh.mode;
        bank.cluster_lo = fresh.cluster_lo;
        break;
      case 4: {
        int w = int(rng.range(0, kWindows - 2));
        bank.win_base_lo[w] = fresh.win_base_lo[w];
        bank.win_base_hi[w] = fresh.win_base_hi[w];
        bank.win_limit_lo[w] = fresh.win_limit_lo[w];
        bank.win_limit_hi[w] = fresh.win_limit_hi[w];
        bank.win_ctrl[w] = fresh.win_ctrl[w];
        break;
      }
      default: {
        int r = int(rng.range(0, kRules - 2));
        for (int i = 0; i < 4; i++) {
          bank.rule_value[r][i] = fresh.rule_value[r][i];
          bank.rule_mask[r][i] = fresh.rule_mask[r][i];
        }
        bank.rule_ctrl[r] = fresh.rule_ctrl[r];
        break;
      }
    }
  }
}

Bank stream_bank(Random& rng, double stash_fraction, int tag_count) {
  Bank bank;
  bank.reset();
  bank.mode = kSteerTph;
  for (int p = 0; p < kPartitions; p++) {
    bank.part_ways[p] = 0xFFFF;
    bank.part_limit[p] = 0xFFF;
  }
  int stash_tags = int(stash_fraction * tag_count + 0.5);
  for (int i = 0; i < tag_count; i++) {
    TagEntry entry{};
    entry.action = i < stash_tags ? kActionStashHome : kActionMemory;
    entry.partition = int(rng.range(0, kPartitions - 1));
    entry.way_mask = 0xFFFF;
    bank.tag[i] = entry.encode();
  }
  return bank;
}

}  // namespace bss
