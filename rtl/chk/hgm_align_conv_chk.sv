// Aligner and converter checker

module hgm_align_conv_chk
  import hgm_pkg::*;
  import hgm_dp_pkg::FMA_LATENCY;
#(
    localparam int LAST_STAGE = FMA_LATENCY + 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      advance,
    input logic                      emit,
    input logic                      consume,
    input logic       [LAST_STAGE:1] stage_valid,
    input logic       [   LANES-1:0] lane_valid,
    input logic                      beat_valid,
    input logic                      beat_ready,
    input beat_info_t                beat_info,
    input logic                      vec_valid,
    input logic                      vec_ready,
    input vec_info_t                 vec_info,
    input vec_t                      vec_data
);

  // Lane valid copies agree with the control pipeline
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid == {LANES{stage_valid[LAST_STAGE]}});

  // A vector is emitted only while the pipeline advances, from a beat
  // that is present
  a_emit_advances :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> advance && beat_valid);

  // A beat is taken only with valid
  a_consume_valid :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> beat_valid);

  // Vectors of one request leave in index order
  logic last_vec_seen;
  logic [VEC_IN_SLICE_W-1:0] next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (vec_valid && vec_ready) begin
      next_index <= vec_info.last_vec ? '0 : vec_info.vec_index + 1'b1;
    end
  end

  assign last_vec_seen = next_index == '0;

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

  // Nothing is taken in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !beat_ready);

endmodule

bind hgm_align_conv hgm_align_conv_chk u_align_conv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .advance    (advance),
    .emit       (emit),
    .consume    (consume),
    .stage_valid(stage_valid),
    .lane_valid (lane_valid),
    .beat_valid (beat.valid),
    .beat_ready (beat.ready),
    .beat_info  (beat.info),
    .vec_valid  (vec.valid),
    .vec_ready  (vec.ready),
    .vec_info   (vec.info),
    .vec_data   (vec.data)
);
