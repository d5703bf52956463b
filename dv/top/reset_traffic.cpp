// Chip reset under traffic

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Window;

#ifdef HGM_REDUCED_BUILD
constexpr unsigned kLanes = 4;
#else
constexpr unsigned kLanes = 6;
#endif
constexpr unsigned kJobSet = 2;

struct Shape {
  uint32_t rows, dim, fmt;
};

const Shape kShapes[kLanes] = {
    {600, 256, HGM_FMT_BF16}, {300, 64, HGM_FMT_FP32}, {300, 200, HGM_FMT_INT8}, {200, 700, HGM_FMT_FP16},
#ifndef HGM_REDUCED_BUILD
    {400, 32, HGM_FMT_BF16},  {200, 130, HGM_FMT_FP32},
#endif
};

// A register and its value after reset
struct ResetValue {
  uint32_t addr, value;
  const char* name;
};

class ResetTrafficTest {
 public:
  explicit ResetTrafficTest(Harness& h) : h_(h) {}
  void run();

 private:
  void program();
  void fill(unsigned depth, unsigned first = 0);
  uint64_t add_bad_index(unsigned q);
  uint64_t add_write_error(unsigned q);
  uint64_t add_descriptor_error(unsigned q);
  void add_younger(unsigned q);
  bool aborting(unsigned q);
  void stalls(bool on);
  void wait_for(const std::function<bool()>& condition, uint64_t limit, const std::string& what);
  void reset(const std::string& point, unsigned cycles);
  void expect_reset_values();
  void normal_jobs(int point);
  void expect_old_rings_unchanged();

  Harness& h_;
  Window windows_[kLanes] = {};
  struct OldRing {
    uint64_t base;
    std::vector<uint8_t> bytes;
  };
  std::vector<OldRing> old_rings_;
  uint16_t tag_ = 1;
  unsigned resets_ = 0;
};

// Windows, rings, weights and interrupt enables, at the start and after every chip reset
void ResetTrafficTest::program() {
  for (unsigned q = 0; q < kLanes; ++q) {
    h_.set_window(q, 0, windows_[q]);
    h_.configure_queue(q, 4);
    h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1 + q % 3);
  }
}

// Keep every queue backlogged with ordinary jobs
void ResetTrafficTest::fill(unsigned depth, unsigned first) {
  for (unsigned q = first; q < kLanes; ++q) {
    if (h_.queue(q).faulted) continue;
    top_up_queue(h_, q, depth, [&] {
      CsrSpec spec = csr(3 + h_.rng() % 6, 0, windows_[q].dim > 256 ? 6 : 14, tag_++);
      spec.mode = h_.rng() % 3;
      spec.out_bf16 = h_.rng() % 2;
      spec.empty_rows = 0.1;
      return spec;
    });
  }
}

// Long job with a bad index near its end, so the abort starts with many gathers outstanding
uint64_t ResetTrafficTest::add_bad_index(unsigned q) {
  const Window& window = h_.queue(q).windows[0];
  CsrSpec spec = csr(24, 12, 12, tag_++);
  for (uint32_t i = 0; i < 24 * 12; ++i) spec.columns.push_back(i == 250 ? window.rows : h_.rng() % window.rows);
  uint64_t id = h_.add_job(q, h_.make_descriptor(q, spec));
  add_younger(q);
  return id;
}

// Job whose first output row answers SLVERR, so the abort waits for the B responses of its other rows
uint64_t ResetTrafficTest::add_write_error(unsigned q) {
  hgm_model::Descriptor desc = h_.make_descriptor(q, csr(12, 2, 6, tag_++));
  ErrorRule rule;
  rule.write = true;
  rule.lo = desc.out_addr;
  rule.hi = rule.lo + 4;
  h_.mem_port->rules().push_back(rule);
  uint64_t id = h_.add_job(q, desc);
  h_.job(id).allowed_codes = {HGM_FAULT_WRITE_RESP};
  h_.job(id).may_succeed = false;
  add_younger(q);
  return id;
}

// Job whose descriptor read answers DECERR
uint64_t ResetTrafficTest::add_descriptor_error(unsigned q) {
  QueueSoft& soft = h_.queue(q);
  ErrorRule rule;
  rule.lo = soft.ring_base + 64ull * (soft.tail & ((1u << soft.ring_log) - 1));
  rule.hi = rule.lo + 64;
  rule.resp = kRespDecerr;
  h_.mem_port->rules().push_back(rule);
  uint64_t id = h_.add_job(q, h_.make_descriptor(q, csr(4, 1, 6, tag_++)));
  h_.job(id).allowed_codes = {HGM_FAULT_DESC_READ};
  h_.job(id).may_succeed = false;
  add_younger(q);
  return id;
}

// Clean job behind a faulting one, so the abort holds both job slots of the queue
void ResetTrafficTest::add_younger(unsigned q) {
  h_.add_job(q, h_.make_descriptor(q, csr(4, 1, 8, tag_++)));
  h_.ring_doorbell(q);
}

bool ResetTrafficTest::aborting(unsigned q) {
  return (h_.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK) == HGM_QSTATE_ABORTING;
}

// Stall bursts on the gather R channel and the memory R and B channels
void ResetTrafficTest::stalls(bool on) {
  for (AxiSlave* port : {h_.gather.get(), h_.mem_port.get()}) {
    PortConfig& config = port->config();
    config.stall_mask = (1u << kStallR) | (1u << kStallB);
    config.stall_rate = on ? 0.01 : 0.0;
    config.stall_min = 16;
    config.stall_max = 200;
  }
}

void ResetTrafficTest::wait_for(const std::function<bool()>& condition, uint64_t limit, const std::string& what) {
  uint64_t start = h_.cycle;
  while (!condition()) {
    if (h_.cycle - start > limit) h_.fail("the run never reached the reset point: " + what);
    h_.tick();
  }
}

// Chip reset with the ports' state noted, and the old completion rings kept for the check after it
void ResetTrafficTest::reset(const std::string& point, unsigned cycles) {
  h_.note(format("reset %u (%s): rst_n low for %u cycles with %zu gather bursts (%" PRIu64 " beats), %zu memory "
                 "reads and %zu writes outstanding",
                 resets_, point.c_str(), cycles, h_.gather->reads_outstanding(), h_.gather->beats_outstanding(),
                 h_.mem_port->reads_outstanding(), h_.mem_port->writes_outstanding()));
  old_rings_.clear();
  for (unsigned q = 0; q < kLanes; ++q) {
    const QueueSoft& soft = h_.queue(q);
    OldRing ring{soft.cpl_base, std::vector<uint8_t>(16u << soft.ring_log)};
    h_.memory.read(ring.base, ring.bytes.data(), ring.bytes.size());
    old_rings_.push_back(ring);
  }
  h_.gather->rules().clear();
  h_.mem_port->rules().clear();
  h_.chip_reset(cycles, resets_ % 2 == 0);
  if (resets_ % 2 == 0 && h_.first_cycle_read() != (0x48470100u | h_.instance)) {
    h_.fail(format("ID read in the first cycle after reset returned %#x", h_.first_cycle_read()));
  }
  ++resets_;
  expect_reset_values();
}

// Every register of the queues that ran, and the global ones, at their reset values
void ResetTrafficTest::expect_reset_values() {
  const ResetValue globals[] = {{HGM_CTRL, 0, "CTRL"},
                                {HGM_STATUS, HGM_STATUS_IDLE, "STATUS"},
                                {HGM_ERR_STATUS, 0, "ERR_STATUS"},
                                {HGM_IRQ_SUMMARY, 0, "IRQ_SUMMARY"}};
  for (const ResetValue& reg : globals) h_.expect_reg(reg.addr, reg.value, ~0u, std::string(reg.name) + " after reset");
  const ResetValue queue[] = {
      {HGM_Q_RING_BASE_LO, 0, "RING_BASE_LO"}, {HGM_Q_RING_SIZE, 0, "RING_SIZE"},
      {HGM_Q_CPL_BASE_LO, 0, "CPL_BASE_LO"},   {HGM_Q_DOORBELL, 0, "DOORBELL"},
      {HGM_Q_HEAD, 0, "HEAD"},                 {HGM_Q_FETCH, 0, "FETCH"},
      {HGM_Q_CTRL, 0, "Q_CTRL"},               {HGM_Q_STATE, HGM_Q_STATE_IDLE, "Q_STATE"},
      {HGM_Q_WEIGHT, 1, "WEIGHT"},             {HGM_Q_QUANTUM, 8, "QUANTUM"},
      {HGM_Q_CAP_BEATS, 0xFFFF, "CAP_BEATS"},  {HGM_Q_CAP_CHUNKS, 0xFFFF, "CAP_CHUNKS"},
      {HGM_Q_INT_STATUS, 0, "INT_STATUS"},     {HGM_Q_INT_ENABLE, 0, "INT_ENABLE"},
      {HGM_Q_FAULT_CODE, 0, "FAULT_CODE"},     {HGM_Q_FAULT_ROW, 0, "FAULT_ROW"},
      {HGM_Q_FAULT_NNZ, 0, "FAULT_NNZ"},       {HGM_Q_CNT_JOBS, 0, "CNT_JOBS"},
      {HGM_Q_CNT_BEATS, 0, "CNT_BEATS"},       {HGM_Q_CNT_FAULTS, 0, "CNT_FAULTS"},
      {HGM_Q_WINDOW(0, HGM_W_FORMAT), 0, "W_FORMAT"}};
  for (unsigned q = 0; q < kLanes; ++q) {
    for (const ResetValue& reg : queue) {
      h_.expect_reg(HGM_Q(q, reg.addr), reg.value, ~0u, format("queue %u %s after reset", q, reg.name));
    }
  }
  if (h_.irq()) h_.fail("irq high after reset");
}

// A fixed job set on every queue after the reset: outputs, records, counters, and nothing left open
void ResetTrafficTest::normal_jobs(int point) {
  PortConfig gather = h_.gather->config();
  PortConfig mem = h_.mem_port->config();
  fast_memory(h_);
  program();
  for (unsigned q = 0; q < kLanes; ++q) {
    for (unsigned j = 0; j < kJobSet; ++j) {
      CsrSpec spec = csr(2 + j * 3, 1, 8, static_cast<uint16_t>(0x8000 | (point << 8) | (q << 4) | j));
      spec.mode = (q + j) % 3;
      spec.out_bf16 = (q + j) % 2;
      h_.add_job(q, h_.make_descriptor(q, spec));
    }
    h_.ring_doorbell(q);
  }
  h_.wait_done(-1, true, 200000);
  for (unsigned q = 0; q < kLanes; ++q) {
    h_.check_counters(q);
    if (h_.queue(q).jobs_done != kJobSet) {
      h_.fail(format("queue %u completed %" PRIu64 " jobs after the reset, expected %u", q, h_.queue(q).jobs_done,
                     kJobSet));
    }
    h_.expect_reg(HGM_Q(q, HGM_Q_STATE), HGM_QSTATE_ACTIVE | HGM_Q_STATE_IDLE, ~0u, "Q_STATE after the job set");
    h_.expect_reg(HGM_Q(q, HGM_Q_INT_STATUS), 0, HGM_INT_FAULT | HGM_INT_DOORBELL | HGM_INT_RESET_DONE,
                  "INT_STATUS after the job set");
  }
  h_.expect_reg(HGM_STATUS, HGM_STATUS_IDLE, ~0u, "STATUS after the job set");
  h_.expect_reg(HGM_ERR_STATUS, 0, ~0u, "ERR_STATUS after the job set");
  if (h_.gather->reads_outstanding() || h_.mem_port->reads_outstanding() || h_.mem_port->writes_outstanding() ||
      !h_.mem_port->write_channel_clear()) {
    h_.fail("a transaction is still open after the job set");
  }
  expect_old_rings_unchanged();
  h_.gather->config() = gather;
  h_.mem_port->config() = mem;
  h_.note(format("reset %u: %u queues ran %u jobs each after it; outputs, records and counters match the model",
                 resets_ - 1, kLanes, kJobSet));
}

// No record of a job from before the reset was written after it
void ResetTrafficTest::expect_old_rings_unchanged() {
  for (const OldRing& ring : old_rings_) {
    std::vector<uint8_t> now(ring.bytes.size());
    h_.memory.read(ring.base, now.data(), now.size());
    if (now != ring.bytes) {
      h_.fail(format("completion ring at %#" PRIx64 " from before the reset changed after it", ring.base));
    }
  }
}

void ResetTrafficTest::run() {
  h_.log_records = false;
  h_.gather->config().read_latency_min = 100;
  h_.gather->config().read_latency_max = 500;
  h_.mem_port->config().read_latency_min = 40;
  h_.mem_port->config().read_latency_max = 200;
  h_.mem_port->config().write_latency_min = 100;
  h_.mem_port->config().write_latency_max = 300;
  for (unsigned q = 0; q < kLanes; ++q) {
    h_.make_table(q, 0, table(kShapes[q].rows, kShapes[q].dim, kShapes[q].fmt, Values::kNormal, static_cast<int>(q)));
    windows_[q] = h_.queue(q).windows[0];
  }
  program();
  int point = 0;

  // Bursts outstanding on both ports, reset for one cycle
  fill(4);
  wait_for([&] {
    return h_.gather->reads_outstanding() >= 24 && h_.mem_port->reads_outstanding() >= 2 &&
           h_.mem_port->writes_outstanding() >= 2;
  }, 40000, "bursts outstanding on both ports");
  reset("bursts on both ports", 1);
  normal_jobs(point++);

  // Two aborts draining: a bad index with gathers outstanding, and a write error waiting for B responses
  fill(3);
  h_.run(800);
  uint64_t index_job = add_bad_index(0);
  add_write_error(1);
  wait_for([&] { return h_.job(index_job).done || aborting(0); }, 100000, "queue 0 aborting");
  if (h_.job(index_job).done) h_.fail("the bad-index abort ended before the reset point");
  uint64_t beats = h_.gather->beats_outstanding();
  if (beats == 0) h_.fail("no gather beats outstanding while queue 0 aborts");
  bool both = aborting(1);
  reset(both ? "queues 0 and 1 aborting" : "queue 0 aborting", 3);
  normal_jobs(point++);

  // A queue quiescing with jobs dispatched, reset before QUIESCED
  fill(4);
  h_.run(1500);
  h_.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);
  h_.run(200);
  if (h_.read_reg(HGM_STATUS) & HGM_STATUS_QUIESCED) h_.fail("QUIESCED already set at the reset point");
  reset("quiesce in progress", 1);
  normal_jobs(point++);

  // A queue reset draining under traffic. Gather IDs are freed as their last
  // beats land, so start the reset while a burst of queue 3's table is still out.
  fill(4);
  h_.run(1200);
  std::map<uint32_t, bool> queue3_reads;
  const uint64_t table_lo = windows_[3].base;
  const uint64_t table_hi = table_lo + uint64_t(windows_[3].rows) * windows_[3].stride;
  h_.on_gather_address = [&](uint32_t id, uint64_t addr, uint64_t) {
    queue3_reads[id] = addr >= table_lo && addr < table_hi;
  };
  h_.on_gather_done = [&](uint32_t id, uint64_t) { queue3_reads.erase(id); };
  wait_for([&] {
    for (const auto& read : queue3_reads) {
      if (read.second) return true;
    }
    return false;
  }, 40000, "a gather burst of queue 3 outstanding");
  h_.on_gather_address = nullptr;
  h_.on_gather_done = nullptr;
  h_.write_reg(HGM_Q(3, HGM_Q_CTRL), HGM_Q_CTRL_RESET);
  h_.queue(3).faulted = true;
  h_.run(30);
  if (h_.read_reg(HGM_Q(3, HGM_Q_INT_STATUS)) & HGM_INT_RESET_DONE) h_.fail("queue reset done before the reset point");
  reset("queue 3 resetting", 4);
  normal_jobs(point++);

  // A fault record written and its B not yet back
  fill(3);
  h_.run(1000);
  uint64_t record_job = add_bad_index(1);
  wait_for([&] { return h_.job(record_job).pending_at_record_own >= 0; }, 200000, "fault record W sent");
  if (h_.job(record_job).done) h_.fail("the fault record's B came back before the reset point");
  reset("fault record B outstanding", 2);
  normal_jobs(point++);

  // Completion records in flight on every queue
  fill(4);
  wait_for([&] { return h_.records_seen() > 0 && h_.mem_port->writes_outstanding() >= 4; }, 100000,
           "output and record writes outstanding");
  reset("writes in flight", 8);
  normal_jobs(point++);

  // Three aborts at once under R and B stalls, reset 200 cycles into the first
  fill(3);
  stalls(true);
  h_.run(1000);
  uint64_t jobs[3] = {add_bad_index(0), add_write_error(1), add_descriptor_error(2)};
  wait_for([&] { return aborting(0) || aborting(1) || aborting(2); }, 100000, "an abort under stalls");
  h_.run(200);
  unsigned count = 0;
  for (unsigned q = 0; q < 3; ++q) count += !h_.job(jobs[q]).done && aborting(q);
  reset(format("%u of 3 queues aborting under stalls", count), 2);
  stalls(false);
  normal_jobs(point++);

  // The younger job of queue 0 aborting while the older one runs on, reset at several points of the abort.
  // Queue 0 has no other job, so the older job is dispatched first and the younger one right behind it
  const struct {
    bool descriptor;
    uint64_t delay;
  } younger_cases[] = {{true, 0}, {true, 34}, {true, 68}, {true, 136}, {false, 85}};
  for (const auto& younger_case : younger_cases) {
    fill(2, 1);
    h_.run(500);
    const Window& window = h_.queue(0).windows[0];
    uint64_t older = h_.add_job(0, h_.make_descriptor(0, csr(24, 12, 12, tag_++)));
    CsrSpec bad = csr(3, 3, 3, tag_++);
    for (uint32_t i = 0; i < 9; ++i) bad.columns.push_back(i == 0 ? window.rows : h_.rng() % window.rows);
    hgm_model::Descriptor desc = h_.make_descriptor(0, bad);
    if (younger_case.descriptor) desc.control |= HGM_DESC_MODE_MASK;
    uint64_t younger = h_.add_job(0, desc);
    h_.ring_doorbell(0);
    wait_for([&] { return h_.job(younger).done || aborting(0); }, 100000, "queue 0 aborting its younger job");
    h_.run(younger_case.delay);
    if (h_.job(younger).done || h_.job(older).done) {
      h_.fail("the younger job's abort ended or the older job finished before the reset point");
    }
    reset(format("younger job aborting on a bad %s for %" PRIu64 " cycles, older job running",
                 younger_case.descriptor ? "descriptor" : "index", younger_case.delay), 1);
    normal_jobs(point++);
  }

  h_.note(format("%u chip resets under traffic, each followed by a clean job set", resets_));
}

}  // namespace

void test_reset_traffic(Harness& h) {
  ResetTrafficTest test(h);
  test.run();
}

