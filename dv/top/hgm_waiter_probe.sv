// Shared accumulator probe for the waiter tests

module hgm_waiter_probe #(
    parameter int NUM_QUEUES = 16
) (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void hgm_waiter_held(input bit [16*NUM_QUEUES-1:0] held);
  import "DPI-C" function void hgm_waiter_claim(
    input int valid,
    input int owner,
    input int base,
    input int size_class
  );

  bit [16*NUM_QUEUES-1:0] held;

  // Pack the shared vectors each queue holds
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[16*q+:16] = 16'(u_fair_arb.shared_held[q]);
    end
  end

  // Hand the harness one sample per cycle, the claim before the counts
  always @(posedge clk) begin
    if (rst_n) begin
      hgm_waiter_claim(int'(u_fair_arb.claim_valid), int'(u_fair_arb.claim_queue), int'(u_fair_arb.claim_base),
                       int'(u_fair_arb.claim_class));
      hgm_waiter_held(held);
    end
  end

endmodule

bind hgm_top hgm_waiter_probe #(
    .NUM_QUEUES(NUM_QUEUES)
) u_waiter_probe (
    .clk  (clk),
    .rst_n(rst_n)
);
