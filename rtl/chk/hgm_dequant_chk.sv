// Dequant lane checker

module hgm_dequant_chk
  import hgm_pkg::FP32_QNAN;
  import hgm_dp_pkg::DQ_LATENCY;
(
    input logic                clk,
    input logic                rst_n,
    input logic                advance,
    input logic                in_valid,
    input logic                pass,
    input logic [        31:0] pass_value,
    input logic [DQ_LATENCY:1] valid_q,
    input logic                out_valid,
    input logic [        31:0] result
);

  // Follow each pass-through value to the output
  logic [DQ_LATENCY:1] pass_q;
  logic [DQ_LATENCY:1][31:0] value_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      pass_q  <= {pass_q[DQ_LATENCY-1:1], in_valid && pass};
      value_q <= {value_q[DQ_LATENCY-1:1], pass_value};
    end
  end

  // A pass-through value leaves unchanged
  a_pass_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && pass_q[DQ_LATENCY] |-> result == value_q[DQ_LATENCY]);

  // Every NaN the lane computes is the canonical quiet NaN
  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !pass_q[DQ_LATENCY] && result[30:23] == 8'hff && result[22:0] != '0 |->
      result == FP32_QNAN);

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

bind hgm_dequant hgm_dequant_chk u_dequant_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .in_valid  (in_valid),
    .pass      (pass),
    .pass_value(pass_value),
    .valid_q   (valid_q),
    .out_valid (out_valid),
    .result    (result)
);
