// Shared helpers of the top-level tests

#ifndef HGM_TEST_COMMON_H
#define HGM_TEST_COMMON_H

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <string>

#include "harness.h"

inline std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
inline std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

inline unsigned queues() { return HGM_NUM_QUEUES; }

// Wait for the queue to fault, check the fault registers against the record, resume
inline const Job& expect_fault(Harness& h, unsigned q, uint64_t id, uint8_t code) {
  h.wait_until([&] { return h.job(id).done; }, 200000, "fault record of queue " + std::to_string(q));
  const Job& job = h.job(id);
  if (!job.faulted || (code != 0 && job.code != code)) {
    h.fail(format("queue %u index %u: expected fault %#x, record code %#x", q, job.index, code, job.code));
  }
  h.wait_state(q, HGM_QSTATE_FAULTED);
  h.expect_reg(HGM_Q(q, HGM_Q_FAULT_CODE), job.code | (static_cast<uint32_t>(job.index) << 16), ~0u, "FAULT_CODE");
  h.expect_reg(HGM_Q(q, HGM_Q_FAULT_ROW), job.fault_row, ~0u, "FAULT_ROW");
  h.expect_reg(HGM_Q(q, HGM_Q_FAULT_NNZ), job.fault_nnz, ~0u, "FAULT_NNZ");
  h.expect_reg(HGM_Q(q, HGM_Q_INT_STATUS), HGM_INT_FAULT, HGM_INT_FAULT, "INT_STATUS.FAULT");
  h.expect_reg(HGM_Q(q, HGM_Q_HEAD), static_cast<uint16_t>(job.index + 1), 0xFFFF, "HEAD after a fault");
  return job;
}

inline void report_abort(Harness& h, unsigned q, uint64_t limit) {
  const auto& cycles = h.queue(q).abort_cycles;
  if (cycles.empty()) h.fail("no abort time was measured");
  uint64_t worst = *std::max_element(cycles.begin(), cycles.end());
  h.note(format("abort time: %zu aborts, worst %" PRIu64 " cycles from the last gather beat to the record B", cycles.size(),
                worst));
  if (worst > limit) h.fail(format("abort took %" PRIu64 " cycles, limit %" PRIu64, worst, limit));
}

// Memory timing profiles
inline void target_memory(Harness& h) {
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.read_latency_min = 192;
    c.read_latency_max = 384;
    c.write_latency_min = 192;
    c.write_latency_max = 384;
    c.ar_ready = c.aw_ready = c.w_ready = 1.0;
    c.r_gap = 0.0;
    c.b_gap = 0.0;
    c.interleave = 0.5;
  }
}

inline void stress_memory(Harness& h) {
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.read_latency_min = 4;
    c.read_latency_max = 900;
    c.write_latency_min = 2;
    c.write_latency_max = 600;
    c.ar_ready = c.aw_ready = c.w_ready = 0.4;
    c.r_gap = 0.3;
    c.b_gap = 0.4;
    c.interleave = 0.8;
  }
}

inline void fast_memory(Harness& h) {
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.read_latency_min = 10;
    c.read_latency_max = 60;
    c.write_latency_min = 5;
    c.write_latency_max = 40;
  }
}

// Fixed latencies and no gaps on both ports, so a step repeated from the same state keeps its timing
inline void fixed_memory(Harness& h, unsigned read_latency, unsigned write_latency) {
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.read_latency_min = c.read_latency_max = read_latency;
    c.write_latency_min = c.write_latency_max = write_latency;
    c.ar_ready = c.aw_ready = c.w_ready = 1.0;
    c.r_gap = 0.0;
    c.b_gap = 0.0;
    c.interleave = 0.0;
  }
}

inline TableSpec table(uint32_t rows, uint32_t dim, uint32_t fmt, Values values = Values::kNormal, int owner = -1) {
  TableSpec spec;
  spec.rows = rows;
  spec.dim = dim;
  spec.fmt = fmt;
  spec.values = values;
  spec.owner = owner;
  return spec;
}

inline CsrSpec csr(uint32_t rows, uint32_t nnz_min, uint32_t nnz_max, uint16_t tag) {
  CsrSpec spec;
  spec.rows = rows;
  spec.nnz_min = nnz_min;
  spec.nnz_max = nnz_max;
  spec.tag = tag;
  return spec;
}

// Add jobs from make until the queue holds depth of them, with one doorbell for the batch
inline void top_up_queue(Harness& h, unsigned q, unsigned depth, const std::function<CsrSpec()>& make) {
  QueueSoft& soft = h.queue(q);
  bool added = false;
  while (static_cast<uint16_t>(soft.tail - soft.head) < depth) {
    h.add_job(q, h.make_descriptor(q, make()));
    added = true;
  }
  if (added) h.ring_doorbell(q);
}

// Tests defined outside tests.cpp
void test_random(Harness& h);
void test_random_stall(Harness& h);
void test_index_wrap(Harness& h);
void test_write_stall(Harness& h);
void test_write_fault_isolation(Harness& h);
void test_quiesce_abort(Harness& h);
void test_cap_mix(Harness& h);
void test_reset_storm(Harness& h);
void test_util_sweep_short(Harness& h);
void test_util_sweep_wide(Harness& h);
void test_desc_checks(Harness& h);
void test_desc_limits(Harness& h);
void test_older_fault(Harness& h);
void test_older_gather_fault(Harness& h);
void test_reset_abort(Harness& h);
void test_weight_zero(Harness& h);
void test_three_slices(Harness& h);
void test_stray_ids(Harness& h);
void test_stall_bursts(Harness& h);
void test_register_stalls(Harness& h);
void test_register_overlap(Harness& h);
void test_register_held_b(Harness& h);
void test_fault_count(Harness& h);
void test_reset_traffic(Harness& h);
void test_bf16_short_rows(Harness& h);
void test_held_ar_abort(Harness& h);
void test_decerr_reuse(Harness& h);
void test_repeat_faults(Harness& h);
void test_race_doorbell_wrap(Harness& h);
void test_race_output_overlap(Harness& h);
void test_race_cap_grant(Harness& h);
void test_race_reset_record(Harness& h);
void test_race_fault_write(Harness& h);
void test_race_quiesce_abort(Harness& h);
void test_race_reset_ports(Harness& h);
void test_race_register_pairs(Harness& h);
void test_race_several_faults(Harness& h);
void test_race_disable_fetch(Harness& h);
void test_race_reset_end(Harness& h);
void test_race_quiesce_fetch(Harness& h);
void test_race_weight_acc(Harness& h);
void test_race_weight_chunks(Harness& h);
void test_race_cap_chunks_held(Harness& h);
void test_race_reset_fault(Harness& h);
void test_race_cap_dispatch(Harness& h);
void test_race_int_enable_fault(Harness& h);
void test_race_cap_acc(Harness& h);
void test_stream_lag(Harness& h);
void test_stream_lag_faults(Harness& h);
void test_stream_lag_reset(Harness& h);
void test_stream_short_churn(Harness& h);
void test_acc_weighted_shares(Harness& h);
void test_acc_beat_shares(Harness& h);
void test_acc_passed_over(Harness& h);
void test_acc_claim_bound(Harness& h);
void test_acc_equal_shares(Harness& h);
void test_weighted_shares_bags(Harness& h);
void test_target2_short_bags(Harness& h);
void test_target2_short_bags_fp32(Harness& h);
void test_weighted_short_bags(Harness& h);
void test_target2_short_bags_weighted(Harness& h);
void test_slot_share_fast_queue(Harness& h);
void test_slot_share_fast_pair(Harness& h);
void test_slot_share_progress(Harness& h);
void test_slot_share_progress_changes(Harness& h);
void test_race_cap_floor_done(Harness& h);
void test_race_cap_floor_running(Harness& h);
void test_gap_credit_bursts(Harness& h);
void test_gap_credit_latency(Harness& h);
void test_gap_credit_restart(Harness& h);
void test_gap_credit_weight_cut(Harness& h);
void test_gap_credit_shares(Harness& h);

#endif
