// Weight and quantum cuts in mid-job

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "job_bound.h"
#include "test_common.h"

namespace {

constexpr uint32_t kQuantum = 8;
constexpr unsigned kRounds = 4;
constexpr unsigned kDepth = 3;
constexpr unsigned kBacklog = 2;
constexpr uint64_t kTopUpStep = 500;
constexpr uint64_t kWarmUp = 5000;
constexpr uint64_t kSettle = 20;
constexpr double kTolerance = 0.05;

// Credit per round (WEIGHT * QUANTUM) of each queue over time
class CreditLog {
 public:
  explicit CreditLog(unsigned count) : history_(count) {}

  void set(unsigned q, uint64_t cycle, uint64_t credit) { history_[q].push_back({cycle, credit}); }

  uint64_t now(unsigned q) const { return history_[q].back().second; }

  // Lowest credit of the queue in force in [start, end)
  uint64_t lowest(unsigned q, uint64_t start, uint64_t end) const {
    uint64_t low = ~0ull;
    for (uint64_t credit : in_force(q, start, end)) low = std::min(low, credit);
    return low;
  }

  // Highest sum over the queues in [start, end). Every sum in force starts at a change or at start
  uint64_t highest_sum(uint64_t start, uint64_t end) const {
    uint64_t high = sum_at(start);
    for (const auto& history : history_) {
      for (const auto& change : history) {
        if (change.first > start && change.first < end) high = std::max(high, sum_at(change.first));
      }
    }
    return high;
  }

 private:
  std::vector<uint64_t> in_force(unsigned q, uint64_t start, uint64_t end) const {
    std::vector<uint64_t> credits;
    const auto& history = history_[q];
    for (size_t i = 0; i < history.size(); ++i) {
      bool superseded = i + 1 < history.size() && history[i + 1].first <= start;
      if (!superseded && history[i].first < end) credits.push_back(history[i].second);
    }
    return credits;
  }

  uint64_t sum_at(uint64_t cycle) const {
    uint64_t sum = 0;
    for (unsigned q = 0; q < history_.size(); ++q) {
      std::vector<uint64_t> credits = in_force(q, cycle, cycle + 1);
      sum += credits.empty() ? 0 : credits.back();
    }
    return sum;
  }

  std::vector<std::vector<std::pair<uint64_t, uint64_t>>> history_;
};

struct ShareStats {
  unsigned windows = 0;
  unsigned skipped = 0;
  double worst = 0.0;
  std::string worst_case;
};

class WeightCut {
 public:
  WeightCut(Harness& h, unsigned stopped, unsigned runners, uint32_t chunk_cap, bool shares)
      : h_(h),
        stopped_(stopped),
        count_(stopped + runners),
        chunk_cap_(chunk_cap),
        shares_(shares),
        credits_(stopped + runners),
        jobs_(stopped + runners),
        cut_cycle_(stopped, ~0ull),
        after_cut_(stopped, 0) {}

  void run();

 private:
  CsrSpec job_shape(unsigned q) {
    return q < stopped_ ? csr(40, 4, 6, tag_++) : csr(8, 3, 5, tag_++);
  }

  void add_jobs(unsigned q, unsigned jobs) {
    for (unsigned j = 0; j < jobs; ++j) jobs_[q].push_back(h_.add_job(q, h_.make_descriptor(q, job_shape(q))));
    h_.ring_doorbell(q);
  }

  void set_credit(unsigned q, uint32_t weight, uint32_t quantum) {
    h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weight);
    h_.write_reg(HGM_Q(q, HGM_Q_QUANTUM), quantum);
    credits_.set(q, h_.cycle, weight * quantum);
  }

  void cut(uint32_t reg);
  void measure_window(const char* name);
  void check_job_times();

  Harness& h_;
  const unsigned stopped_;
  const unsigned count_;
  const uint32_t chunk_cap_;
  const bool shares_;
  CreditLog credits_;
  std::vector<std::vector<uint64_t>> jobs_;
  std::vector<uint64_t> cut_cycle_;
  std::vector<unsigned> after_cut_;
  uint16_t tag_ = 1;
  ShareStats stats_;
};

// Write 0 on every cut queue, then check that each holds 1
void WeightCut::cut(uint32_t reg) {
  const char* name = reg == HGM_Q_WEIGHT ? "WEIGHT" : "QUANTUM";
  for (unsigned q = 0; q < stopped_; ++q) {
    h_.write_reg(HGM_Q(q, reg), 0);
    cut_cycle_[q] = h_.cycle;
    after_cut_[q] = 0;
    credits_.set(q, h_.cycle, reg == HGM_Q_WEIGHT ? kQuantum : 1);
  }
  for (unsigned q = 0; q < stopped_; ++q) {
    uint32_t value = h_.read_reg(HGM_Q(q, reg));
    if (value != 1) h_.fail(format("queue %u %s reads %#x after a write of 0, expected 1", q, name, value));

    // Watch the queue at the value it holds
    (reg == HGM_Q_WEIGHT ? h_.queue(q).weight : h_.queue(q).quantum) = 1;
  }
}

// Keep every queue backlogged through one window and compare its beats with its credit share. A queue counts in
// the window when it held at least kBacklog jobs without a record at every check, made every kTopUpStep cycles
// before its ring is topped up
void WeightCut::measure_window(const char* name) {
  auto top_up = [&] {
    for (unsigned q = 0; q < count_; ++q) {
      if (static_cast<uint16_t>(h_.queue(q).tail - h_.queue(q).head) < kDepth) {
        add_jobs(q, kDepth - static_cast<uint16_t>(h_.queue(q).tail - h_.queue(q).head));
      }
    }
  };
  uint64_t warm_end = h_.cycle + kWarmUp;
  while (h_.cycle < warm_end) {
    top_up();
    h_.run(kTopUpStep);
  }

  // Count beats through one window
  std::vector<bool> backlogged(count_, true);
  h_.restart_windows();
  const uint64_t origin = h_.cycle;
  const uint64_t end = origin + h_.window_cycles;
  while (h_.cycle < end) {
    for (unsigned q = 0; q < count_; ++q) {
      if (static_cast<uint16_t>(h_.queue(q).tail - h_.queue(q).head) < kBacklog) backlogged[q] = false;
    }
    top_up();
    uint64_t into = (h_.cycle - origin) % kTopUpStep;
    h_.run(std::min(kTopUpStep - into, end - h_.cycle));
  }
  if (h_.window_beats().empty()) h_.fail("no gather beat in the share window");
  const std::vector<uint64_t>& beats = h_.window_beats()[0];

  // Compare the backlogged queues' shares of their own beats with their shares of credit
  uint64_t beat_sum = 0, credit_sum = 0;
  unsigned counted = 0;
  for (unsigned q = 0; q < count_; ++q) {
    if (!backlogged[q]) continue;
    beat_sum += beats[q];
    credit_sum += credits_.now(q);
    ++counted;
  }
  stats_.skipped += count_ - counted;
  if (counted < 2 || beat_sum == 0) {
    h_.fail(format("%u queues backlogged and %" PRIu64 " of their beats in the window after the %s cut", counted,
                   beat_sum, name));
  }
  ++stats_.windows;
  double low = 1.0, high = 0.0;
  for (unsigned q = 0; q < count_; ++q) {
    if (!backlogged[q]) continue;
    double share = static_cast<double>(beats[q]) / beat_sum;
    double expected = static_cast<double>(credits_.now(q)) / credit_sum;
    double ratio = share / expected;
    low = std::min(low, ratio);
    high = std::max(high, ratio);
    double error = std::fabs(ratio - 1.0);
    if (error > stats_.worst) {
      stats_.worst = error;
      stats_.worst_case = format("queue %u after the %s cut, %" PRIu64 " of %" PRIu64 " beats, share %.4f against "
                                 "%.4f", q, name, beats[q], beat_sum, share, expected);
    }
  }
  h_.note(format("%s cut: %u of %u queues backlogged through the window, %" PRIu64 " beats, beat share %.3f to %.3f "
                 "of the credit share", name, counted, count_, beat_sum, low, high));
}

// Time each job from the later of its doorbell and its queue's previous record. A write takes effect within
// kSettle cycles, so the settings in force from kSettle cycles before the start count
void WeightCut::check_job_times() {
  const uint32_t latency = std::max(h_.gather->config().read_latency_max, h_.mem_port->config().read_latency_max);
  uint64_t checked = 0;
  double worst = 0.0;
  std::string worst_job;
  for (unsigned q = 0; q < count_; ++q) {
    uint64_t previous = 0;
    for (size_t i = 0; i < jobs_[q].size(); ++i) {
      const Job& job = h_.job(jobs_[q][i]);
      if (!job.done || job.faulted) h_.fail(format("queue %u index %u has no good record", q, job.index));
      uint64_t start = std::max(job.submit_cycle, previous);
      uint64_t end = job.record_cycle;
      previous = end;

      // Use the settings in force over the span
      JobBoundInputs in;
      in.caps = h_.queue(q).caps;
      in.queue_max_beats = hgm_model::max_request_beats(h_.queue(q).windows[0]);
      in.active = count_;
      in.credits = credits_.highest_sum(start - std::min(start, kSettle), end);
      in.own = credits_.lowest(q, start - std::min(start, kSettle), end);
      in.latency = latency;
      for (size_t k = i + 1; k < jobs_[q].size(); ++k) {
        const Job& other = h_.job(jobs_[q][k]);
        in.younger |= other.submitted && other.submit_cycle < end;
      }
      std::string terms;
      uint64_t bound = job_time_bound(h_, h_.queue(q).windows[0], job, in, &terms);
      uint64_t time = end - start;
      std::string what = format("queue %u index %u, %" PRIu64 " cycles from %" PRIu64 ", bound %" PRIu64, q, job.index,
                                time, start, bound);
      if (time > bound) h_.fail("job took longer than its bound: " + what + " (" + terms + ")");
      double ratio = static_cast<double>(time) / static_cast<double>(bound);
      if (ratio > worst) worst = ratio, worst_job = what;
      ++checked;
    }
  }
  h_.note(format("job time: %" PRIu64 " jobs within their bounds, closest to its bound (%.2f) %s", checked, worst,
                 worst_job.c_str()));
}

// Cut WEIGHT or QUANTUM to 0 on the first stopped_ queues while their rows are half granted, then run jobs on the
// other queues. The cut queues start each round at twice the other queues' WEIGHT or QUANTUM, whichever the round
// cuts, and every queue has the same setting after the cut. The Interface promises shares by weight only at equal
// quanta, so the other queues run at QUANTUM 1 in the QUANTUM rounds. A chunk cap of 0 leaves CAP_CHUNKS at its
// reset value
void WeightCut::run() {
  target_memory(h_);
  for (unsigned q = 0; q < count_; ++q) {
    h_.make_table(q, 0, table(400, 256, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h_.configure_queue(q, 4);
    if (q < stopped_ && chunk_cap_ != 0) {
      h_.set_caps(q, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, chunk_cap_});
    }
    credits_.set(q, h_.cycle, 1 * kQuantum);
  }

  // Count each cut queue's bursts more than kSettle cycles after its write
  h_.on_gather_address = [&](uint32_t, uint64_t addr, uint64_t cycle) {
    int owner = h_.table_owner(addr);
    if (owner >= 0 && static_cast<unsigned>(owner) < stopped_ && cycle > cut_cycle_[owner] + kSettle) {
      ++after_cut_[owner];
    }
  };

  unsigned went_on = 0;
  for (unsigned round = 0; round < kRounds; ++round) {
    uint32_t reg = round % 2 == 0 ? HGM_Q_WEIGHT : HGM_Q_QUANTUM;
    const char* name = reg == HGM_Q_WEIGHT ? "WEIGHT" : "QUANTUM";
    uint32_t quantum = reg == HGM_Q_WEIGHT ? kQuantum : 1;
    for (unsigned q = stopped_; q < count_; ++q) set_credit(q, 1, quantum);
    for (unsigned q = 0; q < stopped_; ++q) {
      cut_cycle_[q] = ~0ull;
      set_credit(q, reg == HGM_Q_WEIGHT ? 2 : 1, reg == HGM_Q_WEIGHT ? quantum : 2 * quantum);
      add_jobs(q, 2);
    }

    // Cut the queues while their rows are being granted
    h_.wait_until([&] { return h_.gather->beats_outstanding() > 0; }, 20000, "gather traffic");
    h_.run(400 + 150 * round);
    uint64_t outstanding = h_.gather->beats_outstanding();
    if (outstanding == 0) h_.fail("no gather beat outstanding at the cut");
    cut(reg);
    h_.run(1000);

    // Run the other queues beside the cut ones, and keep them all busy through a share window
    uint64_t start = h_.cycle;
    for (unsigned q = stopped_; q < count_; ++q) add_jobs(q, 2);
    if (shares_) measure_window(name);
    h_.wait_done(-1, true, 2000000);

    // Every cut queue went on at weight 1 without a raise
    unsigned bursts = 0, moving = 0;
    for (unsigned q = 0; q < stopped_; ++q) {
      bursts += after_cut_[q];
      moving += after_cut_[q] != 0;
    }
    went_on += moving;
    h_.note(format("round %u: %s 0 on %u queues with %" PRIu64 " beats outstanding, %u of them issued %u bursts "
                   "after the cut, every queue finished %" PRIu64 " cycles after the other queues started",
                   round, name, stopped_, outstanding, moving, bursts, h_.cycle - start));
  }
  h_.on_gather_address = nullptr;
  if (went_on == 0) h_.fail("no cut queue issued a burst after its cut, so no cut met a job in progress");

  // Check every job's time, the shares and the counters
  check_job_times();
  if (shares_) {
    h_.note(format("beat shares after the cuts: %u windows, %u queue windows not backlogged, worst relative share "
                   "error %.2f%% (%s), limit %.0f%%", stats_.windows, stats_.skipped, stats_.worst * 100,
                   stats_.worst_case.c_str(), kTolerance * 100));
    if (stats_.worst > kTolerance) h_.fail("beat share off its credit share: " + stats_.worst_case);
  }
  for (unsigned q = 0; q < count_; ++q) h_.check_counters(q);
}

}  // namespace

// A weight cut on a quarter of the queues, whose half-granted rows can hold the whole shared accumulator.
// Their chunk cap keeps most of the staging pool for the other queues
void test_race_weight_acc(Harness& h) {
  WeightCut(h, queues() / 4, std::min(4u, queues() - queues() / 4), HGM_CSR_CHUNKS / queues(), false).run();
}

// A weight cut on half of the queues at the reset chunk cap, so their staged nonzeros can fill the pool, with
// the beat shares measured after each cut
void test_race_weight_chunks(Harness& h) {
  WeightCut(h, queues() / 2, std::min(4u, queues() / 2), 0, true).run();
}
