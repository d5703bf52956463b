// Offer rotation of one queue

module hgm_csr_offer
  import hgm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  STREAMS-1:0] head_valid,
    input req_t                 head      [STREAMS],
    input logic [  STREAMS-1:0] owner,
    input logic [JOB_SLOTS-1:0] stopped,
    input logic [JOB_SLOTS-1:0] drop_jobs,
    input logic                 clear,

    output logic               valid,
    output req_t               offer,
    input  logic               take,
    input  logic               no_block,
    output logic [STREAMS-1:0] take_lane
);

  logic offer_valid;
  logic [STREAM_W-1:0] select;
  logic [STREAM_W-1:0] rotation;
  logic [STREAMS-1:0] ready;
  logic [STREAMS-1:0] owned;
  logic next_found;
  logic [STREAM_W-1:0] next_lane;
  logic owned_found;
  logic [STREAM_W-1:0] owned_lane;
  logic withdraw;
  logic [STREAM_W-1:0] search_start;

  assign offer = head[select];
  assign withdraw = offer_valid && drop_jobs[offer.job];
  assign valid = offer_valid && !withdraw;

  always_comb begin
    take_lane = '0;
    take_lane[select] = valid && take;
  end

  // Heads that may be offered next. A lane whose offer is just being taken is
  // left out because its head clears this cycle.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      ready[s] = head_valid[s] && !stopped[head[s].job] && !drop_jobs[head[s].job]
          && !(offer_valid && select == STREAM_W'(s));
      owned[s] = ready[s] && owner[s];
    end
  end

  // Pick in rotation from the lane after the last one offered
  assign search_start = offer_valid ? select + 1'b1 : rotation;

  always_comb begin
    next_found  = 1'b0;
    next_lane   = search_start;
    owned_found = 1'b0;
    owned_lane  = search_start;
    for (int i = STREAMS - 1; i >= 0; i--) begin
      logic [STREAM_W-1:0] s;
      s = search_start + STREAM_W'(i);
      if (ready[s]) begin
        next_found = 1'b1;
        next_lane  = s;
      end
      if (owned[s]) begin
        owned_found = 1'b1;
        owned_lane  = s;
      end
    end
  end

  // Hold the offer until it is taken, withdrawn or swapped after no_block
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offer_valid <= 1'b0;
      select <= '0;
      rotation <= '0;
    end else begin
      if (valid && take) begin
        rotation <= select + 1'b1;
      end

      if (!offer_valid || withdraw || (valid && take)) begin
        offer_valid <= next_found;
        select <= next_lane;
      end else if (valid && no_block && owned_found) begin
        select <= owned_lane;
      end
    end
  end

endmodule
