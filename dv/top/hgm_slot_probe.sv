// Return-buffer slot limit probe

module hgm_slot_probe #(
    parameter int NUM_QUEUES = 16
) (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void hgm_slot_limit_sample(input int limited);

  int limited;

  // Mark each queue whose slot limit is not all ones
  always_comb begin
    limited = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (u_fair_arb.slot_limit[q] != '1) limited[q] = 1'b1;
    end
  end

  // Hand one sample per cycle to the harness
  always @(posedge clk) begin
    if (rst_n) hgm_slot_limit_sample(limited);
  end

endmodule

bind hgm_top hgm_slot_probe #(
    .NUM_QUEUES(NUM_QUEUES)
) u_slot_probe (
    .clk  (clk),
    .rst_n(rst_n)
);
