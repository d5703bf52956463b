// AXI4-Lite register master

#ifndef HGM_AXIL_MASTER_H
#define HGM_AXIL_MASTER_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>

struct LitePins {
  bool awready = false, wready = false, bvalid = false, arready = false, rvalid = false;
  uint32_t bresp = 0, rdata = 0, rresp = 0;
};

struct LiteOutputs {
  bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
  uint32_t awaddr = 0, wdata = 0, wstrb = 0, araddr = 0;
};

// Stalls the master adds on top of its random delays, in cycles
struct LiteStalls {
  unsigned aw_lag = 0;  // AW offered this long after the write reaches the head of the AW channel
  unsigned w_lag = 0;   // W offered this long after the write reaches the head of the W channel
  unsigned ar_lag = 0;  // AR offered this long after the read reaches the head of the AR channel
  unsigned b_hold = 0;  // BREADY low for this long once a write has sent AW and W
  unsigned r_hold = 0;  // RREADY low for this long once a read has sent AR
};

enum LiteChannel { kLiteAw, kLiteW, kLiteAr, kLiteB, kLiteR, kLiteChannels };

// Random stalls: each transfer on a channel of the mask gets an extra lag of min to max cycles with this chance.
// On B and R the lag holds READY low once the request has been sent
struct LiteBursts {
  double rate = 0.0;
  unsigned min = 16;
  unsigned max = 64;
  unsigned mask = (1u << kLiteChannels) - 1;
};

struct LiteStallStats {
  uint64_t lags = 0;
  uint64_t longest = 0;  // longest lag on AW, W and AR, longest response held by the block on B and R
};

struct LiteResult {
  uint32_t data = 0;
  uint32_t resp = 0;
};

// Writes and reads queue up and overlap. Responses of each kind return in request order
class AxiLiteMaster {
 public:
  AxiLiteMaster(std::function<void(const std::string&)> fail, uint64_t seed) : fail_(std::move(fail)), rng_(seed) {}

  uint64_t post_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    Op op;
    op.ticket = ++next_ticket_;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.aw_delay = delay() + stalls_.aw_lag;
    op.w_delay = delay() + stalls_.w_lag;
    op.aw_delay += burst(kLiteAw);
    op.w_delay += burst(kLiteW);
    writes_.push_back(op);
    return op.ticket;
  }

  uint64_t post_read(uint32_t addr, bool at_once = false) {
    Op op;
    op.ticket = ++next_ticket_;
    op.addr = addr;
    op.ar_delay = at_once ? 0 : delay() + stalls_.ar_lag;
    if (!at_once) op.ar_delay += burst(kLiteAr);
    reads_.push_back(op);
    return op.ticket;
  }

  bool finished(uint64_t ticket) const { return results_.count(ticket) != 0; }

  LiteResult take(uint64_t ticket) {
    LiteResult result = results_.at(ticket);
    results_.erase(ticket);
    return result;
  }

  // One transfer at a time
  void start_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    results_.erase(current_);
    current_ = post_write(addr, data, strb);
  }

  void start_read(uint32_t addr, bool at_once = false) {
    results_.erase(current_);
    current_ = post_read(addr, at_once);
  }

  bool busy() const { return !writes_.empty() || !reads_.empty(); }
  bool done() const { return finished(current_); }
  uint32_t result() const { return finished(current_) ? results_.at(current_).data : 0; }
  uint32_t resp() const { return finished(current_) ? results_.at(current_).resp : 0; }
  const LiteOutputs& outputs() const { return out_; }
  void set_random(bool random) { random_ = random; }
  void set_stalls(const LiteStalls& stalls) { stalls_ = stalls; }
  void set_bursts(const LiteBursts& bursts) { bursts_ = bursts; }
  const LiteStallStats& stall_stats(int channel) const { return stall_stats_[channel]; }

  void reset() {
    writes_.clear();
    reads_.clear();
    results_.clear();
    out_ = LiteOutputs{};
    b_waiting_ = r_waiting_ = false;
    b_hold_left_ = r_hold_left_ = 0;
    b_held_ = r_held_ = 0;
    reset_cycles_ = 0;
  }

  // Drive the next cycle's outputs
  void drive(bool in_reset) {
    out_ = LiteOutputs{};
    if (in_reset) return;
    out_.bready = b_hold_left_ == 0 && (!random_ || chance(0.7));
    out_.rready = r_hold_left_ == 0 && (!random_ || chance(0.7));
    if (Op* op = head(writes_, &Op::aw_done)) {
      out_.awvalid = op->aw_delay == 0;
      out_.awaddr = op->addr;
    }
    if (Op* op = head(writes_, &Op::w_done)) {
      out_.wvalid = op->w_delay == 0;
      out_.wdata = op->data;
      out_.wstrb = op->strb;
    }
    if (Op* op = head(reads_, &Op::ar_done)) {
      out_.arvalid = op->ar_delay == 0;
      out_.araddr = op->addr;
    }
  }

  // Observe the slave in the cycle just driven
  void sample(const LitePins& pins, bool in_reset, uint64_t cycle) {
    if (in_reset) {
      if (++reset_cycles_ > 1 && (pins.awready || pins.wready || pins.arready || pins.bvalid || pins.rvalid)) {
        fail_("register port ready or valid high while rst_n is low at cycle " + std::to_string(cycle));
      }
      b_waiting_ = r_waiting_ = false;
      return;
    }
    reset_cycles_ = 0;
    if ((b_waiting_ && (!pins.bvalid || pins.bresp != last_.bresp)) ||
        (r_waiting_ && (!pins.rvalid || pins.rdata != last_.rdata || pins.rresp != last_.rresp))) {
      fail_("register port response dropped or changed before ready at cycle " + std::to_string(cycle));
    }
    bool write_answerable = !writes_.empty() && writes_.front().aw_done && writes_.front().w_done;
    bool read_answerable = !reads_.empty() && reads_.front().ar_done;
    if ((pins.bvalid && !write_answerable) || (pins.rvalid && !read_answerable)) {
      fail_("register port response without a request at cycle " + std::to_string(cycle));
    }
    b_waiting_ = pins.bvalid && !out_.bready;
    r_waiting_ = pins.rvalid && !out_.rready;
    b_held_ = b_waiting_ ? b_held_ + 1 : 0;
    r_held_ = r_waiting_ ? r_held_ + 1 : 0;
    stall_stats_[kLiteB].longest = std::max(stall_stats_[kLiteB].longest, b_held_);
    stall_stats_[kLiteR].longest = std::max(stall_stats_[kLiteR].longest, r_held_);
    last_ = pins;
    if (b_hold_left_ > 0) --b_hold_left_;
    if (r_hold_left_ > 0) --r_hold_left_;

    // Address and data handshakes, and delays of the transfers at the head of each channel
    if (Op* op = head(writes_, &Op::aw_done)) {
      if (out_.awvalid && pins.awready) {
        op->aw_done = true;
        if (op->w_done) b_hold_left_ = stalls_.b_hold + burst(kLiteB);
      }
      if (op->aw_delay > 0) --op->aw_delay;
    }
    if (Op* op = head(writes_, &Op::w_done)) {
      if (out_.wvalid && pins.wready) {
        op->w_done = true;
        if (op->aw_done) b_hold_left_ = stalls_.b_hold + burst(kLiteB);
      }
      if (op->w_delay > 0) --op->w_delay;
    }
    if (Op* op = head(reads_, &Op::ar_done)) {
      if (out_.arvalid && pins.arready) {
        op->ar_done = true;
        r_hold_left_ = stalls_.r_hold + burst(kLiteR);
      }
      if (op->ar_delay > 0) --op->ar_delay;
    }

    // Responses
    if (pins.bvalid && out_.bready) {
      results_[writes_.front().ticket] = LiteResult{0, pins.bresp};
      writes_.pop_front();
    }
    if (pins.rvalid && out_.rready) {
      results_[reads_.front().ticket] = LiteResult{pins.rdata, pins.rresp};
      reads_.pop_front();
    }
  }

 private:
  struct Op {
    uint64_t ticket = 0;
    uint32_t addr = 0, data = 0, strb = 0xF;
    bool aw_done = false, w_done = false, ar_done = false;
    unsigned aw_delay = 0, w_delay = 0, ar_delay = 0;
  };

  static Op* head(std::deque<Op>& ops, bool Op::*done) {
    for (Op& op : ops) {
      if (!(op.*done)) return &op;
    }
    return nullptr;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned delay() { return random_ ? static_cast<unsigned>(rng_() % 3) : 0; }

  // Draw a stall only when bursts are on, so runs without them keep their random sequence
  unsigned burst(int channel) {
    if (bursts_.rate <= 0 || !((bursts_.mask >> channel) & 1) || !chance(bursts_.rate)) return 0;
    unsigned lag = bursts_.min + static_cast<unsigned>(rng_() % (bursts_.max - bursts_.min + 1));
    LiteStallStats& stats = stall_stats_[channel];
    ++stats.lags;
    if (channel != kLiteB && channel != kLiteR) stats.longest = std::max<uint64_t>(stats.longest, lag);
    return lag;
  }

  std::function<void(const std::string&)> fail_;
  std::mt19937_64 rng_;
  std::deque<Op> writes_;
  std::deque<Op> reads_;
  std::map<uint64_t, LiteResult> results_;
  uint64_t next_ticket_ = 0;
  uint64_t current_ = 0;
  bool random_ = true;
  LiteStalls stalls_;
  LiteBursts bursts_;
  LiteStallStats stall_stats_[kLiteChannels];
  uint64_t b_held_ = 0, r_held_ = 0;
  LiteOutputs out_;
  LitePins last_;
  bool b_waiting_ = false, r_waiting_ = false;
  unsigned b_hold_left_ = 0, r_hold_left_ = 0;
  unsigned reset_cycles_ = 0;
};

#endif
