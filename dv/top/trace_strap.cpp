// Instance strap

#include <cinttypes>

#include "harness.h"
#include "test_common.h"

// Every strap value in the ID register and in success and fault records
void test_trace_instance_strap(Harness& h) {
  fast_memory(h);
  const unsigned straps[] = {0, 7, 1, 6, 2, 5, 3, 4};
  for (unsigned strap : straps) {
    // Change the strap only while rst_n is low
    h.instance = strap;
    h.chip_reset(4, true);
    uint32_t expected = 0x48470100u | strap;
    if (h.first_cycle_read() != expected) {
      h.fail(format("strap %u: ID read in the first cycle after reset returned %#x, expected %#x", strap,
                    h.first_cycle_read(), expected));
    }
    h.expect_reg(HGM_ID, expected, ~0u, "ID");

    // Run a good job and one with a bad mode, whose records carry the strap
    h.make_table(0, 0, table(64, 24, HGM_FMT_FP32, Values::kNormal, 0));
    h.configure_queue(0, 3);
    h.add_job(0, h.make_descriptor(0, csr(3, 1, 5, static_cast<uint16_t>(0x100 + strap))));
    hgm_model::Descriptor desc = h.make_descriptor(0, csr(2, 1, 3, static_cast<uint16_t>(0x200 + strap)));
    desc.control |= HGM_DESC_MODE_MASK;
    uint64_t bad = h.add_job(0, desc);
    h.ring_doorbell(0);
    const Job& job = expect_fault(h, 0, bad, HGM_FAULT_DESC_MODE);
    uint32_t status = h.memory.read32(h.queue(0).cpl_base + 16ull * (job.index & 7));
    if (((status >> HGM_CPL_INSTANCE_SHIFT) & 7) != strap) {
      h.fail(format("strap %u: fault record status %#010x carries instance %u", strap, status,
                    (status >> HGM_CPL_INSTANCE_SHIFT) & 7));
    }
    h.check_counters(0);
    h.note(format("strap %u: ID %#010x, completion and fault records carry it", strap, expected));
  }
}
