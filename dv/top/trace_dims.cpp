// Table dimension limits

#include <cinttypes>

#include "harness.h"
#include "test_common.h"

namespace {

uint64_t add_checked(Harness& h, unsigned window, uint16_t tag, uint8_t code) {
  CsrSpec spec = csr(3, 1, 4, tag);
  spec.window = window;
  uint64_t id = h.add_job(0, h.make_descriptor(0, spec));
  const Job& job = h.job(id);
  if (job.prediction.faulted != (code != 0) || (code != 0 && job.prediction.fault_code != code)) {
    h.fail(format("test error: the model predicts fault %#x for window %u", job.prediction.fault_code, window));
  }
  return id;
}

}  // namespace

// Valid windows at dim 4 and 1,024 run, and valid windows outside that range fail with DESC_WINDOW
void test_trace_dim_limits(Harness& h) {
  fast_memory(h);
  uint64_t wide = h.make_table(0, 0, table(32, 1024, HGM_FMT_FP32, Values::kNormal, 0));
  h.make_table(0, 1, table(32, 4, HGM_FMT_BF16, Values::kNormal, 0));
  const hgm_model::Window& base = h.queue(0).windows[0];

  struct Round {
    uint32_t low_dim, low_fmt, high_dim, high_fmt;
  } rounds[] = {{3, HGM_FMT_FP32, 1025, HGM_FMT_BF16}, {0, HGM_FMT_INT8, 2047, HGM_FMT_FP16}};
  uint16_t tag = 1;
  bool first = true;
  for (const Round& round : rounds) {
    // Set windows 2 and 3 just outside the range, over the rows of window 0
    if (!first) {
      h.enable_queue(0, false);
      h.wait_state(0, HGM_QSTATE_DISABLED);
    }
    h.set_window(0, 2, hgm_model::Window{wide, base.rows, base.stride, round.low_dim, round.low_fmt, true});
    h.set_window(0, 3, hgm_model::Window{wide, base.rows, base.stride, round.high_dim, round.high_fmt, true});
    if (first) {
      h.configure_queue(0, 4);
    } else {
      h.enable_queue(0, true);
    }
    first = false;

    // Alternate good jobs at the limits with jobs on the windows outside them
    for (unsigned bad_window : {2u, 3u}) {
      const hgm_model::Window& window = h.queue(0).windows[bad_window];
      h.add_job(0, h.make_descriptor(0, csr(2, 1, 5, tag++)));
      uint64_t bad = add_checked(h, bad_window, tag++, HGM_FAULT_DESC_WINDOW);
      uint64_t after = add_checked(h, 1, tag++, 0);
      h.ring_doorbell(0);
      h.note(format("window %u: valid, dim %u, format %u; expecting DESC_WINDOW", bad_window, window.dim, window.fmt));
      const Job& job = expect_fault(h, 0, bad, HGM_FAULT_DESC_WINDOW);
      if (job.fault_row != 0 || job.fault_nnz != 0) h.fail("DESC_WINDOW record with a row or nonzero");
      if (h.job(after).done) h.fail("the job after the faulting descriptor ran before resume");
      h.resume(0);
      h.wait_done(0);
    }
  }
  h.note("dim 4 and 1,024 ran; dim 0, 3, 1,025 and 2,047 were refused");
  h.check_counters(0);
}
