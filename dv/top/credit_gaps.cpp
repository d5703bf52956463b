// Gather credit across job gaps

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

const double kShareTolerance = 0.05;
const unsigned kGapQueue = 0;

// Largest request of a window in beats, as the Interface defines it under Gather bandwidth: the larger of
// max_beats and the write beats of an empty slice
uint64_t largest_request(const hgm_model::Window& window, bool out_bf16) {
  uint64_t osize = out_bf16 ? 2 : 4;
  uint64_t empty = (std::min<uint64_t>(window.dim, 256) * osize + 62) / 32;
  return std::max<uint64_t>(hgm_model::max_request_beats(window), empty);
}

// Most beats one turn can carry. Hingham-SpMM Interface, Gather bandwidth: a queue's deficit never exceeds its
// credit per round plus its largest request
uint64_t deficit_limit(uint64_t credit, uint64_t largest) { return credit + largest; }

// Longest run of consecutive grants of one queue while the others have ready requests. The queue that holds the
// turn is followed by another that spends the credit it kept once the holder's runs out (Hingham-SpMM Interface,
// Gather bandwidth), and that queue can then win its own turn, so a run can hold two deficits
uint64_t run_limit(uint64_t credit, uint64_t largest) { return 2 * deficit_limit(credit, largest); }

// Grants of other queues that a queue with a ready head can wait for. Hingham-SpMM Architecture, Fair arbiter,
// Verification: (L + 2) * (1 + sum over the other queues of (credit + L'))
uint64_t wait_bound(uint64_t largest, uint64_t others) { return (largest + 2) * (1 + others); }

struct Burst {
  unsigned queue;
  uint64_t cycle;
};

// Gather bursts of the table owners in AR order, with a count for each queue
class GrantLog {
 public:
  explicit GrantLog(Harness& h) : h_(h) {
    h_.on_gather_address = [this](uint32_t, uint64_t addr, uint64_t when) {
      int owner = h_.table_owner(addr);
      if (owner < 0) return;
      bursts_.push_back({static_cast<unsigned>(owner), when});
      ++issued_[owner];
    };
  }

  ~GrantLog() { h_.on_gather_address = nullptr; }

  size_t size() const { return bursts_.size(); }
  const Burst& at(size_t i) const { return bursts_[i]; }
  uint64_t issued(unsigned q) const { return issued_[q]; }

  // Index of the first burst at or after a cycle
  size_t from(uint64_t cycle) const {
    return static_cast<size_t>(std::lower_bound(bursts_.begin(), bursts_.end(), cycle,
                                                [](const Burst& b, uint64_t when) { return b.cycle < when; }) -
                               bursts_.begin());
  }

  // Cycle of the queue's last burst before a cycle, or 0
  uint64_t last_before(unsigned q, uint64_t cycle) const {
    for (size_t i = from(cycle); i > 0; --i) {
      if (bursts_[i - 1].queue == q) return bursts_[i - 1].cycle;
    }
    return 0;
  }

  // Runs of consecutive bursts of one queue in [first, last), with the cycle each starts
  struct Run {
    uint64_t start;
    uint64_t length;
  };
  std::vector<Run> runs(unsigned q, size_t first, size_t last) const {
    std::vector<Run> list;
    for (size_t i = first; i < last && i < bursts_.size(); ++i) {
      if (bursts_[i].queue != q) continue;
      if (i > first && bursts_[i - 1].queue == q && !list.empty()) {
        ++list.back().length;
      } else {
        list.push_back({bursts_[i].cycle, 1});
      }
    }
    return list;
  }

  // Run with the queues granted before and after it
  std::string describe(const Run& run) const {
    size_t at = from(run.start);
    std::string text = format("run of %" PRIu64 " from cycle %" PRIu64, run.length, run.start);
    if (at > 0) text += format(", after queue %u at %" PRIu64, bursts_[at - 1].queue, bursts_[at - 1].cycle);
    if (at + run.length < bursts_.size()) {
      const Burst& next = bursts_[at + run.length];
      text += format(", before queue %u at %" PRIu64, next.queue, next.cycle);
    }
    return text;
  }

  // Longest count of other queues' bursts between two bursts of a queue in [first, last)
  uint64_t worst_wait(unsigned q, size_t first, size_t last) const {
    uint64_t worst = 0, count = 0;
    bool seen = false;
    for (size_t i = first; i < last && i < bursts_.size(); ++i) {
      if (bursts_[i].queue == q) {
        if (seen) worst = std::max(worst, count);
        seen = true;
        count = 0;
      } else {
        ++count;
      }
    }
    return worst;
  }

 private:
  Harness& h_;
  std::vector<Burst> bursts_;
  uint64_t issued_[16] = {};
};

// One-beat rows: FP32 dimension 16 from 64-byte aligned rows, with BF16 outputs
struct Plan {
  std::vector<unsigned> weights;
  std::vector<bool> gap_prone;
  std::vector<uint64_t> largest;
  unsigned active = 0;
  bool hold_gap_queue = false;

  uint64_t credit(unsigned q) const { return static_cast<uint64_t>(weights[q]) * HGM_DEFAULT_QUANTUM; }
  uint64_t limit(unsigned q) const { return run_limit(credit(q), largest[q]); }
  uint64_t others(unsigned q) const {
    uint64_t sum = 0;
    for (unsigned p = 0; p < active; ++p) {
      if (p != q) sum += credit(p) + largest[p];
    }
    return sum;
  }
};

void setup_one_beat(Harness& h, Plan& plan) {
  for (unsigned q = 0; q < plan.active; ++q) {
    h.make_table(q, 0, table(4096, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), plan.weights[q]);
    if (hgm_model::request_beats(h.queue(q).windows[0], 0) != 1) h.fail("test error: rows are not one beat");
    plan.largest.push_back(largest_request(h.queue(q).windows[0], true));
  }
}

CsrSpec one_beat_job(Harness& h, unsigned q, uint32_t rows, uint32_t nnz_min, uint32_t nnz_max) {
  CsrSpec spec = csr(rows, nnz_min, nnz_max, static_cast<uint16_t>(h.queue(q).tail));
  spec.out_bf16 = true;
  return spec;
}

// Gap-prone queues run jobs of two rows, so both job slots wait for their records while the next descriptor, row
// pointers and chunks are read. Backlogged queues run jobs of 16 rows
CsrSpec plan_job(Harness& h, const Plan& plan, unsigned q) {
  if (plan.gap_prone[q]) return one_beat_job(h, q, 2, 32, 48);
  return one_beat_job(h, q, 16, 16, 32);
}

// Target latency on the gather port and half of it on the memory port. A backlogged queue at weight 1 holds only its floor of
// 2 chunks while 16 queues count in the pool's share, and slower chunk reads leave it without a ready request at
// some of its turns
void gap_memory(Harness& h) {
  target_memory(h);
  PortConfig& mem = h.mem_port->config();
  mem.read_latency_min = mem.write_latency_min = 96;
  mem.read_latency_max = mem.write_latency_max = 192;
}

void fill(Harness& h, const Plan& plan) {
  for (unsigned q = 0; q < plan.active; ++q) {
    if (q == kGapQueue && plan.hold_gap_queue) continue;
    top_up_queue(h, q, 4, [&] { return plan_job(h, plan, q); });
  }
}

void run_filled(Harness& h, const Plan& plan, uint64_t cycles) {
  for (uint64_t end = h.cycle + cycles; h.cycle < end;) {
    fill(h, plan);
    h.run(std::min<uint64_t>(200, end - h.cycle));
  }
}

// Check that every gather burst of the watched queues carried exactly one beat
void check_one_beat(Harness& h, const GrantLog& log, const Plan& plan) {
  for (unsigned q = 0; q < plan.active; ++q) {
    if (log.issued(q) != h.queue(q).beats) {
      h.fail(format("test error: queue %u issued %" PRIu64 " bursts for %" PRIu64 " beats", q, log.issued(q),
                    h.queue(q).beats));
    }
  }
}

// Wait for every job and compare every output with the model
void drain_and_check(Harness& h, const Plan& plan) {
  h.wait_done(-1, true, 600000);
  for (unsigned q = 0; q < plan.active; ++q) h.check_counters(q);
}

// Gap-prone queue 0 at weight 4 and three backlogged queues at weights 1 to 3, the others idle
Plan four_queue_plan() {
  Plan plan;
  plan.active = 4;
  plan.weights = {4, 1, 2, 3};
  plan.gap_prone = {true, false, false, false};
  return plan;
}

}  // namespace

// A weight-4 queue with gaps between two-row jobs beside three backlogged queues: the longest run of its grants and
// the longest wait of every backlogged queue
void test_gap_credit_bursts(Harness& h) {
  const uint64_t warm = 10000, measure = 60000;
  gap_memory(h);
  h.log_records = false;
  Plan plan = four_queue_plan();
  setup_one_beat(h, plan);
  GrantLog log(h);
  h.note(format("queue %u: jobs of two rows of 32 to 48 one-beat nonzeros at weight %u (run limit %" PRIu64
                " grants); queues 1 to 3 backlogged at weights 1 to 3",
                kGapQueue, plan.weights[kGapQueue], plan.limit(kGapQueue)));

  // Warm up, then measure with every ring kept full
  run_filled(h, plan, warm);
  size_t first = log.size();
  uint64_t gaps = 0, longest_gap = 0, last = 0;
  for (uint64_t end = h.cycle + measure; h.cycle < end;) {
    fill(h, plan);
    h.run(std::min<uint64_t>(200, end - h.cycle));
  }
  size_t last_index = log.size();
  h.note(format("measured %" PRIu64 " cycles, %zu bursts", measure, last_index - first));

  // Count the gaps of the gap-prone queue, to show that it had some
  for (size_t i = first; i < last_index; ++i) {
    if (log.at(i).queue != kGapQueue) continue;
    if (last != 0 && log.at(i).cycle - last > 200) {
      ++gaps;
      longest_gap = std::max(longest_gap, log.at(i).cycle - last);
    }
    last = log.at(i).cycle;
  }
  h.note(format("queue %u: %" PRIu64 " gaps of over 200 cycles between its bursts, the longest %" PRIu64 " cycles",
                kGapQueue, gaps, longest_gap));

  // Longest run of each queue, and each backlogged queue's wait against its bound. Only the gap-prone queue's runs
  // are held to its run limit, because a backlogged queue's turn is renewed whenever no other queue has a ready
  // request, which the ports do not show
  std::vector<std::string> problems;
  for (unsigned q = 0; q < plan.active; ++q) {
    uint64_t longest = 0, over = 0, start = 0;
    for (const auto& run : log.runs(q, first, last_index)) {
      if (run.length > plan.limit(q)) ++over;
      if (run.length > longest) {
        longest = run.length;
        start = run.start;
      }
    }
    h.note(format("queue %u weight %u: longest run %" PRIu64 " grants at cycle %" PRIu64 " (limit %" PRIu64
                  "), %" PRIu64 " runs over the limit",
                  q, plan.weights[q], longest, start, plan.limit(q), over));
    for (const auto& run : log.runs(q, first, last_index)) {
      if (run.length > plan.limit(q)) h.note("  " + log.describe(run));
    }
    if (plan.gap_prone[q] && longest > plan.limit(q)) {
      problems.push_back(format("queue %u ran %" PRIu64 " grants from cycle %" PRIu64 " while other queues were "
                                "backlogged, over its limit of %" PRIu64,
                                q, longest, start, plan.limit(q)));
    }
    if (plan.gap_prone[q]) continue;
    uint64_t wait = log.worst_wait(q, first, last_index);
    uint64_t bound = wait_bound(plan.largest[q], plan.others(q));
    h.note(format("queue %u: worst wait %" PRIu64 " grants of other queues (bound %" PRIu64 ")", q, wait, bound));
    if (wait > bound) problems.push_back(format("queue %u waited %" PRIu64 " grants, bound %" PRIu64, q, wait, bound));
  }
  if (gaps == 0) problems.push_back("test error: the gap-prone queue had no gap");

  drain_and_check(h, plan);
  check_one_beat(h, log, plan);
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}

// Target 4 with banked credit: an eight-nonzero job on an idle queue under load from gap-prone and backlogged
// queues, every queue at weight 4
void test_gap_credit_latency(Harness& h) {
  const unsigned probe = 0;
  const unsigned probes = 8;
  target_memory(h);
  h.log_records = false;

  // Probe queue on BF16 dimension 128 as target 4, odd queues gap-prone and even queues backlogged, equal weights
  h.make_table(probe, 0, table(1000, 128, HGM_FMT_BF16, Values::kNormal, probe));
  h.configure_queue(probe, 4);
  Plan plan;
  plan.active = queues();
  for (unsigned q = 0; q < queues(); ++q) {
    plan.gap_prone.push_back(q % 2 == 1);
    plan.weights.push_back(4);
  }
  h.write_reg(HGM_Q(probe, HGM_Q_WEIGHT), plan.weights[probe]);
  for (unsigned q = 1; q < queues(); ++q) {
    if (plan.gap_prone[q]) {
      h.make_table(q, 0, table(4096, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    } else {
      h.make_table(q, 0, table(2048, 256, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    }
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), plan.weights[q]);
  }
  auto load = [&] {
    for (unsigned q = 1; q < queues(); ++q) {
      top_up_queue(h, q, 4, [&] {
        return plan.gap_prone[q] ? one_beat_job(h, q, 1, 48, 96)
                                 : csr(8, 20, 40, static_cast<uint16_t>(h.queue(q).tail));
      });
    }
  };
  auto probe_job = [&](uint16_t tag) {
    uint64_t id = h.submit(probe, csr(1, 8, 8, tag));
    uint64_t start = h.cycle;
    while (!h.job(id).done) {
      if (h.cycle - start > 200000) h.fail("the eight-nonzero job did not finish");
      load();
      h.run(100);
    }
    return h.job(id).record_cycle - h.job(id).submit_cycle;
  };

  // Unloaded latency, before any other queue has a job
  uint64_t unloaded = 0;
  for (unsigned i = 0; i < 4; ++i) {
    uint64_t id = h.submit(probe, csr(1, 8, 8, static_cast<uint16_t>(i)));
    h.wait_until([&] { return h.job(id).done; }, 200000, "unloaded eight-nonzero job");
    uint64_t latency = h.job(id).record_cycle - h.job(id).submit_cycle;
    h.note(format("unloaded eight-nonzero job: %" PRIu64 " cycles", latency));
    unloaded += latency;
  }
  unloaded /= 4;

  // Loaded latency at spread phases of the gap-prone queues' jobs
  load();
  for (uint64_t end = h.cycle + 20000; h.cycle < end;) {
    load();
    h.run(200);
  }
  uint64_t worst = 0;
  for (unsigned i = 0; i < probes; ++i) {
    for (uint64_t end = h.cycle + 500 + h.rng() % 3000; h.cycle < end;) {
      load();
      h.run(100);
    }
    uint64_t latency = probe_job(static_cast<uint16_t>(16 + i));
    h.note(format("loaded eight-nonzero job %u: %" PRIu64 " cycles", i, latency));
    worst = std::max(worst, latency);
  }
  double ratio = static_cast<double>(worst) / static_cast<double>(unloaded);
  h.note(format("target 4 with gap-prone queues: unloaded %" PRIu64 " cycles, worst loaded %" PRIu64
                " cycles, ratio %.2f (limit 4)",
                unloaded, worst, ratio));

  h.wait_done(-1, true, 600000);
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
  if (ratio > 4.0) h.fail(format("loaded latency %.2f times the unloaded latency", ratio));
}

namespace {

// Ways to stop the gap-prone queue while it may hold credit, and start it again
enum class Restart { kQueueReset, kAbort, kPause };

const char* restart_name(Restart kind) {
  switch (kind) {
    case Restart::kQueueReset:
      return "queue reset";
    case Restart::kAbort:
      return "abort";
    default:
      return "pause";
  }
}

// Wait until the gap-prone queue has had no burst for a while, with a job still in its ring
void wait_for_gap(Harness& h, const Plan& plan, const GrantLog& log, uint64_t quiet) {
  uint64_t start = h.cycle;
  while (true) {
    if (h.cycle - start > 100000) h.fail("test error: the gap-prone queue never paused between jobs");
    fill(h, plan);
    h.run(20);
    uint64_t last = log.last_before(kGapQueue, h.cycle + 1);
    if (last != 0 && h.cycle - last >= quiet && !h.all_done(kGapQueue)) return;
  }
}

}  // namespace

// Queue reset, abort and pause of the gap-prone queue in its gap, each followed by a restart. Its first runs after
// the restart must stay within one turn's limit
void test_gap_credit_restart(Harness& h) {
  const unsigned rounds = 3;
  const uint64_t watch = 6000;
  gap_memory(h);
  h.log_records = false;
  Plan plan = four_queue_plan();
  setup_one_beat(h, plan);
  GrantLog log(h);
  const uint64_t limit = plan.limit(kGapQueue);
  h.note(format("queue %u at weight %u, run limit %" PRIu64 " grants, beside three backlogged queues", kGapQueue,
                plan.weights[kGapQueue], limit));

  // Runs of the gap-prone queue in the first cycles after a start, with the others backlogged
  std::vector<std::string> problems;
  auto judge = [&](const std::string& what, uint64_t started) {
    for (uint64_t end = h.cycle + watch; h.cycle < end;) {
      fill(h, plan);
      h.run(200);
    }

    // Split the runs at the queue's first gap, so that credit kept from before the start shows apart from credit
    // kept in later gaps
    uint64_t longest = 0, first_run = 0, before_gap = 0, last = 0;
    bool gapped = false;
    for (const auto& run : log.runs(kGapQueue, log.from(started), log.size())) {
      if (first_run == 0) first_run = run.length;
      if (last != 0 && run.start - last > 300) gapped = true;
      if (!gapped) before_gap = std::max(before_gap, run.length);
      longest = std::max(longest, run.length);
      last = log.at(log.from(run.start) + run.length - 1).cycle;
    }
    h.note(format("%s: first run %" PRIu64 " grants, longest %" PRIu64 " before the first gap and %" PRIu64
                  " in %" PRIu64 " cycles (limit %" PRIu64 ")",
                  what.c_str(), first_run, before_gap, longest, watch, limit));
    if (first_run == 0) problems.push_back(what + ": test error, no burst after the start");
    if (longest > limit) {
      problems.push_back(format("%s: run of %" PRIu64 " grants, limit %" PRIu64, what.c_str(), longest, limit));
    }
  };

  // Start the queue once the others are backlogged, for a reference figure
  plan.hold_gap_queue = true;
  run_filled(h, plan, 5000);
  plan.hold_gap_queue = false;
  uint64_t first_start = h.cycle;
  fill(h, plan);
  judge("first start", first_start);

  for (unsigned round = 0; round < rounds; ++round) {
    for (Restart kind : {Restart::kQueueReset, Restart::kAbort, Restart::kPause}) {
      std::string what = format("round %u %s", round, restart_name(kind));

      if (kind == Restart::kQueueReset) {
        // Reset in the gap, then enable and refill the ring
        wait_for_gap(h, plan, log, 300 + h.rng() % 400);
        plan.hold_gap_queue = true;
        h.queue_reset(kGapQueue);
        run_filled(h, plan, 400);
        h.enable_queue(kGapQueue, true);
      } else if (kind == Restart::kAbort) {
        // Queue a job whose first nonzero is out of range behind the two dispatched jobs, so it is fetched in
        // their gap, then resume after its fault record
        plan.hold_gap_queue = true;
        for (uint64_t start = h.cycle; h.queue(kGapQueue).outstanding.size() > 2;) {
          if (h.cycle - start > 100000) h.fail("the gap-prone queue's ring did not drain to two jobs");
          run_filled(h, plan, 20);
        }
        CsrSpec bad = one_beat_job(h, kGapQueue, 1, 8, 8);
        bad.columns = {4096, 1, 2, 3, 4, 5, 6, 7};
        uint64_t id = h.add_job(kGapQueue, h.make_descriptor(kGapQueue, bad));
        h.ring_doorbell(kGapQueue);
        uint64_t start = h.cycle;
        while (!h.job(id).done) {
          if (h.cycle - start > 200000) h.fail("no fault record for the bad index");
          run_filled(h, plan, 50);
        }
        expect_fault(h, kGapQueue, id, HGM_FAULT_INDEX_RANGE);
        h.resume(kGapQueue);
      } else {
        // Clear ENABLE in the gap, let the dispatched jobs finish, and set it again
        wait_for_gap(h, plan, log, 300 + h.rng() % 400);
        h.enable_queue(kGapQueue, false);
        uint64_t start = h.cycle;
        while (!(h.read_reg(HGM_Q(kGapQueue, HGM_Q_STATE)) & HGM_Q_STATE_IDLE)) {
          if (h.cycle - start > 200000) h.fail("the paused queue did not go idle");
          run_filled(h, plan, 100);
        }
        h.enable_queue(kGapQueue, true);
      }
      plan.hold_gap_queue = false;
      uint64_t started = h.cycle;
      fill(h, plan);
      judge(what, started);
    }
  }

  drain_and_check(h, plan);
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}

// WEIGHT of the gap-prone queue lowered from 8 to 1 in its gap, then raised again, trials times. Every run that
// starts more than the Interface's 20 cycles after the write is checked
void test_gap_credit_weight_cut(Harness& h) {
  const unsigned trials = 12;
  const uint64_t settle = 20;
  const uint64_t watch = 3000;
  const unsigned high = 8, low = 1;
  gap_memory(h);
  h.log_records = false;
  Plan plan = four_queue_plan();
  plan.weights[kGapQueue] = high;
  setup_one_beat(h, plan);
  GrantLog log(h);
  const uint64_t high_deficit = deficit_limit(plan.credit(kGapQueue), plan.largest[kGapQueue]);
  plan.weights[kGapQueue] = low;
  const uint64_t low_deficit = deficit_limit(plan.credit(kGapQueue), plan.largest[kGapQueue]);
  plan.weights[kGapQueue] = high;

  // A run after the cut can spend the deficit kept from before it, which stays within the largest credit the queue
  // has had plus its largest request (Hingham-SpMM Architecture, Fair arbiter, Verification), and then one turn at
  // the new credit (Hingham-SpMM Interface, Arbitration and caps)
  const uint64_t low_limit = high_deficit + low_deficit;
  h.note(format("queue %u: WEIGHT %u cut to %u in its gaps, run limit after the cut %" PRIu64 " grants", kGapQueue, high,
                low, low_limit));

  // Warm up at the high weight so the first gap starts with full credit
  run_filled(h, plan, 10000);

  // Cut in a gap, watch the runs, restore and let the queue run at the high weight again
  std::vector<std::string> problems;
  uint64_t longest = 0;
  unsigned judged = 0;
  for (unsigned trial = 0; trial < trials; ++trial) {
    wait_for_gap(h, plan, log, 300 + h.rng() % 400);
    h.write_reg(HGM_Q(kGapQueue, HGM_Q_WEIGHT), low);
    uint64_t written = h.cycle;
    plan.weights[kGapQueue] = low;
    for (uint64_t end = h.cycle + watch; h.cycle < end;) {
      fill(h, plan);
      h.run(100);
    }
    uint64_t trial_longest = 0;
    unsigned counted = 0;
    for (const auto& run : log.runs(kGapQueue, log.from(written + settle + 1), log.from(written + watch))) {
      ++counted;
      trial_longest = std::max(trial_longest, run.length);
      if (run.length > low_limit) h.note(format("  write at cycle %" PRIu64 ", ", written) + log.describe(run));
    }
    h.note(format("trial %u: %u runs after the cut, longest %" PRIu64 " grants (limit %" PRIu64 ")", trial, counted,
                  trial_longest, low_limit));
    if (counted > 0) ++judged;
    longest = std::max(longest, trial_longest);
    if (trial_longest > low_limit) {
      problems.push_back(format("trial %u: run of %" PRIu64 " grants after WEIGHT was cut to %u, limit %" PRIu64,
                                trial, trial_longest, low, low_limit));
    }
    h.write_reg(HGM_Q(kGapQueue, HGM_Q_WEIGHT), high);
    plan.weights[kGapQueue] = high;
    run_filled(h, plan, 4000);
  }
  h.note(format("weight cut: %u of %u trials had runs after the cut, longest %" PRIu64 " grants (limit %" PRIu64 ")",
                judged, trials, longest, low_limit));

  drain_and_check(h, plan);
  check_one_beat(h, log, plan);
  if (judged < trials / 2) problems.push_back("test error: too few trials had runs after the cut");
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}

// Beat shares of gap-prone queues with jobs of one or two rows beside backlogged queues, weights 1 to 4
void test_gap_credit_shares(Harness& h) {
  const uint64_t warm = 20000;
  const unsigned windows = 2;
#ifdef HGM_REDUCED_BUILD
  h.window_cycles = 30000;
#else
  h.window_cycles = 25000;
#endif
  target_memory(h);
  h.log_records = false;

  // Queues 0 and 1 of every four gap-prone, 2 and 3 backlogged, with weights 1 to 4 in turn
  std::vector<unsigned> weights;
  unsigned weight_sum = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    weights.push_back(q % 4 + 1);
    weight_sum += weights.back();
    h.make_table(q, 0, table(4096, 32, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
  }
  auto gap_prone = [](unsigned q) { return q % 4 < 2; };
  auto fill_all = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      top_up_queue(h, q, 4, [&] {
        uint16_t tag = static_cast<uint16_t>(h.queue(q).tail);
        return gap_prone(q) ? csr(1 + tag % 2, 24, 48, tag) : csr(16, 8, 24, tag);
      });
    }
  };
  h.note(format("weights 1 to 4, FP32 dimension 32; gap-prone queues run jobs of one or two rows of 24 to 48 "
                "nonzeros, the others jobs of 16 rows; %u windows of %" PRIu64 " cycles",
                windows, h.window_cycles));

  // Warm up, then count the beats of each window
  for (uint64_t end = h.cycle + warm; h.cycle < end;) {
    fill_all();
    h.run(200);
  }
  h.restart_windows();
  for (uint64_t end = h.cycle + windows * h.window_cycles; h.cycle < end;) {
    fill_all();
    h.run(std::min<uint64_t>(200, end - h.cycle));
  }

  // Compare each window's shares with the weight shares
  double worst = 0;
  unsigned worst_queue = 0, worst_window = 0;
  for (unsigned w = 0; w < windows; ++w) {
    if (h.window_beats().size() <= w) h.fail("a window has no gather beats");
    const std::vector<uint64_t>& beats = h.window_beats()[w];
    uint64_t total = 0;
    for (unsigned q = 0; q < queues(); ++q) total += beats[q];
    if (total == 0) h.fail("a window has no gather beats");
    for (unsigned q = 0; q < queues(); ++q) {
      double share = static_cast<double>(beats[q]) / total;
      double expected = static_cast<double>(weights[q]) / weight_sum;
      double error = share / expected - 1.0;
      h.note(format("window %u queue %2u weight %u %s: %6" PRIu64 " beats, share %.4f, weight share %.4f (%+.2f%%)", w,
                    q, weights[q], gap_prone(q) ? "gap-prone " : "backlogged", beats[q], share, expected,
                    error * 100));
      if (std::fabs(error) > worst) {
        worst = std::fabs(error);
        worst_queue = q;
        worst_window = w;
      }
    }
    h.note(format("window %u: %" PRIu64 " beats, %.2f a cycle", w, total, static_cast<double>(total) / h.window_cycles));
  }
  h.note(format("gap-prone shares: worst relative share error %.2f%% (window %u queue %u), limit %.0f%%", worst * 100,
                worst_window, worst_queue, kShareTolerance * 100));

  h.wait_done(-1, true, 600000);
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
  if (worst > kShareTolerance) {
    h.fail(format("window %u queue %u beat share off by %.2f%% of its weight share", worst_window, worst_queue,
                  worst * 100));
  }
}
