// Shared accumulator probe

module hgm_acc_probe #(
    parameter int NUM_QUEUES = 16
) (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void hgm_acc_shared_sample(input bit [16*NUM_QUEUES-1:0] held);

  bit [16*NUM_QUEUES-1:0] held;

  // Pack the arbiter's count of each queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[16*q+:16] = 16'(u_fair_arb.shared_held[q]);
    end
  end

  // Hand one sample per cycle to the harness
  always @(posedge clk) begin
    if (rst_n) hgm_acc_shared_sample(held);
  end

endmodule

bind hgm_top hgm_acc_probe #(
    .NUM_QUEUES(NUM_QUEUES)
) u_acc_probe (
    .clk  (clk),
    .rst_n(rst_n)
);
