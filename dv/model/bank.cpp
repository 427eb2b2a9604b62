#include "bank.h"

#include <cstring>

namespace bss {

void Bank::reset() {
  std::memset(this, 0, sizeof(*this));
  cluster_lo = reg::kClusterMapLoReset;
  cluster_hi = reg::kClusterMapHiReset;
  for (int p = 0; p < kPartitions; p++) part_ways[p] = reg::kPartWaysReset;
  for (int w = 0; w < kWindows; w++) win_dir[w] = reg::kDirWrite;
  for (int r = 0; r < kRules; r++) rule_dir[r] = reg::kDirWrite;
  for (int index = 0; index < kTags; index++) store(index, ecc_codeword(0));
}

uint64_t Bank::codeword(int index) const {
  if (fault[index] == kTagStuckAtZero) return 0;
  if (fault[index] == kTagStuckAtOne) return kWordMask;
  return (uint64_t(check[index] & 0x7F) << 32) | tag[index];
}

void Bank::store(int index, uint64_t word) {
  tag[index] = uint32_t(word);
  check[index] = uint8_t((word >> 32) & 0x7F);
}

int Bank::cluster_slice(int cluster) const {
  uint32_t word = cluster < 8 ? cluster_lo : cluster_hi;
  return int((word >> (4 * (cluster & 7))) & 0xF);
}

uint64_t Bank::window_base(int w) const {
  return (uint64_t(win_base_hi[w] & 0x3FF) << 32) | win_base_lo[w];
}

uint64_t Bank::window_limit(int w) const {
  return (uint64_t(win_limit_hi[w] & 0x3FF) << 32) | win_limit_lo[w];
}

uint32_t* Bank::word(uint16_t addr, uint32_t* writable) {
  if (addr & 3) return nullptr;
  uint32_t mask = 0xFFFFFFFF;
  uint32_t* result = nullptr;
  if (addr == reg::kMode) {
    result = &mode;
    mask = 0x11F13;
  } else if (addr == reg::kClusterMapLo) {
    result = &cluster_lo;
  } else if (addr == reg::kClusterMapHi) {
    result = &cluster_hi;
  } else if (addr == reg::kRefillPeriod) {
    result = &refill_period;
    mask = reg::kRefillPeriodMask;
  } else if (addr >= 0x0100 && addr < 0x0200) {
    int p = (addr - 0x0100) / 8;
    if (addr & 4) {
      result = &part_limit[p];
      mask = 0xFFF;
    } else {
      result = &part_ways[p];
      mask = 0xFFFF;
    }
  } else if (addr >= reg::regulator(0) && addr <= reg::regulator(kPartitions - 1)) {
    result = &regulator[(addr - reg::regulator(0)) / 4];
    mask = reg::kRegulatorMask;
  } else if (addr >= 0x0800 && addr < 0x0A00) {
    int w = (addr - 0x0800) / 32;
    switch ((addr - 0x0800) % 32) {
      case 0x00: result = &win_base_lo[w]; break;
      case 0x04: result = &win_base_hi[w]; mask = 0x3FF; break;
      case 0x08: result = &win_limit_lo[w]; break;
      case 0x0C: result = &win_limit_hi[w]; mask = 0x3FF; break;
      case 0x10: result = &win_ctrl[w]; mask = 0x800003FF; break;
      case 0x14: result = &win_dir[w]; mask = 0x3; break;
      default: break;
    }
  } else if (addr >= reg::scope_rid(0) && addr <= reg::scope_ctrl(kScopes - 1)) {
    int s = (addr - reg::scope_rid(0)) / 16;
    switch ((addr - reg::scope_rid(0)) % 16) {
      case 0x0: result = &scope_rid[s]; break;
      case 0x4: result = &scope_pasid[s]; mask = reg::kScopePasidMask; break;
      case 0x8: result = &scope_pasid_mask[s]; mask = reg::kScopePasidMask; break;
      default: result = &scope_ctrl[s]; mask = reg::kScopeCtrlMask; break;
    }
  } else if (addr >= 0x1000 && addr < 0x2000) {
    int r = (addr - 0x1000) / 64;
    int offset = (addr - 0x1000) % 64;
    if (offset < 0x10) {
      result = &rule_value[r][offset / 4];
      if (offset == 0x0C) mask = 0xFFFF;
    } else if (offset < 0x20) {
      result = &rule_mask[r][(offset - 0x10) / 4];
      if (offset == 0x1C) mask = 0xFFFF;
    } else if (offset == 0x20) {
      result = &rule_ctrl[r];
      mask = reg::kRuleCtrlMask;
    } else if (offset == 0x24) {
      result = &rule_dir[r];
      mask = 0x3;
    }
  } else if (addr >= 0x4000 && addr < 0x5000) {
    result = &tag[(addr - 0x4000) / 4];
  }
  if (writable) *writable = mask;
  return result;
}

const uint32_t* Bank::word(uint16_t addr) const { return const_cast<Bank*>(this)->word(addr, nullptr); }

void Bank::set_scope(int s, bool valid, int steer, int tag_base, int tag_size, uint16_t rid, uint16_t rid_mask,
                     uint32_t pasid, uint32_t pasid_mask) {
  scope_rid[s] = uint32_t(rid) | (uint32_t(rid_mask) << 16);
  scope_pasid[s] = pasid & reg::kScopePasidMask;
  scope_pasid_mask[s] = pasid_mask & reg::kScopePasidMask;
  scope_ctrl[s] = reg::scope_ctrl_word(valid, steer, tag_base, tag_size);
}

void Bank::set_rule_class(int r, int rule_class, int scope) {
  uint32_t fields = reg::rule_ctrl_word(false, rule_class, scope, 0);
  rule_ctrl[r] = (rule_ctrl[r] & ~reg::rule_ctrl_word(false, 3, 0x1F, 0)) | fields;
}

int Bank::scope_of(uint16_t rid, uint32_t pasid) const {
  for (int s = 0; s < kScopes; s++) {
    if (!scope_valid(s)) continue;
    uint32_t rid_value = scope_rid[s] & 0xFFFF;
    uint32_t rid_mask = scope_rid[s] >> 16;
    if (((rid ^ rid_value) & rid_mask) != 0) continue;
    if (((pasid ^ scope_pasid[s]) & scope_pasid_mask[s] & reg::kScopePasidMask) != 0) continue;
    return s;
  }
  return -1;
}

bool Bank::rule_applies(int r, int scope) const {
  switch (rule_class(r)) {
    case kClassUnscoped: return scope < 0;
    case kClassAll: return true;
    case kClassScope: return scope >= 0 && rule_scope(r) == scope;
    default: return false;
  }
}

void build_key(const LineKey& key, uint32_t words[4]) {
  using u128 = unsigned __int128;
  u128 value = (u128(key.line_addr & kLineAddrMask) << 70) | (u128(key.user.rid) << 54) |
               (u128(key.user.pasid & 0xFFFFF) << 34) | (u128(key.user.tph) << 33) |
               (u128(key.user.ph & 3) << 31) | (u128(key.user.st) << 15) | (u128(key.awid) << 7) |
               (u128(key.prot & 7) << 4) | u128(key.cache & 0xF);
  for (int i = 0; i < 4; i++) words[i] = uint32_t(value >> (32 * i));
  words[3] &= 0xFFFF;
}

Classification Bank::classify(const LineKey& key, bool read) const {
  const uint32_t direction = read ? reg::kDirRead : reg::kDirWrite;
  Classification result;
  const Sideband& user = key.user;
  int scope = scope_of(user.rid, user.pasid & reg::kScopePasidMask);
  result.scope = scope;
  result.steer = scope >= 0 ? scope_steer(scope) : steer();

  // Malformed sideband
  if (!user.tph && (user.ph != 0 || user.st != 0)) {
    result.error = kCauseNoTph;
    return result;
  }
  if (result.steer == kSteerTph && user.tph) {
    int size = scope >= 0 ? scope_tag_size(scope) : kTags;
    if (user.st >= size) {
      result.error = scope >= 0 ? kCauseScopeRange : kCauseStRange;
      return result;
    }
  }

  // Tag index by mode
  switch (result.steer) {
    case kSteerTph:
      if (user.tph) {
        result.found = true;
        result.tag_index = scope >= 0 ? (scope_tag_base(scope) + user.st) % kTags : user.st;
      }
      break;
    case kSteerRule: {
      uint32_t words[4];
      build_key(key, words);
      for (int r = 0; r < kRules && !result.found; r++) {
        if (!(rule_ctrl[r] >> 31) || !(rule_dir[r] & direction)) continue;
        bool match = true;
        for (int i = 0; i < 4; i++)
          if ((words[i] & rule_mask[r][i]) != (rule_value[r][i] & rule_mask[r][i])) match = false;
        if (match && !rule_applies(r, scope)) {
          result.rule_skipped = true;
          continue;
        }
        if (match) {
          result.found = true;
          result.rule = r;
          result.rule_class = rule_class(r);
          result.tag_index = int(rule_ctrl[r] & 0x3FF);
        }
      }
      break;
    }
    case kSteerWindow:
      for (int w = 0; w < kWindows && !result.found; w++) {
        if (!(win_ctrl[w] >> 31) || !(win_dir[w] & direction)) continue;
        uint64_t line = key.line_addr & kLineAddrMask;
        if (window_base(w) <= line && line <= window_limit(w)) {
          result.found = true;
          result.tag_index = int(win_ctrl[w] & 0x3FF);
        }
      }
      break;
    default:
      break;
  }
  if (!result.found) return result;

  // Tag word check, then entry and action
  EccDecoded word = decode_tag(result.tag_index);
  result.ecc = word.result;
  if (word.result == EccResult::kUncorrectable) return result;
  result.entry = TagEntry::decode(word.entry);
  const TagEntry& entry = result.entry;
  if (entry.action == kActionReserved) {
    result.error = kCauseReservedAction;
    return result;
  }
  if (entry.action == kActionMemory) return result;
  result.stash = true;
  result.slice = entry.action == kActionStashNear ? cluster_slice(entry.cluster) : home_slice(key.line_addr);
  if (entry.forced_valid) result.slice = entry.forced_slice;
  result.effective_mask = uint16_t(entry.way_mask & ways(entry.partition));
  return result;
}

}  // namespace bss
