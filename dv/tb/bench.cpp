#include "bench.h"

#include <algorithm>

#include "Vbss_top.h"
#include "coverpoints.h"
#include "ram_faults.h"
#include "verilated.h"

namespace bss {

Report& report() {
  static Report instance;
  return instance;
}

namespace {

constexpr int kAbortErrors = 200;
constexpr uint64_t kApbTimeout = 2000;
constexpr uint64_t kPowerOnCycles = 2;

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

// Every shadow register and table address
std::vector<uint16_t> shadow_addresses() {
  std::vector<uint16_t> addresses = {reg::kMode, reg::kClusterMapLo, reg::kClusterMapHi, reg::kRefillPeriod};
  for (int p = 0; p < kPartitions; p++) {
    addresses.push_back(reg::part_ways(p));
    addresses.push_back(reg::part_limit(p));
  }
  for (int p = 0; p < kPartitions; p++) addresses.push_back(reg::regulator(p));
  for (int w = 0; w < kWindows; w++) {
    addresses.push_back(reg::win_base_lo(w));
    addresses.push_back(reg::win_base_hi(w));
    addresses.push_back(reg::win_limit_lo(w));
    addresses.push_back(reg::win_limit_hi(w));
    addresses.push_back(reg::win_ctrl(w));
    addresses.push_back(reg::win_dir(w));
  }
  for (int s = 0; s < kScopes; s++) {
    addresses.push_back(reg::scope_rid(s));
    addresses.push_back(reg::scope_pasid(s));
    addresses.push_back(reg::scope_pasid_mask(s));
    addresses.push_back(reg::scope_ctrl(s));
  }
  for (int r = 0; r < kRules; r++) {
    for (int i = 0; i < 4; i++) {
      addresses.push_back(reg::rule_value(r, i));
      addresses.push_back(reg::rule_mask(r, i));
    }
    addresses.push_back(reg::rule_ctrl(r));
    addresses.push_back(reg::rule_dir(r));
  }
  for (int i = 0; i < kTags; i++) addresses.push_back(reg::tag_entry(i));
  return addresses;
}

}  // namespace

Bench::Bench(uint64_t seed, int port) : rng(seed), port_(port) {
  context_ = new VerilatedContext;

  // Random flop contents at time zero, from the test seed
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  top_ = new Vbss_top(context_);
  for (int p = 0; p < kPorts; p++) {
    pins_.push_back(upstream_pins(top_, p));
    axi[size_t(p)].attach(p, &serials_);
  }
  memory.image = &image;
  slices.configure(SliceConfig());
  // Power-on: the reset falls before the first clock edge. A derived reset that starts at a random 0 sees no
  // edge, so its flops clear only on the first clock edge. Assertions and the reset checks wait until then.
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() {
  top_->final();
  coverpoints().write();
#if VM_COVERAGE
  context_->coveragep()->write(Verilated::defaultContextp()->coverageFilename());
#endif
  delete top_;
  delete context_;
}

// CLOCK

void Bench::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step_once();
}

void Bench::step_once() {
  if (cycle_ >= max_cycles) {
    report().error("cycle cap of %llu reached", ull(max_cycles));
    throw Abort("cycle cap");
  }
  top_->rst_n = rst_n_;
  for (int p = 0; p < kPorts; p++) axi[size_t(p)].drive(pins_[size_t(p)], rng, cycle_);
  apb.drive(top_, rng);
  slices.drive(top_, rng, cycle_);
  memory.drive(top_, rng, cycle_);
  top_->eval();

  report().cycle = cycle_;
  bool is_active = active();
  if (cycle_ == kPowerOnCycles) context_->assertOn(true);
  if (started_ && !is_active && cycle_ >= kPowerOnCycles) scoreboard.check_reset_outputs(top_, true);
  if (is_active) {
    // WREADY shows the holding register while the rest of its conditions hold
    for (int p = 0; p < kPorts; p++)
      model.observe_wready(p, cycle_, pins_[size_t(p)].wready,
                           axi[size_t(p)].w_waits_on_hold(scoreboard.record_surely_free(p, cycle_)));

    // Two lines accepted in one cycle go in the order that the round-robin pointer gives
    int first = model.pointer();
    for (int k = 0; k < kPorts; k++) {
      int p = first ^ k;
      axi[size_t(p)].sample(pins_[size_t(p)], cycle_, scoreboard);
    }
  }
  apb.sample(top_, cycle_, model, is_active);
  if (apb.done() && apb.result().cycle == cycle_) apb_progress_ = cycle_;

  // A transfer under way in reset completes in the second cycle out of reset. A tag-table transfer also waits
  // for the sweep, so it may complete later, but never before that cycle.
  if (apb.begun_in_reset() && is_active) {
    bool completed = apb.done() && apb.result().cycle == cycle_;
    bool tag = apb.addr() >= reg::tag_entry(0) && apb.addr() <= reg::tag_entry(kTags - 1);
    uint64_t second = out_of_reset_cycle() + 1;
    if (completed && (tag ? cycle_ < second : cycle_ != second))
      report().error("APB transfer to 0x%04x begun in reset completed in cycle %llu, reset released in cycle %llu",
                     apb.addr(), ull(cycle_), ull(release_cycle_));
    if (!tag && !apb.done() && cycle_ == second)
      report().error("APB transfer begun in reset not completed in the second cycle out of reset");
    if (tag && !apb.done() && cycle_ == release_cycle_ + kInitDoneLimit + 3)
      report().error("APB tag-table transfer begun in reset not completed %d cycles after the release", kInitDoneLimit);
  }
  if (is_active) {
    scoreboard.sample(top_, cycle_, settled());
    slices.sample(top_, cycle_, scoreboard, model, rng);
    memory.sample(top_, cycle_, scoreboard, rng);
    model.irq_sample(cycle_, top_->irq);
  }
  scoreboard.end_cycle(cycle_);
  coverpoints().sample(*this);
  if (on_cycle) on_cycle();

  // Watchdog
  // The watchdog counts only while work is pending, so an access after a long idle step is not cut off
  bool pending = scoreboard.busy() || apb.busy() || !axi[0].idle() || !axi[1].idle();
  if (!pending) idle_cycle_ = cycle_;
  uint64_t progress = std::max({scoreboard.progress_cycle(), apb_progress_, idle_cycle_});
  if (pending && cycle_ > progress + watchdog_cycles) {
    report().error("no progress for %llu cycles (%zu lines in flight, %zu and %zu bursts queued)",
                   ull(watchdog_cycles), scoreboard.unlanded(), axi[0].queued_bursts(), axi[1].queued_bursts());
    throw Abort("watchdog");
  }
  if (report().errors >= kAbortErrors) throw Abort("too many errors");

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  cycle_++;
}

bool Bench::wait_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) {
      report().error("%s did not happen within %llu cycles", what, ull(limit));
      return false;
    }
    step();
  }
  return true;
}

// RESET

void Bench::assert_reset() {
  rst_n_ = false;
  started_ = true;
  model.reset(cycle_);
  scoreboard.reset(cycle_);
  for (UpstreamMaster& master : axi) master.reset();
  apb.reset();
  slices.reset();
  memory.reset();
  errlog_logged_ = 0;
  errlog_lost_ = 0;
}

void Bench::release_reset() {
  rst_n_ = true;
  release_cycle_ = cycle_;
  model.reset_released(cycle_);
}

void Bench::reset(int cycles) {
  assert_reset();
  step(std::max(uint64_t(cycles), kPowerOnCycles + 1 - std::min(cycle_, kPowerOnCycles)));
  release_reset();
}

uint64_t Bench::wait_init_done() {
  while (true) {
    ApbResult result = access(false, reg::kStatus, 0);
    if (result.data & reg::kStatusInitDone) return result.cycle;
    if (cycle_ > release_cycle_ + 2 * kInitDoneLimit) {
      report().error("INIT_DONE still 0 in cycle %llu, reset released in cycle %llu", ull(cycle_),
                     ull(release_cycle_));
      throw Abort("init");
    }
  }
}

void Bench::start() {
  reset();
  wait_init_done();
}

// APB

ApbResult Bench::access(bool write, uint16_t addr, uint32_t data) {
  if (apb.busy()) wait_until([this] { return !apb.busy(); }, kApbTimeout, "APB idle");

  // A transfer is started only once the block is out of reset
  if (!active()) wait_until([this] { return active(); }, kApbTimeout, "end of reset");
  apb.start(write, addr, data);
  uint64_t end = cycle_ + kApbTimeout;
  while (!apb.done()) {
    if (cycle_ >= end) {
      report().error("APB %s 0x%04x not completed within %llu cycles", write ? "write" : "read", addr,
                     ull(kApbTimeout));
      throw Abort("apb");
    }
    step();
  }
  return apb.result();
}

// CONFIGURATION

int Bench::load_shadow(const Bank& target, int max_writes) {
  static const std::vector<uint16_t> addresses = shadow_addresses();
  int writes = 0;
  for (uint16_t addr : addresses) {
    if (writes >= max_writes) break;
    const Bank& shadow = model.bank(model.active_bank() ^ 1);
    const uint32_t* current = shadow.word(addr);
    const uint32_t* wanted = target.word(addr);
    uint32_t writable = 0;
    Bank scratch;
    scratch.word(addr, &writable);
    bool differs = (*current & writable) != (*wanted & writable);

    // A tag word with flipped check bits is rewritten too
    if (addr >= reg::tag_entry(0) && addr <= reg::tag_entry(kTags - 1)) {
      int index = (addr - reg::tag_entry(0)) / 4;
      differs = shadow.codeword(index) != ecc_codeword(target.tag[index]);
    }
    if (differs) {
      write(addr, *wanted);
      writes++;
    }
  }
  return writes;
}

uint64_t Bench::commit() {
  ApbResult result = write(reg::kCommit, 1);
  if (result.slverr) report().error("COMMIT in cycle %llu refused", ull(result.cycle));
  return result.cycle;
}

uint64_t Bench::wait_unlocked(uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (true) {
    ApbResult result = access(false, reg::kStatus, 0);
    if (!(result.data & reg::kStatusShadowLocked)) return result.cycle;
    if (cycle_ >= end) {
      report().error("SHADOW_LOCKED still 1 after %llu cycles", ull(limit));
      return result.cycle;
    }
  }
}

void Bench::configure(const Bank& bank) {
  load_shadow(bank);
  commit();
  wait_unlocked();
  load_shadow(bank);
}

// TRAFFIC

void Bench::stream(const TrafficProfile& profile, uint64_t cycles, size_t depth) {
  uint64_t end = cycle_ + cycles;
  while (cycle_ < end) {
    while (upstream().queued_bursts() < depth) {
      send(make_burst(profile, rng));
      if (rng.chance(profile.read_chance)) read_lines(make_read(profile, rng));
    }
    step();
  }
}

void Bench::stream_ports(const std::array<TrafficProfile, kPorts>& profiles, uint64_t cycles, size_t depth) {
  uint64_t end = cycle_ + cycles;
  while (cycle_ < end) {
    for (int p = 0; p < kPorts; p++) {
      UpstreamMaster& master = axi[size_t(p)];
      while (master.queued_bursts() < depth) {
        master.write(make_burst(profiles[size_t(p)], rng));
        if (rng.chance(profiles[size_t(p)].read_chance)) master.read(make_read(profiles[size_t(p)], rng));
      }
    }
    step();
  }
}

UpstreamStats Bench::stats(int port) const {
  UpstreamStats counts = axi[size_t(port)].stats;
  counts.r_blocked_cycles = memory.r_blocked_cycles[port];
  return counts;
}

bool Bench::quiet() const {
  if (scoreboard.busy() || !axi[0].idle() || !axi[1].idle() || !memory.idle() || apb.busy()) return false;
  for (const SliceModel& slice : slices.slice)
    if (slice.outstanding() != 0) return false;
  return true;
}

void Bench::drain(uint64_t limit) {
  if (!wait_until([this] { return quiet(); }, limit, "drain")) throw Abort("drain");
}

// TAG-TABLE ECC

void Bench::inject(uint64_t mask) {
  write(reg::kEccInjectLo, uint32_t(mask));
  write(reg::kEccInjectHi, uint32_t(mask >> 32) & reg::kEccInjectHiMask);
}

ApbResult Bench::write_tag(int index, uint32_t entry, uint64_t mask) {
  inject(mask);
  return write(reg::tag_entry(index), entry);
}

void Bench::stick_tag_macro(int bank, int macro, int value) {
  StuckMode mode = value < 0 ? StuckMode::none : value == 0 ? StuckMode::zero : StuckMode::one;
  TagFault fault = value < 0 ? kTagReadsStored : value == 0 ? kTagStuckAtZero : kTagStuckAtOne;
  set_tag_macro_stuck(bank, macro, mode);
  for (int index : tag_macro_indices(bank, macro)) model.set_tag_fault(bank, index, fault);
}

// ERROR LOG

ErrlogEntry Bench::pop_errlog() {
  ErrlogEntry entry;
  uint32_t info = read(reg::kErrlogInfo);
  entry.valid = info >> 31;
  if (!entry.valid) return entry;
  entry.cause = int((info >> 24) & 0xF);
  entry.source = uint16_t(info);
  entry.port = int((info >> 16) & 1);
  entry.scope = int((info >> reg::kErrlogInfoScopeShift) & 0x1F);
  entry.scoped = (info >> reg::kErrlogInfoScopedShift) & 1;
  entry.read = info & reg::kErrlogInfoRead;
  uint32_t low = read(reg::kErrlogAddrLo);
  uint32_t high = read(reg::kErrlogAddrHi);
  entry.line_addr = (uint64_t(high & 0x3FF) << 32) | low;
  entry.tag = read(reg::kErrlogTag);
  write(reg::kErrlogPop, uint32_t(rng.next()));
  if (entry.cause != kCauseTagEccUncorrectable && entry.tag != 0)
    report().error("ERRLOG_TAG 0x%08x for an entry of cause %d", entry.tag, entry.cause);
  if (!entry.scoped && entry.scope != 0)
    report().error("ERRLOG_INFO.SCOPE %d with SCOPED 0 for an entry of cause %d", entry.scope, entry.cause);
  if (!model.match_logged_error(entry.cause, entry.source, entry.line_addr, entry.tag, entry.port, entry.scope,
                                entry.scoped, entry.read))
    report().error("error log entry cause %d port %d scoped %d scope %d read %d source 0x%04x line 0x%llx tag 0x%05x "
                   "matches no expected error",
                   entry.cause, entry.port, entry.scoped, entry.scope, entry.read, entry.source, ull(entry.line_addr),
                   entry.tag);
  errlog_logged_++;
  return entry;
}

// The model checks the read and follows the clear, errors between the two included
uint32_t Bench::errlog_lost() {
  uint32_t lost = read(reg::kErrlogStatus) >> 16;
  if (lost) {
    write(reg::kErrlogStatus, uint32_t(rng.next()));
    errlog_lost_ += lost;
  }
  return lost;
}

void Bench::check_errlog_empty_all() {
  int level = int(read(reg::kErrlogStatus) & 0x1F);
  for (int i = 0; i < level; i++) {
    if (!pop_errlog().valid) report().error("ERRLOG_STATUS.LEVEL was %d but entry %d is not valid", level, i);
  }
  uint32_t status = read(reg::kErrlogStatus);
  if (status & 0x1F) report().error("ERRLOG_STATUS.LEVEL %u after popping every entry", status & 0x1F);
  uint32_t info = read(reg::kErrlogInfo);
  uint32_t low_word = read(reg::kErrlogAddrLo);
  uint32_t high_word = read(reg::kErrlogAddrHi);
  uint32_t tag_word = read(reg::kErrlogTag);
  if (info || low_word || high_word || tag_word)
    report().error("error log empty but ERRLOG_INFO 0x%08x, ADDR_LO 0x%08x, ADDR_HI 0x%08x, TAG 0x%08x", info,
                   low_word, high_word, tag_word);
  errlog_lost();

  // A loss within two cycles of a clear may be wiped before any read shows it. The model checks LOST around such
  // clears, so the sum then bounds the run from above only.
  int low = 0, high = 0;
  model.error_count_range(&low, &high);
  if (model.error_log().losses_at_clears() > 0) low = 0;
  uint64_t total = errlog_logged_ + errlog_lost_;
  if (total < uint64_t(low) || total > uint64_t(high))
    report().error("error log took %llu errors (%llu logged, %llu lost), model expects %d to %d", ull(total),
                   ull(errlog_logged_), ull(errlog_lost_), low, high);
}

// END OF TEST

void Bench::check_counters() {
  for (int p = 0; p < kPartitions; p++) {
    read(reg::stash_count(p));
    read(reg::fallback_count(p));
    read(reg::throttle_count(p));
  }
  for (int s = 0; s < kScopes; s++) read(reg::scope_error_count(s));
  read(reg::kScopeError);
  read(reg::kRegulatorEmpty);
  read(reg::kEccCorrected);
  read(reg::kEccUncorrectable);
  read(reg::kEccStatus);
}

void Bench::check_irq() {
  uint32_t status = read(reg::kIrqStatus);
  uint32_t enable = read(reg::kIrqEnable);
  step(2);
  bool expected = (status & enable & reg::kIrqEnableMask) != 0;
  if (bool(top_->irq) != expected)
    report().error("irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", top_->irq, status, enable);
}

int Bench::finish() {
  // A test's cycle hook may capture the test's locals, which are gone once the test has returned or stopped, so
  // the hook is dropped before the final drain steps the clock.
  on_cycle = nullptr;
  try {
    drain();
    step(40);
    scoreboard.final_checks();
    check_errlog_empty_all();
    check_counters();
    check_irq();
  } catch (const Abort& abort) {
    report().info("stopped: %s", abort.what());
  }
  report().info("%llu cycles, %llu lines accepted, %llu landed (%llu in memory), %llu NACKs, %llu redirects",
                ull(cycle_), ull(scoreboard.accepted_lines()), ull(scoreboard.landed_lines()),
                ull(scoreboard.channel_landings(kMemoryChannel)), ull(scoreboard.nacks()),
                ull(scoreboard.redirects()));
  report().info("%llu lines decided with an open entry window, the widest %llu cycles", ull(model.open_windows()),
                ull(model.widest_window()));
  report().info("%llu ECC log checks resolved over an entry window of two cycles or more", ull(model.open_log_checks()));
  return report().errors ? 1 : 0;
}

}  // namespace bss
