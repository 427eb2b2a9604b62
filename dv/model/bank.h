#pragma once

#include <algorithm>
#include <cstdint>

#include "ecc.h"
#include "spec.h"

namespace bss {

struct LineKey {
  uint64_t line_addr = 0;
  uint8_t awid = 0;
  uint8_t prot = 0;
  uint8_t cache = 0;
  Sideband user;
};

// Table lookup without credits
struct Classification {
  int error = kCauseNone;  // sideband or reserved action
  int scope = -1;          // the line's scope, -1 when unscoped
  int steer = kSteerTph;   // the line's steering mode
  int rule = -1;           // rule that gave the tag index
  int rule_class = -1;     // and its scope class
  bool rule_skipped = false;  // a valid rule matched the key but not the line's scope, ahead of any hit
  bool found = false;      // a tag index was found
  int tag_index = -1;
  TagEntry entry{};
  bool stash = false;  // STASH_NEAR or STASH_HOME
  int slice = 0;
  uint16_t effective_mask = 0;
  EccResult ecc = EccResult::kClean;  // word of the tag index, for lines that use an entry
};

// Read data of a tag-table macro, which tests can hold at 0 or 1
enum TagFault : uint8_t { kTagReadsStored = 0, kTagStuckAtZero, kTagStuckAtOne };

// One bank of every banked table, as raw register words with reserved bits cleared
struct Bank {
  uint32_t mode;
  uint32_t cluster_lo;
  uint32_t cluster_hi;
  uint32_t refill_period;
  uint32_t part_ways[kPartitions];
  uint32_t part_limit[kPartitions];
  uint32_t regulator[kPartitions];  // REGULATOR[p]
  uint32_t win_base_lo[kWindows];
  uint32_t win_base_hi[kWindows];
  uint32_t win_limit_lo[kWindows];
  uint32_t win_limit_hi[kWindows];
  uint32_t win_ctrl[kWindows];
  uint32_t win_dir[kWindows];  // WIN_DIR[w]: [0] WRITE, [1] READ
  uint32_t rule_value[kRules][4];
  uint32_t rule_mask[kRules][4];
  uint32_t rule_ctrl[kRules];
  uint32_t rule_dir[kRules];  // RULE_DIR[r]
  uint32_t scope_rid[kScopes];  // [15:0] value, [31:16] mask
  uint32_t scope_pasid[kScopes];
  uint32_t scope_pasid_mask[kScopes];
  uint32_t scope_ctrl[kScopes];
  uint32_t tag[kTags];   // stored entry bits of each tag word
  uint8_t check[kTags];  // stored check bits, as the reset sweep leaves them in tables that tests build
  uint8_t fault[kTags];  // TagFault of the word's macro

  void reset();
  uint64_t codeword(int index) const;  // the word a read finds
  void store(int index, uint64_t word);
  EccDecoded decode_tag(int index) const { return ecc_decode(codeword(index)); }

  int steer() const { return int(mode & 3); }
  bool donor_mode() const { return (mode >> 4) & 1; }
  int donor() const { return int((mode >> 8) & 0x1F); }
  bool read_hint() const { return mode & reg::kModeReadHint; }
  int cluster_slice(int cluster) const;
  uint64_t window_base(int w) const;
  uint64_t window_limit(int w) const;
  uint16_t ways(int p) const { return uint16_t(part_ways[p]); }
  int limit(int p) const { return int(part_limit[p] & 0xFFF); }

  // Regulator settings. A test sets them here and loads the bank with Bench::configure or load_shadow, which
  // write REGULATOR[p] and REFILL_PERIOD like every other shadow word.
  void set_regulator(int p, bool enable, int rate, int burst) {
    regulator[p] = reg::regulator_word(enable, rate, burst);
  }
  void set_refill_period(int cycles) { refill_period = uint32_t(cycles) & reg::kRefillPeriodMask; }
  bool regulated(int p) const { return regulator[p] >> 31; }
  int rate(int p) const { return int(regulator[p] & 0xFFF); }
  int burst(int p) const { return int((regulator[p] >> 16) & 0xFFF); }
  int period() const { return std::max(1, int(refill_period & reg::kRefillPeriodMask)); }  // 0 acts as 1

  // Scope entries and rule classes, loaded like the regulator settings
  void set_scope(int s, bool valid, int steer, int tag_base, int tag_size, uint16_t rid, uint16_t rid_mask,
                 uint32_t pasid, uint32_t pasid_mask);
  void set_rule_class(int r, int rule_class, int scope);
  bool scope_valid(int s) const { return scope_ctrl[s] >> 31; }
  int scope_steer(int s) const { return int((scope_ctrl[s] >> 28) & 3); }
  int scope_tag_base(int s) const { return int(scope_ctrl[s] & 0x3FF); }
  int scope_tag_size(int s) const { return std::min(kTags, int((scope_ctrl[s] >> 16) & 0x7FF)); }  // above 1024 acts as 1024
  int rule_class(int r) const { return int((rule_ctrl[r] >> 16) & 3); }
  int rule_scope(int r) const { return int((rule_ctrl[r] >> 20) & 0x1F); }
  int scope_of(uint16_t rid, uint32_t pasid) const;  // -1 when unscoped
  bool rule_applies(int r, int scope) const;

  // Pointer to the word at a shadow register address and its writable bits, or null
  uint32_t* word(uint16_t addr, uint32_t* writable);
  const uint32_t* word(uint16_t addr) const;

  // A read's classification applies only the rules and windows with their READ enable
  Classification classify(const LineKey& key, bool read = false) const;
};

// Key bits [111:0] as four words in the RULE_VALUE layout
void build_key(const LineKey& key, uint32_t words[4]);

}  // namespace bss
