#include <algorithm>
#include <array>
#include <set>
#include <vector>

#include "directed_support.h"
#include "read_hints_support.h"

using namespace bss;
using namespace bss::directed;
using namespace bss::hints;

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr uint16_t kSmallerWays = 0x00F0;
constexpr int kWriteLatency = 40;

// What the commit changes
enum Change { kShrink, kHintsOff, kShrinkHintsOff, kChanges };
const char* const kChangeNames[kChanges] = {"shrink", "READ_HINT off", "shrink and READ_HINT off"};

// Where the read is when the commit comes
enum Shape { kNearEntry, kBehindStall, kNearEntryTraffic, kShapes };
const char* const kShapeNames[kShapes] = {"commit near C0", "read behind a stalled AR", "commit near C0 under traffic"};

Bank changed_bank(const Bank& base, int change) {
  Bank bank = base;
  if (change != kHintsOff) bank.part_ways[kNearPartition] = kSmallerWays;
  if (change != kShrink) bank.mode &= ~reg::kModeReadHint;
  return bank;
}

uint32_t smaller_hint() { return HintWord::make(false, kNearCluster, kNearPartition, kNearWays & kSmallerWays); }

// Hints the specification allows a near-tag AR of an idle block, with its handshake in a, its entry cycle
// a + 1 and its gate cycle within gate_low and gate_high, for a COMMIT in t
std::vector<uint32_t> allowed_hints(int change, uint64_t t, uint64_t a, uint64_t gate_low, uint64_t gate_high) {
  bool shrink = change != kHintsOff;
  uint64_t entry = a + 1;

  // New epoch
  if (t < entry) {
    if (change == kShrink) return {smaller_hint()};
    return {0};
  }

  // Old epoch, decided after the commit (rule 6c)
  if (t < entry + 4) return {shrink ? 0 : near_hint()};

  // Decided before it, cleared if still in the gate in t + 1
  if (!shrink || gate_high <= t) return {near_hint()};
  if (gate_low > t) return {0};
  return {near_hint(), 0};
}

struct Round {
  int shape;
  int change;
  int stall;
  int64_t offset;  // COMMIT cycle minus the planned reference cycle
};

struct Tally {
  int rounds = 0;
  int either = 0;
  int either_hinted = 0;
  int held = 0;
  bool seed_case = false;  // a COMMIT in the first cycle of a 3-cycle stall of the AR ahead
  std::set<int64_t> offsets[kShapes];
};

class CommitSweep {
 public:
  explicit CommitSweep(Bench& bench) : bench_(bench), watch_(bench) {
    base_ = hint_bank();
    bench.configure(base_);
    bench.memory.config.read_latency_min = 20;
    bench.memory.config.read_latency_max = 30;
    bench.memory.config.write_latency = kWriteLatency;
    bench.memory.config.write_jitter = 0;
    for (int p = 0; p < kPorts; p++) {
      TrafficProfile& profile = profiles_[size_t(p)];
      profile.tag_min = slice_tag(0);
      profile.tag_max = slice_tag(15);
      profile.tph_absent = 0;
      profile.len_max = 1;
      profile.rid_base = 0x100 + 0x100 * p;
    }
    watch_.each_cycle = [this](uint64_t cycle) { sample(cycle); };
  }

  // Cycles from the W handshake of a write to the first ARVALID of a read that waited for it
  void calibrate() {
    uint64_t w = 0;
    size_t read = 0;
    behind_write(20, &w, &read);
    bench_.drain();
    release_delay_ = int64_t(watch_.memory_ar_cycles[read]) - int64_t(w);
    report().info("a read held by a write is first valid %lld cycles after the write's W handshake",
                  (long long)release_delay_);
  }

  void run(const Round& round) {
    page_ = (page_ + 1) % 64;
    bench_.configure(base_);
    bench_.load_shadow(changed_bank(base_, round.change));
    feeding_ = round.shape == kNearEntryTraffic;
    if (feeding_) bench_.step(40);

    // Hold ARREADY low for the stall once the read ahead is valid
    stall_ = round.stall;
    bench_.memory.config.ar_ready = stall_ > 0 ? 0.0 : 1.0;
    size_t leader = kNone;
    size_t read = 0;
    uint64_t planned = 0;
    if (round.shape == kBehindStall) {
      uint64_t w = 0;
      behind_write(page_, &w, &leader);
      read = leader + 1;
      planned = uint64_t(int64_t(w) + release_delay_ + round.offset);
    } else {
      // The AR is offered from a cycle a few ahead, so the COMMIT can also come first
      read = bench_.memory.issued_reads().size();
      uint64_t offered = bench_.cycle() + 4;
      ReadRequest request = hint_read(2, page_line(64 + page_, 4), kNearTag, 2);
      watch_.at(offered, [this, request] { bench_.axi[0].read(request); });
      planned = uint64_t(int64_t(offered) + round.offset);
    }
    leader_ = leader;
    ApbResult commit = access_at(bench_, planned, true, reg::kCommit, 1);
    check(!commit.slverr, "COMMIT in cycle %llu refused", ull(commit.cycle));
    uint64_t t = commit.cycle;
    bool held = false;
    for (int p = 0; p < kPorts; p++) held |= bench_.pins(p).wvalid && !bench_.pins(p).wready;
    if (round.change != kHintsOff) bench_.read(reg::kStatus);

    bench_.wait_until([&] { return bench_.memory.issued_reads().size() > read; }, 2000, "the hinted read on memory");
    feeding_ = false;
    bench_.drain();
    bench_.memory.config.ar_ready = 1.0;
    uint64_t drained = round.change != kHintsOff ? wait_drained() : bench_.cycle();
    bench_.wait_unlocked();

    // Gate cycle of the read from the memory port: behind a stall it may have left in any stalled cycle
    const MemoryRead& issued = bench_.memory.issued_reads()[read];
    uint64_t valid = watch_.memory_ar_cycles[read];
    uint64_t gate_high = valid - 1;
    uint64_t gate_low = gate_high;
    while (stalled_.count(gate_low - 1)) gate_low--;
    uint64_t a = watch_.ar_cycles.back();
    gate_low = std::min(std::max(gate_low, a + 7), gate_high);

    tally_.rounds++;
    tally_.held += held;
    int64_t reference = round.shape == kBehindStall ? int64_t(watch_.memory_ar_cycles[leader]) : int64_t(a);
    tally_.offsets[round.shape].insert(int64_t(t) - reference);
    bool hinted = issued.hint != 0;
    if (round.shape != kNearEntryTraffic) {
      bool eligible = round.change == kShrink || t >= a;
      check(!eligible || gate_high >= a + 7, "%s: the read was valid on the memory port in cycle %llu, before its decision was back",
            kShapeNames[round.shape], ull(valid));
      std::vector<uint32_t> allowed = allowed_hints(round.change, t, a, gate_low, gate_high);
      bool ok = std::find(allowed.begin(), allowed.end(), issued.hint) != allowed.end();
      check(ok, "%s, %s, stall %d: AR in cycle %llu, gate in %llu to %llu, COMMIT in %llu, the read went out with %s",
            kShapeNames[round.shape], kChangeNames[round.change], round.stall, ull(a), ull(gate_low), ull(gate_high),
            ull(t), HintWord::describe(issued.hint).c_str());
      if (allowed.size() > 1) {
        tally_.either++;
        tally_.either_hinted += hinted;
      }
      if (round.shape == kBehindStall && round.stall == 3 && t == watch_.memory_ar_cycles[leader] &&
          gate_low <= t && t < gate_high && round.change != kHintsOff)
        tally_.seed_case = true;
    }

    // Software gives the taken ways away only after HINT_DRAIN, and no fill with the old mask comes later
    if (round.change != kHintsOff && issued.hint == near_hint())
      check(issued.last_beat != 0 && issued.last_beat < drained,
            "%s, %s: HINT_DRAIN read 0 in cycle %llu, before the last beat of a read hinted with the old mask",
            kShapeNames[round.shape], kChangeNames[round.change], ull(drained));
    report().info("%s, %s, stall %d: AR in %llu, COMMIT in %llu, gate in %llu to %llu, %s", kShapeNames[round.shape],
                  kChangeNames[round.change], round.stall, ull(a), ull(t), ull(gate_low), ull(gate_high),
                  HintWord::describe(issued.hint).c_str());
    leader_ = kNone;
  }

  const Tally& tally() const { return tally_; }

 private:
  static constexpr size_t kNone = SIZE_MAX;

  void sample(uint64_t cycle) {
    Vbss_top* top = bench_.top();
    if (top->m_axi_arvalid && !top->m_axi_arready) stalled_.insert(cycle);
    if (leader_ != kNone && stall_ > 0 && watch_.memory_ar_cycles.size() == leader_ + 1 &&
        watch_.memory_ar_cycles.back() == cycle)
      watch_.at(cycle + uint64_t(stall_), [this] { bench_.memory.config.ar_ready = 1.0; });
    for (int p = 0; p < kPorts && feeding_; p++)
      while (bench_.axi[size_t(p)].queued_bursts() < 4)
        bench_.axi[size_t(p)].write(make_burst(profiles_[size_t(p)], bench_.rng));
  }

  // A write to memory, then a read of its line that waits for it and the near-tag read behind that
  void behind_write(int page, uint64_t* w_cycle, size_t* leader) {
    uint64_t line = page_line(page, 8);
    size_t writes = watch_.w_cycles.size();
    bench_.axi[0].write(line_burst(3, line, kMemoryTag));
    bench_.wait_until([&] { return watch_.w_cycles.size() > writes; }, 200, "the write's W handshake");
    *w_cycle = watch_.w_cycles.back();
    *leader = bench_.memory.issued_reads().size();
    bench_.axi[0].read(hint_read(1, line, kMemoryTag));
    bench_.axi[0].read(hint_read(2, page_line(page, 32), kNearTag, 2));
  }

  uint64_t wait_drained() {
    for (int i = 0; i < 2000; i++) {
      ApbResult status = bench_.access(false, reg::kStatus, 0);
      if (!(status.data & reg::kStatusHintDrain)) return status.cycle;
    }
    report().error("STATUS.HINT_DRAIN still 1 after 2,000 reads");
    return bench_.cycle();
  }

  Bench& bench_;
  Watch watch_;
  Bank base_;
  std::array<TrafficProfile, kPorts> profiles_;
  bool feeding_ = false;
  int stall_ = 0;
  size_t leader_ = kNone;
  int page_ = 0;
  int64_t release_delay_ = 0;
  std::set<uint64_t> stalled_;
  Tally tally_;
};

}  // namespace

// A COMMIT that shrinks the near partition, turns READ_HINT off, or both, swept cycle by cycle across a hinted
// AR's entry, decision and gate cycles: with the block idle, with both ports writing, and with the AR waiting
// behind a read that ARREADY holds on the memory port for 0 to 5 cycles
BSS_TEST(read_hint_commit_sweep) {
  begin(bench, "read_hint_commit_sweep", 900000);
  bench.start();
  CommitSweep sweep(bench);
  sweep.calibrate();

  for (int change = 0; change < kChanges; change++) {
    for (int64_t offset = -2; offset <= 12; offset++) {
      sweep.run(Round{kNearEntry, change, 0, offset});
      sweep.run(Round{kNearEntryTraffic, change, 0, offset});
    }
    for (int stall : {0, 1, 3, 5})
      for (int64_t offset = -3; offset <= stall + 2; offset++) sweep.run(Round{kBehindStall, change, stall, offset});
  }

  const Tally& tally = sweep.tally();
  for (int shape = 0; shape < kShapes; shape++) {
    const std::set<int64_t>& offsets = tally.offsets[shape];
    report().info("%s: COMMIT from %lld to %lld cycles after the reference, %zu offsets", kShapeNames[shape],
                  offsets.empty() ? 0LL : (long long)*offsets.begin(),
                  offsets.empty() ? 0LL : (long long)*offsets.rbegin(), offsets.size());
  }
  report().info("%d rounds, %d where hint and no hint are both allowed (%d hinted), a line held at %d commits",
                tally.rounds, tally.either, tally.either_hinted, tally.held);
  const std::set<int64_t>& near = tally.offsets[kNearEntry];
  check(!near.empty() && *near.begin() <= 0 && *near.rbegin() >= 8,
        "the COMMIT did not reach from the AR's handshake to past its gate cycle");
  const std::set<int64_t>& behind = tally.offsets[kBehindStall];
  check(!behind.empty() && *behind.begin() < 0 && *behind.rbegin() >= 5,
        "the COMMIT did not reach from before the stall to past it");
  check(tally.either > 0, "no round left the gate cycle open across the COMMIT");
  check(tally.seed_case, "no COMMIT came in the first cycle of a 3-cycle stall with the gate cycle open");
  check(tally.held > 0, "no line was held at any COMMIT under traffic");
  verdict("read_hint_commit_sweep");
}
