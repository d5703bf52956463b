// Reduction checker

module hgm_reduce_chk
  import hgm_pkg::*;
  import hgm_dp_pkg::FMA_LATENCY;
  import hgm_dp_pkg::FMA_ADDEND_STAGE;
#(
    parameter  int ACC_VECTORS = 256,
    parameter  int NUM_QUEUES  = 16,
    localparam int ADDR_BITS   = (ACC_VECTORS > 1) ? $clog2(ACC_VECTORS) : 1,
    localparam int LAST_STAGE  = FMA_LATENCY
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      advance,
    input logic      [ LANES + 2-1:0]                advance_copy,
    input logic                                      accept,
    input logic      [ ADDR_BITS-1:0]                in_addr,
    input logic      [  LAST_STAGE:1]                stage_valid,
    input logic      [  LAST_STAGE:1]                stage_writes,
    input logic      [  LAST_STAGE:1]                stage_reads,
    input logic      [  LAST_STAGE:1][ADDR_BITS-1:0] stage_addr,
    input logic                                      fwd_now_q,
    input logic                                      fwd_late_q,
    input logic      [     LANES-1:0]                lane_valid,
    input logic                                      vec_valid,
    input logic                                      vec_ready,
    input vec_info_t                                 vec_info,
    input logic                                      final_valid,
    input logic                                      final_ready,
    input vec_info_t                                 final_info,
    input vec_t                                      final_data,
    input logic      [NUM_QUEUES-1:0]                holds_aborted,
    input logic      [NUM_QUEUES-1:0]                drained
);

  localparam int READER = FMA_ADDEND_STAGE;
  localparam int SEQ_W = 16;

  logic late_writes;
  logic [ADDR_BITS-1:0] late_addr;
  logic [LAST_STAGE-1:READER+1] missed_hit;
  logic now_hit;
  logic late_hit;

  // Every stall copy agrees with the master
  a_stall_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance_copy == {(LANES + 2) {advance}});

  // Model the write one advance after it leaves the lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_writes <= 1'b0;
    end else if (advance) begin
      late_writes <= stage_writes[LAST_STAGE];
      late_addr   <= stage_addr[LAST_STAGE];
    end
  end

  // Older writes to the address of the reading operation
  always_comb begin
    for (int stage = READER + 1; stage < LAST_STAGE; stage++) begin
      missed_hit[stage] = stage_writes[stage] && stage_addr[stage] == stage_addr[READER];
    end
  end
  assign now_hit  = stage_writes[LAST_STAGE] && stage_addr[LAST_STAGE] == stage_addr[READER];
  assign late_hit = late_writes && late_addr == stage_addr[READER];

  // No older write is between the read and the lane output
  a_no_missed_write :
  assert property (@(posedge clk) disable iff (!rst_n) stage_reads[READER] |-> missed_hit == '0);

  // The youngest older write is forwarded, and only on a hit
  a_forward_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_reads[READER] |-> fwd_now_q == now_hit);
  a_forward_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_reads[READER] && !now_hit |-> fwd_late_q == late_hit);

  // Lane valid copies agree with the control pipeline
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid == {LANES{stage_valid[LAST_STAGE]}});

  // Chain order per accumulator address: operations leave in the order
  // they entered
  logic [SEQ_W-1:0] entered[ACC_VECTORS];
  logic [SEQ_W-1:0] retired[ACC_VECTORS];
  logic [LAST_STAGE:1][SEQ_W-1:0] stage_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int addr = 0; addr < ACC_VECTORS; addr++) begin
        entered[addr] <= '0;
        retired[addr] <= '0;
      end
    end else if (advance) begin
      if (accept) begin
        entered[in_addr] <= entered[in_addr] + 1'b1;
      end
      if (stage_valid[LAST_STAGE]) begin
        retired[stage_addr[LAST_STAGE]] <= retired[stage_addr[LAST_STAGE]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_seq <= {stage_seq[LAST_STAGE-1:1], entered[in_addr]};
    end
  end

  a_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && stage_valid[LAST_STAGE] |->
      stage_seq[LAST_STAGE] == retired[stage_addr[LAST_STAGE]]);

  // Handshakes on both vector ports
  hgm_handshake_chk #(
      .WIDTH($bits(vec_info_t))
  ) u_vec_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(vec_valid),
      .ready(vec_ready),
      .data (vec_info)
  );

  hgm_handshake_chk #(
      .WIDTH($bits(vec_info_t) + $bits(vec_t))
  ) u_final_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(final_valid),
      .ready(final_ready),
      .data ({final_info, final_data})
  );

  // Nothing is accepted from the edge after rst_n is sampled low
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !vec_ready);

  // The drain report is the held check of exactly one cycle before, and
  // reads drained in the cycle after a reset
  logic [NUM_QUEUES-1:0] holds_before;
  logic live_before;

  always_ff @(posedge clk) begin
    holds_before <= holds_aborted;
    live_before  <= rst_n;
  end

  a_drained_lag :
  assert property (@(posedge clk) disable iff (!rst_n) live_before |-> drained == ~holds_before);
  a_drained_after_reset :
  assert property (@(posedge clk) !rst_n |=> drained == '1);

endmodule

bind hgm_reduce hgm_reduce_chk #(
    .ACC_VECTORS(ACC_VECTORS),
    .NUM_QUEUES (NUM_QUEUES)
) u_reduce_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .advance_copy (advance_copy),
    .accept       (accept),
    .in_addr      (in_addr),
    .stage_valid  (stage_valid),
    .stage_writes (stage_writes),
    .stage_reads  (stage_reads),
    .stage_addr   (stage_addr),
    .fwd_now_q    (fwd_now_q),
    .fwd_late_q   (fwd_late_q),
    .lane_valid   (lane_valid),
    .vec_valid    (vec.valid),
    .vec_ready    (vec.ready),
    .vec_info     (vec.info),
    .final_valid  (final_vec.valid),
    .final_ready  (final_vec.ready),
    .final_info   (final_vec.info),
    .final_data   (final_vec.data),
    .holds_aborted(holds_aborted),
    .drained      (abort.drained[DRAIN_REDUCE])
);
