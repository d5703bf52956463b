// FIFO checker

module hgm_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [COUNT_BITS-1:0] count
);

  // Occupancy stays in range and follows the handshakes
  // The range check is constant when DEPTH is one less than a power of two
  /* verilator lint_off CMPCONST */
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_BITS'(DEPTH));
  /* verilator lint_on CMPCONST */
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_BITS'($past(
      in_valid && in_ready
  )) - COUNT_BITS'($past(
      out_valid && out_ready
  )));

  // Output holds until popped
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Empty after reset
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> count == '0);

endmodule

bind hgm_fifo hgm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
