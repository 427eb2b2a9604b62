#pragma once

#include <algorithm>
#include <vector>

#include "tests.h"

namespace bss {

// RANDOM SCOPE TABLES

// What the scope entries are drawn against
struct ScopeDraw {
  std::vector<uint16_t> rids;    // requester IDs of the traffic
  std::vector<uint32_t> pasids;  // PASIDs that the traffic sends now and then
  int entries_max = 12;          // valid or not, placed anywhere in the 32
  int tag_span = 64;             // ST values the traffic sends in range, 0 to tag_span - 1
  BankOptions tags;              // for the tag entries of a scope's range
};

inline int random_tag_size(Random& rng, int tag_span) {
  switch (rng.range(0, 7)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return int(rng.range(2, tag_span - 1));
    case 3: return tag_span;
    case 4: return int(rng.range(tag_span + 1, 1023));
    case 5: return 1024;
    case 6: return int(rng.range(1025, 2047));  // acts as 1024
    default: return tag_span;
  }
}

inline int random_tag_base(Random& rng, int size) {
  switch (rng.range(0, 4)) {
    case 0: return 0;
    case 1: return 1023;
    case 2: return size > 0 && size <= kTags ? kTags - size : int(rng.range(0, 1023));  // ends on the last entry
    case 3: return int(rng.range(960, 1023));  // wraps for most sizes
    default: return int(rng.range(0, 1023));
  }
}

inline uint16_t random_rid_mask(Random& rng) {
  switch (rng.range(0, 5)) {
    case 0:
    case 1: return 0xFFFF;
    case 2: return uint16_t(0xFFFF << rng.range(1, 3));
    case 3: return 0;
    case 4: return uint16_t(rng.next() | 0xFF00);
    default: return uint16_t(rng.next());
  }
}

// Tag entries of the scope's range that the traffic reaches are drawn afresh, so scoped TPH lines stash
inline void fill_scope_tags(Bank& bank, Random& rng, const ScopeDraw& draw, int base, int size) {
  std::vector<uint64_t> no_lines;
  Bank fresh = random_bank(rng, draw.tags, no_lines);
  int reach = std::min(std::min(size, kTags), draw.tag_span);
  for (int k = 0; k < reach; k++) {
    int index = (base + k) % kTags;
    bank.tag[index] = fresh.tag[draw.tags.tag_min + k % (draw.tags.tag_max - draw.tags.tag_min + 1)];
  }
}

// One entry with every field drawn, and the tags it reaches in TPH mode
inline void random_scope(Bank& bank, Random& rng, const ScopeDraw& draw, int s) {
  bool valid = rng.chance(0.85);
  int steer = int(rng.range(0, 5));
  if (steer > 3) steer = kSteerTph;
  int size = random_tag_size(rng, draw.tag_span);
  int base = random_tag_base(rng, size);

  uint16_t rid = draw.rids.empty() ? uint16_t(rng.next()) : rng.pick(draw.rids);
  uint16_t rid_mask = random_rid_mask(rng);
  uint32_t pasid = uint32_t(rng.next()) & 0xFFFFF;
  uint32_t pasid_mask = 0;
  switch (rng.range(0, 4)) {
    case 0:
    case 1: break;
    case 2: pasid_mask = (1u << rng.range(1, 3)) - 1; break;
    case 3:
      pasid_mask = 0xFFFFF;
      if (!draw.pasids.empty()) pasid = rng.pick(draw.pasids);
      break;
    default: pasid_mask = uint32_t(rng.next()) & 0xFFFFF; break;
  }
  bank.set_scope(s, valid, steer, base, size, rid, rid_mask, pasid, pasid_mask);
  if (valid && steer == kSteerTph) fill_scope_tags(bank, rng, draw, base, size);
}

inline void clear_scopes(Bank& bank) {
  for (int s = 0; s < kScopes; s++) bank.set_scope(s, false, 0, 0, 0, 0, 0, 0, 0);
  for (int r = 0; r < kRules; r++) bank.set_rule_class(r, kClassUnscoped, 0);
}

inline std::vector<int> valid_scopes(const Bank& bank) {
  std::vector<int> scopes;
  for (int s = 0; s < kScopes; s++)
    if (bank.scope_valid(s)) scopes.push_back(s);
  return scopes;
}

// A class for one rule; SCOPE rules mostly name a valid entry
inline void random_rule_class(Bank& bank, Random& rng, int r) {
  std::vector<int> scopes = valid_scopes(bank);
  int scope = scopes.empty() || rng.chance(0.25) ? int(rng.range(0, kScopes - 1)) : rng.pick(scopes);
  int draw = int(rng.range(0, 19));
  int rule_class = draw < 7 ? kClassUnscoped : draw < 12 ? kClassAll : draw < 18 ? kClassScope : kClassNone;
  bank.set_rule_class(r, rule_class, scope);
}

// A new table of a few entries and new classes on every rule
inline void randomize_scopes(Bank& bank, Random& rng, const ScopeDraw& draw) {
  clear_scopes(bank);
  int entries = int(rng.range(1, draw.entries_max));
  for (int i = 0; i < entries; i++) random_scope(bank, rng, draw, int(rng.range(0, kScopes - 1)));
  for (int r = 0; r < kRules; r++) random_rule_class(bank, rng, r);

  // The catch-all rule reaches every line now and then
  if (rng.chance(0.5)) bank.set_rule_class(kRules - 1, kClassAll, 0);
}

// Small changes between commits: an entry redrawn, switched on or off, moved in the tag table, or a rule reclassed
inline void mutate_scopes(Bank& bank, Random& rng, const ScopeDraw& draw, int changes) {
  for (int change = 0; change < changes; change++) {
    int s = int(rng.range(0, kScopes - 1));
    switch (rng.range(0, 4)) {
      case 0: random_scope(bank, rng, draw, s); break;
      case 1:
        // An entry never drawn has zero masks and would take every line, so it is drawn rather than switched on
        if (bank.scope_ctrl[s] == 0 && bank.scope_rid[s] == 0)
          random_scope(bank, rng, draw, s);
        else
          bank.scope_ctrl[s] ^= 0x80000000u;
        break;
      case 2: {
        int size = random_tag_size(rng, draw.tag_span);
        int base = random_tag_base(rng, size);
        bank.scope_ctrl[s] = reg::scope_ctrl_word(bank.scope_valid(s), bank.scope_steer(s), base, size);
        fill_scope_tags(bank, rng, draw, base, size);
        break;
      }
      default: random_rule_class(bank, rng, int(rng.range(0, kRules - 1))); break;
    }
  }
}

// A scope table with the given chance, else no valid entry and every rule back to UNSCOPED.
// A table that already has entries is changed a little half the time, which costs fewer shadow writes.
inline bool draw_scopes_or_none(Bank& bank, Random& rng, const ScopeDraw& draw, double chance) {
  if (!rng.chance(chance)) {
    clear_scopes(bank);
    return false;
  }
  if (!valid_scopes(bank).empty() && rng.chance(0.5))
    mutate_scopes(bank, rng, draw, int(rng.range(1, 4)));
  else
    randomize_scopes(bank, rng, draw);
  return true;
}

// Entries drawn against the requester IDs of both ports of a random stream and its tag range
inline ScopeDraw stream_scope_draw(const BankOptions& tags, const TrafficProfile& profile) {
  ScopeDraw draw;
  for (int port = 0; port < kPorts; port++)
    for (int k = 0; k < profile.rid_count; k++) draw.rids.push_back(uint16_t((port ? 0x200 : 0x100) + k));
  draw.tag_span = profile.tag_max + 1;
  draw.tags = tags;
  return draw;
}

}  // namespace bss
