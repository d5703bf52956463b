// Shared accumulator probe for the waiter tests

module hgm_waiter_probe #(
    parameter int NUM_QUEUES = 16
) (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void hgm_waiter_held(input bit [16*NUM_QUEUES-1:0] held);

  bit [16*NUM_QUEUES-1:0] held;

  // Pack the shared vectors each queue holds
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[16*q+:16] = 16'(u_fair_arb.shared_held[q]);
    end
  end

  // Hand the harness one sample per cycle
  always @(posedge clk) begin
    if (rst_n) hgm_waiter_held(held);
  end

endmodule

bind hgm_top hgm_waiter_probe #(
    .NUM_QUEUES(NUM_QUEUES)
) u_waiter_probe (
    .clk  (clk),
    .rst_n(rst_n)
);
