#include "memory.h"

#include <algorithm>

#include "Vbss_top.h"
#include "report.h"
#include "scoreboard.h"
#include "signals.h"

namespace bss {

// IMAGE

MemoryImage::Line MemoryImage::read(uint64_t line_addr) const {
  auto found = lines_.find(line_addr);
  if (found != lines_.end()) return found->second;

  // Unwritten lines hold a pattern of their address
  Line line;
  for (int i = 0; i < kLineBytes; i += 8) {
    uint64_t word = mix64(~line_addr * 8 + uint64_t(i / 8));
    for (int k = 0; k < 8; k++) line[size_t(i + k)] = uint8_t(word >> (8 * k));
  }
  return line;
}

void MemoryImage::write(uint64_t line_addr, const uint8_t bytes[kLineBytes], uint64_t strobe, uint64_t cycle,
                        bool stash) {
  Line line = read(line_addr);
  for (int i = 0; i < kLineBytes; i++)
    if ((strobe >> i) & 1) line[size_t(i)] = bytes[i];
  lines_[line_addr] = line;
  if (stash) stashes_[line_addr] = cycle;
}

uint64_t MemoryImage::last_stash(uint64_t line_addr) const {
  auto found = stashes_.find(line_addr);
  return found == stashes_.end() ? 0 : found->second;
}

// MEMORY PORT

void MemoryModel::reset() {
  aw_.clear();
  w_.clear();
  writes_.clear();
  reads_.clear();
  current_ = 0;
  injected_.clear();
  last_b_due_ = 0;
  for (auto& slice : llc_) slice.fill(0);
  if (image) image->clear_stashes();
  awready_ = wready_ = arready_ = bvalid_ = rvalid_ = false;
}

void MemoryModel::drive(Vbss_top* top, Random& rng, uint64_t cycle) {
  awready_ = rng.chance(config.aw_ready);
  wready_ = rng.chance(config.w_ready);
  arready_ = rng.chance(config.ar_ready);
  top->m_axi_awready = awready_;
  top->m_axi_wready = wready_;
  top->m_axi_arready = arready_;

  // B in issue order
  if (!bvalid_ && !writes_.empty() && writes_.front().b_due <= cycle) bvalid_ = true;
  top->m_axi_bvalid = bvalid_;
  top->m_axi_bid = 0;
  top->m_axi_bresp = bvalid_ ? uint8_t(writes_.front().resp) : 0;

  // R in AR order per ID, and by chance a later ready read of another ID first, one whole read at a time
  if (!rvalid_ && !reads_.empty() && reads_[current_].next_beat == 0) {
    current_ = 0;
    if (rng.chance(config.reorder)) {
      std::vector<size_t> ready;
      for (size_t i = 0; i < reads_.size(); i++) {
        bool oldest = true;
        for (size_t k = 0; k < i && oldest; k++) oldest = reads_[k].id != reads_[i].id;
        if (oldest && reads_[i].ready_at <= cycle) ready.push_back(i);
      }
      if (!ready.empty()) current_ = ready[size_t(rng.range(0, int64_t(ready.size()) - 1))];
    }
  }
  if (!rvalid_ && !reads_.empty() && reads_[current_].ready_at <= cycle && !rng.chance(config.r_gap)) rvalid_ = true;
  top->m_axi_rvalid = rvalid_;
  if (rvalid_) {
    const Read& read = reads_[current_];
    set_line(top->m_axi_rdata, 0, read.beats[read.next_beat].data());
    top->m_axi_rid = read.id;
    top->m_axi_rresp = kRespOkay;
    top->m_axi_rlast = read.next_beat + 1 == read.beats.size();
  } else {
    top->m_axi_rlast = 0;
  }
}

void MemoryModel::pair_writes(Random& rng) {
  while (!aw_.empty() && !w_.empty()) {
    Write write;
    write.addr = aw_.front().addr;
    write.data = w_.front();
    uint64_t complete = std::max(aw_.front().cycle, w_.front().cycle);
    aw_.pop_front();
    w_.pop_front();
    uint64_t latency = uint64_t(std::max(1, int(rng.range(config.write_latency - config.write_jitter,
                                                          config.write_latency + config.write_jitter))));
    write.b_due = std::max(complete + latency, last_b_due_ + 1);
    last_b_due_ = write.b_due;
    write.resp = kRespOkay;
    uint64_t line_addr = (write.addr >> 6) & kLineAddrMask;
    auto injected = injected_.find(line_addr);
    if (injected != injected_.end()) {
      write.resp = injected->second;
      injected_.erase(injected);
    } else if (rng.chance(config.slverr)) {
      write.resp = kRespSlverr;
    } else if (rng.chance(config.decerr)) {
      write.resp = kRespDecerr;
    }
    writes_.push_back(write);
  }
}

void MemoryModel::sample(Vbss_top* top, uint64_t cycle, Scoreboard& scoreboard, Random& rng) {
  if (top->m_axi_awvalid && awready_) aw_.push_back(Address{top->m_axi_awaddr, cycle});
  if (top->m_axi_wvalid && wready_) {
    Data data;
    get_line(top->m_axi_wdata, 0, data.bytes.data());
    data.strobe = top->m_axi_wstrb;
    data.cycle = cycle;
    w_.push_back(data);
  }
  pair_writes(rng);

  if (bvalid_ && top->m_axi_bready) {
    const Write& write = writes_.front();
    image->write((write.addr >> 6) & kLineAddrMask, write.data.bytes.data(), write.data.strobe);
    scoreboard.on_memory_b(write.resp, cycle);
    writes_.pop_front();
    bvalid_ = false;
  }

  if (top->m_axi_arvalid && arready_) {
    Read read;
    read.id = top->m_axi_arid;
    read.request.arid = uint8_t(top->m_axi_arid);
    read.request.addr = top->m_axi_araddr;
    read.request.len = top->m_axi_arlen;
    read.request.size = top->m_axi_arsize;
    read.request.burst = top->m_axi_arburst;
    read.ar_cycle = cycle;
    read.hint = top->m_axi_aruser;
    for (uint64_t address :
         read_beat_addresses(read.request.addr, read.request.len, read.request.size, read.request.burst)) {
      read.lines.push_back((address >> 6) & kLineAddrMask);
      read.beats.push_back(image->read(read.lines.back()));
    }
    read.issued = issued_.size();
    issued_.push_back(MemoryRead{cycle, read.id, read.request.addr, read.hint});
    read.ready_at = cycle + uint64_t(rng.range(config.read_latency_min, config.read_latency_max));
    reads_.push_back(read);
  }

  if (rvalid_ && top->m_axi_rready) {
    Read& read = reads_[current_];
    if (++read.next_beat == read.beats.size()) {
      fill(read, cycle);
      reads_.erase(reads_.begin() + long(current_));
      current_ = 0;
    }
    rvalid_ = false;
  } else if (rvalid_) {
    int held = reads_[current_].id >> 8;
    bool waiting = false;
    for (size_t i = 0; i < reads_.size() && !waiting; i++)
      waiting = i != current_ && (reads_[i].id >> 8) != held && reads_[i].ready_at <= cycle;
    if (waiting) r_blocked_cycles[held ^ 1]++;
  }
}

// A hinted read's lines go into the LLC at its last R beat. A memory write of a line that arrived while the read
// was outstanding is ordered after the fill, as core writes are, but a stash ACKed after the read's data was
// taken would be hidden by the fill's older data.
void MemoryModel::fill(const Read& read, uint64_t cycle) {
  MemoryRead& issued = issued_[read.issued];
  issued.last_beat = cycle;
  uint32_t hint = read.hint;
  if (!(hint >> 26)) return;
  bool home = (hint >> 25) & 1;
  int slice_field = int((hint >> 21) & 0xF);
  int partition = int((hint >> 16) & 0x1F);
  uint16_t mask = uint16_t(hint);
  if (mask == 0) {
    report().error("hinted read 0x%llx (RID 0x%03x) with an empty way mask", (unsigned long long)read.request.addr,
                   read.id);
    return;
  }
  if (home && slice_field != home_slice(read.lines.front()))
    report().error("hinted read 0x%llx (RID 0x%03x): HOME with SLICE %d, the home slice of its first line is %d",
                   (unsigned long long)read.request.addr, read.id, slice_field, home_slice(read.lines.front()));

  std::vector<uint64_t> lines = read.lines;
  std::sort(lines.begin(), lines.end());
  lines.erase(std::unique(lines.begin(), lines.end()), lines.end());
  issued.lines = int(lines.size());
  std::vector<int> ways;
  for (int way = 0; way < 16; way++)
    if ((mask >> way) & 1) ways.push_back(way);
  for (uint64_t line : lines) {
    int slice = home ? home_slice(line) : slice_field;
    int way = ways[size_t(mix64(line) % ways.size())];
    uint64_t stash = image->last_stash(line);
    if (stash > read.ar_cycle) {
      hidden_++;
      report().error("the fill of hinted read 0x%llx (RID 0x%03x, AR in cycle %llu, last beat in cycle %llu) hides the "
                     "stash of line 0x%llx ACKed in cycle %llu",
                     (unsigned long long)read.request.addr, read.id, (unsigned long long)read.ar_cycle,
                     (unsigned long long)cycle, (unsigned long long)line, (unsigned long long)stash);
    }
    llc_[size_t(slice)][size_t(way)] = line + 1;
    fills_.push_back(Fill{cycle, line, slice, way, partition, mask});
  }
}

}  // namespace bss
