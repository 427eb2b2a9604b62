#include "scoreboard.h"

#include <algorithm>
#include <cstring>

#include "Vbss_top.h"
#include "memory.h"
#include "report.h"
#include "signals.h"
#include "upstream.h"

namespace bss {

namespace {

// A slice port holds at most this many issued requests that the slice has not accepted
constexpr int kIssuedAtPort = 6;

// The block may still count a line as waiting for this many cycles after its predecessor landed
constexpr uint64_t kLandingLag = 4;

// B handshakes this recent may not have freed their burst records yet
constexpr uint64_t kRecordFreeLag = 4;

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

}  // namespace

// STATE

void Scoreboard::reset(uint64_t cycle) {
  for (auto& [serial, line] : lines_)
    if (!line.landed) dropped_.insert(serial);
  lines_.clear();
  by_address_.clear();
  bursts_.clear();
  b_order_.clear();
  by_id_.clear();
  by_line_.clear();
  unlanded_count_ = 0;
  for (SliceTrack& track : slices_) track = SliceTrack();
  last_nack_cycle_.fill(0);
  memory_writes_.clear();
  memory_base_ = memory_aw_next_ = memory_w_next_ = 0;
  memory_aw_offered_ = memory_w_offered_ = false;
  memory_aw_handshakes_ = memory_b_count_ = 0;
  for (int port = 0; port < kPorts; port++) {
    reads_[port].clear();
    reads_forwarded_[port] = 0;
    b_offered_[port] = false;
    open_records_[port] = 0;
    b_cycles_[port].clear();
  }
  ar_offered_ = false;
  ar_stall_run_ = 0;
  ar_stalls_ = 0;
  progress_cycle_ = cycle;
}

bool Scoreboard::busy() const {
  return unlanded_count_ > 0 || !bursts_.empty() || !reads_[0].empty() || !reads_[1].empty();
}

const LineRecord* Scoreboard::record(uint64_t serial) const {
  auto found = history_.find(serial);
  return found == history_.end() ? nullptr : &found->second;
}

Scoreboard::Line* Scoreboard::find_line(uint64_t serial) {
  auto found = lines_.find(serial);
  return found == lines_.end() ? nullptr : &found->second;
}

// UPSTREAM

void Scoreboard::on_aw(int port, uint64_t ordinal, const BurstRequest& request, uint64_t cycle) {
  BurstState burst;
  burst.port = port;
  burst.ordinal = ordinal;
  burst.awid = request.awid;
  burst.beats = request.beat_count();
  burst.aw_cycle = cycle;
  burst.cache = request.cache;
  burst.prot = request.prot;
  bursts_[burst_key(port, ordinal)] = burst;
  b_order_[id_key(port, request.awid)].push_back(ordinal);
  progress_cycle_ = cycle;
}

void Scoreboard::on_w(int port, uint64_t ordinal, const BurstRequest& request, int beat, uint64_t cycle) {
  auto found = bursts_.find(burst_key(port, ordinal));
  if (found == bursts_.end()) {
    report().error("port %d: W beat %d of burst %llu accepted with no AW taken", port, beat, ull(ordinal));
    return;
  }
  BurstState& burst = found->second;

  // A record is held from the first beat until the B handshake
  if (beat == 0) {
    if (open_records_[port] >= kBurstRecords)
      report().error("port %d: first beat of burst %llu accepted while all %d burst records were held", port,
                     ull(ordinal), kBurstRecords);
    open_records_[port]++;
  }
  std::vector<uint64_t> addresses = beat_addresses(request.addr, request.len, request.size, request.burst);

  Line line;
  line.serial = request.beats[size_t(beat)].serial;
  line.port = port;
  line.data = request.beats[size_t(beat)].data;
  line.burst = burst_key(port, ordinal);
  line.awid = request.awid;
  line.line_addr = (addresses[size_t(beat)] >> 6) & kLineAddrMask;
  line.cache = request.cache;
  line.prot = request.prot;
  line.user = request.user;
  line.accept_cycle = cycle;
  line.aw_cycle = burst.aw_cycle;
  LineKey key{line.line_addr, line.awid, line.prot, line.cache, line.user};
  line.epoch = model_.accept_line(line.serial, cycle, key, port);
  last_accept_by_epoch_[line.epoch] = cycle;

  by_address_[line.line_addr].push_back(line.serial);
  by_id_[id_key(port, line.awid)].unlanded.push_back(line.serial);
  by_line_[line.line_addr].unlanded.push_back(line.serial);
  burst.accepted++;
  burst.serials.push_back(line.serial);
  unlanded_count_++;
  accepted_count_++;
  progress_cycle_ = cycle;
  if (keep_history_) {
    LineRecord& record = history_[line.serial];
    record.port = port;
    record.accept_cycle = cycle;
    record.aw_cycle = burst.aw_cycle;
    record.epoch = line.epoch;
  }
  report().debug("accept line %llu port %d burst %llu id %d addr 0x%llx epoch %d", ull(line.serial), port,
                 ull(ordinal), line.awid, ull(line.line_addr), line.epoch);
  lines_[line.serial] = line;
}

void Scoreboard::on_b(int port, uint8_t bid, uint8_t bresp, uint64_t cycle) {
  progress_cycle_ = cycle;
  auto& order = b_order_[id_key(port, bid)];
  if (order.empty()) {
    report().error("port %d: B for AWID %d with no burst waiting", port, bid);
    return;
  }
  uint64_t ordinal = order.front();
  order.pop_front();
  BurstState& burst = bursts_[burst_key(port, ordinal)];
  if (burst.accepted < burst.beats)
    report().error("port %d: B for burst %llu (AWID %d) after %d of its %d beats", port, ull(ordinal), bid,
                   burst.accepted, burst.beats);
  else if (burst.landed < burst.beats)
    report().error("port %d: B for burst %llu (AWID %d) with %d of its %d lines landed", port, ull(ordinal), bid,
                   burst.landed, burst.beats);
  else if (burst.last_land >= cycle)
    report().error("port %d: B for burst %llu (AWID %d) in the cycle its last line landed", port, ull(ordinal), bid);
  if (bresp != burst.resp)
    report().error("port %d: BRESP %d for burst %llu (AWID %d), expected %d", port, bresp, ull(ordinal), bid,
                   burst.resp);
  b_count_++;
  if (burst.resp != kRespOkay) b_error_count_++;
  if (burst.accepted > 0) open_records_[port]--;
  b_cycles_[port].push_back(cycle);
  while (b_cycles_[port].size() > 16 || (!b_cycles_[port].empty() && b_cycles_[port].front() + 16 < cycle))
    b_cycles_[port].pop_front();
  retire_burst(burst_key(port, ordinal));
}

bool Scoreboard::record_surely_free(int port, uint64_t cycle) const {
  int recent = 0;
  for (uint64_t b_cycle : b_cycles_[port]) recent += b_cycle + kRecordFreeLag >= cycle;
  return open_records_[port] + recent < kBurstRecords;
}

int Scoreboard::complete_bursts(int port, uint8_t awid) const {
  auto order = b_order_.find(id_key(port, awid));
  if (order == b_order_.end()) return 0;
  int complete = 0;
  for (uint64_t ordinal : order->second) {
    auto burst = bursts_.find(burst_key(port, ordinal));
    if (burst != bursts_.end() && burst->second.accepted == burst->second.beats &&
        burst->second.landed == burst->second.beats)
      complete++;
  }
  return complete;
}

void Scoreboard::retire_burst(uint64_t key) {
  auto found = bursts_.find(key);
  if (found == bursts_.end()) return;
  for (uint64_t serial : found->second.serials) {
    Line* line = find_line(serial);
    if (line && line->landed) lines_.erase(serial);
  }
  bursts_.erase(found);
}

// An AR waits for earlier lines of both ports
void Scoreboard::on_ar(int port, const ReadRequest& request, uint64_t cycle) {
  ReadState read;
  read.request = request;
  read.cycle = cycle;
  LineRange range = read_line_range(request.addr, request.len, request.size, request.burst);
  for (auto& [serial, line] : lines_)
    if (!line.landed && line.accept_cycle < cycle && range.contains(line.line_addr)) read.required.push_back(serial);
  reads_[port].push_back(read);
  progress_cycle_ = cycle;

  // The read is classified as the line of its start address
  LineKey key;
  key.line_addr = (request.addr & kAddrMask) >> 6;
  key.awid = request.arid;
  key.prot = request.prot;
  key.cache = request.cache;
  key.user = request.user;
  model_.read_hints().on_ar(port, key, range, cycle);
}

// Each port's reads reach the memory in the port's AR order. The memory keeps the order of one ID and may
// reorder IDs, so a last beat ends the oldest forwarded read of its port and ARID.
void Scoreboard::on_r(int port, uint8_t rid, bool last, uint64_t cycle) {
  progress_cycle_ = cycle;
  r_beats_++;
  if (!last) return;
  std::deque<ReadState>& reads = reads_[port];
  size_t index = 0;
  while (index < reads.size() && reads[index].request.arid != rid) index++;
  if (index == reads.size()) {
    report().error("port %d: R burst for ARID %d with no read of that ID outstanding", port, rid);
    return;
  }
  if (!reads[index].forwarded) report().error("port %d: R burst for ARID %d before its AR reached memory", port, rid);
  model_.read_hints().on_last_beat(port, rid, cycle);
  reads.erase(reads.begin() + long(index));
  if (reads_forwarded_[port] > 0) reads_forwarded_[port]--;
}

// LINES

Scoreboard::Line* Scoreboard::identify(uint64_t line_addr, const uint8_t bytes[kLineBytes], uint64_t strobe,
                                       bool for_memory, const char* where) {
  Line* fallback = nullptr;
  auto found = by_address_.find(line_addr);
  if (found != by_address_.end()) {
    for (uint64_t serial : found->second) {
      Line& line = lines_[serial];
      if (!line.data.same_strobed(bytes, strobe)) continue;
      bool eligible = for_memory ? !line.memory && (line.slice < 0 || line.nacked) : line.slice < 0 && !line.memory;
      if (eligible) return &line;
      if (!fallback) fallback = &line;
    }
  }
  if (fallback) return fallback;
  for (uint64_t serial : dropped_) {
    if (LineData::signature(serial, strobe).same_strobed(bytes, strobe)) {
      report().error("%s request for line %llu, which was in flight at reset", where, ull(serial));
      return nullptr;
    }
  }
  report().error("%s request for line address 0x%llx strobe %016llx matches no line in flight", where,
                 ull(line_addr), ull(strobe));
  return nullptr;
}

void Scoreboard::check_order(Line& line, KeyState& key, const char* key_name, int channel, uint64_t first_valid,
                             uint64_t seq) {
  if (key.unlanded.empty() || key.unlanded.front() != line.serial) {
    uint64_t earlier = key.unlanded.empty() ? 0 : key.unlanded.front();
    report().error("line %llu (%s) landed on channel %d before earlier line %llu", ull(line.serial), key_name,
                   channel, ull(earlier));
    key.unlanded.erase(std::remove(key.unlanded.begin(), key.unlanded.end(), line.serial), key.unlanded.end());
  } else {
    key.unlanded.pop_front();
  }
  if (key.has_last) {
    if (key.last_channel == channel) {
      if (seq <= key.last_seq)
        report().error("line %llu (%s) was sent on channel %d before earlier line %llu", ull(line.serial), key_name,
                       channel, ull(key.last_serial));
    } else if (first_valid <= key.last_land) {
      report().error("line %llu (%s) was offered on channel %d in cycle %llu, before earlier line %llu landed on "
                     "channel %d in cycle %llu",
                     ull(line.serial), key_name, channel, ull(first_valid), ull(key.last_serial), key.last_channel,
                     ull(key.last_land));
    }
  }
  key.has_last = true;
  key.last_serial = line.serial;
  key.last_channel = channel;
  key.last_land = cycle_;
  key.last_seq = seq;
}

void Scoreboard::land(Line& line, int channel, uint64_t cycle, uint64_t first_valid, uint64_t seq, int resp) {
  if (line.landed) {
    report().error("line %llu landed twice (channel %d, then channel %d)", ull(line.serial), line.channel, channel);
    return;
  }
  check_order(line, by_id_[id_key(line.port, line.awid)], "same port and AWID", channel, first_valid, seq);
  check_order(line, by_line_[line.line_addr], "same line", channel, first_valid, seq);
  line.landed = true;
  line.channel = channel;
  line.land_cycle = cycle;
  line.resp = resp;
  unlanded_count_--;
  landed_count_++;
  landings_by_channel_[size_t(channel)]++;
  progress_cycle_ = cycle;

  auto& list = by_address_[line.line_addr];
  list.erase(std::remove(list.begin(), list.end(), line.serial), list.end());
  if (list.empty()) by_address_.erase(line.line_addr);

  auto burst = bursts_.find(line.burst);
  if (burst != bursts_.end()) {
    burst->second.landed++;
    burst->second.resp = worse_resp(burst->second.resp, resp);
    burst->second.last_land = cycle;
  }
  if (keep_history_) {
    LineRecord& record = history_[line.serial];
    record.channel = channel;
    record.land_cycle = cycle;
    if (channel != kMemoryChannel) record.final_low = record.final_high = cycle;
  }
  report().debug("land line %llu channel %d resp %d", ull(line.serial), channel, resp);
}

std::string Scoreboard::describe_other_epoch(const Line& line) {
  LineKey key{line.line_addr, line.awid, line.prot, line.cache, line.user};
  Classification other = model_.bank(line.epoch ^ 1).classify(key);
  char text[160];
  if (other.stash)
    std::snprintf(text, sizeof(text), "; the other bank gives slice %d partition %d mask %04x", other.slice,
                  other.entry.partition, other.effective_mask);
  else
    std::snprintf(text, sizeof(text), "; the other bank gives memory");
  return text;
}

// SLICE PORTS

void Scoreboard::slice_request_seen(int slice, const SliceRequest& request, uint64_t addr, uint64_t cycle) {
  SliceTrack& track = slices_[slice];

  // Requests made valid since the last commit
  if (track.commit_seen != model_.last_commit_cycle()) {
    track.commit_seen = model_.last_commit_cycle();
    track.offered_since_commit = 0;
  }
  if (cycle > track.commit_seen) track.offered_since_commit++;

  // Go-back-N, block side
  if (request.restart) {
    if (!track.pause)
      report().error("slice %d: request with restart = 1 and no NACK since the last restart", slice);
    else if (!track.outstanding.empty())
      report().error("slice %d: restart request while %zu earlier requests are unanswered", slice,
                     track.outstanding.size());
    track.pause = false;
  } else if (track.pause && ++track.pause_requests > kIssuedAtPort) {
    report().error("slice %d: request %d without restart after the NACK in cycle %llu", slice, track.pause_requests,
                   ull(track.pause_cycle));
  }

  Line* line = identify(addr, track.current_data.data(), track.current_strobe, false, "slice");
  if (!line) return;
  track.current.serial = line->serial;
  if (line->slice >= 0 || line->memory || line->landed) {
    report().error("line %llu sent to slice %d, but it was already sent to %s", ull(line->serial), slice,
                   line->memory ? "memory" : "a slice");
    return;
  }
  line->slice = slice;
  line->slice_first_valid = cycle;
  model_.first_request(line->serial, cycle);
  if (keep_history_) {
    LineRecord& record = history_[line->serial];
    record.first_channel = slice;
    record.first_request_cycle = cycle;
  }

  const Decision& decision = model_.decision(line->serial);
  if (!decision.allows_stash(slice, request.partition, request.way_mask))
    report().error("line %llu (epoch %d) stashed on slice %d partition %d mask %04x, model gives %s%s",
                   ull(line->serial), line->epoch, slice, request.partition, request.way_mask,
                   decision.describe().c_str(), describe_other_epoch(*line).c_str());
  if (model_.lock_engaged() && line->epoch == model_.old_bank() && line->accept_cycle <= model_.commit_cycle() &&
      model_.shrunk(request.partition) && cycle > model_.commit_cycle() + 2 &&
      track.offered_since_commit > kIssuedAtPort)
    report().error("line %llu: old-epoch stash for shrunk partition %d first offered in cycle %llu as request %d "
                   "of slice %d after the commit in %llu",
                   ull(line->serial), request.partition, ull(cycle), track.offered_since_commit, slice,
                   ull(model_.commit_cycle()));
  model_.slice_request(line->serial, slice, request.partition, cycle);
}

void Scoreboard::sample_slices(Vbss_top* top, uint64_t cycle) {
  uint16_t valid = top->slice_req_valid;
  uint16_t ready = top->slice_req_ready;
  for (int s = 0; s < kSlices; s++) {
    SliceTrack& track = slices_[s];
    if (!bit(valid, s)) {
      if (track.offered) report().error("slice %d: request withdrawn before it was taken", s);
      track.offered = false;
      continue;
    }
    SliceRequest request;
    request.tag = uint8_t(get_bits(top->slice_req_tag, 7 * s, 7));
    request.partition = int(get_bits(top->slice_req_partition, 5 * s, 5));
    request.way_mask = uint16_t(get_bits(top->slice_req_way_mask, 16 * s, 16));
    request.restart = bit(top->slice_req_restart, s);
    uint64_t addr = get_bits(top->slice_req_line_addr, 42 * s, 42);
    uint64_t strobe = get_bits(top->slice_req_strobe, 64 * s, 64);
    std::array<uint8_t, kLineBytes> data;
    get_line(top->slice_req_data, 512 * s, data.data());

    if (!track.offered) {
      track.offered = true;
      request.first_valid = cycle;
      request.seq = ++track.seq;
      track.current = request;
      track.current_addr = addr;
      track.current_strobe = strobe;
      track.current_data = data;
      report().debug("slice %d offered tag %d partition %d restart %d", s, request.tag, request.partition,
                     request.restart);
      slice_request_seen(s, request, addr, cycle);
    } else if (request.tag != track.current.tag || request.partition != track.current.partition ||
               request.way_mask != track.current.way_mask || request.restart != track.current.restart ||
               addr != track.current_addr || strobe != track.current_strobe || data != track.current_data) {
      report().error("slice %d: request payload changed while valid and not ready", s);
    }

    if (bit(ready, s)) {
      for (const SliceRequest& other : track.outstanding)
        if (other.tag == track.current.tag)
          report().error("slice %d: tag %d reused while outstanding", s, track.current.tag);
      if (track.outstanding.size() >= size_t(kSliceOutstanding))
        report().error("slice %d: more than %d requests outstanding", s, kSliceOutstanding);
      track.outstanding.push_back(track.current);
      track.offered = false;
      report().debug("slice %d took tag %d", s, track.current.tag);
      progress_cycle_ = cycle;
    }
  }
}

void Scoreboard::on_slice_response(int slice, bool nack, uint64_t cycle) {
  SliceTrack& track = slices_[slice];
  progress_cycle_ = cycle;
  if (track.outstanding.empty()) return;
  SliceRequest request = track.outstanding.front();
  track.outstanding.pop_front();
  report().debug("slice %d %s tag %d", slice, nack ? "NACK" : "ACK", request.tag);
  Line* line = find_line(request.serial);
  if (nack) {
    nack_count_++;
    last_nack_cycle_[size_t(slice)] = cycle;
    if (!track.pause) {
      track.pause = true;
      track.pause_cycle = cycle;
      track.pause_requests = 0;
    }
  }
  if (!line) return;
  if (nack) {
    line->nacked = true;
    model_.nack(line->serial, cycle);
    return;
  }
  image_.write(line->line_addr, line->data.bytes.data(), line->data.strobe, cycle, true);
  land(*line, slice, cycle, request.first_valid, request.seq, kRespOkay);
  model_.landed(line->serial, cycle, false, request.partition);
}

void Scoreboard::on_slice_idle_response(int slice, uint64_t cycle) {
  (void)slice;
  progress_cycle_ = cycle;
}

// MEMORY PORT

void Scoreboard::memory_write_seen(MemoryWrite& write, uint64_t cycle) {
  if (!write.aw_seen || !write.w_seen) return;
  Line* line = identify((write.addr >> 6) & kLineAddrMask, write.data.data(), write.strobe, true, "memory");
  (void)cycle;
  if (!line) return;
  write.serial = line->serial;
  if (line->memory) {
    report().error("line %llu written to memory twice", ull(line->serial));
    return;
  }
  model_.first_request(line->serial, std::min(write.aw_first_valid, write.w_first_valid));
  FinalWindow final_window = model_.memory_write_line(line->serial, write.number);
  if (keep_history_) {
    LineRecord& record = history_[line->serial];
    record.final_low = final_window.low;
    record.final_high = final_window.high;
  }
  if (line->slice >= 0 && !line->nacked) {
    report().error("line %llu written to memory while its request on slice %d was not NACKed", ull(line->serial),
                   line->slice);
    return;
  }
  // A line held for a full tracker may be decided only now, so whether it may be redirected is judged now too
  if (line->slice < 0 && !line->redirect_allowed) {
    model_.decision(line->serial);
    update_redirects();
  }
  line->memory = true;
  line->memory_first_valid = std::min(write.aw_first_valid, write.w_first_valid);
  if (write.cache != line->cache || write.prot != line->prot)
    report().error("line %llu: memory AWCACHE %d AWPROT %d, burst has %d and %d", ull(line->serial), write.cache,
                   write.prot, line->cache, line->prot);
  if (keep_history_ && line->slice < 0) {
    LineRecord& record = history_[line->serial];
    record.first_channel = kMemoryChannel;
    record.first_request_cycle = line->memory_first_valid;
  }
  if (line->slice >= 0) {
    fallback_count_++;
    return;
  }

  const Decision& decision = model_.decision(line->serial);
  if (!decision.memory_allowed) {
    if (line->redirect_allowed) {
      redirect_count_++;
    } else {
      report().error("line %llu (epoch %d) written to memory, model gives %s%s", ull(line->serial), line->epoch,
                     decision.describe().c_str(), describe_other_epoch(*line).c_str());
    }
  }
  if (decision.stash_action) fallback_count_++;
  model_.memory_request(line->serial, cycle);
}

void Scoreboard::sample_memory(Vbss_top* top, uint64_t cycle) {
  auto write_at = [this](uint64_t number) -> MemoryWrite& {
    while (memory_base_ + memory_writes_.size() <= number) {
      memory_writes_.emplace_back();
      memory_writes_.back().number = memory_base_ + memory_writes_.size() - 1;
    }
    return memory_writes_[size_t(number - memory_base_)];
  };
  auto handshake = [this, &write_at, cycle](uint64_t number) {
    MemoryWrite& write = write_at(number);
    if (write.aw_done && write.w_done) model_.memory_completed(number, cycle);
  };

  // AW
  if (top->m_axi_awvalid) {
    uint64_t word = (uint64_t(top->m_axi_awaddr) << 16) ^ (uint64_t(top->m_axi_awid) << 8) ^
                    (uint64_t(top->m_axi_awlen) << 0) ^ (uint64_t(top->m_axi_awsize) << 60) ^
                    (uint64_t(top->m_axi_awburst) << 62) ^ (uint64_t(top->m_axi_awcache) << 4) ^
                    (uint64_t(top->m_axi_awprot) << 12);
    if (!memory_aw_offered_) {
      memory_aw_offered_ = true;
      memory_aw_word_ = word;
      MemoryWrite& write = write_at(memory_aw_next_++);
      write.aw_seen = true;
      write.aw_first_valid = cycle;
      write.addr = top->m_axi_awaddr;
      write.cache = top->m_axi_awcache;
      write.prot = top->m_axi_awprot;
      model_.memory_offered(write.number, cycle);
      if (top->m_axi_awid != 0 || top->m_axi_awlen != 0 || top->m_axi_awsize != 6 ||
          top->m_axi_awburst != kBurstIncr || (top->m_axi_awaddr & 63) != 0)
        report().error("memory AW id %d len %d size %d burst %d addr 0x%llx is not one aligned 64-byte beat",
                       top->m_axi_awid, top->m_axi_awlen, top->m_axi_awsize, top->m_axi_awburst,
                       ull(top->m_axi_awaddr));
      memory_write_seen(write, cycle);
    } else if (word != memory_aw_word_) {
      report().error("memory AW changed while valid and not ready");
    }
    if (top->m_axi_awready) {
      write_at(memory_aw_next_ - 1).aw_done = true;
      handshake(memory_aw_next_ - 1);
      memory_aw_offered_ = false;
      memory_aw_handshakes_++;
      if (memory_aw_handshakes_ - memory_b_count_ > uint64_t(kMemoryOutstanding))
        report().error("more than %d memory writes outstanding", kMemoryOutstanding);
      progress_cycle_ = cycle;
    }
  } else if (memory_aw_offered_) {
    report().error("memory AW withdrawn before it was taken");
    memory_aw_offered_ = false;
  }

  // W
  if (top->m_axi_wvalid) {
    std::array<uint8_t, kLineBytes> data;
    get_line(top->m_axi_wdata, 0, data.data());
    uint64_t strobe = top->m_axi_wstrb;
    if (!top->m_axi_wlast) report().error("memory W without WLAST");
    if (!memory_w_offered_) {
      memory_w_offered_ = true;
      memory_w_data_ = data;
      memory_w_strobe_ = strobe;
      MemoryWrite& write = write_at(memory_w_next_++);
      write.w_seen = true;
      write.w_first_valid = cycle;
      write.data = data;
      write.strobe = strobe;
      memory_write_seen(write, cycle);
    } else if (data != memory_w_data_ || strobe != memory_w_strobe_) {
      report().error("memory W changed while valid and not ready");
    }
    if (top->m_axi_wready) {
      write_at(memory_w_next_ - 1).w_done = true;
      handshake(memory_w_next_ - 1);
      memory_w_offered_ = false;
      progress_cycle_ = cycle;
    }
  } else if (memory_w_offered_) {
    report().error("memory W withdrawn before it was taken");
    memory_w_offered_ = false;
  }
}

void Scoreboard::on_memory_b(int resp, uint64_t cycle) {
  progress_cycle_ = cycle;
  if (memory_writes_.empty()) {
    report().error("memory B with no write outstanding");
    return;
  }
  MemoryWrite write = memory_writes_.front();
  memory_writes_.pop_front();
  uint64_t number = memory_base_++;
  memory_b_count_++;
  Line* line = find_line(write.serial);
  if (!line) return;
  land(*line, kMemoryChannel, cycle, line->memory_first_valid, number + 1, resp);
  if (resp == kRespSlverr || resp == kRespDecerr) model_.memory_error(line->serial, cycle);
  model_.landed(line->serial, cycle, true, -1);
}

// READS

void Scoreboard::sample_reads(Vbss_top* top, uint64_t cycle, bool settled) {
  if (top->m_axi_arvalid) {
    if (!ar_offered_) {
      ar_offered_ = true;
      int port = top->m_axi_arid >> 8;
      std::deque<ReadState>& reads = reads_[port];
      if (reads_forwarded_[port] >= reads.size()) {
        report().error("memory AR with ARID 0x%03x and no upstream read of port %d waiting", top->m_axi_arid, port);
      } else {
        ReadState& read = reads[reads_forwarded_[port]++];
        read.forwarded = true;
        model_.read_hints().on_issue(port, top->m_axi_aruser, cycle, ar_stalls_);
        const ReadRequest& request = read.request;
        if ((top->m_axi_arid & 0xFF) != request.arid || top->m_axi_araddr != (request.addr & kAddrMask) ||
            top->m_axi_arlen != request.len || top->m_axi_arsize != request.size ||
            top->m_axi_arburst != request.burst || top->m_axi_arlock != request.lock ||
            top->m_axi_arcache != request.cache || top->m_axi_arprot != request.prot)
          report().error("memory AR fields differ from the next upstream AR of port %d (ARID %d addr 0x%llx)", port,
                         request.arid, ull(request.addr));
        for (uint64_t serial : read.required) {
          Line* line = find_line(serial);
          if (line && (!line->landed || line->land_cycle >= cycle))
            report().error("read of port %d (ARID %d addr 0x%llx) reached memory in cycle %llu before line %llu of "
                           "port %d landed",
                           port, request.arid, ull(request.addr), ull(cycle), ull(serial), line->port);
        }
      }
    }
    if (top->m_axi_arready) {
      ar_offered_ = false;
      progress_cycle_ = cycle;
    }
  } else if (ar_offered_) {
    report().error("memory AR withdrawn before it was taken");
    ar_offered_ = false;
  }
  if (top->m_axi_arvalid && !top->m_axi_arready) {
    ar_stall_run_++;
  } else {
    ar_stalls_ = ar_stall_run_;
    ar_stall_run_ = 0;
  }

  // R passes through unchanged to the port that the top bit of RID names, and the other port stays quiet
  if (!settled) return;
  int named = top->m_axi_rid >> 8;
  for (int port = 0; port < kPorts; port++) {
    UpstreamPins pins = upstream_pins(top, port);
    bool expect = top->m_axi_rvalid && port == named;
    if (bool(pins.rvalid) != expect) {
      report().error("port %d: RVALID %d while the memory port has RVALID %d with RID 0x%03x", port, pins.rvalid,
                     top->m_axi_rvalid, top->m_axi_rid);
      continue;
    }
    if (!expect) continue;
    bool differ = top->m_axi_rready != pins.rready || pins.rid != (top->m_axi_rid & 0xFF) ||
                  pins.rresp != top->m_axi_rresp || pins.rlast != top->m_axi_rlast;
    for (int i = 0; i < 16 && !differ; i++) differ = pins.rdata[i] != top->m_axi_rdata[i];
    if (differ) report().error("port %d: R beat with RID 0x%03x does not pass through unchanged", port, top->m_axi_rid);
  }
}

// PER CYCLE

void Scoreboard::sample(Vbss_top* top, uint64_t cycle, bool settled) {
  cycle_ = cycle;
  sample_slices(top, cycle);
  sample_memory(top, cycle);
  sample_reads(top, cycle, settled);

  // B held while not ready
  for (int port = 0; port < kPorts; port++) {
    UpstreamPins pins = upstream_pins(top, port);
    if (b_offered_[port]) {
      if (!pins.bvalid)
        report().error("port %d: B withdrawn before it was taken", port);
      else if (pins.bid != b_id_[port] || pins.bresp != b_resp_[port])
        report().error("port %d: B changed while valid and not ready", port);
    }
    b_offered_[port] = pins.bvalid && !pins.bready;
    b_id_[port] = pins.bid;
    b_resp_[port] = pins.bresp;
  }

  if (settled && !top->m_axi_bready) report().error("m_axi_bready low after reset");
}

void Scoreboard::check_reset_outputs(Vbss_top* top, bool apb_too) {
  std::string high;
  for (int port = 0; port < kPorts; port++) {
    UpstreamPins pins = upstream_pins(top, port);
    const struct {
      const char* name;
      bool high;
    } outputs[] = {
        {"awready", bool(pins.awready)}, {"wready", bool(pins.wready)}, {"bvalid", bool(pins.bvalid)},
        {"arready", bool(pins.arready)}, {"rvalid", bool(pins.rvalid)},
    };
    for (const auto& output : outputs)
      if (output.high) high += " s" + std::to_string(port) + "_axi_" + output.name;
  }
  const struct {
    const char* name;
    bool high;
  } outputs[] = {
      {"slice_req_valid", top->slice_req_valid != 0}, {"m_axi_awvalid", bool(top->m_axi_awvalid)},
      {"m_axi_wvalid", bool(top->m_axi_wvalid)},      {"m_axi_bready", bool(top->m_axi_bready)},
      {"m_axi_arvalid", bool(top->m_axi_arvalid)},    {"m_axi_rready", bool(top->m_axi_rready)},
  };
  for (const auto& output : outputs)
    if (output.high) high += std::string(" ") + output.name;
  if (!high.empty()) report().error("high during reset:%s", high.c_str());
  if (apb_too && top->apb_pready) report().error("apb_pready high during reset");
}

// Slice a line is certain to use, or -1 when it may use memory or more than one slice
int Scoreboard::certain_slice(const Line& line) {
  if (line.slice >= 0) return line.nacked ? -1 : line.slice;
  if (line.memory || line.redirect_allowed) return -1;
  const ModelLine* model_line = model_.line(line.serial);
  if (!model_line || !model_line->decided || model_line->decision.memory_allowed) return -1;
  int slice = -1;
  for (const StashOption& option : model_line->decision.options) {
    if (slice >= 0 && option.slice != slice) return -1;
    slice = option.slice;
  }
  return slice;
}

// An ordered predecessor that has not landed, or landed only just, and may be on another channel
bool Scoreboard::waits_on_other_channel(const Line& line, const KeyState& key, int slice) {
  for (uint64_t serial : key.unlanded) {
    if (serial == line.serial) break;
    const Line* earlier = find_line(serial);
    if (!earlier || slice < 0 || certain_slice(*earlier) != slice) return true;
  }
  return key.has_last && key.last_land + kLandingLag >= cycle_ && key.unlanded.front() == line.serial &&
         key.last_channel != slice;
}

// A NACK on the port while the old bank is locked sends every old-epoch stash not yet issued to it to memory.
// The block applies a NACK a cycle or two after the port shows it, so one just before the commit counts too.
bool Scoreboard::nack_drains(int slice) const {
  uint64_t nack = last_nack_cycle_[size_t(slice)];
  return nack > 0 && nack + 2 >= model_.commit_cycle();
}

void Scoreboard::update_redirects() {
  if (!model_.lock_engaged()) return;
  int old = model_.old_bank();

  // In acceptance order, so a predecessor that may be redirected is known before the lines behind it
  std::vector<uint64_t> candidates;
  for (auto& [serial, line] : lines_) {
    if (line.landed || line.redirect_allowed || line.epoch != old || line.slice >= 0 || line.memory) continue;
    if (line.accept_cycle > model_.commit_cycle()) continue;
    candidates.push_back(serial);
  }
  std::sort(candidates.begin(), candidates.end());
  for (uint64_t serial : candidates) {
    Line& line = lines_[serial];
    int slice = certain_slice(line);
    bool waiting = waits_on_other_channel(line, by_id_[id_key(line.port, line.awid)], slice) ||
                   waits_on_other_channel(line, by_line_[line.line_addr], slice);
    bool shrunk = false;
    bool nack_drain = false;
    const ModelLine* model_line = model_.line(serial);
    if (model_line && model_line->decided) {
      for (const StashOption& option : model_line->decision.options) {
        shrunk |= model_.shrunk(option.partition);
        nack_drain |= nack_drains(option.slice);
      }
    }
    if (waiting || shrunk || nack_drain) {
      line.redirect_allowed = true;
      model_.allow_redirect(serial);
    }
  }
}

void Scoreboard::end_cycle(uint64_t cycle) {
  update_redirects();
  model_.advance(cycle);
}

void Scoreboard::final_checks() {
  int reported = 0;
  for (auto& [serial, line] : lines_) {
    if (line.landed) continue;
    if (reported++ < 8)
      report().error("line %llu (AWID %d addr 0x%llx, accepted in cycle %llu) never landed%s", ull(serial),
                     line.awid, ull(line.line_addr), ull(line.accept_cycle),
                     line.slice >= 0 ? (line.nacked ? ", NACKed" : ", sent to a slice") : "");
  }
  if (!bursts_.empty()) report().error("%zu bursts without a B response", bursts_.size());
  for (int port = 0; port < kPorts; port++)
    if (!reads_[port].empty()) report().error("port %d: %zu reads without their R data", port, reads_[port].size());
  for (int s = 0; s < kSlices; s++)
    if (!slices_[s].outstanding.empty())
      report().error("slice %d: %zu requests never answered", s, slices_[s].outstanding.size());
}

}  // namespace bss
