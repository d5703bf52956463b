// Arbitration weights seen at the gather port

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

struct Burst {
  unsigned queue;
  uint64_t cycle;
};

// Consecutive bursts of one queue with no burst of another watched queue between them
struct Run {
  size_t first;
  size_t length;
};

// Gather bursts of the watched queues in AR order, and the bursts outstanding at once
class BurstLog {
 public:
  BurstLog(Harness& h, unsigned watched) : h_(h), watched_(watched) {
    h_.on_gather_address = [this](uint32_t, uint64_t addr, uint64_t when) {
      ++open_;
      most_open_ = std::max(most_open_, open_);
      int owner = h_.table_owner(addr);
      if (owner >= 0 && static_cast<unsigned>(owner) < watched_) bursts_.push_back({static_cast<unsigned>(owner), when});
    };
    h_.on_gather_done = [this](uint32_t, uint64_t) { --open_; };
  }

  ~BurstLog() {
    h_.on_gather_address = nullptr;
    h_.on_gather_done = nullptr;
  }

  size_t size() const { return bursts_.size(); }
  const Burst& at(size_t i) const { return bursts_[i]; }
  unsigned most_open() const { return most_open_; }
  void restart_open() { most_open_ = open_; }

  // Index of the first burst later than a cycle
  size_t after(uint64_t cycle) const {
    return static_cast<size_t>(std::upper_bound(bursts_.begin(), bursts_.end(), cycle,
                                                [](uint64_t when, const Burst& b) { return when < b.cycle; }) -
                               bursts_.begin());
  }

  // Cycles from the write to the first burst of a run, less the cycles just before it in which no burst was issued.
  // A turn that has begun is held while its request waits for IDs, slots or room in the grant path, so its first
  // burst can come later than the turn began
  uint64_t begun(const Run& run, uint64_t start) const {
    uint64_t first = bursts_[run.first].cycle;
    uint64_t idle = run.first > 0 && bursts_[run.first - 1].cycle > start ? first - bursts_[run.first - 1].cycle - 1
                                                                           : first - start - 1;
    return first - start - std::min(idle, first - start);
  }

  // Length of the run of another queue that follows a run, or 0 while it is still open
  size_t next_run(const Run& run) const {
    size_t first = run.first + run.length;
    size_t end = first;
    while (end < bursts_.size() && bursts_[end].queue == bursts_[first].queue) ++end;
    return end < bursts_.size() ? end - first : 0;
  }

  // Runs of a queue that start at or after a burst index
  std::vector<Run> runs(unsigned q, size_t from) const {
    std::vector<Run> list;
    size_t i = from;
    while (i < bursts_.size() && i > 0 && bursts_[i].queue == q && bursts_[i - 1].queue == q) ++i;
    for (; i < bursts_.size(); ++i) {
      if (bursts_[i].queue != q) continue;
      if (!list.empty() && list.back().first + list.back().length == i) {
        ++list.back().length;
      } else {
        list.push_back({i, 1});
      }
    }
    return list;
  }

 private:
  Harness& h_;
  unsigned watched_;
  std::vector<Burst> bursts_;
  unsigned open_ = 0;
  unsigned most_open_ = 0;
};

// Spread of one measured figure
struct Spread {
  std::vector<uint64_t> values;
  void add(uint64_t value) { values.push_back(value); }
  uint64_t low() const { return values.empty() ? 0 : *std::min_element(values.begin(), values.end()); }
  uint64_t high() const { return values.empty() ? 0 : *std::max_element(values.begin(), values.end()); }
  double mean() const {
    double sum = 0;
    for (uint64_t value : values) sum += static_cast<double>(value);
    return values.empty() ? 0.0 : sum / static_cast<double>(values.size());
  }
};

struct TrialStats {
  Spread first_new;   // write to the first burst that only the new credit allows
  Spread new_turn;    // write to the first burst of its turn
  Spread new_begun;   // the same, less the idle cycles before it
  Spread last_old;    // write to the first burst of the last turn at credit 1
  Spread new_run;     // bursts in the first turn at the new credit
  Spread last_high;   // write to the first burst of the last turn at the new credit, after lowering
  uint64_t settled_run = 0;
  unsigned most_open = 0;
  unsigned passed = 0;
  uint64_t worst_response = 0;
  unsigned over = 0;
  std::string first_over;
};

// Short latencies, so that IDs come back within a few cycles and CSR chunks keep every stream fed
void quick_memory(Harness& h) {
  fast_memory(h);
  PortConfig& gather = h.gather->config();
  gather.read_latency_min = 2;
  gather.read_latency_max = 6;
  gather.ar_ready = 1.0;
  gather.r_gap = 0.0;
  PortConfig& mem = h.mem_port->config();
  mem.read_latency_min = 4;
  mem.read_latency_max = 12;
  mem.ar_ready = mem.aw_ready = mem.w_ready = 1.0;
  mem.r_gap = 0.0;
}

// One long job with BF16 outputs, so that the largest request of a one-beat window is 2 beats. A queue between
// jobs can be left without a ready request for a few cycles, so each queue runs one job through a whole phase
void submit_long(Harness& h, unsigned q, unsigned window, uint32_t rows) {
  CsrSpec spec = csr(rows, 32, 32, static_cast<uint16_t>(h.queue(q).tail));
  spec.weighted = false;
  spec.out_bf16 = true;
  spec.window = window;
  h.submit(q, spec);
}

void over_bound(TrialStats& stats, const std::string& what) {
  if (stats.over++ == 0) stats.first_over = what;
}

// Raise queue 1 from credit 1 to 8 and lower it back, trials times, beside a backlogged queue 0. A turn at credit
// 1 holds at most old_turn grants (the credit plus the largest request) and one at credit 8 at least 8 while the
// queue has ready requests. While queue 0 has a ready request whenever a turn of queue 1 ends, every run of queue 1
// is one turn, so a run of more than old_turn bursts is a turn that began at credit 8, and a shorter one a turn
// that began at credit 1. When queue 0 has none, the pointer passes it and adds its credit, so its next run is
// longer than its usual turn of usual_turn grants. Such a run of queue 1 can be several turns and shows nothing.
void run_trials(Harness& h, BurstLog& log, uint32_t reg, uint64_t usual_turn, unsigned trials, uint64_t bound,
                uint64_t old_turn, TrialStats& stats) {
  const char* name = reg == HGM_Q_WEIGHT ? "WEIGHT" : "QUANTUM";
  const uint32_t high = 8;
  const uint64_t settle = 200, hold = 200;
  auto several_turns = [&](const Run& run) { return log.next_run(run) > usual_turn; };

  // A finished run longer than a turn at credit 1 allows that did not pass over queue 0
  auto long_turn = [&](const Run& run) {
    if (run.length <= old_turn || log.next_run(run) == 0) return false;
    if (!several_turns(run)) return true;
    ++stats.passed;
    return false;
  };
  log.restart_open();

  for (unsigned trial = 0; trial < trials; ++trial) {
    if (h.all_done(0) || h.all_done(1)) h.fail("test error: a queue ran out of work");

    // Settle at credit 1 and check that queue 0 takes its turn whenever one of queue 1 ends
    uint64_t calm = h.cycle;
    h.run(settle + h.rng() % 41);
    for (const Run& run : log.runs(1, log.after(calm))) {
      stats.settled_run = std::max<uint64_t>(stats.settled_run, run.length);
      if (!long_turn(run)) continue;
      over_bound(stats, format("queue 1 had a run of %zu bursts at credit 1 from cycle %" PRIu64 ", and queue 0 was "
                               "not passed",
                               run.length, log.at(run.first).cycle));
      break;
    }

    // Raise the setting and wait for the first turn at the new credit
    uint64_t start = h.cycle;
    h.write_reg(HGM_Q(1, reg), high);
    stats.worst_response = std::max(stats.worst_response, h.cycle - start);
    size_t from = log.after(start);
    Run witness{0, 0};
    h.wait_until(
        [&] {
          for (const Run& run : log.runs(1, from)) {
            if (run.length > old_turn && log.next_run(run) != 0 && !several_turns(run)) {
              witness = run;
              return true;
            }
          }
          return false;
        },
        5000, std::string("a turn of queue 1 at the new ") + name);
    stats.first_new.add(log.at(witness.first + old_turn).cycle - start);
    stats.new_turn.add(log.at(witness.first).cycle - start);
    stats.new_begun.add(log.begun(witness, start));

    // No turn at credit 1 may begin later than the bound
    uint64_t last_old = 0;
    for (const Run& run : log.runs(1, from)) {
      if (run.first == witness.first) break;
      if (run.length > old_turn) {
        ++stats.passed;
        continue;
      }
      last_old = log.begun(run, start);
      if (last_old > bound) {
        over_bound(stats, format("%s %u written at cycle %" PRIu64 ": queue 1 began a turn at credit 1 (a run of %zu "
                                 "bursts) with its first burst at cycle %" PRIu64 ", %" PRIu64 " cycles later less "
                                 "the idle cycles before it, bound %" PRIu64,
                                 name, high, start, run.length, log.at(run.first).cycle, last_old, bound));
        break;
      }
    }
    stats.last_old.add(last_old);

    // Hold the new credit a while, then lower it back
    h.run(hold);
    for (const Run& run : log.runs(1, witness.first)) {
      if (run.first == witness.first) stats.new_run.add(run.length);
    }
    uint64_t lower = h.cycle;
    h.write_reg(HGM_Q(1, reg), 1);
    stats.worst_response = std::max(stats.worst_response, h.cycle - lower);
    h.run(settle);

    // No turn at credit 8 may begin later than the bound
    uint64_t last_high = 0;
    for (const Run& run : log.runs(1, log.after(lower))) {
      if (!long_turn(run)) continue;
      last_high = log.begun(run, lower);
      if (last_high > bound) {
        over_bound(stats, format("%s 1 written at cycle %" PRIu64 ": queue 1 began a run of %zu bursts with its first "
                                 "burst at cycle %" PRIu64 ", %" PRIu64 " cycles later less the idle cycles before it, "
                                 "where credit 1 allows %" PRIu64 ", bound %" PRIu64,
                                 name, lower, run.length, log.at(run.first).cycle, last_high, old_turn, bound));
        break;
      }
    }
    stats.last_high.add(last_high);
  }
  stats.most_open = log.most_open();
}

void report(Harness& h, const std::string& what, const TrialStats& stats) {
  h.note(format("%s: %zu raises to 8, first burst that only the new credit allows %" PRIu64 " to %" PRIu64
                " cycles after the write (mean %.1f), the first burst of its turn %" PRIu64 " to %" PRIu64
                " (mean %.1f, %" PRIu64 " to %" PRIu64 " less idle cycles), that turn %" PRIu64 " to %" PRIu64
                " bursts long, the last turn at credit 1 begun %" PRIu64 " to %" PRIu64 " cycles after the write",
                what.c_str(), stats.first_new.values.size(), stats.first_new.low(), stats.first_new.high(),
                stats.first_new.mean(), stats.new_turn.low(), stats.new_turn.high(), stats.new_turn.mean(),
                stats.new_begun.low(), stats.new_begun.high(), stats.new_run.low(), stats.new_run.high(),
                stats.last_old.low(), stats.last_old.high()));
  h.note(format("%s: after each write back to 1, the last turn at credit 8 begun %" PRIu64 " to %" PRIu64
                " cycles after the write; runs at credit 1 at most %" PRIu64 " bursts; %u long runs of queue 1 passed "
                "over queue 0 and were not counted; write responses within %" PRIu64 " cycles; at most %u of %u "
                "gather IDs in use",
                what.c_str(), stats.last_high.low(), stats.last_high.high(), stats.settled_run, stats.passed,
                stats.worst_response, stats.most_open, HGM_NUM_TAGS));
}

}  // namespace

// A write that changes a backlogged queue's credit must show at m_gather AR within 20 cycles
void test_trace_weight_latency(Harness& h) {
  const uint64_t bound = 20;
  const unsigned trials = 40;
  quick_memory(h);
  h.set_register_random(false);
  h.log_records = false;

  // Set up one-beat rows on two queues at weight 1 and quantum 1, and two-vector rows of two beats for queue 0
  for (unsigned q = 0; q < 2; ++q) {
    h.make_table(q, 0, table(4096, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
  }
  h.make_table(0, 1, table(4096, 64, HGM_FMT_BF16, Values::kNormal, 0));
  for (unsigned q = 0; q < 2; ++q) {
    h.configure_queue(q, 4);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 1);
  }
  BurstLog log(h, 2);

  // A turn at credit 1 holds at most the credit plus the largest request, which is the larger of max_beats and the
  // write_beats of an empty slice with BF16 outputs
  const hgm_model::Window& window = h.queue(1).windows[0];
  uint64_t largest = std::max<uint64_t>(hgm_model::max_request_beats(window), (window.dim * 2 + 62) / 32);
  uint64_t old_turn = 1 + largest;
  h.note(format("one-beat rows, largest request %" PRIu64 " beats, so a turn at credit 1 holds at most %" PRIu64
                " grants",
                largest, old_turn));
  submit_long(h, 0, 0, 1024);
  submit_long(h, 1, 0, 2048);
  h.run(2000);

  // Raise queue 1 by its weight, then by its quantum, beside queue 0 at credit 1
  TrialStats weight;
  run_trials(h, log, HGM_Q_WEIGHT, 1, trials, bound, old_turn, weight);
  report(h, "WEIGHT 1 to 8 beside queue 0", weight);
  TrialStats quantum;
  run_trials(h, log, HGM_Q_QUANTUM, 1, trials, bound, old_turn, quantum);
  report(h, "QUANTUM 1 to 8 beside queue 0", quantum);

  // Raise it by its weight beside queue 0 at credit 4 with two-beat rows, whose turns take several grants. Rows of
  // two vectors keep each of queue 0's rows 8 vectors apart in its turns, so the reduction does not slow the port
  h.wait_done(0, true, 200000);
  h.write_reg(HGM_Q(0, HGM_Q_WEIGHT), 4);
  submit_long(h, 0, 1, 1024);
  h.run(3000);
  TrialStats beside;
  run_trials(h, log, HGM_Q_WEIGHT, 2, trials, bound, old_turn, beside);
  report(h, "WEIGHT 1 to 8 beside queue 0 at weight 4", beside);

  // Drain and check every job
  for (unsigned q = 0; q < 2; ++q) {
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 8);
  }
  h.wait_done(-1, true, 400000);
  h.check_counters(0);
  h.check_counters(1);
  uint64_t worst = 0, worst_new = 0;
  unsigned over = 0;
  std::string first_over;
  for (const TrialStats* stats : {&weight, &quantum, &beside}) {
    worst = std::max({worst, stats->last_old.high(), stats->last_high.high()});
    worst_new = std::max(worst_new, stats->new_turn.high());
    if (stats->over && over == 0) first_over = stats->first_over;
    over += stats->over;
  }
  h.note(format("weight and quantum writes: the last turn at the old credit began at most %" PRIu64 " cycles after the "
                "write (bound %" PRIu64 "), and the first turn at the new credit showed its first burst at most %" PRIu64
                " cycles after it",
                worst, bound, worst_new));
  if (over) h.fail(format("%u of %u writes over a bound, first: %s", over, 6 * trials, first_over.c_str()));
}

// Beat shares of backlogged queues at weights 1 to 4, against their weight shares
void test_trace_weighted_shares(Harness& h) {
  const unsigned windows = 2;
  const double tolerance = 0.05;
  target_memory(h);
  h.log_records = false;

  // Set up four-beat rows on every queue, weights 1, 2, 3 and 4 in turn
  std::vector<unsigned> weights(queues());
  unsigned weight_sum = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    weights[q] = 1 + q % 4;
    weight_sum += weights[q];
    h.make_table(q, 0, table(2048, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
  }
  auto fill = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      top_up_queue(h, q, 6, [&] { return csr(16, 16, 16, static_cast<uint16_t>(h.queue(q).tail)); });
    }
  };

  // Warm up, then count each queue's beats in every window
  fill();
  h.run(20000);
  h.note(format("warm-up done; measuring %u windows of %" PRIu64 " cycles", windows, h.window_cycles));
  h.restart_windows();
  uint64_t end = h.cycle + windows * h.window_cycles;
  while (h.cycle < end) {
    fill();
    h.run(std::min<uint64_t>(1000, end - h.cycle));
  }

  // Compare shares
  double worst = 0;
  unsigned worst_queue = 0;
  for (size_t w = 0; w < windows; ++w) {
    if (w >= h.window_beats().size()) h.fail("a window has no gather beats");
    const std::vector<uint64_t>& beats = h.window_beats()[w];
    uint64_t total = 0;
    for (unsigned q = 0; q < queues(); ++q) total += beats[q];
    if (total == 0) h.fail("a window has no gather beats");
    for (unsigned q = 0; q < queues(); ++q) {
      double share = static_cast<double>(beats[q]) / total;
      double expected = static_cast<double>(weights[q]) / weight_sum;
      double error = std::fabs(share / expected - 1.0);
      if (error > worst) {
        worst = error;
        worst_queue = q;
      }
      if (q < 4) {
        h.note(format("window %zu queue %u weight %u: %" PRIu64 " of %" PRIu64 " beats, share %.4f, weight share %.4f", w, q,
                      weights[q], beats[q], total, share, expected));
      }
    }
  }
  h.note(format("weighted shares: worst relative share error %.2f%% (queue %u), limit %.0f%%", worst * 100, worst_queue,
                tolerance * 100));
  if (worst > tolerance) h.fail(format("queue %u beat share off by %.2f%% of its weight share", worst_queue, worst * 100));

  // Drain and check every job
  h.wait_done(-1, true, 400000);
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
}
