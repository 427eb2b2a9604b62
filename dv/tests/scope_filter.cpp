#include <functional>
#include <vector>

#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr int kClears = 8;
constexpr uint64_t kClearGap = 150;
constexpr int kBurstBeats = 16;
constexpr uint16_t kGuestRid[kPorts] = {0x0A03, 0x0A83};  // both in one scope by an RID mask
constexpr uint16_t kOtherRid[kPorts] = {0x0B03, 0x0B83};  // in no scope

using LineBurst = std::function<BurstRequest(int port, uint64_t line_addr)>;

// Memory answers fast enough for the 64 outstanding writes to take a line every cycle
void line_rate_memory(Bench& bench) {
  bench.memory.config.write_latency = 16;
  bench.memory.config.write_jitter = 0;
}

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

// Both ports saturated with bad lines of one scope, and SCOPE_ERROR cleared every 150 cycles. Each clear must let
// exactly one more entry into the log, and SCOPE_ERROR_COUNT must count every line.
void clears_at_line_rate(Bench& bench, const char* name, int scope, int cause, const LineBurst& make) {
  int next_page[kPorts] = {6000, 7000};
  int next_index[kPorts] = {0, 0};
  bool feeding = true;
  bench.on_cycle = [&] {
    for (int port = 0; port < kPorts && feeding; port++) {
      UpstreamMaster& master = bench.axi[size_t(port)];
      while (master.queued_bursts() < 4) {
        master.write(make(port, page_line(next_page[port], next_index[port])));
        next_index[port] += kBurstBeats;
        if (next_index[port] == 64) next_index[port] = 0, next_page[port]++;
      }
    }
  };

  uint64_t before[kPorts];
  for (int port = 0; port < kPorts; port++) before[port] = bench.axi[size_t(port)].stats.w_handshakes;
  bench.step(200);
  for (int k = 0; k < kClears; k++) {
    uint64_t lines_before = bench.axi[0].stats.w_handshakes + bench.axi[1].stats.w_handshakes;
    ApbResult clear = bench.write(reg::kScopeError, 1u << scope);
    bench.step(kClearGap);
    uint64_t lines = bench.axi[0].stats.w_handshakes + bench.axi[1].stats.w_handshakes - lines_before;
    uint64_t cycles = bench.cycle() - clear.cycle + 2;
    check(10 * lines >= 9 * cycles, "%s: clear %d: %llu lines in %llu cycles, so the bad lines were not at line rate",
          name, k, ull(lines), ull(cycles));
  }
  feeding = false;
  bench.on_cycle = nullptr;
  settle(bench);

  uint64_t total = 0;
  for (int port = 0; port < kPorts; port++) total += bench.axi[size_t(port)].stats.w_handshakes - before[port];
  std::vector<ErrlogEntry> logged = pop_all(bench);
  int matching = 0;
  for (const ErrlogEntry& entry : logged)
    matching += entry.cause == cause && entry.scoped && entry.scope == scope && !entry.read;
  report().info("%s: %llu bad lines, %zu log entries for %d clears", name, ull(total), logged.size(), kClears);
  check(matching == kClears + 1 && logged.size() == size_t(kClears + 1),
        "%s: %zu log entries, %d of cause %d with SCOPED 1 and scope %d, expected %d, one before the first clear and "
        "one after each",
        name, logged.size(), matching, cause, scope, kClears + 1);
  uint32_t status = bench.read(reg::kErrlogStatus);
  check(status == 0, "%s: ERRLOG_STATUS 0x%08x after popping, expected 0", name, status);
  uint32_t count = bench.read(reg::scope_error_count(scope));
  check(count == total, "%s: SCOPE_ERROR_COUNT[%d] %u, expected %llu, one for every line", name, scope, count,
        ull(total));
  uint32_t bits = bench.read(reg::kScopeError);
  check(bits == 1u << scope, "%s: SCOPE_ERROR 0x%08x after the stream, expected 0x%08x", name, bits, 1u << scope);
}

}  // namespace

// Scoped NO_TPH lines of both ports at line rate
BSS_TEST(scope_no_tph_line_rate) {
  begin(bench, "scope_no_tph_line_rate", 200000);
  bench.start();
  const int scope = 11;
  Bank bank = steering_bank();
  bank.set_scope(scope, true, kSteerTph, 200, 16, 0x0A00, 0xFF00, 0, 0);
  bench.configure(bank);
  line_rate_memory(bench);

  // An unscoped NO_TPH line is logged as before, with SCOPED 0
  BurstRequest host = line_burst(3, page_line(5990, 0), 5);
  host.user.tph = false;
  host.user.rid = kOtherRid[0];
  bench.axi[0].write(host);
  settle(bench);
  std::vector<ErrlogEntry> logged = pop_all(bench);
  check(logged.size() == 1 && logged[0].cause == kCauseNoTph && !logged[0].scoped && logged[0].scope == 0,
        "unscoped NO_TPH line: %zu entries, expected one of cause 2 with SCOPED 0", logged.size());

  clears_at_line_rate(bench, "NO_TPH", scope, kCauseNoTph, [](int port, uint64_t line_addr) {
    BurstRequest burst = line_burst(uint8_t(0x10 + port), line_addr, 5, kBurstBeats);
    burst.user.tph = false;
    burst.user.ph = uint8_t(port + 1);
    burst.user.rid = kGuestRid[port];
    return burst;
  });
  verdict("scope_no_tph_line_rate");
}

// A reserved-action entry inside a guest's tag range, hit at line rate from both ports
BSS_TEST(scope_reserved_line_rate) {
  begin(bench, "scope_reserved_line_rate", 200000);
  bench.start();
  const int scope = 17;
  const int base = 300;
  const int reserved_st = 3;
  Bank bank = steering_bank();
  bank.set_scope(scope, true, kSteerTph, base, 16, 0x0A00, 0xFF00, 0, 0);
  for (int k = 0; k < 16; k++) bank.tag[base + k] = stash_entry(k, 2);
  bank.tag[base + reserved_st] = TagEntry{kActionReserved, false, 0, 0, 2, 0xFFFF}.encode();
  bank.tag[reserved_st] = TagEntry{kActionReserved, false, 0, 0, 2, 0xFFFF}.encode();
  bench.configure(bank);
  line_rate_memory(bench);

  // The host's own reserved entry is logged as before, with SCOPED 0
  BurstRequest host = line_burst(3, page_line(5990, 0), reserved_st);
  host.user.rid = kOtherRid[1];
  bench.axi[1].write(host);
  settle(bench);
  std::vector<ErrlogEntry> logged = pop_all(bench);
  check(logged.size() == 1 && logged[0].cause == kCauseReservedAction && !logged[0].scoped && logged[0].port == 1,
        "unscoped reserved action: %zu entries, expected one of cause 3 on port 1 with SCOPED 0", logged.size());

  clears_at_line_rate(bench, "RESERVED_ACTION", scope, kCauseReservedAction, [](int port, uint64_t line_addr) {
    BurstRequest burst = line_burst(uint8_t(0x20 + port), line_addr, reserved_st, kBurstBeats);
    burst.user.rid = kGuestRid[port];
    return burst;
  });
  verdict("scope_reserved_line_rate");
}
