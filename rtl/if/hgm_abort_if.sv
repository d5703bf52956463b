// Abort, queue reset and drain handshake

interface hgm_abort_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  // Jobs being aborted, held until release
  logic [JOB_SLOTS-1:0] jobs[NUM_QUEUES];

  // Queue reset in progress, held until release
  logic [NUM_QUEUES-1:0] flush;

  // One-cycle pulse once every unit has drained the queue
  logic [NUM_QUEUES-1:0] release_q;

  // Queue state as software sees it
  qstate_e state[NUM_QUEUES];

  // Return buffer: the job slot still has burst records in the ring, so no job
  // may be dispatched into it
  logic [JOB_SLOTS-1:0] fence[NUM_QUEUES];

  // Per unit, per queue: holds nothing of the aborted jobs. Each unit drives
  // its own element with a continuous assignment
  logic [NUM_QUEUES-1:0] drained[DRAIN_UNITS];

  // Arbiter: still holds a block, shared vector, slot, beat or grant of the queue, or
  // sweeps its blocks. A queue reset ends only once this is low.
  logic [NUM_QUEUES-1:0] holding;

  modport mgr(output jobs, flush, release_q, state, input drained, holding);
  modport unit(input jobs, flush, release_q, state, output drained);
  modport arb(input jobs, flush, release_q, state, output drained, holding);
  modport ret(input jobs, flush, release_q, state, output drained, fence);
  modport fetch(input jobs, flush, release_q, state, fence, output drained);
  modport watch(input jobs, flush, release_q, state);
endinterface
