// Cap floors after finished jobs

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Caps;

const uint32_t kRowNonzeros = 40;
const uint32_t kRows = 4;

// Gather bursts of one job, with the cycles each CSR row began and ended at the port
struct RowSpans {
  uint64_t base = 0;
  uint32_t stride = 0;
  std::map<uint32_t, uint32_t> open;  // burst ID to CSR row
  std::vector<uint64_t> first_ar = std::vector<uint64_t>(kRows, 0);
  std::vector<uint64_t> last_beat = std::vector<uint64_t>(kRows, 0);
  std::vector<uint32_t> bursts = std::vector<uint32_t>(kRows, 0);
};

// Run two jobs on window 1 to their records, lower one cap to 2, and run one job on window 0 while watching the
// gather port. Window 0 rows take at most 2 beats and a 2-vector block, so 2 is also the floor of every cap while
// that job runs. Outstanding beats are granted beats whose slots are held, so neither cap allows more than 2 of
// them. A row's block is held from its first request until after its last beat has landed, so with CAP_ACC at 2
// the rows must not overlap at the port.
void cap_phase(Harness& h, uint32_t reg, const char* name) {
  QueueSoft& soft = h.queue(0);
  for (int j = 0; j < 2; ++j) {
    CsrSpec spec = csr(4, 4, 4, static_cast<uint16_t>(soft.tail));
    spec.window = 1;
    h.add_job(0, h.make_descriptor(0, spec));
  }
  h.ring_doorbell(0);
  h.wait_done(0, true, 100000);

  // Lower the cap, with the others at their reset values
  Caps caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};
  if (reg == HGM_Q_CAP_BEATS) caps.beats = 2;
  if (reg == HGM_Q_CAP_SLOTS) caps.slots = 2;
  if (reg == HGM_Q_CAP_ACC) caps.acc = 2;
  h.set_caps(0, caps);

  // Give each CSR row its own table rows, so every burst names its row
  RowSpans spans;
  spans.base = soft.windows[0].base;
  spans.stride = soft.windows[0].stride;
  CsrSpec spec = csr(kRows, kRowNonzeros, kRowNonzeros, static_cast<uint16_t>(soft.tail));
  for (uint32_t r = 0; r < kRows; ++r) {
    for (uint32_t i = 0; i < kRowNonzeros; ++i) {
      spec.columns.push_back(r * kRowNonzeros + static_cast<uint32_t>(h.rng() % kRowNonzeros));
    }
  }

  // Watch the gather port
  uint64_t most = 0;
  uint64_t over_cycle = 0;
  h.on_gather_address = [&](uint32_t id, uint64_t addr, uint64_t cycle) {
    uint64_t outstanding = h.gather->beats_outstanding();
    most = std::max(most, outstanding);
    if (outstanding > 2 && reg != HGM_Q_CAP_ACC && over_cycle == 0) over_cycle = cycle;
    uint32_t column = static_cast<uint32_t>((addr - spans.base) / spans.stride);
    uint32_t row = std::min(column / kRowNonzeros, kRows - 1);
    spans.open[id] = row;
    if (spans.bursts[row]++ == 0) spans.first_ar[row] = cycle;
  };
  h.on_gather_beat = [&](uint32_t id, uint64_t, uint8_t, uint64_t cycle) {
    auto found = spans.open.find(id);
    if (found != spans.open.end()) spans.last_beat[found->second] = cycle;
  };
  uint64_t id = h.submit(0, spec);
  h.wait_until([&] { return h.job(id).done; }, 200000, std::string("the window 0 job under ") + name);
  h.on_gather_address = nullptr;
  h.on_gather_beat = nullptr;
  if (h.job(id).faulted) h.fail(std::string("the window 0 job faulted under ") + name);

  // Rows whose spans at the port overlap held two blocks at once
  unsigned overlaps = 0;
  std::string first_overlap;
  for (uint32_t a = 0; a < kRows; ++a) {
    if (spans.bursts[a] == 0) h.fail(format("row %u issued no burst", a));
    for (uint32_t b = a + 1; b < kRows; ++b) {
      if (spans.first_ar[a] > spans.last_beat[b] || spans.first_ar[b] > spans.last_beat[a]) continue;
      if (overlaps++ == 0) {
        first_overlap = format("rows %u (%" PRIu64 " to %" PRIu64 ") and %u (%" PRIu64 " to %" PRIu64 ")", a,
                               spans.first_ar[a], spans.last_beat[a], b, spans.first_ar[b], spans.last_beat[b]);
      }
    }
  }
  h.note(format("%s 2 after two window 1 jobs: at most %" PRIu64 " gather beats outstanding, %u of %u row pairs "
                "overlapping at the port",
                name, most, overlaps, kRows * (kRows - 1) / 2));
  h.set_caps(0, Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});

  if (reg != HGM_Q_CAP_ACC && most > 2) {
    h.fail(format("%" PRIu64 " gather beats outstanding under %s 2 (first over at cycle %" PRIu64 "), whose floor "
                  "for the running job is 2",
                  most, name, over_cycle));
  }
  if (reg == HGM_Q_CAP_ACC && overlaps > 0) {
    h.fail(format("%u pairs of rows held 2-vector blocks at once under CAP_ACC 2, first %s", overlaps,
                  first_overlap.c_str()));
  }
}

}  // namespace

// Finished jobs must not set the floor of a lowered cap for the running job
void test_race_cap_floor_done(Harness& h) {
  h.gather->config().read_latency_min = 20;
  h.gather->config().read_latency_max = 200;

  // Window 0 FP16 dimension 33 (2-beat requests, 2-vector blocks), window 1 FP32 dimension 74 (6 beats, 4 vectors)
  h.make_table(0, 0, table(kRows * kRowNonzeros, 33, HGM_FMT_FP16, Values::kNormal, 0));
  h.make_table(0, 1, table(256, 74, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 3);
  const QueueSoft& soft = h.queue(0);
  h.note(format("window 0 largest request %u beats, block %u vectors; window 1 %u beats, %u vectors",
                hgm_model::max_request_beats(soft.windows[0]), hgm_model::max_acc_vectors(soft.windows[0]),
                hgm_model::max_request_beats(soft.windows[1]), hgm_model::max_acc_vectors(soft.windows[1])));
  if (hgm_model::max_request_beats(soft.windows[0]) != 2 || hgm_model::max_acc_vectors(soft.windows[0]) != 2) {
    h.fail("test error: window 0 is not a 2-beat, 2-vector window");
  }

  // Run each cap in turn, and every phase whatever an earlier one found
  std::string failures;
  const std::pair<uint32_t, const char*> phases[] = {
      {HGM_Q_CAP_BEATS, "CAP_BEATS"}, {HGM_Q_CAP_SLOTS, "CAP_SLOTS"}, {HGM_Q_CAP_ACC, "CAP_ACC"}};
  for (const auto& phase : phases) {
    try {
      cap_phase(h, phase.first, phase.second);
    } catch (const TestFailure& failure) {
      h.note(std::string("cap phase failed: ") + failure.what());
      failures += (failures.empty() ? "" : "; ") + std::string(failure.what());
      h.on_gather_address = nullptr;
      h.on_gather_beat = nullptr;
      h.wait_done(0, true, 200000);
      h.set_caps(0, Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
    }
  }
  if (!failures.empty()) h.fail(failures);
  h.check_counters(0);
}

namespace {

const uint32_t kLongRows = 40;
const uint64_t kSettleCycles = 32;

bool in_table(const hgm_model::Window& window, uint64_t addr) {
  return addr >= window.base && addr < window.base + static_cast<uint64_t>(window.rows) * window.stride;
}

// Gather bursts of the two jobs, and the younger job's outstanding beats once the older job has finished
struct FloorWatch {
  uint64_t older_bursts = 0;
  uint64_t older_last = 0;
  uint64_t younger_bursts = 0;
  uint64_t checked = 0;
  uint64_t worst = 0;
  uint64_t worst_before = 0;
  uint64_t over = 0;
  uint64_t first_over_cycle = 0;
  uint64_t first_over_beats = 0;
};

// Queue a short window 1 job and a long window 0 job behind one doorbell at reset caps, and write one cap 2 once
// both have bursts on the port. The older job keeps its 6-beat floor until its record, and from 32 cycles after
// that record's B only the younger job's 2-beat floor may count, so no burst may leave more than 2 beats
// outstanding.
void running_phase(Harness& h, uint32_t reg, const char* name) {
  QueueSoft& soft = h.queue(0);
  CsrSpec older = csr(4, 4, 4, static_cast<uint16_t>(soft.tail));
  older.window = 1;
  uint64_t older_id = h.add_job(0, h.make_descriptor(0, older));
  CsrSpec younger = csr(kLongRows, kRowNonzeros, kRowNonzeros, static_cast<uint16_t>(soft.tail));
  uint64_t younger_id = h.add_job(0, h.make_descriptor(0, younger));

  // Watch the gather port
  FloorWatch watch;
  uint64_t written = 0;
  h.on_gather_address = [&](uint32_t, uint64_t addr, uint64_t cycle) {
    uint64_t outstanding = h.gather->beats_outstanding();
    if (in_table(soft.windows[1], addr)) {
      ++watch.older_bursts;
      watch.older_last = cycle;
      return;
    }
    if (!in_table(soft.windows[0], addr)) h.fail(format("gather burst at %#" PRIx64 " outside both tables", addr));
    ++watch.younger_bursts;
    const Job& first = h.job(older_id);
    if (written == 0 || !first.done || cycle <= std::max(written, first.record_cycle) + kSettleCycles) {
      watch.worst_before = std::max(watch.worst_before, outstanding);
      return;
    }
    ++watch.checked;
    watch.worst = std::max(watch.worst, outstanding);
    if (outstanding > 2 && watch.over++ == 0) {
      watch.first_over_cycle = cycle;
      watch.first_over_beats = outstanding;
    }
  };

  // Lower the cap once both jobs are on the port
  h.ring_doorbell(0);
  h.wait_until([&] { return watch.older_bursts > 0 && watch.younger_bursts > 0; }, 20000,
               std::string("bursts of both jobs before ") + name);
  if (h.write_reg(HGM_Q(0, reg), 2) != kRespOkay) h.fail(std::string(name) + " write refused");
  written = h.cycle;
  if (reg == HGM_Q_CAP_BEATS) soft.caps.beats = 2;
  if (reg == HGM_Q_CAP_SLOTS) soft.caps.slots = 2;
  if (h.job(older_id).done) h.fail(std::string("test error: the window 1 job finished before the ") + name + " write");

  // Run both jobs to their records
  h.wait_until([&] { return h.job(older_id).done && h.job(younger_id).done; }, 500000,
               std::string("both jobs under ") + name);
  h.on_gather_address = nullptr;
  if (h.job(older_id).faulted || h.job(younger_id).faulted) h.fail(std::string("a job faulted under ") + name);
  const Job& first = h.job(older_id);
  h.note(format("%s 2 written by cycle %" PRIu64 ", window 1 job's last burst at %" PRIu64 " and record B at %" PRIu64
                ": %" PRIu64 " of %" PRIu64 " window 0 bursts checked, at most %" PRIu64 " beats outstanding (%" PRIu64
                " before), %" PRIu64 " over 2",
                name, written, watch.older_last, first.record_cycle, watch.checked, watch.younger_bursts, watch.worst,
                watch.worst_before, watch.over));
  h.set_caps(0, Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});

  // Fail a check that saw too little of the younger job, and every burst over the floor
  std::string failures;
  if (watch.checked * 4 < watch.younger_bursts) {
    failures = format("only %" PRIu64 " of %" PRIu64 " window 0 bursts came after the settling time under %s",
                      watch.checked, watch.younger_bursts, name);
  }
  if (watch.over > 0) {
    failures += (failures.empty() ? "" : ", and ") +
                format("%" PRIu64 " of %" PRIu64 " checked bursts left more than 2 beats outstanding under %s 2, "
                       "worst %" PRIu64 ", first %" PRIu64 " beats at cycle %" PRIu64 " (%" PRIu64
                       " cycles after the window 1 job's record B)",
                       watch.over, watch.checked, name, watch.worst, watch.first_over_beats, watch.first_over_cycle,
                       watch.first_over_cycle - first.record_cycle);
  }
  if (!failures.empty()) h.fail(failures);
}

}  // namespace

// A finished job's floor must stop counting while a younger job of its queue still runs
void test_race_cap_floor_running(Harness& h) {
  // Hold ARREADY high, because the settling bound holds only while it is high
  h.gather->config().read_latency_min = 20;
  h.gather->config().read_latency_max = 200;
  h.gather->config().ar_ready = 1.0;

  // Window 0 FP16 dimension 33 (2-beat requests), window 1 FP32 dimension 74 (6 beats)
  h.make_table(0, 0, table(256, 33, HGM_FMT_FP16, Values::kNormal, 0));
  h.make_table(0, 1, table(256, 74, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 3);
  const QueueSoft& soft = h.queue(0);
  if (hgm_model::max_request_beats(soft.windows[0]) != 2 || hgm_model::max_request_beats(soft.windows[1]) != 6) {
    h.fail("test error: the windows' largest requests are not 2 and 6 beats");
  }

  // Run both caps, and the second whatever the first found
  std::string failures;
  const std::pair<uint32_t, const char*> phases[] = {{HGM_Q_CAP_BEATS, "CAP_BEATS"}, {HGM_Q_CAP_SLOTS, "CAP_SLOTS"}};
  for (const auto& phase : phases) {
    try {
      running_phase(h, phase.first, phase.second);
    } catch (const TestFailure& failure) {
      h.note(std::string("cap phase failed: ") + failure.what());
      failures += (failures.empty() ? "" : "; ") + std::string(failure.what());
      h.on_gather_address = nullptr;
      h.wait_done(0, true, 500000);
      h.set_caps(0, Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
    }
  }
  if (!failures.empty()) h.fail(failures);
  h.check_counters(0);
}
