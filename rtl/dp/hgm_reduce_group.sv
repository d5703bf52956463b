// Reduction lane group

module hgm_reduce_group
  import hgm_dp_pkg::FP32_POS_ZERO;
  import hgm_dp_pkg::FP32_NEG_INF;
#(
    parameter  int GROUP_LANES = 8,
    parameter  int ACC_VECTORS = 256,
    localparam int GROUP_BITS  = GROUP_LANES * 32,
    localparam int ADDR_BITS   = (ACC_VECTORS > 1) ? $clog2(ACC_VECTORS) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [ GROUP_BITS-1:0] in_data,
    input  logic                   in_main_load,
    input  logic                   in_spare_load,
    input  logic                   in_spare_full,
    input  logic [GROUP_LANES-1:0] lane_advance,
    input  logic                   late_advance,
    input  logic                   accept,
    input  logic                   op_max,
    input  logic [           31:0] weight,
    input  logic                   addend_first,
    input  logic                   addend_max,
    input  logic                   fwd_now,
    input  logic                   fwd_late,
    input  logic                   acc_read_en,
    input  logic [  ADDR_BITS-1:0] acc_read_addr,
    input  logic                   acc_write_en,
    input  logic [  ADDR_BITS-1:0] acc_write_addr,
    output logic [GROUP_LANES-1:0] lane_valid,
    input  logic                   out_main_load,
    input  logic                   out_spare_load,
    input  logic                   out_spare_full,
    output logic [ GROUP_BITS-1:0] out_data
);

  logic [GROUP_BITS-1:0] in_main;
  logic [GROUP_BITS-1:0] in_spare;
  logic [GROUP_BITS-1:0] out_spare;
  logic [GROUP_BITS-1:0] lane_result;
  logic [GROUP_BITS-1:0] result_late_q;
  logic [GROUP_BITS-1:0] acc_read;
  logic [GROUP_BITS-1:0] acc_old;

  // Input skid entries of this group's lanes
  always_ff @(posedge clk) begin
    if (in_main_load) begin
      in_main <= in_spare_full ? in_spare : in_data;
    end
    if (in_spare_load) begin
      in_spare <= in_data;
    end
  end

  // Keep the result one advance after it leaves the lanes, for forwarding
  always_ff @(posedge clk) begin
    if (late_advance) begin
      result_late_q <= lane_result;
    end
  end

  hgm_ram_1r1w #(
      .WIDTH(GROUP_BITS),
      .DEPTH(ACC_VECTORS)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (acc_write_en),
      .wr_addr(acc_write_addr),
      .wr_data(lane_result),
      .rd_en  (acc_read_en),
      .rd_addr(acc_read_addr),
      .rd_data(acc_read)
  );

  // Old value: +0 for a first sum, -Inf for a first max (max(-Inf, x) is x
  // with NaN made canonical), else forwarded or read
  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      if (addend_first) begin
        acc_old[lane*32+:32] = addend_max ? FP32_NEG_INF : FP32_POS_ZERO;
      end else if (fwd_now) begin
        acc_old[lane*32+:32] = lane_result[lane*32+:32];
      end else if (fwd_late) begin
        acc_old[lane*32+:32] = result_late_q[lane*32+:32];
      end else begin
        acc_old[lane*32+:32] = acc_read[lane*32+:32];
      end
    end
  end

  // FMA lanes
  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    hgm_fma32 u_fma (
        .clk      (clk),
        .rst_n    (rst_n),
        .advance  (lane_advance[lane]),
        .in_valid (accept),
        .op_max   (op_max),
        .a        (weight),
        .b        (in_main[lane*32+:32]),
        .addend   (acc_old[lane*32+:32]),
        .out_valid(lane_valid[lane]),
        .result   (lane_result[lane*32+:32])
    );
  end

  // Output skid entries of this group's lanes
  always_ff @(posedge clk) begin
    if (out_main_load) begin
      out_data <= out_spare_full ? out_spare : lane_result;
    end
    if (out_spare_load) begin
      out_spare <= lane_result;
    end
  end

endmodule
