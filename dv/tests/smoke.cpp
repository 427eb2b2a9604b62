#include <vector>

#include "../../include/bss_regs.h"
#include "tests.h"

using namespace bss;

namespace {

// A stash entry for every tag used below
Bank smoke_bank(int steer) {
  Bank bank;
  bank.reset();
  bank.mode = uint32_t(steer);
  for (int p = 0; p < kPartitions; p++) bank.part_limit[p] = 64;
  bank.tag[1] = TagEntry{kActionStashNear, false, 0, 5, 3, 0x0FF0}.encode();
  bank.tag[2] = TagEntry{kActionStashHome, false, 0, 0, 4, 0xFFFF}.encode();
  bank.tag[3] = TagEntry{kActionStashHome, true, 9, 0, 5, 0x00FF}.encode();
  bank.tag[4] = TagEntry{kActionMemory, false, 0, 0, 6, 0xFFFF}.encode();

  // Rules on AWID and windows on the line address pick the same tags
  for (int r = 0; r < 4; r++) {
    LineKey value;
    LineKey mask;
    value.awid = uint8_t(0x10 + r);
    mask.awid = 0xFF;
    uint32_t value_words[4];
    uint32_t mask_words[4];
    build_key(value, value_words);
    build_key(mask, mask_words);
    for (int i = 0; i < 4; i++) {
      bank.rule_value[r][i] = value_words[i];
      bank.rule_mask[r][i] = mask_words[i];
    }
    bank.rule_ctrl[r] = 0x80000000u | uint32_t(r + 1);
  }
  for (int w = 0; w < 4; w++) {
    uint64_t base = 0x1000 + 0x100 * uint64_t(w);
    bank.win_base_lo[w] = uint32_t(base);
    bank.win_limit_lo[w] = uint32_t(base + 0xFF);
    bank.win_ctrl[w] = 0x80000000u | uint32_t(w + 1);
  }
  return bank;
}

// The software header must give the register map of the specification
void check_register_header() {
  struct Pair {
    uint32_t header;
    uint32_t spec;
  };
  std::vector<Pair> pairs = {
      {BSS_REG_ID, reg::kId},
      {BSS_REG_STATUS, reg::kStatus},
      {BSS_REG_COMMIT, reg::kCommit},
      {BSS_REG_IRQ_STATUS, reg::kIrqStatus},
      {BSS_REG_IRQ_ENABLE, reg::kIrqEnable},
      {BSS_REG_OLD_INFLIGHT, reg::kOldInflight},
      {BSS_REG_ERRLOG_STATUS, reg::kErrlogStatus},
      {BSS_REG_ERRLOG_INFO, reg::kErrlogInfo},
      {BSS_REG_ERRLOG_ADDR_LO, reg::kErrlogAddrLo},
      {BSS_REG_ERRLOG_ADDR_HI, reg::kErrlogAddrHi},
      {BSS_REG_ERRLOG_POP, reg::kErrlogPop},
      {BSS_REG_MODE, reg::kMode},
      {BSS_REG_CLUSTER_MAP_LO, reg::kClusterMapLo},
      {BSS_REG_CLUSTER_MAP_HI, reg::kClusterMapHi},
      {BSS_REG_ACTIVE_MODE, reg::kActiveMode},
      {BSS_REG_ACTIVE_CLUSTER_MAP_LO, reg::kActiveClusterMapLo},
      {BSS_REG_ACTIVE_CLUSTER_MAP_HI, reg::kActiveClusterMapHi},
      {BSS_REG_REGULATOR_EMPTY, reg::kRegulatorEmpty},
      {BSS_REG_REFILL_PERIOD, reg::kRefillPeriod},
      {BSS_REG_ACTIVE_REFILL_PERIOD, reg::kActiveRefillPeriod},
      {BSS_REFILL_PERIOD_MASK, reg::kRefillPeriodMask},
      {BSS_REGULATOR_RATE_MASK | BSS_REGULATOR_BURST_MASK | BSS_REGULATOR_ENABLE_MASK, reg::kRegulatorMask},
      {BSS_REGULATOR_ENABLE_MASK, reg::kRegulatorEnable},
      {BSS_THROTTLE_COUNT_MAX, reg::kThrottleCountMax},
      {BSS_ID_VALUE, reg::kIdValue},
      {BSS_VERSION_VALUE, reg::kVersionValue},
      {BSS_CLUSTER_MAP_LO_RESET, reg::kClusterMapLoReset},
      {BSS_CLUSTER_MAP_HI_RESET, reg::kClusterMapHiReset},
  };
  for (int p = 0; p < kPartitions; p++) {
    pairs.push_back({bss_reg_part_ways(uint32_t(p)), reg::part_ways(p)});
    pairs.push_back({bss_reg_part_limit(uint32_t(p)), reg::part_limit(p)});
    pairs.push_back({bss_reg_active_part_ways(uint32_t(p)), reg::active_part_ways(p)});
    pairs.push_back({bss_reg_active_part_limit(uint32_t(p)), reg::active_part_limit(p)});
    pairs.push_back({bss_reg_stash_count(uint32_t(p)), reg::stash_count(p)});
    pairs.push_back({bss_reg_fallback_count(uint32_t(p)), reg::fallback_count(p)});
    pairs.push_back({bss_reg_regulator(uint32_t(p)), reg::regulator(p)});
    pairs.push_back({bss_reg_active_regulator(uint32_t(p)), reg::active_regulator(p)});
    pairs.push_back({bss_reg_throttle_count(uint32_t(p)), reg::throttle_count(p)});
  }
  for (int w = 0; w < kWindows; w++) {
    pairs.push_back({bss_reg_win_base_lo(uint32_t(w)), reg::win_base_lo(w)});
    pairs.push_back({bss_reg_win_base_hi(uint32_t(w)), reg::win_base_hi(w)});
    pairs.push_back({bss_reg_win_limit_lo(uint32_t(w)), reg::win_limit_lo(w)});
    pairs.push_back({bss_reg_win_limit_hi(uint32_t(w)), reg::win_limit_hi(w)});
    pairs.push_back({bss_reg_win_ctrl(uint32_t(w)), reg::win_ctrl(w)});
  }
  for (int r = 0; r < kRules; r++) {
    for (int k = 0; k < 4; k++) {
      pairs.push_back({bss_reg_rule_value(uint32_t(r), uint32_t(k)), reg::rule_value(r, k)});
      pairs.push_back({bss_reg_rule_mask(uint32_t(r), uint32_t(k)), reg::rule_mask(r, k)});
    }
    pairs.push_back({bss_reg_rule_ctrl(uint32_t(r)), reg::rule_ctrl(r)});
  }
  for (int i = 0; i < kTags; i += 97) pairs.push_back({bss_reg_tag_entry(uint32_t(i)), reg::tag_entry(i)});
  TagEntry entry{kActionStashHome, true, 9, 5, 17, 0x1234};
  uint32_t word = entry.encode();
  pairs.push_back({(word & BSS_TAG_ACTION_MASK) >> BSS_TAG_ACTION_SHIFT, uint32_t(entry.action)});
  pairs.push_back({(word & BSS_TAG_FORCED_SLICE_MASK) >> BSS_TAG_FORCED_SLICE_SHIFT, uint32_t(entry.forced_slice)});
  pairs.push_back({(word & BSS_TAG_CLUSTER_MASK) >> BSS_TAG_CLUSTER_SHIFT, uint32_t(entry.cluster)});
  pairs.push_back({(word & BSS_TAG_PARTITION_MASK) >> BSS_TAG_PARTITION_SHIFT, uint32_t(entry.partition)});
  pairs.push_back({(word & BSS_TAG_WAY_MASK_MASK) >> BSS_TAG_WAY_MASK_SHIFT, uint32_t(entry.way_mask)});
  for (size_t i = 0; i < pairs.size(); i++)
    if (pairs[i].header != pairs[i].spec)
      report().error("register header gives 0x%x where the specification gives 0x%x (check %zu)", pairs[i].header,
                     pairs[i].spec, i);
}

}  // namespace

// Reset, sweep, identity registers and a few writes in every steering mode
BSS_TEST(smoke) {
  check_register_header();
  bench.start();
  if (bench.read(reg::kId) != reg::kIdValue) report().error("ID register");
  bench.read(reg::kVersion);
  bench.read(reg::tag_entry(0));
  bench.read(reg::kActiveClusterMapLo);

  for (int steer = kSteerTph; steer <= kSteerOff; steer++) {
    bench.configure(smoke_bank(steer));
    for (int i = 0; i < 8; i++) {
      BurstRequest burst;
      int tag = 1 + i % 4;
      burst.awid = uint8_t(0x10 + i % 4);
      burst.addr = (0x1000 + 0x100 * uint64_t(i % 4) + uint64_t(i)) << 6;
      burst.len = uint8_t(i % 3);
      burst.user.tph = true;
      burst.user.st = uint16_t(tag);
      burst.user.rid = 0x42;
      bench.send(burst);
    }
    bench.drain();
  }
}
