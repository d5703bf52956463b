// Beat shares with embedding bags

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

// Cycles out of reset and cycles with the slot limit acting, counted by the probe bound into the arbiter
struct SlotLimitCount {
  uint64_t sampled = 0;
  uint64_t acting = 0;
  uint64_t queue[HGM_NUM_QUEUES] = {};
};

SlotLimitCount slot_limit_count;

}  // namespace

// Called by the probe in every cycle out of reset, with one bit per queue whose slot limit is not all ones
extern "C" void hgm_slot_limit_sample(int limited) {
  ++slot_limit_count.sampled;
  if (limited == 0) return;
  ++slot_limit_count.acting;
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) {
    if ((limited >> q) & 1) ++slot_limit_count.queue[q];
  }
}

namespace {

const double kShareTolerance = 0.05;

// Gather beats of each queue, the port's beats, the cycle and the probe's counts at one point of a run
struct BeatSnapshot {
  std::vector<uint64_t> queue;
  uint64_t total = 0;
  uint64_t cycle = 0;
  uint64_t sampled = 0;
  uint64_t acting = 0;
};

BeatSnapshot snapshot(Harness& h) {
  BeatSnapshot point;
  for (unsigned q = 0; q < queues(); ++q) point.queue.push_back(h.queue(q).beats);
  point.total = h.gather_beats_total();
  point.cycle = h.cycle;
  point.sampled = slot_limit_count.sampled;
  point.acting = slot_limit_count.acting;
  return point;
}

// Fraction of the cycles between two points in which the slot limit acted. A probe that missed cycles fails the test
double limit_fraction(Harness& h, const BeatSnapshot& from, const BeatSnapshot& to) {
  uint64_t cycles = to.cycle - from.cycle;
  uint64_t sampled = to.sampled - from.sampled;
  if (cycles == 0 || sampled != cycles) {
    h.fail(format("the slot limit probe sampled %" PRIu64 " of %" PRIu64 " cycles", sampled, cycles));
  }
  return static_cast<double>(to.acting - from.acting) / static_cast<double>(cycles);
}

// Report the slot limit over a measured stretch and fail if it acted in less than the given fraction of it
double require_limit(Harness& h, const BeatSnapshot& from, const BeatSnapshot& to, double least, const char* label) {
  double fraction = limit_fraction(h, from, to);
  h.note(format("%s: slot limit acting in %.2f%% of %" PRIu64 " cycles, at least %.0f%% needed", label,
                fraction * 100, to.cycle - from.cycle, least * 100));
  if (fraction < least) {
    h.fail(format("%s: the slot limit acted in %.2f%% of the measured cycles, below %.0f%%, so the test no longer "
                  "exercises it",
                  label, fraction * 100, least * 100));
  }
  return fraction;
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
  h.note(format("%" PRIu64 " beats in %" PRIu64 " cycles, gather port busy %.1f%% of cycles, slot limit acting in "
                "%.1f%%",
                points[2].total - points[0].total, measure, busy_fraction(points[0], points[2]) * 100,
                limit_fraction(h, points[0], points[2]) * 100));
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

// Check that every queue's slot share is at least twice its largest request, with every queue counted in the weight
// sum, so that the slot limit can act
void check_slot_shares(Harness& h, const std::vector<unsigned>& weights, const std::vector<uint32_t>& largest) {
  unsigned weight_sum = 0;
  for (unsigned weight : weights) weight_sum += weight;
  for (unsigned q = 0; q < queues(); ++q) {
    double share = static_cast<double>(HGM_RB_SLOTS) * weights[q] / weight_sum;
    if (largest[q] != 0 && share < 2.0 * largest[q]) {
      h.fail(format("test error: queue %u slot share %.2f is below twice its %u-beat request", q, share, largest[q]));
    }
  }
}

// Slow queues beside the fast queue, the rows of each of their jobs and their CAP_BEATS in requests
struct SlowQueues {
  std::vector<unsigned> queues;
  uint32_t rows;
  uint32_t requests;
};

// Target 1's rows on queue 0 beside slow queues held by CAP_BEATS to a few requests. The slow queues run rows of one
// or two nonzeros with eight-vector blocks, which fill the shared accumulator space so that first requests wait for
// blocks, and they hold few slots while queue 0 keeps the return buffer short of free ones. The slot limit then holds
// queue 0 near its share
void run_slot_share_fast(Harness& h, const SlowQueues& slow, unsigned fast_weight, double least, const char* label) {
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

  // Set up target 1's rows on the fast queue and the slow queues' rows at weights 1 to 4 in turn
  std::vector<unsigned> weights(queues(), 1);
  std::vector<uint32_t> largest(queues(), 0);
  std::vector<unsigned> active = slow.queues;
  active.insert(active.begin(), fast);
  for (unsigned q : active) {
    int owner = static_cast<int>(q);
    weights[q] = q == fast ? fast_weight : q % 4 + 1;
#ifdef HGM_REDUCED_BUILD
    TableSpec spec = q == fast ? table(8192, 128, HGM_FMT_BF16, Values::kNormal, owner)
                               : table(8192, 129, HGM_FMT_INT8, Values::kNormal, owner);
#else
    TableSpec spec = q == fast ? table(8192, 128, HGM_FMT_BF16, Values::kNormal, owner)
                               : table(8192, 160, HGM_FMT_BF16, Values::kNormal, owner);
#endif
    h.make_table(q, 0, spec);
    h.configure_queue(q, q == fast ? 5 : 3);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights[q]);
    largest[q] = hgm_model::max_request_beats(h.queue(q).windows[0]);
    if (q != fast && hgm_model::max_acc_vectors(h.queue(q).windows[0]) != 8) {
      h.fail("test error: the slow queues' blocks are not eight vectors");
    }
  }
  if (hgm_model::request_beats(h.queue(fast).windows[0], 0) != 4) {
    h.fail("test error: target 1's rows are not four beats");
  }
  check_slot_shares(h, weights, largest);
  unsigned weight_sum = 0;
  for (unsigned q : active) weight_sum += weights[q];

  // Cut the slow queues' beat caps
  for (unsigned q : slow.queues) h.set_caps(q, hgm_model::Caps{slow.requests * largest[q], 0xFFFF, 0xFFFF, 0xFFFF});
  h.note(format("%s: queue %u on target 1's rows at weight %u beside %zu slow queues at CAP_BEATS %u, weight sum %u",
                label, fast, weights[fast], slow.queues.size(), slow.requests * largest[slow.queues.front()],
                weight_sum));

  // Keep eight jobs of 16 rows in the fast ring, as target 1 does, and four short jobs in each slow ring
  bool fill_fast = true;
  bool fill_slow = true;
  auto fill = [&] {
    if (fill_fast) {
      top_up_queue(h, fast, 8, [&] { return csr(16, 1, 80, static_cast<uint16_t>(h.queue(fast).tail)); });
    }
    if (!fill_slow) return;
    for (unsigned q : slow.queues) {
      top_up_queue(h, q, 4, [&] { return csr(slow.rows, 1, 2, static_cast<uint16_t>(h.queue(q).tail)); });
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
  for (unsigned q : slow.queues) {
    double rate = queue_rate(mix.first, mix.second, q);
    slow_rate += rate;
    h.note(format("queue %2u weight %u: %.4f beats a cycle", q, weights[q], rate));
  }
  h.note(format("beside the slow queues: port %.4f beats a cycle, fast queue %.4f, slow queues %.4f", mix_rate,
                fast_rate, slow_rate));
  double acting = limit_fraction(h, mix.first, mix.second);
  h.note(format("%s: slot limit acting in %.2f%% of the cycles together, at least %.0f%% needed", label, acting * 100,
                least * 100));

  // Lift the slow queues' caps so that their last jobs finish, then measure the fast queue alone
  h.note("slow queues drain; then the fast queue alone");
  fill_slow = false;
  for (unsigned q : slow.queues) h.set_caps(q, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  uint64_t start = h.cycle;
  for (unsigned q : slow.queues) {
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
  if (acting < least) {
    problems.push_back(format("slot limit acting in %.2f%% of the cycles together, below %.0f%%", acting * 100,
                              least * 100));
  }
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

// Jobs of long bags and of short bags in turn on every queue at weights 1 to 4, which keep the return buffer short of
// free slots and the shared accumulator space full. Every queue with a job outstanding must have a burst on the
// gather port within the harness's per-queue progress limit
class SlotShareProgress {
 public:
  explicit SlotShareProgress(Harness& h) : h_(h), last_grant_(queues(), 0), longest_(queues(), 0),
                                           bursts_(queues(), 0), resetting_(queues(), false) {
    target_memory(h_);
    h_.log_records = false;
    bound_ = h_.queue_stall_limit;

    // Set up wide rows on queues 1 and 2 of each group of four, which keep weights 2 and 3 when the weights are
    // swapped, and narrower rows on queues 0 and 3, whose weight-1 slot share must cover two requests
    std::vector<uint32_t> largest(queues(), 0);
    for (unsigned q = 0; q < queues(); ++q) {
      bool wide = q % 4 == 1 || q % 4 == 2;
      int owner = static_cast<int>(q);
#ifdef HGM_REDUCED_BUILD
      TableSpec spec = wide ? table(512, 160, HGM_FMT_BF16, Values::kNormal, owner)
                            : table(512, 124, HGM_FMT_INT8, Values::kNormal, owner);
#else
      TableSpec spec = wide ? table(512, 1024, HGM_FMT_BF16, Values::kNormal, owner)
                            : table(512, 128, HGM_FMT_BF16, Values::kNormal, owner);
#endif
      h_.make_table(q, 0, spec);
      h_.configure_queue(q, 3);
      weights_.push_back(q % 4 + 1);
      h_.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weights_[q]);
      largest[q] = hgm_model::max_request_beats(h_.queue(q).windows[0]);
    }
    check_slot_shares(h_, weights_, largest);
    std::vector<unsigned> swapped(queues());
    for (unsigned q = 0; q < queues(); ++q) swapped[q] = 4 - q % 4;
    check_slot_shares(h_, swapped, largest);

    h_.on_gather_address = [this](uint32_t, uint64_t addr, uint64_t cycle) {
      int q = h_.table_owner(addr);
      if (q < 0) return;
      ++bursts_[q];
      last_grant_[q] = cycle;
    };
    fill();
    std::fill(last_grant_.begin(), last_grant_.end(), h_.cycle);
    from_ = snapshot(h_);
    for (unsigned q = 0; q < queues(); ++q) limited_from_[q] = slot_limit_count.queue[q];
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

  void report(const char* label, double least) {
    BeatSnapshot to = snapshot(h_);
    double cycles = static_cast<double>(to.cycle - from_.cycle);
    for (unsigned q = 0; q < queues(); ++q) {
      h_.note(format("queue %2u weight %u: %6" PRIu64 " bursts, %7" PRIu64 " beats, longest wait for a burst %" PRIu64
                     " cycles, slot limit below all ones in %.1f%% of cycles",
                     q, weights_[q], bursts_[q], to.queue[q] - from_.queue[q], longest_[q],
                     100.0 * static_cast<double>(slot_limit_count.queue[q] - limited_from_[q]) / cycles));
      if (bursts_[q] == 0) h_.fail(format("queue %u issued no burst", q));
    }
    uint64_t worst = *std::max_element(longest_.begin(), longest_.end());
    h_.note(format("%s: longest wait for a burst %" PRIu64 " cycles, limit %" PRIu64 "; port busy %.1f%%, at least %u "
                   "beats outstanding in %.1f%% of samples",
                   label, worst, bound_, busy_fraction(from_, to) * 100, HGM_RB_SLOTS * 3 / 4,
                   100.0 * short_samples_ / std::max<uint64_t>(samples_, 1)));
    h_.on_gather_address = nullptr;
    require_limit(h_, from_, to, least, label);
    drain_dispatched(h_, 400000);
  }

 private:
  // Give jobs of two long bags and of 16 short bags in turn
  CsrSpec next_job(unsigned q) {
    uint16_t tag = static_cast<uint16_t>(h_.queue(q).tail);
    return tag % 2 == 0 ? csr(2, 20, 80, tag) : csr(16, 1, 4, tag);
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
  uint64_t limited_from_[HGM_NUM_QUEUES] = {};
  BeatSnapshot from_;
};

}  // namespace

// Target 1's rows on queue 0 beside every other queue held to one request by its beat cap. Queue 0 has weight 1, or
// 2 in the reduced build, where a weight-1 share of 6.4 slots is below two of its 5-beat requests
void test_slot_share_fast_queue(Harness& h) {
  SlowQueues slow{{}, 8, 1};
  for (unsigned q = 1; q < queues(); ++q) slow.queues.push_back(q);
  run_slot_share_fast(h, slow, queues() == 16 ? 1 : 2, 0.4, "slot share with slow queues");
}

// Target 1's rows on queue 0 beside one slow queue at weight 4, which may have more requests in flight, so that its
// blocks alone can fill the shared accumulator space
void test_slot_share_fast_pair(Harness& h) {
#ifdef HGM_REDUCED_BUILD
  SlowQueues slow{{3}, 8, 2};
#else
  SlowQueues slow{{3}, 64, 8};
#endif
  run_slot_share_fast(h, slow, queues() == 16 ? 1 : 2, 0.1, "slot share with one slow queue");
}

// The harness's per-queue progress limit (the Hingham-SpMM Verification Plan, Top-level tests) applied to gather
// bursts alone
void test_slot_share_progress(Harness& h) {
  SlotShareProgress mix(h);
  h.note("long and short bags at weights 1 to 4 for 60000 cycles");
  mix.run(60000);
  mix.report("slot share progress", 0.2);
}

// The same mix with every weight changed and a queue reset in mid-run
void test_slot_share_progress_changes(Harness& h) {
  SlotShareProgress mix(h);
  h.note("long and short bags at weights 1 to 4 for 20000 cycles");
  mix.run(20000);

  // Swap weights 1 and 4, and 2 and 3
  h.note("weights of every queue changed to 4 - q mod 4");
  for (unsigned q = 0; q < queues(); ++q) mix.set_weight(q, 4 - q % 4);
  mix.run(20000);

  // Reset queue 0, now at weight 4, and run on after it
  h.note("queue 0 reset under traffic");
  mix.reset(0, 2000);
  mix.run(20000);
  mix.report("slot share progress with changes", 0.2);
}
