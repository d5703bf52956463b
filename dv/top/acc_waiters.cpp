// Accumulator waiters, claims and shares

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "svdpi.h"
#include "test_common.h"

namespace {

constexpr unsigned kShared = HGM_ACC_VECTORS - 8 * HGM_NUM_QUEUES;

// Latest count of shared vectors per queue, from the probe bound into the arbiter
struct HeldProbe {
  uint64_t samples = 0;
  uint32_t held[16] = {};
  const uint64_t* clock = nullptr;
  uint64_t last_held[16] = {};
  bool claim = false;
  unsigned claim_owner = 0;
  unsigned claim_base = 0;
  unsigned claim_class = 0;
  uint64_t first_claim[16] = {};
  unsigned first_base[16] = {};
  unsigned first_class[16] = {};
  uint64_t last_claim[16] = {};
  std::function<void()> listener;
};
HeldProbe probe;

}  // namespace

extern "C" void hgm_waiter_claim(int valid, int owner, int base, int size_class) {
  probe.claim = valid != 0;
  probe.claim_owner = static_cast<unsigned>(owner);
  probe.claim_base = static_cast<unsigned>(base);
  probe.claim_class = static_cast<unsigned>(size_class);
  if (probe.claim && probe.clock && probe.claim_owner < 16) {
    unsigned owner_queue = probe.claim_owner;
    if (probe.first_claim[owner_queue] == 0) {
      probe.first_claim[owner_queue] = *probe.clock;
      probe.first_base[owner_queue] = probe.claim_base;
      probe.first_class[owner_queue] = probe.claim_class;
    }
    probe.last_claim[owner_queue] = *probe.clock;
  }
}

extern "C" void hgm_waiter_held(const svBitVecVal* held) {
  ++probe.samples;
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) {
    probe.held[q] = (held[q / 2] >> (16 * (q % 2))) & 0xFFFFu;
    if (probe.held[q] != 0 && probe.clock) probe.last_held[q] = *probe.clock;
  }
  if (probe.listener) probe.listener();
}

namespace {

uint64_t ceil_div(uint64_t a, uint64_t b) { return (a + b - 1) / b; }

// Sample hook of one test, removed when the test ends or fails
class ProbeListener {
 public:
  explicit ProbeListener(std::function<void()> listener) { probe.listener = std::move(listener); }
  ~ProbeListener() { probe.listener = nullptr; }
};

uint32_t held(unsigned q) { return probe.held[q]; }

bool claimed_by(unsigned q) { return probe.claim && probe.claim_owner == q; }

uint32_t held_total() {
  uint32_t total = 0;
  for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) total += probe.held[q];
  return total;
}

// Shared-space use integrated over a stretch of cycles
class ShareMeter {
 public:
  void start() {
    *this = ShareMeter{};
    running_ = true;
    for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) last_[q] = held(q);
  }

  void stop() { running_ = false; }

  void sample() {
    if (!running_) return;
    ++cycles_;
    uint32_t total = 0;
    for (unsigned q = 0; q < HGM_NUM_QUEUES; ++q) {
      uint32_t now = held(q);
      sum_[q] += now;
      peak_[q] = std::max(peak_[q], now);
      if (now > last_[q]) taken_[q] += now - last_[q];
      last_[q] = now;
      total += now;
    }
    total_sum_ += total;
    if (probe.claim) ++claim_cycles_[probe.claim_owner % 16];
    if (kShared - total >= 8) {
      ++idle_run_;
      longest_idle_ = std::max(longest_idle_, idle_run_);
    } else {
      idle_run_ = 0;
    }
    if (total != kShared) {
      full_ = false;
    } else {
      ++full_cycles_;
    }
  }

  uint64_t cycles() const { return cycles_; }
  double mean(unsigned q) const { return cycles_ ? static_cast<double>(sum_[q]) / cycles_ : 0.0; }
  double mean_total() const { return cycles_ ? static_cast<double>(total_sum_) / cycles_ : 0.0; }
  uint32_t peak(unsigned q) const { return peak_[q]; }
  uint64_t taken(unsigned q) const { return taken_[q]; }
  uint64_t longest_idle() const { return longest_idle_; }
  bool always_full() const { return full_ && cycles_ > 0; }
  double full_share() const { return cycles_ ? static_cast<double>(full_cycles_) / cycles_ : 0.0; }
  uint64_t claim_cycles(unsigned q) const { return claim_cycles_[q]; }

 private:
  bool running_ = false;
  uint64_t cycles_ = 0;
  uint64_t sum_[16] = {};
  uint32_t peak_[16] = {};
  uint32_t last_[16] = {};
  uint64_t taken_[16] = {};
  uint64_t total_sum_ = 0;
  uint64_t idle_run_ = 0;
  uint64_t longest_idle_ = 0;
  uint64_t full_cycles_ = 0;
  uint64_t claim_cycles_[16] = {};
  bool full_ = true;
};

// Gather requests of chosen rows, told apart by the table rows their columns name
class RowWatch {
 public:
  struct Row {
    std::string name;
    unsigned queue;
    uint32_t nnz;
    uint32_t first_column;
    uint32_t span;
    uint64_t requests = 0;
    uint64_t first_ar = 0;
    uint64_t last_ar = 0;
  };

  explicit RowWatch(Harness& h) : h_(h) {
    h_.on_gather_address = [this](uint32_t id, uint64_t addr, uint64_t when) {
      issued_[id] = when;
      auto found = ranges_.upper_bound(addr);
      if (found == ranges_.begin()) return;
      --found;
      if (addr >= found->second.hi) return;
      Row& row = rows_[found->second.row];
      if (row.requests++ == 0) row.first_ar = when;
      row.last_ar = when;
    };
    h_.on_gather_beat = [this](uint32_t id, uint64_t, uint8_t resp, uint64_t when) {
      auto open = issued_.find(id);
      if (open != issued_.end()) {
        worst_latency_ = std::max(worst_latency_, when - open->second);
        issued_.erase(open);
      }
      if (resp != kRespOkay && !error_beat_) error_beat_ = when;
    };
  }

  ~RowWatch() {
    h_.on_gather_address = nullptr;
    h_.on_gather_beat = nullptr;
  }

  // Each row takes its columns from its own span of the window, in turn
  int add(const std::string& name, unsigned q, unsigned w, uint32_t first_column, uint32_t span, uint32_t nnz) {
    const hgm_model::Window& window = h_.queue(q).windows[w];
    if (first_column + span > window.rows) h_.fail("test error: row span past the table");
    Row row;
    row.name = name;
    row.queue = q;
    row.nnz = nnz;
    row.first_column = first_column;
    row.span = span;
    rows_.push_back(row);
    uint64_t lo = window.base + static_cast<uint64_t>(first_column) * window.stride;
    uint64_t hi = lo + static_cast<uint64_t>(span) * window.stride;
    ranges_[lo] = Range{hi, static_cast<int>(rows_.size() - 1)};
    return static_cast<int>(rows_.size() - 1);
  }

  std::vector<uint32_t> columns(int index) const {
    const Row& row = rows_[index];
    std::vector<uint32_t> list(row.nnz);
    for (uint32_t k = 0; k < row.nnz; ++k) list[k] = row.first_column + k % row.span;
    return list;
  }

  Row& row(int index) { return rows_[index]; }
  uint64_t worst_latency() const { return worst_latency_; }
  uint64_t error_beat() const { return error_beat_; }
  void clear_error() { error_beat_ = 0; }

 private:
  struct Range {
    uint64_t hi;
    int row;
  };
  Harness& h_;
  std::vector<Row> rows_;
  std::map<uint64_t, Range> ranges_;
  std::map<uint32_t, uint64_t> issued_;
  uint64_t worst_latency_ = 0;
  uint64_t error_beat_ = 0;
};

// One job of watched rows, unweighted sums with FP32 outputs
uint64_t add_rows(Harness& h, RowWatch& watch, unsigned q, unsigned w, const std::vector<int>& rows, uint16_t tag) {
  CsrSpec spec = csr(static_cast<uint32_t>(rows.size()), 1, 1, tag);
  spec.window = w;
  spec.weighted = false;
  for (int index : rows) {
    spec.row_nnz.push_back(watch.row(index).nnz);
    std::vector<uint32_t> list = watch.columns(index);
    spec.columns.insert(spec.columns.end(), list.begin(), list.end());
  }
  uint64_t id = h.add_job(q, h.make_descriptor(q, spec));
  h.ring_doorbell(q);
  return id;
}

void set_acc_cap(Harness& h, unsigned q, uint32_t vectors) {
  h.queue(q).caps.acc = vectors;
  if (h.write_reg(HGM_Q(q, HGM_Q_CAP_ACC), vectors) != kRespOkay) h.fail("CAP_ACC write refused");
}

void wait_for(Harness& h, const std::function<bool()>& condition, uint64_t limit, const std::string& what) {
  uint64_t start = h.cycle;
  while (!condition()) {
    if (h.cycle - start > limit) {
      h.fail(format("timed out after %" PRIu64 " cycles waiting for %s (shared held %u %u %u %u)", limit, what.c_str(),
                    held(0), held(1), held(2), held(3)));
    }
    h.tick();
  }
}

void require_probe(Harness& h) {
  if (probe.samples == 0) h.fail("the shared_held probe gave no sample, so nothing here can be checked");
}

// Gather latency with AR always ready, so a burst is accepted in the cycle ARVALID rises
void quick_memory(Harness& h, unsigned latency_min, unsigned latency_max) {
  fast_memory(h);
  PortConfig& gather = h.gather->config();
  gather.read_latency_min = latency_min;
  gather.read_latency_max = latency_max;
  gather.ar_ready = 1.0;
  gather.r_gap = 0.0;
  PortConfig& mem = h.mem_port->config();
  mem.aw_ready = mem.w_ready = mem.ar_ready = 1.0;
}

// Largest request of a window, as the deficit limit counts it, with FP32 outputs
uint32_t largest_request(const hgm_model::Window& window) {
  uint32_t write_beats = (std::min<uint32_t>(window.dim, 256) * 4 + 62) / 32;
  return std::max(hgm_model::max_request_beats(window), write_beats);
}

}  // namespace

// Waiters held by their own cap, by an abort and by a queue reset are passed over
void test_acc_passed_over(Harness& h) {
  if (HGM_NUM_QUEUES != 4) h.fail("this test is written for the reduced build");
  const unsigned capped = 0, aborted = 1, reset = 2, user = 3;
  const uint32_t short_nnz = 16, hold_nnz = 24;
  const uint64_t capped_window = 3000, retake_limit = 40000;
  const unsigned attempts = 6;
  uint32_t user_nnz = 40;
  std::vector<std::string> problems;
  quick_memory(h, 10, 60);
  h.log_records = false;

  // Set up eight-vector rows everywhere (BF16 dim 256, 8 beats), and FP32 ones of 16 beats for queue 0
  for (unsigned q = 0; q < 4; ++q) {
    h.make_table(q, 0, table(2048, 256, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
  }
  h.make_table(capped, 1, table(256, 256, HGM_FMT_FP32, Values::kNormal, static_cast<int>(capped)));
  for (unsigned q = 0; q < 4; ++q) h.configure_queue(q, 4);
  RowWatch watch(h);
  ShareMeter meter;
  probe.clock = &h.cycle;
  ProbeListener listener([&] { meter.sample(); });

  // A running row stages every CSR chunk its queue may hold, which would starve the rows of the other queues
  h.write_reg(HGM_Q(user, HGM_Q_CAP_CHUNKS), 8);

  // Fill the user's reservation and three shared regions. Its four rows run in step, so they end together
  auto keep_user_busy = [&] {
    top_up_queue(h, user, 3, [&] {
      CsrSpec spec = csr(8, user_nnz, user_nnz, static_cast<uint16_t>(h.queue(user).tail));
      spec.weighted = false;
      return spec;
    });
  };
  auto run_user = [&](uint64_t cycles) {
    for (uint64_t end = h.cycle + cycles; h.cycle < end;) {
      keep_user_busy();
      h.run(std::min<uint64_t>(250, end - h.cycle));
    }
  };
  auto wait_user = [&](const std::function<bool()>& condition, const std::string& what) {
    uint64_t start = h.cycle;
    while (!condition()) {
      if (h.cycle - start > retake_limit) {
        h.fail(format("timed out after %" PRIu64 " cycles waiting for %s (shared held %u %u %u %u)", retake_limit,
                      what.c_str(), held(0), held(1), held(2), held(3)));
      }
      keep_user_busy();
      h.run(16);
    }
  };
  keep_user_busy();
  wait_user([&] { return held(user) == 24; }, "queue 3 to hold three shared regions");
  require_probe(h);
  h.note("queue 3 holds its reservation and 24 shared vectors");

  // Three rows of one job: two take the reservation and the last free region, the third must wait
  auto three_rows = [&](unsigned q, uint16_t tag, std::vector<int>& rows) {
    rows.clear();
    for (uint32_t i = 0; i < 3; ++i) rows.push_back(watch.add(format("q%u_%u", q, i), q, 0, 64 * i, 64, short_nnz));
    return add_rows(h, watch, q, 0, rows, tag);
  };
  auto waiting_rows = [&](const std::vector<int>& rows) {
    int count = 0;
    for (int row : rows) count += watch.row(row).requests == 0;
    return count;
  };

  // Abort queue 1's job while its third row waits, with the SLVERR on its third burst after it took a shared
  // region. The user's rows end at their own times, so an attempt whose third row got a freed region is repeated
  const hgm_model::Window& window = h.queue(aborted).windows[0];
  std::vector<int> b_rows;
  uint64_t b_job = 0;
  uint64_t b_full = 0;
  bool reached = false;
  for (unsigned attempt = 1; attempt <= attempts && !reached; ++attempt) {
    if (attempt > 1) {
      h.resume(aborted);
    }
    b_job = three_rows(aborted, static_cast<uint16_t>(attempt), b_rows);
    h.job(b_job).allowed_codes = {HGM_FAULT_GATHER_SLVERR};
    h.job(b_job).may_succeed = false;
    watch.clear_error();
    wait_user([&] { return held(aborted) >= 8; }, "queue 1 to take a shared region");
    b_full = h.cycle;
    ErrorRule rule;
    rule.lo = window.base;
    rule.hi = window.base + 192ull * window.stride;
    rule.skip = 2;
    rule.owner = static_cast<int>(aborted);
    h.gather->rules().clear();
    h.gather->rules().push_back(rule);
    wait_user([&] { return watch.error_beat() != 0; }, "the SLVERR beat of queue 1");
    bool claimed = probe.last_claim[aborted] + 2 >= watch.error_beat();
    reached = waiting_rows(b_rows) == 1 && held(aborted) == 8 && held_total() == kShared && claimed;
    h.note(format("attempt %u: at the SLVERR queue 1 had %d rows without a request, held %u shared vectors and %s the "
                  "claim, and the shared space held %u of %u",
                  attempt, waiting_rows(b_rows), held(aborted), claimed ? "held" : "did not hold", held_total(),
                  kShared));
    const Job& faulted = expect_fault(h, aborted, b_job, HGM_FAULT_GATHER_SLVERR);
    if (faulted.fault_row > 2) h.fail(format("fault record names row %u of a three-row job", faulted.fault_row));

    // Its claim and blocks are gone once the fault record is written
    if (probe.last_claim[aborted] > faulted.record_cycle) {
      problems.push_back(format("queue 1 still held the claim %" PRIu64 " cycles after the B response of its fault "
                                "record",
                                probe.last_claim[aborted] - faulted.record_cycle));
      h.note("problem: " + problems.back());
    }
    wait_for(h, [&] { return held(aborted) == 0; }, 20000, "queue 1 to free its shared vectors after the abort");
    if (probe.last_held[aborted] > faulted.record_cycle + 8) {
      problems.push_back(format("queue 1 still held shared vectors %" PRIu64 " cycles after the B response of its "
                                "fault record",
                                probe.last_held[aborted] - faulted.record_cycle));
      h.note("problem: " + problems.back());
    }
  }
  h.gather->rules().clear();
  if (!reached) {
    h.fail(format("queue 1 was never waiting for a block as the first waiter when its job took SLVERR in %u attempts",
                  attempts));
  }
  uint64_t claim_left = 0;
  if (probe.last_claim[aborted] > watch.error_beat()) claim_left = probe.last_claim[aborted] - watch.error_beat();
  h.note(format("reached: queue 1 held its reservation and a shared region, and its third row had waited %" PRIu64
                " cycles as the first waiter, with the claim and the shared space full, when its job took SLVERR. The "
                "claim left queue 1 within %" PRIu64 " cycles of the SLVERR beat",
                watch.error_beat() - b_full, claim_left + 1));
  uint64_t freed = h.cycle;
  meter.start();
  wait_user([&] { return meter.taken(user) >= 8; }, "queue 3 to take shared space after the abort");
  meter.stop();
  if (watch.row(b_rows[0]).requests && watch.row(b_rows[1]).requests && watch.row(b_rows[2]).requests) {
    uint64_t latest = 0;
    for (int row : b_rows) latest = std::max(latest, watch.row(row).first_ar);
    if (latest > watch.error_beat() + 32) {
      h.fail(format("the waiting row of the aborted job issued its first request %" PRIu64 " cycles after the SLVERR",
                    latest - watch.error_beat()));
    }
  }
  h.note(format("queue 1 left the waiters: FAULTED with GATHER_SLVERR, and queue 3 took shared space %" PRIu64
                " cycles after queue 1 freed its region",
                h.cycle - freed));

  // Reset queue 2 while its third row waits, in the same way
  std::vector<int> c_rows;
  uint64_t reset_written = 0;
  reached = false;
  for (unsigned attempt = 1; attempt <= attempts && !reached; ++attempt) {
    if (attempt > 1) h.enable_queue(reset, true);
    three_rows(reset, static_cast<uint16_t>(attempt), c_rows);
    wait_user([&] { return held(reset) >= 8; }, "queue 2 to take a shared region");
    uint64_t c_full = h.cycle;
    run_user(300);
    bool claimed = claimed_by(reset);
    h.start_queue_reset(reset);
    reset_written = h.cycle;
    reached = waiting_rows(c_rows) == 1 && held(reset) == 8 && held_total() == kShared && claimed;
    h.note(format("attempt %u: at the RESET write queue 2 had %d rows without a request after %" PRIu64
                  " cycles, held %u shared vectors and %s the claim, and the shared space held %u of %u",
                  attempt, waiting_rows(c_rows), h.cycle - c_full, held(reset), claimed ? "held" : "did not hold",
                  held_total(), kShared));

    // Its blocks are free once RESET_DONE is set. The bit was clear in the read before the one that saw it
    uint64_t asked = h.cycle;
    while (!(h.read_reg(HGM_Q(reset, HGM_Q_INT_STATUS)) & HGM_INT_RESET_DONE)) {
      if (h.cycle - c_full > retake_limit) h.fail("queue reset of queue 2 did not finish");
      asked = h.cycle;
    }
    uint64_t done = h.cycle;
    uint32_t left = held(reset);
    if (probe.last_claim[reset] > done) {
      problems.push_back(format("queue 2 held the claim after RESET_DONE was read at cycle %" PRIu64, done));
      h.note("problem: " + problems.back());
    }
    wait_for(h, [&] { return held(reset) == 0; }, 20000, "queue 2 to free its shared vectors after its reset");
    if (h.cycle - done > 8) {
      problems.push_back(format("queue 2 still held %u shared vectors when RESET_DONE was read at cycle %" PRIu64
                                " (read started at cycle %" PRIu64 ") and freed them %" PRIu64 " cycles later",
                                left, done, asked, h.cycle - done));
      h.note("problem: " + problems.back());
    }
    h.finish_queue_reset(reset);
  }
  if (!reached) {
    h.fail(format("queue 2 was never waiting for a block as the first waiter when it was reset in %u attempts",
                  attempts));
  }
  h.note("reached: queue 2 held its reservation and a shared region, and its third row waited as the first waiter, "
         "with the claim and the shared space full, when RESET was written");
  freed = h.cycle;
  meter.start();
  wait_user([&] { return meter.taken(user) >= 8; }, "queue 3 to take shared space after the reset");
  meter.stop();
  for (int row : c_rows) {
    if (watch.row(row).first_ar > reset_written + 32) {
      h.fail(format("a row of the reset queue issued its first request %" PRIu64 " cycles after RESET was written",
                    watch.row(row).first_ar - reset_written));
    }
  }
  h.note(format("queue 2 left the waiters: DISABLED with its indices at 0 and no record, and queue 3 took shared space "
                "%" PRIu64 " cycles after the reset finished",
                h.cycle - freed));

  // Give the user rows of 16 nonzeros, so that all four are staged and turn over often
  user_nnz = 16;

  // Two rows of queue 0 take its reservation and a shared region. Both are staged in full and run slowly, with
  // requests of 16 beats at a quantum of 1 beat and one request in flight, so that they last
  h.write_reg(HGM_Q(capped, HGM_Q_CAP_CHUNKS), 2 * hold_nnz / 8);
  h.write_reg(HGM_Q(capped, HGM_Q_CAP_BEATS), 17);
  h.write_reg(HGM_Q(capped, HGM_Q_QUANTUM), 1);
  set_acc_cap(h, capped, 16);
  int empty = watch.add("q0_empty", capped, 1, 192, 64, 0);
  std::vector<int> a_hold{watch.add("q0_hold0", capped, 1, 0, 64, hold_nnz),
                          watch.add("q0_hold1", capped, 1, 64, 64, hold_nnz)};
  int a_next = watch.add("q0_next", capped, 1, 128, 64, 8);
  add_rows(h, watch, capped, 1, {empty, empty, a_hold[0], a_hold[1]}, 3);
  wait_user([&] { return held(capped) == 8 && waiting_rows(a_hold) == 0; }, "queue 0 to take a shared region");
  run_user(1000);

  // Then its next row, with room for one more chunk, while the shared space is full. CAP_ACC 16 holds it back
  wait_user([&] { return held_total() == kShared; }, "the shared space to fill");
  add_rows(h, watch, capped, 1, {a_next}, 4);
  h.write_reg(HGM_Q(capped, HGM_Q_CAP_CHUNKS), 2 * hold_nnz / 8 + 2);
  meter.start();
  run_user(300);
  meter.stop();
  double full_at_start = meter.full_share();
  run_user(1200);
  auto holding = [&] {
    return watch.row(a_hold[0]).requests < hold_nnz && watch.row(a_hold[1]).requests < hold_nnz &&
           held(capped) == 8;
  };
  if (watch.row(a_next).requests != 0 || !holding() || full_at_start == 0) {
    h.fail(format("queue 0 did not wait with its reservation and a shared region held and its next row held by "
                  "CAP_ACC 16 (next row requests %" PRIu64 ", holding rows requests %" PRIu64 " and %" PRIu64
                  ", shared space full %.0f%% of the first 300 cycles)",
                  watch.row(a_next).requests, watch.row(a_hold[0]).requests, watch.row(a_hold[1]).requests,
                  100.0 * full_at_start));
  }
  h.note(format("reached: queue 0 at CAP_ACC 16 holds its reservation and 8 shared vectors (under its share of 16), "
                "and its next row, which needs 8 more, was submitted with the shared space full (full in %.0f%% of the "
                "next 300 cycles)",
                100.0 * full_at_start));

  // Others must keep taking shared space while queue 0 is passed over
  meter.start();
  run_user(capped_window);
  meter.stop();
  if (!holding()) h.fail("a holding row of queue 0 ended inside the window");
  if (watch.row(a_next).requests != 0) h.fail("queue 0 was granted beyond its accumulator cap");
  h.note(format("while queue 0 was held by its cap for %" PRIu64 " cycles: queue 3 took %" PRIu64
                " shared vectors and held %.1f on average, the shared space held %.1f of %u on average and was full "
                "%.0f%% of the time, longest stretch with a free region %" PRIu64 " cycles",
                meter.cycles(), meter.taken(user), meter.mean(user), meter.mean_total(), kShared,
                100.0 * meter.full_share(), meter.longest_idle()));
  if (meter.claim_cycles(capped) != 0) {
    h.fail(format("queue 0 held the claim for %" PRIu64 " cycles while CAP_ACC held its request back",
                  meter.claim_cycles(capped)));
  }
  if (meter.taken(user) < 8) h.fail("queue 3 took no shared space while the capped waiter was passed over");
  if (meter.mean_total() < kShared / 2) {
    h.fail(format("shared space idle while queue 0 was held by its cap: %.1f of %u vectors held on average",
                  meter.mean_total(), kShared));
  }

  // Let every queue finish
  set_acc_cap(h, capped, 0xFFFF);
  h.enable_queue(reset, true);
  add_rows(h, watch, reset, 0, c_rows, 9);
  h.resume(aborted);
  add_rows(h, watch, aborted, 0, b_rows, 9);
  h.wait_done(-1, true, 400000);
  if (watch.row(a_next).requests != 8) h.fail("queue 0 did not finish its next row after its cap was raised");
  for (unsigned q = 0; q < 4; ++q) h.check_counters(q);
  h.note("every queue finished and every job matched the model");
  if (!problems.empty()) h.fail(problems.front() + (problems.size() > 1 ? " (and more above)" : ""));
}

// One long one-vector row in the top shared region, the others held by slow eight-vector rows, an eight-vector
// waiter, and a weight change of the one-vector row's queue while it waits
void test_acc_claim_bound(Harness& h) {
  if (HGM_NUM_QUEUES != 4) h.fail("this test is written for the reduced build");
  const unsigned waiter = 0, spread = 1, lower = 2, upper = 3;
  const uint32_t lower_nnz = 16, upper_nnz = 16, long_nnz = 30, first_nnz = 8, reserve_nnz = 24;
  const uint64_t weight_delay = 1500, step_limit = 60000;
  const uint32_t spread_weight = 4;

  // A queue stages one row that is longer than its CSR chunks at a time, and the reduced build has 16 chunks, so
  // every holding row is staged in full and the one-vector row may hold 2 chunks. The rows last because the
  // memory is slow and their queues keep one request in flight
  quick_memory(h, 1500, 2000);
  h.log_records = false;

  // Eight-vector windows (BF16 dim 256, 8 beats), one-vector rows for queue 1 (BF16 dim 32, one beat), and
  // eight-vector rows of 16 beats (FP32 dim 256) for the reservation of queue 0
  for (unsigned q = 0; q < 4; ++q) {
    h.make_table(q, 0, table(512, 256, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
  }
  h.make_table(spread, 1, table(512, 32, HGM_FMT_BF16, Values::kNormal, static_cast<int>(spread)));
  h.make_table(waiter, 1, table(512, 256, HGM_FMT_FP32, Values::kNormal, static_cast<int>(waiter)));
  for (unsigned q = 0; q < 4; ++q) h.configure_queue(q, 4);
  for (unsigned q : {lower, upper}) h.write_reg(HGM_Q(q, HGM_Q_CAP_BEATS), 9);

  // Queue 0 keeps one 16-beat request of its reservation row in flight, while its waiting request of 8 beats
  // always fits CAP_BEATS, so that the cap never makes it ineligible
  h.write_reg(HGM_Q(waiter, HGM_Q_CAP_BEATS), 24);
  h.write_reg(HGM_Q(waiter, HGM_Q_CAP_CHUNKS), reserve_nnz / 8);
  h.write_reg(HGM_Q(spread, HGM_Q_CAP_CHUNKS), 2);
  set_acc_cap(h, waiter, 8);
  set_acc_cap(h, spread, 8);
  RowWatch watch(h);
  probe.clock = &h.cycle;

  // First a row in the reservation, then the rows that must go to the shared space
  auto reserve_then = [&](unsigned q, unsigned first_window, uint32_t nnz, unsigned w, const std::vector<int>& rows,
                          uint16_t tag) {
    int empty = watch.add(format("q%u_empty", q), q, first_window, 448, 32, 0);
    int first = watch.add(format("q%u_reserve", q), q, first_window, 384, 64, nnz);
    add_rows(h, watch, q, first_window, {empty, empty, empty, first}, tag);
    wait_for(h, [&] { return watch.row(first).requests > 0; }, step_limit,
             format("the reservation row of queue %u", q));
    if (!rows.empty()) add_rows(h, watch, q, w, rows, static_cast<uint16_t>(tag + 1));
    return first;
  };

  // Queue 2 holds regions 0 and 1, queue 3 region 2, all with slow eight-vector rows
  std::vector<int> lower_rows{watch.add("c_hold0", lower, 0, 0, 64, lower_nnz),
                              watch.add("c_hold1", lower, 0, 64, 64, lower_nnz)};
  reserve_then(lower, 0, first_nnz, 0, lower_rows, 1);
  wait_for(h, [&] { return held(lower) == 16; }, step_limit, "queue 2 to take regions 0 and 1");
  require_probe(h);
  std::vector<int> upper_rows{watch.add("d_hold", upper, 0, 0, 64, upper_nnz)};
  reserve_then(upper, 0, first_nnz, 0, upper_rows, 3);
  wait_for(h, [&] { return held(upper) == 8; }, step_limit, "queue 3 to take region 2");

  // Queue 1's long one-vector row starts at the top of the free space, region 3
  int long_row = watch.add("b_long", spread, 1, 0, 64, long_nnz);
  reserve_then(spread, 0, first_nnz, 1, {}, 5);

  // Hold queue 1 to 4 beats in flight from its next job on, so that its one-beat bursts leave gather IDs for
  // the other queues
  h.write_reg(HGM_Q(spread, HGM_Q_CAP_BEATS), 4);
  add_rows(h, watch, spread, 1, {long_row}, 6);
  set_acc_cap(h, spread, 9);
  wait_for(h, [&] { return held(spread) == 1; }, step_limit, "the one-vector row of queue 1 to start");

  // Rows of queue 1 that wait for a stream or a block, and run on beside the waiter
  std::vector<int> short_rows;
  for (uint32_t i = 0; i < 6; ++i) short_rows.push_back(watch.add(format("s%u", i), spread, 1, 64 + 32 * i, 32, 2));
  add_rows(h, watch, spread, 1, short_rows, 7);
  h.note(format("reached: regions 0 to 2 are held by slow eight-vector rows of queues 2 and 3, and the one-vector row "
                "of queue 1 holds region 3 alone, so no aligned eight-vector region is empty (shared held %u of %u)",
                held_total(), kShared));

  // Queue 0 holds its reservation with a slow row staged in full
  int a_reserve = reserve_then(waiter, 1, reserve_nnz, 0, {}, 8);
  int next = watch.add("a_next", waiter, 0, 128, 64, 8);
  h.run(500);

  // Stage the waiter's row behind CAP_ACC 8, then let it ask for a shared block. Its request can be granted from
  // the B response of the CAP_ACC write
  add_rows(h, watch, waiter, 0, {next}, 9);
  h.write_reg(HGM_Q(waiter, HGM_Q_CAP_CHUNKS), reserve_nnz / 8 + 2);
  h.run(500);
  if (watch.row(next).requests != 0) h.fail("queue 0 went past CAP_ACC 8");
  probe.first_claim[waiter] = 0;
  set_acc_cap(h, waiter, 16);
  uint64_t wait_start = h.cycle;
  uint64_t most_remaining = long_nnz - watch.row(long_row).requests;
  std::vector<bool> busy(4);
  for (unsigned q = 0; q < 4; ++q) busy[q] = !h.all_done(static_cast<int>(q));

  // Raise the weight of queue 1 while queue 0 waits, which changes W and every share
  h.run(weight_delay);
  if (watch.row(next).requests != 0) h.fail("queue 0 was granted a block while every region was in use");
  uint32_t weight_before = h.queue(spread).weight;
  if (h.write_reg(HGM_Q(spread, HGM_Q_WEIGHT), spread_weight) != kRespOkay) h.fail("WEIGHT write refused");
  uint64_t weight_write = h.cycle;
  uint32_t weight_read = h.read_reg(HGM_Q(spread, HGM_Q_WEIGHT)) & 0xFF;
  if (weight_read != spread_weight) {
    h.fail(format("WEIGHT of queue 1 reads %u after a write of %u", weight_read, spread_weight));
  }
  h.note(format("queue 0 waiting for an eight-vector block since cycle %" PRIu64 ", WEIGHT of queue 1 written %u at "
                "cycle %" PRIu64 " with %" PRIu64 " requests of its one-vector row left",
                wait_start, spread_weight, weight_write, long_nnz - watch.row(long_row).requests));

  // Terms of the stated bound. Credits are WEIGHT x QUANTUM, and every queue's largest request is the empty-slice
  // write of 33 beats of its dimension-256 window. The credit of queue 1 changes during the wait, so its rounds take
  // the smaller credit and the sums take the larger, which gives each term its largest value over the wait
  std::vector<uint64_t> credit(4), credit_most(4);
  std::vector<uint64_t> largest(4);
  for (unsigned q = 0; q < 4; ++q) {
    credit[q] = credit_most[q] = static_cast<uint64_t>(h.queue(q).weight) * h.queue(q).quantum;
    largest[q] = 0;
    for (const hgm_model::Window& window : h.queue(q).windows) {
      if (window.valid) largest[q] = std::max<uint64_t>(largest[q], largest_request(window));
    }
  }
  credit[spread] = static_cast<uint64_t>(std::min(weight_before, spread_weight)) * h.queue(spread).quantum;
  credit_most[spread] = static_cast<uint64_t>(std::max(weight_before, spread_weight)) * h.queue(spread).quantum;
  uint64_t credit_sum = 0, deficit_sum = 0;
  for (unsigned q = 0; q < 4; ++q) {
    if (!busy[q]) continue;
    credit_sum += credit_most[q];
    deficit_sum += credit_most[q] + largest[q];
  }
  // M covers output writes too. The memory answers a write at most write_latency_max after its last W beat, and
  // the longest output burst here is 32 beats (1 KB of FP32 outputs) taken one a cycle
  auto memory_bound = [&] {
    uint64_t write = h.mem_port->config().write_latency_max + 32;
    return std::max<uint64_t>({h.gather->config().read_latency_max, watch.worst_latency(), write});
  };
  auto release_cycles = [&] { return 8 + ceil_div(memory_bound() + 32, 32); };
  auto round_trip = [&] { return memory_bound() + 96 + HGM_RB_SLOTS * release_cycles(); };
  auto beat_cycles = [&] { return release_cycles() + ceil_div(memory_bound() + 32, HGM_NUM_TAGS); };
  // Queue 1's caps hold its row back, CAP_BEATS 4 taken as at least its largest request
  uint64_t spread_caps = std::max<uint64_t>(4, largest[spread]);
  auto held_by_caps = [&](uint64_t requests) {
    if (spread_caps >= HGM_RB_SLOTS) return uint64_t{0};
    return ceil_div(4 * requests * largest[spread], spread_caps - largest[spread] + 1) * round_trip();
  };
  auto rounds_for = [&](uint64_t requests) {
    return ceil_div(4 * requests * largest[spread] + credit[spread] + largest[spread], credit[spread]);
  };
  uint64_t first_rounds = ceil_div(5 * largest[waiter] + credit[waiter], credit[waiter]);
  auto wait_bound = [&] {
    uint64_t rounds = rounds_for(most_remaining);
    return beat_cycles() * ((rounds + first_rounds) * credit_sum + 2 * deficit_sum) + rounds + first_rounds +
           held_by_caps(most_remaining) + 2 * round_trip();
  };

  // One request of queue 1's shared row slice, by the same terms
  auto grant_gap = [&] {
    uint64_t rounds = rounds_for(1);
    return beat_cycles() * (rounds * credit_sum + 2 * deficit_sum) + rounds + held_by_caps(1) + 2 * round_trip();
  };

  // Follow queue 1's one-vector row until it ends and queue 0 is granted
  uint64_t last_total = watch.row(long_row).requests;
  uint64_t last_grant = h.cycle;
  uint64_t wait_end = 0;
  uint64_t worst_gap = 0;
  while (wait_end == 0 || watch.row(long_row).requests != long_nnz) {
    h.run(16);
    if (wait_end == 0 && watch.row(next).requests > 0) wait_end = watch.row(next).first_ar;
    if (wait_end == 0 && h.cycle - wait_start > wait_bound()) {
      h.fail(format("queue 0 has waited %" PRIu64 " cycles for its block, bound %" PRIu64, h.cycle - wait_start,
                    wait_bound()));
    }
    uint64_t total = watch.row(long_row).requests;
    if (total != last_total) {
      last_total = total;
      last_grant = h.cycle;
    } else if (total != long_nnz) {
      worst_gap = std::max(worst_gap, h.cycle - last_grant);
      if (h.cycle - last_grant > grant_gap()) {
        h.fail(format("the one-vector row of queue 1 got no grant for %" PRIu64 " cycles, bound %" PRIu64,
                      h.cycle - last_grant, grant_gap()));
      }
    }
  }
  uint64_t long_end = watch.row(long_row).last_ar;
  h.note(format("queue 1 finished its one-vector row at WEIGHT %u (last request at cycle %" PRIu64 "), longest gap "
                "between its grants %" PRIu64 " cycles (bound %" PRIu64 ")",
                spread_weight, long_end, worst_gap, grant_gap()));

  // The claim is the top region, the one with a single vector in use, made as the wait began
  uint64_t claim_start = probe.first_claim[waiter];
  if (claim_start == 0 || claim_start > wait_end) h.fail("queue 0 waited without holding the claim");
  if (claim_start > wait_start + weight_delay) {
    h.fail(format("queue 0 claimed its region only %" PRIu64 " cycles into its wait, so it was not waiting as the "
                  "first waiter before",
                  claim_start - wait_start));
  }
  h.note(format("queue 0 claimed the region at vector %u of size class %u at cycle %" PRIu64 ", %" PRIu64
                " cycles after the CAP_ACC B response",
                probe.first_base[waiter], probe.first_class[waiter], claim_start, claim_start - wait_start));
  if (probe.first_class[waiter] != 3 || probe.first_base[waiter] != kShared - 8) {
    h.fail(format("queue 0 claimed the region at vector %u of class %u, while only the region at vector %u had a "
                  "single vector in use",
                  probe.first_base[waiter], probe.first_class[waiter], kShared - 8));
  }

  // Queue 0 holds no shared vector and stays eligible, so it stays the first waiter whatever W becomes
  for (unsigned q = 0; q < 4; ++q) {
    if (q != waiter && probe.last_claim[q] >= claim_start && probe.last_claim[q] < wait_end) {
      h.fail(format("the claim moved to queue %u at cycle %" PRIu64 " while queue 0 waited under its share",
                    q, probe.last_claim[q]));
    }
  }

  // Wait against its bound
  uint64_t waited = wait_end - wait_start;
  uint64_t rounds = rounds_for(most_remaining);
  h.note(format("wait of queue 0: %" PRIu64 " cycles from the CAP_ACC B response to its first AR, and the one-vector "
                "row issued its last request %" PRIu64 " cycles into the wait; bound %" PRIu64 " cycles with M %" PRIu64
                ", D %" PRIu64 ", Trt %" PRIu64 ", K %" PRIu64 ", n %" PRIu64 ", R %" PRIu64 ", Rf %" PRIu64 ", Csum %" PRIu64
                ", Dsum %" PRIu64 " and P %" PRIu64,
                waited, long_end - wait_start, wait_bound(), memory_bound(), release_cycles(), round_trip(), beat_cycles(),
                most_remaining, rounds, first_rounds, credit_sum, deficit_sum, held_by_caps(most_remaining)));
  if (wait_end < long_end) {
    h.fail("queue 0 got its block before the one-vector row finished, so a region was free and the case was missed");
  }
  if (waited > wait_bound()) h.fail(format("queue 0 waited %" PRIu64 " cycles, bound %" PRIu64, waited, wait_bound()));

  // Check how long the claim stayed in force
  uint64_t claim_span = probe.last_claim[waiter] - claim_start + 1;
  h.note(format("the claim of queue 0 was in force for %" PRIu64 " cycles, limit T + 2 = %" PRIu64, claim_span,
                wait_bound() + 2));
  if (claim_span > wait_bound() + 2) {
    h.fail(format("the claim of queue 0 stayed in force for %" PRIu64 " cycles, limit %" PRIu64, claim_span,
                  wait_bound() + 2));
  }
  std::vector<int> holders = lower_rows;
  holders.push_back(upper_rows[0]);
  holders.push_back(a_reserve);
  for (int row : holders) {
    if (watch.row(row).requests == watch.row(row).nnz && watch.row(row).last_ar < wait_end) {
      h.fail(format("row %s ended before queue 0 was granted, so the case was missed", watch.row(row).name.c_str()));
    }
  }

  // Let everything finish, the rows of queue 1 at its new weight
  h.wait_done(-1, true, 1000000);
  for (int row : short_rows) {
    if (watch.row(row).requests != watch.row(row).nnz) h.fail("a short row of queue 1 did not run");
  }
  for (unsigned q = 0; q < 4; ++q) h.check_counters(q);
  h.note("every queue finished and every job matched the model");
}

// Sixteen queues at equal weight share the shared space equally
void test_acc_equal_shares(Harness& h) {
  const unsigned windows = 3;
  const uint64_t warm_up = 20000, window_cycles = 10000;
  const double share = static_cast<double>(kShared) / HGM_NUM_QUEUES;
  target_memory(h);
  PortConfig& mem = h.mem_port->config();
  mem.stall_rate = 0.004;
  mem.stall_min = 32;
  mem.stall_max = 200;
  mem.stall_mask = 1u << kStallW;
  h.log_records = false;

  // One-vector rows (BF16 dim 32, one beat) of one nonzero on every queue
  for (unsigned q = 0; q < queues(); ++q) {
    h.make_table(q, 0, table(1024, 32, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
  }
  auto fill = [&] {
    for (unsigned q = 0; q < queues(); ++q) {
      top_up_queue(h, q, 4, [&] {
        CsrSpec spec = csr(64, 1, 1, static_cast<uint16_t>(h.queue(q).tail));
        spec.weighted = false;
        return spec;
      });
    }
  };
  ShareMeter meter;
  ProbeListener listener([&] { meter.sample(); });

  // Warm up, then measure each window
  fill();
  for (uint64_t end = h.cycle + warm_up; h.cycle < end;) {
    fill();
    h.run(500);
  }
  require_probe(h);
  h.note(format("warm-up done, shared space %u vectors, share %.1f each; measuring %u windows of %" PRIu64 " cycles",
                kShared, share, windows, window_cycles));
  double worst = 0;
  unsigned worst_queue = 0;
  std::vector<uint32_t> peak(queues(), 0);
  for (unsigned w = 0; w < windows; ++w) {
    meter.start();
    for (uint64_t end = h.cycle + window_cycles; h.cycle < end;) {
      fill();
      h.run(250);
    }
    meter.stop();
    std::string line;
    for (unsigned q = 0; q < queues(); ++q) {
      double error = std::abs(meter.mean(q) - share);
      if (error > worst) {
        worst = error;
        worst_queue = q;
      }
      peak[q] = std::max(peak[q], meter.peak(q));
      line += format(" %.2f", meter.mean(q));
    }
    h.note(format("window %u: shared space held %.1f of %u on average; mean held per queue:%s", w, meter.mean_total(),
                  kShared, line.c_str()));
    if (meter.mean_total() < kShared - 8) {
      h.fail(format("window %u: the shared space was not the limit (%.1f of %u held on average)", w, meter.mean_total(),
                    kShared));
    }
  }
  std::string peaks;
  for (unsigned q = 0; q < queues(); ++q) peaks += format(" %u", peak[q]);
  h.note(format("largest H per queue:%s", peaks.c_str()));
  h.note(format("equal shares: worst distance of a queue's mean from %.1f is %.2f vectors (queue %u), limit 1 block "
                "of 1 vector",
                share, worst, worst_queue));
  if (worst > 1.0) h.fail(format("queue %u held %.2f shared vectors from its share on average", worst_queue, worst));

  // Drain and check every job
  h.mem_port->config().stall_rate = 0.0;
  h.wait_done(-1, true, 600000);
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
}
