#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

BurstRequest no_tph_line(uint64_t line_addr) {
  BurstRequest burst = line_burst(5, line_addr, 3);
  burst.user.tph = false;
  return burst;
}

}  // namespace

// A lost error against a clear of LOST from seven cycles before its decision cycle to seven after it. Outside two
// cycles either way the clear must fall on its own side of the error.
BSS_TEST(errlog_lost_clear_timing) {
  begin(bench, "errlog_lost_clear_timing", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);

  // A full log, so every later error is lost
  for (int i = 0; i < kErrlogDepth; i++) bench.send(no_tph_line(page_line(6500, i)));
  settle(bench);
  uint32_t status = bench.read(reg::kErrlogStatus);
  check(status == uint32_t(kErrlogDepth), "ERRLOG_STATUS 0x%08x after 16 NO_TPH lines, expected LEVEL 16", status);

  int either = 0;
  for (int k = -7; k <= 7; k++) {
    // Line offered in cycle x, which the idle port takes at once, so it is decided in x + 4
    uint64_t x = bench.cycle() + 12;
    uint64_t serial = bench.upstream().next_serial();
    BurstRequest burst = no_tph_line(page_line(6501, k + 8));
    watch.at(x, [&bench, burst] { bench.send(burst); });
    ApbResult clear = access_at(bench, uint64_t(int64_t(x) + 4 + k), true, reg::kErrlogStatus, uint32_t(bench.rng.next()));
    step_to(bench, x + 1);
    settle(bench);

    uint64_t decided = history(bench, serial).accept_cycle + 4;
    int64_t offset = int64_t(decided) - int64_t(clear.cycle);
    uint32_t lost = bench.read(reg::kErrlogStatus) >> 16;
    if (offset <= -3)
      check(lost == 0, "error decided %lld cycles from the clear counted after it: LOST %u, expected 0",
            (long long)offset, lost);
    else if (offset >= 3)
      check(lost == 1, "error decided %+lld cycles from the clear: LOST %u, expected 1", (long long)offset, lost);
    else
      either++;
    report().info("error decided in cycle %llu, clear in cycle %llu (%+lld): LOST %u", ull(decided), ull(clear.cycle),
                  (long long)offset, lost);
    bench.errlog_lost();
  }
  check(either == 5, "%d offsets within two cycles of the clear, expected 5", either);
  verdict("errlog_lost_clear_timing");
}
