#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "apb.h"
#include "bank.h"
#include "memory.h"
#include "reference_model.h"
#include "report.h"
#include "scoreboard.h"
#include "slices.h"
#include "traffic.h"
#include "types.h"
#include "upstream.h"

class Vbss_top;
class VerilatedContext;

namespace bss {

// Thrown to end a test at once (watchdog, cycle cap, too many errors)
struct Abort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct ErrlogEntry {
  bool valid = false;
  int cause = 0;
  uint16_t source = 0;
  uint64_t line_addr = 0;
  uint32_t tag = 0;  // ERRLOG_TAG
  int port = 0;      // ERRLOG_INFO.PORT
  int scope = 0;     // ERRLOG_INFO.SCOPE
  bool scoped = false;  // ERRLOG_INFO.SCOPED
  bool read = false;    // ERRLOG_INFO.READ
};

// The block, its neighbours, the reference model and the scoreboard, stepped one clock at a time.
//
// Every test drives upstream() and reads pins(), which are port 0 unless the run names another port
// (+port=1, or "port=1" on the test's line in the list), so the other port stays idle. A test of both
// ports drives axi[0] and axi[1] directly, for example bench.axi[1].write(burst) or
// bench.stream_ports(profiles, cycles), and reads pins(0) and pins(1). stats(port) gives a port's running
// counts, and the difference of two snapshots covers a window.
class Bench {
 public:
  explicit Bench(uint64_t seed, int port = 0);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  Random rng;
  ReferenceModel model;
  MemoryImage image;
  Scoreboard scoreboard{model, image};
  std::array<UpstreamMaster, kPorts> axi;
  ApbMaster apb;
  SliceArray slices;
  MemoryModel memory;

  uint64_t max_cycles = 600000;  // hard cap for the test
  uint64_t watchdog_cycles = 3000;  // cycles without progress while work is pending
  std::function<void()> on_cycle;   // called after every sampled cycle until the test ends

  Vbss_top* top() { return top_; }
  int port() const { return port_; }
  UpstreamMaster& upstream() { return axi[size_t(port_)]; }
  const UpstreamMaster& upstream() const { return axi[size_t(port_)]; }
  const UpstreamPins& pins() const { return pins_[size_t(port_)]; }
  const UpstreamPins& pins(int port) const { return pins_[size_t(port)]; }
  UpstreamStats stats(int port) const;
  UpstreamStats stats() const { return stats(port_); }
  uint64_t cycle() const { return cycle_; }
  uint64_t release_cycle() const { return release_cycle_; }
  uint64_t out_of_reset_cycle() const { return release_cycle_ + kResetReleaseEdges; }  // first cycle out of reset
  bool active() const { return started_ && rst_n_ && cycle_ >= out_of_reset_cycle(); }
  // Outputs that may rise as the logic leaves reset are checked from the cycle after
  bool settled() const { return started_ && rst_n_ && cycle_ > out_of_reset_cycle(); }

  void step(uint64_t cycles = 1);
  // Steps until done() holds; an error when it does not within max_cycles
  bool wait_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);

  // RESET
  void assert_reset();
  void release_reset();
  void reset(int cycles = 8);  // both edges, without waiting for INIT_DONE
  uint64_t wait_init_done();   // polls STATUS, returns the cycle of the first read of 1
  void start();                // reset and wait for INIT_DONE

  // APB
  ApbResult access(bool write, uint16_t addr, uint32_t data);
  uint32_t read(uint16_t addr) { return access(false, addr, 0).data; }
  ApbResult write(uint16_t addr, uint32_t data) { return access(true, addr, data); }
  uint32_t status() { return read(reg::kStatus); }

  // CONFIGURATION
  // Writes the shadow words that differ, at most max_writes of them
  int load_shadow(const Bank& target, int max_writes = 1 << 30);
  uint64_t commit();                     // access cycle of a COMMIT that must be taken
  uint64_t wait_unlocked(uint64_t max_cycles = 4000);
  void configure(const Bank& bank);  // the same tables in both banks, regulator settings included

  // TRAFFIC
  uint64_t send(const BurstRequest& burst) { return upstream().write(burst); }
  void read_lines(const ReadRequest& request) { upstream().read(request); }
  // Keeps up to depth bursts queued for the given number of cycles
  void stream(const TrafficProfile& profile, uint64_t cycles, size_t depth = 4);
  // The same on both ports at once, each port with its own profile
  void stream_ports(const std::array<TrafficProfile, kPorts>& profiles, uint64_t cycles, size_t depth = 4);
  bool quiet() const;
  void drain(uint64_t max_cycles = 30000);

  // TAG-TABLE ECC
  // Sets the flip mask (codeword bits [38:0]) for the next TAG_ENTRY write that takes effect
  void inject(uint64_t mask);
  // A shadow tag write with the mask; a write refused by the lock leaves the mask pending
  ApbResult write_tag(int index, uint32_t entry, uint64_t mask);
  // Holds the read data of a tag-table macro at 0 or 1 from the next rising edge, or releases it (-1)
  void stick_tag_macro(int bank, int macro, int value);

  // ERROR LOG
  ErrlogEntry pop_errlog();      // reads the head, checks it against the model and pops it
  uint32_t errlog_lost();        // reads LOST and clears it, under traffic too
  void check_errlog_empty_all();  // pops everything and checks the totals

  // END OF TEST
  void check_counters();
  void check_irq();
  int finish();

 private:
  void step_once();

  VerilatedContext* context_ = nullptr;
  Vbss_top* top_ = nullptr;
  int port_ = 0;
  std::vector<UpstreamPins> pins_;
  uint64_t serials_ = 1;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;  // reset is low from power-on
  bool started_ = false;  // the first reset has been applied
  uint64_t release_cycle_ = 0;
  uint64_t apb_progress_ = 0;
  uint64_t idle_cycle_ = 0;  // last cycle with no work pending
  uint64_t errlog_logged_ = 0;
  uint64_t errlog_lost_ = 0;
};

}  // namespace bss
