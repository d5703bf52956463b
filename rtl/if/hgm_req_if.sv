// Per-queue request offers from the CSR streamer to the arbiter

interface hgm_req_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  // An offer stays stable until taken or until the streamer swaps it after no_block
  logic [NUM_QUEUES-1:0] valid;
  req_t offer[NUM_QUEUES];

  // Offer taken this cycle
  logic [NUM_QUEUES-1:0] take;

  // Offer passed over because its row slice could not get an accumulator block
  logic [NUM_QUEUES-1:0] no_block;

  // Queue has a running job whose requests are not all offered yet, so the arbiter
  // keeps its deficit while the next offer is being prepared
  logic [NUM_QUEUES-1:0] backlog;

  modport stream(output valid, offer, backlog, input take, no_block);
  modport arb(input valid, offer, backlog, output take, no_block);
endinterface
