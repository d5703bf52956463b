// Job time bound of the random tests

#ifndef HGM_JOB_BOUND_H
#define HGM_JOB_BOUND_H

#include <algorithm>
#include <cinttypes>
#include <string>

#include "harness.h"
#include "test_common.h"

// Settings in force over a job's span. Caps are the lowest in force, credits the highest sum of WEIGHT * QUANTUM
// over the queues with work, own the lowest WEIGHT * QUANTUM of the job's queue
struct JobBoundInputs {
  hgm_model::Caps caps = {0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};
  uint32_t queue_max_beats = 0;
  uint64_t active = 1;
  uint64_t credits = 8;
  uint64_t own = 8;
  uint32_t latency = 384;
  bool younger = false;
};

// A request can find a full return buffer ahead of it, drained at the memory model's slowest R rate of 0.7 beats
// a cycle. Caps below two requests, two blocks or a few chunks turn the job's requests, row slices or chunk reads
// into one round trip each, and a queue with a small credit also waits for the others' turns
inline uint64_t job_time_bound(const Harness& h, const hgm_model::Window& window, const Job& job,
                               const JobBoundInputs& in, std::string* terms = nullptr) {
  constexpr uint64_t kFixedRounds = 6;
  constexpr uint64_t kRoundOverhead = 64;
  constexpr uint64_t kQueueingCycles = HGM_RB_SLOTS * 10 / 7;
  constexpr uint32_t kChunkCapLimited = 8;
  const hgm_model::Caps& caps = in.caps;
  uint32_t slices = hgm_model::slice_count(window.dim);

  // Size the rounds by the caps, the shared slots and IDs, the reserved vectors and the chunk pool
  uint32_t beats = hgm_model::max_request_beats(window);
  uint32_t block = hgm_model::max_acc_vectors(window);
  uint32_t gather_cap = std::min<uint32_t>(std::max(std::min(caps.beats, caps.slots), beats), HGM_RB_SLOTS);
  uint32_t chunk_cap =
      std::min<uint32_t>(caps.chunks, std::max<uint32_t>((HGM_CSR_CHUNKS - in.active) / in.active, 2));
  uint64_t in_flight = std::max<uint32_t>(1, std::min<uint32_t>(gather_cap / beats, HGM_NUM_TAGS / 2));

  // Count requests, row slices and block rounds, and each stream's requests
  uint64_t requests = 0, row_slices = 0, empty_slices = 0, block_rounds = 0;
  uint64_t stream_requests[4] = {};
  uint32_t pointer = h.memory.read32(job.desc.rowptr_addr);
  for (uint32_t r = 0; r < job.desc.rows; ++r) {
    uint32_t next = h.memory.read32(job.desc.rowptr_addr + 4ull * (r + 1));
    uint64_t nnz = next - pointer;
    requests += nnz * slices;
    stream_requests[r % 4] += nnz * slices;
    (nnz == 0 ? empty_slices : row_slices) += slices;
    block_rounds += (nnz + in_flight - 1) / in_flight * slices;
    pointer = next;
  }

  // Give the busiest stream one grant in four beside a younger job of the queue
  uint64_t gather_grants = requests;
  uint64_t gather_in_flight = in_flight;
  if (in.younger) {
    gather_grants = std::max(requests, 4 * *std::max_element(stream_requests, stream_requests + 4));
    uint32_t queue_cap =
        std::min<uint32_t>(std::max(std::min(caps.beats, caps.slots), in.queue_max_beats), HGM_RB_SLOTS);
    gather_in_flight = std::max<uint32_t>(1, std::min<uint32_t>(queue_cap / in.queue_max_beats, HGM_NUM_TAGS / 2));
  }

  // Promise only the blocks of the 8 reserved vectors, because a shared block comes only after a wait for space
  uint32_t acc_cap = std::min<uint32_t>(std::max(caps.acc, block), 8);
  uint64_t blocks = std::max<uint32_t>(1, acc_cap / block);
  uint64_t gather_rounds = (gather_grants + gather_in_flight - 1) / gather_in_flight;
  uint64_t acc_rounds = (block_rounds + blocks - 1) / blocks;
  uint64_t rounds = std::max(gather_rounds, acc_rounds);
  uint64_t chunk_rounds = 0;
  if (chunk_cap <= kChunkCapLimited) {
    uint64_t chunks = std::max<uint32_t>(1, std::max<uint32_t>(chunk_cap, 2) - 2);
    chunk_rounds = (row_slices + empty_slices + chunks - 1) / chunks;
    rounds = std::max(rounds, chunk_rounds);
  }

  // Add the other queues' turns, whose beats move at half a beat a cycle or one per ID and round trip
  uint64_t trip = in.latency + kQueueingCycles + kRoundOverhead;
  uint64_t own = std::max<uint64_t>(1, in.own);
  uint64_t cycles_per_beat = std::max<uint64_t>(2, (trip + HGM_NUM_TAGS - 1) / HGM_NUM_TAGS);
  if (terms) {
    *terms = format("dim %u, %u rows, %" PRIu64 " requests%s, %" PRIu64 " row slices of %u vectors, rounds %" PRIu64
                    " gather, %" PRIu64 " accumulator, %" PRIu64 " chunks, round trip %" PRIu64 ", %" PRIu64
                    " gather beats at %" PRIu64 " of %" PRIu64 " credit",
                    window.dim, job.desc.rows, requests, in.younger ? " beside a younger job" : "", row_slices, block,
                    gather_rounds, acc_rounds, chunk_rounds, trip, job.gather_beats, own, in.credits);
  }
  return (kFixedRounds + rounds) * trip + job.gather_beats * in.credits * cycles_per_beat / own;
}

#endif
