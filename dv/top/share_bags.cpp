// Beat shares with embedding bags

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

const double kShareTolerance = 0.05;

// Gather beats of each queue, the port's beats and the cycle at one point of a run
struct BeatSnapshot {
  std::vector<uint64_t> queue;
  uint64_t total = 0;
  uint64_t cycle = 0;
};

BeatSnapshot snapshot(Harness& h) {
  BeatSnapshot point;
  for (unsigned q = 0; q < queues(); ++q) point.queue.push_back(h.queue(q).beats);
  point.total = h.gather_beats_total();
  point.cycle = h.cycle;
  return point;
}

// Compare each queue's share of the beats between two points with its weight share, and return the worst error
double share_error(Harness& h, const BeatSnapshot& from, const BeatSnapshot& to, const std::vector<unsigned>& weights,
                   bool print, unsigned* worst_queue) {
  unsigned weight_sum = 0;
  uint64_t total = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    weight_sum += weights[q];
    total += to.queue[q] - from.queue[q];
  }
  if (total == 0) h.fail("no gather beats in the measured cycles");
  double worst = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    uint64_t beats = to.queue[q] - from.queue[q];
    double share = static_cast<double>(beats) / total;
    double expected = static_cast<double>(weights[q]) / weight_sum;
    double error = std::fabs(share / expected - 1.0);
    if (print) {
      h.note(format("queue %2u weight %u: %6" PRIu64 " beats, share %.4f, weight share %.4f, error %6.2f%%", q,
                    weights[q], beats, share, expected, error * 100));
    }
    if (error > worst) {
      worst = error;
      *worst_queue = q;
    }
  }
  return worst;
}

double busy_fraction(const BeatSnapshot& from, const BeatSnapshot& to) {
  return static_cast<double>(to.total - from.total) / static_cast<double>(to.cycle - from.cycle);
}

// Stop fetch, let the dispatched jobs run to their records and check that every record was seen
void drain_dispatched(Harness& h, uint64_t limit) {
  h.note("quiescing; the dispatched jobs run to their records and their outputs are checked");
  h.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);
  uint64_t start = h.cycle;
  while (!(h.read_reg(HGM_STATUS) & HGM_STATUS_QUIESCED)) {
    if (h.cycle - start > limit) h.fail("the dispatched jobs did not finish");
    h.run(256);
  }
  h.run(8);
  uint64_t completed = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    QueueSoft& soft = h.queue(q);
    uint16_t fetch = static_cast<uint16_t>(h.read_reg(HGM_Q(q, HGM_Q_FETCH)));
    h.expect_reg(HGM_Q(q, HGM_Q_HEAD), fetch, 0xFFFF, "HEAD of a quiesced queue");
    if (soft.head != fetch) h.fail(format("queue %u: %u records seen, FETCH %u", q, soft.head, fetch));
    h.check_counters(q);
    completed += soft.jobs_done;
  }
  if (completed == 0) h.fail("no job completed, so no output was checked");
  h.note(format("%" PRIu64 " jobs completed with outputs equal to the model in %" PRIu64 " cycles", completed,
                h.cycle - start));
}

}  // namespace

// Four-beat bags at weights 1 to 4 against their weight shares
void test_weighted_shares_bags(Harness& h) {
#ifdef HGM_REDUCED_BUILD
  const uint64_t measure = 30000;
#else
  const uint64_t measure = 24000;
#endif
  const uint64_t warm = 4000;
  const unsigned depth = 4;
  target_memory(h);
  h.log_records = false;

  // Set up aligned BF16 rows of dimension 128 on every queue, weights 1 to 4 in turn, caps at reset
  std::vector<unsigned> weights(queues());
  for (unsigned q = 0; q < queues(); ++q) {
    weights[q] = q % 4 + 1;
    h.make_table(q, 0, table(4096, 128, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 8);
  }
  if (hgm_model::request_beats(h.queue(0).windows[0], 0) != 4) h.fail("test error: rows are not four beats");

  // Keep four jobs of 64 rows in every ring
  auto fill = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      top_up_queue(h, q, depth, [&] { return csr(64, 1, 80, static_cast<uint16_t>(h.queue(q).tail)); });
    }
  };
  fill();

  // Warm up, then count each queue's beats
  uint64_t end = h.cycle + warm;
  while (h.cycle < end) {
    fill();
    h.run(std::min<uint64_t>(200, end - h.cycle));
  }
  h.note(format("warm-up done; measuring %" PRIu64 " cycles", measure));
  BeatSnapshot from = snapshot(h);
  end = h.cycle + measure;
  while (h.cycle < end) {
    fill();
    h.run(std::min<uint64_t>(200, end - h.cycle));
  }
  BeatSnapshot to = snapshot(h);

  // Compare shares
  unsigned worst_queue = 0;
  double worst = share_error(h, from, to, weights, true, &worst_queue);
  h.note(format("%" PRIu64 " beats in %" PRIu64 " cycles, gather port busy %.1f%% of cycles", to.total - from.total,
                to.cycle - from.cycle, busy_fraction(from, to) * 100));
  h.note(format("weighted shares with bags: worst relative share error %.2f%% (queue %u), limit %.0f%%", worst * 100,
                worst_queue, kShareTolerance * 100));

  drain_dispatched(h, 1500000);
  if (worst > kShareTolerance) {
    h.fail(format("queue %u beat share off by %.2f%% of its weight share", worst_queue, worst * 100));
  }
}

namespace {

// Target 2's short bags at the given weights: queue 0 has rows of dimension 1,024 and the others one-beat rows
void run_target2_short_bags(Harness& h, const std::vector<unsigned>& weights, const char* label,
                            uint8_t wide_format = HGM_FMT_BF16) {
  const uint64_t warm = 8000;
  const uint64_t measure = 100000;
  const unsigned depth = 4;
  target_memory(h);
  h.log_records = false;

  // Set up aligned rows, dimension 1,024 on queue 0 and BF16 dimension 32 on the others, caps at reset
  bool weighted = std::any_of(weights.begin(), weights.end(), [](unsigned weight) { return weight != 1; });
  for (unsigned q = 0; q < queues(); ++q) {
    TableSpec spec = q == 0 ? table(512, 1024, wide_format, Values::kNormal, 0)
                            : table(4096, 32, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q));
    h.make_table(q, 0, spec);
    h.configure_queue(q, 3);
    if (weighted) h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 8);
  }
  if (hgm_model::request_beats(h.queue(1).windows[0], 0) != 1) h.fail("test error: short rows are not one beat");

  // Keep four jobs in every ring: two rows of 80 nonzeros on queue 0, 64 rows of 2 on the others
  auto fill = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      top_up_queue(h, q, depth, [&] {
        uint16_t tag = static_cast<uint16_t>(h.queue(q).tail);
        return q == 0 ? csr(2, 80, 80, tag) : csr(64, 2, 2, tag);
      });
    }
  };
  fill();

  // Warm up, then count each queue's beats over one window of the requirements, in two halves
  uint64_t end = h.cycle + warm;
  while (h.cycle < end) {
    fill();
    h.run(std::min<uint64_t>(100, end - h.cycle));
  }
  h.note(format("warm-up done; measuring one window of %" PRIu64 " cycles", measure));
  std::vector<BeatSnapshot> points{snapshot(h)};
  for (unsigned half = 0; half < 2; ++half) {
    end = h.cycle + measure / 2;
    while (h.cycle < end) {
      fill();
      h.run(std::min<uint64_t>(100, end - h.cycle));
    }
    points.push_back(snapshot(h));
  }

  // Compare shares over the window, and show each half beside it
  unsigned worst_queue = 0;
  for (unsigned half = 0; half < 2; ++half) {
    double error = share_error(h, points[half], points[half + 1], weights, false, &worst_queue);
    h.note(format("half %u: queue 0 share %.4f, worst relative share error %.2f%% (queue %u), port busy %.1f%%", half,
                  static_cast<double>(points[half + 1].queue[0] - points[half].queue[0]) /
                      (points[half + 1].total - points[half].total),
                  error * 100, worst_queue, busy_fraction(points[half], points[half + 1]) * 100));
  }
  double worst = share_error(h, points[0], points[2], weights, true, &worst_queue);
  h.note(format("%" PRIu64 " beats in %" PRIu64 " cycles, gather port busy %.1f%% of cycles",
                points[2].total - points[0].total, measure, busy_fraction(points[0], points[2]) * 100));
  h.note(format("%s: worst relative share error %.2f%% (queue %u), limit %.0f%%", label, worst * 100, worst_queue,
                kShareTolerance * 100));

  drain_dispatched(h, 400000);
  if (worst > kShareTolerance) {
    h.fail(format("queue %u beat share off by %.2f%% of the weight share", worst_queue, worst * 100));
  }
}

}  // namespace

// Target 2 with two-nonzero bags: one queue of dimension-1,024 rows beside fifteen of one-beat rows
void test_target2_short_bags(Harness& h) {
  run_target2_short_bags(h, std::vector<unsigned>(queues(), 1), "target 2 with short bags");
}

// The same mix with FP32 rows on queue 0, whose 17-beat requests are the largest that target 2 allows
void test_target2_short_bags_fp32(Harness& h) {
  run_target2_short_bags(h, std::vector<unsigned>(queues(), 1), "target 2 with short bags and FP32 long rows",
                         HGM_FMT_FP32);
}

// The same mix at weights 1 to 4, with the dimension-1,024 queue at weight 1. The requirements, target 2, and the
// Hingham-SpMM Interface, Gather bandwidth, give each backlogged queue its weight share within 5% (relative)
void test_target2_short_bags_weighted(Harness& h) {
  std::vector<unsigned> weights(queues());
  for (unsigned q = 0; q < queues(); ++q) weights[q] = q % 4 + 1;
  run_target2_short_bags(h, weights, "target 2 mix with short bags at weights 1 to 4");
}

// Target 2's mix at weights 1 to 4: the last queue has long bags of dimension 1,024 and the
// others short bags of one-beat and two-beat requests
void test_weighted_short_bags(Harness& h) {
  const uint64_t warm = 8000;
#ifdef HGM_REDUCED_BUILD
  const uint64_t measure = 60000;
#else
  const uint64_t measure = 40000;
#endif
  const unsigned depth = 4;
  const unsigned wide_queue = queues() - 1;
  target_memory(h);
  h.log_records = false;

  // Set up BF16 dimension 1,024 on the wide queue, and BF16 or FP32 dimension 32 in turn on the others
  std::vector<unsigned> weights(queues());
  for (unsigned q = 0; q < queues(); ++q) {
    weights[q] = q % 4 + 1;
    int owner = static_cast<int>(q);
    TableSpec spec = q == wide_queue ? table(512, 1024, HGM_FMT_BF16, Values::kNormal, owner)
                     : q % 2 == 0    ? table(4096, 32, HGM_FMT_BF16, Values::kNormal, owner)
                                     : table(4096, 32, HGM_FMT_FP32, Values::kNormal, owner);
    h.make_table(q, 0, spec);
    h.configure_queue(q, 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
    h.write_reg(HGM_Q(q, HGM_Q_QUANTUM), 8);
  }
  if (weights[wide_queue] != 4) h.fail("test error: the wide queue is not at weight 4");
  bool one_beat = hgm_model::request_beats(h.queue(0).windows[0], 0) == 1;
  bool two_beats = hgm_model::request_beats(h.queue(1).windows[0], 0) == 2;
  if (!one_beat || !two_beats) h.fail("test error: short rows are not one and two beats");

  // Keep four jobs in every ring: two rows of 80 nonzeros on the wide queue, 64 rows of 2 on the others
  auto fill = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      top_up_queue(h, q, depth, [&] {
        uint16_t tag = static_cast<uint16_t>(h.queue(q).tail);
        return q == wide_queue ? csr(2, 80, 80, tag) : csr(64, 2, 2, tag);
      });
    }
  };
  fill();

  // Warm up, then count each queue's beats
  uint64_t end = h.cycle + warm;
  while (h.cycle < end) {
    fill();
    h.run(std::min<uint64_t>(100, end - h.cycle));
  }
  h.note(format("warm-up done; measuring %" PRIu64 " cycles", measure));
  BeatSnapshot from = snapshot(h);
  end = h.cycle + measure;
  while (h.cycle < end) {
    fill();
    h.run(std::min<uint64_t>(100, end - h.cycle));
  }
  BeatSnapshot to = snapshot(h);

  // Compare shares
  unsigned worst_queue = 0;
  double worst = share_error(h, from, to, weights, true, &worst_queue);
  h.note(format("%" PRIu64 " beats in %" PRIu64 " cycles, gather port busy %.1f%% of cycles", to.total - from.total,
                to.cycle - from.cycle, busy_fraction(from, to) * 100));
  h.note(format("weighted shares with short bags: worst relative share error %.2f%% (queue %u), limit %.0f%%",
                worst * 100, worst_queue, kShareTolerance * 100));

  drain_dispatched(h, 400000);
  if (worst > kShareTolerance) {
    h.fail(format("queue %u beat share off by %.2f%% of its weight share", worst_queue, worst * 100));
  }
}

namespace {

double queue_rate(const BeatSnapshot& from, const BeatSnapshot& to, unsigned q) {
  return static_cast<double>(to.queue[q] - from.queue[q]) / static_cast<double>(to.cycle - from.cycle);
}

// Target 1's rows on queue 0 beside slow queues whose CAP_BEATS sits at their largest request. The slow queues hold
// few slots and count in the weight sum, while queue 0 keeps the return buffer short of free slots. Their CAP_ACC
// fits their own reserved vectors, so the shared accumulator space stays with queue 0
void run_slot_share_fast(Harness& h, const std::vector<unsigned>& slow, const char* label) {
  const unsigned fast = 0;
  const uint64_t warm = 5000;
#ifdef HGM_REDUCED_BUILD
  const uint64_t measure = 40000;
#else
  const uint64_t measure = 30000;
#endif
  // Requirements, target 1, and the Hingham-SpMM Interface, Performance targets: 90% of gather-port cycles carry a
  // beat for target 1's rows. The 5% tolerance is target 2's. The reduced return buffer covers too little latency
  // for target 1, so there the port is held to its rate with the fast queue alone instead
  const double target1_limit = 0.90;
  const double tolerance = 0.05;
  target_memory(h);
  h.log_records = false;

  // Set up BF16 rows of dimension 128 at weights 1 to 4 in turn, the fast queue at weight 1
  std::vector<unsigned> weights(queues(), 0);
  std::vector<unsigned> active = slow;
  active.insert(active.begin(), fast);
  unsigned weight_sum = 0;
  for (unsigned q : active) {
    weights[q] = q % 4 + 1;
    weight_sum += weights[q];
    h.make_table(q, 0, table(8192, 128, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, q == fast ? 5 : 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
  }
  const hgm_model::Window& rows = h.queue(fast).windows[0];
  const uint32_t beat_floor = hgm_model::max_request_beats(rows);
  const uint32_t acc_floor = hgm_model::max_acc_vectors(rows);
  if (hgm_model::request_beats(rows, 0) != 4 || beat_floor >= 8 || acc_floor > 8) {
    h.fail("test error: rows are not four beats, two of them fit the beat cap, or a block passes the reservation");
  }

  // Cut the slow queues' beat and accumulator caps to their floors
  for (unsigned q : slow) h.set_caps(q, hgm_model::Caps{beat_floor, 0xFFFF, acc_floor, 0xFFFF});
  h.note(format("%s: queue %u on target 1's rows at weight %u beside %zu slow queues at CAP_BEATS %u and CAP_ACC %u, "
                "weight sum %u",
                label, fast, weights[fast], slow.size(), beat_floor, acc_floor, weight_sum));

  // Keep eight jobs of 16 rows in the fast ring, as target 1 does, and four short jobs in each slow ring
  bool fill_fast = true;
  bool fill_slow = true;
  auto fill = [&] {
    if (fill_fast) {
      top_up_queue(h, fast, 8, [&] { return csr(16, 1, 80, static_cast<uint16_t>(h.queue(fast).tail)); });
    }
    if (!fill_slow) return;
    for (unsigned q : slow) {
      top_up_queue(h, q, 4, [&] { return csr(2, 1, 8, static_cast<uint16_t>(h.queue(q).tail)); });
    }
  };
  auto run_filled = [&](uint64_t cycles) {
    for (uint64_t end = h.cycle + cycles; h.cycle < end;) {
      fill();
      h.run(std::min<uint64_t>(200, end - h.cycle));
    }
  };
  auto measured = [&](uint64_t cycles) {
    run_filled(warm);
    BeatSnapshot from = snapshot(h);
    run_filled(cycles);
    return std::make_pair(from, snapshot(h));
  };

  // Measure the fast queue beside the slow queues
  h.note(format("fast and slow queues together for %" PRIu64 " cycles after %" PRIu64, measure, warm));
  auto mix = measured(measure);
  double mix_rate = busy_fraction(mix.first, mix.second);
  double fast_rate = queue_rate(mix.first, mix.second, fast);
  double slow_rate = 0;
  for (unsigned q : slow) {
    double rate = queue_rate(mix.first, mix.second, q);
    slow_rate += rate;
    h.note(format("queue %2u weight %u: %.4f beats a cycle", q, weights[q], rate));
  }
  h.note(format("beside the slow queues: port %.4f beats a cycle, fast queue %.4f, slow queues %.4f", mix_rate,
                fast_rate, slow_rate));

  // Lift the slow queues' caps so that their last jobs finish, then measure the fast queue alone
  h.note("slow queues drain; then the fast queue alone");
  fill_slow = false;
  for (unsigned q : slow) h.set_caps(q, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  uint64_t start = h.cycle;
  for (unsigned q : slow) {
    while (!h.all_done(static_cast<int>(q))) {
      if (h.cycle - start > 100000) h.fail(format("slow queue %u did not finish its jobs", q));
      run_filled(200);
    }
  }
  auto alone = measured(measure);
  double alone_rate = busy_fraction(alone.first, alone.second);

  // Compare the port with the fast queue alone, and the fast queue with its weight share
  double fast_share = fast_rate / mix_rate;
  double fast_weight_share = static_cast<double>(weights[fast]) / weight_sum;
  h.note(format("%s: port %.2f%% busy beside the slow queues, %.2f%% with the fast queue alone (%+.2f%%); fast queue "
                "share %.4f, weight share %.4f",
                label, mix_rate * 100, alone_rate * 100, (mix_rate / alone_rate - 1.0) * 100, fast_share,
                fast_weight_share));
  std::vector<std::string> problems;
  if (queues() == 16 && mix_rate < target1_limit) {
    problems.push_back(format("port busy %.2f%% of cycles beside the slow queues, target 1 needs %.0f%%",
                              mix_rate * 100, target1_limit * 100));
  }
  if (queues() != 16 && mix_rate < alone_rate * (1.0 - tolerance)) {
    problems.push_back(format("port at %.4f beats a cycle beside the slow queues, %.2f%% below its %.4f with the "
                              "fast queue alone",
                              mix_rate, (1.0 - mix_rate / alone_rate) * 100, alone_rate));
  }
  if (fast_share < fast_weight_share * (1.0 - tolerance)) {
    problems.push_back(format("fast queue share %.4f below its weight share %.4f", fast_share, fast_weight_share));
  }

  // Let the fast queue finish and check the counters of every queue
  fill_fast = false;
  h.wait_done(-1, true, 400000);
  for (unsigned q : active) h.check_counters(q);
  h.note("every job matched the model");
  for (const std::string& problem : problems) h.note("check failed: " + problem);
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}

// Short and long rows on every queue at weights 1 to 4, which keep the return buffer short of free slots. Every queue
// with a job outstanding must have a burst on the gather port within the harness's per-queue progress limit
class SlotShareProgress {
 public:
  explicit SlotShareProgress(Harness& h) : h_(h), last_grant_(queues(), 0), longest_(queues(), 0),
                                           bursts_(queues(), 0), resetting_(queues(), false) {
    target_memory(h_);
    h_.log_records = false;
    bound_ = h_.queue_stall_limit;

    // Set up one-beat rows in window 0 and rows of dimension 1,024 in window 1 of every queue
    for (unsigned q = 0; q < queues(); ++q) {
      h_.make_table(q, 0, table(4096, 32, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
      h_.make_table(q, 1, table(512, 1024, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
      h_.configure_queue(q, 3);
      weights_.push_back(q % 4 + 1);
      h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights_[q]);
    }
    if (hgm_model::request_beats(h_.queue(0).windows[0], 0) != 1 ||
        hgm_model::request_beats(h_.queue(0).windows[1], 0) != 32) {
      h_.fail("test error: short rows are not one beat or long rows not 32 beats");
    }

    h_.on_gather_address = [this](uint32_t, uint64_t addr, uint64_t cycle) {
      int q = h_.table_owner(addr);
      if (q < 0) return;
      ++bursts_[q];
      last_grant_[q] = cycle;
    };
    fill();
    std::fill(last_grant_.begin(), last_grant_.end(), h_.cycle);
    from_ = snapshot(h_);
  }

  ~SlotShareProgress() { h_.on_gather_address = nullptr; }

  // Run with the rings topped up, checking the gaps every 100 cycles
  void run(uint64_t cycles) {
    for (uint64_t end = h_.cycle + cycles; h_.cycle < end;) {
      fill();
      h_.run(100);
      ++samples_;
      if (h_.gather->beats_outstanding() >= HGM_RB_SLOTS * 3 / 4) ++short_samples_;
      watch();
    }
  }

  void set_weight(unsigned q, unsigned weight) {
    weights_[q] = weight;
    h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weight);
  }

  // Reset a queue under traffic, keep the others running and watched until it is done, and enable it again
  void reset(unsigned q, uint64_t cycles) {
    resetting_[q] = true;
    h_.start_queue_reset(q);
    run(cycles);
    h_.finish_queue_reset(q);
    h_.enable_queue(q, true);
    resetting_[q] = false;
    h_.note(format("queue %u reset and enabled again at cycle %" PRIu64, q, h_.cycle));
  }

  void report(const char* label) {
    BeatSnapshot to = snapshot(h_);
    for (unsigned q = 0; q < queues(); ++q) {
      h_.note(format("queue %2u weight %u: %6" PRIu64 " bursts, %7" PRIu64 " beats, longest wait for a burst %" PRIu64
                     " cycles",
                     q, weights_[q], bursts_[q], to.queue[q] - from_.queue[q], longest_[q]));
      if (bursts_[q] == 0) h_.fail(format("queue %u issued no burst", q));
    }
    uint64_t worst = *std::max_element(longest_.begin(), longest_.end());
    h_.note(format("%s: longest wait for a burst %" PRIu64 " cycles, limit %" PRIu64 "; port busy %.1f%%, at least %u "
                   "beats outstanding in %.1f%% of samples",
                   label, worst, bound_, busy_fraction(from_, to) * 100, HGM_RB_SLOTS * 3 / 4,
                   100.0 * short_samples_ / std::max<uint64_t>(samples_, 1)));
    h_.on_gather_address = nullptr;
    drain_dispatched(h_, 400000);
  }

 private:
  // Give weight-1 queues long rows only, weight-4 queues short rows only and the others both in turn
  CsrSpec next_job(unsigned q) {
    uint16_t tag = static_cast<uint16_t>(h_.queue(q).tail);
    unsigned role = q % 4;
    bool long_rows = role == 0 || (role != 3 && tag % 2 == 0);
    CsrSpec spec = long_rows ? csr(2, 20, 80, tag) : csr(32, 1, 4, tag);
    spec.window = long_rows ? 1 : 0;
    return spec;
  }

  void fill() {
    for (unsigned q = 0; q < queues(); ++q) {
      if (!resetting_[q]) top_up_queue(h_, q, 4, [&] { return next_job(q); });
    }
  }

  void watch() {
    for (unsigned q = 0; q < queues(); ++q) {
      if (!h_.queue_waiting(q)) {
        last_grant_[q] = h_.cycle;
        continue;
      }
      uint64_t gap = h_.cycle - last_grant_[q];
      longest_[q] = std::max(longest_[q], gap);
      if (gap > bound_) {
        h_.fail(format("queue %u had no burst on the gather port for %" PRIu64 " cycles with a job outstanding, "
                       "limit %" PRIu64,
                       q, gap, bound_));
      }
    }
  }

  Harness& h_;
  std::vector<unsigned> weights_;
  std::vector<uint64_t> last_grant_, longest_, bursts_;
  std::vector<bool> resetting_;
  uint64_t bound_ = 0;
  uint64_t samples_ = 0, short_samples_ = 0;
  BeatSnapshot from_;
};

}  // namespace

// Target 1's rows on queue 0 beside every other queue held to one request by its beat cap
void test_slot_share_fast_queue(Harness& h) {
  std::vector<unsigned> slow;
  for (unsigned q = 1; q < queues(); ++q) slow.push_back(q);
  run_slot_share_fast(h, slow, "slot share with slow queues");
}

// Target 1's rows on queue 0 at weight 1 beside one slow queue at weight 4
void test_slot_share_fast_pair(Harness& h) { run_slot_share_fast(h, {3}, "slot share with one slow queue"); }

// The harness's per-queue progress limit (the Hingham-SpMM Verification Plan, Top-level tests) applied to gather
// bursts alone
void test_slot_share_progress(Harness& h) {
  SlotShareProgress mix(h);
  h.note("short and long rows at weights 1 to 4 for 60000 cycles");
  mix.run(60000);
  mix.report("slot share progress");
}

// The same mix with every weight changed and a queue of long rows reset in mid-run
void test_slot_share_progress_changes(Harness& h) {
  SlotShareProgress mix(h);
  h.note("short and long rows at weights 1 to 4 for 20000 cycles");
  mix.run(20000);

  // Swap weights 1 and 4, and 2 and 3
  h.note("weights of every queue changed to 4 - q mod 4");
  for (unsigned q = 0; q < queues(); ++q) mix.set_weight(q, 4 - q % 4);
  mix.run(20000);

  // Reset queue 0, now at weight 4 with long rows, and run on after it
  h.note("queue 0 reset under traffic");
  mix.reset(0, 2000);
  mix.run(20000);
  mix.report("slot share progress with changes");
}
