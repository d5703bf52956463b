// Top-level tests

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "harness.h"
#include "test_common.h"

void test_trace_weight_latency(Harness& h);
void test_trace_weighted_shares(Harness& h);
void test_trace_instance_strap(Harness& h);
void test_trace_dim_limits(Harness& h);
void test_race_disable_waiters(Harness& h);
void test_race_long_row_share(Harness& h);
void test_race_reset_done_access(Harness& h);
void test_race_cap_chunks_walker(Harness& h);
void test_race_cap_chunks_floor(Harness& h);
void test_race_slice_chunks(Harness& h);
void test_race_second_fault_pairs(Harness& h);
void test_race_second_fault_sweep(Harness& h);
void test_race_disable_desc_read(Harness& h);
void test_race_quiesce_desc_read(Harness& h);
void test_race_reset_doorbell(Harness& h);
void test_race_reset_enable(Harness& h);
void test_race_reset_drain_bound(Harness& h);
void test_race_release_sweep(Harness& h);
void test_race_reset_release_sweep(Harness& h);

namespace {

using hgm_model::Caps;
using hgm_model::Window;

// Single nonzero FP32 sum, with the completion interrupt and counters
void test_fp32_single(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(16, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), HGM_INT_COMPLETE | HGM_INT_FAULT);
  h.expect_reg(HGM_Q(0, HGM_Q_STATE), HGM_QSTATE_ACTIVE | HGM_Q_STATE_IDLE, 0x107, "state after enable");
  if (h.irq()) h.fail("irq high before any job");

  CsrSpec spec = csr(1, 1, 1, 0x1234);
  spec.columns = {5};
  uint64_t id = h.submit(0, spec);
  h.note("submitted one row with one nonzero");
  h.wait_done(0, false, 20000);
  const Job& job = h.job(id);
  h.note(format("job latency %" PRIu64 " cycles", job.record_cycle - job.submit_cycle));

  // Interrupt follows the record's B, then clears with its cause
  h.run(4);
  if (!h.irq() || h.irq_rise_cycle < job.record_cycle) h.fail("irq did not rise after the completion record");
  h.note(format("irq rose %" PRIu64 " cycles after the record B", h.irq_rise_cycle - job.record_cycle));
  h.expect_reg(HGM_IRQ_SUMMARY, 1, 0xFFFF, "IRQ_SUMMARY");
  h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_COMPLETE);
  h.run(3);
  if (h.irq()) h.fail("irq stayed high after INT_STATUS was cleared");
  h.check_counters(0);
  h.expect_reg(HGM_Q(0, HGM_Q_FETCH), 1, 0xFFFF, "FETCH");
  h.expect_reg(HGM_STATUS, HGM_STATUS_IDLE, 0x3, "STATUS idle");
}

// Reset values, refused writes, unmapped space and the interrupt summary
void test_registers(Harness& h) {
  h.expect_reg(HGM_CTRL, 0, ~0u, "CTRL reset");
  h.expect_reg(HGM_STATUS, HGM_STATUS_IDLE, ~0u, "STATUS reset");
  h.expect_reg(HGM_ERR_STATUS, 0, ~0u, "ERR_STATUS reset");
  h.expect_reg(HGM_IRQ_SUMMARY, 0, ~0u, "IRQ_SUMMARY reset");
  for (unsigned q = 0; q < queues(); q += 3) {
    h.expect_reg(HGM_Q(q, HGM_Q_STATE), HGM_Q_STATE_IDLE, ~0u, "Q_STATE reset");
    h.expect_reg(HGM_Q(q, HGM_Q_WEIGHT), 1, ~0u, "WEIGHT reset");
    h.expect_reg(HGM_Q(q, HGM_Q_QUANTUM), 8, ~0u, "QUANTUM reset");
    h.expect_reg(HGM_Q(q, HGM_Q_CAP_CHUNKS), 0xFFFF, ~0u, "CAP_CHUNKS reset");
    h.expect_reg(HGM_Q(q, HGM_Q_INT_ENABLE), 0, ~0u, "INT_ENABLE reset");
  }

  // Unmapped pages and offsets read 0 and ignore writes
  if (h.write_reg(HGM_Q(queues(), HGM_Q_WEIGHT), 7) != kRespOkay) h.fail("unmapped write not answered OKAY");
  h.expect_reg(HGM_Q(queues(), HGM_Q_WEIGHT), 0, ~0u, "queue page past NUM_QUEUES");
  h.expect_reg(0x0F00, 0, ~0u, "unmapped global offset");
  h.expect_reg(HGM_Q(0, 0x7C), 0, ~0u, "unmapped queue offset");
  if (h.write_reg(HGM_Q(0, HGM_Q_HEAD), 9) != kRespOkay) h.fail("RO write not answered OKAY");
  h.expect_reg(HGM_Q(0, HGM_Q_HEAD), 0, ~0u, "HEAD ignores writes");

  // Field masks and byte strobes
  h.write_reg(HGM_Q(1, HGM_Q_RING_BASE_LO), 0xFFFFFFFFu);
  h.expect_reg(HGM_Q(1, HGM_Q_RING_BASE_LO), 0xFFFFFFC0u, ~0u, "RING_BASE_LO low bits");
  h.write_reg(HGM_Q(1, HGM_Q_WINDOW(2, HGM_W_STRIDE)), 0xFFFFFFFFu);
  h.expect_reg(HGM_Q(1, HGM_Q_WINDOW(2, HGM_W_STRIDE)), 0x00FFFFFCu, ~0u, "W_STRIDE field");
  h.write_reg(HGM_Q(1, HGM_Q_WEIGHT), 0x55, 0x2);
  h.expect_reg(HGM_Q(1, HGM_Q_WEIGHT), 1, ~0u, "WEIGHT with its byte strobe low");
  h.write_reg(HGM_Q(1, HGM_Q_WEIGHT), 0x1F3, 0x1);
  h.expect_reg(HGM_Q(1, HGM_Q_WEIGHT), 0xF3, ~0u, "WEIGHT field");

  // Queue configuration is refused while the queue is enabled
  h.make_table(0, 0, table(16, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  uint32_t ring = h.read_reg(HGM_Q(0, HGM_Q_RING_SIZE));
  if (h.write_reg(HGM_Q(0, HGM_Q_RING_SIZE), 7) != kRespSlverr) h.fail("RW* write to an active queue not refused");
  h.expect_reg(HGM_Q(0, HGM_Q_RING_SIZE), ring, ~0u, "RING_SIZE kept after a refused write");
  if (h.write_reg(HGM_Q(0, HGM_Q_WINDOW(0, HGM_W_ROWS)), 1) != kRespSlverr) h.fail("window write not refused");

  // Doorbell overflow sets a cause, and irq follows the enabled causes
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), 0);
  h.write_reg(HGM_Q(0, HGM_Q_DOORBELL), 17);
  h.expect_reg(HGM_Q(0, HGM_Q_DOORBELL), 0, 0xFFFF, "DOORBELL after an overflowing write");
  h.expect_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_DOORBELL, ~0u, "INT_STATUS after a dropped doorbell");
  h.run(3);
  if (h.irq()) h.fail("irq high with the cause disabled");
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), HGM_INT_DOORBELL);
  h.run(3);
  if (!h.irq()) h.fail("irq low with an enabled cause pending");
  h.expect_reg(HGM_IRQ_SUMMARY, 1, ~0u, "IRQ_SUMMARY");
  h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_DOORBELL);
  h.run(3);
  if (h.irq()) h.fail("irq high after the cause was cleared");
  h.expect_reg(HGM_Q(0, HGM_Q_STATE), HGM_QSTATE_ACTIVE | HGM_Q_STATE_IDLE, ~0u, "Q_STATE active and idle");

  // Disable, reconfigure and run one job
  h.enable_queue(0, false);
  h.wait_state(0, HGM_QSTATE_DISABLED);
  if (h.write_reg(HGM_Q(0, HGM_Q_RING_SIZE), 4) != kRespOkay) h.fail("RW* write to a disabled queue refused");
  h.enable_queue(0, true);
  h.submit(0, csr(2, 1, 3, 1));
  h.wait_done(0);
  h.check_counters(0);
}

// Global quiesce stops fetch while dispatched jobs finish
void test_quiesce(Harness& h) {
  fast_memory(h);
  for (unsigned q = 0; q < 2; ++q) {
    h.make_table(q, 0, table(200, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
  }
  h.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);
  for (unsigned q = 0; q < 2; ++q) {
    for (int j = 0; j < 4; ++j) h.add_job(q, h.make_descriptor(q, csr(4, 2, 8, static_cast<uint16_t>(j))));
    h.ring_doorbell(q);
  }
  h.run(3000);
  if (h.records_seen() != 0) h.fail("a job ran while quiesced");
  h.expect_reg(HGM_Q(0, HGM_Q_FETCH), 0, 0xFFFF, "FETCH while quiesced");
  h.expect_reg(HGM_STATUS, HGM_STATUS_QUIESCED | HGM_STATUS_IDLE, 0x3, "STATUS while quiesced");
  h.note("no fetch while quiesced; releasing");

  // Release, then quiesce again in mid-traffic
  h.write_reg(HGM_CTRL, 0);
  h.run(600);
  h.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);
  uint64_t start = h.cycle;
  while (!(h.read_reg(HGM_STATUS) & HGM_STATUS_QUIESCED)) {
    if (h.cycle - start > 100000) h.fail("QUIESCED never set");
    h.run(32);
  }
  uint32_t fetch = h.read_reg(HGM_Q(0, HGM_Q_FETCH)) & 0xFFFF;
  h.note(format("quiesced again with queue 0 fetch at %u", fetch));
  if (static_cast<uint16_t>(fetch - h.queue(0).head) != 0) h.fail("dispatched jobs not finished when QUIESCED");
  h.write_reg(HGM_CTRL, 0);
  h.wait_done();
  h.expect_reg(HGM_STATUS, HGM_STATUS_IDLE, 0x3, "STATUS after release");
  h.check_counters(0);
  h.check_counters(1);
}

// Empty rows in every mode and output format
void test_empty_row(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 40, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(0, 1, table(64, 300, HGM_FMT_BF16, Values::kNormal, 0));
  h.configure_queue(0, 4);
  uint16_t tag = 1;
  for (uint32_t mode : {HGM_MODE_SUM, HGM_MODE_MEAN, HGM_MODE_MAX}) {
    for (bool bf16 : {false, true}) {
      for (uint32_t window : {0u, 1u}) {
        CsrSpec spec = csr(6, 1, 4, tag++);
        spec.mode = mode;
        spec.out_bf16 = bf16;
        spec.window = window;
        spec.row_nnz = {0, 3, 0, 0, 1, 0};
        h.add_job(0, h.make_descriptor(0, spec));
      }
    }
    h.ring_doorbell(0);
    h.note(format("mode %u: four jobs with four empty rows of six", mode));
    h.wait_done(0);
  }
  CsrSpec all_empty = csr(9, 0, 0, 99);
  h.submit(0, all_empty);
  h.wait_done(0);
  h.check_counters(0);
}

// A job of zero rows between ordinary jobs
void test_empty_job(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(32, 8, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 3);
  h.add_job(0, h.make_descriptor(0, csr(0, 0, 0, 1)));
  h.add_job(0, h.make_descriptor(0, csr(3, 1, 5, 2)));
  h.add_job(0, h.make_descriptor(0, csr(0, 0, 0, 3)));
  h.add_job(0, h.make_descriptor(0, csr(0, 0, 0, 4)));
  h.ring_doorbell(0);
  h.note("four jobs, three with zero rows");
  h.wait_done(0, true, 40000);
  h.submit(0, csr(0, 0, 0, 5));
  h.wait_done(0, true, 20000);
  h.check_counters(0);
}

// Random weighted sums on one queue under heavy reordering and backpressure
void test_fp32_random(Harness& h) {
  stress_memory(h);
  h.make_table(0, 0, table(1000, 48, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(0, 1, table(300, 20, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 5);
  for (int batch = 0; batch < 6; ++batch) {
    for (int j = 0; j < 4; ++j) {
      CsrSpec spec = csr(1 + h.rng() % 12, 0, 20, static_cast<uint16_t>(batch * 4 + j));
      spec.window = h.rng() % 2;
      spec.first_offset = (j == 1) ? 1000 + h.rng() % 50 : 0;
      spec.out_pad = 4 * (h.rng() % 3);
      spec.empty_rows = 0.1;
      h.add_job(0, h.make_descriptor(0, spec));
    }
    h.ring_doorbell(0);
    h.note(format("batch %d: four jobs submitted", batch));
    if (batch % 2 == 1) h.wait_done(0);
  }
  h.wait_done(0);
  h.check_counters(0);
}

// Table rows and output rows at every 4-byte alignment, across 4 KB boundaries
void test_align_4k(Harness& h) {
  h.gather->config().read_latency_min = 20;
  h.gather->config().read_latency_max = 200;
  struct Shape {
    uint32_t dim, fmt, pad;
  } shapes[4] = {{20, HGM_FMT_FP32, 4}, {70, HGM_FMT_BF16, 8}, {300, HGM_FMT_INT8, 12}, {260, HGM_FMT_FP32, 4}};
  for (unsigned w = 0; w < 4; ++w) {
    TableSpec spec = table(64, shapes[w].dim, shapes[w].fmt, Values::kNormal, 0);
    spec.pad = shapes[w].pad;
    spec.offset = 4 * (h.rng() % 16) + 4;
    h.make_table(0, w, spec);
  }
  h.configure_queue(0, 4);

  // Every row of every table, so rows straddle 4 KB at every phase
  uint16_t tag = 0;
  for (unsigned w = 0; w < 4; ++w) {
    const Window& window = h.queue(0).windows[w];
    uint32_t straddles = 0;
    for (uint32_t c = 0; c < window.rows; ++c) {
      uint64_t start = window.base + static_cast<uint64_t>(c) * window.stride;
      uint64_t end = start + window.dim * hgm_model::element_bytes(window.fmt) + (window.fmt == HGM_FMT_INT8 ? 8 : 0);
      if ((start >> 12) != ((end - 1) >> 12)) ++straddles;
    }
    for (int j = 0; j < 2; ++j) {
      CsrSpec spec = csr(16, 4, 4, tag++);
      spec.window = w;
      spec.out_bf16 = j == 1;
      spec.out_pad = 4 * (1 + h.rng() % 40);
      for (uint32_t c = 0; c < 64; ++c) spec.columns.push_back(c);
      h.add_job(0, h.make_descriptor(0, spec));
    }
    h.ring_doorbell(0);
    h.note(format("window %u: dim %u format %u stride %u base %#" PRIx64 ", %u rows straddle 4 KB", w, window.dim,
                  window.fmt, window.stride, window.base, straddles));
    h.wait_done(0);
  }

  // Output rows that straddle 4 KB
  CsrSpec spec = csr(24, 1, 3, tag++);
  spec.window = 3;
  spec.out_pad = 4 * 37;
  h.submit(0, spec);
  h.wait_done(0);
  h.check_counters(0);
}

// Column index equal to the table row count
void test_index_fault(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(100, 32, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(100, 32, HGM_FMT_FP32, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);

  CsrSpec good = csr(4, 1, 6, 10);
  CsrSpec bad = csr(4, 3, 3, 11);
  bad.first_offset = 7;
  bad.columns = {1, 2, 3, 4, 5, 6, 7, 100, 8, 9, 10, 11};
  h.add_job(0, h.make_descriptor(0, good));
  uint64_t faulty = h.add_job(0, h.make_descriptor(0, bad));
  good.tag = 12;
  uint64_t after = h.add_job(0, h.make_descriptor(0, good));
  h.ring_doorbell(0);
  for (int j = 0; j < 3; ++j) h.submit(1, csr(6, 1, 8, static_cast<uint16_t>(20 + j)));
  h.note("queue 0: good, bad index at row 2 nonzero 14, good; queue 1: three good jobs");

  const Job& job = expect_fault(h, 0, faulty, HGM_FAULT_INDEX_RANGE);
  if (job.fault_row != 2 || job.fault_nnz != 14) h.fail("fault record names the wrong row or nonzero");
  if (h.job(after).done) h.fail("the job after the fault completed before resume");
  h.wait_done(1);
  h.note("queue 1 finished unaffected; resuming queue 0");
  h.resume(0);
  h.wait_done(0);
  h.check_counters(0);
  h.check_counters(1);
}

// Infinite, NaN and subnormal weights and table values
void test_special_values(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 24, HGM_FMT_FP32, Values::kSpecial, 0));
  h.make_table(0, 1, table(64, 40, HGM_FMT_BF16, Values::kSpecial, 0));
  h.make_table(0, 2, table(64, 33, HGM_FMT_FP16, Values::kSpecial, 0));
  h.make_table(0, 3, table(64, 20, HGM_FMT_INT8, Values::kSpecial, 0));
  h.configure_queue(0, 5);
  uint16_t tag = 0;
  for (unsigned w = 0; w < 4; ++w) {
    for (uint32_t mode : {HGM_MODE_SUM, HGM_MODE_MEAN, HGM_MODE_MAX}) {
      CsrSpec spec = csr(6, 1, 6, tag++);
      spec.window = w;
      spec.mode = mode;
      spec.weights = Values::kSpecial;
      spec.out_bf16 = (tag % 2) == 0;
      h.add_job(0, h.make_descriptor(0, spec));
    }
    h.ring_doorbell(0);
    h.note(format("window %u: sum, mean and max over special values", w));
  }
  h.wait_done(0);

  // Small magnitudes whose chains go subnormal
  TableSpec tiny = table(32, 16, HGM_FMT_FP32, Values::kNormal, 0);
  h.enable_queue(0, false);
  h.wait_state(0, HGM_QSTATE_DISABLED);
  uint64_t base = h.make_table(0, 3, tiny);
  for (uint32_t r = 0; r < 32; ++r) {
    for (uint32_t j = 0; j < 16; ++j) {
      h.memory.write32(base + 64ull * r + 4 * j, (static_cast<uint32_t>(h.rng()) & 0x807FFFFFu) | (1u << 23));
    }
  }
  h.enable_queue(0, true);
  CsrSpec spec = csr(8, 2, 8, 100);
  spec.window = 3;
  h.add_job(0, h.make_descriptor(0, spec));
  spec.weights = Values::kSpecial;
  spec.tag = 101;
  h.add_job(0, h.make_descriptor(0, spec));
  h.ring_doorbell(0);
  h.wait_done(0);
  h.check_counters(0);
}

// Gather beats with SLVERR and DECERR on the first, a middle and the last beat
void test_err_gather(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 48, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(64, 48, HGM_FMT_FP32, Values::kNormal, 1));
  h.configure_queue(1, 4);
  struct Case {
    uint8_t resp;
    int beat;
  } cases[] = {{kRespSlverr, 0}, {kRespDecerr, -2}, {kRespSlverr, 1}, {kRespDecerr, 0}};
  for (unsigned w = 1; w < 4; ++w) h.make_table(0, w, table(8, 48, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);

  int number = 0;
  for (const Case& c : cases) {
    unsigned w = 1 + number % 3;
    const Window& window = h.queue(0).windows[w];
    ErrorRule rule;
    rule.lo = window.base;
    rule.hi = window.base + window.rows * window.stride;
    rule.resp = c.resp;
    rule.beat = c.beat;
    h.gather->rules().push_back(rule);

    h.add_job(0, h.make_descriptor(0, csr(3, 2, 5, 1)));
    CsrSpec bad = csr(4, 2, 4, 2);
    bad.window = w;
    hgm_model::Descriptor desc = h.make_descriptor(0, bad);
    uint64_t faulty = h.add_job(0, desc);
    uint8_t code = c.resp == kRespSlverr ? HGM_FAULT_GATHER_SLVERR : HGM_FAULT_GATHER_DECERR;
    h.job(faulty).allowed_codes = {code};
    h.job(faulty).may_succeed = false;
    h.add_job(0, h.make_descriptor(0, csr(3, 2, 5, 3)));
    h.ring_doorbell(0);
    h.submit(1, csr(5, 1, 6, static_cast<uint16_t>(40 + number)));
    h.note(format("case %d: %s on beat %d of the first gather burst of window %u", number,
                  c.resp == kRespSlverr ? "SLVERR" : "DECERR", c.beat, w));
    expect_fault(h, 0, faulty, 0);
    h.resume(0);
    h.wait_done();
    h.gather->rules().clear();
    ++number;
  }
  h.check_counters(0);
  h.check_counters(1);
}

// Descriptor read errors
void test_err_desc(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 3);
  for (uint8_t resp : {kRespSlverr, kRespDecerr}) {
    QueueSoft& soft = h.queue(0);
    h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, 1)));
    uint64_t slot = soft.ring_base + 64ull * (soft.tail & 7);
    ErrorRule rule;
    rule.lo = slot;
    rule.hi = slot + 64;
    rule.resp = resp;
    rule.beat = resp == kRespSlverr ? 0 : -2;
    h.mem_port->rules().push_back(rule);
    uint64_t faulty = h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, 2)));
    h.job(faulty).allowed_codes = {HGM_FAULT_DESC_READ};
    h.job(faulty).may_succeed = false;
    h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, 3)));
    h.ring_doorbell(0);
    h.note(format("descriptor read of index %u answers %s", h.job(faulty).index, resp == kRespSlverr ? "SLVERR" : "DECERR"));
    expect_fault(h, 0, faulty, HGM_FAULT_DESC_READ);
    h.resume(0);
    h.wait_done(0);
    h.mem_port->rules().clear();
  }
  h.check_counters(0);
}

// Row pointer, column and value read errors
void test_err_csr(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 3);
  const char* names[3] = {"row pointer", "column", "value"};
  for (int array = 0; array < 3; ++array) {
    h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, 1)));
    hgm_model::Descriptor desc = h.make_descriptor(0, csr(6, 2, 6, 2));
    uint32_t first = h.memory.read32(desc.rowptr_addr);
    uint64_t lo = array == 0 ? desc.rowptr_addr : (array == 1 ? desc.col_addr : desc.val_addr) + 4ull * first;
    ErrorRule rule;
    rule.lo = lo;
    rule.hi = lo + 8;
    rule.resp = array == 1 ? kRespDecerr : kRespSlverr;
    h.mem_port->rules().push_back(rule);
    uint64_t faulty = h.add_job(0, desc);
    h.job(faulty).allowed_codes = {HGM_FAULT_CSR_READ};
    h.job(faulty).may_succeed = false;
    h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, 3)));
    h.ring_doorbell(0);
    h.note(format("%s read of the second job answers an error", names[array]));
    expect_fault(h, 0, faulty, HGM_FAULT_CSR_READ);
    h.resume(0);
    h.wait_done(0);
    h.mem_port->rules().clear();
  }
  h.check_counters(0);
}

// Error responses to output row writes
void test_err_write(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(64, 16, HGM_FMT_FP32, Values::kNormal, 1));
  h.configure_queue(0, 3);
  h.configure_queue(1, 3);
  for (uint8_t resp : {kRespSlverr, kRespDecerr}) {
    h.add_job(0, h.make_descriptor(0, csr(3, 1, 4, 1)));
    hgm_model::Descriptor desc = h.make_descriptor(0, csr(5, 1, 4, 2));
    ErrorRule rule;
    rule.write = true;
    rule.lo = desc.out_addr + 2ull * desc.out_stride;
    rule.hi = rule.lo + 4;
    rule.resp = resp;
    h.mem_port->rules().push_back(rule);
    uint64_t faulty = h.add_job(0, desc);
    h.job(faulty).allowed_codes = {HGM_FAULT_WRITE_RESP};
    h.job(faulty).may_succeed = false;
    h.add_job(0, h.make_descriptor(0, csr(3, 1, 4, 3)));
    h.ring_doorbell(0);
    h.submit(1, csr(4, 1, 4, 9));
    h.note(format("write of row 2 of the second job answers %s", resp == kRespSlverr ? "SLVERR" : "DECERR"));
    expect_fault(h, 0, faulty, HGM_FAULT_WRITE_RESP);
    h.resume(0);
    h.wait_done();
    h.mem_port->rules().clear();
  }
  h.check_counters(0);
  h.check_counters(1);
}

// Abort while the queue holds return slots with beats outstanding
void test_abort_outstanding(Harness& h) {
  target_memory(h);
  h.make_table(0, 0, table(2000, 256, HGM_FMT_BF16, Values::kNormal, 0));
  h.make_table(0, 1, table(64, 256, HGM_FMT_BF16, Values::kNormal, 0));
  h.make_table(1, 0, table(500, 64, HGM_FMT_FP32, Values::kNormal, 1));
  h.configure_queue(0, 4);
  h.configure_queue(1, 4);
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), HGM_INT_FAULT);

  // Bad index deep in a long job
  CsrSpec spec = csr(48, 20, 20, 1);
  for (uint32_t i = 0; i < 48 * 20; ++i) spec.columns.push_back(i == 700 ? 2000 : h.rng() % 2000);
  uint64_t faulty = h.submit(0, spec);
  for (int j = 0; j < 4; ++j) h.submit(1, csr(8, 4, 12, static_cast<uint16_t>(10 + j)));
  h.note("queue 0: 48 rows of 20 nonzeros, dim 256 BF16, bad index at nonzero 700");
  uint64_t peak = 0;
  h.wait_until(
      [&] {
        peak = std::max(peak, h.gather->beats_outstanding());
        return h.job(faulty).done;
      },
      400000, "index fault record");
  const Job& job = expect_fault(h, 0, faulty, HGM_FAULT_INDEX_RANGE);
  h.note(format("up to %" PRIu64 " gather beats were outstanding; irq rose %" PRIu64 " cycles after the record B", peak,
                h.irq_rise_cycle - job.record_cycle));
  report_abort(h, 0, 2000);
  if (!h.irq()) h.fail("irq not raised for the fault");

  // Same with SLVERR in the middle of a long job
  h.resume(0);
  const Window& small = h.queue(0).windows[1];
  ErrorRule rule;
  rule.lo = small.base;
  rule.hi = small.base + small.rows * small.stride;
  rule.resp = kRespSlverr;
  rule.beat = 2;
  h.gather->rules().push_back(rule);
  CsrSpec mixed = csr(40, 20, 20, 2);
  for (uint32_t i = 0; i < 800; ++i) mixed.columns.push_back(h.rng() % 2000);
  hgm_model::Descriptor desc = h.make_descriptor(0, mixed);
  uint64_t second = h.add_job(0, desc);
  h.ring_doorbell(0);
  h.run(3000);
  CsrSpec hit = csr(2, 4, 4, 3);
  hit.window = 1;
  uint64_t third = h.add_job(0, h.make_descriptor(0, hit));
  h.job(third).allowed_codes = {HGM_FAULT_GATHER_SLVERR};
  h.job(third).may_succeed = false;
  h.ring_doorbell(0);
  h.note("queue 0: long job running, then a job whose gather beat answers SLVERR");
  h.wait_until([&] { return h.job(third).done; }, 400000, "SLVERR fault record");
  if (!h.job(second).done || h.job(second).faulted) h.fail("the older job did not complete first");
  expect_fault(h, 0, third, HGM_FAULT_GATHER_SLVERR);
  report_abort(h, 0, 2000);
  h.resume(0);
  h.gather->rules().clear();

  // The queue must have its slots back: a full-size job runs
  CsrSpec after = csr(16, 30, 30, 4);
  h.submit(0, after);
  h.wait_done();
  h.check_counters(0);
  h.check_counters(1);
}

// Fault in job n+1 while n drains, and in job n while n+1 issues
void test_two_job_faults(Harness& h) {
  h.gather->config().read_latency_min = 100;
  h.gather->config().read_latency_max = 300;
  h.make_table(0, 0, table(500, 128, HGM_FMT_BF16, Values::kNormal, 0));
  h.configure_queue(0, 4);

  // Case 1: job n+1 names a window that is not valid
  uint64_t n = h.submit(0, csr(24, 16, 16, 1));
  CsrSpec bad = csr(2, 1, 2, 2);
  hgm_model::Descriptor desc = h.make_descriptor(0, bad);
  desc.control |= 3u << HGM_DESC_WINDOW_SHIFT;
  uint64_t next = h.add_job(0, desc);
  uint64_t third = h.add_job(0, h.make_descriptor(0, csr(4, 2, 6, 3)));
  h.ring_doorbell(0);
  h.note("case 1: long job n, job n+1 with an invalid window, job n+2");
  expect_fault(h, 0, next, HGM_FAULT_DESC_WINDOW);
  const Job& older = h.job(n);
  if (!older.done || older.faulted || older.record_index > h.job(next).record_index) {
    h.fail("job n did not complete ahead of the fault record of n+1");
  }
  if (h.job(third).done) h.fail("job n+2 ran before resume");
  h.resume(0);
  h.wait_done(0);

  // Case 2: job n faults on its last row while n+1 is issuing
  CsrSpec late = csr(12, 10, 10, 4);
  for (uint32_t i = 0; i < 120; ++i) late.columns.push_back(i == 115 ? 777 : h.rng() % 500);
  uint64_t faulty = h.add_job(0, h.make_descriptor(0, late));
  uint64_t younger = h.add_job(0, h.make_descriptor(0, csr(20, 10, 10, 5)));
  h.ring_doorbell(0);
  h.note("case 2: job n with a bad index in its last row, job n+1 long");
  expect_fault(h, 0, faulty, HGM_FAULT_INDEX_RANGE);
  if (h.job(younger).done) h.fail("job n+1 got a record although it was aborted");
  uint32_t fetch = h.read_reg(HGM_Q(0, HGM_Q_FETCH)) & 0xFFFF;
  h.note(format("FETCH reads %u before resume", fetch));
  h.resume(0);
  h.run(4);
  h.wait_done(0);
  h.check_counters(0);
}

// Every table format, mode and output format
void test_formats(Harness& h) {
  h.gather->config().read_latency_min = 40;
  h.gather->config().read_latency_max = 300;
  h.make_table(0, 0, table(200, 96, HGM_FMT_BF16, Values::kNormal, 0));
  h.make_table(0, 1, table(200, 50, HGM_FMT_FP16, Values::kNormal, 0));
  h.make_table(0, 2, table(200, 200, HGM_FMT_INT8, Values::kNormal, 0));
  h.make_table(0, 3, table(100, 1024, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(1, 0, table(100, 300, HGM_FMT_INT8, Values::kNormal, 1));
  h.make_table(1, 1, table(100, 1000, HGM_FMT_BF16, Values::kNormal, 1));
  h.make_table(1, 2, table(100, 4, HGM_FMT_FP16, Values::kNormal, 1));
  h.configure_queue(0, 5);
  h.configure_queue(1, 5);
  uint16_t tag = 0;
  for (unsigned q = 0; q < 2; ++q) {
    for (unsigned w = 0; w < (q == 0 ? 4u : 3u); ++w) {
      for (uint32_t mode : {HGM_MODE_SUM, HGM_MODE_MEAN, HGM_MODE_MAX}) {
        for (bool weighted : {false, true}) {
          CsrSpec spec = csr(w == 3 ? 2 : 5, 0, 7, tag++);
          spec.window = w;
          spec.mode = mode;
          spec.weighted = weighted;
          spec.out_bf16 = (tag % 3) == 0;
          spec.empty_rows = 0.1;
          h.add_job(q, h.make_descriptor(q, spec));
        }
      }
      h.ring_doorbell(q);
      h.note(format("queue %u window %u: six jobs over modes and weighting", q, w));
      h.wait_done(q);
    }
  }
  h.check_counters(0);
  h.check_counters(1);
}

// Every queue with its own random tables and jobs
void test_many_queues(Harness& h) {
  h.gather->config().read_latency_min = 20;
  h.gather->config().read_latency_max = 500;
  h.gather->config().ar_ready = 0.6;
  const uint32_t formats[4] = {HGM_FMT_FP32, HGM_FMT_BF16, HGM_FMT_FP16, HGM_FMT_INT8};
  for (unsigned q = 0; q < queues(); ++q) {
    for (unsigned w = 0; w < 2; ++w) {
      TableSpec spec = table(200, 4 + h.rng() % 300, formats[h.rng() % 4], Values::kNormal, static_cast<int>(q));
      spec.offset = 4 * (h.rng() % 1024);
      h.make_table(q, w, spec);
    }
    h.configure_queue(q, 4);
    h.write_reg(HGM_Q(q, HGM_Q_WEIGHT), 1 + h.rng() % 4);
  }
  for (int round = 0; round < 3; ++round) {
    for (unsigned q = 0; q < queues(); ++q) {
      for (int j = 0; j < 2; ++j) {
        CsrSpec spec = csr(1 + h.rng() % 6, 0, 10, static_cast<uint16_t>(round * 100 + q * 4 + j));
        spec.window = h.rng() % 2;
        spec.mode = h.rng() % 3;
        spec.out_bf16 = h.rng() % 2;
        h.add_job(q, h.make_descriptor(q, spec));
      }
      h.ring_doorbell(q);
    }
    h.note(format("round %d: two jobs on each of %u queues", round, queues()));
    h.wait_done();
  }
  for (unsigned q = 0; q < queues(); ++q) h.check_counters(q);
}

// Chip reset in mid-traffic, register read in the first cycle after it
void test_chip_reset(Harness& h) {
  h.gather->config().read_latency_min = 100;
  h.gather->config().read_latency_max = 300;
  for (unsigned q = 0; q < 3; ++q) {
    h.make_table(q, 0, table(300, 64, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
    for (int j = 0; j < 3; ++j) h.submit(q, csr(10, 5, 15, static_cast<uint16_t>(j)));
  }
  h.run(2500);
  h.note(format("%" PRIu64 " gather beats returned; resetting in mid-traffic", h.gather_beats_total()));
  h.chip_reset(3, true);
  if (h.first_cycle_read() != (0x48470100u | h.instance)) {
    h.fail(format("ID read in the first cycle after reset returned %#x", h.first_cycle_read()));
  }
  h.note("ID read in the first cycle after reset is correct");

  // Registers are back at their reset values
  h.expect_reg(HGM_Q(0, HGM_Q_STATE), HGM_Q_STATE_IDLE, ~0u, "Q_STATE after reset");
  h.expect_reg(HGM_Q(1, HGM_Q_HEAD), 0, ~0u, "HEAD after reset");
  h.expect_reg(HGM_Q(1, HGM_Q_DOORBELL), 0, ~0u, "DOORBELL after reset");
  h.expect_reg(HGM_Q(2, HGM_Q_CNT_BEATS), 0, ~0u, "CNT_BEATS after reset");
  h.expect_reg(HGM_Q(0, HGM_Q_CAP_BEATS), 0xFFFF, ~0u, "CAP_BEATS after reset");
  h.expect_reg(HGM_Q(0, HGM_Q_WEIGHT), HGM_DEFAULT_WEIGHT, ~0u, "WEIGHT after reset");
  h.expect_reg(HGM_Q(0, HGM_Q_QUANTUM), HGM_DEFAULT_QUANTUM, ~0u, "QUANTUM after reset");
  h.expect_reg(HGM_Q(0, HGM_Q_WINDOW(0, HGM_W_FORMAT)), 0, ~0u, "window after reset");
  h.expect_reg(HGM_STATUS, HGM_STATUS_IDLE, ~0u, "STATUS after reset");
  if (h.irq()) h.fail("irq high after reset");

  // The block runs again
  h.make_table(0, 0, table(300, 64, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  for (int j = 0; j < 3; ++j) h.submit(0, csr(6, 2, 10, static_cast<uint16_t>(50 + j)));
  h.wait_done();
  h.check_counters(0);
}

// Queue reset while the queue and others run
void test_queue_reset(Harness& h) {
  h.gather->config().read_latency_min = 100;
  h.gather->config().read_latency_max = 300;
  for (unsigned q = 0; q < 2; ++q) {
    h.make_table(q, 0, table(300, 128, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
  }
  for (int j = 0; j < 4; ++j) {
    h.submit(0, csr(12, 8, 16, static_cast<uint16_t>(j)));
    h.submit(1, csr(12, 8, 16, static_cast<uint16_t>(10 + j)));
  }
  h.run(3000);
  uint32_t head = h.read_reg(HGM_Q(0, HGM_Q_HEAD)) & 0xFFFF;
  h.note(format("queue 0 head %u; queue reset under traffic", head));
  h.queue_reset(0);
  h.note("queue reset done; queue 1 still running");
  h.expect_reg(HGM_Q(0, HGM_Q_WINDOW(0, HGM_W_ROWS)), 300, ~0u, "window kept over a queue reset");
  h.configure_queue(0, 4);
  for (int j = 0; j < 3; ++j) h.submit(0, csr(6, 2, 10, static_cast<uint16_t>(20 + j)));
  h.wait_done();
  h.check_counters(1);
  h.expect_reg(HGM_Q(0, HGM_Q_HEAD), 3, 0xFFFF, "HEAD of the reset queue after three jobs");
}

// Four-entry ring walked many times with rewritten and overflowing doorbells
void test_ring_wrap(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(100, 16, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 2);
  unsigned submitted = 0;
  while (submitted < 40) {
    QueueSoft& soft = h.queue(0);
    unsigned room = h.ring_room(0);
    unsigned count = room ? 1 + h.rng() % room : 0;
    for (unsigned j = 0; j < count; ++j) {
      h.add_job(0, h.make_descriptor(0, csr(1 + h.rng() % 3, 1, 6, static_cast<uint16_t>(submitted++))));
    }
    if (count) h.ring_doorbell(0);

    // Same tail again, then one past the ring
    h.write_reg(HGM_Q(0, HGM_Q_DOORBELL), soft.tail);
    uint32_t head = h.read_reg(HGM_Q(0, HGM_Q_HEAD)) & 0xFFFF;
    if (h.rng() % 3 == 0) {
      uint16_t beyond = static_cast<uint16_t>(head + 9);
      h.write_reg(HGM_Q(0, HGM_Q_DOORBELL), beyond);
      h.expect_reg(HGM_Q(0, HGM_Q_DOORBELL), soft.tail, 0xFFFF, "DOORBELL after a dropped write");
      h.expect_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_DOORBELL, HGM_INT_DOORBELL, "INT_STATUS.DOORBELL");
      h.expect_reg(HGM_Q(0, HGM_Q_STATE), HGM_Q_STATE_DB_DROPPED, HGM_Q_STATE_DB_DROPPED, "Q_STATE.DB_DROPPED");
      h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_DOORBELL);
    }
    h.run(h.rng() % 400);
  }
  h.note("40 jobs through a four-entry ring");
  h.wait_done(0);
  h.check_counters(0);
}

// Cap writes while a job runs, and the cap check at dispatch
void test_cap_writes(Harness& h) {
  h.gather->config().read_latency_min = 100;
  h.gather->config().read_latency_max = 300;
  h.make_table(0, 0, table(400, 256, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  uint64_t id = h.submit(0, csr(30, 10, 20, 1));
  h.submit(0, csr(10, 10, 20, 2));
  h.note("two long FP32 dim-256 jobs (largest request 17 beats, 8 vectors)");

  // Caps are checked at dispatch, so both jobs must be dispatched before the sweep
  // FETCH counts descriptor reads, so also wait out the longest read latency and validation
  h.wait_until([&] { return (h.read_reg(HGM_Q(0, HGM_Q_FETCH)) & 0xFFFF) == 2; }, 20000, "both jobs fetched");
  h.run(1000);

  // Sweep the caps down to zero and back while the jobs run
  uint32_t values[] = {0, 1, 17, 40, 3, 0xFFFF};
  uint64_t worst = 0;
  for (uint32_t value : values) {
    for (uint32_t reg : {HGM_Q_CAP_BEATS, HGM_Q_CAP_SLOTS, HGM_Q_CAP_ACC, HGM_Q_CAP_CHUNKS}) {
      h.write_reg(HGM_Q(0, reg), value);
    }
    // Wait out beats granted before the write. A full ring drains at one beat a
    // cycle behind the longest latency, so allow RB_SLOTS plus read_latency_max
    h.run(1000);
    uint64_t limit = std::max<uint64_t>(value, 17);
    for (int i = 0; i < 1500; ++i) {
      h.tick();
      worst = std::max(worst, h.gather->beats_outstanding());
      if (value != 0xFFFF && h.gather->beats_outstanding() > limit) {
        h.fail(format("%" PRIu64 " gather beats outstanding with CAP_BEATS %u", h.gather->beats_outstanding(), value));
      }
    }
    h.note(format("caps at %u for 2,500 cycles", value));
  }
  h.wait_done(0);
  if (h.job(id).faulted) h.fail("running job faulted after cap writes");

  // A cap below the largest request fails the next dispatch
  h.set_caps(0, Caps{16, 0xFFFF, 0xFFFF, 0xFFFF});
  uint64_t rejected = h.submit(0, csr(2, 1, 3, 3));
  uint64_t pending = h.add_job(0, h.make_descriptor(0, csr(2, 1, 3, 4)));
  h.ring_doorbell(0);
  expect_fault(h, 0, rejected, HGM_FAULT_DESC_CAP);
  h.set_caps(0, Caps{17, 17, 8, 2});
  h.predict(h.job(pending));
  h.resume(0);
  h.submit(0, csr(8, 10, 20, 5));
  h.wait_done(0);
  h.check_counters(0);
}

// Sixteen queues: queue 0 at dim 1,024, the rest at dim 32, each kept backlogged
void fill_share_queues(Harness& h, int faulting_queue) {
  for (unsigned q = 0; q < queues(); ++q) {
    QueueSoft& soft = h.queue(q);
    while (static_cast<uint16_t>(soft.tail - soft.head) < 6) {
      CsrSpec spec = q == 0 ? csr(2, 8, 8, 0) : csr(16, 16, 16, 0);
      spec.tag = static_cast<uint16_t>(soft.tail);
      if (static_cast<int>(q) == faulting_queue) {
        const Window& window = soft.windows[0];
        spec.columns.clear();
        for (uint32_t i = 0; i < 256; ++i) spec.columns.push_back(h.rng() % window.rows);
        spec.columns[20 + h.rng() % 200] = window.rows;
      }
      h.add_job(q, h.make_descriptor(q, spec));
    }
    h.ring_doorbell(q);
  }
}

void setup_share_queues(Harness& h) {
  target_memory(h);
  for (unsigned q = 0; q < queues(); ++q) {
    TableSpec spec = q == 0 ? table(256, 1024, HGM_FMT_FP32, Values::kNormal, 0)
                            : table(2048, 32, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q));
    h.make_table(q, 0, spec);
    h.configure_queue(q, 3);
  }
}

std::vector<double> window_shares(const std::vector<uint64_t>& beats, int exclude) {
  uint64_t total = 0;
  for (unsigned q = 0; q < queues(); ++q) {
    if (static_cast<int>(q) != exclude) total += beats[q];
  }
  std::vector<double> shares(queues(), 0.0);
  for (unsigned q = 0; q < queues(); ++q) {
    if (static_cast<int>(q) != exclude && total) shares[q] = static_cast<double>(beats[q]) / total;
  }
  return shares;
}

void run_share_windows(Harness& h, unsigned windows, int faulting_queue) {
  h.restart_windows();
  uint64_t end = h.cycle + windows * h.window_cycles;
  while (h.cycle < end) {
    fill_share_queues(h, faulting_queue);
    for (int i = 0; i < 1000 && h.cycle < end; ++i) {
      h.tick();
      if (faulting_queue >= 0 && h.queue(faulting_queue).faulted) {
        h.resume(faulting_queue);
      }
    }
  }
}

void test_target2_fair(Harness& h) {
  setup_share_queues(h);
  fill_share_queues(h, -1);
  h.run(20000);
  h.note("warm-up done; measuring three 100,000-cycle windows");
  run_share_windows(h, 3, -1);
  double worst = 0;
  for (size_t w = 0; w < 3 && w < h.window_beats().size(); ++w) {
    std::vector<double> shares = window_shares(h.window_beats()[w], -1);
    uint64_t total = 0;
    for (uint64_t beats : h.window_beats()[w]) total += beats;
    double low = 1, high = 0;
    for (unsigned q = 0; q < queues(); ++q) {
      double error = std::fabs(shares[q] * queues() - 1.0);
      worst = std::max(worst, error);
      low = std::min(low, shares[q]);
      high = std::max(high, shares[q]);
    }
    h.note(format("window %zu: %" PRIu64 " beats, shares %.4f to %.4f (queue 0 %.4f), weight share %.4f", w, total, low,
                  high, shares[0], 1.0 / queues()));
  }
  h.note(format("target 2: worst relative share error %.2f%% (limit 5%%)", worst * 100));
  if (worst > 0.05) h.fail(format("beat share off by %.2f%% of the weight share", worst * 100));
  h.run(5000);
}

void test_target3_isolation(Harness& h) {
  setup_share_queues(h);
  unsigned faulting = queues() - 1;
  fill_share_queues(h, -1);
  h.run(20000);
  h.note("baseline: two windows without faults");
  run_share_windows(h, 2, -1);
  std::vector<uint64_t> base(queues(), 0);
  for (size_t w = 0; w < 2 && w < h.window_beats().size(); ++w) {
    for (unsigned q = 0; q < queues(); ++q) base[q] += h.window_beats()[w][q];
  }
  std::vector<double> base_shares = window_shares(base, static_cast<int>(faulting));

  h.note(format("queue %u now faults on a bad index in every job", faulting));
  size_t aborts_before = h.queue(faulting).abort_cycles.size();
  run_share_windows(h, 2, static_cast<int>(faulting));
  double worst = 0;
  for (size_t w = 0; w < 2 && w < h.window_beats().size(); ++w) {
    std::vector<double> shares = window_shares(h.window_beats()[w], static_cast<int>(faulting));
    for (unsigned q = 0; q < queues(); ++q) {
      if (q == faulting) continue;
      worst = std::max(worst, std::fabs(shares[q] / base_shares[q] - 1.0));
    }
  }
  size_t aborts = h.queue(faulting).abort_cycles.size() - aborts_before;
  h.note(format("target 3: %zu aborts, other queues' shares moved by at most %.2f%% (limit 2%%)", aborts, worst * 100));
  if (aborts == 0) h.fail("the faulting queue never faulted");
  report_abort(h, faulting, 2000);
  if (worst > 0.02) h.fail(format("other queues' shares moved by %.2f%%", worst * 100));
}

void test_target1_util(Harness& h) {
  target_memory(h);
  TableSpec spec = table(8192, 128, HGM_FMT_BF16, Values::kNormal, 0);
  h.make_table(0, 0, spec);
  h.configure_queue(0, 5);
  auto fill = [&] {
    QueueSoft& soft = h.queue(0);
    bool added = false;
    while (static_cast<uint16_t>(soft.tail - soft.head) < 8) {
      CsrSpec job = csr(16, 1, 80, static_cast<uint16_t>(soft.tail));
      h.add_job(0, h.make_descriptor(0, job));
      added = true;
    }
    if (added) h.ring_doorbell(0);
  };
  fill();
  uint64_t warm = h.cycle + 5000;
  while (h.cycle < warm) {
    fill();
    h.run(500);
  }
  uint64_t beats_start = h.gather_beats_total();
  uint64_t start = h.cycle;
  uint64_t end = start + 150000;
  while (h.cycle < end) {
    fill();
    h.run(500);
  }
  double utilisation = static_cast<double>(h.gather_beats_total() - beats_start) / (h.cycle - start);
  h.note(format("target 1: %" PRIu64 " beats in %" PRIu64 " cycles, gather utilisation %.2f%% (limit 90%%)",
                h.gather_beats_total() - beats_start, h.cycle - start, utilisation * 100));
  h.wait_done(0);
  if (utilisation < 0.90) h.fail(format("gather utilisation %.2f%% below 90%%", utilisation * 100));
}

void test_target4_latency(Harness& h) {
  target_memory(h);
  h.make_table(0, 0, table(1000, 128, HGM_FMT_BF16, Values::kNormal, 0));
  for (unsigned q = 1; q < queues(); ++q) {
    h.make_table(q, 0, table(2048, 256, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
  }
  h.configure_queue(0, 4);
  auto probe = [&](const char* phase) {
    CsrSpec spec = csr(1, 8, 8, 7);
    uint64_t id = h.submit(0, spec);
    h.wait_until([&] { return h.job(id).done; }, 200000, "eight-nonzero job");
    uint64_t latency = h.job(id).record_cycle - h.job(id).submit_cycle;
    h.note(format("%s eight-nonzero job: %" PRIu64 " cycles", phase, latency));
    return latency;
  };
  uint64_t unloaded = 0;
  for (int i = 0; i < 4; ++i) unloaded += probe("unloaded");
  unloaded /= 4;

  auto load = [&] {
    for (unsigned q = 1; q < queues(); ++q) {
      QueueSoft& soft = h.queue(q);
      bool added = false;
      while (static_cast<uint16_t>(soft.tail - soft.head) < 6) {
        h.add_job(q, h.make_descriptor(q, csr(8, 20, 40, static_cast<uint16_t>(soft.tail))));
        added = true;
      }
      if (added) h.ring_doorbell(q);
    }
  };
  load();
  h.run(20000);
  uint64_t worst = 0;
  for (int i = 0; i < 4; ++i) {
    load();
    CsrSpec spec = csr(1, 8, 8, 8);
    uint64_t id = h.submit(0, spec);
    while (!h.job(id).done) {
      load();
      h.run(500);
    }
    uint64_t latency = h.job(id).record_cycle - h.job(id).submit_cycle;
    h.note(format("loaded eight-nonzero job: %" PRIu64 " cycles", latency));
    worst = std::max(worst, latency);
  }
  double ratio = static_cast<double>(worst) / unloaded;
  h.note(format("target 4: unloaded %" PRIu64 " cycles, worst loaded %" PRIu64 " cycles, ratio %.2f (limit 4)", unloaded,
                worst, ratio));
  if (ratio > 4.0) h.fail(format("loaded latency %.2f times the unloaded latency", ratio));
}

// Defined in races4.cpp

struct TestEntry {
  const char* name;
  void (*run)(Harness&);
  uint64_t cycle_limit;
};

const TestEntry kTests[] = {
    {"fp32_single", test_fp32_single, 100000},
    {"registers", test_registers, 100000},
    {"empty_row", test_empty_row, 400000},
    {"empty_job", test_empty_job, 200000},
    {"fp32_random", test_fp32_random, 2000000},
    {"align_4k", test_align_4k, 1500000},
    {"index_fault", test_index_fault, 400000},
    {"special_values", test_special_values, 800000},
    {"err_gather", test_err_gather, 800000},
    {"err_desc", test_err_desc, 400000},
    {"err_csr", test_err_csr, 400000},
    {"err_write", test_err_write, 400000},
    {"abort_outstanding", test_abort_outstanding, 1500000},
    {"two_job_faults", test_two_job_faults, 1500000},
    {"formats", test_formats, 2500000},
    {"many_queues", test_many_queues, 2500000},
    {"chip_reset", test_chip_reset, 800000},
    {"quiesce", test_quiesce, 400000},
    {"queue_reset", test_queue_reset, 800000},
    {"ring_wrap", test_ring_wrap, 800000},
    {"cap_writes", test_cap_writes, 1500000},
    {"target1_util", test_target1_util, 600000},
    {"target2_fair", test_target2_fair, 800000},
    {"target3_isolation", test_target3_isolation, 1200000},
    {"target4_latency", test_target4_latency, 1000000},
    // Jobs held to one accumulator block by a small cap drain slowly, so a seed
    // can run past two million cycles. The completion watchdog still catches a hang.
    {"random_s<N>", test_random, 4000000},
    {"random_stall_s<N>", test_random_stall, 2500000},
    {"index_wrap", test_index_wrap, 8000000},
    {"write_stall", test_write_stall, 1500000},
    {"write_fault_isolation", test_write_fault_isolation, 1500000},
    {"quiesce_abort", test_quiesce_abort, 600000},
    {"cap_mix", test_cap_mix, 1500000},
    {"reset_storm", test_reset_storm, 1500000},
    {"util_sweep_short", test_util_sweep_short, 2000000},
    {"util_sweep_wide", test_util_sweep_wide, 3000000},
    {"desc_checks", test_desc_checks, 800000},
    {"desc_limits", test_desc_limits, 200000},
    {"older_fault", test_older_fault, 1000000},
    {"older_gather_fault", test_older_gather_fault, 400000},
    {"reset_abort", test_reset_abort, 800000},
    {"weight_zero", test_weight_zero, 600000},
    {"three_slices", test_three_slices, 800000},
    {"stray_ids", test_stray_ids, 800000},
    {"stall_bursts", test_stall_bursts, 1500000},
    {"register_stalls", test_register_stalls, 300000},
    {"register_overlap", test_register_overlap, 300000},
    {"register_held_b", test_register_held_b, 100000},
    {"fault_count", test_fault_count, 1500000},
    {"reset_traffic", test_reset_traffic, 1000000},
    {"bf16_short_rows", test_bf16_short_rows, 600000},
    {"held_ar_abort", test_held_ar_abort, 1000000},
    {"decerr_reuse", test_decerr_reuse, 2000000},
    {"repeat_faults", test_repeat_faults, 2500000},
    {"race_doorbell_wrap", test_race_doorbell_wrap, 400000},
    {"race_output_overlap", test_race_output_overlap, 400000},
    {"race_cap_grant", test_race_cap_grant, 400000},
    {"race_reset_record", test_race_reset_record, 600000},
    {"race_fault_write", test_race_fault_write, 600000},
    {"race_quiesce_abort", test_race_quiesce_abort, 600000},
    {"race_reset_ports", test_race_reset_ports, 400000},
    {"race_register_pairs", test_race_register_pairs, 100000},
    {"race_several_faults", test_race_several_faults, 400000},
    {"race_disable_fetch", test_race_disable_fetch, 400000},
    {"race_reset_end", test_race_reset_end, 600000},
    {"race_quiesce_fetch", test_race_quiesce_fetch, 400000},
    {"race_weight_acc", test_race_weight_acc, 1500000},
    {"race_weight_chunks", test_race_weight_chunks, 1500000},
    {"race_reset_fault", test_race_reset_fault, 600000},
    {"race_cap_dispatch", test_race_cap_dispatch, 600000},
    {"race_cap_chunks_held", test_race_cap_chunks_held, 3000000},
    {"race_cap_chunks_held_s<N>", test_race_cap_chunks_held, 3000000},
    {"race_cap_chunks_walker", test_race_cap_chunks_walker, 3000000},
    {"race_cap_chunks_walker_s<N>", test_race_cap_chunks_walker, 3000000},
    {"race_cap_chunks_floor", test_race_cap_chunks_floor, 3000000},
    {"race_slice_chunks_s<N>", test_race_slice_chunks, 3000000},
    {"race_int_enable_fault", test_race_int_enable_fault, 600000},
    {"race_cap_acc", test_race_cap_acc, 1500000},
    {"stream_lag", test_stream_lag, 3000000},
    {"stream_lag_faults", test_stream_lag_faults, 4000000},
    {"stream_lag_reset", test_stream_lag_reset, 3000000},
    {"stream_short_churn", test_stream_short_churn, 1500000},
    {"trace_weight_latency", test_trace_weight_latency, 600000},
    {"trace_weighted_shares", test_trace_weighted_shares, 800000},
    {"trace_instance_strap", test_trace_instance_strap, 200000},
    {"trace_dim_limits", test_trace_dim_limits, 200000},
    {"acc_weighted_shares", test_acc_weighted_shares, 1200000},
    {"acc_beat_shares", test_acc_beat_shares, 500000},
    {"acc_passed_over", test_acc_passed_over, 600000},
    {"acc_claim_bound", test_acc_claim_bound, 1500000},
    {"acc_equal_shares", test_acc_equal_shares, 600000},
    {"race_disable_waiters", test_race_disable_waiters, 600000},
    {"race_long_row_share", test_race_long_row_share, 1500000},
    {"race_reset_done_access", test_race_reset_done_access, 1500000},
    {"race_second_fault_pairs", test_race_second_fault_pairs, 4000000},
    {"race_second_fault_sweep", test_race_second_fault_sweep, 2000000},
    {"race_disable_desc_read", test_race_disable_desc_read, 2000000},
    {"race_quiesce_desc_read", test_race_quiesce_desc_read, 2000000},
    {"race_reset_doorbell", test_race_reset_doorbell, 600000},
    {"race_reset_enable", test_race_reset_enable, 600000},
    {"weighted_shares_bags", test_weighted_shares_bags, 2000000},
    {"target2_short_bags", test_target2_short_bags, 1000000},
    {"target2_short_bags_fp32", test_target2_short_bags_fp32, 1000000},
    {"weighted_short_bags", test_weighted_short_bags, 800000},
    {"target2_short_bags_weighted", test_target2_short_bags_weighted, 1000000},
    {"slot_share_fast_queue", test_slot_share_fast_queue, 1000000},
    {"slot_share_fast_pair", test_slot_share_fast_pair, 1000000},
    {"slot_share_progress", test_slot_share_progress, 800000},
    {"slot_share_progress_changes", test_slot_share_progress_changes, 800000},
    {"race_cap_floor_done", test_race_cap_floor_done, 1000000},
    {"race_cap_floor_running", test_race_cap_floor_running, 1200000},
    {"race_reset_drain_bound", test_race_reset_drain_bound, 4000000},
    {"race_release_sweep", test_race_release_sweep, 4000000},
    {"race_reset_release_sweep", test_race_reset_release_sweep, 4000000},
    {"gap_credit_bursts", test_gap_credit_bursts, 600000},
    {"gap_credit_latency", test_gap_credit_latency, 600000},
    {"gap_credit_restart", test_gap_credit_restart, 1500000},
    {"gap_credit_weight_cut", test_gap_credit_weight_cut, 800000},
    {"gap_credit_shares", test_gap_credit_shares, 600000},
};

uint64_t seed_of(const std::string& name) {
  uint64_t seed = 1469598103934665603ull;
  for (char c : name) seed = (seed ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  return seed;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("usage: %s TEST [+verilator+...]\n", argv[0]);
    for (const TestEntry& entry : kTests) std::printf("  %s\n", entry.name);
    return 2;
  }
  std::string wanted = argv[1];
  std::string label = std::string(HGM_CONFIG_PREFIX) + wanted;
  // Random tests take their seed from the name, so random_s<N> and random_stall_s<N> run for any N
  auto matches = [&](const std::string& name) {
    size_t digits = name.size() - 3;
    if (name.compare(digits, 3, "<N>") != 0) return wanted == name;
    return wanted.size() > digits && wanted.compare(0, digits, name, 0, digits) == 0 &&
           wanted.find_first_not_of("0123456789", digits) == std::string::npos;
  };
  for (const TestEntry& entry : kTests) {
    if (!matches(entry.name)) continue;
    std::printf("[%s] starting, %u queues, %u return slots, seed %#" PRIx64 "\n", label.c_str(), HGM_NUM_QUEUES,
                HGM_RB_SLOTS, seed_of(label));
    std::fflush(stdout);
    try {
      Harness harness(label, seed_of(label), argc, argv);
      harness.cycle_limit = entry.cycle_limit;
      entry.run(harness);
      if (harness.assertion_failures()) {
        std::printf("FAIL: %s %" PRIu64 " assertion failures\n", label.c_str(), harness.assertion_failures());
        return 1;
      }
      std::printf("[%s] %" PRIu64 " cycles, %s\n", label.c_str(), harness.cycle, harness.latency_summary().c_str());
    } catch (const TestFailure& failure) {
      std::printf("FAIL: %s %s\n", label.c_str(), failure.what());
      return 1;
    }
    std::printf("PASS: %s\n", label.c_str());
    return 0;
  }
  std::printf("FAIL: %s no such test\n", label.c_str());
  return 2;
}
