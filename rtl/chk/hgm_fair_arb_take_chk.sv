// Fair arbiter take and drop checker

module hgm_fair_arb_take_chk
  import hgm_pkg::*;
#(
    parameter int NUM_OFFERS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_OFFERS-1:0] req_push,
    input logic [NUM_OFFERS-1:0] req_take,
    input logic [NUM_OFFERS-1:0] req_drop,
    input logic [NUM_OFFERS-1:0] take_now,
    input logic [NUM_OFFERS-1:0] drop_now
);

  // Entries of a stream's offer register queue, one more than OFFER_DEPTH because take and
  // drop leave a cycle after the pop
  localparam int OFFER_ENTRIES = OFFER_DEPTH + 1;

  int held[NUM_OFFERS];
  int port_count[NUM_OFFERS];
  logic [NUM_OFFERS-1:0] take_before;
  logic [NUM_OFFERS-1:0] drop_before;

  // Count entries as the arbiter holds them and as the streamer counts them
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_OFFERS; i++) begin
      if (!rst_n) begin
        held[i] <= 0;
        port_count[i] <= 0;
      end else begin
        held[i] <= held[i] + int'(req_push[i]) - int'(take_now[i] || drop_now[i]);
        port_count[i] <= port_count[i] + int'(req_push[i]) - int'(req_take[i] || req_drop[i]);
      end
    end
    take_before <= rst_n ? take_now : '0;
    drop_before <= rst_n ? drop_now : '0;
  end

  // Take and drop leave exactly one cycle after their pop
  a_take_registered :
  assert property (@(posedge clk) disable iff (!rst_n) req_take == take_before);
  a_drop_registered :
  assert property (@(posedge clk) disable iff (!rst_n) req_drop == drop_before);

  for (genvar i = 0; i < NUM_OFFERS; i++) begin : g_offer
    // Pops and their take or drop act on a held entry, never both
    a_take_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_now[i] || drop_now[i] |-> held[i] > 0 && !(take_now[i] && drop_now[i]));
    a_port_take_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_take[i] || req_drop[i] |-> port_count[i] > 0 && !(req_take[i] && req_drop[i]));

    // The streamer counts a popped entry for one more cycle, and never more entries than
    // the offer registers hold
    a_port_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_count[i] == held[i] + int'(take_before[i] || drop_before[i])
            && port_count[i] <= OFFER_ENTRIES);
  end

endmodule

bind hgm_fair_arb hgm_fair_arb_take_chk #(
    .NUM_OFFERS(NUM_OFFERS)
) u_fair_arb_take_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_push(req.push[NUM_OFFERS-1:0]),
    .req_take(req.take[NUM_OFFERS-1:0]),
    .req_drop(req.drop[NUM_OFFERS-1:0]),
    .take_now(take_now),
    .drop_now(drop_now)
);
