// Interrupt enable and accumulator cap races

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Window;

// Job with a bad index of window 0 at position bad
CsrSpec bad_index_job(Harness& h, unsigned q, uint32_t rows, uint32_t nnz, uint32_t bad, uint16_t tag) {
  const Window& window = h.queue(q).windows[0];
  CsrSpec spec = csr(rows, nnz, nnz, tag);
  for (uint32_t i = 0; i < rows * nnz; ++i) {
    spec.columns.push_back(i == bad ? window.rows : static_cast<uint32_t>(h.rng() % window.rows));
  }
  return spec;
}

}  // namespace

// INT_ENABLE written in single-cycle steps across the posting of a fault. The record's B comes a fixed time
// after its W, as in the W1C sweep
void test_race_int_enable_fault(Harness& h) {
  const uint64_t write_latency = 300;
  const uint64_t follow = 1;
  const uint64_t watch = 60;
  const uint64_t posting = 10;
  fast_memory(h);
  h.set_register_random(false);
  PortConfig& mem = h.mem_port->config();
  mem.write_latency_min = mem.write_latency_max = static_cast<unsigned>(write_latency);
  mem.aw_ready = mem.w_ready = 1.0;
  mem.b_gap = 0.0;
  h.make_table(0, 0, table(300, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  uint16_t tag = 1;
  unsigned high = 0, low = 0, record_first = 0, write_first = 0;

  for (int pass = 0; pass < 2; ++pass) {
    bool enable = pass == 0;
    h.note(enable ? "setting the FAULT enable" : "clearing the FAULT enable");
    for (uint64_t delay = write_latency - 8; delay < write_latency + 12; ++delay) {
      h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), enable ? 0 : HGM_INT_FAULT);
      uint64_t faulty = h.add_job(0, h.make_descriptor(0, bad_index_job(h, 0, 1, 4, 2, tag++)));
      h.add_job(0, h.make_descriptor(0, csr(0, 0, 0, tag++)));
      h.ring_doorbell(0);
      const Job& job = h.job(faulty);
      h.wait_until([&] { return job.pending_at_record_own >= 0; }, 40000, "the fault record's W");
      h.run(delay);
      if (job.done && h.cycle - job.record_cycle > 40) h.fail("the record's B came long before the sweep window");

      // Write the enable as the fault lands
      h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), enable ? HGM_INT_FAULT : 0);
      uint64_t response = h.cycle;
      bool posted = job.done;
      ++(posted ? record_first : write_first);
      h.run(follow);

      // Compare irq with INT_STATUS & INT_ENABLE every cycle. INT_STATUS is set a few cycles after the record's
      // B reaches the port (irq rises 7 cycles after it in the W1C sweep), so that span is skipped
      bool first_level = h.irq();
      ++(first_level ? high : low);
      while (h.cycle < response + watch) {
        bool status = job.done && h.cycle > job.record_cycle + posting;
        bool settling = job.done && h.cycle >= job.record_cycle && h.cycle <= job.record_cycle + posting;
        if (!settling && h.irq() != (status && enable)) {
          h.fail(format("enable %s %" PRIu64 " cycles after the record's W: irq %d %" PRIu64
                        " cycles after the B, FAULT %s", enable ? "set" : "cleared", delay, h.irq(),
                        h.cycle - response, status ? "set" : "not yet set"));
        }
        h.tick();
      }
      h.note(format("enable %s %" PRIu64 " cycles after the record's W: record B %s the write's B, irq %d %" PRIu64
                    " cycle after it", enable ? "set" : "cleared", delay, posted ? "before" : "after", first_level,
                    follow));

      // Check the record and INT_STATUS, then clear and resume
      expect_fault(h, 0, faulty, HGM_FAULT_INDEX_RANGE);
      if (h.irq() != enable) h.fail("irq does not match INT_STATUS & INT_ENABLE after the fault");
      h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_FAULT);
      h.check_counters(0);
      h.resume(0);
      h.wait_done(0);
      h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_FAULT | HGM_INT_COMPLETE);
      h.run(4);
      if (h.irq()) h.fail("irq high with every cause cleared");
    }
  }
  h.note(format("record B before the write's B in %u steps, after it in %u; irq high in %u steps, low in %u", record_first,
                write_first, high, low));
  if (record_first == 0 || write_first == 0) h.fail("the sweep did not cross the posting cycle");
  if (high == 0 || low == 0) h.fail("the sweep did not see both irq levels");
  h.check_counters(0);
}

// CAP_ACC lowered while rows of the queue hold their blocks. Rows that hold a block go on, and no new block is
// taken beyond the new cap from settle cycles after the write's B
void test_race_cap_acc(Harness& h) {
  const uint64_t settle = 32;
  const uint64_t step_cycles = 3000;
  const uint32_t row_vectors = 2;
  const uint32_t rows = 24, nnz = 12;
  target_memory(h);
  uint64_t base = h.make_table(0, 0, table(2 * rows * nnz, 64, HGM_FMT_FP32, Values::kNormal, 0));
  const uint64_t stride = 256;
  h.configure_queue(0, 4);

  // Submit jobs whose rows read disjoint table rows. The two jobs in the queue alternate between two column ranges
  auto job_spec = [&](uint16_t tag) {
    CsrSpec spec = csr(rows, nnz, nnz, tag);
    uint32_t first = (tag % 2) * rows * nnz;
    for (uint32_t i = 0; i < rows * nnz; ++i) spec.columns.push_back(first + i);
    return spec;
  };
  uint16_t tag = 0;
  for (int j = 0; j < 2; ++j) h.submit(0, job_spec(tag++));

  // Every nonzero reads a table row of its own, so a burst's address names its output row. A row of dim 64 is
  // one slice, and its 256 aligned bytes are one burst that never crosses 4 KB, so each nonzero is one burst. The
  // first burst seen of a row that holds nothing is its slice's first request, which takes the block. The row
  // holds the block at least until the last beat of its last nonzero lands, so counting it that long never counts
  // a block that is already free. One queue's bursts leave in grant order, so every row counted at a first burst
  // held its block at that burst's grant
  struct Row {
    unsigned issued = 0;
    unsigned landed = 0;
  };
  std::map<uint64_t, Row> holding;
  std::map<uint32_t, uint64_t> burst_row;
  struct Watch {
    uint64_t from = ~0ull;
    uint32_t limit = 0xFFFF;
    uint64_t new_blocks = 0;
    uint64_t held_bursts = 0;
    uint64_t early = 0;
  } watch;
  h.on_gather_address = [&](uint32_t id, uint64_t addr, uint64_t cycle) {
    uint64_t row = (addr - base) / stride / nnz;
    bool first = holding.count(row) == 0;
    size_t before = holding.size();
    ++holding[row].issued;
    burst_row[id] = row;
    if (watch.from == ~0ull) return;
    if (cycle - watch.from <= settle) {
      ++watch.early;
      return;
    }
    if (!first) {
      ++watch.held_bursts;
      return;
    }
    ++watch.new_blocks;
    if ((before + 1) * row_vectors > watch.limit) {
      h.fail(format("new block taken %" PRIu64 " cycles after the CAP_ACC write's B with %zu rows holding %zu "
                    "vectors, cap %u", cycle - watch.from, before, before * row_vectors, watch.limit));
    }
  };
  h.on_gather_done = [&](uint32_t id, uint64_t) {
    auto found = burst_row.find(id);
    if (found == burst_row.end()) h.fail("gather burst finished without an address");
    Row& row = holding.at(found->second);
    if (++row.landed == nnz) holding.erase(found->second);
    burst_row.erase(found);
  };

  // Lower CAP_ACC in steps, raise it again, and keep two jobs queued
  const uint32_t values[] = {2, 4, 3, 5, 2, 6};
  size_t peak_before = 0;
  unsigned over = 0;
  uint64_t slowest_fall = 0, new_blocks = 0, held_bursts = 0;
  for (int step = 0; step < 12; ++step) {
    uint32_t value = values[step % 6];
    uint32_t limit = std::max(value, row_vectors);
    h.run(200 + h.rng() % 97);
    watch.new_blocks = watch.held_bursts = watch.early = 0;
    h.write_reg(HGM_Q(0, HGM_Q_CAP_ACC), value);
    watch.from = h.cycle;
    watch.limit = limit;
    size_t before = holding.size();
    peak_before = std::max(peak_before, before);
    if (before * row_vectors > limit) ++over;

    // Wait for the rows that held blocks at the B to finish, and the held vectors to fall to the cap
    uint64_t fall = 0;
    while (h.cycle - watch.from < step_cycles) {
      if (fall == 0 && holding.size() * row_vectors <= limit) fall = h.cycle - watch.from;
      h.tick();
    }
    if (fall == 0 && holding.size() * row_vectors > limit) {
      h.fail(format("CAP_ACC %u: %zu rows still hold %zu vectors %" PRIu64 " cycles after the write's B", value,
                    holding.size(), holding.size() * row_vectors, step_cycles));
    }
    slowest_fall = std::max(slowest_fall, fall);
    new_blocks += watch.new_blocks;
    held_bursts += watch.held_bursts;
    h.note(format("CAP_ACC %u written with %zu rows holding %zu vectors: down to the cap %" PRIu64 " cycles after "
                  "the B, then %" PRIu64 " new blocks within the cap, %" PRIu64 " bursts of rows holding blocks, %" PRIu64
                  " bursts in the first %" PRIu64 " cycles", value, before, before * row_vectors, fall,
                  watch.new_blocks, watch.held_bursts, watch.early, settle));
    if (watch.new_blocks == 0) h.fail(format("the queue took no new block in %" PRIu64 " cycles at CAP_ACC %u",
                                             step_cycles, value));

    // Raise the cap and refill
    watch.from = ~0ull;
    h.write_reg(HGM_Q(0, HGM_Q_CAP_ACC), 0xFFFF);
    top_up_queue(h, 0, 2, [&] { return job_spec(tag++); });
  }
  h.note(format("up to %zu rows holding blocks at a write, %u writes cut below them, slowest fall to the cap %" PRIu64
                " cycles, %" PRIu64 " new blocks and %" PRIu64 " bursts of rows holding blocks checked", peak_before,
                over, slowest_fall, new_blocks, held_bursts));
  if (over == 0) h.fail("no write lowered CAP_ACC below the vectors held");

  // Finish every job
  h.wait_done(0);
  h.on_gather_address = nullptr;
  h.on_gather_done = nullptr;
  h.check_counters(0);
}
