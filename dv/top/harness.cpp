// Top-level Verilator harness

#include "harness.h"

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>

#include "Vhgm_top.h"
#include "verilated.h"

namespace {

std::string format_abort(uint64_t total, uint64_t own) {
  char text[100];
  std::snprintf(text, sizeof text, ", abort %" PRIu64 " cycles, %" PRIu64 " without memory waits", total, own);
  return text;
}

int log2_exact(unsigned value) {
  int bits = 0;
  while ((1u << bits) < value) ++bits;
  return bits;
}

uint64_t round_up(uint64_t value, uint64_t align) { return (value + align - 1) / align * align; }

}  // namespace

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t random_fp32(std::mt19937_64& rng, Values values) {
  uint32_t raw = static_cast<uint32_t>(rng());
  uint32_t sign = raw & 0x80000000u;
  uint32_t mantissa = raw & 0x7FFFFFu;
  if (values == Values::kSmall) {
    return float_bits(static_cast<float>(static_cast<int>(rng() % 9) - 4));
  }
  if (values == Values::kSpecial) {
    switch (rng() % 10) {
      case 0:
        return sign | 0x7F800000u;
      case 1:
        return 0x7F800000u | (raw & 0x807FFFFFu) | 1u;
      case 2:
      case 3:
        return sign | mantissa;
      case 4:
        return sign;
      case 5:
        return sign | ((250u + rng() % 4) << 23) | mantissa;
      case 6:
        return sign | ((1u + rng() % 3) << 23) | mantissa;
      default:
        break;
    }
  }
  return sign | ((124u + static_cast<uint32_t>(rng() % 7)) << 23) | mantissa;
}

Harness::Harness(const std::string& test_name, uint64_t seed, int argc, char** argv)
    : name(test_name), rng(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vhgm_top>(context_.get(), "TOP");
  assert_continue_ = context_->commandArgsPlusMatch("hgm_assert_continue")[0] != '\0';

  // Another latency draw for the memory models, with the same test contents
  uint64_t memory_seed = seed;
  const char* reseed = context_->commandArgsPlusMatch("hgm_memory_seed=");
  if (reseed[0] != '\0') {
    memory_seed ^= std::strtoull(reseed + std::strlen("+hgm_memory_seed="), nullptr, 0) * 0x9E3779B97F4A7C15ull;
    std::printf("[%s] memory models reseeded with %s\n", test_name.c_str(), reseed + std::strlen("+hgm_memory_seed="));
  }

  auto fail_hook = [this](const std::string& message) { fail(message); };
  lite_ = std::make_unique<AxiLiteMaster>(fail_hook, seed ^ 0x11);

  // Gather port: table rows only
  PortConfig gather_config;
  gather_config.name = "m_gather";
  gather_config.beat_bytes = 64;
  gather_config.expected_size = 6;
  gather_config.rready_always = true;
  gather_config.max_len = 16;
  gather_config.id_limit = HGM_NUM_TAGS;
  PortHooks gather_hooks;
  gather_hooks.fail = fail_hook;
  gather_hooks.may_read = [this](uint64_t lo, uint64_t hi) { return readable_.covers(lo, hi); };
  gather_hooks.may_write = [](uint64_t) { return false; };
  gather_hooks.on_read_beat = [this](uint64_t addr, uint32_t id, uint8_t resp, uint64_t when) {
    if (on_gather_beat) on_gather_beat(id, addr, resp, when);
    gather_progress(addr, "a gather R beat");
    ++gather_beat_count_;
    if (first_beat_cycle_ == 0) first_beat_cycle_ = when;
    last_beat_cycle_ = when;
    int owner = table_owner_.owner_of(addr);
    if (owner < 0) return;
    QueueSoft& soft = queues_[owner];
    ++soft.beats;
    soft.last_beat_cycle = when;
    soft.wait_at_last_beat = soft.memory_wait;
    size_t slot = (when - window_origin_) / window_cycles;
    if (window_beats_.size() <= slot) window_beats_.resize(slot + 1, std::vector<uint64_t>(16, 0));
    ++window_beats_[slot][owner];
  };
  gather_hooks.on_read_address = [this](uint64_t addr, uint32_t id, uint64_t when) {
    if (on_gather_address) on_gather_address(id, addr, when);
    gather_progress(addr, "a gather AR");
  };
  gather_hooks.on_read_done = [this](uint32_t id, uint64_t when) {
    if (on_gather_done) on_gather_done(id, when);
  };
  gather = std::make_unique<AxiSlave>(gather_config, memory, gather_hooks, memory_seed ^ 0x22);

  // Memory port: descriptors, CSR arrays, output rows and records
  PortConfig mem_config;
  mem_config.name = "m_mem";
  mem_config.beat_bytes = 32;
  mem_config.expected_size = 5;
  mem_config.has_write = true;
  mem_config.unique_ids = false;
  mem_config.write_latency_min = 192;
  mem_config.write_latency_max = 384;
  PortHooks mem_hooks;
  mem_hooks.fail = fail_hook;
  mem_hooks.may_read = gather_hooks.may_read;
  mem_hooks.may_write = [this](uint64_t addr) { return may_write(addr); };
  mem_hooks.on_write_data = [this](uint64_t lo, uint64_t, bool first, uint64_t) {
    auto slot = record_slots_.find(lo);
    if (slot != record_slots_.end()) {
      // Rows of the job, and of the younger job it may have aborted, must have every B back
      Job& owner = jobs_.at(slot->second);
      unsigned pending = 0;
      for (auto& entry : queues_[owner.queue].outstanding) pending += jobs_.at(entry.second).pending_writes;
      owner.pending_at_record_own = static_cast<int>(owner.pending_writes);
      owner.pending_at_record_all = static_cast<int>(pending);
      for (const auto& row : owner.prediction.rows) window_owner_.remove(row.addr);
      return;
    }
    int id = window_owner_.owner_of(lo);
    if (first && id > 0) ++jobs_.at(static_cast<uint64_t>(id)).pending_writes;
  };
  mem_hooks.on_read_address = [this](uint64_t addr, uint32_t id, uint64_t) {
    int owner = read_owner_.owner_of(addr);
    read_owners_[id].push_back(OpenRead{owner, addr});
    if (owner >= 0) ++queues_[owner].mem_open;
    progress(owner, "a ring or CSR read");
  };
  mem_hooks.on_read_done = [this](uint32_t id, uint64_t when) {
    auto& owners = read_owners_[id];
    if (owners.empty()) return;
    OpenRead read = owners.front();
    owners.pop_front();
    if (read.owner < 0) return;
    QueueSoft& soft = queues_[read.owner];
    --soft.mem_open;
    progress(read.owner, "the data of a ring or CSR read");

    // A descriptor read marks the earliest cycle at which its job can fault
    uint64_t ring_bytes = 64ull << soft.ring_log;
    if (read.addr < soft.ring_base || read.addr >= soft.ring_base + ring_bytes) return;
    uint64_t slot = (read.addr - soft.ring_base) / 64;
    for (auto& entry : soft.outstanding) {
      if ((entry.first & ((1u << soft.ring_log) - 1)) != slot) continue;
      Job& job = jobs_.at(entry.second);
      job.desc_cycle = when;
      job.desc_wait = soft.memory_wait;
    }
  };
  mem_hooks.on_write_address = [this](uint64_t addr, uint64_t, uint32_t id, uint64_t) {
    int owner = record_queue(addr);
    int job = window_owner_.owner_of(addr);
    if (owner < 0 && job > 0) owner = static_cast<int>(jobs_.at(static_cast<uint64_t>(job)).queue);
    write_owners_[id].push_back(owner);
    if (owner >= 0) ++queues_[owner].mem_open;
    progress(owner, "an output write");
  };
  mem_hooks.on_write_done = [this](const WriteDone& done) {
    auto& owners = write_owners_[done.id];
    if (!owners.empty()) {
      if (owners.front() >= 0) --queues_[owners.front()].mem_open;
      progress(owners.front(), "a write response");
      owners.pop_front();
    }
    int queue = record_queue(done.lo);
    if (queue >= 0 && record_slots_.count(done.lo)) {
      if (done.hi != done.lo + 16) fail("completion record write does not enable exactly 16 bytes");
      handle_record(static_cast<unsigned>(queue), done.lo, done.cycle);
      return;
    }
    int id = window_owner_.owner_of(done.hi > done.lo ? done.lo : done.addr);
    if (id <= 0) return;
    Job& job = jobs_.at(static_cast<uint64_t>(id));
    if (job.pending_writes > 0) --job.pending_writes;
    if (done.resp != kRespOkay) {
      job.allowed_codes.insert(HGM_FAULT_WRITE_RESP);
      job.may_succeed = false;
    }
  };
  mem_port = std::make_unique<AxiSlave>(mem_config, memory, mem_hooks, memory_seed ^ 0x33);

  // Reset and check the identity registers
  chip_reset(8);
  expect_reg(HGM_ID, 0x48470100u | instance, 0xFFFFFFFFu, "ID after reset");
  uint32_t build = HGM_NUM_QUEUES | (log2_exact(HGM_RB_SLOTS) << 8) | (log2_exact(HGM_NUM_TAGS) << 12) |
                   (log2_exact(HGM_ACC_VECTORS) << 16) | (log2_exact(HGM_CSR_CHUNKS) << 20);
  expect_reg(HGM_BUILD, build, 0xFFFFFFFFu, "BUILD");
}

Harness::~Harness() { top_->final(); }

void Harness::fail(const std::string& message) {
  throw TestFailure(message + " (cycle " + std::to_string(cycle) + ")");
}

void Harness::note(const std::string& message) {
  std::printf("[%s @%" PRIu64 "] %s\n", name.c_str(), cycle, message.c_str());
  std::fflush(stdout);
}

bool Harness::irq() const { return top_->irq; }

bool Harness::gather_ar_waiting() const { return top_->m_gather_arvalid && !gather->outputs().arready; }

int Harness::gather_ar_owner() const {
  return top_->m_gather_arvalid ? table_owner(top_->m_gather_araddr) : -1;
}

int Harness::record_queue(uint64_t addr) const {
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) {
    const QueueSoft& soft = queues_[q];
    if (!soft.configured) continue;
    uint64_t size = 16ull << soft.ring_log;
    if (addr >= soft.cpl_base && addr < soft.cpl_base + size) return static_cast<int>(q);
  }
  return -1;
}

bool Harness::may_write(uint64_t addr) const {
  if (record_slots_.count(addr & ~15ull)) return true;
  int id = window_owner_.owner_of(addr);
  return id > 0;
}

void Harness::drive_inputs() {
  Vhgm_top& t = *top_;
  t.rst_n = rst_n_;
  t.instance_id = instance;

  const LiteOutputs& lite = lite_->outputs();
  t.s_axil_awvalid = lite.awvalid;
  t.s_axil_awaddr = lite.awaddr;
  t.s_axil_awprot = 0;
  t.s_axil_wvalid = lite.wvalid;
  t.s_axil_wdata = lite.wdata;
  t.s_axil_wstrb = lite.wstrb;
  t.s_axil_bready = lite.bready;
  t.s_axil_arvalid = lite.arvalid;
  t.s_axil_araddr = lite.araddr;
  t.s_axil_arprot = 0;
  t.s_axil_rready = lite.rready;

  const SlaveOutputs& g = gather->outputs();
  t.m_gather_arready = g.arready;
  t.m_gather_rvalid = g.rvalid;
  t.m_gather_rid = g.rid;
  for (int i = 0; i < 16; ++i) {
    uint32_t word;
    std::memcpy(&word, g.rdata + 4 * i, 4);
    t.m_gather_rdata[i] = word;
  }
  t.m_gather_rresp = g.rresp;
  t.m_gather_rlast = g.rlast;

  const SlaveOutputs& m = mem_port->outputs();
  t.m_mem_arready = m.arready;
  t.m_mem_awready = m.awready;
  t.m_mem_wready = m.wready;
  t.m_mem_rvalid = m.rvalid;
  t.m_mem_rid = m.rid;
  for (int i = 0; i < 8; ++i) {
    uint32_t word;
    std::memcpy(&word, m.rdata + 4 * i, 4);
    t.m_mem_rdata[i] = word;
  }
  t.m_mem_rresp = m.rresp;
  t.m_mem_rlast = m.rlast;
  t.m_mem_bvalid = m.bvalid;
  t.m_mem_bid = m.bid;
  t.m_mem_bresp = m.bresp;
}

void Harness::sample_outputs() {
  Vhgm_top& t = *top_;
  bool resetting = !rst_n_;

  ReadPins gather_read;
  gather_read.arvalid = t.m_gather_arvalid;
  gather_read.arid = t.m_gather_arid;
  gather_read.araddr = t.m_gather_araddr;
  gather_read.arlen = t.m_gather_arlen;
  gather_read.arsize = t.m_gather_arsize;
  gather_read.arburst = t.m_gather_arburst;
  gather_read.arlock = t.m_gather_arlock;
  gather_read.arcache = t.m_gather_arcache;
  gather_read.arprot = t.m_gather_arprot;
  gather_read.rready = t.m_gather_rready;
  gather->sample(gather_read, WritePins{}, resetting, cycle);

  ReadPins mem_read;
  mem_read.arvalid = t.m_mem_arvalid;
  mem_read.arid = t.m_mem_arid;
  mem_read.araddr = t.m_mem_araddr;
  mem_read.arlen = t.m_mem_arlen;
  mem_read.arsize = t.m_mem_arsize;
  mem_read.arburst = t.m_mem_arburst;
  mem_read.arlock = t.m_mem_arlock;
  mem_read.arcache = t.m_mem_arcache;
  mem_read.arprot = t.m_mem_arprot;
  mem_read.rready = t.m_mem_rready;
  WritePins mem_write;
  mem_write.awvalid = t.m_mem_awvalid;
  mem_write.awid = t.m_mem_awid;
  mem_write.awaddr = t.m_mem_awaddr;
  mem_write.awlen = t.m_mem_awlen;
  mem_write.awsize = t.m_mem_awsize;
  mem_write.awburst = t.m_mem_awburst;
  mem_write.awlock = t.m_mem_awlock;
  mem_write.awcache = t.m_mem_awcache;
  mem_write.awprot = t.m_mem_awprot;
  mem_write.wvalid = t.m_mem_wvalid;
  for (int i = 0; i < 8; ++i) {
    uint32_t word = t.m_mem_wdata[i];
    std::memcpy(mem_write.wdata + 4 * i, &word, 4);
  }
  mem_write.wstrb = t.m_mem_wstrb;
  mem_write.wlast = t.m_mem_wlast;
  mem_write.bready = t.m_mem_bready;
  mem_port->sample(mem_read, mem_write, resetting, cycle);

  LitePins lite;
  lite.awready = t.s_axil_awready;
  lite.wready = t.s_axil_wready;
  lite.bvalid = t.s_axil_bvalid;
  lite.bresp = t.s_axil_bresp;
  lite.arready = t.s_axil_arready;
  lite.rvalid = t.s_axil_rvalid;
  lite.rdata = t.s_axil_rdata;
  lite.rresp = t.s_axil_rresp;
  lite_->sample(lite, resetting, cycle);

  // The memory port holds a request back, which delays every queue behind it
  const SlaveOutputs& mem_out = mem_port->outputs();
  mem_waiting_ = (t.m_mem_awvalid && !mem_out.awready) || (t.m_mem_wvalid && !mem_out.wready) ||
                 (t.m_mem_arvalid && !mem_out.arready);

  // Every valid, ready and irq output is low once reset has been seen on an edge
  if (resetting && reset_cycles_ >= 1) {
    if (t.m_gather_arvalid || t.m_gather_rready || t.m_mem_awvalid || t.m_mem_wvalid || t.m_mem_bready ||
        t.m_mem_arvalid || t.m_mem_rready || t.irq) {
      fail("master port valid, ready or irq high while rst_n is low");
    }
  }

  // R and B are never stalled after the first cycle out of reset
  if (!resetting && reset_cycles_ == 0 && (!t.m_gather_rready || !t.m_mem_rready || !t.m_mem_bready)) {
    fail("RREADY or BREADY low while rst_n is high");
  }
}

void Harness::tick() {
  lite_->drive(!rst_n_);
  drive_inputs();
  top_->eval();
  sample_outputs();

  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle;
  if (context_->gotError() || context_->gotFinish()) {
    // Diagnosis runs may list every failing assertion; the tests never pass this plusarg
    if (!assert_continue_) fail("assertion or $fatal in the design (message above)");
    context_->gotError(false);
    context_->gotFinish(false);
    ++assert_failures_;
  }

  if (rst_n_) {
    reset_cycles_ = 0;
    gather->advance(cycle);
    mem_port->advance(cycle);
    if (gather->reads_outstanding() > HGM_NUM_TAGS || gather->beats_outstanding() > HGM_RB_SLOTS) {
      fail("more gather bursts or beats outstanding than NUM_TAGS or RB_SLOTS");
    }
    for (QueueSoft& soft : queues_) soft.memory_wait += mem_waiting_ || soft.mem_open > 0;
  } else {
    ++reset_cycles_;
  }

  bool level = top_->irq;
  if (level && !last_irq_) irq_rise_cycle = cycle;
  last_irq_ = level;

  // Watchdogs
  if (cycle > cycle_limit) fail("watchdog: cycle limit " + std::to_string(cycle_limit) + " reached");
  bool waiting = false;
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) {
    if (!queues_[q].outstanding.empty() && !queues_[q].faulted) waiting = true;
  }
  if (!waiting) last_progress_ = cycle;
  if (cycle - last_progress_ > stall_limit) {
    fail("watchdog: no completion record for " + std::to_string(stall_limit) + " cycles with jobs outstanding");
  }

  // Check each queue with submitted work
  for (unsigned q = 0; q < HGM_NUM_QUEUES && !diagnosing_; ++q) {
    QueueSoft& soft = queues_[q];
    if (!queue_waiting(q)) {
      soft.progress_cycle = cycle;
      soft.progress_kind = "the start of its wait";
      continue;
    }
    uint64_t gap = cycle - soft.progress_cycle;
    if (gap > longest_gap_) {
      longest_gap_ = gap;
      longest_gap_queue_ = q;
    }
    if (gap > queue_stall_limit) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "watchdog: queue %u made no progress from cycle %" PRIu64 " to cycle %" PRIu64 " with %zu jobs "
                    "outstanding from index %u, counted from %s",
                    q, soft.progress_cycle, cycle, soft.outstanding.size(), soft.head, soft.progress_kind);
      fail(text + queue_registers(q));
    }
  }
}

// A queue is watched while it is enabled, can be granted, and holds a job whose doorbell has been written
bool Harness::queue_waiting(unsigned q) const {
  const QueueSoft& soft = queues_[q];
  if (!rst_n_ || quiesce_ || !soft.enabled || soft.faulted) return false;
  auto oldest = soft.outstanding.find(soft.head);
  return oldest != soft.outstanding.end() && jobs_.at(oldest->second).submitted;
}

// Post the reads beside any access the test has open, and give up if the register port is held too long
std::string Harness::queue_registers(unsigned q) {
  diagnosing_ = true;
  uint64_t tickets[3] = {lite_->post_read(HGM_Q(q, HGM_Q_STATE)), lite_->post_read(HGM_Q(q, HGM_Q_FETCH)),
                         lite_->post_read(HGM_Q(q, HGM_Q_HEAD))};
  uint64_t start = cycle;
  while (!lite_->finished(tickets[2]) && cycle - start < 2000) tick();
  diagnosing_ = false;
  if (!lite_->finished(tickets[2])) return "";
  uint32_t values[3];
  for (int i = 0; i < 3; ++i) values[i] = lite_->take(tickets[i]).data;
  char text[80];
  std::snprintf(text, sizeof text, " (Q_STATE %#x, FETCH %u, HEAD %u)", values[0], values[1] & 0xFFFF,
                values[2] & 0xFFFF);
  return text;
}

void Harness::progress(int q, const char* kind) {
  if (q < 0) return;
  queues_[q].progress_cycle = cycle;
  queues_[q].progress_kind = kind;
}

// Tables may be shared, so a beat counts for every queue with a window over it
void Harness::gather_progress(uint64_t addr, const char* kind) {
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) {
    for (const hgm_model::Window& window : queues_[q].windows) {
      if (!window.valid || window.rows == 0) continue;
      uint64_t row_bytes = static_cast<uint64_t>(window.dim) * hgm_model::element_bytes(window.fmt) +
                           (window.fmt == HGM_FMT_INT8 ? 8 : 0);
      uint64_t lo = window.base & ~63ull;
      uint64_t hi = round_up(window.base + static_cast<uint64_t>(window.rows - 1) * window.stride + row_bytes, 64);
      if (addr >= lo && addr < hi) {
        progress(static_cast<int>(q), kind);
        break;
      }
    }
  }
}

// Follow the test's writes to the registers that decide whether a queue can move
void Harness::snoop_write(uint32_t addr, uint32_t data, uint32_t strb) {
  if (!(strb & 1)) return;
  if (addr == HGM_CTRL) {
    quiesce_ = (data & HGM_CTRL_QUIESCE) != 0;
    return;
  }
  if (addr < HGM_QUEUE_BASE) return;
  uint32_t q = (addr - HGM_QUEUE_BASE) / HGM_QUEUE_STRIDE;
  if (q >= HGM_NUM_QUEUES) return;
  QueueSoft& soft = queues_[q];
  switch ((addr - HGM_QUEUE_BASE) % HGM_QUEUE_STRIDE) {
    case HGM_Q_CTRL:
      soft.enabled = (data & HGM_Q_CTRL_ENABLE) && !(data & HGM_Q_CTRL_RESET);
      break;
    case HGM_Q_WEIGHT:
      soft.weight = std::max<uint32_t>(data & 0xFF, 1);
      break;
    case HGM_Q_QUANTUM:
      soft.quantum = std::max<uint32_t>(data & 0xFF, 1);
      break;
    default:
      break;
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Harness::chip_reset(unsigned cycles, bool read_in_first_cycle) {
  rst_n_ = false;
  gather->reset();
  mem_port->reset();
  lite_->reset();
  for (unsigned i = 0; i < cycles; ++i) tick();

  // Software state returns to reset values; memory contents stay
  for (auto& entry : jobs_) {
    if (!entry.second.done) entry.second.done = true;
  }
  window_owner_.clear();
  record_slots_.clear();
  read_owners_.clear();
  write_owners_.clear();
  mem_waiting_ = false;
  quiesce_ = false;
  for (unsigned q = 0; q < 16; ++q) queues_[q] = QueueSoft{};

  rst_n_ = true;
  if (read_in_first_cycle) {
    lite_->start_read(HGM_ID, true);
    uint64_t start = cycle;
    while (!lite_->done()) {
      tick();
      if (cycle - start > 1000) fail("register read in the first cycle after reset never completed");
    }
    first_cycle_value_ = lite_->result();
  }
  last_progress_ = cycle;
}

uint32_t Harness::read_reg(uint32_t addr, uint32_t* resp) {
  lite_->start_read(addr);
  uint64_t start = cycle;
  while (!lite_->done()) {
    tick();
    if (cycle - start > 2000) fail("register read never completed");
  }
  if (resp) *resp = lite_->resp();
  if (lite_->resp() != kRespOkay) {
    char text[80];
    std::snprintf(text, sizeof text, "register read of %#x answered %u", addr, lite_->resp());
    fail(text);
  }
  return lite_->result();
}

uint32_t Harness::write_reg(uint32_t addr, uint32_t data, uint32_t strb) {
  lite_->start_write(addr, data, strb);
  uint64_t start = cycle;
  while (!lite_->done()) {
    tick();
    if (cycle - start > 2000) fail("register write never completed");
  }
  if (lite_->resp() == kRespOkay) snoop_write(addr, data, strb);
  return lite_->resp();
}

// Post every access at once, so writes and reads overlap, and wait for all responses
void Harness::register_batch(std::vector<RegAccess>& accesses, uint64_t limit) {
  std::vector<uint64_t> tickets;
  for (const RegAccess& access : accesses) {
    tickets.push_back(access.write ? lite_->post_write(access.addr, access.data, access.strb)
                                   : lite_->post_read(access.addr));
  }
  uint64_t start = cycle;
  for (size_t i = 0; i < accesses.size(); ++i) {
    while (!lite_->finished(tickets[i])) {
      tick();
      if (cycle - start > limit) fail("register batch did not complete");
    }
    LiteResult result = lite_->take(tickets[i]);
    accesses[i].resp = result.resp;
    if (accesses[i].write && result.resp == kRespOkay) snoop_write(accesses[i].addr, accesses[i].data, accesses[i].strb);
    if (!accesses[i].write) accesses[i].data = result.data;
  }
}

void Harness::expect_reg(uint32_t addr, uint32_t value, uint32_t mask, const std::string& what) {
  uint32_t got = read_reg(addr);
  if ((got & mask) != (value & mask)) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: register %#x reads %#010x, expected %#010x under mask %#010x",
                  what.c_str(), addr, got, value, mask);
    fail(text);
  }
}

uint64_t Harness::allocate(uint64_t bytes, uint64_t align, uint64_t offset, bool readable) {
  uint64_t addr = round_up(next_free_, align) + offset;
  next_free_ = round_up(addr + bytes, 4096) + 4096;
  if (readable) set_readable(addr, addr + bytes);
  return addr;
}

void Harness::configure_queue(unsigned q, unsigned ring_log, bool enable) {
  QueueSoft& soft = queues_[q];
  soft.ring_log = ring_log;
  soft.ring_base = allocate(64ull << ring_log, 64);
  soft.cpl_base = allocate(16ull << ring_log, 16, 0, false);
  read_owner_.add(soft.ring_base, soft.ring_base + (64ull << ring_log), static_cast<int>(q));
  soft.configured = true;
  soft.tail = soft.head = 0;

  struct {
    uint32_t reg, value;
  } writes[] = {
      {HGM_Q_RING_BASE_LO, static_cast<uint32_t>(soft.ring_base)},
      {HGM_Q_RING_BASE_HI, static_cast<uint32_t>(soft.ring_base >> 32)},
      {HGM_Q_RING_SIZE, ring_log},
      {HGM_Q_CPL_BASE_LO, static_cast<uint32_t>(soft.cpl_base)},
      {HGM_Q_CPL_BASE_HI, static_cast<uint32_t>(soft.cpl_base >> 32)},
      {HGM_Q_INT_ENABLE, HGM_INT_FAULT | HGM_INT_DOORBELL | HGM_INT_RESET_DONE},
  };
  for (const auto& w : writes) {
    if (write_reg(HGM_Q(q, w.reg), w.value) != kRespOkay) fail("queue register write refused");
  }
  for (unsigned w = 0; w < 4; ++w) {
    if (soft.windows[w].valid) write_window_regs(q, w);
  }
  if (enable) enable_queue(q, true);
}

void Harness::enable_queue(unsigned q, bool enable) {
  write_reg(HGM_Q(q, HGM_Q_CTRL), enable ? HGM_Q_CTRL_ENABLE : 0);
}

void Harness::write_window_regs(unsigned q, unsigned w) {
  const hgm_model::Window& window = queues_[q].windows[w];
  uint32_t format = (window.dim & HGM_W_FORMAT_DIM_MASK) | (window.fmt << HGM_W_FORMAT_FMT_SHIFT) |
                    (window.valid ? HGM_W_FORMAT_VALID : 0);
  uint32_t regs[5][2] = {{HGM_W_BASE_LO, static_cast<uint32_t>(window.base)},
                         {HGM_W_BASE_HI, static_cast<uint32_t>(window.base >> 32)},
                         {HGM_W_ROWS, window.rows},
                         {HGM_W_STRIDE, window.stride},
                         {HGM_W_FORMAT, format}};
  for (auto& reg : regs) {
    if (write_reg(HGM_Q(q, HGM_Q_WINDOW(w, reg[0])), reg[1]) != kRespOkay) fail("window register write refused");
  }
}

void Harness::set_window(unsigned q, unsigned w, const hgm_model::Window& window) {
  queues_[q].windows[w] = window;
  if (queues_[q].configured) write_window_regs(q, w);
}

void Harness::set_caps(unsigned q, const hgm_model::Caps& caps) {
  queues_[q].caps = caps;
  write_reg(HGM_Q(q, HGM_Q_CAP_BEATS), caps.beats);
  write_reg(HGM_Q(q, HGM_Q_CAP_SLOTS), caps.slots);
  write_reg(HGM_Q(q, HGM_Q_CAP_ACC), caps.acc);
  write_reg(HGM_Q(q, HGM_Q_CAP_CHUNKS), caps.chunks);
}

uint64_t Harness::make_table(unsigned q, unsigned w, const TableSpec& spec) {
  uint32_t esize = hgm_model::element_bytes(spec.fmt);
  uint32_t row_bytes = spec.dim * esize + (spec.fmt == HGM_FMT_INT8 ? 8 : 0);
  uint32_t stride = static_cast<uint32_t>(round_up(row_bytes, 4)) + spec.pad;
  uint64_t bytes = static_cast<uint64_t>(spec.rows - 1) * stride + row_bytes;
  uint64_t base = allocate(bytes, 4096, spec.offset);

  // Fill rows
  for (uint32_t r = 0; r < spec.rows; ++r) {
    uint64_t row = base + static_cast<uint64_t>(r) * stride;
    for (uint32_t j = 0; j < spec.dim; ++j) {
      uint32_t value = random_fp32(rng, spec.values);
      switch (spec.fmt) {
        case HGM_FMT_FP32:
          memory.write32(row + 4ull * j, value);
          break;
        case HGM_FMT_BF16:
          memory.write16(row + 2ull * j, static_cast<uint16_t>(value >> 16));
          break;
        case HGM_FMT_FP16: {
          uint16_t half = static_cast<uint16_t>(((value >> 16) & 0x8000u) | ((12u + rng() % 7) << 10) | (rng() & 0x3FF));
          if (spec.values == Values::kSpecial) {
            uint32_t pick = rng() % 6;
            if (pick == 0) half = static_cast<uint16_t>((half & 0x83FF) | 0x7C00);
            if (pick == 1) half = static_cast<uint16_t>(half & 0x83FF);
          }
          memory.write16(row + 2ull * j, half);
          break;
        }
        default:
          memory.write8(row + 8 + j, static_cast<uint8_t>(rng()));
          break;
      }
    }
    if (spec.fmt == HGM_FMT_INT8) {
      uint32_t scale = random_fp32(rng, spec.values);
      if (spec.values != Values::kSpecial) scale = (scale & 0x807FFFFFu) | ((118u + rng() % 4) << 23);
      memory.write32(row, scale);
      memory.write32(row + 4, random_fp32(rng, spec.values));
    }
  }
  if (spec.owner >= 0) table_owner_.add(base, base + bytes + 64, spec.owner);

  hgm_model::Window window{base, spec.rows, stride, spec.dim, spec.fmt, true};
  set_window(q, w, window);
  return base;
}

hgm_model::Descriptor Harness::make_descriptor(unsigned q, const CsrSpec& spec) {
  const hgm_model::Window& window = queues_[q].windows[spec.window];
  std::vector<uint32_t> counts(spec.rows);
  for (uint32_t r = 0; r < spec.rows; ++r) {
    if (!spec.row_nnz.empty()) {
      counts[r] = spec.row_nnz[r % spec.row_nnz.size()];
    } else if (std::uniform_real_distribution<double>(0, 1)(rng) < spec.empty_rows) {
      counts[r] = 0;
    } else {
      counts[r] = spec.nnz_min + static_cast<uint32_t>(rng() % (spec.nnz_max - spec.nnz_min + 1));
    }
  }
  uint32_t total = 0;
  for (uint32_t c : counts) total += c;

  // Row pointers, then column and value arrays addressed from nonzero 0
  hgm_model::Descriptor desc{};
  desc.rows = spec.rows;
  desc.rowptr_addr = allocate(4ull * (spec.rows + 1), 4, 4 * (rng() % 16));
  own_reads(q, desc.rowptr_addr, 4ull * (spec.rows + 1));
  uint32_t k = spec.first_offset;
  for (uint32_t r = 0; r <= spec.rows; ++r) {
    memory.write32(desc.rowptr_addr + 4ull * r, k);
    if (r < spec.rows) k += counts[r];
  }
  uint64_t columns = allocate(4ull * total + 4, 4, 4 * (rng() % 16));
  own_reads(q, columns, 4ull * total + 4);
  desc.col_addr = columns - 4ull * spec.first_offset;
  size_t given = 0;
  for (uint32_t i = 0; i < total; ++i) {
    uint32_t column = given < spec.columns.size() ? spec.columns[given++]
                                                  : static_cast<uint32_t>(rng() % window.rows);
    memory.write32(columns + 4ull * i, column);
  }
  bool reads_values = spec.weighted && spec.mode != HGM_MODE_MAX;
  if (reads_values) {
    uint64_t values = allocate(4ull * total + 4, 4, 4 * (rng() % 16));
    own_reads(q, values, 4ull * total + 4);
    desc.val_addr = values - 4ull * spec.first_offset;
    for (uint32_t i = 0; i < total; ++i) memory.write32(values + 4ull * i, random_fp32(rng, spec.weights));
  } else {
    // An address the block was never given, so a read of it fails the test
    desc.val_addr = 0x40ull;
  }

  // Output rows start out as noise
  uint32_t osize = spec.out_bf16 ? 2 : 4;
  uint32_t row_bytes = window.dim * osize;
  desc.out_stride = static_cast<uint32_t>(round_up(row_bytes, 4)) + spec.out_pad;
  uint64_t out_bytes = spec.rows ? static_cast<uint64_t>(spec.rows - 1) * desc.out_stride + row_bytes : 4;
  desc.out_addr = allocate(out_bytes, 64, 4 * (rng() % 16), false);
  for (uint64_t i = 0; i < out_bytes; ++i) memory.write8(desc.out_addr + i, static_cast<uint8_t>(rng()));

  desc.control = spec.mode | (spec.weighted ? HGM_DESC_WEIGHTED : 0) | (spec.out_bf16 ? HGM_DESC_OUT_BF16 : 0) |
                 (spec.window << HGM_DESC_WINDOW_SHIFT) | (static_cast<uint32_t>(spec.tag) << HGM_DESC_TAG_SHIFT);
  return desc;
}

uint64_t Harness::add_job(unsigned q, const hgm_model::Descriptor& desc) {
  QueueSoft& soft = queues_[q];
  if (static_cast<uint16_t>(soft.tail - soft.head) >= (1u << soft.ring_log)) fail("test error: ring full");
  Job job;
  job.id = next_job_++;
  job.queue = q;
  job.index = soft.tail;
  job.desc = desc;

  // Descriptor into its ring slot, record slot cleared
  uint64_t slot = soft.ring_base + 64ull * (job.index & ((1u << soft.ring_log) - 1));
  memory.write32(slot, desc.control);
  memory.write32(slot + 4, desc.rows);
  memory.write64(slot + 8, desc.rowptr_addr);
  memory.write64(slot + 16, desc.col_addr);
  memory.write64(slot + 24, desc.val_addr);
  memory.write64(slot + 32, desc.out_addr);
  memory.write32(slot + 40, desc.out_stride);
  for (int i = 0; i < 5; ++i) memory.write32(slot + 44 + 4 * i, desc.reserved[i]);
  uint64_t record = soft.cpl_base + 16ull * (job.index & ((1u << soft.ring_log) - 1));
  for (int i = 0; i < 16; ++i) memory.write8(record + i, 0);

  predict(job);
  record_slots_[record] = job.id;
  soft.outstanding[job.index] = job.id;
  ++soft.tail;
  uint64_t id = job.id;
  jobs_[id] = std::move(job);
  return id;
}

// Model outcome under the queue's present windows and caps, and the rows the job may write
void Harness::predict(Job& job) {
  QueueSoft& soft = queues_[job.queue];
  for (const auto& row : job.prediction.rows) window_owner_.remove(row.addr);
  const hgm_model::Descriptor& desc = job.desc;
  job.prediction = hgm_model::predict_job(memory, soft.windows, soft.caps, desc, job.index, job.queue, instance);
  job.candidates = hgm_model::fault_candidates(memory, soft.windows, soft.caps, desc);
  job.gather_beats = job.prediction.faulted ? 0 : hgm_model::job_gather_beats(memory, soft.windows, desc);
  if (job.prediction.out_hi <= job.prediction.out_lo) return;

  const hgm_model::Window& window = soft.windows[(desc.control >> HGM_DESC_WINDOW_SHIFT) & 3];
  uint32_t row_bytes = window.dim * ((desc.control & HGM_DESC_OUT_BF16) ? 2 : 4);
  if (job.prediction.rows.empty()) {
    for (uint32_t r = 0; r < desc.rows; ++r) {
      hgm_model::RowWrite row;
      row.addr = desc.out_addr + static_cast<uint64_t>(r) * desc.out_stride;
      job.prediction.rows.push_back(row);
    }
  }
  for (const auto& row : job.prediction.rows) {
    window_owner_.add(row.addr, row.addr + row_bytes, static_cast<int>(job.id));
  }
}

uint64_t Harness::submit(unsigned q, const CsrSpec& spec) {
  uint64_t id = add_job(q, make_descriptor(q, spec));
  ring_doorbell(q);
  return id;
}

void Harness::ring_doorbell(unsigned q) {
  QueueSoft& soft = queues_[q];
  if (write_reg(HGM_Q(q, HGM_Q_DOORBELL), soft.tail) != kRespOkay) fail("doorbell write refused");
  for (auto& entry : soft.outstanding) {
    Job& job = jobs_.at(entry.second);
    if (!job.submitted) {
      job.submitted = true;
      job.submit_cycle = cycle;
    }
  }
}

// Free ring slots as the block sees them. A record is in memory a few cycles before HEAD moves past it, so
// a doorbell that counted records could overrun the ring and be dropped.
unsigned Harness::ring_room(unsigned q) {
  QueueSoft& soft = queues_[q];
  uint16_t head = static_cast<uint16_t>(read_reg(HGM_Q(q, HGM_Q_HEAD)));
  return (1u << soft.ring_log) - static_cast<uint16_t>(soft.tail - head);
}

void Harness::check_job_outputs(Job& job) {
  uint32_t row_index = 0;
  for (const auto& row : job.prediction.rows) {
    for (size_t i = 0; i < row.bytes.size(); ++i) {
      uint8_t got = memory.read8(row.addr + i);
      if (got != row.bytes[i]) {
        uint32_t element = static_cast<uint32_t>(i / ((job.desc.control & HGM_DESC_OUT_BF16) ? 2 : 4));
        const hgm_model::Window& window = queues_[job.queue].windows[(job.desc.control >> HGM_DESC_WINDOW_SHIFT) & 3];
        uint32_t first = memory.read32(job.desc.rowptr_addr + 4ull * row_index);
        uint32_t count = memory.read32(job.desc.rowptr_addr + 4ull * (row_index + 1)) - first;
        size_t wrong = 0, zero = 0;
        for (size_t j = 0; j < row.bytes.size(); ++j) {
          wrong += memory.read8(row.addr + j) != row.bytes[j];
          zero += memory.read8(row.addr + j) == 0;
        }
        char text[400];
        std::snprintf(text, sizeof text,
                      "queue %u job %u (tag %u) row %u element %u byte %zu: wrote %#04x, model %#04x, %zu of %zu "
                      "bytes wrong, %zu zero (control %#x, format %u, dim %u, stride %u, %u rows, this row %u nonzeros from %u)",
                      job.queue, job.index, job.desc.control >> 16, row_index, element, i, got, row.bytes[i], wrong,
                      row.bytes.size(), zero, job.desc.control, window.fmt, window.dim, window.stride, job.desc.rows, count,
                      first);
        fail(text);
      }
    }
    ++row_index;
  }
}

void Harness::handle_record(unsigned q, uint64_t slot_addr, uint64_t when) {
  QueueSoft& soft = queues_[q];
  uint8_t bytes[16];
  memory.read(slot_addr, bytes, 16);
  uint32_t words[4];
  std::memcpy(words, bytes, 16);
  uint16_t index = static_cast<uint16_t>(words[1]);
  char text[240];

  auto found = soft.outstanding.find(index);
  if (!(words[0] & HGM_CPL_VALID) || ((words[1] >> HGM_CPL_QUEUE_SHIFT) & 0xF) != q || found == soft.outstanding.end() ||
      slot_addr != soft.cpl_base + 16ull * (index & ((1u << soft.ring_log) - 1))) {
    std::snprintf(text, sizeof text, "queue %u record %08x %08x %08x %08x at %#" PRIx64 " names no outstanding job",
                  q, words[0], words[1], words[2], words[3], slot_addr);
    fail(text);
  }
  Job& job = jobs_.at(found->second);
  if (index != soft.head) {
    std::snprintf(text, sizeof text, "queue %u record for index %u while index %u is the oldest", q, index, soft.head);
    fail(text);
  }
  if (job.pending_at_record_own != 0) {
    std::snprintf(text, sizeof text, "queue %u index %u record issued with %d output writes still unanswered", q,
                  index, job.pending_at_record_own);
    fail(text);
  }

  uint8_t code = static_cast<uint8_t>(words[0] >> HGM_CPL_CODE_SHIFT);
  job.code = code;
  job.fault_row = words[2];
  job.fault_nnz = words[3];
  job.record_cycle = when;
  job.record_index = ++record_count_;
  job.done = true;
  last_progress_ = when;
  progress(static_cast<int>(q), "a record");
  std::snprintf(text, sizeof text, "queue %u index %u tag %u record %08x %08x %08x %08x", q, index,
                job.desc.control >> 16, words[0], words[1], words[2], words[3]);
  std::string where = text;

  if (code == 0) {
    bool allowed = !job.prediction.faulted && (job.allowed_codes.empty() || job.may_succeed);
    if (!allowed) fail(where + ": completed but a fault was expected");
    if (std::memcmp(bytes, job.prediction.record, 16) != 0) fail(where + ": record differs from the model");
    check_job_outputs(job);
    ++soft.jobs_done;
  } else {
    bool known = false;
    for (const auto& candidate : job.candidates) {
      if (candidate.code == code && candidate.row == words[2] && candidate.nnz == words[3]) known = true;
    }
    bool injected = job.allowed_codes.count(code) != 0;
    if (injected && (code == HGM_FAULT_GATHER_SLVERR || code == HGM_FAULT_GATHER_DECERR)) {
      injected = words[3] == 0 && (words[2] < job.desc.rows);
    }
    if (injected && code == HGM_FAULT_DESC_READ) injected = words[2] == 0 && words[3] == 0;
    if (!known && !injected) fail(where + ": fault not allowed by the model or the injected errors");
    uint32_t tag = code == HGM_FAULT_DESC_READ ? 0 : job.desc.control >> 16;
    if ((words[0] & 0xFFFFu) != tag || ((words[0] >> HGM_CPL_INSTANCE_SHIFT) & 7) != instance) {
      fail(where + ": tag or instance wrong in the fault record");
    }
    if (job.pending_at_record_all != 0) {
      fail(where + ": fault record issued while writes of the aborted jobs were unanswered");
    }
    job.faulted = true;
    soft.faulted = true;
    ++soft.faults;
    if (job.gather_beats != 0 || soft.last_beat_cycle > job.submit_cycle) {
      soft.abort_cycles.push_back(when - soft.last_beat_cycle);
    }
    bool beat_later = soft.last_beat_cycle >= job.desc_cycle;
    uint64_t start = beat_later ? soft.last_beat_cycle : job.desc_cycle;
    uint64_t waited = soft.memory_wait - (beat_later ? soft.wait_at_last_beat : job.desc_wait);
    abort_spans_.push_back(AbortSpan{q, index, when - start, when - start - waited});
    where += format_abort(when - start, when - start - waited);
  }
  if (log_records || code != 0) note(where);
  soft.outstanding.erase(found);
  record_slots_.erase(slot_addr);
  ++soft.head;
}

bool Harness::all_done(int q) const {
  for (unsigned i = 0; i < HGM_NUM_QUEUES; ++i) {
    if (q >= 0 && static_cast<unsigned>(q) != i) continue;
    if (!queues_[i].outstanding.empty() && !queues_[i].faulted) return false;
  }
  return true;
}

void Harness::wait_done(int q, bool poll_head, uint64_t limit) {
  uint64_t start = cycle;
  unsigned next = 0;
  while (!all_done(q)) {
    if (poll_head) {
      // Walk the queues with work and read their head
      for (unsigned i = 0; i < HGM_NUM_QUEUES; ++i) {
        unsigned candidate = (next + i) % HGM_NUM_QUEUES;
        if (!queues_[candidate].outstanding.empty()) {
          read_reg(HGM_Q(candidate, HGM_Q_HEAD));
          next = candidate + 1;
          break;
        }
      }
      run(32);
    } else {
      run(64);
    }
    if (limit && cycle - start > limit) fail("jobs did not finish within " + std::to_string(limit) + " cycles");
  }

  // Head registers agree with the records seen
  run(8);
  for (unsigned i = 0; i < HGM_NUM_QUEUES; ++i) {
    if (q >= 0 && static_cast<unsigned>(q) != i) continue;
    if (!queues_[i].configured) continue;
    expect_reg(HGM_Q(i, HGM_Q_HEAD), queues_[i].head, 0xFFFF, "HEAD of queue " + std::to_string(i));
  }
}

void Harness::wait_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what) {
  uint64_t start = cycle;
  while (!condition()) {
    if (cycle - start > limit) fail("timed out waiting for " + what);
    tick();
  }
}

void Harness::wait_state(unsigned q, uint32_t state, uint64_t limit) {
  uint64_t start = cycle;
  while ((read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK) != state) {
    if (cycle - start > limit) {
      fail("queue " + std::to_string(q) + " did not reach state " + std::to_string(state));
    }
    run(16);
  }
}

void Harness::check_counters(unsigned q) {
  QueueSoft& soft = queues_[q];
  expect_reg(HGM_Q(q, HGM_Q_CNT_JOBS), static_cast<uint32_t>(soft.jobs_done), ~0u, "CNT_JOBS");
  expect_reg(HGM_Q(q, HGM_Q_CNT_FAULTS), static_cast<uint32_t>(soft.faults), ~0u, "CNT_FAULTS");
  expect_reg(HGM_Q(q, HGM_Q_CNT_BEATS), static_cast<uint32_t>(soft.beats), ~0u, "CNT_BEATS");
}

void Harness::resume(unsigned q) {
  queues_[q].faulted = false;
  last_progress_ = cycle;
  write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_FAULT);
  write_reg(HGM_Q(q, HGM_Q_CTRL), HGM_Q_CTRL_ENABLE | HGM_Q_CTRL_RESUME);
}

void Harness::drop_jobs(unsigned q) {
  QueueSoft& soft = queues_[q];
  for (auto& entry : soft.outstanding) {
    Job& job = jobs_.at(entry.second);
    for (const auto& row : job.prediction.rows) window_owner_.remove(row.addr);
    job.done = true;
    uint64_t record = soft.cpl_base + 16ull * (job.index & ((1u << soft.ring_log) - 1));
    record_slots_.erase(record);
  }
  soft.outstanding.clear();
  soft.faulted = false;
  soft.tail = soft.head = 0;
}

void Harness::queue_reset(unsigned q) {
  start_queue_reset(q);
  finish_queue_reset(q);
}

void Harness::start_queue_reset(unsigned q) {
  write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_RESET_DONE);
  write_reg(HGM_Q(q, HGM_Q_CTRL), HGM_Q_CTRL_RESET);
  queues_[q].faulted = true;
}

void Harness::finish_queue_reset(unsigned q, uint64_t limit) {
  uint64_t start = cycle;
  while (!(read_reg(HGM_Q(q, HGM_Q_INT_STATUS)) & HGM_INT_RESET_DONE)) {
    if (cycle - start > limit) fail("queue reset did not finish");
    run(16);
  }
  expect_reg(HGM_Q(q, HGM_Q_STATE), HGM_QSTATE_DISABLED, HGM_Q_STATE_MASK, "state after queue reset");
  expect_reg(HGM_Q(q, HGM_Q_HEAD), 0, 0xFFFF, "HEAD after queue reset");
  expect_reg(HGM_Q(q, HGM_Q_FETCH), 0, 0xFFFF, "FETCH after queue reset");
  expect_reg(HGM_Q(q, HGM_Q_DOORBELL), 0, 0xFFFF, "DOORBELL after queue reset");
  drop_jobs(q);
  write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_RESET_DONE);
}

std::string Harness::latency_summary() const {
  uint64_t count = 0, total = 0, worst = 0;
  for (const auto& entry : jobs_) {
    const Job& job = entry.second;
    if (!job.done || job.record_index == 0 || !job.submitted) continue;
    uint64_t latency = job.record_cycle - job.submit_cycle;
    ++count;
    total += latency;
    worst = std::max(worst, latency);
  }
  char text[240];
  std::snprintf(text, sizeof text, "%" PRIu64 " records, job latency mean %" PRIu64 " max %" PRIu64 " cycles, %" PRIu64
                " gather beats, longest queue progress gap %" PRIu64 " cycles (queue %u)", count,
                count ? total / count : 0, worst, gather_beat_count_, longest_gap_, longest_gap_queue_);
  return text;
}
