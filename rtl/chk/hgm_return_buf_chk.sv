// Return buffer checker

module hgm_return_buf_chk
  import hgm_pkg::*;
#(
    parameter int RB_SLOTS = 512,
    parameter int NUM_TAGS = 128,
    parameter int JOB_BITS = QUEUE_W + JSLOT_W,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int TAG_BITS = $clog2(NUM_TAGS),
    localparam int JOBS = 1 << JOB_BITS
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           burst_valid,
    input burst_t                         burst_entry,
    input logic       [     TAG_BITS-1:0] write_tag,
    input logic       [     NUM_TAGS-1:0] tag_live,
    input logic       [     NUM_TAGS-1:0] tag_dead,
    input logic       [     RB_SLOTS-1:0] slot_filled,
    input logic                           land,
    input logic       [    SLOT_BITS-1:0] land_slot,
    input logic       [    SLOT_BITS-1:0] head_slot,
    input logic       [     TAG_BITS-1:0] head_tag,
    input logic       [    SLOT_BITS-1:0] head_tag_slot,
    input logic       [BURST_BEATS_W-1:0] head_beat,
    input logic       [BURST_BEATS_W-1:0] head_tag_beats,
    input logic                           release_go,
    input logic                           release_read,
    input logic       [         JOBS-1:0] abort_mask,
    input logic       [     JOB_BITS-1:0] head_owner,
    input logic                           read_valid,
    input logic       [              1:0] out_count,
    input logic                           beat_valid,
    input logic                           beat_ready,
    input beat_info_t                     beat_info,
    input logic       [GATHER_DATA_W-1:0] beat_data
);

  // Every slot is filled once between two releases
  a_land_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> !slot_filled[land_slot]);

  a_land_not_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      land && release_go |-> land_slot != head_slot);

  // A slot is consumed once, in ring order
  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n) release_go |-> slot_filled[head_slot]);

  a_release_clears :
  assert property (@(posedge clk) disable iff (!rst_n) release_go |=> !slot_filled[$past(
      head_slot
  )]);

  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) release_go |=> head_slot == $past(
      head_slot
  ) + 1'b1);

  a_head_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !release_go |=> head_slot == $past(
      head_slot
  ));

  // The filled head slot is the next beat of the head tag's burst
  a_head_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_filled[head_slot] |->
      tag_live[head_tag] && head_slot == head_tag_slot + SLOT_BITS'(head_beat)
      && head_beat < head_tag_beats);

  // No tag is reused before its last beat is released
  a_tag_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> !tag_live[write_tag]);

  // Burst table entries describe a part of their request
  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> burst_entry.beats != '0
      && BEATS_W'(burst_entry.beats) <= burst_entry.meta.beats
      && (!(burst_entry.first_burst && burst_entry.last_burst)
          || BEATS_W'(burst_entry.beats) == burst_entry.meta.beats));

  a_burst_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |->
      !slot_filled[SLOT_BITS'(burst_entry.slot)]);

  // Dead beats and beats of jobs under abort stay in the buffer
  a_dead_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_read |-> !tag_dead[head_tag] && !abort_mask[head_owner]);

  // Output FIFO never overflows
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> out_count < 2'd3);

  // Beat handshake
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_info
  ) && $stable(
      beat_data
  ));

  a_beat_not_in_reset :
  assert property (@(posedge clk) !rst_n |-> !beat_valid);

  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_info.index < beat_info.meta.beats && !beat_info.err);

endmodule

bind hgm_return_buf hgm_return_buf_chk #(
    .RB_SLOTS(RB_SLOTS),
    .NUM_TAGS(NUM_TAGS),
    .JOB_BITS(JOB_BITS)
) u_return_buf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .burst_valid   (burst.valid),
    .burst_entry   (burst.entry),
    .write_tag     (write_tag),
    .tag_live      (tag_live),
    .tag_dead      (tag_dead),
    .slot_filled   (slot_filled),
    .land          (land),
    .land_slot     (land_slot),
    .head_slot     (head_slot),
    .head_tag      (head_tag),
    .head_tag_slot (tag_slot[head_tag]),
    .head_beat     (head_beat),
    .head_tag_beats(tag_beats[head_tag]),
    .release_go    (release_go),
    .release_read  (release_read),
    .abort_mask    (abort_mask),
    .head_owner    (head_owner),
    .read_valid    (read_valid),
    .out_count     (out_count),
    .beat_valid    (beat.valid),
    .beat_ready    (beat.ready),
    .beat_info     (beat.info),
    .beat_data     (beat.data)
);
