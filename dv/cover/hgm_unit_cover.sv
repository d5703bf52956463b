// Unit cover points

// Special weights and the interlock in the reduction
module hgm_reduce_cover
  import hgm_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      vec_valid,
    input logic      vec_ready,
    input vec_info_t vec_info,
    input logic      in_valid,
    input logic      in_aborted,
    input logic      hazard
);

  logic vec_fire;
  logic [7:0] weight_exp;
  logic [22:0] weight_frac;

  assign vec_fire = rst_n && vec_valid && vec_ready && vec_info.meta.mode != MODE_MAX;
  assign weight_exp = vec_info.meta.weight[30:23];
  assign weight_frac = vec_info.meta.weight[22:0];

  nan_weight: cover property (@(posedge clk) vec_fire && weight_exp == 8'hff && weight_frac != '0);
  inf_weight: cover property (@(posedge clk) vec_fire && weight_exp == 8'hff && weight_frac == '0);
  subnormal_weight: cover property (@(posedge clk)
      vec_fire && weight_exp == 8'h00 && weight_frac != '0);
  interlock_stall: cover property (@(posedge clk) rst_n && in_valid && !in_aborted && hazard);

endmodule

// Dropped doorbells in the register block
module hgm_regs_cover
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_QUEUES-1:0] queue_write,
    input logic                  write_window_reg,
    input logic [           7:0] write_offset,
    input logic [NUM_QUEUES-1:0] doorbell_ok
);

  localparam logic [7:0] DOORBELL_OFFSET = 8'h14;

  doorbell_dropped: cover property (@(posedge clk)
      rst_n && !write_window_reg && write_offset == DOORBELL_OFFSET
      && (queue_write & ~doorbell_ok) != '0);

endmodule

// Address check faults, reached only by forcing a mismatch in the unit test
module hgm_gather_issue_cover
  import hgm_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   fault_valid,
    input fault_t fault_info
);

  fault_ADDR_CHECK: cover property (@(posedge clk)
      rst_n && fault_valid && fault_info.code == FAULT_ADDR_CHECK);

endmodule

bind hgm_reduce hgm_reduce_cover u_reduce_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .vec_valid (vec.valid),
    .vec_ready (vec.ready),
    .vec_info  (vec.info),
    .in_valid  (in_valid),
    .in_aborted(in_aborted),
    .hazard    (hazard)
);

bind hgm_regs hgm_regs_cover #(
    .NUM_QUEUES(NUM_QUEUES)
) u_regs_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .queue_write     (queue_write),
    .write_window_reg(write_window_reg),
    .write_offset    (write_offset),
    .doorbell_ok     (doorbell_ok)
);

bind hgm_gather_issue hgm_gather_issue_cover u_gather_issue_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .fault_valid(fault.valid[FSRC_GATHER]),
    .fault_info (fault.info[FSRC_GATHER])
);
