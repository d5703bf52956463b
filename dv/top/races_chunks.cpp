// Chunk cap and accumulator block races

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Caps;

const uint32_t kColumnsPerRow = 8;
const uint32_t kWalkerDim = 32;

// Gather bursts of one job whose rows each read their own kColumnsPerRow table rows
class RowBursts {
 public:
  struct Row {
    uint64_t first = 0;
    uint64_t last = 0;
    unsigned issued = 0;
    unsigned returned = 0;
  };

  RowBursts(Harness& h, uint64_t base, uint32_t stride, size_t rows) : h_(h), base_(base), stride_(stride), rows_(rows) {
    h_.on_gather_address = [this](uint32_t id, uint64_t addr, uint64_t cycle) {
      int r = row_of(addr);
      if (r < 0) return;
      Row& row = rows_[static_cast<size_t>(r)];
      if (row.issued++ == 0) row.first = cycle;
      row.last = cycle;
      owner_[id] = r;
      if (on_burst) on_burst(static_cast<size_t>(r), cycle);
    };
    h_.on_gather_done = [this](uint32_t id, uint64_t) {
      auto found = owner_.find(id);
      if (found == owner_.end()) return;
      ++rows_[static_cast<size_t>(found->second)].returned;
      owner_.erase(found);
    };
  }
  ~RowBursts() {
    h_.on_gather_address = nullptr;
    h_.on_gather_done = nullptr;
  }

  const Row& operator[](size_t r) const { return rows_[r]; }
  std::function<void(size_t row, uint64_t cycle)> on_burst;

 private:
  int row_of(uint64_t addr) const {
    if (addr < base_) return -1;
    uint64_t r = (addr - base_) / stride_ / kColumnsPerRow;
    return r < rows_.size() ? static_cast<int>(r) : -1;
  }

  Harness& h_;
  uint64_t base_;
  uint32_t stride_;
  std::vector<Row> rows_;
  std::map<uint32_t, int> owner_;
};

uint32_t pick(Harness& h, uint32_t lo, uint32_t hi) { return lo + static_cast<uint32_t>(h.rng() % (hi - lo + 1)); }

// Memory profile drawn from the seed
void seeded_memory(Harness& h) {
  switch (h.rng() % 3) {
    case 0:
      target_memory(h);
      h.note("memory: target profile, 192 to 384 cycles");
      break;
    case 1: {
      unsigned latency = pick(h, 60, 200);
      fixed_memory(h, latency, latency / 2);
      h.note(format("memory: fixed %u cycles", latency));
      break;
    }
    default:
      for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
        PortConfig& c = port->config();
        c.read_latency_min = 40;
        c.read_latency_max = 500;
        c.write_latency_min = 20;
        c.write_latency_max = 300;
      }
      h.note("memory: wide spread, 40 to 500 cycles, with ready gaps");
      break;
  }
}

enum class Role { kShort, kBlocker, kWaiting, kWalker, kTrailing };

const char* role_name(Role role) {
  switch (role) {
    case Role::kBlocker:
      return "blocker";
    case Role::kWaiting:
      return "waiting";
    case Role::kWalker:
      return "walker";
    case Role::kTrailing:
      return "trailing";
    default:
      return "short";
  }
}

}  // namespace

// A long row in the walker holds its accumulator block while the rows staged behind it wait for one, and
// CAP_CHUNKS is cut to 2 at that moment. Three blocker rows on the other streams keep those streams busy
// until the long row owns its block, and CAP_ACC is then cut to one block so the staged rows can only wait
void test_race_cap_chunks_walker(Harness& h) {
  const bool reduced = queues() < 16;
  seeded_memory(h);

  // Lay out the rows around the long row, whose stream is drawn
  const unsigned lead = static_cast<unsigned>(h.rng() % 4);
  const unsigned walker = lead + 8;
  std::vector<Role> roles;
  std::vector<uint32_t> counts;
  for (unsigned r = 0; r < walker + 4; ++r) {
    Role role = Role::kShort;
    if (r == walker) {
      role = Role::kWalker;
    } else if (r > walker) {
      role = Role::kTrailing;
    } else if (r >= lead + 5) {
      role = Role::kWaiting;
    } else if (r >= lead + 1 && r <= lead + 3) {
      role = Role::kBlocker;
    }
    uint32_t nnz = 0;
    switch (role) {
      case Role::kBlocker:
        nnz = reduced ? pick(h, 16, 24) : pick(h, 60, 100);
        break;
      case Role::kWaiting:
        nnz = reduced ? pick(h, 10, 14) : pick(h, 16, 24);
        break;
      case Role::kWalker:
        nnz = reduced ? pick(h, 400, 550) : pick(h, 600, 800);
        break;
      case Role::kTrailing:
        nnz = pick(h, 2, 6);
        break;
      default:
        nnz = pick(h, 1, 3);
        break;
    }
    roles.push_back(role);
    counts.push_back(nnz);
  }
  const size_t rows = roles.size();

  // Give every row its own table rows, so each burst names its row
  uint64_t base = h.make_table(0, 0, table(static_cast<uint32_t>(rows) * kColumnsPerRow, kWalkerDim, HGM_FMT_FP32,
                                           Values::kNormal, 0));
  const uint32_t stride = h.queue(0).windows[0].stride;
  h.configure_queue(0, 4);
  h.set_caps(0, Caps{8, 0xFFFF, 4, 0xFFFF});
  CsrSpec spec = csr(static_cast<uint32_t>(rows), 1, 1, 0x51);
  spec.row_nnz = counts;
  for (size_t r = 0; r < rows; ++r) {
    for (uint32_t k = 0; k < counts[r]; ++k) {
      spec.columns.push_back(static_cast<uint32_t>(r) * kColumnsPerRow + static_cast<uint32_t>(h.rng() % kColumnsPerRow));
    }
  }
  std::string layout;
  for (size_t r = 0; r < rows; ++r) layout += format(" %zu:%s/%u", r, role_name(roles[r]), counts[r]);
  h.note(format("rows (row:role/nonzeros), long row %u on stream %u:%s", walker, walker % 4, layout.c_str()));

  RowBursts bursts(h, base, stride, rows);
  uint64_t id = h.add_job(0, h.make_descriptor(0, spec));
  h.ring_doorbell(0);
  auto issued_by = [&](Role role) {
    unsigned total = 0;
    for (size_t r = 0; r < rows; ++r) total += roles[r] == role ? bursts[r].issued : 0;
    return total;
  };
  auto nonzeros_of = [&](Role role) {
    unsigned total = 0;
    for (size_t r = 0; r < rows; ++r) total += roles[r] == role ? counts[r] : 0;
    return total;
  };

  // Wait for the long row's first burst, which means it owns its block
  h.wait_until([&] { return bursts[walker].issued > 0 || h.job(id).done; }, 400000, "the long row's first burst");
  if (h.job(id).done) h.fail("scenario not reached: the job ended before the long row issued");
  unsigned blockers_left = nonzeros_of(Role::kBlocker) - issued_by(Role::kBlocker);
  h.note(format("long row owns its block: first burst at cycle %" PRIu64 ", blockers have %u of %u bursts left, "
                "waiting rows issued %u", bursts[walker].first, blockers_left, nonzeros_of(Role::kBlocker),
                issued_by(Role::kWaiting)));
  if (issued_by(Role::kWaiting) != 0) h.fail("scenario not reached: a waiting row issued before the long row");

  // Cut CAP_ACC to one block, so the staged rows wait on the long row's block
  h.write_reg(HGM_Q(0, HGM_Q_CAP_ACC), 1);
  h.queue(0).caps.acc = 1;
  const uint64_t acc_cut = h.cycle;
  std::vector<size_t> holders;
  std::string held;
  for (size_t r = 0; r < rows; ++r) {
    if (roles[r] != Role::kBlocker) continue;
    held += format(" %zu:%u/%u", r, bursts[r].issued, counts[r]);
    if (bursts[r].issued > 0) holders.push_back(r);
  }
  h.note(format("CAP_ACC written 1, blocker bursts issued (row:issued/nonzeros):%s", held.c_str()));

  // Count the long row's grants in a row while blockers that hold a block have requests left. Those requests
  // take no accumulator space, and the queue's streams are served in rotation, so the run stays short
  const unsigned run_limit = 32;
  unsigned run = 0, longest_run = 0;
  bursts.on_burst = [&](size_t r, uint64_t cycle) {
    if (cycle <= acc_cut + 32) return;
    if (roles[r] == Role::kBlocker) {
      run = 0;
      return;
    }
    bool pending = false;
    for (size_t holder : holders) pending |= bursts[holder].issued < counts[holder];
    if (r == walker && pending) longest_run = std::max(longest_run, ++run);
  };

  // Let the blockers finish and free their blocks, unless the long row comes near the end of its staging first
  const unsigned staging = 17 * kColumnsPerRow + 4;
  auto blockers_returned = [&] {
    for (size_t r = 0; r < rows; ++r) {
      if (roles[r] == Role::kBlocker && bursts[r].returned < counts[r]) return false;
    }
    return true;
  };
  auto walker_near_end = [&] { return bursts[walker].issued + staging + 4 * kColumnsPerRow >= counts[walker]; };
  h.wait_until([&] { return blockers_returned() || walker_near_end() || h.job(id).done; }, 400000,
               "the blockers' last beats");
  bool blockers_done = blockers_returned();
  if (blockers_done) h.run(400);
  uint64_t blockers_last = 0;
  for (size_t r = 0; r < rows; ++r) {
    if (roles[r] == Role::kBlocker) blockers_last = std::max(blockers_last, bursts[r].last);
  }
  unsigned walker_issued = bursts[walker].issued;
  unsigned walker_left = counts[walker] - walker_issued;
  uint32_t state = h.read_reg(HGM_Q(0, HGM_Q_STATE));
  h.note(format("blockers %s (last burst at cycle %" PRIu64 ", %u bursts left), waiting rows issued %u, long row "
                "issued %u of %u, %zu gather bursts outstanding, Q_STATE %#x",
                blockers_done ? "done, waiting rows wait on the block" : "still running, waiting rows wait on them",
                blockers_last, nonzeros_of(Role::kBlocker) - issued_by(Role::kBlocker), issued_by(Role::kWaiting),
                walker_issued, counts[walker], h.gather->reads_outstanding(), state));
  if (issued_by(Role::kWaiting) != 0) h.fail("scenario not reached: a waiting row took a block beside the long row");

  // The long row's stream stages at most 17 segments and 4 requests, so it still needs chunks from the pool
  if (walker_left <= staging + 2 * kColumnsPerRow) {
    h.fail(format("scenario not reached: the long row has only %u nonzeros left", walker_left));
  }

  // Cut CAP_CHUNKS to the floor below the chunks the queue holds
  h.write_reg(HGM_Q(0, HGM_Q_CAP_CHUNKS), 2);
  h.queue(0).caps.chunks = 2;
  const uint64_t cut = h.cycle;
  h.note(format("CAP_CHUNKS written 2 at cycle %" PRIu64 " with the long row in the walker and %u nonzeros left",
                cut, walker_left));

  // The job completes with the model's results, or the watchdog ends the run
  try {
    h.wait_done(0);
  } catch (const TestFailure&) {
    h.note(format("stopped: long row issued %u of %u bursts, %u after the cut, last at cycle %" PRIu64
                  ", waiting rows issued %u", bursts[walker].issued, counts[walker], bursts[walker].issued - walker_issued,
                  bursts[walker].last, issued_by(Role::kWaiting)));
    throw;
  }
  h.note(format("long row issued %u bursts after the cut, last at cycle %" PRIu64 ", job record at cycle %" PRIu64,
                bursts[walker].issued - walker_issued, bursts[walker].last, h.job(id).record_cycle));
  if (bursts[walker].issued != counts[walker]) h.fail("the long row did not issue every nonzero");
  h.note(format("longest run of long-row bursts while blockers holding a block had requests left: %u (limit %u)",
                longest_run, run_limit));
  if (longest_run > run_limit) h.fail("blocker rows that hold a block stopped issuing after CAP_ACC was lowered");

  // The waiting rows start only once the long row's block is free
  for (size_t r = 0; r < rows; ++r) {
    if (roles[r] != Role::kWaiting) continue;
    h.note(format("waiting row %zu: first burst at cycle %" PRIu64 ", %" PRIu64 " cycles after the long row's last",
                  r, bursts[r].first, bursts[r].first - bursts[walker].last));
    if (bursts[r].first <= bursts[walker].last) {
      h.fail(format("waiting row %zu took a block while the long row held the only one under CAP_ACC 1", r));
    }
  }

  // Raise the caps and run one more job
  h.set_caps(0, Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  h.submit(0, csr(6, 1, 20, 0x52));
  h.wait_done(0);
  h.check_counters(0);
}

// CAP_CHUNKS written 0, 1 and 2 before dispatch and while jobs run. Dispatch refuses a job under a cap of 2
// with DESC_CAP, and a running job works under an effective cap of at least 2
void test_race_cap_chunks_floor(Harness& h) {
  const unsigned others = std::min(2u, queues() - 1);
  const uint32_t reg = HGM_Q(0, HGM_Q_CAP_CHUNKS);
  target_memory(h);
  h.make_table(0, 0, table(256, kWalkerDim, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  for (unsigned q = 1; q <= others; ++q) {
    h.make_table(q, 0, table(128, 16, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
  }
  uint64_t bursts = 0, last_burst = 0;
  h.on_gather_address = [&](uint32_t, uint64_t addr, uint64_t cycle) {
    if (h.table_owner(addr) != 0) return;
    ++bursts;
    last_burst = cycle;
  };
  uint16_t tag = 1;
  auto long_job = [&] { return csr(8, 20, 90, tag++); };
  auto side_traffic = [&] {
    for (unsigned q = 1; q <= others; ++q) top_up_queue(h, q, 2, [&] { return csr(10, 4, 30, tag++); });
  };
  auto set_chunks = [&](uint32_t value) {
    h.write_reg(reg, value);
    h.queue(0).caps.chunks = value;
  };
  auto set_acc = [&](uint32_t value) {
    h.write_reg(HGM_Q(0, HGM_Q_CAP_ACC), value);
    h.queue(0).caps.acc = value;
  };
  unsigned refused = 0, ran = 0;

  // Write the cap before the doorbell
  for (uint32_t value : {0u, 1u, 2u}) {
    for (uint32_t acc : {0xFFFFu, 1u}) {
      side_traffic();
      set_acc(acc);
      set_chunks(value);
      h.expect_reg(reg, value, 0xFFFF, "CAP_CHUNKS read back");
      uint64_t first = h.submit(0, long_job());
      if (value < 2) {
        expect_fault(h, 0, first, HGM_FAULT_DESC_CAP);
        ++refused;
        h.resume(0);
      } else {
        h.submit(0, long_job());
        h.wait_done(0);
        ran += 2;
      }
      h.note(format("CAP_CHUNKS %u before dispatch, CAP_ACC %#x: job %s", value, acc, value < 2 ? "refused" : "ran"));
      set_chunks(0xFFFF);
      set_acc(0xFFFF);
      h.wait_done(-1);
    }
  }

  // Write the cap after both jobs are dispatched, before their first burst and while their rows are granted
  for (uint32_t value : {0u, 1u, 2u}) {
    for (int point = 0; point < 2; ++point) {
      bool granting = point == 1;
      side_traffic();
      if (granting) set_acc(1);
      uint64_t start_bursts = bursts;
      uint64_t older = h.add_job(0, h.make_descriptor(0, long_job()));
      uint64_t younger = h.add_job(0, h.make_descriptor(0, long_job()));
      h.ring_doorbell(0);
      // Descriptor reads can return out of order, so wait for both
      h.wait_until([&] { return h.job(older).desc_cycle != 0 && h.job(younger).desc_cycle != 0; }, 40000,
                   "both descriptors");
      h.run(40);
      if (granting) {
        h.wait_until([&] { return bursts >= start_bursts + 24 && last_burst + 1 >= h.cycle; }, 200000,
                     "bursts of the older job");
      }
      uint64_t before = bursts - start_bursts;
      set_chunks(value);
      uint64_t cut = h.cycle;
      h.note(format("CAP_CHUNKS %u written, descriptors returned at cycles %" PRIu64 " and %" PRIu64, value,
                    h.job(older).desc_cycle, h.job(younger).desc_cycle));

      // A job dispatched after the write is checked against the cap written
      uint64_t later = h.add_job(0, h.make_descriptor(0, long_job()));
      h.ring_doorbell(0);
      h.wait_until([&] { return h.job(older).done && h.job(younger).done; }, 400000, "the dispatched jobs");
      if (h.job(older).faulted || h.job(younger).faulted) h.fail("a job dispatched before the cut faulted");
      ran += 2;
      if (value < 2) {
        expect_fault(h, 0, later, HGM_FAULT_DESC_CAP);
        ++refused;
        set_chunks(0xFFFF);
        h.resume(0);
      } else {
        h.wait_done(0);
        ++ran;
      }
      h.note(format("CAP_CHUNKS %u at cycle %" PRIu64 " %s (%" PRIu64 " bursts issued before it, CAP_ACC %s): both "
                    "dispatched jobs completed, %" PRIu64 " bursts after the cut, the next job %s",
                    value, cut, granting ? "while rows were granted" : "after dispatch", before,
                    granting ? "1" : "open", bursts - start_bursts - before, value < 2 ? "refused" : "ran"));
      if (!granting && before != 0) h.note("the cut after dispatch came after the first burst");
      set_chunks(0xFFFF);
      set_acc(0xFFFF);
      h.wait_done(-1);
    }
  }
  h.on_gather_address = nullptr;
  h.note(format("%u jobs ran, %u refused with DESC_CAP", ran, refused));
  for (unsigned q = 0; q <= others; ++q) h.check_counters(q);
}

// Two-slice FP32 rows of dim 512 on several queues, each held to one accumulator block of 8 vectors and a chunk
// cap of 2 to 4. Row lengths come from the seed
void test_race_slice_chunks(Harness& h) {
  const bool reduced = queues() < 16;
  const unsigned count = std::min(queues(), 6u);
  const unsigned jobs = 4;
  seeded_memory(h);

  for (unsigned q = 0; q < count; ++q) {
    TableSpec spec = table(64, 512, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q));
    if (h.rng() % 2) spec.offset = 4 * static_cast<uint32_t>(h.rng() % 16);
    h.make_table(q, 0, spec);
    h.configure_queue(q, 4);
    Caps caps{0xFFFF, 0xFFFF, 8, pick(h, 2, 4)};
    h.set_caps(q, caps);
  }

  // Submit jobs of short, medium and long rows
  uint16_t tag = 1;
  for (unsigned q = 0; q < count; ++q) {
    unsigned long_rows = 0, nonzeros = 0, rows = 0;
    for (unsigned j = 0; j < jobs; ++j) {
      CsrSpec spec = csr(pick(h, 2, reduced ? 5 : 6), 1, 1, tag++);
      for (uint32_t r = 0; r < spec.rows; ++r) {
        uint32_t kind = static_cast<uint32_t>(h.rng() % 20);
        uint32_t nnz = kind == 0 ? 0 : kind < 6 ? pick(h, 1, 6) : kind < 15 ? pick(h, 8, 24) : pick(h, 30, 64);
        long_rows += nnz >= 30;
        nonzeros += nnz;
        spec.row_nnz.push_back(nnz);
      }
      rows += spec.rows;
      h.add_job(q, h.make_descriptor(q, spec));
    }
    h.ring_doorbell(q);
    h.note(format("queue %u: CAP_CHUNKS %u, %u jobs, %u rows, %u of them long, %u nonzeros", q, h.queue(q).caps.chunks,
                  jobs, rows, long_rows, nonzeros));
  }

  // Every job completes with the model's results, or the watchdog ends the run
  h.wait_done(-1);
  for (unsigned q = 0; q < count; ++q) h.check_counters(q);
}
