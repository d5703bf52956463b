// CSR streamer stress tests

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Caps;
using hgm_model::Descriptor;
using hgm_model::Window;

// The reduced build has 16 gather IDs, so its memory latency is kept short to leave the long rows bound by the
// accumulate loop rather than by IDs. The first lag job has 516 rows, so that its last rows and the first rows
// of the job behind it agree in their low 8 bits
#ifdef HGM_REDUCED_BUILD
constexpr uint32_t kLagRows[2] = {516, 2000};
constexpr uint32_t kFirstLongMax = 200;
constexpr uint32_t kLagLongMax = 130;
constexpr unsigned kLatency[2] = {20, 120};
constexpr uint64_t kChurnCycles = 300000;
#else
constexpr uint32_t kLagRows[2] = {516, 400};
constexpr uint32_t kFirstLongMax = 130;
constexpr uint32_t kLagLongMax = 130;
constexpr unsigned kLatency[2] = {60, 400};
constexpr uint64_t kChurnCycles = 150000;
#endif
constexpr uint32_t kFaultRows = 300;
constexpr uint32_t kLongMin = 100;

// One stream of the job gets every long row, the other three none or one nonzero a row
struct LagJob {
  uint32_t rows = 300;
  unsigned lane = 0;
  uint32_t long_min = kLongMin;
  uint32_t long_max = kLagLongMax;
  unsigned window = 0;
  uint32_t mode = HGM_MODE_SUM;
  bool out_bf16 = false;
  uint16_t tag = 0;
};

// Nonzero index k of the given row and position, as the column array numbers it
uint32_t nonzero_index(const CsrSpec& spec, uint32_t row, uint32_t position) {
  uint32_t k = spec.first_offset;
  for (uint32_t r = 0; r < row; ++r) k += spec.row_nnz[r];
  return k + position;
}

CsrSpec lag_spec(Harness& h, unsigned q, const LagJob& job) {
  const Window& window = h.queue(q).windows[job.window];
  CsrSpec spec;
  spec.rows = job.rows;
  spec.window = job.window;
  spec.mode = job.mode;
  spec.out_bf16 = job.out_bf16;
  spec.tag = job.tag;
  spec.first_offset = static_cast<uint32_t>(h.rng() % 4096);
  for (uint32_t r = 0; r < job.rows; ++r) {
    uint32_t span = job.long_max - job.long_min + 1;
    uint32_t count = r % 4 == job.lane ? job.long_min + static_cast<uint32_t>(h.rng() % span)
                                       : static_cast<uint32_t>(h.rng() % 2);
    spec.row_nnz.push_back(count);
    for (uint32_t i = 0; i < count; ++i) spec.columns.push_back(static_cast<uint32_t>(h.rng() % window.rows));
  }
  return spec;
}

// Last row of the job that falls on its long stream
uint32_t last_long_row(const LagJob& job) { return (job.rows - 1 - job.lane) / 4 * 4 + job.lane; }

uint64_t total_nonzeros(const CsrSpec& spec) {
  uint64_t total = 0;
  for (uint32_t count : spec.row_nnz) total += count;
  return total;
}

// Write rowptr[row + 1] one below rowptr[row], so the walker faults at that row
void lower_rowptr(Harness& h, const Descriptor& desc, uint32_t row) {
  uint32_t value = h.memory.read32(desc.rowptr_addr + 4ull * row);
  uint32_t first = h.memory.read32(desc.rowptr_addr);
  if (value <= first) h.fail("test error: no nonzero before the row whose pointer is lowered");
  h.memory.write32(desc.rowptr_addr + 4ull * (row + 1), value - 1);
}

void lag_memory(Harness& h) {
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.read_latency_min = kLatency[0];
    c.read_latency_max = kLatency[1];
    c.write_latency_min = kLatency[0] / 2;
    c.write_latency_max = kLatency[1] / 2;
    c.interleave = 0.6;
  }
}

// Window 0 holds one-beat FP32 rows, window 1 BF16 rows of two or three beats
void lag_tables(Harness& h, unsigned q) {
  h.make_table(q, 0, table(1024, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
  h.make_table(q, 1, table(512, 48, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
  h.configure_queue(q, 4);
}

CsrSpec short_spec(Harness& h, uint16_t tag) {
  CsrSpec spec = csr(1 + static_cast<uint32_t>(h.rng() % 6), 0, 6, tag);
  spec.window = static_cast<uint32_t>(h.rng() % 2);
  spec.empty_rows = 0.2;
  return spec;
}

uint64_t add_lag_job(Harness& h, unsigned q, const LagJob& job) {
  CsrSpec spec = lag_spec(h, q, job);
  uint64_t id = h.add_job(q, h.make_descriptor(q, spec));
  h.note(format("queue %u index %u: %u rows, long rows on stream %u, %" PRIu64 " nonzeros, %" PRIu64 " gather beats", q,
                h.job(id).index, job.rows, job.lane, total_nonzeros(spec), h.job(id).gather_beats));
  return id;
}

// Nothing open at either memory port once every queue is idle
void expect_ports_idle(Harness& h) {
  h.run(64);
  size_t gather = h.gather->reads_outstanding();
  size_t reads = h.mem_port->reads_outstanding();
  size_t writes = h.mem_port->writes_outstanding();
  if (gather || reads || writes) {
    h.fail(format("idle with %zu gather reads, %zu memory reads and %zu writes outstanding", gather, reads, writes));
  }
}

void note_latency(Harness& h, const char* what, uint64_t id) {
  const Job& job = h.job(id);
  h.note(format("%s (queue %u index %u) took %" PRIu64 " cycles from its doorbell", what, job.queue, job.index,
                job.record_cycle - job.submit_cycle));
}

// Report each queue's gather beats every 25,000 cycles
class Report {
 public:
  explicit Report(Harness& h) : h_(h), next_(h.cycle + 25000) {}
  void update();

 private:
  Harness& h_;
  uint64_t next_;
};

void Report::update() {
  if (h_.cycle < next_) return;
  next_ = h_.cycle + 25000;
  std::string beats;
  for (unsigned q = 0; q < queues(); ++q) {
    if (h_.queue(q).configured) beats += format(" %" PRIu64, h_.queue(q).beats);
  }
  h_.note(format("%" PRIu64 " records, gather beats by queue:", h_.records_seen()) + beats);
}

// Keep the other queues busy with short jobs until the condition holds
void run_until(Harness& h, unsigned first_busy, unsigned last_busy, const std::function<bool()>& condition,
               uint64_t limit, const std::string& what, uint16_t& tag) {
  uint64_t start = h.cycle;
  Report report(h);
  while (!condition()) {
    report.update();
    for (unsigned q = first_busy; q <= last_busy; ++q) {
      if (!h.queue(q).faulted) top_up_queue(h, q, 3, [&] { return short_spec(h, tag++); });
    }
    h.run(200);
    if (h.cycle - start > limit) h.fail("timed out waiting for " + what);
  }
}

// Short jobs on four queues at the smallest caps, with random faults and queue resets
enum class Fault { kNone, kIndex, kRowptr, kMode, kWindow, kGather };

struct ChurnQueue {
  uint32_t normal_rows[3] = {};
  uint32_t max_beats = 0;
  uint32_t max_acc = 0;
  std::vector<uint64_t> jobs;
  uint64_t fault_job = 0;
  uint64_t faults_seen = 0;
};

class ShortChurn {
 public:
  explicit ShortChurn(Harness& h) : h_(h) {}
  void run();

 private:
  uint32_t pick(uint32_t lo, uint32_t hi) { return lo + static_cast<uint32_t>(h_.rng() % (hi - lo + 1)); }
  bool chance(unsigned percent) { return h_.rng() % 100 < percent; }
  bool fault_pending(const ChurnQueue& queue) const {
    return queue.fault_job != 0 && !h_.job(queue.fault_job).done;
  }

  void setup(unsigned q);
  void add_job(unsigned q, Fault fault);
  void top_up(unsigned q);
  void handle_fault(unsigned q);
  void reset_queue(unsigned q);
  void remove_rules(unsigned q);
  void progress();

  Harness& h_;
  unsigned count_ = 0;
  ChurnQueue queues_[4];
  uint64_t jobs_ = 0, empty_jobs_ = 0, injected_ = 0, faults_ = 0, resets_ = 0;
};

void ShortChurn::setup(unsigned q) {
  ChurnQueue& queue = queues_[q];
  const uint32_t formats[3] = {HGM_FMT_FP32, HGM_FMT_BF16, HGM_FMT_INT8};
  for (unsigned w = 0; w < 3; ++w) {
    TableSpec spec = table(256, pick(4, 96), formats[w], Values::kNormal, static_cast<int>(q));
    spec.pad = 4 * pick(0, 2);
    spec.offset = 4 * pick(0, 1023);
    h_.make_table(q, w, spec);

    // The last row takes injected gather errors, with a guard so no other burst meets it
    const Window& window = h_.queue(q).windows[w];
    uint32_t row_bytes = spec.dim * hgm_model::element_bytes(spec.fmt) + (spec.fmt == HGM_FMT_INT8 ? 8 : 0);
    uint32_t guard = (row_bytes + 64 + window.stride - 1) / window.stride;
    queue.normal_rows[w] = spec.rows - 1 - guard;
    queue.max_beats = std::max(queue.max_beats, hgm_model::max_request_beats(window));
    queue.max_acc = std::max(queue.max_acc, hgm_model::max_acc_vectors(window));
  }
  h_.configure_queue(q, 4);
  h_.write_reg(HGM_Q(q, HGM_Q_QUANTUM), pick(1, 16));
  h_.set_caps(q, Caps{queue.max_beats + pick(0, 2), queue.max_beats + pick(0, 2), queue.max_acc, 2});
  const Caps& caps = h_.queue(q).caps;
  h_.note(format("queue %u: caps %u/%u/%u/%u, dimensions %u, %u and %u", q, caps.beats, caps.slots, caps.acc,
                 caps.chunks, h_.queue(q).windows[0].dim, h_.queue(q).windows[1].dim, h_.queue(q).windows[2].dim));
}

void ShortChurn::add_job(unsigned q, Fault fault) {
  ChurnQueue& queue = queues_[q];
  unsigned window = pick(0, 2);
  const Window& win = h_.queue(q).windows[window];

  // One to three rows, or none, with empty rows. A fault gets the rows and nonzeros it needs
  bool needs_nonzero = fault == Fault::kIndex || fault == Fault::kGather || fault == Fault::kRowptr;
  CsrSpec spec;
  spec.rows = fault == Fault::kRowptr ? 3 : (chance(8) && !needs_nonzero ? 0 : pick(1, 3));
  spec.window = window;
  spec.mode = pick(0, 2);
  spec.weighted = chance(75);
  spec.out_bf16 = chance(40);
  spec.first_offset = chance(20) ? pick(1, 5000) : 0;
  spec.tag = static_cast<uint16_t>(h_.rng());
  uint32_t total = 0;
  for (uint32_t r = 0; r < spec.rows; ++r) {
    uint32_t count = chance(25) && !(needs_nonzero && r == 0) ? 0 : pick(1, 4);
    spec.row_nnz.push_back(count);
    total += count;
  }
  for (uint32_t i = 0; i < total; ++i) spec.columns.push_back(pick(0, queue.normal_rows[window] - 1));
  if (fault == Fault::kIndex) spec.columns[h_.rng() % total] = win.rows + (chance(50) ? 0 : pick(1, 1000));
  if (fault == Fault::kGather) spec.columns[h_.rng() % total] = win.rows - 1;

  Descriptor desc = h_.make_descriptor(q, spec);
  uint8_t injected = 0;
  switch (fault) {
    case Fault::kNone:
    case Fault::kIndex:
      break;
    case Fault::kRowptr:
      lower_rowptr(h_, desc, 1);
      break;
    case Fault::kMode:
      desc.control |= HGM_DESC_MODE_MASK;
      break;
    case Fault::kWindow:
      desc.control = (desc.control & ~(HGM_DESC_WINDOW_MASK << HGM_DESC_WINDOW_SHIFT)) | (3u << HGM_DESC_WINDOW_SHIFT);
      break;
    case Fault::kGather: {
      ErrorRule rule;
      rule.owner = static_cast<int>(q);
      rule.resp = chance(50) ? kRespSlverr : kRespDecerr;
      rule.lo = win.base + static_cast<uint64_t>(win.rows - 1) * win.stride;
      rule.hi = rule.lo + 8;
      const int beats[4] = {0, 1, -2, -1};
      rule.beat = beats[h_.rng() % 4];
      h_.gather->rules().push_back(rule);
      injected = rule.resp == kRespSlverr ? HGM_FAULT_GATHER_SLVERR : HGM_FAULT_GATHER_DECERR;
      break;
    }
  }

  uint64_t id = h_.add_job(q, desc);
  Job& job = h_.job(id);
  if (injected) {
    job.allowed_codes = {injected};
    job.may_succeed = false;
  }
  if (fault != Fault::kNone) {
    if (!injected && !job.prediction.faulted) h_.fail("test error: the model predicts no fault for an injected one");
    const char* names[] = {"", "bad index", "row pointer order", "bad mode", "bad window", "gather error"};
    h_.note(format("queue %u index %u: %s (window %u, %u rows)", q, job.index, names[static_cast<int>(fault)], window,
                   spec.rows));
    queue.fault_job = id;
    ++injected_;
  }
  queue.jobs.push_back(id);
  ++jobs_;
  if (spec.rows == 0) ++empty_jobs_;
}

void ShortChurn::top_up(unsigned q) {
  ChurnQueue& queue = queues_[q];
  if (h_.queue(q).faulted) return;
  unsigned count = std::min(pick(1, 6), h_.ring_room(q));
  for (unsigned i = 0; i < count; ++i) {
    Fault fault = Fault::kNone;
    if (!fault_pending(queue) && chance(12)) fault = static_cast<Fault>(pick(1, 5));
    add_job(q, fault);
  }
  if (count) h_.ring_doorbell(q);
}

// Check each new fault record against the fault registers, then resume
void ShortChurn::handle_fault(unsigned q) {
  ChurnQueue& queue = queues_[q];
  QueueSoft& soft = h_.queue(q);
  if (!soft.faulted || soft.faults == queue.faults_seen) return;
  uint64_t faulted = 0;
  for (auto it = queue.jobs.rbegin(); it != queue.jobs.rend() && !faulted; ++it) {
    if (h_.job(*it).faulted) faulted = *it;
  }
  if (!faulted) h_.fail("test error: fault record not found");
  expect_fault(h_, q, faulted, 0);
  queue.faults_seen = soft.faults;
  if (queue.fault_job == faulted) queue.fault_job = 0;
  ++faults_;
  h_.resume(q);
}

void ShortChurn::remove_rules(unsigned q) {
  auto& rules = h_.gather->rules();
  rules.erase(std::remove_if(rules.begin(), rules.end(),
                             [&](const ErrorRule& rule) { return rule.owner == static_cast<int>(q); }),
              rules.end());
}

void ShortChurn::reset_queue(unsigned q) {
  ChurnQueue& queue = queues_[q];
  if (h_.queue(q).outstanding.empty()) return;
  h_.note(format("queue reset of queue %u with %zu jobs outstanding", q, h_.queue(q).outstanding.size()));
  h_.queue_reset(q);

  // A fault record may land before the reset takes over, so its cause is cleared too
  h_.write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_FAULT);
  remove_rules(q);
  queue.fault_job = 0;
  queue.faults_seen = h_.queue(q).faults;
  h_.enable_queue(q, true);
  ++resets_;
}

void ShortChurn::progress() {
  uint64_t done = 0;
  for (unsigned q = 0; q < count_; ++q) done += h_.queue(q).jobs_done;
  h_.note(format("%" PRIu64 " jobs submitted (%" PRIu64 " empty, %" PRIu64 " with a fault), %" PRIu64
                 " completed, %" PRIu64 " fault records, %" PRIu64 " queue resets, %" PRIu64 " gather beats",
                 jobs_, empty_jobs_, injected_, done, faults_, resets_, h_.gather_beats_total()));
}

void ShortChurn::run() {
  h_.log_records = false;
  lag_memory(h_);
  count_ = std::min(4u, queues());
  for (unsigned q = 0; q < count_; ++q) setup(q);

  // Traffic with faults and resets
  uint64_t start = h_.cycle;
  uint64_t next_report = start + 20000;
  while (h_.cycle < start + kChurnCycles) {
    for (unsigned q = 0; q < count_; ++q) {
      handle_fault(q);
      top_up(q);
    }
    if (pick(0, 999) < 6) reset_queue(pick(0, count_ - 1));
    if (h_.cycle >= next_report) {
      progress();
      next_report += 20000;
    }
    h_.run(pick(50, 300));
  }

  // Drain, resuming after each fault
  h_.note("traffic stopped; draining");
  uint64_t drain_start = h_.cycle;
  for (;;) {
    bool busy = !h_.all_done();
    for (unsigned q = 0; q < count_; ++q) {
      handle_fault(q);
      busy = busy || h_.queue(q).faulted;
    }
    if (!busy) break;
    if (h_.cycle - drain_start > 400000) h_.fail("jobs stopped draining");
    h_.run(256);
  }
  h_.wait_done();
  for (unsigned q = 0; q < count_; ++q) h_.check_counters(q);
  expect_ports_idle(h_);
  progress();
  if (faults_ == 0 || resets_ == 0) h_.fail("the run saw no fault or no queue reset");
}

}  // namespace

// One stream far behind the other three, with the next job queued behind it and a short third job
void test_stream_lag(Harness& h) {
  lag_memory(h);
  h.stall_limit = 400000;
  lag_tables(h, 0);
  lag_tables(h, 1);
  uint16_t tag = 1000;

  LagJob first;
  first.rows = kLagRows[0];
  first.lane = 0;
  first.long_max = kFirstLongMax;
  first.tag = 1;
  LagJob second;
  second.rows = kLagRows[1];
  second.lane = 3;
  second.window = 1;
  second.mode = HGM_MODE_MEAN;
  second.out_bf16 = true;
  second.long_max = kLongMin + 50;
  second.tag = 2;
  uint64_t older = add_lag_job(h, 0, first);
  uint64_t younger = add_lag_job(h, 0, second);
  uint64_t last = h.add_job(0, h.make_descriptor(0, csr(5, 0, 3, 3)));
  h.ring_doorbell(0);

  run_until(h, 1, 1, [&] { return h.job(last).done; }, 2000000, "the three jobs of queue 0", tag);
  note_latency(h, "first lag job", older);
  note_latency(h, "second lag job", younger);
  h.wait_done(-1, true, 200000);
  h.check_counters(0);
  h.check_counters(1);
  expect_ports_idle(h);
  h.note(format("queue 1 completed %" PRIu64 " short jobs alongside", h.queue(1).jobs_done));
}

// Faults on four queues at once: a bad index or a decreasing row pointer early in the younger job while the
// older job's long rows run, and the same two faults in the older job's last rows
void test_stream_lag_faults(Harness& h) {
  lag_memory(h);
  h.stall_limit = 400000;
  const unsigned lag_queues = 4;
  const unsigned busy = std::min(lag_queues + 2, queues());
  for (unsigned q = 0; q < busy; ++q) lag_tables(h, q);
  uint16_t tag = 1000;

  struct Round {
    bool younger_faults;
    bool bad_index;
    uint64_t older, younger, third, faulty;
    uint32_t fault_row, fault_nnz;
    uint64_t aborting = 0;
    bool resumed = false;
  };
  std::vector<Round> rounds;
  for (unsigned q = 0; q < lag_queues; ++q) {
    Round round{};
    round.younger_faults = q < 2;
    round.bad_index = q % 2 == 0;
    // The older job keeps its long rows off streams 0 and 1, where the younger job's first rows go
    LagJob older_job;
    older_job.rows = kFaultRows + static_cast<uint32_t>(h.rng() % 40);
    older_job.lane = static_cast<unsigned>(round.younger_faults ? 2 + h.rng() % 2 : h.rng() % 4);
    older_job.tag = static_cast<uint16_t>(10 * q);
    LagJob younger_job = older_job;
    younger_job.rows = kFaultRows + static_cast<uint32_t>(h.rng() % 40);
    younger_job.lane = round.bad_index ? 1 : 3;
    younger_job.tag = static_cast<uint16_t>(10 * q + 1);

    // The younger job faults on the first nonzero of its long row 1, or on the pointer after a one-nonzero
    // row 0, so the walker meets the fault as soon as it starts the job. The older job faults in its last rows
    CsrSpec older_spec = lag_spec(h, q, older_job);
    CsrSpec younger_spec = lag_spec(h, q, younger_job);
    if (younger_spec.row_nnz[0] == 0) {
      younger_spec.row_nnz[0] = 1;
      younger_spec.columns.insert(younger_spec.columns.begin(), static_cast<uint32_t>(h.rng() % 1024));
    }
    CsrSpec& faulty_spec = round.younger_faults ? younger_spec : older_spec;
    round.fault_row = round.younger_faults ? 1 : last_long_row(older_job) - (round.bad_index ? 0 : 1);
    if (round.bad_index) {
      uint32_t position = round.younger_faults ? 0 : faulty_spec.row_nnz[round.fault_row] / 2;
      round.fault_nnz = nonzero_index(faulty_spec, round.fault_row, position);
      faulty_spec.columns[round.fault_nnz - faulty_spec.first_offset] = h.queue(q).windows[0].rows;
    }
    Descriptor older_desc = h.make_descriptor(q, older_spec);
    Descriptor younger_desc = h.make_descriptor(q, younger_spec);
    if (!round.bad_index) lower_rowptr(h, round.younger_faults ? younger_desc : older_desc, round.fault_row);
    round.older = h.add_job(q, older_desc);
    round.younger = h.add_job(q, younger_desc);
    round.third = h.add_job(q, h.make_descriptor(q, csr(4, 0, 3, static_cast<uint16_t>(10 * q + 2))));
    round.faulty = round.younger_faults ? round.younger : round.older;
    h.ring_doorbell(q);
    h.note(format("queue %u: %s at row %u of the %s job (%u and %u rows, long rows on streams %u and %u)", q,
                  round.bad_index ? "bad index" : "decreasing row pointer", round.fault_row,
                  round.younger_faults ? "younger" : "older", older_job.rows, younger_job.rows, older_job.lane,
                  younger_job.lane));
    rounds.push_back(round);
  }

  // Watch every queue: the state while the older job runs, the record, then resume
  uint64_t start = h.cycle;
  Report report(h);
  for (;;) {
    report.update();
    bool finished = true;
    for (unsigned q = 0; q < lag_queues; ++q) {
      Round& round = rounds[q];
      if (round.younger_faults && round.aborting == 0 &&
          (h.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK) == HGM_QSTATE_ABORTING) {
        round.aborting = h.cycle;
        if (h.job(round.older).done) {
          h.fail(format("queue %u: the older job completed before the younger job began to abort", q));
        }
        h.note(format("queue %u is ABORTING while the older job runs", q));
      }
      if (!round.resumed && h.job(round.faulty).done) {
        const Job& record = expect_fault(h, q, round.faulty,
                                         round.bad_index ? HGM_FAULT_INDEX_RANGE : HGM_FAULT_ROWPTR_ORDER);
        uint32_t expected_nnz = round.bad_index ? round.fault_nnz : 0;
        if (record.fault_row != round.fault_row || record.fault_nnz != expected_nnz) {
          h.fail(format("queue %u: fault record names row %u nonzero %u, expected row %u nonzero %u", q,
                        record.fault_row, record.fault_nnz, round.fault_row, expected_nnz));
        }
        if (round.younger_faults) {
          const Job& older = h.job(round.older);
          if (round.aborting == 0) h.fail(format("queue %u: ABORTING was never seen before the record", q));
          if (!older.done || older.faulted) h.fail(format("queue %u: the older job did not complete first", q));
          h.note(format("queue %u: ABORTING %" PRIu64 " cycles before the older job's record", q,
                        older.record_cycle - round.aborting));
        } else if (h.job(round.younger).done) {
          h.fail(format("queue %u: the aborted younger job got a record", q));
        }
        if (h.job(round.third).done) h.fail(format("queue %u: the third job ran before resume", q));
        h.resume(q);
        round.resumed = true;
      }
      finished = finished && round.resumed && h.job(round.third).done;
    }
    if (finished) break;
    for (unsigned q = lag_queues; q < busy; ++q) top_up_queue(h, q, 3, [&] { return short_spec(h, tag++); });
    h.run(200);
    if (h.cycle - start > 2000000) h.fail("timed out waiting for the fault rounds");
  }
  for (unsigned q = 2; q < lag_queues; ++q) note_latency(h, "younger job after resume", rounds[q].younger);
  h.wait_done(-1, true, 200000);
  for (unsigned q = 0; q < busy; ++q) h.check_counters(q);
  expect_ports_idle(h);
}

// Queue reset in the middle of a lag job, and again in the middle of the next one, while three queues run
void test_stream_lag_reset(Harness& h) {
  lag_memory(h);
  h.stall_limit = 400000;
  const unsigned count = std::min(4u, queues());
  for (unsigned q = 0; q < count; ++q) lag_tables(h, q);
  uint16_t tag = 1000;

  // Queue 1 lags on its own stream throughout
  LagJob other;
  other.rows = kFaultRows;
  other.lane = 1;
  other.tag = 500;
  add_lag_job(h, 1, other);
  other.lane = 2;
  other.tag = 501;
  add_lag_job(h, 1, other);
  h.ring_doorbell(1);

  for (int round = 0; round < 2; ++round) {
    LagJob older_job;
    older_job.rows = kFaultRows + static_cast<uint32_t>(h.rng() % 40);
    older_job.lane = round == 0 ? 0 : 3;
    older_job.tag = static_cast<uint16_t>(10 * round);
    LagJob younger_job = older_job;
    younger_job.lane = round == 0 ? 2 : 1;
    younger_job.tag = static_cast<uint16_t>(10 * round + 1);
    uint64_t older = add_lag_job(h, 0, older_job);
    uint64_t younger = add_lag_job(h, 0, younger_job);
    h.ring_doorbell(0);

    // Round 0 resets in the older job, round 1 in the younger one once the older has completed
    uint64_t target = round == 0 ? older : younger;
    uint64_t beats = h.job(target).gather_beats * (round == 0 ? 6 : 4) / 10;
    uint64_t base = h.queue(0).beats;
    if (round == 1) base += h.job(older).gather_beats;
    auto reached = [&] { return (round == 0 || h.job(older).done) && h.queue(0).beats >= base + beats; };
    run_until(h, 2, count - 1, reached, 1000000, "the reset point", tag);
    if (h.job(target).done) h.fail("the job completed before the queue reset");
    h.note(format("round %d: queue reset with %" PRIu64 " of %" PRIu64 " gather beats of index %u returned, %zu "
                  "gather bursts outstanding", round, h.queue(0).beats - base, h.job(target).gather_beats,
                  h.job(target).index, h.gather->reads_outstanding()));
    h.start_queue_reset(0);
    uint64_t start = h.cycle;
    h.finish_queue_reset(0);
    h.note(format("queue reset took %" PRIu64 " cycles", h.cycle - start));
    h.enable_queue(0, true);
  }

  // A full lag job on the reset queue, the other queues drained
  LagJob after;
  after.rows = kFaultRows;
  after.lane = 2;
  after.tag = 99;
  uint64_t last = add_lag_job(h, 0, after);
  h.ring_doorbell(0);
  run_until(h, 2, count - 1, [&] { return h.job(last).done; }, 2000000, "the job after the resets", tag);
  h.wait_done(-1, true, 400000);
  for (unsigned q = 0; q < count; ++q) h.check_counters(q);
  h.expect_reg(HGM_Q(0, HGM_Q_HEAD), 1, 0xFFFF, "HEAD of the reset queue after one job");
  expect_ports_idle(h);
}

void test_stream_short_churn(Harness& h) {
  ShortChurn test(h);
  test.run();
}
