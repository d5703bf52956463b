// Top-level Verilator harness

#ifndef HGM_HARNESS_H
#define HGM_HARNESS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_slave.h"
#include "axil_master.h"
#include "hgm_model.h"
#include "hgm_regs.h"
#include "sparse_memory.h"

class Vhgm_top;
class VerilatedContext;

#ifdef HGM_REDUCED_BUILD
#define HGM_NUM_QUEUES 4
#define HGM_RB_SLOTS 64
#define HGM_NUM_TAGS 16
#define HGM_ACC_VECTORS 64
#define HGM_CSR_CHUNKS 16
#define HGM_CONFIG_PREFIX "reduced_"
#else
#define HGM_NUM_QUEUES 16
#define HGM_RB_SLOTS 512
#define HGM_NUM_TAGS 128
#define HGM_ACC_VECTORS 256
#define HGM_CSR_CHUNKS 64
#define HGM_CONFIG_PREFIX ""
#endif

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

enum class Values { kNormal, kSpecial, kSmall };

struct TableSpec {
  uint32_t rows = 64;
  uint32_t dim = 16;
  uint32_t fmt = HGM_FMT_FP32;
  uint32_t pad = 0;        // extra bytes per row, multiple of 4
  uint32_t offset = 0;     // start offset within a 4 KB page, multiple of 4
  Values values = Values::kNormal;
  int owner = -1;          // queue credited with gather beats from this table
};

struct CsrSpec {
  uint32_t rows = 4;
  uint32_t nnz_min = 1;
  uint32_t nnz_max = 8;
  uint32_t first_offset = 0;  // rowptr[0]
  Values weights = Values::kNormal;
  bool weighted = true;
  uint32_t mode = HGM_MODE_SUM;
  bool out_bf16 = false;
  uint32_t window = 0;
  uint32_t out_pad = 0;       // bytes between output rows, multiple of 4
  uint16_t tag = 0;
  double empty_rows = 0.0;    // chance that a row has no nonzero
  std::vector<uint32_t> columns;  // used instead of random columns when not empty
  std::vector<uint32_t> row_nnz;  // used instead of random counts when not empty
};

struct Job {
  uint64_t id = 0;
  unsigned queue = 0;
  uint16_t index = 0;
  hgm_model::Descriptor desc{};
  hgm_model::JobPrediction prediction{};
  std::vector<hgm_model::FaultCandidate> candidates;
  std::set<uint8_t> allowed_codes;  // faults the test injects on this job
  bool may_succeed = true;          // with allowed_codes: success is also correct
  std::vector<uint8_t> canary;
  uint64_t gather_beats = 0;
  uint64_t submit_cycle = 0;
  uint64_t record_cycle = 0;
  uint64_t record_index = 0;        // order in which records arrived
  bool submitted = false;
  bool done = false;
  bool faulted = false;
  uint8_t code = 0;
  uint32_t fault_row = 0, fault_nnz = 0;
  unsigned pending_writes = 0;
  int pending_at_record_own = -1;   // own output writes unanswered when the record AW was taken
  int pending_at_record_all = -1;   // the same, with the younger jobs of the queue
  uint64_t desc_cycle = 0;          // last return of the job's descriptor, and the queue's memory wait then
  uint64_t desc_wait = 0;
};

// One access of a register batch, with its read data and response filled in
struct RegAccess {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  uint32_t resp = 0;
};

struct QueueSoft {
  bool configured = false;
  uint64_t ring_base = 0;
  unsigned ring_log = 0;
  uint64_t cpl_base = 0;
  hgm_model::Window windows[4] = {};
  hgm_model::Caps caps = {0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};
  uint16_t tail = 0;
  uint16_t head = 0;        // records seen
  bool faulted = false;
  std::map<uint16_t, uint64_t> outstanding;  // descriptor index to job id
  uint64_t beats = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t jobs_done = 0, faults = 0;
  std::vector<uint64_t> abort_cycles;

  // Memory-port transactions of the queue open at the memory, and the cycles the queue waited on that port
  int mem_open = 0;
  uint64_t memory_wait = 0;
  uint64_t wait_at_last_beat = 0;

  // Register writes the test has made, and the queue's last sign of progress
  bool enabled = false;
  uint32_t weight = HGM_DEFAULT_WEIGHT;
  uint32_t quantum = HGM_DEFAULT_QUANTUM;
  uint64_t progress_cycle = 0;
  const char* progress_kind = "";
};

// One abort, timed from the later of the queue's last gather beat and the return of the job's descriptor
struct AbortSpan {
  unsigned queue;
  uint16_t index;
  uint64_t cycles;
  uint64_t own;  // less the cycles in which the queue waited on the memory port
};

class Harness {
 public:
  Harness(const std::string& name, uint64_t seed, int argc, char** argv);
  ~Harness();

  const std::string name;
  std::mt19937_64 rng;
  SparseMemory memory;
  std::unique_ptr<AxiSlave> gather;
  std::unique_ptr<AxiSlave> mem_port;
  uint64_t cycle = 0;
  uint64_t cycle_limit = 2000000;
  bool log_records = true;
  uint64_t stall_limit = 300000;
  uint64_t queue_stall_limit = 20000;
  unsigned instance = 5;

  // Clock and reset
  void tick();
  void run(uint64_t cycles);
  void chip_reset(unsigned cycles, bool read_in_first_cycle = false);
  bool in_reset() const { return !rst_n_; }

  // Register port
  uint32_t read_reg(uint32_t addr, uint32_t* resp = nullptr);
  uint32_t write_reg(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  void expect_reg(uint32_t addr, uint32_t value, uint32_t mask, const std::string& what);
  void register_batch(std::vector<RegAccess>& accesses, uint64_t limit = 20000);
  void set_register_stalls(const LiteStalls& stalls) { lite_->set_stalls(stalls); }
  void set_register_random(bool random) { lite_->set_random(random); }
  void set_register_bursts(const LiteBursts& bursts) { lite_->set_bursts(bursts); }
  const LiteStallStats& register_stall_stats(int channel) const { return lite_->stall_stats(channel); }
  uint32_t first_cycle_read() const { return first_cycle_value_; }

  // Memory allocation
  uint64_t allocate(uint64_t bytes, uint64_t align, uint64_t offset = 0, bool readable = true);
  void set_readable(uint64_t lo, uint64_t hi) { readable_.add(lo & ~63ull, (hi + 63) & ~63ull); }

  // Queue setup
  QueueSoft& queue(unsigned q) { return queues_[q]; }
  void configure_queue(unsigned q, unsigned ring_log, bool enable = true);
  uint64_t make_table(unsigned q, unsigned w, const TableSpec& spec);
  void set_window(unsigned q, unsigned w, const hgm_model::Window& window);
  void write_window_regs(unsigned q, unsigned w);
  void set_caps(unsigned q, const hgm_model::Caps& caps);
  void enable_queue(unsigned q, bool enable);

  // Jobs
  hgm_model::Descriptor make_descriptor(unsigned q, const CsrSpec& spec);
  uint64_t add_job(unsigned q, const hgm_model::Descriptor& desc);
  void predict(Job& job);
  uint64_t submit(unsigned q, const CsrSpec& spec);
  void ring_doorbell(unsigned q);
  unsigned ring_room(unsigned q);
  Job& job(uint64_t id) { return jobs_.at(id); }
  bool all_done(int q = -1) const;
  void wait_done(int q = -1, bool poll_head = true, uint64_t limit = 0);
  void wait_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what);
  void wait_state(unsigned q, uint32_t state, uint64_t limit = 50000);
  void check_counters(unsigned q);
  void resume(unsigned q);
  void queue_reset(unsigned q);
  void start_queue_reset(unsigned q);
  void finish_queue_reset(unsigned q, uint64_t limit = 50000);
  void drop_jobs(unsigned q);
  uint64_t records_seen() const { return record_count_; }
  std::string latency_summary() const;
  uint64_t assertion_failures() const { return assert_failures_; }
  const std::vector<AbortSpan>& abort_spans() const { return abort_spans_; }
  bool queue_waiting(unsigned q) const;
  uint64_t longest_queue_gap() const { return longest_gap_; }

  // Measurements
  uint64_t gather_beats_total() const { return gather_beat_count_; }
  uint64_t first_beat_cycle() const { return first_beat_cycle_; }
  uint64_t last_beat_cycle() const { return last_beat_cycle_; }
  const std::vector<std::vector<uint64_t>>& window_beats() const { return window_beats_; }
  uint64_t window_cycles = 100000;
  void restart_windows() {
    window_origin_ = cycle;
    window_beats_.clear();
  }
  uint64_t irq_rise_cycle = 0;
  bool irq() const;

  // Gather port probes for tests: AR handshakes, R beats, and the last beat of each burst
  std::function<void(uint32_t id, uint64_t addr, uint64_t cycle)> on_gather_address;
  std::function<void(uint32_t id, uint64_t addr, uint8_t resp, uint64_t cycle)> on_gather_beat;
  std::function<void(uint32_t id, uint64_t cycle)> on_gather_done;
  bool gather_ar_waiting() const;
  int gather_ar_owner() const;
  int table_owner(uint64_t addr) const { return table_owner_.owner_of(addr); }

  [[noreturn]] void fail(const std::string& message);
  void note(const std::string& message);

 private:
  void drive_inputs();
  void sample_outputs();
  void handle_record(unsigned q, uint64_t slot_addr, uint64_t cycle);
  void check_job_outputs(Job& job);
  bool may_write(uint64_t addr) const;
  void own_reads(unsigned q, uint64_t addr, uint64_t bytes) {
    read_owner_.add(addr & ~63ull, (addr + bytes + 63) & ~63ull, static_cast<int>(q));
  }
  int record_queue(uint64_t addr) const;
  void snoop_write(uint32_t addr, uint32_t data, uint32_t strb);
  void progress(int q, const char* kind);
  void gather_progress(uint64_t addr, const char* kind);
  std::string queue_registers(unsigned q);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhgm_top> top_;
  std::unique_ptr<AxiLiteMaster> lite_;
  bool rst_n_ = false;
  bool read_first_cycle_ = false;
  uint32_t first_cycle_value_ = 0;
  unsigned reset_cycles_ = 0;
  bool last_irq_ = false;
  bool assert_continue_ = false;
  uint64_t assert_failures_ = 0;

  RegionSet readable_;
  RegionSet read_owner_;
  struct OpenRead {
    int owner;
    uint64_t addr;
  };
  std::map<uint32_t, std::deque<OpenRead>> read_owners_;
  std::vector<AbortSpan> abort_spans_;
  std::map<uint32_t, std::deque<int>> write_owners_;
  bool mem_waiting_ = false;
  RegionSet table_owner_;
  RegionSet window_owner_;
  std::map<uint64_t, uint64_t> record_slots_;  // slot address to job id
  uint64_t next_free_ = 0x100000000ull;

  QueueSoft queues_[16];
  std::map<uint64_t, Job> jobs_;
  uint64_t next_job_ = 1;
  uint64_t record_count_ = 0;
  uint64_t last_progress_ = 0;
  bool quiesce_ = false;
  bool diagnosing_ = false;
  uint64_t longest_gap_ = 0;
  unsigned longest_gap_queue_ = 0;

  uint64_t gather_beat_count_ = 0;
  uint64_t first_beat_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  std::vector<std::vector<uint64_t>> window_beats_;
  uint64_t window_origin_ = 0;
};

// Value helpers
uint32_t float_bits(float value);
float bits_float(uint32_t bits);
uint32_t random_fp32(std::mt19937_64& rng, Values values);

#endif
