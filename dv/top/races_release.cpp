// Abort and queue reset release under traffic

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Descriptor;

constexpr uint64_t kAbortLimit = 2000;
constexpr uint64_t kPortBound = HGM_RB_SLOTS + HGM_ACC_VECTORS;
constexpr uint64_t kDoneLimit = 20000;
constexpr unsigned kMinOffsets = 64;
constexpr unsigned kVictim = 0;
constexpr unsigned kBusy[2] = {1, 2};
constexpr unsigned kBusyDepth = 12;

#ifdef HGM_REDUCED_BUILD
constexpr unsigned kFaultTrials = 80;
#else
constexpr unsigned kFaultTrials = 96;
#endif
constexpr unsigned kResetTrials = 80;

struct Shape {
  uint32_t rows, dim, fmt;
};

// Queue 0 runs its clean jobs on window 0 and the swept job on windows 1 to 3, so a gather error rule over
// windows 1 to 3 hits only the swept job
const Shape kVictimTables[4] = {
    {128, 48, HGM_FMT_FP32}, {256, 64, HGM_FMT_FP32}, {256, 128, HGM_FMT_BF16}, {256, 200, HGM_FMT_INT8}};

// Busy queue tables
const Shape kBusyTables[2][2] = {{{300, 96, HGM_FMT_BF16}, {200, 40, HGM_FMT_FP32}},
                                 {{200, 300, HGM_FMT_FP16}, {300, 64, HGM_FMT_BF16}}};

enum FaultKind { kIndexRange, kCsrRead, kGatherError, kFaultKinds };
const char* const kFaultNames[kFaultKinds] = {"INDEX_RANGE", "CSR_READ", "GATHER_SLVERR"};
const char* const kLatencyNames[4] = {"quick", "medium", "slow gather", "wide"};

// One gather burst seen on the port in a trial
struct Burst {
  int owner;
  uint64_t address;
  uint64_t issued;
  uint64_t landed = 0;
};

class ReleaseSweep {
 public:
  ReleaseSweep(Harness& h, bool reset) : h_(h), reset_(reset) {}
  void run();

 private:
  void setup();
  void memory_profile(unsigned latency);
  void feed();
  CsrSpec busy_spec(unsigned q, unsigned window);
  CsrSpec clean_spec();
  void chunk_cap(bool tight);
  uint64_t add_watched(unsigned q, const Descriptor& desc);
  void watch(bool write, uint64_t lo, uint64_t hi);
  int watched_hits() const;
  void start_quiet(const std::string& why);
  void check_quiet(const std::string& what);
  void wait_victim_done(const std::string& what);
  void fault_trial(unsigned trial);
  void reset_trial(unsigned trial);
  void finish_trial(const std::string& what);
  void report();

  Harness& h_;
  bool reset_;
  uint16_t tag_ = 1;
  uint64_t victim_lo_ = 0, victim_hi_ = 0;

  // Gather bursts of the trial, by ID while open
  std::vector<Burst> bursts_;
  std::map<uint32_t, size_t> open_;
  int victim_open_ = 0;
  int queue_open_ = 0;
  uint64_t first_victim_ar_ = 0;
  uint64_t error_beat_cycle_ = 0;
  uint64_t error_beat_address_ = 0;
  int open_at_error_ = 0;

  // Memory-port watch rules of queue 0 from this index on, and transfers of the queue forbidden from quiet_at_
  size_t watch_first_ = 0;
  bool quiet_ = false;
  uint64_t quiet_at_ = 0;
  int quiet_hits_ = 0;
  std::string quiet_why_;

  // Figures
  std::map<int64_t, unsigned> offsets_;
  unsigned before_gather_ = 0;
  unsigned with_open_ = 0;
  unsigned kinds_[kFaultKinds] = {};
  std::vector<uint64_t> spans_;
  std::vector<uint64_t> after_anchor_;
  std::vector<uint64_t> after_write_;
  std::vector<uint64_t> after_quiet_;
};

void ReleaseSweep::setup() {
  h_.log_records = false;
  h_.set_register_random(false);
  for (unsigned w = 0; w < 4; ++w) {
    TableSpec spec = table(kVictimTables[w].rows, kVictimTables[w].dim, kVictimTables[w].fmt, Values::kNormal, 0);
    spec.offset = 4 * static_cast<uint32_t>(h_.rng() % 64);
    uint64_t base = h_.make_table(kVictim, w, spec);
    if (w == 1) victim_lo_ = base;
    const hgm_model::Window& window = h_.queue(kVictim).windows[w];
    victim_hi_ = base + static_cast<uint64_t>(window.rows) * window.stride + 64;
  }
  h_.configure_queue(kVictim, 3);
  for (unsigned b = 0; b < 2; ++b) {
    unsigned q = kBusy[b];
    for (unsigned w = 0; w < 2; ++w) {
      const Shape& shape = kBusyTables[b][w];
      h_.make_table(q, w, table(shape.rows, shape.dim, shape.fmt, Values::kNormal, static_cast<int>(q)));
    }
    h_.configure_queue(q, 4);
  }

  // Track every gather burst, and forbid any of queue 0 while it must be quiet
  h_.on_gather_address = [this](uint32_t id, uint64_t address, uint64_t when) {
    int owner = h_.table_owner(address);
    open_[id] = bursts_.size();
    bursts_.push_back(Burst{owner, address, when});
    if (owner != static_cast<int>(kVictim)) return;
    ++queue_open_;
    bool victim = address >= victim_lo_ && address < victim_hi_;
    if (victim) {
      ++victim_open_;
      if (!first_victim_ar_) first_victim_ar_ = when;
    }
    if (quiet_) {
      h_.fail(format("gather AR at %#" PRIx64 " of queue 0 in cycle %" PRIu64 ", after %s in cycle %" PRIu64, address,
                     when, quiet_why_.c_str(), quiet_at_));
    }
  };
  h_.on_gather_beat = [this](uint32_t, uint64_t address, uint8_t resp, uint64_t when) {
    if (h_.table_owner(address) != static_cast<int>(kVictim)) return;
    if (quiet_) {
      h_.fail(format("gather R beat of queue 0 (burst at %#" PRIx64 ") in cycle %" PRIu64
                     ", after %s in cycle %" PRIu64,
                     address, when, quiet_why_.c_str(), quiet_at_));
    }
    if (resp != kRespOkay && !error_beat_cycle_ && address >= victim_lo_ && address < victim_hi_) {
      error_beat_cycle_ = when;
      error_beat_address_ = address;
      open_at_error_ = victim_open_;
    }
  };
  h_.on_gather_done = [this](uint32_t id, uint64_t when) {
    auto found = open_.find(id);
    if (found == open_.end()) return;
    Burst& burst = bursts_[found->second];
    burst.landed = when;
    open_.erase(found);
    if (burst.owner != static_cast<int>(kVictim)) return;
    --queue_open_;
    if (burst.address >= victim_lo_ && burst.address < victim_hi_) --victim_open_;
  };
}

// Set the latency class of both ports. The reset sweep keeps AW and W always ready and B responses quick, so that
// its figure under traffic measures the release of other queues' beats rather than the memory's write latency
void ReleaseSweep::memory_profile(unsigned latency) {
  const unsigned bounds[4][6] = {{5, 40, 4, 30, 2, 20},
                                 {40, 200, 20, 100, 10, 80},
                                 {192, 384, 10, 60, 10, 60},
                                 {4, 500, 4, 150, 2, 150}};
  const unsigned* b = bounds[latency];
  PortConfig& gather = h_.gather->config();
  PortConfig& mem = h_.mem_port->config();
  gather.read_latency_min = b[0];
  gather.read_latency_max = b[1];
  mem.read_latency_min = b[2];
  mem.read_latency_max = b[3];
  mem.write_latency_min = b[4];
  mem.write_latency_max = b[5];
  for (PortConfig* c : {&gather, &mem}) {
    c->interleave = latency == 3 ? 0.8 : 0.5;
    c->r_gap = h_.rng() % 3 == 0 ? 0.2 : 0.0;
    c->b_gap = h_.rng() % 3 == 0 ? 0.3 : 0.0;
    c->stall_rate = 0.0;
  }
  gather.ar_ready = h_.rng() % 3 == 0 ? 0.6 : 1.0;
  mem.ar_ready = h_.rng() % 3 == 0 ? 0.7 : 1.0;
  mem.aw_ready = mem.w_ready = (!reset_ && h_.rng() % 3 == 0) ? 0.6 : 1.0;
  if (reset_) {
    mem.write_latency_min = std::min(mem.write_latency_min, 10u);
    mem.write_latency_max = std::min(mem.write_latency_max, 40u);
  }
}

CsrSpec ReleaseSweep::busy_spec(unsigned q, unsigned window) {
  CsrSpec spec = csr(4 + static_cast<uint32_t>(h_.rng() % 7), 1, 8 + static_cast<uint32_t>(h_.rng() % 17), tag_++);
  spec.window = window;
  spec.mode = static_cast<uint32_t>(h_.rng() % 3);
  spec.weighted = h_.rng() % 4 != 0;
  spec.out_bf16 = h_.rng() % 2 == 0;
  spec.empty_rows = q == kBusy[1] ? 0.05 : 0.0;
  return spec;
}

// Keep both busy queues' rings nearly full
void ReleaseSweep::feed() {
  for (unsigned q : kBusy) {
    top_up_queue(h_, q, kBusyDepth, [&] { return busy_spec(q, static_cast<unsigned>(h_.rng() % 2)); });
  }
}

CsrSpec ReleaseSweep::clean_spec() {
  CsrSpec spec = csr(2 + static_cast<uint32_t>(h_.rng() % 3), 1, 6, tag_++);
  spec.mode = static_cast<uint32_t>(h_.rng() % 3);
  spec.weighted = h_.rng() % 4 != 0;
  spec.out_bf16 = h_.rng() % 2 == 0;
  return spec;
}

// Hold queue 0 to a few CSR chunks in most trials, so that its column reads, and a fault in them, keep pace with
// its gathers instead of running ahead
void ReleaseSweep::chunk_cap(bool tight) {
  const uint32_t chunks[4] = {2, 3, 4, 0xFFFF};
  h_.set_caps(kVictim, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, chunks[h_.rng() % (tight ? 2 : 4)]});
}

void ReleaseSweep::watch(bool write, uint64_t lo, uint64_t hi) {
  ErrorRule rule;
  rule.write = write;
  rule.lo = lo;
  rule.hi = hi;
  rule.resp = kRespOkay;
  rule.count = -1;
  h_.mem_port->rules().push_back(rule);
}

int ReleaseSweep::watched_hits() const {
  const auto& rules = h_.mem_port->rules();
  int hits = 0;
  for (size_t i = watch_first_; i < rules.size(); ++i) hits += rules[i].hits;
  return hits;
}

// Add a job of queue 0 with its arrays and output window watched on the memory port
uint64_t ReleaseSweep::add_watched(unsigned q, const Descriptor& desc) {
  uint64_t id = h_.add_job(q, desc);
  uint32_t first = h_.memory.read32(desc.rowptr_addr);
  uint32_t last = h_.memory.read32(desc.rowptr_addr + 4ull * desc.rows);
  watch(false, desc.rowptr_addr, desc.rowptr_addr + 4ull * (desc.rows + 1));
  if (last > first) {
    watch(false, desc.col_addr + 4ull * first, desc.col_addr + 4ull * last);
    if (desc.val_addr != 0x40) watch(false, desc.val_addr + 4ull * first, desc.val_addr + 4ull * last);
  }
  const Job& job = h_.job(id);
  if (job.prediction.out_hi > job.prediction.out_lo) watch(true, job.prediction.out_lo, job.prediction.out_hi);
  return id;
}

void ReleaseSweep::start_quiet(const std::string& why) {
  quiet_ = true;
  quiet_at_ = h_.cycle;
  quiet_hits_ = watched_hits();
  quiet_why_ = why;
}

void ReleaseSweep::check_quiet(const std::string& what) {
  int hits = watched_hits() - quiet_hits_;
  if (hits) {
    h_.fail(format("%s: %d memory-port transfers of queue 0 after %s in cycle %" PRIu64, what.c_str(), hits,
                   quiet_why_.c_str(), quiet_at_));
  }
}

// Wait for queue 0 to finish its jobs while the busy queues keep running
void ReleaseSweep::wait_victim_done(const std::string& what) {
  uint64_t start = h_.cycle;
  while (!h_.all_done(static_cast<int>(kVictim))) {
    h_.read_reg(HGM_Q(kVictim, HGM_Q_HEAD));
    h_.run(32);
    if (h_.cycle - start > 100000) h_.fail(what + ": the jobs of queue 0 did not finish");
    if ((h_.cycle - start) % 1024 < 40) feed();
  }
}

void ReleaseSweep::finish_trial(const std::string& what) {
  wait_victim_done(what);
  h_.mem_port->rules().clear();
  h_.gather->rules().clear();
  bursts_.clear();
  open_.clear();
  if (queue_open_ != 0 || victim_open_ != 0) h_.fail(what + ": queue 0 gather bursts counted open after its jobs");
}

// A fault in the swept job of queue 0 while queues 1 and 2 run
void ReleaseSweep::fault_trial(unsigned trial) {
  unsigned latency = static_cast<unsigned>(h_.rng() % 4);
  FaultKind kind = static_cast<FaultKind>(trial % kFaultKinds);
  memory_profile(latency);
  chunk_cap(kind != kGatherError);
  feed();
  h_.run(h_.rng() % 64);

  // Build the swept job over its own distinct columns, so a gather burst names its nonzero
  unsigned window = 1 + static_cast<unsigned>(h_.rng() % 3);
  const hgm_model::Window& table = h_.queue(kVictim).windows[window];
  CsrSpec spec = csr(4 + static_cast<uint32_t>(h_.rng() % 5), 2, 14, tag_++);
  spec.window = window;
  spec.mode = static_cast<uint32_t>(h_.rng() % 3);
  spec.weighted = h_.rng() % 4 != 0;
  spec.out_bf16 = h_.rng() % 2 == 0;
  if (kind == kCsrRead && h_.rng() % 2) {
    spec.mode = HGM_MODE_SUM;
    spec.weighted = true;
  }
  for (uint32_t r = 0; r < spec.rows; ++r) spec.row_nnz.push_back(2 + static_cast<uint32_t>(h_.rng() % 13));
  uint32_t total = 0;
  std::vector<uint32_t> row_of;
  for (uint32_t r = 0; r < spec.rows; ++r) {
    total += spec.row_nnz[r];
    row_of.insert(row_of.end(), spec.row_nnz[r], r);
  }
  std::vector<uint32_t> columns(table.rows);
  for (uint32_t c = 0; c < table.rows; ++c) columns[c] = c;
  std::shuffle(columns.begin(), columns.end(), h_.rng);
  columns.resize(total);

  // Put a CSR fault past the first quarter of the nonzeros, where its read waits on the job's own grants
  uint32_t position = kind == kGatherError ? 0 : total / 4 + static_cast<uint32_t>(h_.rng() % (total - total / 4));
  if (kind == kIndexRange) {
    columns[position] = table.rows + (h_.rng() % 4 == 0 ? static_cast<uint32_t>(h_.rng() % 64) : 0);
  }
  spec.columns = columns;
  Descriptor desc = h_.make_descriptor(kVictim, spec);

  // Place the error rule ahead of the watch rules, so it takes the read it names
  const size_t csr_rule = 0;
  if (kind == kCsrRead) {
    bool value_read = desc.val_addr != 0x40 && h_.rng() % 2;
    uint64_t array = value_read ? desc.val_addr : desc.col_addr;
    ErrorRule error;
    error.lo = array + 4ull * position;
    error.hi = error.lo + 4;
    error.resp = kRespSlverr;
    h_.mem_port->rules().push_back(error);
  } else if (kind == kIndexRange) {
    ErrorRule bad;
    bad.lo = desc.col_addr + 4ull * position;
    bad.hi = bad.lo + 4;
    bad.resp = kRespOkay;
    h_.mem_port->rules().push_back(bad);
  } else {
    ErrorRule error;
    error.lo = victim_lo_;
    error.hi = victim_hi_;
    error.resp = kRespSlverr;
    error.skip = static_cast<int>(h_.rng() % total);
    position = static_cast<uint32_t>(error.skip);
    const int beats[3] = {-1, -2, 0};
    error.beat = beats[h_.rng() % 3];
    h_.gather->rules().push_back(error);
  }
  watch_first_ = h_.mem_port->rules().size();
  QueueSoft& soft = h_.queue(kVictim);
  watch(false, soft.ring_base, soft.ring_base + (64ull << soft.ring_log));
  watch(true, soft.cpl_base, soft.cpl_base + (16ull << soft.ring_log));

  // Ring the swept job with one or two clean jobs behind it
  first_victim_ar_ = error_beat_cycle_ = 0;
  uint64_t id = add_watched(kVictim, desc);
  Job& job = h_.job(id);
  uint8_t code = kind == kIndexRange ? HGM_FAULT_INDEX_RANGE : kind == kCsrRead ? HGM_FAULT_CSR_READ
                                                                               : HGM_FAULT_GATHER_SLVERR;
  if (kind != kIndexRange) {
    job.allowed_codes = {code};
    job.may_succeed = false;
  }
  unsigned younger = 1 + static_cast<unsigned>(h_.rng() % 2);
  for (unsigned j = 0; j < younger; ++j) add_watched(kVictim, h_.make_descriptor(kVictim, clean_spec()));
  h_.ring_doorbell(kVictim);
  std::string what = format("trial %u, %s at %s %u of %u (%s latency)", trial, kFaultNames[kind],
                            kind == kGatherError ? "burst" : "nonzero", position, total,
                            kLatencyNames[latency]);

  // Run to the fault record, timing the fault against the job's gathers. Only ticks here, so no register access
  // hides the cycle of the fault
  uint64_t event = 0;
  int open_at_event = 0;
  uint64_t start = h_.cycle;
  while (!job.done) {
    h_.tick();
    if (!event && kind != kGatherError && h_.mem_port->rules()[csr_rule].hits) {
      event = h_.cycle;
      open_at_event = victim_open_;
    }
    if (h_.cycle - start > 200000) h_.fail(what + ": no record");
  }
  if (kind == kGatherError) {
    event = error_beat_cycle_;
    open_at_event = open_at_error_;
  }
  if (!event) h_.fail(what + ": the fault was never raised on a port");
  start_quiet("the fault record's B");
  if (queue_open_ != 0) {
    h_.fail(format("%s: fault record with %d gather bursts of queue 0 open", what.c_str(), queue_open_));
  }

  // Record: code, and the row and nonzero as the Interface gives them
  if (!job.faulted || job.code != code) {
    h_.fail(format("%s: record code %#x, expected %#x", what.c_str(), job.code, code));
  }
  if (kind == kIndexRange && (job.fault_row != row_of[position] || job.fault_nnz != position)) {
    h_.fail(format("%s: record row %u nonzero %u, expected row %u nonzero %u", what.c_str(), job.fault_row,
                   job.fault_nnz, row_of[position], position));
  }
  if (kind == kGatherError) {
    uint32_t column = static_cast<uint32_t>((error_beat_address_ - table.base) / table.stride);
    auto found = std::find(columns.begin(), columns.end(), column);
    if (found == columns.end()) {
      h_.fail(format("%s: the error burst names column %u of no nonzero", what.c_str(), column));
    }
    uint32_t row = row_of[static_cast<size_t>(found - columns.begin())];
    if (job.fault_row != row || job.fault_nnz != 0) {
      h_.fail(format("%s: record row %u nonzero %u, expected row %u nonzero 0 (column %u)", what.c_str(), job.fault_row,
                     job.fault_nnz, row, column));
    }
  }

  // FAULTED within the bound, and the fault registers as the record
  uint64_t span = h_.abort_spans().back().cycles;
  spans_.push_back(span);
  if (span > kAbortLimit) {
    h_.fail(format("%s: record B %" PRIu64 " cycles after the job's last returned beat, limit %" PRIu64, what.c_str(),
                   span, kAbortLimit));
  }
  uint64_t record = h_.cycle;
  uint32_t state;
  while (((state = h_.read_reg(HGM_Q(kVictim, HGM_Q_STATE))) & HGM_Q_STATE_MASK) != HGM_QSTATE_FAULTED) {
    if (h_.cycle - record > 64) h_.fail(format("%s: Q_STATE %#x after the fault record's B", what.c_str(), state));
  }
  h_.expect_reg(HGM_Q(kVictim, HGM_Q_FAULT_CODE), job.code | (static_cast<uint32_t>(job.index) << 16), ~0u,
                what + ": FAULT_CODE");
  h_.expect_reg(HGM_Q(kVictim, HGM_Q_FAULT_ROW), job.fault_row, ~0u, what + ": FAULT_ROW");
  h_.expect_reg(HGM_Q(kVictim, HGM_Q_FAULT_NNZ), job.fault_nnz, ~0u, what + ": FAULT_NNZ");
  h_.expect_reg(HGM_Q(kVictim, HGM_Q_HEAD), static_cast<uint16_t>(job.index + 1), 0xFFFF, what + ": HEAD");

  // Hold FAULTED a swept time: nothing of queue 0 may move, and no record may follow
  uint16_t head = soft.head;
  unsigned hold = h_.rng() % 4 == 0 ? 0 : static_cast<unsigned>(h_.rng() % 128);
  h_.run(hold);
  check_quiet(what);
  if (soft.head != head) h_.fail(what + ": a record of queue 0 was written in FAULTED");
  quiet_ = false;

  // Figures
  ++kinds_[kind];
  if (first_victim_ar_ && event >= first_victim_ar_) {
    ++offsets_[static_cast<int64_t>(event - first_victim_ar_)];
  } else {
    ++before_gather_;
  }
  with_open_ += open_at_event > 0;

  // Resume: the younger jobs run again and the harness checks them against the model
  h_.resume(kVictim);
  finish_trial(what);
}

// A queue reset of queue 0 at a swept point of its job's traffic while queues 1 and 2 run. In one trial of four
// the busy queues are paused first, so that no other queue's beat waits ahead of queue 0's slots and the
// Interface's bound from the queue's last transfer applies
void ReleaseSweep::reset_trial(unsigned trial) {
  unsigned latency = static_cast<unsigned>(h_.rng() % 4);
  bool alone = trial % 4 == 1;
  memory_profile(latency);
  chunk_cap(false);
  if (alone) {
    for (unsigned q : kBusy) h_.enable_queue(q, false);
    uint64_t start = h_.cycle;
    for (unsigned q : kBusy) {
      while (!(h_.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_IDLE)) {
        if (h_.cycle - start > 100000) h_.fail(format("trial %u: queue %u did not pause", trial, q));
        h_.run(32);
      }
    }
  } else {
    feed();
  }
  h_.run(h_.rng() % 64);
  if (h_.irq()) h_.fail("irq high before the trial");

  // Build the swept job and one or two behind it
  unsigned window = 1 + static_cast<unsigned>(h_.rng() % 3);
  CsrSpec spec = csr(3 + static_cast<uint32_t>(h_.rng() % 4), 1, 10, tag_++);
  spec.window = window;
  spec.mode = static_cast<uint32_t>(h_.rng() % 3);
  spec.weighted = h_.rng() % 4 != 0;
  spec.out_bf16 = h_.rng() % 2 == 0;
  watch_first_ = 0;
  QueueSoft& soft = h_.queue(kVictim);
  watch(false, soft.ring_base, soft.ring_base + (64ull << soft.ring_log));
  watch(true, soft.cpl_base, soft.cpl_base + (16ull << soft.ring_log));
  first_victim_ar_ = 0;
  add_watched(kVictim, h_.make_descriptor(kVictim, spec));
  unsigned younger = 1 + static_cast<unsigned>(h_.rng() % 2);
  for (unsigned j = 0; j < younger; ++j) add_watched(kVictim, h_.make_descriptor(kVictim, clean_spec()));
  h_.ring_doorbell(kVictim);

  // Reset a swept delay after the job's first gather AR, or before it in one trial of sixteen
  bool early = trial % 16 == 15;
  unsigned delay = early ? static_cast<unsigned>(h_.rng() % 40)
                         : static_cast<unsigned>((trial * 29 + h_.rng() % 11) % 480);
  if (!early) {
    uint64_t start = h_.cycle;
    while (!first_victim_ar_) {
      h_.tick();
      if (h_.cycle - start > 20000) h_.fail(format("trial %u: the swept job issued no gather", trial));
    }
  }
  for (unsigned i = 0; i < delay && !h_.all_done(static_cast<int>(kVictim)); ++i) h_.tick();
  int open_at_reset = victim_open_;
  std::string what = format("trial %u, RESET %u cycles after %s (%s latency%s)", trial, delay,
                            early ? "the doorbell" : "the swept job's first gather AR", kLatencyNames[latency],
                            alone ? ", queue 0 alone" : "");
  h_.start_queue_reset(kVictim);
  uint64_t written = h_.cycle - 1;

  // Follow queue 0's transfers to RESET_DONE, seen on irq one cycle after it is set
  uint64_t last_own = written;
  int hits = watched_hits();
  int mem_open = soft.mem_open;
  while (!h_.irq()) {
    h_.tick();
    if (watched_hits() != hits || soft.mem_open != mem_open) last_own = h_.cycle - 1;
    hits = watched_hits();
    mem_open = soft.mem_open;
    if (h_.cycle - written > kDoneLimit) {
      h_.fail(format("%s: RESET_DONE not set in %" PRIu64 " cycles", what.c_str(), kDoneLimit));
    }
  }
  uint64_t done = h_.irq_rise_cycle - 1;
  start_quiet("RESET_DONE");
  quiet_at_ = done;
  if (queue_open_ != 0 || soft.mem_open != 0) {
    h_.fail(format("%s: RESET_DONE with %d gather and %d memory-port transfers of queue 0 open", what.c_str(),
                   queue_open_, soft.mem_open));
  }

  // Check the bound from the last transfer when queue 0 ran alone. Under traffic, report RESET_DONE from the later
  // of the queue's last transfer and the landing of every burst issued up to its last one
  uint64_t last_ar = 0;
  for (const Burst& burst : bursts_) {
    if (burst.owner == static_cast<int>(kVictim)) {
      last_ar = std::max(last_ar, burst.issued);
      last_own = std::max(last_own, std::max(burst.issued, burst.landed));
    }
  }
  uint64_t ahead = 0;
  for (const Burst& burst : bursts_) {
    if (burst.issued <= last_ar) ahead = std::max(ahead, burst.landed);
  }
  after_write_.push_back(done - written);
  if (alone) {
    uint64_t after = done - last_own;
    after_quiet_.push_back(after);
    if (after > kPortBound) {
      h_.fail(format("%s: RESET_DONE in cycle %" PRIu64 ", %" PRIu64 " cycles after the queue's last transfer in "
                     "cycle %" PRIu64 ", bound %" PRIu64,
                     what.c_str(), done, after, last_own, kPortBound));
    }
  } else {
    uint64_t anchor = std::max(last_own, ahead);
    after_anchor_.push_back(done > anchor ? done - anchor : 0);
  }

  // Ring new jobs with the enable as soon as RESET_DONE is seen, or after the register checks and a swept quiet
  // time
  bool at_once = trial % 2 == 0;
  if (at_once) {
    check_quiet(what);
    h_.drop_jobs(kVictim);
  } else {
    h_.finish_queue_reset(kVictim);
    h_.run(h_.rng() % 200);
    check_quiet(what);
    h_.enable_queue(kVictim, true);
    h_.run(h_.rng() % 16);
    check_quiet(what);
  }
  quiet_ = false;

  // Figures
  if (first_victim_ar_ && written >= first_victim_ar_) {
    ++offsets_[static_cast<int64_t>(written - first_victim_ar_)];
  } else {
    ++before_gather_;
  }
  with_open_ += open_at_reset > 0;

  // Run new jobs of queue 0, checked against the model, and let the busy queues fetch again
  h_.mem_port->rules().clear();
  watch_first_ = 0;
  CsrSpec next = clean_spec();
  next.window = window;
  uint64_t first = add_watched(kVictim, h_.make_descriptor(kVictim, next));
  uint64_t second = add_watched(kVictim, h_.make_descriptor(kVictim, clean_spec()));
  if (at_once) {
    std::vector<RegAccess> batch = {{true, HGM_Q(kVictim, HGM_Q_INT_STATUS), HGM_INT_RESET_DONE, 0xF, 0},
                                    {true, HGM_Q(kVictim, HGM_Q_CTRL), HGM_Q_CTRL_ENABLE, 0xF, 0},
                                    {true, HGM_Q(kVictim, HGM_Q_DOORBELL), soft.tail, 0xF, 0}};
    h_.register_batch(batch);
    for (const RegAccess& access : batch) {
      if (access.resp != kRespOkay) {
        h_.fail(format("%s: register write %#x refused after RESET_DONE", what.c_str(), access.addr));
      }
    }
    for (uint64_t id : {first, second}) {
      h_.job(id).submitted = true;
      h_.job(id).submit_cycle = h_.cycle;
    }
  } else {
    h_.ring_doorbell(kVictim);
  }
  if (alone) {
    for (unsigned q : kBusy) h_.enable_queue(q, true);
  }
  finish_trial(what);
}

void ReleaseSweep::report() {
  std::string text;
  if (!spans_.empty()) {
    std::sort(spans_.begin(), spans_.end());
    h_.note(format("abort: %zu records, median %" PRIu64 ", max %" PRIu64 " cycles from the job's last returned beat "
                   "to the record's B (limit %" PRIu64 "); INDEX_RANGE %u, CSR_READ %u, GATHER_SLVERR %u",
                   spans_.size(), spans_[spans_.size() / 2], spans_.back(), kAbortLimit, kinds_[0], kinds_[1],
                   kinds_[2]));
  }
  if (!after_write_.empty()) {
    std::sort(after_quiet_.begin(), after_quiet_.end());
    std::sort(after_anchor_.begin(), after_anchor_.end());
    std::sort(after_write_.begin(), after_write_.end());
    h_.note(format("reset alone: %zu resets, RESET_DONE after the queue's last transfer median %" PRIu64
                   ", max %" PRIu64 " cycles (bound %" PRIu64 ")",
                   after_quiet_.size(), after_quiet_[after_quiet_.size() / 2], after_quiet_.back(), kPortBound));
    h_.note(format("reset under traffic: %zu resets, RESET_DONE after the queue's last transfer and the landing of "
                   "the bursts ahead median %" PRIu64 ", max %" PRIu64 " cycles",
                   after_anchor_.size(), after_anchor_[after_anchor_.size() / 2], after_anchor_.back()));
    h_.note(format("every reset: RESET_DONE after the RESET write median %" PRIu64 ", max %" PRIu64 " cycles",
                   after_write_[after_write_.size() / 2], after_write_.back()));
  }
  int64_t lo = offsets_.empty() ? 0 : offsets_.begin()->first;
  int64_t hi = offsets_.empty() ? 0 : offsets_.rbegin()->first;
  h_.note(format("%zu distinct offsets from the job's first gather AR (%" PRId64 " to %" PRId64 " cycles), %u before "
                 "any gather, %u with gathers of the job open",
                 offsets_.size(), lo, hi, before_gather_, with_open_));
}

void ReleaseSweep::run() {
  setup();
  const unsigned trials = reset_ ? kResetTrials : kFaultTrials;
  for (unsigned trial = 0; trial < trials; ++trial) {
    if (reset_) {
      reset_trial(trial);
    } else {
      fault_trial(trial);
    }
    if (trial % 16 == 15) {
      h_.note(format("%u %s, %zu distinct offsets so far, queue 0's next jobs and the busy queues matched the model",
                     trial + 1, reset_ ? "resets" : "faults", offsets_.size()));
    }
  }
  h_.on_gather_address = nullptr;
  h_.on_gather_beat = nullptr;
  h_.on_gather_done = nullptr;

  // Drain the busy queues and check every counter
  h_.wait_done(-1, true, 400000);
  for (unsigned q : {kVictim, kBusy[0], kBusy[1]}) h_.check_counters(q);
  report();
  if (offsets_.size() < kMinOffsets) {
    h_.fail(format("only %zu distinct offsets against the job's gathers, %u wanted", offsets_.size(), kMinOffsets));
  }
  if (with_open_ < trials / 4) h_.fail(format("only %u trials met gathers of the job in flight", with_open_));
}

}  // namespace

void test_race_release_sweep(Harness& h) {
  ReleaseSweep test(h, false);
  test.run();
}

void test_race_reset_release_sweep(Harness& h) {
  ReleaseSweep test(h, true);
  test.run();
}
