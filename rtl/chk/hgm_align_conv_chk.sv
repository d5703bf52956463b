// Aligner and converter checker

module hgm_align_conv_chk
  import hgm_pkg::*;
  import hgm_dp_pkg::DQ_LATENCY;
#(
    parameter  int NUM_QUEUES = MAX_QUEUES,
    localparam int LAST_STAGE = DQ_LATENCY + 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       advance,
    input logic       [ LANES + 1-1:0]                advance_copy,
    input logic                                       emit,
    input logic                                       consume,
    input logic                                       in_full,
    input logic                                       spare_full,
    input logic       [  LAST_STAGE:1]                stage_valid,
    input logic       [     LANES-1:0]                lane_valid,
    input logic                                       beat_valid,
    input logic                                       beat_ready,
    input beat_info_t                                 beat_info,
    input logic                                       vec_valid,
    input logic                                       vec_ready,
    input vec_info_t                                  vec_info,
    input vec_t                                       vec_data,
    input logic       [NUM_QUEUES-1:0][JOB_SLOTS-1:0] abort_jobs
);

  // Lane valid copies agree with the control pipeline
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid == {LANES{stage_valid[LAST_STAGE]}});

  // Every stall copy agrees with the master
  a_stall_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance_copy == {(LANES + 1) {advance}});

  // A vector is emitted only while the pipeline advances, from a beat
  // that is present
  a_emit_advances :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> advance && in_full);

  // Only a registered beat is consumed
  a_consume_full :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> in_full);

  // The skid entry fills only behind a held input register
  a_spare_behind_full :
  assert property (@(posedge clk) disable iff (!rst_n) spare_full |-> in_full);

  // A beat is taken whenever the skid entry is empty, from the second cycle
  // after reset
  a_ready_when_spare_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !spare_full && $past(rst_n) |-> beat_ready);

  // A beat is taken whenever the input register is empty, from the second
  // cycle after reset
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !in_full && $past(rst_n) |-> beat_ready);

  // Vectors of one request leave in index order. A request of an aborted
  // job may stop short, so any vector can follow one of its vectors. The abort
  // can begin after the last vector that left, so it is watched until the next.
  logic last_vec_seen;
  logic cut_short;
  logic [VEC_IN_SLICE_W-1:0] next_index;
  logic [QUEUE_W-1:0] open_qid;
  logic [JSLOT_W-1:0] open_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
      cut_short  <= 1'b0;
      open_qid   <= '0;
      open_job   <= '0;
    end else if (vec_valid && vec_ready) begin
      next_index <= vec_info.last_vec ? '0 : vec_info.vec_index + 1'b1;
      cut_short  <= abort_jobs[vec_info.meta.qid][vec_info.meta.job];
      open_qid   <= vec_info.meta.qid;
      open_job   <= vec_info.meta.job;
    end else if (abort_jobs[open_qid][open_job]) begin
      cut_short <= 1'b1;
    end
  end

  assign last_vec_seen = next_index == '0 || cut_short;

  a_vector_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid |-> vec_info.vec_index == next_index || (last_vec_seen && vec_info.vec_index == '0));

  // Handshakes on both ports
  hgm_handshake_chk #(
      .WIDTH($bits(beat_info_t))
  ) u_beat_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(beat_valid),
      .ready(beat_ready),
      .data (beat_info)
  );

  hgm_handshake_chk #(
      .WIDTH($bits(vec_info_t) + $bits(vec_t))
  ) u_vec_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(vec_valid),
      .ready(vec_ready),
      .data ({vec_info, vec_data})
  );

  // Nothing is taken from the edge after rst_n is sampled low
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !beat_ready);

endmodule

bind hgm_align_conv hgm_align_conv_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_align_conv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .advance_copy(advance_copy),
    .emit        (emit),
    .consume     (consume),
    .in_full     (in_full),
    .spare_full  (spare_full),
    .stage_valid (stage_valid),
    .lane_valid  (lane_valid),
    .beat_valid  (beat.valid),
    .beat_ready  (beat.ready),
    .beat_info   (beat.info),
    .vec_valid   (vec.valid),
    .vec_ready   (vec.ready),
    .vec_info    (vec.info),
    .vec_data    (vec.data),
    .abort_jobs  (abort_jobs)
);
