// Skid buffer checker

// A checker takes whole buses and looks only at the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
module hgm_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Output side keeps valid and data until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // A full buffer refuses input
  a_ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !in_ready |=> out_valid);

endmodule

bind hgm_skid hgm_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
