// Arbitration weights seen at the gather port

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

// First-burst latencies after a start, and late bursts after a stop
struct LatencyStats {
  std::vector<uint64_t> raise;
  uint64_t worst_late = 0;
  uint64_t worst_response = 0;
  unsigned over = 0;
  std::string first_over;
};

class WeightProbe {
 public:
  explicit WeightProbe(Harness& h) : h_(h) {
    h_.on_gather_address = [this](uint32_t, uint64_t addr, uint64_t when) {
      int owner = h_.table_owner(addr);
      if (owner >= 0 && owner < 2) arrivals_[owner].push_back(when);
    };
  }

  ~WeightProbe() { h_.on_gather_address = nullptr; }

  size_t count(unsigned q) const { return arrivals_[q].size(); }
  uint64_t at(unsigned q, size_t i) const { return arrivals_[q][i]; }

  size_t count_after(unsigned q, uint64_t cycle) const {
    return static_cast<size_t>(std::count_if(arrivals_[q].begin(), arrivals_[q].end(),
                                             [&](uint64_t when) { return when > cycle; }));
  }

  size_t count_between(unsigned q, uint64_t from, uint64_t to) const {
    return static_cast<size_t>(std::count_if(arrivals_[q].begin(), arrivals_[q].end(),
                                             [&](uint64_t when) { return when >= from && when < to; }));
  }

 private:
  Harness& h_;
  std::vector<uint64_t> arrivals_[2];
};

// Short gather latency, so IDs come back within a few cycles
void quick_gather(Harness& h) {
  fast_memory(h);
  PortConfig& c = h.gather->config();
  c.read_latency_min = 4;
  c.read_latency_max = 16;
  c.ar_ready = 1.0;
  c.r_gap = 0.0;
}

CsrSpec long_job(uint16_t tag) {
  CsrSpec spec = csr(32, 16, 16, tag);
  spec.weighted = false;
  return spec;
}

void keep_busy(Harness& h, unsigned q) {
  top_up_queue(h, q, 4, [&] { return long_job(static_cast<uint16_t>(h.queue(q).tail)); });
}

// Wait until the queue has issued no burst for a while
void wait_quiet(Harness& h, const WeightProbe& probe, unsigned q, uint64_t quiet, const std::string& what) {
  uint64_t start = h.cycle;
  size_t seen = probe.count(q);
  uint64_t last = h.cycle;
  while (h.cycle - last < quiet) {
    h.run(8);
    if (probe.count(q) != seen) {
      seen = probe.count(q);
      last = h.cycle;
    }
    if (h.cycle - start > 20000) h.fail("queue 1 kept issuing after " + what);
  }
}

// Stop queue 1 by the register, then start it again at a random phase and time its first burst
void run_trials(Harness& h, WeightProbe& probe, uint32_t reg, uint32_t on, bool busy, unsigned trials, uint64_t bound,
                LatencyStats& stats) {
  const char* name = reg == HGM_Q_WEIGHT ? "WEIGHT" : "QUANTUM";

  // A queue's deficit stays within one round of credit plus its largest request, at weight 1 and quantum 1
  const uint64_t credit = 1 + hgm_model::max_request_beats(h.queue(1).windows[0]);
  for (unsigned trial = 0; trial < trials; ++trial) {
    keep_busy(h, 1);
    if (busy) keep_busy(h, 0);

    // Stop queue 1, and count its bursts after the bound
    uint64_t posted = h.cycle;
    h.write_reg(HGM_Q(1, reg), 0);
    stats.worst_response = std::max(stats.worst_response, h.cycle - posted);
    wait_quiet(h, probe, 1, 300, std::string(name) + " 0");
    uint64_t late = probe.count_after(1, posted + bound);
    stats.worst_late = std::max(stats.worst_late, late);

    // Write credit back at a random phase of the arbiter's credit walk
    h.run(h.rng() % 41);
    size_t before = probe.count(1);
    uint64_t start = h.cycle;
    h.write_reg(HGM_Q(1, reg), on);
    stats.worst_response = std::max(stats.worst_response, h.cycle - start);
    h.wait_until([&] { return probe.count(1) > before; }, 5000, std::string("a burst of queue 1 after ") + name);
    uint64_t first = probe.at(1, before);
    uint64_t latency = first - start;

    // Queue 0 may finish its turn first, one grant a cycle for at most its deficit
    if (busy) {
      if (probe.count_between(0, start - 64, start) == 0) h.fail("queue 0 issued nothing before the write");
      uint64_t turn = std::min<uint64_t>(credit, probe.count_between(0, start + bound + 1, first));
      latency -= std::min(latency, turn);
    }
    stats.raise.push_back(latency);

    // Keep the first case over a bound and go on, so the run gives the whole spread
    std::string over;
    if (late > credit) {
      over = format("%s 0 written at cycle %" PRIu64 ": queue 1 issued %" PRIu64 " bursts more than %" PRIu64
                    " cycles later, where its deficit allows %" PRIu64,
                    name, posted, late, bound, credit);
    } else if (latency > bound) {
      over = format("%s %u written at cycle %" PRIu64 ": first burst of queue 1 at cycle %" PRIu64 ", %" PRIu64
                    " cycles later with %zu bursts of queue 0 in between, bound %" PRIu64,
                    name, on, start, first, first - start, probe.count_between(0, start, first), bound);
    }
    if (!over.empty()) {
      if (stats.over++ == 0) stats.first_over = over;
    }
  }
}

void report(Harness& h, const char* what, const LatencyStats& stats) {
  uint64_t low = *std::min_element(stats.raise.begin(), stats.raise.end());
  uint64_t high = *std::max_element(stats.raise.begin(), stats.raise.end());
  uint64_t sum = 0;
  for (uint64_t value : stats.raise) sum += value;
  h.note(format("%s: %zu writes, first burst %" PRIu64 " to %" PRIu64 " cycles after the write (mean %.1f), at most %" PRIu64
                " bursts late after a stop, write response within %" PRIu64 " cycles, %u over a bound",
                what, stats.raise.size(), low, high, static_cast<double>(sum) / stats.raise.size(), stats.worst_late,
                stats.worst_response, stats.over));
}

}  // namespace

// A write that gives a backlogged queue credit must show at m_gather AR within 20 cycles
void test_trace_weight_latency(Harness& h) {
  const uint64_t bound = 20;
  const unsigned trials = 40;
  quick_gather(h);
  h.set_register_random(false);
  h.log_records = false;

  // Set up one-beat rows on two queues, quantum 1 so that a turn is one grant
  for (unsigned q = 0; q < 2; ++q) {
    h.make_table(q, 0, table(4096, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 1);
  }
  h.write_reg(HGM_Q(0, HGM_Q_WEIGHT), 0);
  h.write_reg(HGM_Q(1, HGM_Q_WEIGHT), 0);
  WeightProbe probe(h);

  // Give queue 1 dispatched work while it has no credit
  keep_busy(h, 1);
  h.run(3000);
  if (probe.count(1) != 0) h.fail("queue 1 issued bursts at weight 0");
  h.note("queue 1 holds dispatched jobs at weight 0 and has issued nothing");

  // Start queue 1 alone by its weight
  LatencyStats alone;
  run_trials(h, probe, HGM_Q_WEIGHT, 1, false, trials, bound, alone);
  report(h, "WEIGHT 0 to 1, queue 1 alone", alone);

  // Start it by its quantum
  h.write_reg(HGM_Q(1, HGM_Q_WEIGHT), 1);
  LatencyStats quantum;
  run_trials(h, probe, HGM_Q_QUANTUM, 1, false, trials, bound, quantum);
  report(h, "QUANTUM 0 to 1, queue 1 alone", quantum);

  // Start it by its weight beside a backlogged queue 0. Hold queue 0 to 4 beats outstanding, because in the
  // reduced build it would otherwise take all 16 IDs and queue 1 would wait for an ID rather than for credit.
  h.write_reg(HGM_Q(1, HGM_Q_QUANTUM), 1);
  h.set_caps(0, hgm_model::Caps{4, 0xFFFF, 0xFFFF, 0xFFFF});
  h.write_reg(HGM_Q(0, HGM_Q_WEIGHT), 1);
  keep_busy(h, 0);
  h.run(2000);
  LatencyStats beside;
  run_trials(h, probe, HGM_Q_WEIGHT, 1, true, trials, bound, beside);
  report(h, "WEIGHT 0 to 1, beside queue 0", beside);

  // Drain and check every job
  h.set_caps(0, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  for (unsigned q = 0; q < 2; ++q) {
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 8);
  }
  h.wait_done(-1, true, 400000);
  h.check_counters(0);
  h.check_counters(1);
  uint64_t worst = 0;
  unsigned over = 0;
  std::string first_over;
  for (const LatencyStats* stats : {&alone, &quantum, &beside}) {
    worst = std::max(worst, *std::max_element(stats->raise.begin(), stats->raise.end()));
    if (stats->over && over == 0) first_over = stats->first_over;
    over += stats->over;
  }
  h.note(format("weight and quantum writes: worst first burst %" PRIu64 " cycles after the write (bound %" PRIu64 ")", worst,
                bound));
  if (over) h.fail(format("%u of %u writes over a bound, first: %s", over, 3 * trials, first_over.c_str()));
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
