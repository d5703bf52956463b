// Request offers from the CSR streamer to the arbiter

interface hgm_req_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  localparam int NUM_OFFERS = NUM_QUEUES * STREAMS;

  // One offer register queue per (queue, stream), index queue * STREAMS + stream.
  // The streamer pushes from flops and keeps at most OFFER_DEPTH entries of a
  // stream that have not yet been taken or dropped.
  logic [NUM_OFFERS-1:0] push;
  req_t offer[NUM_OFFERS];

  // Oldest entry of the stream granted this cycle
  logic [NUM_OFFERS-1:0] take;

  // Oldest entry of the stream discarded because its job is aborted or its queue is flushed
  logic [NUM_OFFERS-1:0] drop;

  // Queue has a running job whose requests are not all pushed yet, so the arbiter
  // keeps its deficit while the next offer is being prepared
  logic [NUM_QUEUES-1:0] backlog;

  modport stream(output push, offer, backlog, input take, drop);
  modport arb(input push, offer, backlog, output take, drop);
endinterface
