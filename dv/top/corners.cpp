// Directed corner tests

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Descriptor;

uint32_t queue_state(Harness& h, unsigned q) { return h.read_reg(HGM_Q(q, HGM_Q_STATE)) & HGM_Q_STATE_MASK; }

// Poll the queue state until it matches, without waiting past the limit
void poll_state(Harness& h, unsigned q, uint32_t state, uint64_t limit, const std::string& what) {
  uint64_t start = h.cycle;
  while (queue_state(h, q) != state) {
    if (h.cycle - start > limit) h.fail("queue " + std::to_string(q) + " never reached " + what);
    h.run(4);
  }
}

// Queue reset that checks the state it starts from and what it keeps
void reset_queue_from(Harness& h, unsigned q, uint32_t from) {
  uint32_t code = h.read_reg(HGM_Q(q, HGM_Q_FAULT_CODE));
  uint32_t row = h.read_reg(HGM_Q(q, HGM_Q_FAULT_ROW));
  uint32_t nnz = h.read_reg(HGM_Q(q, HGM_Q_FAULT_NNZ));
  uint32_t weight = h.read_reg(HGM_Q(q, HGM_Q_WEIGHT));
  uint32_t rows = h.read_reg(HGM_Q(q, HGM_Q_WINDOW(0, HGM_W_ROWS)));
  uint32_t state = queue_state(h, q);
  if (state != from) h.fail(format("queue %u in state %u before its reset, expected %u", q, state, from));

  // Stop the watchdog. A fault that ends during the reset may still write its record
  h.queue(q).faulted = true;
  h.write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_RESET_DONE);
  h.write_reg(HGM_Q(q, HGM_Q_CTRL), HGM_Q_CTRL_RESET);
  state = queue_state(h, q);
  h.note(format("queue %u reset from state %u, now %u", q, from, state));
  if (state != HGM_QSTATE_RESETTING && state != HGM_QSTATE_DISABLED) {
    h.fail(format("queue %u in state %u just after RESET was written", q, state));
  }
  uint64_t start = h.cycle;
  while (!(h.read_reg(HGM_Q(q, HGM_Q_INT_STATUS)) & HGM_INT_RESET_DONE)) {
    if (h.cycle - start > 50000) h.fail("queue reset did not finish");
    h.run(16);
  }

  // Indices back at 0, configuration and fault registers kept
  h.expect_reg(HGM_Q(q, HGM_Q_STATE), HGM_QSTATE_DISABLED | HGM_Q_STATE_IDLE, HGM_Q_STATE_MASK | HGM_Q_STATE_IDLE,
               "state after queue reset");
  h.expect_reg(HGM_Q(q, HGM_Q_HEAD), 0, 0xFFFF, "HEAD after queue reset");
  h.expect_reg(HGM_Q(q, HGM_Q_FETCH), 0, 0xFFFF, "FETCH after queue reset");
  h.expect_reg(HGM_Q(q, HGM_Q_DOORBELL), 0, 0xFFFF, "DOORBELL after queue reset");
  h.expect_reg(HGM_Q(q, HGM_Q_CTRL), 0, HGM_Q_CTRL_ENABLE, "ENABLE after queue reset");
  h.expect_reg(HGM_Q(q, HGM_Q_WEIGHT), weight, ~0u, "WEIGHT kept over a queue reset");
  h.expect_reg(HGM_Q(q, HGM_Q_WINDOW(0, HGM_W_ROWS)), rows, ~0u, "W_ROWS kept over a queue reset");
  if (from == HGM_QSTATE_FAULTED) {
    h.expect_reg(HGM_Q(q, HGM_Q_FAULT_CODE), code, ~0u, "FAULT_CODE kept over a queue reset");
    h.expect_reg(HGM_Q(q, HGM_Q_FAULT_ROW), row, ~0u, "FAULT_ROW kept over a queue reset");
    h.expect_reg(HGM_Q(q, HGM_Q_FAULT_NNZ), nnz, ~0u, "FAULT_NNZ kept over a queue reset");
  }
  h.check_counters(q);

  // RESUME outside FAULTED is ignored
  h.write_reg(HGM_Q(q, HGM_Q_CTRL), HGM_Q_CTRL_RESUME);
  h.run(20);
  h.expect_reg(HGM_Q(q, HGM_Q_STATE), HGM_QSTATE_DISABLED, HGM_Q_STATE_MASK, "state after RESUME in DISABLED");
  h.drop_jobs(q);
  h.write_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_RESET_DONE);
}

// A job whose column list holds one bad index at position bad (the row count of window 0)
CsrSpec bad_index_job(Harness& h, unsigned q, uint32_t rows, uint32_t nnz, uint32_t bad, uint16_t tag) {
  const hgm_model::Window& window = h.queue(q).windows[0];
  CsrSpec spec = csr(rows, nnz, nnz, tag);
  for (uint32_t i = 0; i < rows * nnz; ++i) {
    spec.columns.push_back(i == bad ? window.rows : static_cast<uint32_t>(h.rng() % window.rows));
  }
  return spec;
}

void older_fault_setup(Harness& h) {
  h.gather->config().read_latency_min = 100;
  h.gather->config().read_latency_max = 300;
  h.make_table(0, 0, table(500, 128, HGM_FMT_BF16, Values::kNormal, 0));
  h.make_table(1, 0, table(200, 64, HGM_FMT_FP32, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);
}

// The older job's last row gets a late write or gather error, the younger job a bad index at nonzero 3
void late_fault_round(Harness& h, int round, bool write_error) {
  PortConfig& slow = write_error ? h.mem_port->config() : h.gather->config();
  PortConfig saved = slow;
  if (write_error) {
    slow.write_latency_min = 1500;
    slow.write_latency_max = 2000;
  } else {
    slow.read_latency_min = 1500;
    slow.read_latency_max = 2000;
  }
  uint16_t tag = static_cast<uint16_t>(10 * round);
  CsrSpec spec = csr(12, 8, 8, tag);
  for (uint32_t i = 0; i < 96; ++i) spec.columns.push_back(i >= 88 ? 499 : static_cast<uint32_t>(h.rng() % 480));
  Descriptor desc = h.make_descriptor(0, spec);
  ErrorRule rule;
  rule.write = write_error;
  if (write_error) {
    rule.lo = desc.out_addr + 11ull * desc.out_stride;
    rule.hi = rule.lo + 4;
  } else {
    const hgm_model::Window& window = h.queue(0).windows[0];
    rule.lo = window.base + 499ull * window.stride;
    rule.hi = rule.lo + 8;
    rule.beat = 0;
  }
  AxiSlave& port = write_error ? *h.mem_port : *h.gather;
  port.rules().push_back(rule);
  uint64_t older = h.add_job(0, desc);
  uint8_t older_code = write_error ? HGM_FAULT_WRITE_RESP : HGM_FAULT_GATHER_SLVERR;
  h.job(older).allowed_codes = {older_code};
  h.job(older).may_succeed = false;
  uint64_t younger = h.add_job(0, h.make_descriptor(0, bad_index_job(h, 0, 4, 4, 3, static_cast<uint16_t>(tag + 1))));
  uint64_t third = h.add_job(0, h.make_descriptor(0, csr(3, 1, 6, static_cast<uint16_t>(tag + 2))));
  h.ring_doorbell(0);
  h.note(format("round %d: %s on the last row of job n, bad index at nonzero 3 of job n+1", round,
                write_error ? "late write error" : "late gather error"));

  // Only the older job gets a record, then the younger one faults again on its own
  const Job& job = expect_fault(h, 0, older, older_code);
  if (!write_error && (job.fault_row != 11 || job.fault_nnz != 0)) {
    h.fail(format("gather error record names row %u nonzero %u, expected row 11", job.fault_row, job.fault_nnz));
  }
  if (h.job(younger).done) h.fail("the aborted younger job got a record");
  port.rules().clear();
  h.resume(0);
  const Job& second = expect_fault(h, 0, younger, HGM_FAULT_INDEX_RANGE);
  if (second.fault_row != 0 || second.fault_nnz != 3) h.fail("younger record names the wrong nonzero");
  if (h.job(third).done) h.fail("the third job ran before the second resume");
  h.resume(0);
  h.wait_done();
  slow = saved;
}

}  // namespace

// Descriptors that fail each validation rule, each between two good jobs, while another queue runs
void test_desc_checks(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 40, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(64, 24, HGM_FMT_BF16, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);

  struct Case {
    const char* name;
    uint8_t code;
    std::function<void(Descriptor&)> edit;
  };
  const uint64_t top = ~0ull;
  const std::vector<Case> cases = {
      {"mode 3", HGM_FAULT_DESC_MODE, [](Descriptor& d) { d.control |= HGM_DESC_MODE_MASK; }},
      {"reserved control bit 9", HGM_FAULT_DESC_MODE, [](Descriptor& d) { d.control |= 1u << 9; }},
      {"reserved word 3", HGM_FAULT_DESC_MODE, [](Descriptor& d) { d.reserved[3] = 0x100; }},
      {"row pointer address + 2", HGM_FAULT_DESC_ALIGN, [](Descriptor& d) { d.rowptr_addr += 2; }},
      {"column address + 1", HGM_FAULT_DESC_ALIGN, [](Descriptor& d) { d.col_addr += 1; }},
      {"value address + 2", HGM_FAULT_DESC_ALIGN, [](Descriptor& d) { d.val_addr += 2; }},
      {"output address + 2", HGM_FAULT_DESC_ALIGN, [](Descriptor& d) { d.out_addr += 2; }},
      {"output stride + 2", HGM_FAULT_DESC_ALIGN, [](Descriptor& d) { d.out_stride += 2; }},
      {"output stride 4 below the row", HGM_FAULT_DESC_RANGE, [](Descriptor& d) { d.out_stride = 40 * 4 - 4; }},
      {"row pointers across 2^64", HGM_FAULT_DESC_RANGE, [&](Descriptor& d) { d.rowptr_addr = top - 15; }},
      {"output window across 2^64", HGM_FAULT_DESC_RANGE, [&](Descriptor& d) { d.out_addr = top - 0x1FF; }},
  };

  uint16_t tag = 1;
  for (const Case& c : cases) {
    h.add_job(0, h.make_descriptor(0, csr(3, 1, 5, tag++)));
    Descriptor desc = h.make_descriptor(0, csr(4, 1, 4, tag++));
    c.edit(desc);
    uint64_t bad = h.add_job(0, desc);
    if (!h.job(bad).prediction.faulted || h.job(bad).prediction.fault_code != c.code) {
      h.fail(std::string("test error: the model does not predict the fault for ") + c.name);
    }
    uint64_t after = h.add_job(0, h.make_descriptor(0, csr(2, 1, 5, tag++)));
    h.ring_doorbell(0);
    h.submit(1, csr(3, 1, 6, tag++));
    h.note(format("%s: expecting fault %#x", c.name, c.code));
    const Job& job = expect_fault(h, 0, bad, c.code);
    if (job.fault_row != 0 || job.fault_nnz != 0) h.fail("descriptor fault record with a row or nonzero");
    if (h.job(after).done) h.fail("the job after the faulting descriptor ran before resume");
    h.resume(0);
    h.wait_done();
  }

  // Row pointers that step back at row 2, at row 0 with rowptr[0] above 0, and at the last row
  struct Order {
    std::vector<uint32_t> counts;
    uint32_t first;
    uint32_t row;
  } orders[3] = {{{3, 2, 4, 1, 2}, 0, 2}, {{2, 3, 2}, 20, 0}, {{2, 2, 3, 1}, 5, 3}};
  for (const Order& order : orders) {
    h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, tag++)));
    CsrSpec spec = csr(static_cast<uint32_t>(order.counts.size()), 1, 1, tag++);
    spec.row_nnz = order.counts;
    spec.first_offset = order.first;
    Descriptor desc = h.make_descriptor(0, spec);
    uint64_t at = desc.rowptr_addr + 4ull * (order.row + 1);
    uint32_t start = h.memory.read32(at - 4);
    h.memory.write32(at, start - 1);
    // Keep the word the model reads below rowptr[0] a valid column, so only the order fault is predicted
    if (order.row == 0) h.memory.write32(desc.col_addr + 4ull * (start - 1), 0);
    uint64_t bad = h.add_job(0, desc);
    uint64_t after = h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, tag++)));
    h.ring_doorbell(0);
    h.note(format("rowptr[%u] = %u below rowptr[%u] = %u", order.row + 1, start - 1, order.row, start));
    const Job& job = expect_fault(h, 0, bad, HGM_FAULT_ROWPTR_ORDER);
    if (job.fault_row != order.row || job.fault_nnz != 0) {
      h.fail(format("ROWPTR_ORDER record names row %u nonzero %u, expected row %u", job.fault_row, job.fault_nnz,
                    order.row));
    }
    if (h.job(after).done) h.fail("the job after the row pointer fault ran before resume");
    h.resume(0);
    h.wait_done();
  }
  h.check_counters(0);
  h.check_counters(1);
}

// Descriptors at the limits of the range check, which must pass
void test_desc_limits(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 40, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);

  // One row with a stride below its size, and rows at a stride equal to the row size
  Descriptor desc = h.make_descriptor(0, csr(1, 3, 3, 1));
  desc.out_stride = 4;
  h.add_job(0, desc);
  h.add_job(0, h.make_descriptor(0, csr(3, 1, 4, 2)));
  h.ring_doorbell(0);
  h.note("one row at stride 4, then three rows at a stride equal to the row size");
  h.wait_done(0);

  h.check_counters(0);
}

// The older job faults while the younger one is already aborting, first on a bad descriptor of the younger job,
// then on a bad index of the younger job while the older one waits for a late write or gather response
void test_older_fault(Harness& h) {
  older_fault_setup(h);

  for (int round = 0; round < 2; ++round) {
    uint16_t tag = static_cast<uint16_t>(10 * round);
    uint32_t bad = 48 * 16 - 20;
    uint64_t older = h.add_job(0, h.make_descriptor(0, bad_index_job(h, 0, 48, 16, bad, tag)));
    Descriptor desc = h.make_descriptor(0, csr(3, 1, 4, static_cast<uint16_t>(tag + 1)));
    uint8_t younger_code = round == 0 ? HGM_FAULT_DESC_MODE : HGM_FAULT_DESC_WINDOW;
    if (round == 0) {
      desc.control |= HGM_DESC_MODE_MASK;
    } else {
      desc.control |= 3u << HGM_DESC_WINDOW_SHIFT;
    }
    uint64_t younger = h.add_job(0, desc);
    uint64_t third = h.add_job(0, h.make_descriptor(0, csr(3, 1, 6, static_cast<uint16_t>(tag + 2))));
    h.ring_doorbell(0);
    for (int j = 0; j < 3; ++j) h.submit(1, csr(4, 2, 8, static_cast<uint16_t>(tag + 5 + j)));
    h.note(format("round %d: 48-row job with a bad index at nonzero %u, younger job with fault %#x", round, bad,
                  younger_code));

    // The younger descriptor is checked long before the streamer reaches the bad index
    poll_state(h, 0, HGM_QSTATE_ABORTING, 20000, "ABORTING");
    if (h.job(older).done) h.fail("the older job finished before the queue began to abort");
    h.note("queue 0 is ABORTING while the older job runs");

    // The abort takes in the older job, whose record is the only one
    const Job& job = expect_fault(h, 0, older, HGM_FAULT_INDEX_RANGE);
    if (job.fault_row != bad / 16 || job.fault_nnz != bad) {
      h.fail(format("record names row %u nonzero %u, expected row %u nonzero %u", job.fault_row, job.fault_nnz,
                    bad / 16, bad));
    }
    if (h.job(younger).done) h.fail("the aborted younger job got a record");

    // Resume fetches the younger descriptor again, and it faults on its own
    h.resume(0);
    expect_fault(h, 0, younger, younger_code);
    if (h.job(third).done) h.fail("the third job ran before the second resume");
    h.resume(0);
    h.wait_done();
  }

  late_fault_round(h, 2, true);
  late_fault_round(h, 3, false);
  h.check_counters(0);
  h.check_counters(1);
}

// The late gather error alone, on a queue with no earlier abort
void test_older_gather_fault(Harness& h) {
  older_fault_setup(h);
  late_fault_round(h, 3, false);
  h.check_counters(0);
}

// Queue reset while the queue is ABORTING with beats outstanding, then while it is FAULTED
void test_reset_abort(Harness& h) {
  fast_memory(h);
  h.gather->config().read_latency_min = 2500;
  h.gather->config().read_latency_max = 3000;
  h.make_table(0, 0, table(600, 256, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(200, 64, HGM_FMT_FP32, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);
  for (int j = 0; j < 4; ++j) h.submit(1, csr(4, 2, 8, static_cast<uint16_t>(50 + j)));

  // Reset in ABORTING. Row 599 answers SLVERR, and the gathers issued after it take 2,500 cycles to return
  const hgm_model::Window& window = h.queue(0).windows[0];
  ErrorRule rule;
  rule.lo = window.base + 599ull * window.stride;
  rule.hi = rule.lo + 8;
  rule.beat = 0;
  h.gather->rules().push_back(rule);
  CsrSpec spec = csr(8, 10, 10, 1);
  for (uint32_t i = 0; i < 80; ++i) spec.columns.push_back(i == 30 ? 599 : static_cast<uint32_t>(h.rng() % 500));
  uint64_t faulty = h.add_job(0, h.make_descriptor(0, spec));
  h.job(faulty).allowed_codes = {HGM_FAULT_GATHER_SLVERR};
  h.job(faulty).may_succeed = false;
  h.add_job(0, h.make_descriptor(0, csr(4, 2, 6, 2)));
  h.ring_doorbell(0);
  poll_state(h, 0, HGM_QSTATE_ABORTING, 40000, "ABORTING");
  uint64_t outstanding = h.gather->beats_outstanding();
  h.note(format("queue 0 ABORTING on SLVERR with %" PRIu64 " gather beats outstanding", outstanding));
  if (outstanding == 0) h.fail("no gather beats outstanding when the abort began");
  reset_queue_from(h, 0, HGM_QSTATE_ABORTING);
  h.gather->rules().clear();
  h.wait_done(1);
  h.note("queue 1 finished during the reset");

  // The queue runs again
  h.configure_queue(0, 4);
  h.submit(0, csr(3, 2, 6, 3));
  h.wait_done(0);

  // Reset in FAULTED, with the younger aborted job still in the ring
  uint64_t bad = h.add_job(0, h.make_descriptor(0, bad_index_job(h, 0, 4, 6, 3, 4)));
  h.add_job(0, h.make_descriptor(0, csr(4, 2, 6, 5)));
  h.ring_doorbell(0);
  for (int j = 0; j < 2; ++j) h.submit(1, csr(4, 2, 8, static_cast<uint16_t>(60 + j)));
  expect_fault(h, 0, bad, HGM_FAULT_INDEX_RANGE);
  reset_queue_from(h, 0, HGM_QSTATE_FAULTED);

  h.configure_queue(0, 4);
  for (int j = 0; j < 2; ++j) h.submit(0, csr(3, 2, 6, static_cast<uint16_t>(6 + j)));
  h.wait_done();
  h.check_counters(0);
  h.check_counters(1);
}

// WEIGHT and QUANTUM written 0 hold 1. The queues go on at weight 1 beside a busy queue, and a fault and a
// queue reset of a queue written 0 still complete
void test_weight_zero(Harness& h) {
  fast_memory(h);
  const unsigned count = std::min(4u, queues());
  for (unsigned q = 0; q < count; ++q) {
    h.make_table(q, 0, table(200, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
  }

  // Write 0 to the field, once with the bits above it set, and after a value other than the reset value
  struct ZeroWrite {
    unsigned q;
    uint32_t reg;
    uint32_t before, data;
  } const writes[] = {{1, HGM_Q_WEIGHT, 3, 0},
                      {2, HGM_Q_QUANTUM, 8, 0},
                      {3, HGM_Q_WEIGHT, 1, 0xFFFFFF00},
                      {3, HGM_Q_QUANTUM, 20, 0xFFFFFF00}};
  for (const ZeroWrite& write : writes) {
    const char* name = write.reg == HGM_Q_WEIGHT ? "WEIGHT" : "QUANTUM";
    h.write_reg(HGM_Q(write.q, write.reg), write.before);
    h.expect_reg(HGM_Q(write.q, write.reg), write.before, ~0u, name);
    h.write_reg(HGM_Q(write.q, write.reg), write.data);
    h.expect_reg(HGM_Q(write.q, write.reg), 1, ~0u, format("%s of queue %u after a write of %#x", name, write.q,
                                                           write.data));
    h.note(format("queue %u: %s %u, then %#x written, reads 1", write.q, name, write.before, write.data));

    // Watch the queue at the value it holds
    (write.reg == HGM_Q_WEIGHT ? h.queue(write.q).weight : h.queue(write.q).quantum) = 1;
  }

  // Run queue 0 busy beside the queues written 0, and a bad descriptor on queue 3
  for (int j = 0; j < 6; ++j) h.add_job(0, h.make_descriptor(0, csr(8, 4, 12, static_cast<uint16_t>(j))));
  h.ring_doorbell(0);
  for (unsigned q = 1; q < 3; ++q) {
    for (int j = 0; j < 3; ++j) h.add_job(q, h.make_descriptor(q, csr(4, 2, 8, static_cast<uint16_t>(10 * q + j))));
    h.ring_doorbell(q);
  }
  Descriptor desc = h.make_descriptor(3, csr(2, 1, 4, 30));
  desc.control |= HGM_DESC_MODE_MASK;
  uint64_t bad = h.add_job(3, desc);
  h.ring_doorbell(3);

  // Queues 1 and 2 finish with the model's outputs, and queue 3 faults
  for (unsigned q = 1; q < 3; ++q) h.wait_done(static_cast<int>(q), true, 200000);
  uint64_t busy_left = h.queue(0).outstanding.size();
  expect_fault(h, 3, bad, HGM_FAULT_DESC_MODE);
  h.note(format("queues 1 and 2 finished with queue 0 holding %" PRIu64 " of its 6 jobs, queue 3 faulted",
                busy_left));
  for (unsigned q = 1; q < 3; ++q) {
    if (h.queue(q).beats == 0) h.fail(format("queue %u finished its jobs without a gather beat", q));
  }

  // Reset queue 3 with jobs dispatched, then run it again
  h.resume(3);
  for (int j = 0; j < 2; ++j) h.add_job(3, h.make_descriptor(3, csr(3, 2, 6, static_cast<uint16_t>(31 + j))));
  h.ring_doorbell(3);
  h.wait_until([&] { return (h.read_reg(HGM_Q(3, HGM_Q_FETCH)) & 0xFFFF) == 3; }, 20000, "queue 3 fetch");
  reset_queue_from(h, 3, HGM_QSTATE_ACTIVE);
  h.expect_reg(HGM_Q(3, HGM_Q_QUANTUM), 1, ~0u, "QUANTUM kept over a queue reset");
  h.configure_queue(3, 4);
  for (int j = 0; j < 2; ++j) h.submit(3, csr(3, 2, 6, static_cast<uint16_t>(33 + j)));
  h.wait_done(-1, true, 200000);
  h.note(format("queue 3 ran %" PRIu64 " gather beats at weight 1 and quantum 1", h.queue(3).beats));
  for (unsigned q = 0; q < count; ++q) h.check_counters(q);
}

// Dimensions of 513 to 768, so every row has three slices
void test_three_slices(Harness& h) {
  h.gather->config().read_latency_min = 40;
  h.gather->config().read_latency_max = 300;
  struct Shape {
    uint32_t fmt, dim;
  } shapes[4] = {{HGM_FMT_FP32, 513}, {HGM_FMT_BF16, 600}, {HGM_FMT_FP16, 700}, {HGM_FMT_INT8, 768}};
  for (unsigned w = 0; w < 4; ++w) {
    TableSpec spec = table(100, shapes[w].dim, shapes[w].fmt, Values::kNormal, 0);
    spec.offset = 4 * (h.rng() % 1024);
    h.make_table(0, w, spec);
  }
  h.configure_queue(0, 5);
  uint16_t tag = 0;
  for (unsigned w = 0; w < 4; ++w) {
    for (uint32_t mode : {HGM_MODE_SUM, HGM_MODE_MEAN, HGM_MODE_MAX}) {
      CsrSpec spec = csr(3, 0, 6, tag++);
      spec.window = w;
      spec.mode = mode;
      spec.weighted = (tag % 2) == 0;
      spec.out_bf16 = (tag % 3) == 0;
      spec.empty_rows = 0.1;
      h.add_job(0, h.make_descriptor(0, spec));
    }
    h.ring_doorbell(0);
    h.note(format("window %u: format %u dim %u, three jobs", w, shapes[w].fmt, shapes[w].dim));
    h.wait_done(0);
  }
  h.check_counters(0);
}

// R beats and B responses with IDs that are not outstanding, on both ports, while jobs run
void test_stray_ids(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(200, 256, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(200, 40, HGM_FMT_BF16, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);
  h.gather->config().stray_id_limit = 128;
  h.mem_port->config().stray_id_limit = 256;
  h.expect_reg(HGM_ERR_STATUS, 0, ~0u, "ERR_STATUS before any stray response");

  auto round = [&](int index) {
    for (unsigned q = 0; q < 2; ++q) {
      for (int j = 0; j < 3; ++j) h.add_job(q, h.make_descriptor(q, csr(4, 1, 10, static_cast<uint16_t>(index * 8 + j))));
      h.ring_doorbell(q);
    }
    while (!h.all_done()) {
      h.run(50);
      if (h.irq()) h.fail("irq raised by a stray response");
    }
    h.wait_done();
    for (unsigned q = 0; q < 2; ++q) {
      h.expect_reg(HGM_Q(q, HGM_Q_INT_STATUS), 0, HGM_INT_FAULT, "INT_STATUS.FAULT after stray responses");
    }
  };

  // Strays on both ports until each kind has been taken a few times
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) port->config().stray_rate = 0.01;
  int rounds = 0;
  while (h.gather->stray_reads() < 4 || h.mem_port->stray_reads() < 4 || h.mem_port->stray_writes() < 4) {
    if (++rounds > 20) h.fail("too few stray responses were taken");
    round(rounds);
  }
  h.note(format("%" PRIu64 " stray gather beats, %" PRIu64 " stray memory beats and %" PRIu64
                " stray B responses in %d rounds", h.gather->stray_reads(), h.mem_port->stray_reads(),
                h.mem_port->stray_writes(), rounds));
  h.expect_reg(HGM_ERR_STATUS, HGM_ERR_GATHER_ID | HGM_ERR_MEM_ID, ~0u, "ERR_STATUS after stray responses");
  h.expect_reg(HGM_IRQ_SUMMARY, 0, ~0u, "IRQ_SUMMARY after stray responses");

  // Each flag clears alone
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) port->config().stray_rate = 0.0;
  h.run(20);
  h.write_reg(HGM_ERR_STATUS, HGM_ERR_MEM_ID);
  h.expect_reg(HGM_ERR_STATUS, HGM_ERR_GATHER_ID, ~0u, "ERR_STATUS after clearing MEM_ID");
  h.write_reg(HGM_ERR_STATUS, HGM_ERR_GATHER_ID);
  h.expect_reg(HGM_ERR_STATUS, 0, ~0u, "ERR_STATUS after clearing GATHER_ID");

  // Gather strays alone set only GATHER_ID
  h.gather->config().stray_rate = 0.01;
  uint64_t before = h.gather->stray_reads();
  while (h.gather->stray_reads() == before) round(++rounds);
  h.gather->config().stray_rate = 0.0;
  h.run(20);
  h.expect_reg(HGM_ERR_STATUS, HGM_ERR_GATHER_ID, ~0u, "ERR_STATUS after gather strays only");
  h.write_reg(HGM_ERR_STATUS, HGM_ERR_GATHER_ID);
  h.check_counters(0);
  h.check_counters(1);
}

// Stall bursts of 16 to 64 cycles on every channel of both memory ports
void test_stall_bursts(Harness& h) {
  fast_memory(h);
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.stall_rate = 0.01;
    c.stall_min = 16;
    c.stall_max = 64;
  }
  h.make_table(0, 0, table(300, 256, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(0, 1, table(300, 300, HGM_FMT_BF16, Values::kNormal, 0));
  h.make_table(1, 0, table(300, 200, HGM_FMT_INT8, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);

  // Long rows for multi-beat CSR reads, wide rows for multi-beat gathers and output writes
  for (int round = 0; round < 4; ++round) {
    for (unsigned q = 0; q < 2; ++q) {
      for (int j = 0; j < 3; ++j) {
        CsrSpec spec = csr(6, 8, 30, static_cast<uint16_t>(round * 10 + q * 4 + j));
        spec.window = q == 0 ? j % 2 : 0;
        spec.mode = h.rng() % 3;
        spec.out_bf16 = h.rng() % 2;
        h.add_job(q, h.make_descriptor(q, spec));
      }
      h.ring_doorbell(q);
    }
    h.wait_done(-1, true, 400000);
    h.note(format("round %d: six jobs through stalled ports, %" PRIu64 " gather beats", round,
                  h.gather_beats_total()));
  }
  h.check_counters(0);
  h.check_counters(1);
}

// Register accesses one at a time, with AW or W held back and B or R stalled
void test_register_stalls(Harness& h) {
  const unsigned count = std::min(4u, queues());
  struct Step {
    const char* name;
    LiteStalls stalls;
  } steps[] = {
      {"W 30 cycles after AW", {0, 30, 0, 0, 0}},
      {"AW 30 cycles after W", {30, 0, 0, 0, 0}},
      {"B held 40 cycles", {0, 0, 0, 40, 0}},
      {"R held 40 cycles", {0, 0, 0, 0, 40}},
  };
  int index = 0;
  for (const Step& step : steps) {
    h.set_register_stalls(step.stalls);
    for (unsigned q = 0; q < count; ++q) {
      if (h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), (index * 7 + q + 1) & 0xFF) != kRespOkay) h.fail("WEIGHT write refused");
      if (h.write_reg(HGM_Q(q, HGM_Q_CAP_ACC), 0x200 + index * 16 + q) != kRespOkay) h.fail("CAP_ACC write refused");
    }
    for (unsigned q = 0; q < count; ++q) {
      h.expect_reg(HGM_Q(q, HGM_Q_WEIGHT), (index * 7 + q + 1) & 0xFF, ~0u, std::string(step.name) + ", WEIGHT");
      h.expect_reg(HGM_Q(q, HGM_Q_CAP_ACC), 0x200 + index * 16 + q, ~0u, std::string(step.name) + ", CAP_ACC");
    }
    h.expect_reg(HGM_ID, 0x48470100u | h.instance, ~0u, std::string(step.name) + ", ID");
    h.note(format("%s: %u writes and %u reads checked", step.name, 2 * count, 2 * count + 1));
    ++index;
  }

  // A refused RW* write and a job, with every channel stalled
  h.set_register_stalls(LiteStalls{10, 10, 10, 20, 20});
  h.make_table(0, 0, table(32, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.set_caps(0, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  if (h.write_reg(HGM_Q(0, HGM_Q_RING_SIZE), 7) != kRespSlverr) h.fail("RW* write to an active queue not refused");
  h.expect_reg(HGM_Q(0, HGM_Q_RING_SIZE), 4, ~0u, "RING_SIZE after a refused write");
  for (int j = 0; j < 3; ++j) h.submit(0, csr(3, 1, 6, static_cast<uint16_t>(j)));
  h.wait_done(0);
  h.check_counters(0);
}

namespace {

RegAccess write_access(uint32_t addr, uint32_t data) { return RegAccess{true, addr, data, 0xF, 0}; }
RegAccess read_access(uint32_t addr) { return RegAccess{false, addr, 0, 0xF, 0}; }

// Post a batch and compare write responses and read data
void expect_batch(Harness& h, std::vector<RegAccess>& batch, const std::vector<uint32_t>& expected,
                  const std::string& what) {
  h.register_batch(batch);
  for (size_t i = 0; i < batch.size(); ++i) {
    const RegAccess& access = batch[i];
    if (access.resp != (access.write ? expected[i] : kRespOkay) || (!access.write && access.data != expected[i])) {
      h.fail(format("%s: access %zu (%s %#x) answered %u with %#x, expected %#x", what.c_str(), i,
                    access.write ? "write" : "read", access.addr, access.resp, access.data, expected[i]));
    }
  }
  h.note(format("%s: %zu accesses", what.c_str(), batch.size()));
}

uint32_t weight_of(unsigned q, int round) { return static_cast<uint32_t>(round * 7 + q + 1) & 0xFF; }
uint32_t quantum_of(unsigned q, int round) { return static_cast<uint32_t>(round * 5 + q + 2) & 0xFF; }

// Weight and quantum writes back to back, then cap writes interleaved with reads of them
void overlapped_writes(Harness& h, unsigned count, int round, const std::string& name) {
  std::vector<RegAccess> writes;
  std::vector<uint32_t> okay;
  for (unsigned q = 0; q < count; ++q) {
    writes.push_back(write_access(HGM_Q(q, HGM_Q_WEIGHT), weight_of(q, round)));
    writes.push_back(write_access(HGM_Q(q, HGM_Q_QUANTUM), quantum_of(q, round)));
    okay.push_back(kRespOkay);
    okay.push_back(kRespOkay);
  }
  expect_batch(h, writes, okay, name + ", writes");

  std::vector<RegAccess> mixed;
  std::vector<uint32_t> expected;
  for (unsigned q = 0; q < count; ++q) {
    mixed.push_back(write_access(HGM_Q(q, HGM_Q_CAP_CHUNKS), 0x100 + round * 16 + q));
    expected.push_back(kRespOkay);
    mixed.push_back(read_access(HGM_Q(q, HGM_Q_WEIGHT)));
    expected.push_back(weight_of(q, round));
    mixed.push_back(read_access(HGM_Q(q, HGM_Q_QUANTUM)));
    expected.push_back(quantum_of(q, round));
  }
  expect_batch(h, mixed, expected, name + ", mixed");
  for (unsigned q = 0; q < count; ++q) {
    h.expect_reg(HGM_Q(q, HGM_Q_CAP_CHUNKS), 0x100 + round * 16 + q, ~0u, "CAP_CHUNKS after an overlapped write");
  }
}

}  // namespace

// Register writes and reads that overlap, with AW, W or AR held back and R stalled. BREADY stays high, so
// every write's response is taken when it is offered
void test_register_overlap(Harness& h) {
  const unsigned count = std::min(6u, queues());
  h.set_register_random(false);
  for (unsigned q = 0; q < count; ++q) h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), weight_of(q, 0));

  // Reads back to back while each R is held
  h.set_register_stalls(LiteStalls{0, 0, 0, 0, 40});
  std::vector<RegAccess> reads;
  std::vector<uint32_t> values;
  for (unsigned q = 0; q < count; ++q) {
    reads.push_back(read_access(HGM_Q(q, HGM_Q_WEIGHT)));
    values.push_back(weight_of(q, 0));
  }
  reads.push_back(read_access(HGM_ID));
  values.push_back(0x48470100u | h.instance);
  reads.push_back(read_access(HGM_STATUS));
  values.push_back(HGM_STATUS_IDLE);
  expect_batch(h, reads, values, "reads with R held 40 cycles");

  // One write waiting for its W while reads of other registers go on
  h.set_register_stalls(LiteStalls{0, 30, 0, 0, 0});
  std::vector<RegAccess> beside = {write_access(HGM_Q(0, HGM_Q_CAP_CHUNKS), 0x123)};
  std::vector<uint32_t> outcome = {kRespOkay};
  for (unsigned q = 1; q < count; ++q) {
    beside.push_back(read_access(HGM_Q(q, HGM_Q_WEIGHT)));
    outcome.push_back(weight_of(q, 0));
  }
  expect_batch(h, beside, outcome, "reads beside a write whose W is 30 cycles late");
  h.expect_reg(HGM_Q(0, HGM_Q_CAP_CHUNKS), 0x123, ~0u, "CAP_CHUNKS after a late W");

  // Writes back to back with AW or W late, then with AR late and R held
  h.set_register_stalls(LiteStalls{30, 0, 0, 0, 0});
  overlapped_writes(h, count, 1, "AW 30 cycles after W");
  h.set_register_stalls(LiteStalls{0, 30, 0, 0, 0});
  overlapped_writes(h, count, 2, "W 30 cycles after AW");
  h.set_register_stalls(LiteStalls{0, 10, 20, 0, 40});
  overlapped_writes(h, count, 3, "W 10 and AR 20 cycles late, R held 40");

  // The block still runs jobs
  h.set_register_stalls(LiteStalls{});
  h.set_register_random(true);
  h.make_table(0, 0, table(32, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.set_caps(0, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  h.write_reg(HGM_Q(0, HGM_Q_QUANTUM), 8);
  for (int j = 0; j < 3; ++j) h.submit(0, csr(3, 1, 6, static_cast<uint16_t>(j)));
  h.wait_done(0);
  h.check_counters(0);
}

// Writes back to back while each B is held, and a refused RW* write between two accepted ones
void test_register_held_b(Harness& h) {
  const unsigned count = std::min(6u, queues());
  h.set_register_stalls(LiteStalls{0, 0, 0, 40, 0});
  overlapped_writes(h, count, 1, "B held 40 cycles");

  h.set_register_stalls(LiteStalls{});
  h.make_table(0, 0, table(32, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.set_register_stalls(LiteStalls{0, 0, 0, 40, 0});
  std::vector<RegAccess> ordered = {write_access(HGM_Q(0, HGM_Q_WEIGHT), 3),
                                    write_access(HGM_Q(0, HGM_Q_RING_SIZE), 7),
                                    write_access(HGM_Q(0, HGM_Q_QUANTUM), 9)};
  expect_batch(h, ordered, {kRespOkay, kRespSlverr, kRespOkay}, "refused RW* write between two writes");
  h.expect_reg(HGM_Q(0, HGM_Q_RING_SIZE), 4, ~0u, "RING_SIZE after a refused write");
  h.expect_reg(HGM_Q(0, HGM_Q_QUANTUM), 9, ~0u, "QUANTUM after the writes");
}
