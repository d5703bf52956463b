// AXI4-Lite register master

#ifndef HGM_AXIL_MASTER_H
#define HGM_AXIL_MASTER_H

#include <cstdint>
#include <functional>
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

class AxiLiteMaster {
 public:
  AxiLiteMaster(std::function<void(const std::string&)> fail, uint64_t seed) : fail_(std::move(fail)), rng_(seed) {}

  void start_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    kind_ = kWrite;
    addr_ = addr;
    data_ = data;
    strb_ = strb;
    aw_done_ = w_done_ = false;
    aw_delay_ = delay();
    w_delay_ = delay();
    done_ = false;
  }

  void start_read(uint32_t addr, bool at_once = false) {
    kind_ = kRead;
    addr_ = addr;
    ar_done_ = false;
    ar_delay_ = at_once ? 0 : delay();
    done_ = false;
  }

  bool busy() const { return kind_ != kIdle; }
  bool done() const { return done_; }
  uint32_t result() const { return result_; }
  uint32_t resp() const { return resp_; }
  const LiteOutputs& outputs() const { return out_; }
  void set_random(bool random) { random_ = random; }

  void reset() {
    kind_ = kIdle;
    out_ = LiteOutputs{};
    done_ = false;
    b_waiting_ = r_waiting_ = false;
    reset_cycles_ = 0;
  }

  // Drive the next cycle's outputs
  void drive(bool in_reset) {
    out_ = LiteOutputs{};
    if (in_reset) return;
    out_.bready = !random_ || chance(0.7);
    out_.rready = !random_ || chance(0.7);
    if (kind_ == kWrite) {
      out_.awvalid = !aw_done_ && aw_delay_ == 0;
      out_.wvalid = !w_done_ && w_delay_ == 0;
      out_.awaddr = addr_;
      out_.wdata = data_;
      out_.wstrb = strb_;
    } else if (kind_ == kRead) {
      out_.arvalid = !ar_done_ && ar_delay_ == 0;
      out_.araddr = addr_;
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
    if ((pins.bvalid && kind_ != kWrite) || (pins.rvalid && kind_ != kRead) ||
        (pins.bvalid && !(aw_done_ && w_done_)) || (pins.rvalid && !ar_done_)) {
      fail_("register port response without a request at cycle " + std::to_string(cycle));
    }
    b_waiting_ = pins.bvalid && !out_.bready;
    r_waiting_ = pins.rvalid && !out_.rready;
    last_ = pins;

    if (kind_ == kWrite) {
      if (out_.awvalid && pins.awready) aw_done_ = true;
      if (out_.wvalid && pins.wready) w_done_ = true;
      if (aw_delay_ > 0) --aw_delay_;
      if (w_delay_ > 0) --w_delay_;
      if (pins.bvalid && out_.bready) {
        resp_ = pins.bresp;
        finish();
      }
    } else if (kind_ == kRead) {
      if (out_.arvalid && pins.arready) ar_done_ = true;
      if (ar_delay_ > 0) --ar_delay_;
      if (pins.rvalid && out_.rready) {
        resp_ = pins.rresp;
        result_ = pins.rdata;
        finish();
      }
    }
  }

 private:
  enum Kind { kIdle, kWrite, kRead };

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned delay() { return random_ ? static_cast<unsigned>(rng_() % 3) : 0; }
  void finish() {
    kind_ = kIdle;
    done_ = true;
  }

  std::function<void(const std::string&)> fail_;
  std::mt19937_64 rng_;
  Kind kind_ = kIdle;
  uint32_t addr_ = 0, data_ = 0, strb_ = 0xF;
  bool aw_done_ = false, w_done_ = false, ar_done_ = false;
  unsigned aw_delay_ = 0, w_delay_ = 0, ar_delay_ = 0;
  bool done_ = false;
  bool random_ = true;
  uint32_t result_ = 0, resp_ = 0;
  LiteOutputs out_;
  LitePins last_;
  bool b_waiting_ = false, r_waiting_ = false;
  unsigned reset_cycles_ = 0;
};

#endif
