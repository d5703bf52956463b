// Fault counter and record tests

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Caps;
using hgm_model::Window;

#ifdef HGM_REDUCED_BUILD
constexpr unsigned kVictims = 2;
constexpr unsigned kBystanders = 2;
#else
constexpr unsigned kVictims = 8;
constexpr unsigned kBystanders = 4;
#endif

enum class Kind {
  kIndex,
  kRowptr,
  kDescMode,
  kDescWindow,
  kDescAlign,
  kDescRange,
  kDescCap,
  kGatherSlverr,
  kGatherDecerr,
  kDescReadSlverr,
  kDescReadDecerr,
  kCsrReadSlverr,
  kCsrReadDecerr,
  kWriteSlverr,
  kWriteDecerr,
  kCount
};

constexpr unsigned kKinds = static_cast<unsigned>(Kind::kCount);

const char* const kKindNames[kKinds] = {
    "bad index",     "row pointer order", "bad mode",          "invalid window",    "bad alignment",
    "short stride",  "cap too small",     "gather SLVERR",     "gather DECERR",     "descriptor SLVERR",
    "descriptor DECERR", "column SLVERR", "value DECERR",      "write SLVERR",      "write DECERR"};

const uint8_t kKindCodes[kKinds] = {
    HGM_FAULT_INDEX_RANGE,   HGM_FAULT_ROWPTR_ORDER,  HGM_FAULT_DESC_MODE,  HGM_FAULT_DESC_WINDOW,
    HGM_FAULT_DESC_ALIGN,    HGM_FAULT_DESC_RANGE,    HGM_FAULT_DESC_CAP,   HGM_FAULT_GATHER_SLVERR,
    HGM_FAULT_GATHER_DECERR, HGM_FAULT_DESC_READ,     HGM_FAULT_DESC_READ,  HGM_FAULT_CSR_READ,
    HGM_FAULT_CSR_READ,      HGM_FAULT_WRITE_RESP,    HGM_FAULT_WRITE_RESP};

// The last rows of window 0 are kept for gather errors, so no clean request shares a beat with them
constexpr uint32_t kTableRows = 256;
constexpr uint32_t kCleanRows = kTableRows - 4;
constexpr uint32_t kErrorRow = kTableRows - 1;
constexpr unsigned kSweepSteps = 12;

// The interface gives no latency from a record's B to the counter, so a read is held to a record only when it
// starts this many cycles after the B
constexpr uint64_t kCountLag = 32;

// One counter read or register write, timed so a record B inside it can be found afterwards
struct Access {
  unsigned queue;
  uint64_t start, end;
  bool read;
  uint32_t value;
  uint64_t high;  // records of the queue seen by the end of the access
};

class FaultCountTest {
 public:
  explicit FaultCountTest(Harness& h) : h_(h) {}
  void run();

 private:
  void setup();
  void fill_bystanders();
  CsrSpec clean_spec(uint16_t tag);
  uint64_t add_fault(unsigned q, Kind kind, uint16_t tag);
  void remove_rules(unsigned q);
  uint64_t records_before(unsigned q, uint64_t cycle) const;
  void access(unsigned q, unsigned what);
  void storm(const std::vector<uint64_t>& faults, uint64_t limit);
  void check_accesses();
  void check_record(unsigned q, uint64_t id);
  void burst_round(int round, const std::vector<Kind>& kinds);
  void reset_sweep();
  void quiesce_round();

  Harness& h_;
  std::map<uint64_t, Kind> kinds_;
  std::vector<uint64_t> tracked_[HGM_NUM_QUEUES];
  std::vector<Access> accesses_;
  uint64_t overlaps_ = 0;
  uint64_t faults_checked_ = 0;
  uint64_t quiesce_faults_ = 0;
  uint16_t tag_ = 1;
};

unsigned victim(unsigned i) { return i; }
unsigned bystander(unsigned i) { return kVictims + i; }

void FaultCountTest::setup() {
  h_.log_records = false;
  h_.gather->config().read_latency_min = 20;
  h_.gather->config().read_latency_max = 240;
  h_.mem_port->config().read_latency_min = 10;
  h_.mem_port->config().read_latency_max = 120;
  h_.mem_port->config().write_latency_min = 10;
  h_.mem_port->config().write_latency_max = 120;

  // Victims: two clean windows, a window whose request is above CAP_BEATS, and an invalid one
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    h_.make_table(q, 0, table(kTableRows, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h_.make_table(q, 1, table(128, 300, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h_.make_table(q, 2, table(32, 600, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h_.configure_queue(q, 4);
    h_.set_caps(q, Caps{16, 0xFFFF, 0xFFFF, 0xFFFF});
    h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1 + i % 3);
  }

  // Bystanders: every table format, kept busy throughout
  const uint32_t formats[4] = {HGM_FMT_FP32, HGM_FMT_BF16, HGM_FMT_FP16, HGM_FMT_INT8};
  const uint32_t dims[4] = {48, 200, 33, 130};
  for (unsigned i = 0; i < kBystanders; ++i) {
    unsigned q = bystander(i);
    h_.make_table(q, 0, table(200, dims[i % 4], formats[i % 4], Values::kNormal, static_cast<int>(q)));
    h_.configure_queue(q, 4);
  }
  h_.note(format("%u victim queues with every fault kind, %u bystander queues", kVictims, kBystanders));
}

void FaultCountTest::fill_bystanders() {
  for (unsigned i = 0; i < kBystanders; ++i) {
    unsigned q = bystander(i);
    top_up_queue(h_, q, 5, [&] {
      CsrSpec spec = csr(1 + h_.rng() % 5, 0, 8, h_.queue(q).tail);
      spec.mode = h_.rng() % 3;
      spec.out_bf16 = h_.rng() % 2;
      return spec;
    });
  }
}

CsrSpec FaultCountTest::clean_spec(uint16_t tag) {
  CsrSpec spec = csr(2 + h_.rng() % 4, 1, 6, tag);
  spec.window = h_.rng() % 2;
  spec.mode = h_.rng() % 3;
  spec.out_bf16 = h_.rng() % 2;
  if (spec.window == 0) {
    uint32_t total = spec.rows * spec.nnz_max;
    for (uint32_t i = 0; i < total; ++i) spec.columns.push_back(h_.rng() % kCleanRows);
  }
  return spec;
}

// A job of window 0 that hits one fault of the given kind, added to the ring without a doorbell
uint64_t FaultCountTest::add_fault(unsigned q, Kind kind, uint16_t tag) {
  QueueSoft& soft = h_.queue(q);
  const Window& window = soft.windows[0];
  CsrSpec spec = csr(4, 3, 3, tag);
  spec.row_nnz = {3, 2, 4, 3};
  for (uint32_t i = 0; i < 12; ++i) spec.columns.push_back(h_.rng() % kCleanRows);

  // Row 2, nonzero 7 of the column array, carries the bad index or the erroring row
  if (kind == Kind::kIndex) spec.columns[7] = window.rows + (tag % 2 ? 0 : 1 + h_.rng() % 1000);
  if (kind == Kind::kGatherSlverr || kind == Kind::kGatherDecerr) spec.columns[7] = kErrorRow;
  if (kind == Kind::kDescCap) {
    spec.window = 2;
    spec.columns.clear();
  }
  hgm_model::Descriptor desc = h_.make_descriptor(q, spec);

  ErrorRule rule;
  rule.owner = static_cast<int>(q);
  bool slverr = kind == Kind::kGatherSlverr || kind == Kind::kDescReadSlverr || kind == Kind::kCsrReadSlverr ||
                kind == Kind::kWriteSlverr;
  rule.resp = slverr ? kRespSlverr : kRespDecerr;
  switch (kind) {
    case Kind::kRowptr: {
      uint32_t third = h_.memory.read32(desc.rowptr_addr + 8);
      h_.memory.write32(desc.rowptr_addr + 12, third - 1);
      break;
    }
    case Kind::kDescMode:
      desc.control |= HGM_DESC_MODE_MASK;
      break;
    case Kind::kDescWindow:
      desc.control |= 3u << HGM_DESC_WINDOW_SHIFT;
      break;
    case Kind::kDescAlign:
      desc.out_addr += 2;
      break;
    case Kind::kDescRange:
      desc.out_stride = 4 * 63;
      break;
    case Kind::kGatherSlverr:
    case Kind::kGatherDecerr: {
      uint64_t row = window.base + static_cast<uint64_t>(kErrorRow) * window.stride;
      rule.lo = row;
      rule.hi = row + 8;
      rule.beat = tag % 3 == 0 ? 0 : (tag % 3 == 1 ? 2 : -2);
      h_.gather->rules().push_back(rule);
      break;
    }
    case Kind::kDescReadSlverr:
    case Kind::kDescReadDecerr: {
      uint64_t slot = soft.ring_base + 64ull * (soft.tail & ((1u << soft.ring_log) - 1));
      rule.lo = slot;
      rule.hi = slot + 64;
      rule.beat = tag % 2 ? 0 : -2;
      h_.mem_port->rules().push_back(rule);
      break;
    }
    case Kind::kCsrReadSlverr:
    case Kind::kCsrReadDecerr: {
      uint32_t first = h_.memory.read32(desc.rowptr_addr);
      uint64_t array = kind == Kind::kCsrReadSlverr ? desc.col_addr : desc.val_addr;
      rule.lo = array + 4ull * (first + 5);
      rule.hi = rule.lo + 4;
      h_.mem_port->rules().push_back(rule);
      break;
    }
    case Kind::kWriteSlverr:
    case Kind::kWriteDecerr:
      rule.write = true;
      rule.lo = desc.out_addr + 1ull * desc.out_stride;
      rule.hi = rule.lo + 4;
      h_.mem_port->rules().push_back(rule);
      break;
    default:
      break;
  }

  uint64_t id = h_.add_job(q, desc);
  Job& job = h_.job(id);
  uint8_t code = kKindCodes[static_cast<unsigned>(kind)];
  if (code >= HGM_FAULT_DESC_READ) {
    job.allowed_codes = {code};
    job.may_succeed = false;
  } else if (!job.prediction.faulted || job.prediction.fault_code != code) {
    h_.fail(format("test error: the model does not predict %s for queue %u", kKindNames[static_cast<unsigned>(kind)],
                   q));
  }
  kinds_[id] = kind;
  tracked_[q].push_back(id);
  return id;
}

void FaultCountTest::remove_rules(unsigned q) {
  for (AxiSlave* port : {h_.gather.get(), h_.mem_port.get()}) {
    auto& rules = port->rules();
    rules.erase(std::remove_if(rules.begin(), rules.end(),
                               [&](const ErrorRule& rule) { return rule.owner == static_cast<int>(q); }),
                rules.end());
  }
}

// Fault records of the queue whose B came early enough that the counter must show them
uint64_t FaultCountTest::records_before(unsigned q, uint64_t cycle) const {
  uint64_t count = 0;
  for (uint64_t id : tracked_[q]) {
    const Job& job = h_.job(id);
    if (job.faulted && job.record_cycle + kCountLag <= cycle) ++count;
  }
  return count;
}

// One register access to the queue's page, timed: a CNT_FAULTS read, or a harmless write of the RO counter,
// of WEIGHT with its own value or of the COMPLETE cause
void FaultCountTest::access(unsigned q, unsigned what) {
  Access access{q, h_.cycle, 0, what == 0, 0, 0};
  switch (what) {
    case 1:
      h_.write_reg(HGM_Q(q, HGM_Q_CNT_FAULTS), 0xFFFFFFFFu);
      break;
    case 2:
      h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1 + q % 3);
      break;
    case 3:
      h_.write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_COMPLETE);
      break;
    default:
      access.value = h_.read_reg(HGM_Q(q, HGM_Q_CNT_FAULTS));
      break;
  }
  access.end = h_.cycle;
  access.high = h_.queue(q).faults;
  accesses_.push_back(access);
}

// Register accesses to the victims back to back, two reads in five, until every listed job has its record
void FaultCountTest::storm(const std::vector<uint64_t>& faults, uint64_t limit) {
  const unsigned pattern[5] = {0, 1, 0, 2, 3};
  uint64_t start = h_.cycle;
  unsigned turn = 0;
  auto pending = [&] {
    for (uint64_t id : faults) {
      if (!h_.job(id).done) return true;
    }
    return false;
  };
  while (pending()) {
    if (h_.cycle - start > limit) h_.fail("fault records did not all arrive during the register storm");
    access(victim(turn % kVictims), pattern[turn % 5]);
    if (++turn % 64 == 0) fill_bystanders();
  }
}

// Every counter read lies between the records that must be counted and those seen, and never goes back. A
// record whose B falls inside an access of its own queue is counted as an overlap
void FaultCountTest::check_accesses() {
  std::map<unsigned, uint32_t> last;
  for (const Access& access : accesses_) {
    for (uint64_t id : tracked_[access.queue]) {
      const Job& job = h_.job(id);
      if (job.faulted && job.record_cycle >= access.start && job.record_cycle <= access.end) ++overlaps_;
    }
    if (!access.read) continue;
    uint64_t low = records_before(access.queue, access.start);
    if (access.value < low || access.value > access.high || access.value < last[access.queue]) {
      h_.fail(format("queue %u CNT_FAULTS read %u between cycles %" PRIu64 " and %" PRIu64
                     ", expected %" PRIu64 " to %" PRIu64 " and at least the previous read %u",
                     access.queue, access.value, access.start, access.end, low, access.high, last[access.queue]));
    }
    last[access.queue] = access.value;
  }
  accesses_.clear();
}

// Fault registers against the record, the exact code for a single-fault job, and every counter while idle
void FaultCountTest::check_record(unsigned q, uint64_t id) {
  Kind kind = kinds_.at(id);
  uint8_t code = kKindCodes[static_cast<unsigned>(kind)];
  const Job& job = expect_fault(h_, q, id, code);
  if (kind == Kind::kGatherSlverr || kind == Kind::kGatherDecerr) {
    if (job.fault_row != 2 || job.fault_nnz != 0) {
      h_.fail(format("queue %u %s record names row %u nonzero %u, expected row 2", q,
                     kKindNames[static_cast<unsigned>(kind)], job.fault_row, job.fault_nnz));
    }
  }
  if (kind == Kind::kIndex && (job.fault_row != 2 || job.fault_nnz != 7)) {
    h_.fail(format("queue %u bad index record names row %u nonzero %u, expected row 2 nonzero 7", q, job.fault_row,
                   job.fault_nnz));
  }
  h_.check_counters(q);
  ++faults_checked_;
}

// Every victim faults in the same round, with the kinds given, under a register storm
void FaultCountTest::burst_round(int round, const std::vector<Kind>& kinds) {
  std::vector<uint64_t> faults(kVictims);
  std::vector<uint64_t> younger(kVictims);
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    h_.add_job(q, h_.make_descriptor(q, clean_spec(tag_++)));
    faults[i] = add_fault(q, kinds[i % kinds.size()], tag_++);
    younger[i] = h_.add_job(q, h_.make_descriptor(q, clean_spec(tag_++)));
  }
  fill_bystanders();
  for (unsigned i = 0; i < kVictims; ++i) h_.ring_doorbell(victim(i));
  std::string names;
  for (unsigned i = 0; i < kVictims; ++i) {
    names += std::string(i ? ", " : "") + kKindNames[static_cast<unsigned>(kinds[i % kinds.size()])];
  }
  h_.note(format("round %d: %s", round, names.c_str()));

  storm(faults, 200000);
  check_accesses();
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    check_record(q, faults[i]);
    if (h_.job(younger[i]).done) h_.fail(format("queue %u: the aborted younger job got a record", q));
    remove_rules(q);
    h_.resume(q);
  }
  fill_bystanders();
}

// Queue resets swept across the abort of each fault kind: before the fault, while ABORTING, with the record's B
// outstanding and in FAULTED. A record whose B returns during the reset must be counted and loaded into the fault
// registers
void FaultCountTest::reset_sweep() {
  const Kind kinds[] = {Kind::kDescMode,       Kind::kIndex,          Kind::kGatherSlverr, Kind::kDescReadDecerr,
                        Kind::kCsrReadSlverr,  Kind::kWriteDecerr,    Kind::kRowptr,       Kind::kGatherDecerr};
  const unsigned kinds_count = sizeof kinds / sizeof kinds[0];
  std::map<uint32_t, unsigned> states;
  unsigned during = 0, before = 0, none = 0;
  PortConfig& mem = h_.mem_port->config();
  unsigned write_min = mem.write_latency_min, write_max = mem.write_latency_max;
  mem.write_latency_min = 300;
  mem.write_latency_max = 500;
  for (unsigned step = 0; step < kSweepSteps; ++step) {
    unsigned q = victim(step % kVictims);
    Kind kind = kinds[step % kinds_count];
    fill_bystanders();
    h_.add_job(q, h_.make_descriptor(q, clean_spec(tag_++)));
    uint64_t id = add_fault(q, kind, tag_++);
    h_.add_job(q, h_.make_descriptor(q, clean_spec(tag_++)));
    h_.ring_doorbell(q);

    // Every third step resets once the record's W is sent and its B is held by the slow write latency. The next
    // waits for the abort to start, then for a delay that grows with the step or for the record and FAULTED. The
    // last resets at a delay after the doorbell, so the fault itself may come while the queue resets
    if (step % 3 == 0) {
      h_.wait_until([&] { return h_.job(id).pending_at_record_own >= 0; }, 40000,
                    format("fault record of queue %u sent", q));
    } else if (step % 3 == 1) {
      uint64_t limit = h_.cycle + 20000;
      uint32_t state = HGM_QSTATE_ACTIVE;
      while (state == HGM_QSTATE_ACTIVE && !h_.job(id).done) {
        if (h_.cycle > limit) h_.fail(format("queue %u never started to abort", q));
        state = h_.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK;
      }
      if ((step / 3) % 2 == 1) {
        h_.wait_until([&] { return h_.job(id).done; }, 40000, format("fault record of queue %u", q));
        h_.run(40);
      } else {
        h_.run(200 * (step / 3));
      }
    } else {
      h_.run(100 + 40 * step);
    }
    uint32_t code = h_.read_reg(HGM_Q(q, HGM_Q_FAULT_CODE));
    uint32_t row = h_.read_reg(HGM_Q(q, HGM_Q_FAULT_ROW));
    uint32_t nnz = h_.read_reg(HGM_Q(q, HGM_Q_FAULT_NNZ));
    uint32_t state = h_.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK;
    ++states[state];
    uint64_t reset_cycle = h_.cycle;

    h_.queue_reset(q);
    remove_rules(q);

    // A record loads the fault registers and the counter whenever it lands, and without one they keep their values
    const Job& job = h_.job(id);
    uint32_t expected[4] = {code, row, nnz, static_cast<uint32_t>(h_.queue(q).faults)};
    if (job.faulted) {
      ++(job.record_cycle >= reset_cycle ? during : before);
      expected[0] = job.code | (static_cast<uint32_t>(job.index) << 16);
      expected[1] = job.fault_row;
      expected[2] = job.fault_nnz;
    } else {
      ++none;
    }
    const uint32_t regs[4] = {HGM_Q_FAULT_CODE, HGM_Q_FAULT_ROW, HGM_Q_FAULT_NNZ, HGM_Q_CNT_FAULTS};
    const char* const names[4] = {"FAULT_CODE", "FAULT_ROW", "FAULT_NNZ", "CNT_FAULTS"};
    std::string wrong;
    for (int i = 0; i < 4; ++i) {
      uint32_t got = h_.read_reg(HGM_Q(q, regs[i]));
      if (got != expected[i]) wrong += format(" %s reads %#x, expected %#x;", names[i], got, expected[i]);
    }
    if (!wrong.empty()) {
      h_.fail(format("queue %u reset from state %u at cycle %" PRIu64 " (%s, record B %s%" PRIu64 "):%s", q, state,
                     reset_cycle, kKindNames[static_cast<unsigned>(kind)], job.faulted ? "at cycle " : "none",
                     job.faulted ? job.record_cycle : 0, wrong.c_str()));
    }
    h_.check_counters(q);
    h_.write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_FAULT);
    h_.enable_queue(q, true);
  }
  mem.write_latency_min = write_min;
  mem.write_latency_max = write_max;
  h_.note(format("reset sweep: %u queue resets, %u in ACTIVE, %u in ABORTING, %u in FAULTED; records before the "
                 "reset %u, during it %u, none %u",
                 kSweepSteps, states[HGM_QSTATE_ACTIVE], states[HGM_QSTATE_ABORTING], states[HGM_QSTATE_FAULTED],
                 before, during, none));
  if (states[HGM_QSTATE_ABORTING] == 0 || states[HGM_QSTATE_FAULTED] == 0 || during == 0) {
    h_.fail("the reset sweep never reset a queue in ABORTING, in FAULTED, or with its record's B outstanding");
  }
}

// Quiesce set once every victim has dispatched a job that will fault. Those faults are recorded and counted before
// QUIESCED, a resume while quiesced fetches nothing, and any fault not yet dispatched runs after the release
void FaultCountTest::quiesce_round() {
  std::vector<uint64_t> faults(kVictims);
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    h_.add_job(q, h_.make_descriptor(q, clean_spec(tag_++)));
    faults[i] = add_fault(q, static_cast<Kind>((i * 2 + 1) % kKinds), tag_++);
  }
  fill_bystanders();
  for (unsigned i = 0; i < kVictims; ++i) h_.ring_doorbell(victim(i));

  // Wait until FETCH has passed every faulting descriptor
  uint64_t limit = h_.cycle + 20000;
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    uint16_t index = h_.job(faults[i]).index;
    while (static_cast<uint16_t>((h_.read_reg(HGM_Q(q, HGM_Q_FETCH)) & 0xFFFF) - index - 1) >= 0x8000) {
      if (h_.cycle > limit) h_.fail(format("queue %u never fetched descriptor %u", q, index));
    }
  }
  h_.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);
  uint64_t start = h_.cycle;
  uint64_t records_at_quiesce = h_.records_seen();
  while (!(h_.read_reg(HGM_STATUS) & HGM_STATUS_QUIESCED)) {
    if (h_.cycle - start > 100000) h_.fail("QUIESCED never set");
    for (unsigned i = 0; i < kVictims; ++i) access(victim(i), 0);
  }
  check_accesses();

  // Nothing moves once quiesced, and the records so far are counted
  uint64_t records = h_.records_seen();
  uint64_t quiescing = 0;
  for (uint64_t id : faults) quiescing += h_.job(id).done && h_.job(id).record_cycle >= start;
  quiesce_faults_ += quiescing;
  h_.run(1000);
  if (h_.records_seen() != records) h_.fail("a record was written after QUIESCED");
  unsigned recorded = 0;
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    h_.check_counters(q);
    if (!h_.job(faults[i]).done) continue;
    ++recorded;
    check_record(q, faults[i]);
    remove_rules(q);
    h_.resume(q);
  }
  h_.run(1000);
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    h_.expect_reg(HGM_Q(q, HGM_Q_FETCH), h_.queue(q).head, 0xFFFF, "FETCH of a queue resumed while quiesced");
  }
  h_.note(format("quiesce: %u of %u faults recorded before QUIESCED, %" PRIu64 " of them after QUIESCE was set, %"
                 PRIu64 " records in all while quiescing",
                 recorded, kVictims, quiescing, records - records_at_quiesce));

  // Release, then the rest fault as usual
  h_.write_reg(HGM_CTRL, 0);
  std::vector<uint64_t> rest;
  for (unsigned i = 0; i < kVictims; ++i) {
    if (!h_.job(faults[i]).done) rest.push_back(faults[i]);
  }
  storm(rest, 200000);
  check_accesses();
  for (unsigned i = 0; i < kVictims; ++i) {
    unsigned q = victim(i);
    if (std::find(rest.begin(), rest.end(), faults[i]) == rest.end()) continue;
    check_record(q, faults[i]);
    remove_rules(q);
    h_.resume(q);
  }
}

void FaultCountTest::run() {
  setup();
  fill_bystanders();
  h_.run(2000);

  // Kinds of one source on every victim, so their aborts overlap, then every kind mixed
  const std::vector<std::vector<Kind>> rounds = {
      {Kind::kDescMode, Kind::kDescWindow, Kind::kDescAlign, Kind::kDescRange, Kind::kDescCap},
      {Kind::kGatherSlverr, Kind::kGatherDecerr},
      {Kind::kDescReadSlverr, Kind::kCsrReadSlverr, Kind::kDescReadDecerr, Kind::kCsrReadDecerr},
      {Kind::kIndex, Kind::kWriteSlverr, Kind::kRowptr, Kind::kWriteDecerr},
  };
  int round = 0;
  for (const auto& kinds : rounds) burst_round(round++, kinds);
  std::vector<Kind> mixed;
  for (unsigned i = 0; i < kVictims; ++i) mixed.push_back(static_cast<Kind>((i * 2) % kKinds));
  burst_round(round, mixed);
  h_.note(format("%" PRIu64 " faults checked; %" PRIu64 " fault records had their B inside a register access of "
                 "their queue", faults_checked_, overlaps_));
  if (overlaps_ == 0) h_.fail("no fault record's B fell inside a register access of its queue");

  quiesce_round();
  if (quiesce_faults_ == 0) h_.fail("no fault record landed between QUIESCE and QUIESCED");
  reset_sweep();

  // Drain and compare every counter
  h_.wait_done();
  for (unsigned i = 0; i < kVictims + kBystanders; ++i) h_.check_counters(i);
  uint64_t faults = 0;
  for (unsigned i = 0; i < kVictims; ++i) faults += h_.queue(victim(i)).faults;
  h_.note(format("%" PRIu64 " fault records counted on %u queues; bystander outputs and counters match the model",
                 faults, kVictims));
}

}  // namespace

void test_fault_count(Harness& h) {
  FaultCountTest test(h);
  test.run();
}
