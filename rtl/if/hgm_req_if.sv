// Request offers from the CSR streamer to the arbiter

interface hgm_req_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  localparam int NUM_OFFERS = NUM_QUEUES * STREAMS;
  localparam int OFFER_BITS = $clog2(NUM_OFFERS);

  // One offer register queue per (queue, stream), index queue * STREAMS + stream.
  // The streamer pushes from flops and keeps at most OFFER_ENTRIES entries of a
  // stream whose take or drop it has not yet seen. Take and drop leave the arbiter
  // from flops a cycle after the grant or drop, so both units define OFFER_ENTRIES
  // as OFFER_DEPTH + 1 to cover that cycle.
  logic [NUM_OFFERS-1:0] push;
  offer_t offer[NUM_OFFERS];

  // Payload of a request, written into entry (index, slot) of the arbiter's
  // payload RAM no later than the cycle its offer is pushed. The streamer does
  // not write the slot again until the cycle after that offer is taken or dropped.
  logic payload_valid;
  logic [OFFER_BITS-1:0] payload_index;
  logic [PAYLOAD_SLOT_W-1:0] payload_slot;
  payload_t payload;

  // Oldest entry of the stream granted in the previous cycle
  logic [NUM_OFFERS-1:0] take;

  // Oldest entry of the stream discarded in the previous cycle because its job is
  // aborted or its queue is flushed
  logic [NUM_OFFERS-1:0] drop;

  // Queue has a running job whose requests are not all pushed yet, so the arbiter
  // keeps its deficit while the next offer is being prepared
  logic [NUM_QUEUES-1:0] backlog;

  // Job slot has requests not yet pushed, from the cycle after its dispatch through the
  // cycle of its last push, and never again before the slot is dispatched anew. The
  // arbiter drops the slot's cap floors once this is low and no offer of the job is left.
  logic [JOB_SLOTS-1:0] job_backlog[NUM_QUEUES];

  modport stream(
      output push, offer, payload_valid, payload_index, payload_slot, payload, backlog,
      output job_backlog,
      input take, drop
  );
  modport arb(
      input push, offer, payload_valid, payload_index, payload_slot, payload, backlog,
      input job_backlog,
      output take, drop
  );
endinterface
