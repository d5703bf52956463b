// Pause, long-row share and reset-end races

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "svdpi.h"
#include "test_common.h"

namespace {

constexpr unsigned kShared = HGM_ACC_VECTORS - 8 * HGM_NUM_QUEUES;

// Latest shared counts and claim of the arbiter
struct PauseProbe {
  uint64_t samples = 0;
  uint32_t held[16] = {};
  bool claim = false;
  unsigned claim_queue = 0;
  std::function<void()> listener;
};
PauseProbe probe;

}  // namespace

extern "C" void hgm_pause_sample(const svBitVecVal* held, int claim_valid, int claim_queue) {
  ++probe.samples;
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) probe.held[q] = (held[q / 2] >> (16 * (q % 2))) & 0xFFFFu;
  probe.claim = claim_valid != 0;
  probe.claim_queue = static_cast<unsigned>(claim_queue);
  if (probe.listener) probe.listener();
}

namespace {

uint32_t held(unsigned q) { return probe.held[q]; }

uint32_t held_total() {
  uint32_t total = 0;
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) total += probe.held[q];
  return total;
}

bool claimed_by(unsigned q) { return probe.claim && probe.claim_queue == q; }

// Sample hook of one test, removed when the test ends or fails
class ProbeListener {
 public:
  explicit ProbeListener(std::function<void()> listener) {
    probe = PauseProbe{};
    probe.listener = std::move(listener);
  }
  ~ProbeListener() { probe.listener = nullptr; }
};

void require_probe(Harness& h) {
  if (probe.samples == 0) h.fail("the arbiter probe gave no sample, so nothing here can be checked");
}

// Gather requests of chosen rows, told apart by the table rows their columns name
class RowWatch {
 public:
  explicit RowWatch(Harness& h) : h_(h) {
    h_.on_gather_address = [this](uint32_t, uint64_t addr, uint64_t when) {
      for (Row& row : rows_) {
        if (addr < row.lo || addr >= row.hi) continue;
        if (row.requests++ == 0) row.first_ar = when;
      }
    };
  }
  ~RowWatch() { h_.on_gather_address = nullptr; }

  // Each row takes its columns from its own span of the window, in turn
  int add(unsigned q, unsigned w, uint32_t first_column, uint32_t span) {
    const hgm_model::Window& window = h_.queue(q).windows[w];
    if (first_column + span > window.rows) h_.fail("test error: row span past the table");
    Row row;
    row.first_column = first_column;
    row.span = span;
    row.lo = window.base + static_cast<uint64_t>(first_column) * window.stride;
    row.hi = row.lo + static_cast<uint64_t>(span) * window.stride;
    rows_.push_back(row);
    return static_cast<int>(rows_.size() - 1);
  }

  std::vector<uint32_t> columns(int index, uint32_t nnz) const {
    const Row& row = rows_[index];
    std::vector<uint32_t> list(nnz);
    for (uint32_t k = 0; k < nnz; ++k) list[k] = row.first_column + k % row.span;
    return list;
  }

  uint64_t requests(int index) const { return rows_[index].requests; }
  uint64_t first_ar(int index) const { return rows_[index].first_ar; }
  void clear() { rows_.clear(); }

 private:
  struct Row {
    uint32_t first_column = 0;
    uint32_t span = 0;
    uint64_t lo = 0, hi = 0;
    uint64_t requests = 0;
    uint64_t first_ar = 0;
  };
  Harness& h_;
  std::vector<Row> rows_;
};

// One job of watched rows, with nnz[i] nonzeros in row i
uint64_t add_watched_job(Harness& h, RowWatch& watch, unsigned q, unsigned w, const std::vector<int>& rows,
                         const std::vector<uint32_t>& nnz, uint16_t tag) {
  CsrSpec spec = csr(static_cast<uint32_t>(rows.size()), 1, 1, tag);
  spec.window = w;
  for (size_t i = 0; i < rows.size(); ++i) {
    spec.row_nnz.push_back(nnz[i]);
    std::vector<uint32_t> list = watch.columns(rows[i], nnz[i]);
    spec.columns.insert(spec.columns.end(), list.begin(), list.end());
  }
  return h.add_job(q, h.make_descriptor(q, spec));
}

void wait_for(Harness& h, const std::function<bool()>& condition, uint64_t limit, const std::string& what,
              const std::function<void()>& between = nullptr) {
  uint64_t start = h.cycle;
  while (!condition()) {
    if (h.cycle - start > limit) {
      h.fail(format("timed out after %" PRIu64 " cycles waiting for %s (shared held %u of %u)", limit, what.c_str(),
                    held_total(), kShared));
    }
    if (between) between();
    h.tick();
  }
}

// Gather memory with AR always ready and no gaps, and a quick memory port
void gather_latency(Harness& h, unsigned latency_min, unsigned latency_max) {
  fast_memory(h);
  PortConfig& gather = h.gather->config();
  gather.read_latency_min = latency_min;
  gather.read_latency_max = latency_max;
  gather.ar_ready = 1.0;
  gather.r_gap = 0.0;
  PortConfig& mem = h.mem_port->config();
  mem.aw_ready = mem.w_ready = mem.ar_ready = 1.0;
  mem.r_gap = 0.0;
  mem.b_gap = 0.0;
}

void set_caps(Harness& h, unsigned q, uint32_t beats, uint32_t acc, uint32_t chunks) {
  h.set_caps(q, hgm_model::Caps{beats, 0xFFFF, acc, chunks});
}

// Mark jobs whose doorbell went out in a register batch
void mark_submitted(Harness& h, unsigned q) {
  for (auto& entry : h.queue(q).outstanding) {
    Job& job = h.job(entry.second);
    if (!job.submitted) {
      job.submitted = true;
      job.submit_cycle = h.cycle;
    }
  }
}

}  // namespace

// ENABLE cleared while the queue's staged row waits for shared space as the first waiter. Other queues hold the
// whole shared space with slow rows, one request in flight per queue. The paused queue has no beat cap, because a
// waiter whose request does not fit its caps is passed over. Rows of four nonzeros are staged at once, so no row
// waits for a CSR chunk
void test_race_disable_waiters(Harness& h) {
  const unsigned paused = 0;
  const uint32_t user_nnz = 4;
  gather_latency(h, 1000, 1200);
  h.log_records = false;

  // Set up eight-vector rows on every queue (BF16 dim 256, 8 beats aligned)
  for (unsigned q = 0; q < queues(); ++q) {
    h.make_table(q, 0, table(1024, 256, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
    if (q != paused) set_caps(h, q, hgm_model::max_request_beats(h.queue(q).windows[0]), 0xFFFF, 0xFFFF);
  }
  RowWatch watch(h);
  uint64_t last_paused_claim = 0, foreign_claim = 0;
  unsigned foreign_queue = 0;
  int waiting_row = -1;
  ProbeListener listener([&] {
    if (claimed_by(paused)) last_paused_claim = h.cycle;
    if (waiting_row >= 0 && watch.requests(waiting_row) == 0 && probe.claim && probe.claim_queue != paused &&
        foreign_claim == 0) {
      foreign_claim = h.cycle;
      foreign_queue = probe.claim_queue;
    }
  });

  // Fill every reservation and every shared region: one shared block per user, two for the last
  uint16_t tag = 1;
  for (unsigned q = 1; q < queues(); ++q) {
    uint32_t rows = q + 1 == queues() ? 3 : 2;
    h.submit(q, csr(rows, user_nnz, user_nnz, tag++));
  }
  wait_for(h, [&] { return held_total() == kShared; }, 30000, "the users to hold the whole shared space");
  require_probe(h);
  h.note(format("users hold all %u shared vectors", kShared));

  // Two dispatched jobs of two rows each, and two more in the ring behind them
  std::vector<int> first_rows{watch.add(paused, 0, 0, 64), watch.add(paused, 0, 64, 64)};
  std::vector<int> second_rows{watch.add(paused, 0, 128, 64), watch.add(paused, 0, 192, 64)};
  std::vector<uint64_t> dispatched{
      add_watched_job(h, watch, paused, 0, first_rows, {4, 4}, tag++),
      add_watched_job(h, watch, paused, 0, second_rows, {4, 4}, tag++)};
  std::vector<uint64_t> held_back{h.add_job(paused, h.make_descriptor(paused, csr(2, 4, 4, tag++))),
                                  h.add_job(paused, h.make_descriptor(paused, csr(1, 4, 4, tag++)))};
  h.ring_doorbell(paused);

  // Wait until one first-job row runs in the reservation and the other waits as the first waiter
  auto waiting = [&] {
    int without = 0;
    for (int row : first_rows) without += watch.requests(row) == 0;
    return without == 1 && claimed_by(paused) && held(paused) == 0 && held_total() == kShared;
  };
  wait_for(h, waiting, 30000, "queue 0 to wait for shared space as the first waiter");
  waiting_row = watch.requests(first_rows[0]) == 0 ? first_rows[0] : first_rows[1];
  uint64_t waited_from = h.cycle;

  // Clear ENABLE and confirm the row was still waiting when the write was answered
  h.enable_queue(paused, false);
  uint64_t written = h.cycle;
  if (watch.requests(waiting_row) != 0) {
    h.fail("the waiting row of queue 0 was granted during the ENABLE write, so the write did not meet a waiter");
  }
  uint32_t fetch = h.read_reg(HGM_Q(paused, HGM_Q_FETCH)) & 0xFFFF;
  h.note(format("ENABLE of queue 0 cleared at cycle %" PRIu64 " while its row waited as the first waiter with the "
                "shared space full, FETCH %u",
                written, fetch));
  if (fetch != dispatched.size()) h.fail(format("FETCH reads %u at the ENABLE write, expected 2", fetch));

  // The waiting row keeps its place and gets its block
  wait_for(h, [&] { return watch.requests(waiting_row) != 0; }, 200000, "the waiting row of the disabled queue");
  uint64_t granted = watch.first_ar(waiting_row);
  h.note(format("the waiting row issued its first request %" PRIu64 " cycles after the write (waited %" PRIu64
                " cycles in all); queue 0 last held the claim at cycle %" PRIu64,
                granted - written, granted - waited_from, last_paused_claim));
  std::vector<std::string> problems;
  if (last_paused_claim + 16 < granted) {
    problems.push_back(format("queue 0 lost the claim %" PRIu64 " cycles after ENABLE was cleared and its waiting row "
                              "was granted %" PRIu64 " cycles later",
                              last_paused_claim > written ? last_paused_claim - written : 0,
                              granted - last_paused_claim));
  }
  if (foreign_claim != 0) {
    problems.push_back(format("queue %u held the claim at cycle %" PRIu64 " while the disabled queue still waited",
                              foreign_queue, foreign_claim));
  }
  for (const std::string& problem : problems) h.note("problem: " + problem);

  // Every dispatched job finishes with the model's results, and nothing more is fetched
  wait_for(h, [&] { return h.job(dispatched[0]).done && h.job(dispatched[1]).done; }, 200000,
           "the dispatched jobs of the disabled queue");
  for (uint64_t id : dispatched) {
    if (h.job(id).faulted) h.fail("a dispatched job of the disabled queue faulted");
  }
  uint64_t finished = h.cycle;
  h.wait_until([&] { return (h.read_reg(HGM_Q(paused, HGM_Q_STATE)) & HGM_Q_STATE_IDLE) != 0; }, 2000,
               "Q_STATE.IDLE of the disabled queue");
  h.run(2000);
  h.expect_reg(HGM_Q(paused, HGM_Q_STATE), HGM_QSTATE_DISABLED | HGM_Q_STATE_IDLE,
               HGM_Q_STATE_MASK | HGM_Q_STATE_IDLE, "Q_STATE of the disabled queue");
  h.expect_reg(HGM_Q(paused, HGM_Q_FETCH), fetch, 0xFFFF, "FETCH while disabled");
  h.expect_reg(HGM_Q(paused, HGM_Q_HEAD), fetch, 0xFFFF, "HEAD while disabled");
  for (uint64_t id : held_back) {
    if (h.job(id).desc_cycle != 0 || h.job(id).done) h.fail("a descriptor of the disabled queue was fetched");
  }
  h.note(format("both dispatched jobs finished %" PRIu64 " cycles after the write; 2,000 cycles later FETCH and HEAD "
                "read %u and the two jobs behind them were not fetched",
                finished - written, fetch));

  // Enabled again, the queue runs the rest
  h.enable_queue(paused, true);
  h.wait_done(-1, true, 400000);
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
  h.note("every queue finished and every job matched the model");
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}

// A 2,000-nonzero row of dimension 1,024 at the floor of its beat cap, beside backlogged queues. Beat shares are
// measured at the reset CAP_CHUNKS and again after it is cut to 2
void test_race_long_row_share(Harness& h) {
  const unsigned wide = 0;
  const uint32_t long_nnz = 2000;
  const unsigned windows = 2;
  const double tolerance = 0.05;

  // The row keeps one request in flight, so the memory is quick enough for it to use its turn in every round
  gather_latency(h, 10, 40);
  h.log_records = false;

  // Set up the wide queue at weight 1 and the others on four-beat FP32 rows
  const unsigned other_weight = queues() == 4 ? 4 : 1;
  std::vector<unsigned> weights(queues(), other_weight);
  weights[wide] = 1;
  unsigned weight_sum = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    if (q == wide) {
      h.make_table(q, 0, table(512, 1024, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    } else {
      h.make_table(q, 0, table(2048, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    }
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
    weight_sum += weights[q];
  }
  const uint32_t floor = hgm_model::max_request_beats(h.queue(wide).windows[0]);
  set_caps(h, wide, floor, 0xFFFF, 0xFFFF);
  uint64_t row_job = h.submit(wide, csr(1, long_nnz, long_nnz, 1));
  h.note(format("queue %u: one row of %u nonzeros, dimension 1,024 in 4 slices, CAP_BEATS %u; weights %u and %u",
                wide, long_nnz, floor, weights[wide], other_weight));
  auto fill = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      if (q == wide) continue;
      top_up_queue(h, q, 4, [&] { return csr(16, 8, 16, static_cast<uint16_t>(h.queue(q).tail)); });
    }
  };
  auto run_filled = [&](uint64_t cycles) {
    for (uint64_t end = h.cycle + cycles; h.cycle < end;) {
      fill();
      h.run(std::min<uint64_t>(1000, end - h.cycle));
    }
  };

  // Measure two windows at the reset chunk cap, then two more with CAP_CHUNKS at its floor
  double worst = 0;
  unsigned worst_queue = 0, worst_window = 0;
  fill();
  run_filled(20000);
  for (unsigned phase = 0; phase < 2; ++phase) {
    if (phase == 1) {
      h.write_reg(HGM_Q(wide, HGM_Q_CAP_CHUNKS), 2);
      h.queue(wide).caps.chunks = 2;
      run_filled(10000);
    }
    const char* label = phase == 0 ? "reset CAP_CHUNKS" : "CAP_CHUNKS 2";
    h.restart_windows();
    run_filled(windows * h.window_cycles);
    if (h.job(row_job).done) h.fail(format("the long row ended inside the windows at %s", label));
    for (unsigned w = 0; w < windows; ++w) {
      if (h.window_beats().size() <= w) h.fail("a window has no gather beats");
      const std::vector<uint64_t>& beats = h.window_beats()[w];
      uint64_t total = 0;
      for (unsigned q = 0; q < queues(); ++q) total += beats[q];
      if (total == 0) h.fail("a window has no gather beats");
      double window_worst = 0;
      unsigned window_queue = 0;
      for (unsigned q = 0; q < queues(); ++q) {
        double share = static_cast<double>(beats[q]) / total;
        double expected = static_cast<double>(weights[q]) / weight_sum;
        double error = std::fabs(share / expected - 1.0);
        if (q == wide) {
          h.note(format("%s window %u: wide queue %" PRIu64 " of %" PRIu64 " beats, share %.4f, weight share %.4f "
                        "(%+.2f%%)",
                        label, w, beats[q], total, share, expected, (share / expected - 1.0) * 100));
        }
        if (error > window_worst) {
          window_worst = error;
          window_queue = q;
        }
        if (error > worst) {
          worst = error;
          worst_queue = q;
          worst_window = 2 * phase + w;
        }
      }
      h.note(format("%s window %u: %" PRIu64 " beats (%.2f a cycle), worst relative share error %.2f%% (queue %u)",
                    label, w, total, static_cast<double>(total) / h.window_cycles, window_worst * 100,
                    window_queue));
    }
  }
  h.note(format("beat shares: worst relative error %.2f%% (window %u, queue %u), limit %.0f%%", worst * 100,
                worst_window, worst_queue, tolerance * 100));

  // Raise the beat cap so the rest of the row drains quickly, and check every job
  set_caps(h, wide, 0xFFFF, 0xFFFF, 0xFFFF);
  h.wait_done(-1, true, 600000);
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
  h.note("every queue finished and every job matched the model");
  if (worst > tolerance) {
    h.fail(format("queue %u beat share off by %.2f%% of its weight share in window %u", worst_queue, worst * 100,
                  worst_window));
  }
}

namespace {

// Shared space of the reset queue checked in every cycle from the first access after RESET_DONE was seen until the
// descriptor of its next job has returned, because no block of that job can be granted earlier
struct ResetWatch {
  unsigned queue = 0;
  bool active = false;
  uint64_t from = 0;
  uint64_t job = 0;
  int first_total = -1;
  uint32_t first_held = 0;
  uint32_t most = 0;
  bool claimed = false;
  uint64_t last = 0;

  void start(uint64_t cycle, uint64_t next_job) {
    active = true;
    from = cycle;
    job = next_job;
    first_total = -1;
    first_held = most = 0;
    claimed = false;
    last = 0;
  }

  void sample(Harness& h) {
    if (!active) return;
    if (first_total < 0) {
      first_total = static_cast<int>(held_total());
      first_held = held(queue);
    }
    if (held(queue) != 0 || claimed_by(queue)) {
      most = std::max(most, held(queue));
      claimed |= claimed_by(queue);
      last = h.cycle;
    }
    if (h.job(job).desc_cycle != 0) active = false;
  }

  bool clean() const { return most == 0 && !claimed; }

  std::string problem() const {
    return format("queue %u still held %u shared vectors%s at the first access after RESET_DONE and held shared space "
                  "or the claim until %" PRIu64 " cycles after it",
                  queue, most, claimed ? " and the claim" : "", last - from);
  }
};

// Post the first accesses after the reset: enable the reset queue and ring both doorbells
void first_accesses(Harness& h, ResetWatch& watch, unsigned reset, uint64_t reset_job, unsigned other) {
  watch.start(h.cycle, reset_job);
  std::vector<RegAccess> batch;
  batch.push_back(RegAccess{true, HGM_Q(reset, HGM_Q_CTRL), HGM_Q_CTRL_ENABLE, 0xF, 0});
  batch.push_back(RegAccess{true, HGM_Q(reset, HGM_Q_DOORBELL), h.queue(reset).tail, 0xF, 0});
  if (other < queues()) batch.push_back(RegAccess{true, HGM_Q(other, HGM_Q_DOORBELL), h.queue(other).tail, 0xF, 0});
  batch.push_back(RegAccess{true, HGM_Q(reset, HGM_Q_INT_STATUS), HGM_INT_RESET_DONE, 0xF, 0});
  h.register_batch(batch);
  for (const RegAccess& access : batch) {
    if (access.resp != kRespOkay) h.fail(format("write of %#x after the reset answered %u", access.addr, access.resp));
  }
  mark_submitted(h, reset);
  if (other < queues()) mark_submitted(h, other);
}

}  // namespace

// Queue reset while the queue holds shared blocks, with accesses in the first cycle after RESET_DONE is seen: a new
// job of the reset queue that needs shared space, and a job of another queue that fills the whole shared space
void test_race_reset_done_access(Harness& h) {
  const unsigned reset = 0, whole = 1;
  const unsigned fillers = 2;
  const unsigned used = 2 + fillers;
  gather_latency(h, 192, 384);
  h.set_register_random(false);
  h.log_records = false;

  // Window 0 of the reset and whole queues and window 1 of every queue hold eight-vector rows (BF16 dim 256).
  // The fillers run one-vector rows in window 0 under CAP_ACC 8, so they never take shared space
  for (unsigned q = 0; q < used; ++q) {
    int owner = static_cast<int>(q);
    if (q < 2) {
      h.make_table(q, 0, table(2048, 256, HGM_FMT_BF16, Values::kNormal, owner));
    } else {
      h.make_table(q, 0, table(2048, 32, HGM_FMT_FP32, Values::kNormal, owner));
    }
    h.make_table(q, 1, table(1024, 256, HGM_FMT_BF16, Values::kNormal, owner));
    h.configure_queue(q, 5);
    if (q >= 2) set_caps(h, q, 0xFFFF, 8, 0xFFFF);
  }
  h.write_reg(HGM_Q(reset, HGM_Q_WEIGHT), 8);
  h.write_reg(HGM_Q(whole, HGM_Q_WEIGHT), 8);
  RowWatch rows(h);
  ResetWatch watch;
  watch.queue = reset;
  uint32_t peak_reset = 0, peak_whole = 0;
  ProbeListener listener([&] {
    watch.sample(h);
    peak_reset = std::max(peak_reset, held(reset));
    peak_whole = std::max(peak_whole, held(whole));
  });
  std::vector<std::string> problems;

  // Wait for RESET_DONE on irq, the first sign software gets, with only the reset queue's cause able to raise it
  auto await_done_irq = [&](uint64_t written) {
    uint64_t start = h.cycle;
    while (!h.irq()) {
      if (h.cycle - start > 50000) h.fail("queue reset did not finish");
      h.tick();
    }
    return h.cycle - written;
  };

  // Short eight-vector rows keep the reset queue holding the whole shared space
  auto short_rows = [&](unsigned q) { return csr(32, 1, 1, static_cast<uint16_t>(h.queue(q).tail)); };
  auto filler_rows = [&](unsigned q) { return csr(16, 2, 6, static_cast<uint16_t>(h.queue(q).tail)); };

  // Phase 1: the reset queue holds every shared vector, and RESET_DONE is seen on irq
  for (unsigned round = 0; round < 2; ++round) {
    for (unsigned q = 2; q < used; ++q) top_up_queue(h, q, 2, [&] { return filler_rows(q); });
    auto keep_busy = [&] { top_up_queue(h, reset, 2, [&] { return short_rows(reset); }); };
    wait_for(h, [&] { return held(reset) == kShared; }, 40000, "the reset queue to hold the whole shared space",
             keep_busy);
    require_probe(h);
    for (uint64_t end = h.cycle + 300 + 500 * round; h.cycle < end;) {
      keep_busy();
      h.tick();
    }
    if (h.irq()) h.fail("irq high before the queue reset");
    uint32_t at_write = held(reset);
    uint64_t beats = h.gather->beats_outstanding();
    h.start_queue_reset(reset);
    uint64_t written = h.cycle;
    uint64_t drain = await_done_irq(written);

    // New jobs: the reset queue's rows overlap, so it needs a shared block beside its reservation, and the whole
    // queue's one-nonzero rows can fill every shared region at once
    h.drop_jobs(reset);
    uint64_t reset_job = h.add_job(reset, h.make_descriptor(reset, csr(8, 3, 4, static_cast<uint16_t>(10 + round))));
    uint64_t whole_job =
        h.add_job(whole, h.make_descriptor(whole, csr(16 * (kShared / 8 + 1), 1, 1, static_cast<uint16_t>(20 + round))));
    peak_reset = peak_whole = 0;
    first_accesses(h, watch, reset, reset_job, whole);
    h.note(format("phase 1 round %u: RESET written with %u shared vectors held by queue %u and %" PRIu64 " gather beats "
                  "outstanding, irq seen %" PRIu64 " cycles later; at the first access the queue held %u and all "
                  "queues %d",
                  round, at_write, reset, beats, drain, watch.first_held, watch.first_total));
    if (watch.first_total != 0) {
      problems.push_back(format("phase 1 round %u: %d shared vectors were held at the first access after RESET_DONE",
                                round, watch.first_total));
    }

    // Both jobs run to their records
    wait_for(h, [&] { return h.job(reset_job).done && h.job(whole_job).done; }, 300000,
             "the jobs started after the reset");
    if (watch.active) h.fail("the reset queue's new job finished before its descriptor was seen");
    if (!watch.clean()) problems.push_back(format("phase 1 round %u: ", round) + watch.problem());
    h.note(format("phase 1 round %u: new jobs done, the reset queue held up to %u shared vectors and the whole-space "
                  "queue up to %u of %u",
                  round, peak_reset, peak_whole, kShared));
    if (peak_reset == 0) h.fail("the reset queue's new job never took shared space");
    if (peak_whole != kShared) {
      problems.push_back(format("phase 1 round %u: the whole-space queue held at most %u of %u shared vectors", round,
                                peak_whole, kShared));
    }
    h.wait_done(-1, true, 200000);
  }
  for (const std::string& problem : problems) h.note("problem: " + problem);

  // Phase 2: the first-waiter reset of the accumulator waiter tests, with RESET_DONE polled in back-to-back reads.
  // Every queue runs eight-vector rows at weight 1, and the reset queue has three long rows
  for (unsigned q = 0; q < used; ++q) {
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1);
    set_caps(h, q, 0xFFFF, 0xFFFF, 0xFFFF);
  }
  auto user_rows = [&](unsigned q) {
    CsrSpec spec = csr(8, 1, 2, static_cast<uint16_t>(h.queue(q).tail));
    spec.window = 1;
    return spec;
  };
  auto keep_users = [&] {
    for (unsigned q = 1; q < used; ++q) top_up_queue(h, q, 2, [&] { return user_rows(q); });
  };
  uint16_t tag = 40;
  auto long_job = [&] {
    rows.clear();
    std::vector<int> list;
    for (uint32_t i = 0; i < 3; ++i) list.push_back(rows.add(reset, 1, 128 * i, 128));
    return std::make_pair(add_watched_job(h, rows, reset, 1, list, {40, 40, 40}, tag++), list);
  };
  auto next = long_job();
  h.ring_doorbell(reset);
  const unsigned rounds = 4;
  unsigned first_waiter = 0;
  for (unsigned round = 0; round < rounds; ++round) {
    auto without = [&] {
      int count = 0;
      for (int row : next.second) count += rows.requests(row) == 0;
      return count;
    };
    auto holding = [&] { return held(reset) >= 8 && without() == 1; };

    // Give the third row up to 2,000 cycles to become the first waiter. An attempt whose rows ended first is
    // repeated with a new job
    uint64_t ready = 0;
    bool armed = false;
    for (unsigned attempt = 0; attempt < 4 && !armed; ++attempt) {
      if (attempt > 0) {
        wait_for(h, [&] { return h.job(next.first).done; }, 200000, "the reset queue's job", keep_users);
        next = long_job();
        h.ring_doorbell(reset);
      }
      wait_for(h, [&] { return holding() || without() == 0 || h.job(next.first).done; }, 60000,
               "the reset queue to hold a shared block with its third row waiting", keep_users);
      if (!holding()) continue;
      ready = h.cycle;
      for (uint64_t end = h.cycle + 2000; h.cycle < end && holding() && !claimed_by(reset);) {
        keep_users();
        h.tick();
      }
      armed = holding();
    }
    if (!armed) h.fail("the reset queue never held a shared block with its third row waiting at a reset in 4 attempts");
    bool claimed = claimed_by(reset);
    first_waiter += claimed;
    uint32_t at_write = held(reset);
    h.start_queue_reset(reset);
    uint64_t written = h.cycle;

    // Poll INT_STATUS or Q_STATE back to back, as the waiter tests do
    bool by_state = round % 2 == 1;
    uint64_t start = h.cycle;
    for (;;) {
      if (h.cycle - start > 50000) h.fail("queue reset did not finish");
      if (by_state) {
        uint32_t state = h.read_reg(HGM_Q(reset, HGM_Q_STATE));
        if ((state & HGM_Q_STATE_MASK) == HGM_QSTATE_DISABLED) break;
      } else if (h.read_reg(HGM_Q(reset, HGM_Q_INT_STATUS)) & HGM_INT_RESET_DONE) {
        break;
      }
    }
    uint64_t seen = h.cycle;
    h.drop_jobs(reset);
    next = long_job();
    first_accesses(h, watch, reset, next.first, queues());
    h.note(format("phase 2 round %u: %u shared vectors held %" PRIu64 " cycles after the row began to wait, %s, RESET "
                  "written and %s seen %" PRIu64 " cycles later; %u shared vectors held by the reset queue at the "
                  "first access",
                  round, at_write, written - ready, claimed ? "the reset queue held the claim" : "another queue held "
                  "the claim", by_state ? "DISABLED" : "RESET_DONE", seen - written, watch.first_held));
    wait_for(h, [&] { return !watch.active; }, 40000, "the descriptor of the reset queue's new job", keep_users);
    if (!watch.clean()) {
      problems.push_back(format("phase 2 round %u: ", round) + watch.problem());
      h.note("problem: " + problems.back());
    }
  }
  h.note(format("phase 2: the reset queue held the claim at %u of %u resets", first_waiter, rounds));

  // Let everything finish
  h.wait_done(-1, true, 400000);
  for (unsigned q = 0; q < used; ++q) h.check_counters(q);
  h.note("every queue finished and every job matched the model");
  if (first_waiter == 0) h.fail("the reset queue never held the claim when it was reset");
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}
