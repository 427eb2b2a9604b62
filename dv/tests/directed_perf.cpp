#include "directed_support.h"

using namespace bss;
using namespace bss::directed;

// DR9: one slice at response latency 24 and 29 keeps up with one line per cycle
BSS_TEST(perf_slice_latency_29) {
  begin(bench, "perf_slice_latency_29", 200000);
  bench.start();
  bench.configure(steering_bank());
  Watch watch(bench);
  const int slice = 4;
  const uint64_t window = 4000;

  for (int latency : {24, 29}) {
    SliceConfig config;
    config.latency_min = latency;
    config.latency_max = latency;
    bench.slices.configure(config);
    TrafficProfile profile;
    profile.id_count = 256;
    profile.tag_min = slice_tag(slice);
    profile.tag_max = slice_tag(slice);
    profile.tph_absent = 0;
    bench.stream(profile, 1000, 8);

    uint64_t start = bench.cycle();
    uint64_t w_start = bench.upstream().stats.w_handshakes;
    size_t requests_start = watch.requests[slice].size();
    bench.stream(profile, window, 8);
    double acceptance = double(bench.upstream().stats.w_handshakes - w_start) / double(bench.cycle() - start);
    double slice_rate = double(watch.requests[slice].size() - requests_start) / double(bench.cycle() - start);
    report().info("slice latency %d: acceptance %.3f, slice %d requests per cycle %.3f over %llu cycles (target %.2f)",
                  latency, acceptance, slice, slice_rate, (unsigned long long)window, kAcceptanceTarget);
    check(acceptance >= kAcceptanceTarget, "slice latency %d: acceptance %.3f below %.2f", latency, acceptance,
          kAcceptanceTarget);
    settle(bench);
  }
  verdict("perf_slice_latency_29");
}
