// CAP_CHUNKS cut below the chunks a queue holds

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace {

// Run until ready holds, or give up once every listed job has its record
bool reach(Harness& h, const std::vector<uint64_t>& ids, const std::function<bool()>& ready) {
  uint64_t start = h.cycle;
  while (!ready()) {
    bool open = false;
    for (uint64_t id : ids) open |= !h.job(id).done;
    if (!open) return false;
    if (h.cycle - start > 200000) h.fail("a cut point was not reached within 200000 cycles");
    h.run(1);
  }
  return true;
}

}  // namespace

// Long rows on queue 0 stage many CSR chunks, and CAP_CHUNKS is cut to 0 to 3 while its rows are granted, while it
// waits on memory and right after a dispatch, with three other queues running beside it
void test_race_cap_chunks_held(Harness& h) {
  const unsigned others = std::min(3u, queues() - 1);
  const uint32_t reg = HGM_Q(0, HGM_Q_CAP_CHUNKS);
  for (unsigned q = 0; q <= others; ++q) {
    h.make_table(q, 0, table(400, 32, HGM_FMT_FP32, Values::kNormal, static_cast<int>(q)));
    h.configure_queue(q, 4);
  }

  // Count queue 0's bursts
  uint64_t bursts = 0, last_burst = 0;
  h.on_gather_address = [&](uint32_t, uint64_t addr, uint64_t cycle) {
    if (h.table_owner(addr) == 0) {
      ++bursts;
      last_burst = cycle;
    }
  };

  const uint32_t values[6][4] = {{2, 0, 3, 1}, {2, 1, 2, 3}, {2, 3, 0, 2}, {2, 0, 1, 0}, {2, 2, 1, 2}, {2, 1, 0, 1}};
  unsigned reached[3] = {0, 0, 0};
  uint16_t tag = 1;
  for (unsigned round = 0; round < 6; ++round) {
    bool target = round % 2 == 1;
    if (target) {
      target_memory(h);
    } else {
      fixed_memory(h, 40, 20);
    }
    const uint64_t shift = (round * 37) % 50;
    const uint32_t last = values[round][3];
    bool refusing = false;
    for (uint32_t value : values[round]) refusing |= value < 2;

    // Start two long jobs on queue 0 and short ones beside them
    uint64_t start_bursts = bursts;
    std::vector<uint64_t> ids;
    for (int j = 0; j < 2; ++j) ids.push_back(h.add_job(0, h.make_descriptor(0, csr(10, 60, 120, tag++))));
    if (refusing) {
      h.job(ids[1]).allowed_codes = {HGM_FAULT_DESC_CAP};
      h.job(ids[1]).may_succeed = true;
    }
    h.ring_doorbell(0);
    for (unsigned q = 1; q <= others; ++q) {
      for (int j = 0; j < 2; ++j) h.submit(q, csr(12, 8, 40, tag++));
    }

    // Cut right after the first dispatch, to the minimum
    std::string log;
    auto cut = [&](unsigned point, uint32_t value, bool raise) {
      h.run(shift);
      h.write_reg(reg, value);
      ++reached[point];
      log += format(" %s@%" PRIu64 "=%u", point == 0 ? "dispatch" : point == 1 ? "granting" : "memory", h.cycle, value);
      if (!raise) return;
      h.run(150 + 90 * round);
      h.write_reg(reg, 0xFFFF);
    };
    if (reach(h, ids, [&] { return h.job(ids[0]).desc_cycle != 0; })) cut(0, values[round][0], true);

    // Cut while rows are being granted
    if (reach(h, ids, [&] { return bursts >= start_bursts + 8 + 4 * round && last_burst + 1 >= h.cycle; })) {
      cut(1, values[round][1], true);
    }

    // Cut while the queue waits on memory
    const uint64_t gap = target ? 64 : 20;
    if (reach(h, ids, [&] { return bursts > start_bursts && h.cycle - last_burst > gap; })) {
      cut(2, values[round][2], true);
    }

    // Leave the last cut in place while the rows are granted
    uint64_t later = bursts + 16;
    if (reach(h, ids, [&] { return bursts >= later && last_burst + 1 >= h.cycle; })) {
      cut(1, last, false);
    } else {
      h.write_reg(reg, last);
    }

    // The running jobs finish under the effective cap
    h.wait_done(-1, true, 400000);
    const Job& second = h.job(ids[1]);
    bool refused = second.faulted;
    if (refused) {
      expect_fault(h, 0, ids[1], HGM_FAULT_DESC_CAP);
      h.resume(0);
    }

    // A later job fails with DESC_CAP only when it does not fit the cap left in place
    h.queue(0).caps.chunks = last;
    uint64_t id = h.add_job(0, h.make_descriptor(0, csr(10, 60, 120, tag++)));
    h.ring_doorbell(0);
    if (last < 2) {
      expect_fault(h, 0, id, HGM_FAULT_DESC_CAP);
      h.queue(0).caps.chunks = 0xFFFF;
      h.write_reg(reg, 0xFFFF);
      h.resume(0);
    } else {
      h.wait_done(0, true, 400000);
      h.queue(0).caps.chunks = 0xFFFF;
      h.write_reg(reg, 0xFFFF);
    }
    h.note(format("round %u (%s memory): cuts%s, second job %s, later job at CAP_CHUNKS %u %s", round,
                  target ? "target" : "short", log.c_str(), refused ? "refused" : "ran", last,
                  last < 2 ? "refused" : "ran"));
  }
  h.on_gather_address = nullptr;
  h.note(format("cuts after dispatch %u, while granting %u, while waiting on memory %u", reached[0], reached[1],
                reached[2]));
  if (reached[0] == 0 || reached[1] == 0 || reached[2] == 0) h.fail("a cut point was never reached");
  for (unsigned q = 0; q <= others; ++q) h.check_counters(q);
}
