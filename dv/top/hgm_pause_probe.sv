// Shared accumulator probe for the pause and reset races

module hgm_pause_probe #(
    parameter int NUM_QUEUES = 16
) (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void hgm_pause_sample(
    input bit [16*NUM_QUEUES-1:0] held,
    input int claim_valid,
    input int claim_queue
  );

  bit [16*NUM_QUEUES-1:0] held;

  // Pack the shared vectors each queue holds
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[16*q+:16] = 16'(u_fair_arb.shared_held[q]);
    end
  end

  // Hand the harness the counts and the claim once per cycle
  always @(posedge clk) begin
    if (rst_n) hgm_pause_sample(held, int'(u_fair_arb.claim_valid), int'(u_fair_arb.claim_queue));
  end

endmodule

bind hgm_top hgm_pause_probe #(
    .NUM_QUEUES(NUM_QUEUES)
) u_pause_probe (
    .clk  (clk),
    .rst_n(rst_n)
);
