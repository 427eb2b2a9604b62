#pragma once

#include <cstdint>

namespace bss {

// A prediction that may hold, or may go either way
enum class Tri { kNo, kYes, kMaybe };

// GEOMETRY
constexpr int kSlices = 16;
constexpr int kPartitions = 32;
constexpr int kClusters = 16;
constexpr int kRules = 64;
constexpr int kWindows = 16;
constexpr int kTags = 1024;
constexpr int kScopes = 32;
constexpr int kChannels = kSlices + 1;
constexpr int kMemoryChannel = kSlices;
constexpr int kErrlogDepth = 16;
constexpr int kSliceOutstanding = 32;
constexpr int kMemoryOutstanding = 64;
constexpr int kTrackerEntries = 128;
constexpr int kBurstRecords = 128;  // per upstream port
constexpr int kLineBytes = 64;
constexpr uint64_t kPageBytes = 4096;  // no burst crosses one
constexpr int kArQueueDepth = 8;     // per upstream port
constexpr int kReadTable = 128;      // outstanding reads on the memory port
constexpr int kHintSlots = 32;
constexpr int kReadLinesMax = 64;    // lines of one read's range, one 4 KB page
constexpr int kTokenFloor = -63;
constexpr uint64_t kLineAddrMask = (uint64_t(1) << 42) - 1;
constexpr uint64_t kAddrMask = (uint64_t(1) << 48) - 1;

// PERFORMANCE TARGETS
constexpr int kLatencyLimit = 8;
constexpr double kAcceptanceTarget = 0.95;
constexpr int kCommitStallLimit = 0;
constexpr int kReleaseLimit = 256;
constexpr int kInitDoneLimit = 300;
constexpr int kSweepCycles = 128;
constexpr int kTagReadWaits = 1;  // a TAG_ENTRY read after INIT_DONE that the lock does not refuse

// RESET
constexpr int kResetReleaseEdges = 3;  // rising edges from rst_n high to the first cycle out of reset

// BANDWIDTH REGULATORS
constexpr int kTokenMax = 0xFFF;     // 12-bit token count
constexpr int kPeriodMax = 0xFFFF;   // 16-bit period counter

// ENCODINGS
enum Steer { kSteerTph = 0, kSteerRule = 1, kSteerWindow = 2, kSteerOff = 3 };
enum Action { kActionMemory = 0, kActionStashNear = 1, kActionStashHome = 2, kActionReserved = 3 };
enum Burst { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2, kBurstReserved = 3 };
enum Resp { kRespOkay = 0, kRespExokay = 1, kRespSlverr = 2, kRespDecerr = 3 };

enum Cause {
  kCauseNone = 0,
  kCauseStRange = 1,
  kCauseNoTph = 2,
  kCauseReservedAction = 3,
  kCauseRspIdle = 4,
  kCauseRspTag = 5,
  kCauseAckInWindow = 6,
  kCauseCreditUnderflow = 7,
  kCauseMemWrite = 8,
  kCauseTagEccUncorrectable = 9,
  kCauseScopeRange = 10,
};

// Scope classes of RULE_CTRL
enum RuleClass { kClassUnscoped = 0, kClassAll = 1, kClassScope = 2, kClassNone = 3 };

inline int worse_resp(int a, int b) {
  if (a == kRespDecerr || b == kRespDecerr) return kRespDecerr;
  if (a == kRespSlverr || b == kRespSlverr) return kRespSlverr;
  return kRespOkay;
}

// AWUSER
struct Sideband {
  uint32_t pasid = 0;
  uint16_t rid = 0;
  uint16_t st = 0;
  uint8_t ph = 0;
  bool tph = false;

  uint64_t pack() const {
    return (uint64_t(pasid & 0xFFFFF) << 35) | (uint64_t(rid) << 19) | (uint64_t(st) << 3) |
           (uint64_t(ph & 3) << 1) | uint64_t(tph);
  }
};

// TAG ENTRY
struct TagEntry {
  int action;
  bool forced_valid;
  int forced_slice;
  int cluster;
  int partition;
  uint16_t way_mask;

  static TagEntry decode(uint32_t word) {
    return TagEntry{int(word >> 30), bool((word >> 29) & 1), int((word >> 25) & 0xF),
                    int((word >> 21) & 0xF), int((word >> 16) & 0x1F), uint16_t(word)};
  }
  uint32_t encode() const {
    return (uint32_t(action & 3) << 30) | (uint32_t(forced_valid) << 29) |
           (uint32_t(forced_slice & 0xF) << 25) | (uint32_t(cluster & 0xF) << 21) |
           (uint32_t(partition & 0x1F) << 16) | way_mask;
  }
};

inline int home_slice(uint64_t line_addr) {
  int folded = 0;
  for (int k = 0; k < 11; k++) folded ^= int((line_addr >> (4 * k)) & 0xF);
  return folded;
}

// REGISTER MAP
namespace reg {
constexpr uint16_t kId = 0x0000;
constexpr uint16_t kVersion = 0x0004;
constexpr uint16_t kStatus = 0x0008;
constexpr uint16_t kCommit = 0x000C;
constexpr uint16_t kIrqStatus = 0x0010;
constexpr uint16_t kIrqEnable = 0x0014;
constexpr uint16_t kOldInflight = 0x0018;
constexpr uint16_t kRegulatorEmpty = 0x001C;
constexpr uint16_t kErrlogStatus = 0x0020;
constexpr uint16_t kErrlogInfo = 0x0024;
constexpr uint16_t kErrlogAddrLo = 0x0028;
constexpr uint16_t kErrlogAddrHi = 0x002C;
constexpr uint16_t kErrlogPop = 0x0030;
constexpr uint16_t kErrlogTag = 0x0034;
constexpr uint16_t kScopeError = 0x0038;
constexpr uint16_t kEccStatus = 0x0060;
constexpr uint16_t kEccCorrected = 0x0064;
constexpr uint16_t kEccUncorrectable = 0x0068;
constexpr uint16_t kEccInjectLo = 0x0070;
constexpr uint16_t kEccInjectHi = 0x0074;
constexpr uint16_t kHintDropped = 0x0078;
constexpr uint16_t kMode = 0x0040;
constexpr uint16_t kClusterMapLo = 0x0044;
constexpr uint16_t kClusterMapHi = 0x0048;
constexpr uint16_t kRefillPeriod = 0x004C;
constexpr uint16_t kActiveMode = 0x0050;
constexpr uint16_t kActiveClusterMapLo = 0x0054;
constexpr uint16_t kActiveClusterMapHi = 0x0058;
constexpr uint16_t kActiveRefillPeriod = 0x005C;
constexpr uint16_t part_ways(int p) { return uint16_t(0x0100 + 8 * p); }
constexpr uint16_t part_limit(int p) { return uint16_t(0x0104 + 8 * p); }
constexpr uint16_t active_part_ways(int p) { return uint16_t(0x0200 + 8 * p); }
constexpr uint16_t active_part_limit(int p) { return uint16_t(0x0204 + 8 * p); }
constexpr uint16_t stash_count(int p) { return uint16_t(0x0400 + 4 * p); }
constexpr uint16_t fallback_count(int p) { return uint16_t(0x0480 + 4 * p); }
constexpr uint16_t regulator(int p) { return uint16_t(0x0300 + 4 * p); }
constexpr uint16_t active_regulator(int p) { return uint16_t(0x0380 + 4 * p); }
constexpr uint16_t throttle_count(int p) { return uint16_t(0x0500 + 4 * p); }
constexpr uint16_t win_base_lo(int w) { return uint16_t(0x0800 + 32 * w); }
constexpr uint16_t win_base_hi(int w) { return uint16_t(0x0804 + 32 * w); }
constexpr uint16_t win_limit_lo(int w) { return uint16_t(0x0808 + 32 * w); }
constexpr uint16_t win_limit_hi(int w) { return uint16_t(0x080C + 32 * w); }
constexpr uint16_t win_ctrl(int w) { return uint16_t(0x0810 + 32 * w); }
constexpr uint16_t win_dir(int w) { return uint16_t(0x0814 + 32 * w); }
constexpr uint16_t read_hint_count(int p) { return uint16_t(0x0700 + 4 * p); }
constexpr uint16_t scope_error_count(int s) { return uint16_t(0x0600 + 4 * s); }
constexpr uint16_t scope_rid(int s) { return uint16_t(0x0C00 + 16 * s); }
constexpr uint16_t scope_pasid(int s) { return uint16_t(0x0C04 + 16 * s); }
constexpr uint16_t scope_pasid_mask(int s) { return uint16_t(0x0C08 + 16 * s); }
constexpr uint16_t scope_ctrl(int s) { return uint16_t(0x0C0C + 16 * s); }
constexpr uint16_t active_scope_rid(int s) { return uint16_t(0x0E00 + 16 * s); }
constexpr uint16_t active_scope_pasid(int s) { return uint16_t(0x0E04 + 16 * s); }
constexpr uint16_t active_scope_pasid_mask(int s) { return uint16_t(0x0E08 + 16 * s); }
constexpr uint16_t active_scope_ctrl(int s) { return uint16_t(0x0E0C + 16 * s); }
constexpr uint16_t rule_value(int r, int word) { return uint16_t(0x1000 + 64 * r + 4 * word); }
constexpr uint16_t rule_mask(int r, int word) { return uint16_t(0x1010 + 64 * r + 4 * word); }
constexpr uint16_t rule_ctrl(int r) { return uint16_t(0x1020 + 64 * r); }
constexpr uint16_t rule_dir(int r) { return uint16_t(0x1024 + 64 * r); }
constexpr uint16_t tag_entry(int i) { return uint16_t(0x4000 + 4 * i); }

constexpr uint32_t kIdValue = 0x42535355;
constexpr uint32_t kVersionValue = 0x00010500;
constexpr uint32_t kClusterMapLoReset = 0x76543210;
constexpr uint32_t kClusterMapHiReset = 0xFEDCBA98;
constexpr uint32_t kPartWaysReset = 0xFFFF;

constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusActiveBank = 1u << 1;
constexpr uint32_t kStatusShadowLocked = 1u << 2;
constexpr uint32_t kStatusHintDrain = 1u << 3;
constexpr uint32_t kModeReadHint = 1u << 16;
constexpr uint32_t kDirWrite = 1u << 0;  // WIN_DIR and RULE_DIR
constexpr uint32_t kDirRead = 1u << 1;
constexpr uint32_t kErrlogInfoRead = 1u << 17;
constexpr uint32_t kHintCountMax = 0xFFFFFFFF;
constexpr uint32_t kIrqErrlogNotEmpty = 1u << 0;
constexpr uint32_t kIrqCommitDone = 1u << 1;
constexpr uint32_t kIrqEccCorrected = 1u << 2;
constexpr uint32_t kIrqEccUncorrectable = 1u << 3;
constexpr uint32_t kIrqEnableMask = 0xF;
constexpr uint32_t kEccStatusCorrected = 1u << 0;
constexpr uint32_t kEccStatusUncorrectable = 1u << 1;
constexpr uint32_t kEccInjectHiMask = 0x7F;
constexpr uint32_t kEccCountMax = 0xFFFFFFFF;
constexpr uint32_t kThrottleCountMax = 0xFFFFFFFF;
constexpr uint32_t kScopeErrorCountMax = 0xFFFFFFFF;
constexpr uint32_t kRuleCtrlMask = 0x81F303FF;
constexpr uint32_t kScopePasidMask = 0xFFFFF;
constexpr uint32_t kScopeCtrlMask = 0xB7FF03FF;
constexpr uint32_t kErrlogInfoScopeShift = 18;
constexpr uint32_t kErrlogInfoScopedShift = 23;
constexpr uint32_t kRefillPeriodMask = 0xFFFF;
constexpr uint32_t kRegulatorMask = 0x8FFF0FFF;
constexpr uint32_t kRegulatorEnable = 1u << 31;

// SCOPE_CTRL[s] and RULE_CTRL[r] words
inline uint32_t scope_ctrl_word(bool valid, int steer, int tag_base, int tag_size) {
  return (uint32_t(valid) << 31) | (uint32_t(steer & 3) << 28) | (uint32_t(tag_size & 0x7FF) << 16) |
         uint32_t(tag_base & 0x3FF);
}
inline uint32_t rule_ctrl_word(bool valid, int rule_class, int scope, int tag_index) {
  return (uint32_t(valid) << 31) | (uint32_t(scope & 0x1F) << 20) | (uint32_t(rule_class & 3) << 16) |
         uint32_t(tag_index & 0x3FF);
}

// REGULATOR[p] word
inline uint32_t regulator_word(bool enable, int rate, int burst) {
  return (uint32_t(enable) << 31) | (uint32_t(burst & 0xFFF) << 16) | uint32_t(rate & 0xFFF);
}

// ECC_STATUS and ERRLOG_TAG fields of a bank and tag index
inline uint32_t ecc_status_word(bool corrected, int corr_bank, int corr_index, bool uncorrectable, int unc_bank,
                                int unc_index) {
  return uint32_t(corrected) | (uint32_t(uncorrectable) << 1) | (uint32_t(corr_index & 0x3FF) << 4) |
         (uint32_t(corr_bank & 1) << 15) | (uint32_t(unc_index & 0x3FF) << 20) | (uint32_t(unc_bank & 1) << 31);
}
inline uint32_t errlog_tag_word(int bank, int index) { return uint32_t(index & 0x3FF) | (uint32_t(bank & 1) << 16); }
}  // namespace reg

}  // namespace bss
