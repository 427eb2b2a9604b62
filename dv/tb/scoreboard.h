#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "reference_model.h"
#include "types.h"

class Vbss_top;

namespace bss {

class MemoryImage;

// What a test may look up about a line after the fact
struct LineRecord {
  int port = 0;
  uint64_t accept_cycle = 0;
  uint64_t aw_cycle = 0;
  int first_channel = -1;
  uint64_t first_request_cycle = 0;  // first cycle the first downstream request was valid
  int channel = -1;                  // channel it landed on
  uint64_t land_cycle = 0;
  int epoch = 0;
  uint64_t final_low = 0;  // the path became final in a cycle from final_low to final_high
  uint64_t final_high = 0;
};

class Scoreboard {
 public:
  Scoreboard(ReferenceModel& model, MemoryImage& image) : model_(model), image_(image) {}

  void reset(uint64_t cycle);
  bool busy() const;
  size_t unlanded() const { return unlanded_count_; }
  uint64_t progress_cycle() const { return progress_cycle_; }
  uint64_t accepted_lines() const { return accepted_count_; }
  uint64_t landed_lines() const { return landed_count_; }
  uint64_t last_old_epoch_accept() const { return last_accept_by_epoch_[model_.old_bank()]; }
  uint64_t last_accept_cycle(int epoch) const { return last_accept_by_epoch_[epoch]; }
  uint64_t channel_landings(int channel) const { return landings_by_channel_[size_t(channel)]; }
  uint64_t nacks() const { return nack_count_; }
  uint64_t redirects() const { return redirect_count_; }
  uint64_t fallbacks() const { return fallback_count_; }
  uint64_t b_responses() const { return b_count_; }
  uint64_t b_error_responses() const { return b_error_count_; }  // expected SLVERR or DECERR
  // Bursts of this port and AWID that have every line landed and no B yet
  int complete_bursts(int port, uint8_t awid) const;
  // Bursts of the port that hold a burst record: first beat accepted, B not yet accepted
  int open_records(int port) const { return open_records_[port]; }
  // A record is surely free for a first beat in this cycle. The block may take a few cycles after a B
  // handshake to free its record, so recent B handshakes still count as held.
  bool record_surely_free(int port, uint64_t cycle) const;

  // Keep LineRecord of every line for the rest of the run
  void keep_history(bool keep) { keep_history_ = keep; }
  const LineRecord* record(uint64_t serial) const;

  // UPSTREAM
  // Ordinals are counted per port
  void on_aw(int port, uint64_t ordinal, const BurstRequest& request, uint64_t cycle);
  void on_w(int port, uint64_t ordinal, const BurstRequest& request, int beat, uint64_t cycle);
  void on_b(int port, uint8_t bid, uint8_t bresp, uint64_t cycle);
  void on_ar(int port, const ReadRequest& request, uint64_t cycle);
  void on_r(int port, uint8_t rid, bool last, uint64_t cycle);

  // DOWNSTREAM
  void sample(Vbss_top* top, uint64_t cycle, bool settled);
  void on_slice_response(int slice, bool nack, uint64_t cycle);
  void on_slice_idle_response(int slice, uint64_t cycle);
  void on_memory_b(int resp, uint64_t cycle);
  void check_reset_outputs(Vbss_top* top, bool apb_too);
  void end_cycle(uint64_t cycle);

  // END OF TEST
  void final_checks();

 private:
  struct Line {
    uint64_t serial = 0;
    int port = 0;
    uint64_t burst = 0;  // burst_key() of its burst
    uint8_t awid = 0;
    uint64_t line_addr = 0;
    LineData data;
    uint8_t cache = 0;
    uint8_t prot = 0;
    Sideband user;
    uint64_t accept_cycle = 0;
    uint64_t aw_cycle = 0;
    int epoch = 0;

    int slice = -1;
    uint64_t slice_first_valid = 0;
    bool nacked = false;
    bool memory = false;
    uint64_t memory_first_valid = 0;
    bool redirect_allowed = false;

    bool landed = false;
    int channel = -1;
    uint64_t land_cycle = 0;
    int resp = kRespOkay;
  };

  struct BurstState {
    int port = 0;
    uint64_t ordinal = 0;
    uint8_t awid = 0;
    int beats = 0;
    int accepted = 0;
    int landed = 0;
    int resp = kRespOkay;
    uint64_t last_land = 0;
    uint64_t aw_cycle = 0;
    uint8_t cache = 0;
    uint8_t prot = 0;
    std::vector<uint64_t> serials;
  };

  struct KeyState {
    std::deque<uint64_t> unlanded;
    bool has_last = false;
    uint64_t last_serial = 0;
    int last_channel = -1;
    uint64_t last_land = 0;
    uint64_t last_seq = 0;
  };

  struct SliceRequest {
    uint64_t serial = 0;
    uint8_t tag = 0;
    int partition = 0;
    uint16_t way_mask = 0;
    bool restart = false;
    uint64_t first_valid = 0;
    uint64_t seq = 0;
  };

  struct SliceTrack {
    bool offered = false;  // a request is valid and not yet taken
    SliceRequest current;
    uint64_t current_addr = 0;
    uint64_t current_strobe = 0;
    std::array<uint8_t, kLineBytes> current_data{};
    std::deque<SliceRequest> outstanding;
    uint64_t seq = 0;
    bool pause = false;  // a NACK was seen and no restart request has been sent
    uint64_t pause_cycle = 0;
    int pause_requests = 0;  // new requests without restart since the NACK
    uint64_t commit_seen = 0;
    int offered_since_commit = 0;
  };

  struct MemoryWrite {
    uint64_t number = 0;
    uint64_t serial = 0;
    bool aw_seen = false;
    uint64_t aw_first_valid = 0;
    uint64_t addr = 0;
    uint8_t cache = 0;
    uint8_t prot = 0;
    bool aw_done = false;
    bool w_seen = false;
    uint64_t w_first_valid = 0;
    bool w_done = false;
    std::array<uint8_t, kLineBytes> data{};
    uint64_t strobe = 0;
  };

  struct ReadState {
    ReadRequest request;
    uint64_t cycle = 0;
    std::vector<uint64_t> required;
    bool forwarded = false;
  };

  static uint64_t burst_key(int port, uint64_t ordinal) { return ordinal * 2 + uint64_t(port); }
  static int id_key(int port, uint8_t awid) { return port << 8 | awid; }
  Line* find_line(uint64_t serial);
  Line* identify(uint64_t line_addr, const uint8_t bytes[kLineBytes], uint64_t strobe, bool for_memory,
                 const char* where);
  void land(Line& line, int channel, uint64_t cycle, uint64_t first_valid, uint64_t seq, int resp);
  void check_order(Line& line, KeyState& key, const char* key_name, int channel, uint64_t first_valid, uint64_t seq);
  void slice_request_seen(int slice, const SliceRequest& request, uint64_t addr, uint64_t cycle);
  void memory_write_seen(MemoryWrite& write, uint64_t cycle);
  void memory_write_complete(MemoryWrite& write);
  void sample_slices(Vbss_top* top, uint64_t cycle);
  void sample_memory(Vbss_top* top, uint64_t cycle);
  void sample_reads(Vbss_top* top, uint64_t cycle, bool settled);
  void update_redirects();
  int certain_slice(const Line& line);
  bool waits_on_other_channel(const Line& line, const KeyState& key, int slice);
  bool nack_drains(int slice) const;
  void retire_burst(uint64_t ordinal);
  std::string describe_other_epoch(const Line& line);

  ReferenceModel& model_;
  MemoryImage& image_;

  std::unordered_map<uint64_t, Line> lines_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> by_address_;  // unlanded lines per line address
  std::unordered_set<uint64_t> dropped_;
  std::unordered_map<uint64_t, BurstState> bursts_;        // by burst_key()
  std::unordered_map<int, std::deque<uint64_t>> b_order_;  // per port and AWID (id_key()), in AW order
  std::unordered_map<int, KeyState> by_id_;                // per port and AWID
  std::unordered_map<uint64_t, KeyState> by_line_;
  size_t unlanded_count_ = 0;

  SliceTrack slices_[kSlices];
  uint64_t memory_seq_ = 0;
  std::deque<MemoryWrite> memory_writes_;  // from the oldest without a B
  uint64_t memory_base_ = 0;               // write number of memory_writes_.front()
  uint64_t memory_aw_next_ = 0;
  uint64_t memory_w_next_ = 0;
  bool memory_aw_offered_ = false;
  bool memory_w_offered_ = false;
  uint64_t memory_aw_handshakes_ = 0;
  uint64_t memory_b_count_ = 0;
  std::array<uint8_t, kLineBytes> memory_w_data_{};
  uint64_t memory_w_strobe_ = 0;
  uint64_t memory_aw_word_ = 0;

  std::deque<ReadState> reads_[2];  // per port, in AR order
  bool ar_offered_ = false;
  uint32_t ar_stall_run_ = 0;  // cycles the memory port's AR has stalled up to now
  uint32_t ar_stalls_ = 0;     // the run that ended at the last cycle without a stall
  size_t reads_forwarded_[2] = {0, 0};
  uint64_t r_beats_ = 0;

  bool b_offered_[2] = {false, false};
  uint8_t b_id_[2] = {0, 0};
  uint8_t b_resp_[2] = {0, 0};
  int open_records_[2] = {0, 0};
  std::deque<uint64_t> b_cycles_[2];  // recent B handshakes of each port

  uint64_t cycle_ = 0;
  uint64_t progress_cycle_ = 0;
  uint64_t accepted_count_ = 0;
  uint64_t landed_count_ = 0;
  uint64_t nack_count_ = 0;
  uint64_t redirect_count_ = 0;
  uint64_t fallback_count_ = 0;
  uint64_t b_count_ = 0;
  uint64_t b_error_count_ = 0;
  uint64_t last_accept_by_epoch_[2] = {0, 0};
  std::array<uint64_t, kChannels> landings_by_channel_{};
  std::array<uint64_t, kSlices> last_nack_cycle_{};

  bool keep_history_ = false;
  std::unordered_map<uint64_t, LineRecord> history_;
};

}  // namespace bss
