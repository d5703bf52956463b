// Requests that meet a queue reset's end or a quiesce

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

using hgm_model::Descriptor;

bool reset_done(Harness& h, unsigned q) {
  return (h.read_reg(HGM_Q(q, HGM_Q_INT_STATUS)) & HGM_INT_RESET_DONE) != 0;
}

void wait_reset_done(Harness& h, unsigned q) {
  uint64_t start = h.cycle;
  while (!reset_done(h, q)) {
    if (h.cycle - start > 50000) h.fail(format("queue %u reset did not finish", q));
  }
}

}  // namespace

// Doorbell and RW* writes swept across the end of a queue reset, and a doorbell next to the RESET write
void test_race_reset_end(Harness& h) {
  const uint64_t lead = 150;
  fixed_memory(h, 240, 30);
  h.mem_port->config().read_latency_min = h.mem_port->config().read_latency_max = 30;
  h.set_register_random(false);
  h.make_table(0, 0, table(64, 64, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), 0);
  const uint32_t rows_reg = HGM_Q(0, HGM_Q_WINDOW(3, HGM_W_ROWS));
  const Descriptor desc = h.make_descriptor(0, csr(6, 3, 3, 1));

  // Reset the queue with the job's gather beats in flight
  auto start_reset = [&] {
    h.add_job(0, desc);
    h.ring_doorbell(0);
    h.run(lead);
    h.queue(0).faulted = true;
    h.write_reg(HGM_Q(0, HGM_Q_CTRL), HGM_Q_CTRL_RESET);
  };

  // Check the reset state, then run the job from index 0, rung by the doorbell that was taken or by a new one
  auto finish = [&](bool doorbell_taken) {
    wait_reset_done(h, 0);
    h.expect_reg(HGM_Q(0, HGM_Q_STATE), HGM_QSTATE_DISABLED, HGM_Q_STATE_MASK, "state after the reset");
    h.expect_reg(HGM_Q(0, HGM_Q_HEAD), 0, 0xFFFF, "HEAD after the reset");
    h.expect_reg(HGM_Q(0, HGM_Q_FETCH), 0, 0xFFFF, "FETCH after the reset");
    h.drop_jobs(0);
    h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), 0xF);
    h.add_job(0, desc);
    if (!doorbell_taken) h.ring_doorbell(0);
    h.enable_queue(0, true);
    h.wait_done(0, true, 40000);
  };

  // Time one drain, from the RESET write's response to the first read that sees RESET_DONE
  start_reset();
  uint64_t written = h.cycle;
  wait_reset_done(h, 0);
  const uint64_t drain = h.cycle - written;
  finish(false);
  h.note(format("a reset with gather beats in flight reads RESET_DONE %" PRIu64 " cycles after its write", drain));
  const uint64_t first = drain > 24 ? drain - 24 : 0;

  // Sweep a doorbell across the end
  unsigned lost = 0, taken = 0;
  for (uint64_t delay = first; delay < drain + 6; ++delay) {
    start_reset();
    h.run(delay);
    h.write_reg(HGM_Q(0, HGM_Q_DOORBELL), 1);
    wait_reset_done(h, 0);
    uint32_t doorbell = h.read_reg(HGM_Q(0, HGM_Q_DOORBELL)) & 0xFFFF;
    uint32_t status = h.read_reg(HGM_Q(0, HGM_Q_INT_STATUS));
    if (doorbell > 1) h.fail(format("DOORBELL reads %u after a doorbell of 1 at the reset's end", doorbell));
    if (status & HGM_INT_DOORBELL) {
      h.fail(format("doorbell %" PRIu64 " cycles after RESET set INT_STATUS.DOORBELL (DOORBELL reads %u)", delay,
                    doorbell));
    }
    ++(doorbell == 1 ? taken : lost);
    finish(doorbell == 1);
  }
  h.note(format("doorbell swept across the reset's end: %u lost, %u taken", lost, taken));

  // Sweep an RW* write across the end
  unsigned refused = 0, accepted = 0;
  for (uint64_t delay = first; delay < drain + 6; ++delay) {
    uint32_t before = h.read_reg(rows_reg);
    uint32_t value = before + 1;
    start_reset();
    h.run(delay);
    uint32_t resp = h.write_reg(rows_reg, value);
    wait_reset_done(h, 0);
    uint32_t now = h.read_reg(rows_reg);
    bool consistent = (resp == kRespOkay && now == value) || (resp == kRespSlverr && now == before);
    if (!consistent) {
      h.fail(format("W_ROWS write %" PRIu64 " cycles after RESET answered %u and reads %u, before %u, written %u",
                    delay, resp, now, before, value));
    }
    ++(resp == kRespOkay ? accepted : refused);
    finish(false);
  }
  h.note(format("RW* write swept across the reset's end: %u refused, %u taken", refused, accepted));
  if (lost == 0 || taken == 0 || refused == 0 || accepted == 0) h.fail("the sweeps did not cross the reset's end");

  // Post a doorbell and RESET together, in both orders
  for (unsigned step = 0; step < 8; ++step) {
    uint64_t id = h.add_job(0, desc);
    h.queue(0).faulted = true;
    uint64_t records = h.records_seen();
    std::vector<RegAccess> batch = {RegAccess{true, HGM_Q(0, HGM_Q_DOORBELL), h.queue(0).tail, 0xF, 0},
                                    RegAccess{true, HGM_Q(0, HGM_Q_CTRL), HGM_Q_CTRL_RESET, 0xF, 0}};
    if (step % 2 == 1) std::swap(batch[0], batch[1]);
    h.run(step * 3);
    h.register_batch(batch);
    wait_reset_done(h, 0);
    h.expect_reg(HGM_Q(0, HGM_Q_DOORBELL), 0, 0xFFFF, "DOORBELL after a doorbell posted with RESET");
    if (h.records_seen() != records || h.job(id).done) h.fail("a job rung next to RESET wrote its record");
    finish(false);
  }
  h.check_counters(0);
}

// QUIESCE set against descriptor reads in flight
void test_race_quiesce_fetch(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(100, 32, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  QueueSoft& soft = h.queue(0);
  uint16_t tag = 1;
  std::map<uint32_t, unsigned> left;
  for (unsigned step = 0; step < 64; ++step) {
    for (int j = 0; j < 6; ++j) h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, tag++)));

    // Post QUIESCE with the doorbell, or some way into the first jobs
    unsigned delay = step < 4 ? 0 : 16 * (step - 4);
    if (step < 4) {
      std::vector<RegAccess> batch = {RegAccess{true, HGM_Q(0, HGM_Q_DOORBELL), soft.tail, 0xF, 0},
                                      RegAccess{true, HGM_CTRL, HGM_CTRL_QUIESCE, 0xF, 0}};
      h.run(step);
      h.register_batch(batch);
      for (auto& entry : soft.outstanding) h.job(entry.second).submitted = true;
    } else {
      h.ring_doorbell(0);
      h.run(delay);
      h.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);
    }
    uint64_t start = h.cycle;
    while (!(h.read_reg(HGM_STATUS) & HGM_STATUS_QUIESCED)) {
      if (h.cycle - start > 20000) h.fail("QUIESCED never set");
    }

    // Every descriptor counted by FETCH has its record
    uint32_t fetch = h.read_reg(HGM_Q(0, HGM_Q_FETCH)) & 0xFFFF;
    uint32_t head = h.read_reg(HGM_Q(0, HGM_Q_HEAD)) & 0xFFFF;
    h.run(8);
    if (fetch != head || soft.head != head) {
      h.fail(format("QUIESCE %u cycles after the doorbell: FETCH %u, HEAD %u, %u records seen once QUIESCED", delay,
                    fetch, head, soft.head));
    }

    // Nothing is fetched until QUIESCE is cleared
    uint64_t records = h.records_seen();
    h.run(600);
    if (h.records_seen() != records) h.fail("a record was written while QUIESCED");
    h.expect_reg(HGM_Q(0, HGM_Q_FETCH), fetch, 0xFFFF, "FETCH while quiesced");
    h.expect_reg(HGM_STATUS, HGM_STATUS_QUIESCED | HGM_STATUS_IDLE, 0x3, "STATUS while quiesced");
    h.expect_reg(HGM_Q(0, HGM_Q_STATE), HGM_QSTATE_ACTIVE, HGM_Q_STATE_MASK, "state while quiesced");
    ++left[static_cast<uint16_t>(soft.tail - fetch)];
    h.write_reg(HGM_CTRL, 0);
    h.wait_done(0);
  }
  std::string counts;
  for (const auto& entry : left) counts += format(" %u left %u times;", entry.first, entry.second);
  h.note("descriptors left unfetched once QUIESCED:" + counts);
  if (left.size() < 3) h.fail("QUIESCE never met the fetch at different points");
  h.check_counters(0);
}

// Queue resets swept in single cycles across the fault of a bad descriptor, whose record B comes late
void test_race_reset_fault(Harness& h) {
  fixed_memory(h, 40, 200);
  h.set_register_random(false);
  h.make_table(0, 0, table(64, 32, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), 0);
  uint16_t tag = 1;
  unsigned with_record = 0, without_record = 0;

  for (uint64_t delay = 0; delay < 90; ++delay) {
    uint32_t before[4] = {h.read_reg(HGM_Q(0, HGM_Q_FAULT_CODE)), h.read_reg(HGM_Q(0, HGM_Q_FAULT_ROW)),
                          h.read_reg(HGM_Q(0, HGM_Q_FAULT_NNZ)), h.read_reg(HGM_Q(0, HGM_Q_CNT_FAULTS))};
    Descriptor desc = h.make_descriptor(0, csr(2, 1, 2, tag++));
    desc.control |= HGM_DESC_MODE_MASK;
    uint64_t id = h.add_job(0, desc);
    h.ring_doorbell(0);
    h.run(delay);
    h.queue(0).faulted = true;
    h.write_reg(HGM_Q(0, HGM_Q_CTRL), HGM_Q_CTRL_RESET);
    wait_reset_done(h, 0);

    // A record that was handed over is written before RESET_DONE, and only then loads the fault registers
    const Job& job = h.job(id);
    bool recorded = job.done;
    if (recorded && (!job.faulted || job.code != HGM_FAULT_DESC_MODE)) h.fail("the record is not DESC_MODE");
    uint32_t expected[4] = {before[0], before[1], before[2], before[3]};
    if (recorded) {
      expected[0] = job.code | (static_cast<uint32_t>(job.index) << 16);
      expected[1] = job.fault_row;
      expected[2] = job.fault_nnz;
      expected[3] = before[3] + 1;
    }
    h.expect_reg(HGM_Q(0, HGM_Q_FAULT_CODE), expected[0], ~0u, "FAULT_CODE after the reset");
    h.expect_reg(HGM_Q(0, HGM_Q_FAULT_ROW), expected[1], ~0u, "FAULT_ROW after the reset");
    h.expect_reg(HGM_Q(0, HGM_Q_FAULT_NNZ), expected[2], ~0u, "FAULT_NNZ after the reset");
    h.expect_reg(HGM_Q(0, HGM_Q_CNT_FAULTS), expected[3], ~0u, "CNT_FAULTS after the reset");
    h.expect_reg(HGM_Q(0, HGM_Q_INT_STATUS), recorded ? HGM_INT_FAULT : 0, HGM_INT_FAULT,
                 "INT_STATUS.FAULT after the reset");
    ++(recorded ? with_record : without_record);

    // Run a good job after the reset
    h.finish_queue_reset(0);
    h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), 0xF);
    h.enable_queue(0, true);
    h.submit(0, csr(2, 1, 2, tag++));
    h.wait_done(0);
  }
  h.note(format("resets swept across a bad descriptor: %u with the fault record, %u without", with_record,
                without_record));
  if (with_record == 0 || without_record == 0) h.fail("the sweep did not cross the fault");
  h.check_counters(0);
}

// Caps lowered in single cycles across the validation of a descriptor whose largest request needs them
void test_race_cap_dispatch(Harness& h) {
  fixed_memory(h, 40, 20);
  h.set_register_random(false);
  h.make_table(0, 0, table(64, 256, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  h.write_reg(HGM_Q(0, HGM_Q_INT_ENABLE), 0);
  struct Cut {
    uint32_t reg;
    uint32_t value;
    const char* name;
  } cuts[] = {{HGM_Q_CAP_BEATS, 8, "CAP_BEATS"}, {HGM_Q_CAP_SLOTS, 8, "CAP_SLOTS"}, {HGM_Q_CAP_ACC, 4, "CAP_ACC"},
              {HGM_Q_CAP_CHUNKS, 1, "CAP_CHUNKS"}};
  uint16_t tag = 1;
  for (const Cut& cut : cuts) {
    unsigned ran = 0, refused = 0;
    for (uint64_t delay = 30; delay < 72; ++delay) {
      uint64_t id = h.add_job(0, h.make_descriptor(0, csr(2, 1, 2, tag++)));
      h.job(id).allowed_codes = {HGM_FAULT_DESC_CAP};
      h.job(id).may_succeed = true;
      h.ring_doorbell(0);
      h.run(delay);
      h.write_reg(HGM_Q(0, cut.reg), cut.value);

      // The job either runs under its own largest request or is refused with DESC_CAP
      h.wait_until([&] { return h.job(id).done; }, 40000, "the job's record");
      const Job& job = h.job(id);
      if (job.faulted) {
        expect_fault(h, 0, id, HGM_FAULT_DESC_CAP);
        ++refused;
      } else {
        ++ran;
      }
      h.write_reg(HGM_Q(0, cut.reg), 0xFFFF);
      if (job.faulted) h.resume(0);
      h.wait_done(0);
    }
    h.note(format("%s cut across the descriptor's validation: %u jobs ran, %u refused with DESC_CAP", cut.name, ran,
                  refused));
    if (ran == 0 || refused == 0) h.fail(format("the %s sweep did not cross the validation", cut.name));
  }
  h.check_counters(0);
}
