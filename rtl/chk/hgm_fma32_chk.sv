// FMA lane checker

module hgm_fma32_chk
  import hgm_pkg::FP32_QNAN;
  import hgm_dp_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 advance,
    input logic [FMA_LATENCY:1] valid_q,
    input logic                 out_valid,
    input logic [         31:0] result
);

  // Every NaN leaving the lane is the canonical quiet NaN
  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && result[30:23] == 8'hff && result[22:0] != 23'd0 |-> result == FP32_QNAN);

  // A stalled lane holds its state
  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(
      valid_q
  ) && (!out_valid || $stable(
      result
  )));

  // Reset empties the pipeline
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> valid_q == '0);

endmodule

bind hgm_fma32 hgm_fma32_chk u_fma32_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .advance  (advance),
    .valid_q  (valid_q),
    .out_valid(out_valid),
    .result   (result)
);
