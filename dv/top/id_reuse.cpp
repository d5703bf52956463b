// Gather ID reuse and abort tests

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
constexpr unsigned kHeldQueues = 4;
constexpr unsigned kReuseQueues = 4;
constexpr uint32_t kReuseRows = 4;
constexpr unsigned kRepeatFaults = 10;
constexpr uint32_t kFaultingSlots = 12;
#else
constexpr unsigned kHeldQueues = 6;
constexpr unsigned kReuseQueues = 6;
constexpr uint32_t kReuseRows = 8;
constexpr unsigned kRepeatFaults = 24;
constexpr uint32_t kFaultingSlots = 24;
#endif

// An ID counts as reused at once when it is back on AR within this many cycles of its last beat
constexpr uint64_t kReuseWindow = 64;

void quick_gather(Harness& h, double share) {
  PortConfig& config = h.gather->config();
  config.quick_share = share;
  config.quick_latency_min = 2;
  config.quick_latency_max = 6;
}

uint32_t queue_state(Harness& h, unsigned q) { return h.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK; }

const char* state_name(uint32_t state) {
  static const char* const names[] = {"DISABLED", "ACTIVE", "ABORTING", "FAULTED", "RESETTING"};
  return state < 5 ? names[state] : "unknown";
}

// Columns drawn below a limit, one per nonzero the spec can produce
CsrSpec columns_below(Harness& h, CsrSpec spec, uint32_t limit) {
  spec.columns.clear();
  for (uint32_t i = 0; i < spec.rows * spec.nnz_max; ++i) spec.columns.push_back(static_cast<uint32_t>(h.rng() % limit));
  return spec;
}

// Time from each burst's last beat to the next AR on its ID
class ReuseProbe {
 public:
  explicit ReuseProbe(Harness& h) : h_(h) {
    h_.on_gather_beat = [this](uint32_t id, uint64_t, uint8_t resp, uint64_t cycle) {
      if (resp == kRespDecerr) {
        decerr_id_ = id;
        decerr_cycle_ = cycle;
      }
    };
    h_.on_gather_done = [this](uint32_t id, uint64_t cycle) {
      freed_[id] = cycle;
      if (decerr_cycle_ == cycle && decerr_id_ == id) {
        watching_ = true;
        last_decerr_ = true;
        watched_id_ = id;
        outstanding_ = h_.gather->reads_outstanding();
      }
    };
    h_.on_gather_address = [this](uint32_t id, uint64_t, uint64_t cycle) {
      auto found = freed_.find(id);
      if (found == freed_.end()) return;
      uint64_t gap = cycle - found->second;
      ++reused_;
      quick_reuses_ += gap <= kReuseWindow;
      shortest_ = std::min(shortest_, gap);
      if (watching_ && id == watched_id_) {
        watching_ = false;
        watched_gap_ = gap;
      }
    };
  }

  ~ReuseProbe() {
    h_.on_gather_beat = nullptr;
    h_.on_gather_done = nullptr;
    h_.on_gather_address = nullptr;
  }

  void arm() {
    last_decerr_ = watching_ = false;
    watched_gap_ = ~0ull;
  }

  bool last_decerr() const { return last_decerr_; }
  uint32_t watched_id() const { return watched_id_; }
  uint64_t watched_gap() const { return watched_gap_; }
  size_t outstanding() const { return outstanding_; }
  uint64_t reused() const { return reused_; }
  uint64_t quick_reuses() const { return quick_reuses_; }
  uint64_t shortest() const { return shortest_; }

 private:
  Harness& h_;
  std::map<uint32_t, uint64_t> freed_;
  uint32_t decerr_id_ = ~0u;
  uint64_t decerr_cycle_ = 0;
  bool last_decerr_ = false;
  bool watching_ = false;
  uint32_t watched_id_ = 0;
  uint64_t watched_gap_ = ~0ull;
  size_t outstanding_ = 0;
  uint64_t reused_ = 0;
  uint64_t quick_reuses_ = 0;
  uint64_t shortest_ = ~0ull;
};

}  // namespace

// A queue reset, then a bad-index fault, while granted bursts of the queue wait for ARREADY
void test_held_ar_abort(Harness& h) {
  const unsigned victim = 0;
  fast_memory(h);
  for (unsigned q = 0; q < kHeldQueues; ++q) {
    h.make_table(q, 0, table(256, 128, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
  }
  uint16_t tag = 1;

  for (int round = 0; round < 2; ++round) {
    bool reset = round == 0;
    const Window& window = h.queue(victim).windows[0];
    QueueSoft& soft = h.queue(victim);
    uint64_t done_before = soft.jobs_done, faults_before = soft.faults;

    // Hold AR, start the victim first so its burst is the one held
    h.gather->config().ar_ready = 0.0;
    uint64_t bursts_before = h.gather->read_bursts();
    uint64_t first = 0;
    if (reset) {
      first = h.add_job(victim, h.make_descriptor(victim, csr(16, 8, 12, tag++)));
    } else {
      CsrSpec bad = columns_below(h, csr(12, 8, 8, tag++), window.rows);
      bad.columns[10] = window.rows;
      first = h.add_job(victim, h.make_descriptor(victim, bad));
    }
    h.add_job(victim, h.make_descriptor(victim, csr(8, 4, 10, tag++)));
    h.ring_doorbell(victim);
    h.wait_until([&] { return h.gather_ar_owner() == static_cast<int>(victim); }, 5000,
                 "the victim's first burst on AR");

    // Start the other queues, and let grants pile up behind the held burst
    for (unsigned q = 0; q < kHeldQueues; ++q) {
      if (q == victim) continue;
      for (int j = 0; j < 2; ++j) h.add_job(q, h.make_descriptor(q, csr(8, 4, 10, tag++)));
      h.ring_doorbell(q);
    }
    h.run(400);
    if (!h.gather_ar_waiting() || h.gather_ar_owner() != static_cast<int>(victim)) {
      h.fail("the victim's burst is no longer waiting on AR");
    }
    if (h.gather->read_bursts() != bursts_before) h.fail("a burst was accepted while ARREADY was low");

    // Abort with AR still held
    if (reset) {
      h.note("queue reset of the victim while its granted bursts wait for ARREADY");
      h.start_queue_reset(victim);
    } else {
      h.note("bad index at nonzero 10 of the victim while its granted bursts wait for ARREADY");
      uint64_t start = h.cycle;
      uint32_t state = queue_state(h, victim);
      while (state != HGM_QSTATE_ABORTING && state != HGM_QSTATE_FAULTED) {
        if (h.cycle - start > 20000) h.fail("the bad index raised no abort while AR was held");
        h.run(16);
        state = queue_state(h, victim);
      }
    }
    h.run(2000);
    uint32_t held_state = queue_state(h, victim);
    if (!h.gather_ar_waiting()) h.fail("AR no longer valid while ARREADY is low");
    h.note(format("after 2,000 cycles with AR held the victim is %s", state_name(held_state)));

    // Release AR, count the victim's bursts granted before the abort, and let everything drain
    uint64_t victim_bursts = 0;
    h.on_gather_address = [&](uint32_t, uint64_t addr, uint64_t) {
      victim_bursts += h.table_owner(addr) == static_cast<int>(victim);
    };
    h.gather->config().ar_ready = 0.8;
    if (reset) {
      h.finish_queue_reset(victim, 100000);
      if (soft.jobs_done != done_before || soft.faults != faults_before) {
        h.fail("a record was written for a job of the reset queue");
      }
      h.note(format("queue reset done after AR was released, %" PRIu64 " bursts of the reset jobs issued",
                    victim_bursts));
      if (victim_bursts == 0) h.fail("no granted burst of the reset queue was held on AR");
      h.on_gather_address = nullptr;
      h.configure_queue(victim, 4);
      for (int j = 0; j < 3; ++j) h.submit(victim, csr(8, 4, 10, tag++));
    } else {
      expect_fault(h, victim, first, HGM_FAULT_INDEX_RANGE);
      h.note(format("fault record written after AR was released, %" PRIu64 " bursts of the aborted jobs issued",
                    victim_bursts));
      if (victim_bursts == 0) h.fail("no granted burst of the faulting queue was held on AR");
      h.on_gather_address = nullptr;
      h.resume(victim);
    }
    h.wait_done(-1, true, 400000);
    h.note(format("round %d: every queue drained, %" PRIu64 " gather bursts since AR was held", round,
                  h.gather->read_bursts() - bursts_before));
  }
  for (unsigned q = 0; q < kHeldQueues; ++q) h.check_counters(q);
  h.expect_reg(HGM_ERR_STATUS, 0, ~0u, "ERR_STATUS after the held-AR aborts");
}

// DECERR on the last beat of a burst whose ID is taken again at once, under ID-bound load
void test_decerr_reuse(Harness& h) {
  const uint32_t rows = 512;
  const uint32_t clean_limit = rows - 2;
  const uint32_t poison = rows - 1;
  const uint32_t poison_row = 2;
  h.log_records = false;
  target_memory(h);
  quick_gather(h, 0.3);

  // Hold the slow bursts longer than the target memory does. The quick share shortens the mean hold, and the IDs
  // must still run out before the grant rate does, or a freed ID waits behind others in the pool
  h.gather->config().read_latency_min = 400;
  h.gather->config().read_latency_max = 600;

  // One-beat rows in window 0, two-beat rows at a 4-byte offset in window 1
  for (unsigned q = 0; q < kReuseQueues; ++q) {
    h.make_table(q, 0, table(rows, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    TableSpec shifted = table(rows, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q));
    shifted.offset = 4;
    h.make_table(q, 1, shifted);
    h.configure_queue(q, 4);
  }
  ReuseProbe probe(h);
  uint16_t tag = 1;
  auto top_up = [&] {
    for (unsigned q = 0; q < kReuseQueues; ++q) {
      if (h.queue(q).faulted) continue;
      top_up_queue(h, q, 2, [&] { return columns_below(h, csr(kReuseRows, 20, 60, tag++), clean_limit); });
    }
  };
  top_up();
  for (int i = 0; i < 30; ++i) {
    top_up();
    h.run(200);
  }

  // Rotate over the queues and alternate the row shape
  const unsigned rounds = 8;
  std::vector<uint64_t> expected_faults(kReuseQueues, 0);
  uint64_t worst_gap = 0;
  for (unsigned round = 0; round < rounds; ++round) {
    unsigned q = round % kReuseQueues;
    unsigned w = (round + round / kReuseQueues) % 2;
    const Window& window = h.queue(q).windows[w];

    // Poisoned nonzero 15 (row 2) on the last table row, which no clean job reads
    CsrSpec spec = columns_below(h, csr(6, 6, 6, tag++), clean_limit);
    spec.window = w;
    spec.columns[poison_row * 6 + 3] = poison;
    ErrorRule rule;
    rule.lo = window.base + static_cast<uint64_t>(poison) * window.stride;
    rule.hi = rule.lo + 64;
    rule.resp = kRespDecerr;
    rule.beat = -2;
    rule.owner = static_cast<int>(q);
    h.gather->rules().push_back(rule);
    uint64_t id = h.add_job(q, h.make_descriptor(q, spec));
    h.job(id).allowed_codes = {HGM_FAULT_GATHER_DECERR};
    h.job(id).may_succeed = false;
    h.ring_doorbell(q);
    probe.arm();

    uint64_t start = h.cycle;
    while (!h.job(id).done) {
      top_up();
      h.run(200);
      if (h.cycle - start > 200000) h.fail("no record for the poisoned job");
    }
    const Job& job = expect_fault(h, q, id, HGM_FAULT_GATHER_DECERR);
    ++expected_faults[q];
    if (job.fault_row != poison_row || job.fault_nnz != 0) {
      h.fail(format("fault record names row %u nonzero %u, expected row %u nonzero 0", job.fault_row, job.fault_nnz,
                    poison_row));
    }
    if (h.gather->rules().front().hits != 1) h.fail("the DECERR rule did not fire exactly once");
    if (!probe.last_decerr()) h.fail("the DECERR was not on the last beat of its burst");
    if (probe.watched_gap() > kReuseWindow) {
      h.fail(format("ID %u was not reused within %" PRIu64 " cycles of its DECERR beat, with %zu bursts outstanding",
                    probe.watched_id(), kReuseWindow, probe.outstanding()));
    }
    worst_gap = std::max(worst_gap, probe.watched_gap());
    h.note(format("round %u: queue %u %s rows, DECERR on ID %u with %zu bursts outstanding, reused %" PRIu64
                  " cycles later, record row %u",
                  round, q, w ? "two-beat" : "one-beat", probe.watched_id(), probe.outstanding(), probe.watched_gap(),
                  job.fault_row));
    h.gather->rules().clear();
    h.resume(q);
  }
  h.wait_done(-1, true, 400000);

  // Only the poisoned jobs faulted, and no beat was taken as stray
  for (unsigned q = 0; q < kReuseQueues; ++q) {
    if (h.queue(q).faults != expected_faults[q]) {
      h.fail(format("queue %u wrote %" PRIu64 " fault records, expected %" PRIu64, q, h.queue(q).faults,
                    expected_faults[q]));
    }
    h.check_counters(q);
  }
  h.expect_reg(HGM_ERR_STATUS, 0, ~0u, "ERR_STATUS after reuse at once");
  if (h.gather->quick_bursts() == 0) h.fail("no quick burst was served");
  h.note(format("%u DECERR IDs reused within %" PRIu64 " cycles; %" PRIu64 " of %" PRIu64
                " bursts took an ID within %" PRIu64 " cycles of its last beat, shortest %" PRIu64 " cycles",
                rounds, worst_gap, probe.quick_reuses(), probe.reused(), kReuseWindow, probe.shortest()));
}

// One queue faults again and again on bad indices under a slot cap while every other queue runs
void test_repeat_faults(Harness& h) {
  const unsigned faulting = queues() - 1;
  h.log_records = false;
  target_memory(h);
  quick_gather(h, 0.25);

  // One-beat and four-beat rows on the busy queues, four-beat rows on the faulting one
  for (unsigned q = 0; q < faulting; ++q) {
    TableSpec spec = q % 2 ? table(512, 128, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q))
                           : table(1024, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q));
    h.make_table(q, 0, spec);
    h.configure_queue(q, 3);
  }
  h.make_table(faulting, 0, table(512, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(faulting)));
  h.configure_queue(faulting, 3);
  h.set_caps(faulting, Caps{kFaultingSlots, kFaultingSlots, 0xFFFF, 0xFFFF});
  const Window& window = h.queue(faulting).windows[0];

  uint16_t tag = 1;
  std::vector<uint64_t> bad_jobs;
  auto add_bad = [&] {
    CsrSpec spec = columns_below(h, csr(12, 8, 8, tag++), window.rows);
    spec.columns[16 + h.rng() % 72] = window.rows + static_cast<uint32_t>(h.rng() % 3);
    bad_jobs.push_back(h.add_job(faulting, h.make_descriptor(faulting, spec)));
  };
  auto top_up = [&] {
    for (unsigned q = 0; q < faulting; ++q) top_up_queue(h, q, 2, [&] { return csr(6, 2, 12, tag++); });
  };
  h.note(format("queue %u faults on a bad index in every job, slot and beat caps %u, %u busy queues", faulting,
                kFaultingSlots, faulting));

  // Two bad jobs in the ring, so each fault also aborts a younger one
  top_up();
  add_bad();
  add_bad();
  h.ring_doorbell(faulting);
  size_t checked = 0;
  uint64_t start = h.cycle;
  while (checked < kRepeatFaults) {
    top_up();
    h.run(200);
    if (h.cycle - start > 1500000) h.fail("the faulting queue stopped faulting");
    if (!h.queue(faulting).faulted) continue;

    // The oldest bad job holds the record
    uint64_t id = bad_jobs[checked];
    expect_fault(h, faulting, id, HGM_FAULT_INDEX_RANGE);
    ++checked;
    if (checked + 1 < kRepeatFaults) add_bad();
    h.ring_doorbell(faulting);
    h.resume(faulting);
  }
  h.wait_done(-1, true, 400000);

  // Count the aborts and the other queues' work
  QueueSoft& soft = h.queue(faulting);
  if (soft.faults != kRepeatFaults || soft.jobs_done != 0) {
    h.fail(format("faulting queue wrote %" PRIu64 " fault and %" PRIu64 " completion records, expected %u and 0",
                  soft.faults, soft.jobs_done, kRepeatFaults));
  }
  uint64_t jobs = 0;
  for (unsigned q = 0; q < faulting; ++q) {
    if (h.queue(q).jobs_done == 0) h.fail(format("queue %u completed nothing", q));
    jobs += h.queue(q).jobs_done;
    h.check_counters(q);
  }
  h.check_counters(faulting);
  uint64_t worst = 0, worst_own = 0;
  for (const AbortSpan& span : h.abort_spans()) {
    if (span.queue != faulting) continue;
    worst = std::max(worst, span.cycles);
    worst_own = std::max(worst_own, span.own);
  }
  h.note(format("%" PRIu64 " aborts counted, CNT_FAULTS agrees, worst abort %" PRIu64 " cycles (%" PRIu64
                " without memory waits); %" PRIu64 " jobs of the other queues matched the model",
                soft.faults, worst, worst_own, jobs));
}
