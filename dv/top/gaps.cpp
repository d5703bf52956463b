// Descriptor index wrap and write-channel stall tests

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

void quick_memory(Harness& h) {
  for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
    PortConfig& c = port->config();
    c.read_latency_min = 1;
    c.read_latency_max = 8;
    c.write_latency_min = 1;
    c.write_latency_max = 8;
    c.ar_ready = c.aw_ready = c.w_ready = 1.0;
    c.r_gap = 0.0;
    c.b_gap = 0.0;
  }
}

// Fill a job's output rows with fresh noise so a reused template is checked again
void renoise_output(Harness& h, const hgm_model::Descriptor& desc, uint32_t row_bytes) {
  if (desc.rows == 0) return;
  uint64_t bytes = static_cast<uint64_t>(desc.rows - 1) * desc.out_stride + row_bytes;
  for (uint64_t i = 0; i < bytes; ++i) h.memory.write8(desc.out_addr + i, static_cast<uint8_t>(h.rng()));
}

}  // namespace

// More than 65,536 descriptors through one queue, so every 16-bit index wraps
void test_index_wrap(Harness& h) {
  constexpr unsigned kRingLog = 8;
  constexpr unsigned kTemplates = 512;
  constexpr uint64_t kJobs = 66000;
  quick_memory(h);
  h.log_records = false;
  h.make_table(0, 0, table(64, 4, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, kRingLog);

  // Mostly zero-row jobs, every eighth one with a row or two
  struct Template {
    hgm_model::Descriptor desc;
    uint32_t row_bytes;
  };
  std::vector<Template> templates;
  for (unsigned i = 0; i < kTemplates; ++i) {
    CsrSpec spec = csr(i % 8 == 0 ? 1 + h.rng() % 2 : 0, 1, 2, 0);
    spec.mode = h.rng() % 3;
    spec.out_bf16 = h.rng() % 2;
    templates.push_back({h.make_descriptor(0, spec), 4u * (spec.out_bf16 ? 2 : 4)});
  }
  h.note(format("%u job templates; submitting %" PRIu64 " jobs through a %u-entry ring", kTemplates, kJobs,
                1u << kRingLog));

  QueueSoft& soft = h.queue(0);
  uint64_t submitted = 0;
  uint64_t start = h.cycle;
  bool overflow_checked = false;
  bool wrap_checked = false;
  while (submitted < kJobs || !h.all_done(0)) {
    // Just below the wrap, drain the ring so HEAD stays put, then a doorbell one past the ring, whose value
    // wraps past 65,535, must be dropped
    if (!overflow_checked && soft.tail >= 0xFFE0) {
      h.wait_done(0);
      uint32_t head = h.read_reg(HGM_Q(0, HGM_Q_HEAD)) & 0xFFFF;
      uint32_t beyond = (head + (1u << kRingLog) + 1) & 0xFFFF;
      h.write_reg(HGM_Q(0, HGM_Q_DOORBELL), beyond);
      h.expect_reg(HGM_Q(0, HGM_Q_DOORBELL), soft.tail, 0xFFFF, "DOORBELL after a dropped write across the wrap");
      h.expect_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_DOORBELL, HGM_INT_DOORBELL, "INT_STATUS.DOORBELL");
      h.write_reg(HGM_Q(0, HGM_Q_INT_STATUS), HGM_INT_DOORBELL);
      h.note(format("head and tail at %u; doorbell %u dropped", head, beyond));
      overflow_checked = true;
    }

    unsigned room = h.ring_room(0);
    unsigned count = static_cast<unsigned>(std::min<uint64_t>(std::min(room, 64u), kJobs - submitted));

    // Near the wrap, hold the doorbell until one write can carry the tail past 65,536 to a nonzero value
    if (soft.tail >= 0xFFE0 && soft.tail + count <= 0x10000) count = 0;
    for (unsigned i = 0; i < count; ++i) {
      Template& entry = templates[submitted % kTemplates];
      hgm_model::Descriptor desc = entry.desc;
      desc.control = (desc.control & 0xFFFFu) | (static_cast<uint32_t>(soft.tail) << HGM_DESC_TAG_SHIFT);
      renoise_output(h, desc, entry.row_bytes);
      h.add_job(0, desc);
      ++submitted;
    }
    if (count) h.ring_doorbell(0);

    // Across the wrap, the same tail again changes nothing
    if (!wrap_checked && soft.tail < 0x100 && submitted > 0x10000) {
      h.write_reg(HGM_Q(0, HGM_Q_DOORBELL), soft.tail);
      h.expect_reg(HGM_Q(0, HGM_Q_DOORBELL), soft.tail, 0xFFFF, "DOORBELL after the same tail again");
      h.note(format("tail wrapped to %u; rewrite checked", soft.tail));
      wrap_checked = true;
    }
    if (submitted % 8192 < count) {
      h.note(format("%" PRIu64 " jobs submitted, %" PRIu64 " records, tail %u head %u", submitted, h.records_seen(),
                    soft.tail, soft.head));
    }
    h.run(64);
  }
  if (!overflow_checked) h.fail("the doorbell overflow below the wrap was never checked");
  if (!wrap_checked) h.fail("the tail never wrapped");
  h.wait_done(0);
  h.expect_reg(HGM_Q(0, HGM_Q_FETCH), soft.tail, 0xFFFF, "FETCH after the wrap");
  h.expect_reg(HGM_Q(0, HGM_Q_DOORBELL), soft.tail, 0xFFFF, "DOORBELL after the wrap");
  h.check_counters(0);
  h.note(format("%" PRIu64 " jobs in %" PRIu64 " cycles, %.1f cycles a job", submitted, h.cycle - start,
                static_cast<double>(h.cycle - start) / submitted));
}

// Output writes held back until the gather port stops, first on one-beat rows, which hold every tag, then on
// five-beat rows, which hold every return slot
void test_write_stall(Harness& h) {
  target_memory(h);
  h.log_records = false;
  struct Shape {
    uint32_t fmt, dim, offset;
  } shapes[4] = {{HGM_FMT_BF16, 32, 0}, {HGM_FMT_FP32, 16, 0}, {HGM_FMT_INT8, 56, 0}, {HGM_FMT_BF16, 160, 36}};
  for (unsigned w = 0; w < 4; ++w) {
    TableSpec spec = table(1024, shapes[w].dim, shapes[w].fmt, Values::kNormal, 0);
    spec.offset = shapes[w].offset;
    h.make_table(0, w, spec);
  }
  h.configure_queue(0, 6);

  struct Stall {
    bool wide_rows;
    bool hold_aw;
    uint64_t extra;
  } stalls[4] = {{false, true, 6000}, {false, false, 3000}, {true, true, 4000}, {false, true, 300}};
  PortConfig& mem = h.mem_port->config();
  for (const Stall& stall : stalls) {
    auto fill = [&] {
      QueueSoft& soft = h.queue(0);
      bool added = false;
      while (static_cast<uint16_t>(soft.tail - soft.head) < HGM_NUM_TAGS / 3) {
        CsrSpec spec = csr(12, 8, 40, static_cast<uint16_t>(soft.tail));
        spec.window = stall.wide_rows ? 3 : h.rng() % 3;
        spec.mode = h.rng() % 3;
        spec.out_bf16 = h.rng() % 2;
        h.add_job(0, h.make_descriptor(0, spec));
        added = true;
      }
      if (added) h.ring_doorbell(0);
    };
    uint64_t busiest = 0;
    for (int i = 0; i < 100; ++i) {
      fill();
      h.run(50);
      busiest = std::max<uint64_t>(busiest, h.gather->reads_outstanding());
    }
    h.note(format("%s rows running: up to %" PRIu64 " of %u tags in use", stall.wide_rows ? "five-beat" : "one-beat",
                  busiest, HGM_NUM_TAGS));

    // Hold W (and AW) until the gather port has been quiet for 2,000 cycles
    uint64_t beats = h.gather_beats_total();
    uint64_t outstanding = h.gather->beats_outstanding();
    uint64_t start = h.cycle;
    mem.w_ready = 0.0;
    if (stall.hold_aw) mem.aw_ready = 0.0;
    uint64_t quiet_since = h.cycle;
    uint64_t last_bursts = h.gather->read_bursts();
    while (h.cycle - quiet_since < 2000) {
      h.run(100);
      if (h.gather->read_bursts() != last_bursts || h.gather->reads_outstanding() != 0) {
        last_bursts = h.gather->read_bursts();
        quiet_since = h.cycle;
      }
      if (h.cycle - start > 60000) h.fail("gather traffic did not stop while output writes were held");
    }
    h.note(format("writes held%s: gather quiet after %" PRIu64 " cycles, %" PRIu64 " beats returned in the stall, %"
                  PRIu64 " of them outstanding when it began",
                  stall.hold_aw ? " (AW and W)" : " (W only)", quiet_since - start, h.gather_beats_total() - beats,
                  outstanding));
    if (h.gather_beats_total() == beats) h.fail("no gather traffic when the writes were held");
    h.run(stall.extra);

    // Release and let everything finish
    mem.w_ready = 1.0;
    mem.aw_ready = 1.0;
    h.wait_done(0, true, 400000);
    h.note("released; every job completed and matched the model");
  }
  h.check_counters(0);
}

// Output write errors on one queue, again and again, while three other queues run
void test_write_fault_isolation(Harness& h) {
  h.log_records = false;
  auto latency = [&](unsigned lo, unsigned hi) {
    for (AxiSlave* port : {h.gather.get(), h.mem_port.get()}) {
      port->config().read_latency_min = port->config().write_latency_min = lo;
      port->config().read_latency_max = port->config().write_latency_max = hi;
    }
  };
  latency(1, 16);
  h.make_table(0, 0, table(256, 200, HGM_FMT_BF16, Values::kNormal, 0));
  h.make_table(1, 0, table(256, 114, HGM_FMT_BF16, Values::kNormal, 1));
  h.make_table(2, 0, table(256, 300, HGM_FMT_FP32, Values::kNormal, 2));
  h.make_table(3, 0, table(256, 87, HGM_FMT_INT8, Values::kNormal, 3));
  for (unsigned q = 0; q < 4; ++q) h.configure_queue(q, 4);

  auto fill = [&] {
    for (unsigned q = 1; q < 4; ++q) {
      QueueSoft& soft = h.queue(q);
      bool added = false;
      while (static_cast<uint16_t>(soft.tail - soft.head) < 6) {
        CsrSpec spec = csr(4 + h.rng() % 5, 0, 12, static_cast<uint16_t>(soft.tail));
        spec.mode = h.rng() % 3;
        spec.out_bf16 = h.rng() % 2;
        h.add_job(q, h.make_descriptor(q, spec));
        added = true;
      }
      if (added) h.ring_doorbell(q);
    }
  };

  constexpr int kFaults = 40;
  for (int round = 0; round < kFaults; ++round) {
    if (round == kFaults / 2) latency(20, 300);
    fill();
    // An early row fails, so later rows of the job and its younger job are still in flight
    hgm_model::Descriptor desc = h.make_descriptor(0, csr(8, 1, 30, static_cast<uint16_t>(round)));
    ErrorRule rule;
    rule.write = true;
    rule.lo = desc.out_addr + (h.rng() % 2) * desc.out_stride;
    rule.hi = rule.lo + 4;
    rule.resp = round % 2 ? kRespSlverr : kRespDecerr;
    h.mem_port->rules().push_back(rule);
    uint64_t faulty = h.add_job(0, desc);
    h.job(faulty).allowed_codes = {HGM_FAULT_WRITE_RESP};
    h.job(faulty).may_succeed = false;
    h.add_job(0, h.make_descriptor(0, csr(6, 1, 30, static_cast<uint16_t>(100 + round))));
    h.ring_doorbell(0);
    while (!h.job(faulty).done) {
      fill();
      h.run(200);
    }
    expect_fault(h, 0, faulty, HGM_FAULT_WRITE_RESP);
    h.resume(0);
    h.mem_port->rules().clear();
    if (round % 6 == 5) h.note(format("%d write faults on queue 0; %" PRIu64 " records", round + 1, h.records_seen()));
  }
  h.wait_done();
  for (unsigned q = 0; q < 4; ++q) h.check_counters(q);
}

// Quiesce set while a job with a bad descriptor is being fetched and aborted
void test_quiesce_abort(Harness& h) {
  fast_memory(h);
  h.make_table(0, 0, table(64, 32, HGM_FMT_FP32, Values::kNormal, 0));
  h.configure_queue(0, 4);
  for (unsigned delay = 0; delay < 400; delay += 20) {
    uint64_t good = h.add_job(0, h.make_descriptor(0, csr(2, 1, 4, static_cast<uint16_t>(delay))));
    hgm_model::Descriptor desc = h.make_descriptor(0, csr(2, 1, 4, static_cast<uint16_t>(delay + 1)));
    desc.control |= HGM_DESC_MODE_MASK;
    uint64_t bad = h.add_job(0, desc);
    h.ring_doorbell(0);
    h.run(delay);
    h.write_reg(HGM_CTRL, HGM_CTRL_QUIESCE);

    // Once quiesced, no record may follow and no queue may still be aborting
    uint64_t start = h.cycle;
    while (!(h.read_reg(HGM_STATUS) & HGM_STATUS_QUIESCED)) {
      if (h.cycle - start > 20000) h.fail("QUIESCED never set");
      h.run(4);
    }
    uint64_t records = h.records_seen();
    uint32_t state = h.read_reg(HGM_Q(0, HGM_Q_STATE)) & HGM_Q_STATE_MASK;
    h.run(1000);
    if (state == HGM_QSTATE_ABORTING || h.records_seen() != records) {
      h.fail(format("QUIESCED with queue 0 in state %u, %" PRIu64 " records written after it (quiesce %u cycles "
                    "after the doorbell)", state, h.records_seen() - records, delay));
    }
    h.write_reg(HGM_CTRL, 0);
    h.wait_until([&] { return h.job(bad).done; }, 20000, "fault record");
    if (!h.job(good).done || h.job(good).faulted) h.fail("the good job did not complete first");
    expect_fault(h, 0, bad, HGM_FAULT_DESC_MODE);
    h.resume(0);
  }
  h.note("quiesce at 20 delays around a bad-descriptor abort");
  h.wait_done(0);
  h.check_counters(0);
}

// Caps rewritten while jobs of mixed block sizes run, never below the largest request
void test_cap_mix(Harness& h) {
  h.log_records = false;
  struct Shape {
    uint32_t fmt, dim;
  } shapes[4] = {{HGM_FMT_FP32, 39}, {HGM_FMT_FP32, 860}, {HGM_FMT_FP16, 474}, {HGM_FMT_INT8, 87}};
  for (unsigned w = 0; w < 4; ++w) {
    TableSpec spec = table(128, shapes[w].dim, shapes[w].fmt, Values::kNormal, 0);
    spec.offset = 4 * (h.rng() % 1024);
    h.make_table(0, w, spec);
  }
  h.make_table(1, 0, table(256, 128, HGM_FMT_BF16, Values::kNormal, 1));
  h.configure_queue(0, 5);
  h.configure_queue(1, 4);
  uint32_t largest = 0;
  for (unsigned w = 0; w < 4; ++w) largest = std::max(largest, hgm_model::max_request_beats(h.queue(0).windows[w]));

  auto fill = [&] {
    for (unsigned q = 0; q < 2; ++q) {
      QueueSoft& soft = h.queue(q);
      bool added = false;
      while (static_cast<uint16_t>(soft.tail - soft.head) < 8) {
        CsrSpec spec = csr(2 + h.rng() % 6, 0, 12, static_cast<uint16_t>(soft.tail));
        spec.window = q == 0 ? h.rng() % 4 : 0;
        spec.mode = h.rng() % 3;
        h.add_job(q, h.make_descriptor(q, spec));
        added = true;
      }
      if (added) h.ring_doorbell(q);
    }
  };

  // Random caps at or above the largest request and block, with the chunk cap often at its floor
  for (int round = 0; round < 40; ++round) {
    auto above = [&](uint32_t floor) {
      return h.rng() % 3 == 0 ? 0xFFFFu : floor + static_cast<uint32_t>(h.rng() % 8);
    };
    hgm_model::Caps caps{above(largest), above(largest), above(8), h.rng() % 2 ? 2u : above(2)};
    h.set_caps(0, caps);
    for (int i = 0; i < 10; ++i) {
      fill();
      h.run(300);
    }
    if (round % 10 == 9) h.note(format("%d cap writes, %" PRIu64 " records", round + 1, h.records_seen()));
  }
  h.set_caps(0, hgm_model::Caps{0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF});
  h.wait_done();
  h.check_counters(0);
  h.check_counters(1);
}

// Queue resets one after another while every queue runs mixed formats
void test_reset_storm(Harness& h) {
  h.log_records = false;
  const uint32_t formats[4] = {HGM_FMT_FP32, HGM_FMT_BF16, HGM_FMT_FP16, HGM_FMT_INT8};
  const unsigned count = std::min(4u, static_cast<unsigned>(HGM_NUM_QUEUES));
  for (unsigned q = 0; q < count; ++q) {
    for (unsigned w = 0; w < 4; ++w) {
      TableSpec spec = table(200, 4 + h.rng() % 600, formats[(q + w) % 4], Values::kNormal, static_cast<int>(q));
      spec.offset = 4 * (h.rng() % 1024);
      h.make_table(q, w, spec);
    }
    h.configure_queue(q, 4);
  }
  auto fill = [&](unsigned q) {
    QueueSoft& soft = h.queue(q);
    bool added = false;
    while (static_cast<uint16_t>(soft.tail - soft.head) < 10) {
      CsrSpec spec = csr(1 + h.rng() % 6, 0, 14, static_cast<uint16_t>(soft.tail));
      spec.window = h.rng() % 4;
      spec.mode = h.rng() % 3;
      spec.out_bf16 = h.rng() % 2;
      h.add_job(q, h.make_descriptor(q, spec));
      added = true;
    }
    if (added) h.ring_doorbell(q);
  };

  constexpr int kResets = 30;
  for (int round = 0; round < kResets; ++round) {
    uint64_t until = h.cycle + 500 + h.rng() % 3000;
    while (h.cycle < until) {
      for (unsigned q = 0; q < count; ++q) fill(q);
      h.run(100);
    }
    unsigned victim = h.rng() % count;
    h.queue_reset(victim);
    h.enable_queue(victim, true);
    if (round % 10 == 9) h.note(format("%d queue resets, %" PRIu64 " records", round + 1, h.records_seen()));
  }
  h.wait_done();
  for (unsigned q = 0; q < count; ++q) h.check_counters(q);
}
