// AXI4 memory model port

#include "axi_slave.h"

#include <algorithm>
#include <cstdio>

AxiSlave::AxiSlave(const PortConfig& config, SparseMemory& memory, PortHooks hooks, uint64_t seed)
    : config_(config), memory_(memory), hooks_(std::move(hooks)), rng_(seed) {}

void AxiSlave::reset() {
  out_ = SlaveOutputs{};
  ar_fire_ = r_fire_ = aw_fire_ = w_fire_ = b_fire_ = false;
  ar_waiting_ = aw_waiting_ = w_waiting_ = false;
  reads_.clear();
  write_order_.clear();
  write_beats_.clear();
  responses_.clear();
  current_read_id_ = ~0u;
  for (int channel = 0; channel < kStallChannels; ++channel) {
    stall_left_[channel] = 0;
    stall_now_[channel] = false;
    count_stall(channel, false, false, false);
  }
  open_reads_ = open_responses_ = 0;
  stray_r_ = stray_b_ = false;
}

size_t AxiSlave::reads_outstanding() const {
  size_t count = 0;
  for (const auto& entry : reads_) count += entry.second.size();
  return count;
}

uint64_t AxiSlave::beats_outstanding() const {
  uint64_t count = 0;
  for (const auto& entry : reads_) {
    for (const ReadBurst& burst : entry.second) count += burst.len + 1 - burst.next;
  }
  return count;
}

size_t AxiSlave::writes_outstanding() const {
  size_t count = write_order_.size();
  for (const auto& entry : responses_) count += entry.second.size();
  return count;
}

uint64_t AxiSlave::beat_address(uint64_t addr, uint32_t index) const {
  uint64_t aligned = addr & ~static_cast<uint64_t>(config_.beat_bytes - 1);
  return aligned + static_cast<uint64_t>(index) * config_.beat_bytes;
}

bool AxiSlave::read_outstanding(uint32_t id) const {
  auto found = reads_.find(id);
  return found != reads_.end() && !found->second.empty();
}

bool AxiSlave::write_outstanding(uint32_t id) const {
  auto found = responses_.find(id);
  if (found != responses_.end() && !found->second.empty()) return true;
  for (const WriteBurst& pending : write_order_) {
    if (pending.id == id) return true;
  }
  return false;
}

// Count down a running stall burst, or start one
bool AxiSlave::stalled(int channel) {
  unsigned& left = stall_left_[channel];
  if (left > 0) {
    --left;
    return true;
  }
  if (config_.stall_rate <= 0 || !((config_.stall_mask >> channel) & 1) || !chance(config_.stall_rate)) return false;
  left = static_cast<unsigned>(latency(config_.stall_min, config_.stall_max)) - 1;
  ++stall_stats_[channel].bursts;
  return true;
}

void AxiSlave::count_stall(int channel, bool stalled, bool waiting, bool flowing) {
  StallStats& stats = stall_stats_[channel];
  if (!stalled) {
    stats.run = stats.flowing = 0;
    stats.counted = false;
    return;
  }
  ++stats.cycles;
  if (waiting) {
    ++stats.felt;
    stats.longest_felt = std::max(stats.longest_felt, ++stats.run);
  }
  stats.flowing += flowing;
  if (!stats.counted && stats.run >= 128 && stats.flowing >= 4) {
    ++stats.patterns;
    stats.counted = true;
  }
}

// An R beat with an ID that is neither outstanding nor on the AR channel
bool AxiSlave::choose_stray_read() {
  std::vector<uint32_t> free_ids;
  for (uint32_t id = 0; id < config_.stray_id_limit; ++id) {
    if (read_outstanding(id) || (last_read_.arvalid && last_read_.arid == id)) continue;
    free_ids.push_back(id);
  }
  if (free_ids.empty()) return false;
  out_.rvalid = true;
  out_.rid = free_ids[std::uniform_int_distribution<size_t>(0, free_ids.size() - 1)(rng_)];
  for (unsigned lane = 0; lane < config_.beat_bytes; ++lane) out_.rdata[lane] = static_cast<uint8_t>(rng_());
  out_.rresp = static_cast<uint8_t>(rng_() % 4 == 0 ? kRespSlverr : kRespOkay);
  out_.rlast = rng_() % 2;
  stray_r_ = true;
  return true;
}

// A B response with an ID that has no write outstanding and is not on the AW channel
bool AxiSlave::choose_stray_write() {
  std::vector<uint32_t> free_ids;
  for (uint32_t id = 0; id < config_.stray_id_limit; ++id) {
    if (write_outstanding(id) || (last_write_.awvalid && last_write_.awid == id)) continue;
    free_ids.push_back(id);
  }
  if (free_ids.empty()) return false;
  out_.bvalid = true;
  out_.bid = free_ids[std::uniform_int_distribution<size_t>(0, free_ids.size() - 1)(rng_)];
  out_.bresp = static_cast<uint8_t>(rng_() % 4 == 0 ? kRespDecerr : kRespOkay);
  stray_b_ = true;
  return true;
}

void AxiSlave::sample(const ReadPins& read, const WritePins& write, bool in_reset, uint64_t cycle) {
  char text[200];
  ar_fire_ = r_fire_ = aw_fire_ = w_fire_ = b_fire_ = false;

  // Reset: no request may be valid once the reset has been seen for a cycle
  if (in_reset) {
    ++reset_cycles_;
    if (reset_cycles_ > 1 && (read.arvalid || (config_.has_write && (write.awvalid || write.wvalid)))) {
      std::snprintf(text, sizeof text, "request valid while rst_n is low at cycle %llu",
                    static_cast<unsigned long long>(cycle));
      fail(text);
    }
    ar_waiting_ = aw_waiting_ = w_waiting_ = false;
    return;
  }
  reset_cycles_ = 0;

  // Hold rules for requests not yet accepted
  if (ar_waiting_ && (!read.arvalid || read.arid != last_read_.arid || read.araddr != last_read_.araddr ||
                      read.arlen != last_read_.arlen || read.arsize != last_read_.arsize ||
                      read.arburst != last_read_.arburst)) {
    std::snprintf(text, sizeof text, "AR dropped or changed before ARREADY at cycle %llu",
                  static_cast<unsigned long long>(cycle));
    fail(text);
  }
  if (config_.has_write) {
    if (aw_waiting_ && (!write.awvalid || write.awid != last_write_.awid || write.awaddr != last_write_.awaddr ||
                        write.awlen != last_write_.awlen || write.awsize != last_write_.awsize ||
                        write.awburst != last_write_.awburst)) {
      std::snprintf(text, sizeof text, "AW dropped or changed before AWREADY at cycle %llu",
                    static_cast<unsigned long long>(cycle));
      fail(text);
    }
    if (w_waiting_ && (!write.wvalid || write.wstrb != last_write_.wstrb || write.wlast != last_write_.wlast ||
                       std::memcmp(write.wdata, last_write_.wdata, config_.beat_bytes) != 0)) {
      std::snprintf(text, sizeof text, "W dropped or changed before WREADY at cycle %llu",
                    static_cast<unsigned long long>(cycle));
      fail(text);
    }
  }

  // Handshakes of this cycle
  ar_fire_ = read.arvalid && out_.arready;
  r_fire_ = out_.rvalid && read.rready;
  if (out_.rvalid && !read.rready && config_.rready_always) {
    std::snprintf(text, sizeof text, "RREADY low with a beat offered at cycle %llu",
                  static_cast<unsigned long long>(cycle));
    fail(text);
  }
  if (config_.has_write) {
    aw_fire_ = write.awvalid && out_.awready;
    w_fire_ = write.wvalid && out_.wready;
    b_fire_ = out_.bvalid && write.bready;
  }
  ar_waiting_ = read.arvalid && !out_.arready;
  aw_waiting_ = config_.has_write && write.awvalid && !out_.awready;
  w_waiting_ = config_.has_write && write.wvalid && !out_.wready;
  read_in_ = read;
  write_in_ = write;
  last_read_ = read;
  last_write_ = write;
}

void AxiSlave::check_burst(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                           uint32_t lock, uint32_t cache, uint32_t prot) {
  char text[240];
  uint64_t last = beat_address(addr, len) + config_.beat_bytes - 1;
  if (size != config_.expected_size || burst != 1 || lock != 0 || len > config_.max_len ||
      cache != config_.cache || prot != 0 || (addr & 3) != 0) {
    std::snprintf(text, sizeof text, "%s burst at %#llx has len %u size %u burst %u lock %u cache %u prot %u",
                  channel, static_cast<unsigned long long>(addr), len, size, burst, lock, cache, prot);
    fail(text);
  }
  if ((addr >> 12) != (last >> 12)) {
    std::snprintf(text, sizeof text, "%s burst at %#llx len %u crosses a 4 KB boundary", channel,
                  static_cast<unsigned long long>(addr), len);
    fail(text);
  }
}

std::vector<uint8_t> AxiSlave::pick_responses(bool write, uint64_t lo, uint64_t hi, uint32_t beats) {
  std::vector<uint8_t> resp(beats, kRespOkay);
  for (ErrorRule& rule : rules_) {
    if (rule.write != write || hi <= rule.lo || lo >= rule.hi) continue;
    if (rule.count >= 0 && rule.hits >= rule.count) continue;
    if (rule.skip > 0) {
      --rule.skip;
      continue;
    }
    ++rule.hits;
    if (rule.beat == -1) {
      for (auto& r : resp) r = rule.resp;
    } else if (rule.beat == -2 || rule.beat >= static_cast<int>(beats)) {
      resp.back() = rule.resp;
    } else {
      resp[rule.beat] = rule.resp;
    }
    break;
  }
  return resp;
}

void AxiSlave::drain_write_beats(uint64_t cycle) {
  char text[200];
  while (!write_order_.empty() && !write_beats_.empty()) {
    WriteBurst& burst = write_order_.front();
    WriteBeat beat = write_beats_.front();
    write_beats_.pop_front();
    uint32_t index = burst.received++;
    if (beat.last != (index == burst.len)) {
      std::snprintf(text, sizeof text, "WLAST %d on beat %u of a burst with AWLEN %u at %#llx", beat.last, index,
                    burst.len, static_cast<unsigned long long>(burst.addr));
      fail(text);
    }

    // Strobed bytes
    uint64_t base = beat_address(burst.addr, index);
    uint64_t lo = ~0ull;
    uint64_t hi = 0;
    for (unsigned lane = 0; lane < config_.beat_bytes; ++lane) {
      if (!((beat.strb >> lane) & 1)) continue;
      uint64_t addr = base + lane;
      if (addr < burst.addr) {
        std::snprintf(text, sizeof text, "write strobe below the burst start %#llx",
                      static_cast<unsigned long long>(burst.addr));
        fail(text);
      }
      if (!hooks_.may_write(addr)) {
        std::snprintf(text, sizeof text, "write to %#llx outside every open output window and record slot",
                      static_cast<unsigned long long>(addr));
        fail(text);
      }
      if (burst.resp == kRespOkay) memory_.write8(addr, beat.data[lane]);
      if (addr < lo) lo = addr;
      if (addr + 1 > hi) hi = addr + 1;
    }
    if (hi > lo) {
      if (lo < burst.lo) burst.lo = lo;
      if (hi > burst.hi) burst.hi = hi;
      if (hooks_.on_write_data) hooks_.on_write_data(lo, hi, index == 0, cycle);
    }

    if (index == burst.len) {
      burst.ready_cycle = cycle + latency(config_.write_latency_min, config_.write_latency_max);
      responses_[burst.id].push_back(burst);
      ++open_responses_;
      write_order_.pop_front();
    }
  }
}

void AxiSlave::choose_read_beat(uint64_t cycle) {
  out_.rvalid = false;
  if (chance(config_.r_gap)) return;

  // Heads of every ID whose data is due
  std::vector<uint32_t> ready;
  bool current_ready = false;
  for (const auto& entry : reads_) {
    if (entry.second.empty() || entry.second.front().ready_cycle > cycle) continue;
    ready.push_back(entry.first);
    if (entry.first == current_read_id_) current_ready = true;
  }
  if (ready.empty()) return;
  uint32_t id = current_ready && !chance(config_.interleave)
                    ? current_read_id_
                    : ready[std::uniform_int_distribution<size_t>(0, ready.size() - 1)(rng_)];
  current_read_id_ = id;
  ReadBurst& burst = reads_[id].front();

  // Lanes below the start address of the first beat carry noise
  uint64_t base = beat_address(burst.addr, burst.next);
  memory_.read(base, out_.rdata, config_.beat_bytes);
  if (burst.next == 0) {
    for (uint64_t lane = 0; lane < burst.addr - base; ++lane) out_.rdata[lane] = static_cast<uint8_t>(rng_());
  }
  out_.rvalid = true;
  out_.rid = id;
  out_.rresp = burst.resp[burst.next];
  out_.rlast = burst.next == burst.len;
}

void AxiSlave::choose_write_response(uint64_t cycle) {
  out_.bvalid = false;
  if (chance(config_.b_gap)) return;
  std::vector<uint32_t> ready;
  for (const auto& entry : responses_) {
    if (!entry.second.empty() && entry.second.front().ready_cycle <= cycle) ready.push_back(entry.first);
  }
  if (ready.empty()) return;
  uint32_t id = ready[std::uniform_int_distribution<size_t>(0, ready.size() - 1)(rng_)];
  out_.bvalid = true;
  out_.bid = id;
  out_.bresp = responses_[id].front().resp;
}

void AxiSlave::advance(uint64_t cycle) {
  char text[200];

  // Stalls that the outputs of this cycle carried
  count_stall(kStallAr, stall_now_[kStallAr], read_in_.arvalid, false);
  count_stall(kStallR, stall_now_[kStallR], open_reads_ > 0, ar_fire_);
  if (config_.has_write) {
    count_stall(kStallAw, stall_now_[kStallAw], write_in_.awvalid, false);
    count_stall(kStallW, stall_now_[kStallW], write_in_.wvalid, false);
    count_stall(kStallB, stall_now_[kStallB], open_responses_ > 0, w_fire_);
  }

  // Read address
  if (ar_fire_) {
    const ReadPins& p = read_in_;
    check_burst("AR", p.araddr, p.arlen, p.arsize, p.arburst, p.arlock, p.arcache, p.arprot);
    uint64_t end = beat_address(p.araddr, p.arlen) + config_.beat_bytes;
    if (!hooks_.may_read(p.araddr, end)) {
      std::snprintf(text, sizeof text, "read of %#llx..%#llx outside the memory given to the block",
                    static_cast<unsigned long long>(p.araddr), static_cast<unsigned long long>(end));
      fail(text);
    }
    if (p.arid >= config_.id_limit) {
      std::snprintf(text, sizeof text, "ARID %u not below %u", p.arid, config_.id_limit);
      fail(text);
    }
    // Check the AR before the R beat of the same cycle is counted. An ID may come back from the cycle after its
    // last beat was accepted, never in that cycle, because the block can only free it once the beat has landed
    if (config_.unique_ids && !reads_[p.arid].empty()) {
      const ReadBurst& old = reads_[p.arid].front();
      std::snprintf(text, sizeof text,
                    "ARID %u reused for %#llx len %u while its burst at %#llx len %u still has %u beats to return",
                    p.arid, static_cast<unsigned long long>(p.araddr), p.arlen,
                    static_cast<unsigned long long>(old.addr), old.len, old.len + 1 - old.next);
      fail(text);
    }
    ReadBurst burst;
    burst.id = p.arid;
    burst.addr = p.araddr;
    burst.len = p.arlen;
    bool quick = config_.quick_share > 0 && chance(config_.quick_share);
    burst.ready_cycle = cycle + (quick ? latency(config_.quick_latency_min, config_.quick_latency_max)
                                       : latency(config_.read_latency_min, config_.read_latency_max));
    quick_bursts_ += quick;
    burst.resp = pick_responses(false, p.araddr, end, p.arlen + 1);
    reads_[p.arid].push_back(burst);
    ++read_bursts_;
    ++open_reads_;
    if (hooks_.on_read_address) hooks_.on_read_address(p.araddr, p.arid, cycle);
  }

  // Read data
  if (r_fire_ && stray_r_) {
    ++stray_reads_;
  } else if (r_fire_) {
    auto& queue = reads_[out_.rid];
    ReadBurst& burst = queue.front();
    if (hooks_.on_read_beat) hooks_.on_read_beat(burst.addr, burst.id, out_.rresp, cycle);
    ++read_beats_;
    if (burst.next++ == burst.len) {
      queue.pop_front();
      --open_reads_;
      if (hooks_.on_read_done) hooks_.on_read_done(out_.rid, cycle);
    }
  }

  // Write address and data
  if (aw_fire_) {
    const WritePins& p = write_in_;
    check_burst("AW", p.awaddr, p.awlen, p.awsize, p.awburst, p.awlock, p.awcache, p.awprot);
    bool reused = !responses_[p.awid].empty();
    for (const WriteBurst& pending : write_order_) reused = reused || pending.id == p.awid;
    if (p.awid >= config_.id_limit || (config_.unique_ids && reused)) {
      std::snprintf(text, sizeof text, "AWID %u out of range or still outstanding", p.awid);
      fail(text);
    }
    WriteBurst burst;
    burst.id = p.awid;
    burst.addr = p.awaddr;
    burst.len = p.awlen;
    uint64_t end = beat_address(p.awaddr, p.awlen) + config_.beat_bytes;
    burst.resp = pick_responses(true, p.awaddr, end, 1)[0];
    burst.lo = ~0ull;
    burst.hi = 0;
    write_order_.push_back(burst);
    ++write_bursts_;
    if (hooks_.on_write_address) hooks_.on_write_address(p.awaddr, end, p.awid, cycle);
  }
  if (w_fire_) {
    WriteBeat beat;
    std::memcpy(beat.data, write_in_.wdata, sizeof beat.data);
    beat.strb = write_in_.wstrb;
    beat.last = write_in_.wlast;
    write_beats_.push_back(beat);
  }
  drain_write_beats(cycle);

  // Write response
  if (b_fire_ && stray_b_) {
    ++stray_writes_;
  } else if (b_fire_) {
    auto& queue = responses_[out_.bid];
    const WriteBurst& burst = queue.front();
    if (hooks_.on_write_done) {
      WriteDone done{burst.id, burst.addr, burst.lo, burst.hi, burst.resp, cycle};
      hooks_.on_write_done(done);
    }
    queue.pop_front();
    --open_responses_;
  }

  // Outputs for the next cycle
  bool* stall = stall_now_;
  for (int channel = 0; channel < kStallChannels; ++channel) stall[channel] = stalled(channel);
  out_.arready = !stall[kStallAr] && chance(config_.ar_ready);
  if (config_.has_write) {
    out_.awready = !stall[kStallAw] && chance(config_.aw_ready);
    out_.wready = !stall[kStallW] && chance(config_.w_ready);
  }
  if (!out_.rvalid || r_fire_) {
    stray_r_ = false;
    if (stall[kStallR]) {
      out_.rvalid = false;
    } else if (config_.stray_rate > 0 && chance(config_.stray_rate) && choose_stray_read()) {
      out_.arready = false;
    } else {
      choose_read_beat(cycle);
    }
  }
  if (config_.has_write && (!out_.bvalid || b_fire_)) {
    stray_b_ = false;
    if (stall[kStallB]) {
      out_.bvalid = false;
    } else if (config_.stray_rate > 0 && chance(config_.stray_rate) && choose_stray_write()) {
      out_.awready = false;
    } else {
      choose_write_response(cycle);
    }
  }
}
