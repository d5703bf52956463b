// Descriptor layout and constants for the testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "../../../sw/hgm_regs.h"

namespace {

struct Constant {
  const char* name;
  unsigned value;
};

#define HGM_CONSTANT(name) {#name, static_cast<unsigned>(name)}

const Constant kConstants[] = {
    HGM_CONSTANT(HGM_DESC_MODE_MASK),
    HGM_CONSTANT(HGM_DESC_WEIGHTED),
    HGM_CONSTANT(HGM_DESC_OUT_BF16),
    HGM_CONSTANT(HGM_DESC_WINDOW_SHIFT),
    HGM_CONSTANT(HGM_DESC_WINDOW_MASK),
    HGM_CONSTANT(HGM_DESC_TAG_SHIFT),
    HGM_CONSTANT(HGM_MODE_SUM),
    HGM_CONSTANT(HGM_MODE_MEAN),
    HGM_CONSTANT(HGM_MODE_MAX),
    HGM_CONSTANT(HGM_FMT_FP32),
    HGM_CONSTANT(HGM_FMT_BF16),
    HGM_CONSTANT(HGM_FMT_FP16),
    HGM_CONSTANT(HGM_FMT_INT8),
    HGM_CONSTANT(HGM_FAULT_NONE),
    HGM_CONSTANT(HGM_FAULT_DESC_MODE),
    HGM_CONSTANT(HGM_FAULT_DESC_WINDOW),
    HGM_CONSTANT(HGM_FAULT_DESC_ALIGN),
    HGM_CONSTANT(HGM_FAULT_DESC_RANGE),
    HGM_CONSTANT(HGM_FAULT_DESC_CAP),
    HGM_CONSTANT(HGM_FAULT_DESC_READ),
    HGM_CONSTANT(HGM_QSTATE_DISABLED),
    HGM_CONSTANT(HGM_QSTATE_ACTIVE),
    HGM_CONSTANT(HGM_QSTATE_ABORTING),
    HGM_CONSTANT(HGM_QSTATE_FAULTED),
    HGM_CONSTANT(HGM_QSTATE_RESETTING),
};

}  // namespace

extern "C" unsigned hgm_const(const char* name) {
  for (const Constant& constant : kConstants) {
    if (std::strcmp(constant.name, name) == 0) return constant.value;
  }
  std::fprintf(stderr, "FAIL: desc_fetch unknown constant %s\n", name);
  std::exit(1);
}

// Word of a descriptor packed through the header's own struct
extern "C" unsigned hgm_desc_word(unsigned control, unsigned rows, uint64_t rowptr_addr,
                                  uint64_t col_addr, uint64_t val_addr, uint64_t out_addr,
                                  unsigned out_stride, unsigned reserved_index,
                                  unsigned reserved_value, int word) {
  static_assert(sizeof(hgm_desc_t) == 64, "descriptor is 64 bytes");
  hgm_desc_t desc;
  std::memset(&desc, 0, sizeof(desc));
  desc.control = control;
  desc.rows = rows;
  desc.rowptr_addr = rowptr_addr;
  desc.col_addr = col_addr;
  desc.val_addr = val_addr;
  desc.out_addr = out_addr;
  desc.out_stride = out_stride;
  if (reserved_index < 5) desc.reserved[reserved_index] = reserved_value;
  uint32_t words[16];
  std::memcpy(words, &desc, sizeof(words));
  return words[word & 15];
}
