// Hingham-SpMM transaction-level model

#ifndef HGM_MODEL_H
#define HGM_MODEL_H

#include <cstdint>
#include <vector>

namespace hgm_model {

// Binary32 arithmetic, round to nearest even, subnormals kept
uint32_t fma32(uint32_t a, uint32_t b, uint32_t c);
uint32_t max32(uint32_t a, uint32_t b);
uint32_t mul32(uint32_t a, uint32_t b);
uint32_t recip32(uint32_t count);

// Element conversions
uint32_t bf16_to_fp32(uint16_t h);
uint32_t fp16_to_fp32(uint16_t h);
uint16_t fp32_to_bf16(uint32_t f);
uint32_t int8_to_fp32(int8_t q);

struct Window {
  uint64_t base;
  uint32_t rows;
  uint32_t stride;
  uint32_t dim;
  uint32_t fmt;
  bool valid;
};

struct Descriptor {
  uint32_t control, rows;
  uint64_t rowptr_addr, col_addr, val_addr, out_addr;
  uint32_t out_stride;
  uint32_t reserved[5];
};

struct Caps {
  uint32_t beats, slots, acc, chunks;
};

struct MemoryView {
  virtual uint8_t read8(uint64_t addr) const = 0;
  virtual ~MemoryView() = default;
};

struct RowWrite {
  uint64_t addr;
  std::vector<uint8_t> bytes;
};

struct JobPrediction {
  bool faulted;
  uint8_t fault_code;
  uint32_t fault_row, fault_nnz;
  bool fault_exact;
  std::vector<RowWrite> rows;
  uint8_t record[16];
  uint64_t out_lo, out_hi;
};

JobPrediction predict_job(const MemoryView& mem, const Window windows[4], const Caps& caps,
                          const Descriptor& desc, uint16_t desc_index, unsigned queue,
                          unsigned instance);

// Every fault the specification allows for a job, in detection order
struct FaultCandidate {
  uint8_t code;
  uint32_t row, nnz;
};
std::vector<FaultCandidate> fault_candidates(const MemoryView& mem, const Window windows[4],
                                             const Caps& caps, const Descriptor& desc);

// Completion record bytes for a given outcome
void encode_record(uint8_t record[16], uint16_t job_tag, uint8_t code, unsigned instance,
                   uint16_t desc_index, unsigned queue, uint32_t fault_row, uint32_t fault_nnz);

// Gather geometry
uint32_t element_bytes(uint32_t fmt);
uint32_t slice_count(uint32_t dim);
uint32_t max_request_beats(const Window& window);
uint32_t max_acc_vectors(const Window& window);
uint64_t request_beats(const Window& window, uint32_t column);
uint64_t job_gather_beats(const MemoryView& mem, const Window windows[4], const Descriptor& desc);

}  // namespace hgm_model

#endif
