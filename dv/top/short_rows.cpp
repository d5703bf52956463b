// Output write rate of short rows

#include <cinttypes>
#include <string>

#include "harness.h"
#include "test_common.h"

namespace {

constexpr unsigned kQueues = HGM_NUM_QUEUES < 8 ? HGM_NUM_QUEUES : 8;
constexpr unsigned kJobsPerQueue = 3;
constexpr uint32_t kJobRows = 16;
constexpr uint32_t kDim = 256;

struct RowShape {
  uint32_t nnz;
  bool out_bf16;
};

}  // namespace

// Queues of dimension-256 rows with one to three nonzeros, and FP32 output as a reference. Every output is checked
// against the model and the write rate is printed, which has no target. Output rows start on a 4 KB boundary, so
// each row is one burst of 16 (BF16) or 32 (FP32) beats and the rate is read from the AW count
void test_bf16_short_rows(Harness& h) {
  h.log_records = false;
  target_memory(h);
  for (unsigned q = 0; q < kQueues; ++q) {
    h.make_table(q, 0, table(1024, kDim, HGM_FMT_BF16, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 3);
  }
  const RowShape shapes[] = {{1, true}, {2, true}, {3, true}, {1, false}};
  uint16_t tag = 0;
  for (const RowShape& shape : shapes) {
    // Submit every job at once
    for (unsigned q = 0; q < kQueues; ++q) {
      for (unsigned j = 0; j < kJobsPerQueue; ++j) {
        CsrSpec spec = csr(kJobRows, shape.nnz, shape.nnz, tag++);
        spec.out_bf16 = shape.out_bf16;
        spec.mode = j == 1 ? HGM_MODE_MEAN : HGM_MODE_SUM;
        hgm_model::Descriptor desc = h.make_descriptor(q, spec);
        desc.out_addr &= ~63ull;
        h.add_job(q, desc);
      }
      h.ring_doorbell(q);
    }

    // Time the middle three quarters of the row bursts, with the one-beat record bursts taken out
    const uint64_t total = kQueues * kJobsPerQueue * kJobRows;
    const uint64_t low = total / 8, high = total * 7 / 8;
    uint64_t bursts = h.mem_port->write_bursts(), records = h.records_seen();
    uint64_t low_cycle = 0, high_cycle = 0;
    while (high_cycle == 0) {
      h.tick();
      uint64_t rows = (h.mem_port->write_bursts() - bursts) - (h.records_seen() - records);
      if (low_cycle == 0 && rows >= low) low_cycle = h.cycle;
      if (rows >= high) high_cycle = h.cycle;
      if (h.cycle > h.cycle_limit - 1000) h.fail("output rows stopped before the measurement ended");
    }
    h.wait_done();

    double cycles = static_cast<double>(high_cycle - low_cycle);
    double rows_per_cycle = (high - low) / cycles;
    uint32_t beats = kDim * (shape.out_bf16 ? 2 : 4) / 32;
    if (cycles <= 0) h.fail("no measurement window");
    h.note(format("%s output, %u nonzero%s a row: %" PRIu64 " rows in %.0f cycles, %.1f cycles a row, %.3f write "
                  "beats per cycle, %.2f elements per cycle (port rate %u)",
                  shape.out_bf16 ? "BF16" : "FP32", shape.nnz, shape.nnz == 1 ? "" : "s", high - low, cycles,
                  1.0 / rows_per_cycle, rows_per_cycle * beats, rows_per_cycle * kDim, shape.out_bf16 ? 16u : 8u));
  }
  for (unsigned q = 0; q < kQueues; ++q) h.check_counters(q);
}
