// AXI4 memory model port

#ifndef HGM_AXI_SLAVE_H
#define HGM_AXI_SLAVE_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "sparse_memory.h"

enum : uint8_t { kRespOkay = 0, kRespExokay = 1, kRespSlverr = 2, kRespDecerr = 3 };

enum StallChannel { kStallAr, kStallR, kStallAw, kStallW, kStallB, kStallChannels };

// Error injection: hit `count` transactions (negative for all) whose byte range meets [lo, hi),
// after skipping `skip` of them. `beat` selects the beat that carries the error: -1 every beat,
// -2 the last, otherwise its index (clipped to the last).
struct ErrorRule {
  bool write = false;
  uint64_t lo = 0;
  uint64_t hi = ~0ull;
  uint8_t resp = kRespSlverr;
  int beat = -1;
  int skip = 0;
  int count = 1;
  int hits = 0;
  int owner = -1;  // queue the rule was set for, so a reset can remove it
};

struct PortConfig {
  std::string name;
  unsigned beat_bytes = 64;
  unsigned expected_size = 6;
  bool has_write = false;
  unsigned read_latency_min = 192;
  unsigned read_latency_max = 384;
  unsigned write_latency_min = 20;
  unsigned write_latency_max = 80;

  // Quick reads: this share of read bursts takes quick_latency_min to quick_latency_max cycles instead, so that
  // an ID can land and be issued again while the other bursts are still on their way
  double quick_share = 0.0;
  unsigned quick_latency_min = 2;
  unsigned quick_latency_max = 6;
  double ar_ready = 0.8;
  double aw_ready = 0.8;
  double w_ready = 0.8;
  double r_gap = 0.05;
  double b_gap = 0.2;
  double interleave = 0.5;
  bool rready_always = false;
  bool unique_ids = true;     // an ID is never reused while outstanding
  uint32_t max_len = 255;     // largest AxLEN allowed
  uint32_t id_limit = 256;    // IDs must be below this
  uint32_t cache = 0x2;

  // Stall bursts: each cycle a channel that is not stalled starts a stall of stall_min to stall_max cycles
  // with this chance. Ready is held low on AR, AW and W, and no R beat or B response is offered
  double stall_rate = 0.0;
  unsigned stall_min = 16;
  unsigned stall_max = 64;
  unsigned stall_mask = (1u << kStallChannels) - 1;  // channels that take stall bursts, one bit per StallChannel

  // Stray responses: the chance each cycle of an R beat (and a B response) with an ID below stray_id_limit
  // that is not outstanding. ARREADY and AWREADY are held low in that cycle, so no request with that ID can
  // be accepted alongside it
  double stray_rate = 0.0;
  uint32_t stray_id_limit = 256;
};

struct ReadPins {
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0;
  bool rready = false;
};

struct WritePins {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0;
  bool wvalid = false;
  uint8_t wdata[64] = {};
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

struct SlaveOutputs {
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  uint8_t rdata[64] = {};
  uint8_t rresp = 0;
  bool rlast = false;
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint8_t bresp = 0;
};

// Stall bursts of one channel. A burst is felt in the cycles in which the block waits on it: a request held
// on AR, AW or W, a read outstanding on R, or a write with every W beat sent on B
struct StallStats {
  uint64_t bursts = 0;
  uint64_t cycles = 0;
  uint64_t felt = 0;
  uint64_t longest_felt = 0;
  uint64_t run = 0;
  uint64_t flowing = 0;   // AR handshakes in an R stall, W handshakes in a B stall
  uint64_t patterns = 0;  // R or B stalls felt for 128 cycles or more with at least 4 such handshakes
  bool counted = false;
};

// A finished write, reported when its B is accepted
struct WriteDone {
  uint32_t id;
  uint64_t addr;
  uint64_t lo;
  uint64_t hi;
  uint8_t resp;
  uint64_t cycle;
};

struct PortHooks {
  std::function<void(const std::string&)> fail;
  std::function<bool(uint64_t, uint64_t)> may_read;
  std::function<bool(uint64_t)> may_write;
  std::function<void(uint64_t addr, uint32_t id, uint8_t resp, uint64_t cycle)> on_read_beat;
  std::function<void(uint64_t lo, uint64_t hi, bool first, uint64_t cycle)> on_write_data;
  std::function<void(uint64_t addr, uint64_t end, uint32_t id, uint64_t cycle)> on_write_address;
  std::function<void(const WriteDone&)> on_write_done;
  std::function<void(uint64_t addr, uint32_t id, uint64_t cycle)> on_read_address;
  std::function<void(uint32_t id, uint64_t cycle)> on_read_done;
};

class AxiSlave {
 public:
  AxiSlave(const PortConfig& config, SparseMemory& memory, PortHooks hooks, uint64_t seed);

  void sample(const ReadPins& read, const WritePins& write, bool in_reset, uint64_t cycle);
  void advance(uint64_t cycle);
  void reset();

  const SlaveOutputs& outputs() const { return out_; }
  PortConfig& config() { return config_; }
  std::vector<ErrorRule>& rules() { return rules_; }

  uint64_t read_beats() const { return read_beats_; }
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t quick_bursts() const { return quick_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t stray_reads() const { return stray_reads_; }
  uint64_t stray_writes() const { return stray_writes_; }
  size_t reads_outstanding() const;
  uint64_t beats_outstanding() const;
  size_t writes_outstanding() const;
  bool write_channel_clear() const { return write_order_.empty() && write_beats_.empty(); }
  const StallStats& stall_stats(int channel) const { return stall_stats_[channel]; }

 private:
  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t len;
    uint32_t next = 0;
    uint64_t ready_cycle;
    std::vector<uint8_t> resp;
  };
  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t len;
    uint32_t received = 0;
    uint8_t resp;
    uint64_t ready_cycle = 0;
    uint64_t lo, hi;
  };
  struct WriteBeat {
    uint8_t data[64];
    uint64_t strb;
    bool last;
  };

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint64_t latency(unsigned lo, unsigned hi) { return std::uniform_int_distribution<unsigned>(lo, hi)(rng_); }
  std::vector<uint8_t> pick_responses(bool write, uint64_t lo, uint64_t hi, uint32_t beats);
  void check_burst(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                   uint32_t lock, uint32_t cache, uint32_t prot);
  void drain_write_beats(uint64_t cycle);
  void choose_read_beat(uint64_t cycle);
  void choose_write_response(uint64_t cycle);
  void fail(const std::string& message) { hooks_.fail(config_.name + ": " + message); }
  uint64_t beat_address(uint64_t addr, uint32_t index) const;
  bool stalled(int channel);
  bool read_outstanding(uint32_t id) const;
  bool write_outstanding(uint32_t id) const;
  bool choose_stray_read();
  bool choose_stray_write();

  PortConfig config_;
  SparseMemory& memory_;
  PortHooks hooks_;
  std::mt19937_64 rng_;
  std::vector<ErrorRule> rules_;
  SlaveOutputs out_;

  // Handshakes seen in the cycle being sampled
  bool ar_fire_ = false, r_fire_ = false, aw_fire_ = false, w_fire_ = false, b_fire_ = false;
  ReadPins read_in_;
  WritePins write_in_;
  ReadPins last_read_;
  WritePins last_write_;
  bool ar_waiting_ = false, aw_waiting_ = false, w_waiting_ = false;
  unsigned reset_cycles_ = 0;

  std::map<uint32_t, std::deque<ReadBurst>> reads_;
  uint32_t current_read_id_ = ~0u;
  std::deque<WriteBurst> write_order_;
  std::deque<WriteBeat> write_beats_;
  std::map<uint32_t, std::deque<WriteBurst>> responses_;

  void count_stall(int channel, bool stalled, bool waiting, bool flowing);

  unsigned stall_left_[kStallChannels] = {};
  bool stall_now_[kStallChannels] = {};
  StallStats stall_stats_[kStallChannels];
  bool stray_r_ = false, stray_b_ = false;
  uint64_t stray_reads_ = 0, stray_writes_ = 0;

  size_t open_reads_ = 0;
  size_t open_responses_ = 0;
  uint64_t read_beats_ = 0;
  uint64_t read_bursts_ = 0;
  uint64_t quick_bursts_ = 0;
  uint64_t write_bursts_ = 0;
};

#endif
