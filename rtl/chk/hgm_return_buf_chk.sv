// Return buffer checker

module hgm_return_buf_chk
  import hgm_pkg::*;
#(
    parameter int RB_SLOTS = 512,
    parameter int NUM_TAGS = 128,
    parameter int JOB_BITS = QUEUE_W + JSLOT_W,
    parameter int HEAD_BOUND = 2,
    parameter int READY_GAP = 2,
    parameter int ARRIVAL_GAP = 3,
    parameter int RING_BOUND = 6,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int TAG_BITS = $clog2(NUM_TAGS),
    localparam int JOBS = 1 << JOB_BITS,
    localparam int WAIT_BITS = 5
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
    input logic       [    SLOT_BITS-1:0] land_tag_slot,
    input logic       [BURST_BEATS_W-1:0] land_tag_count,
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
    input logic                           out_in_ready,
    input logic       [              1:0] out_read,
    input logic       [              1:0] out_write,
    input logic                           beat_valid,
    input logic                           beat_ready,
    input beat_info_t                     beat_info,
    input logic       [GATHER_DATA_W-1:0] beat_data,
    input logic                           ar_valid,
    input logic                           ar_ready,
    input logic       [  GATHER_ID_W-1:0] ar_id,
    input logic                           r_valid,
    input logic       [  GATHER_ID_W-1:0] r_id,
    input logic                           burst_end,
    input logic                           free_beat_valid,
    input logic                           free_slot_valid,
    input logic                           free_tag_valid,
    input logic                           gather_id_error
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

  // A beat lands at its burst's base slot plus the beats already landed
  a_land_at_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      land |-> land_slot == land_tag_slot + SLOT_BITS'(land_tag_count));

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
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> out_count < 2'd3 && out_in_ready);

  // Output FIFO indices stay below its depth
  a_out_index :
  assert property (@(posedge clk) disable iff (!rst_n) out_read < 2'd3 && out_write < 2'd3);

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

  typedef logic [SLOT_BITS-1:0] slot_index_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;

  // Track the rings as the arbiter sees them
  tag_index_t tag_tail;
  slot_index_t slot_tail;
  logic [TAG_BITS:0] tags_held;
  logic [SLOT_BITS:0] slots_held;
  slot_index_t write_slot;
  tag_index_t tag_oldest;
  slot_index_t slot_oldest;

  assign write_slot  = slot_index_t'(burst_entry.slot);
  assign tag_oldest  = tag_tail - tag_index_t'(tags_held);
  assign slot_oldest = slot_tail - slot_index_t'(slots_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_tail   <= '0;
      slot_tail  <= '0;
      tags_held  <= '0;
      slots_held <= '0;
    end else begin
      if (burst_valid) begin
        tag_tail  <= write_tag + 1'b1;
        slot_tail <= write_slot + slot_index_t'(burst_entry.beats);
      end
      tags_held <= tags_held + (TAG_BITS + 1)'(burst_valid) - (TAG_BITS + 1)'(free_tag_valid);
      slots_held <= slots_held + (burst_valid ? (SLOT_BITS + 1)'(burst_entry.beats) : '0)
          - (SLOT_BITS + 1)'(free_slot_valid);
    end
  end

  // Mirror the burst table and the slots
  logic [NUM_TAGS-1:0] shadow_live;
  logic [NUM_TAGS-1:0] shadow_sent;
  slot_index_t shadow_base[NUM_TAGS];
  logic [BURST_BEATS_W-1:0] shadow_size[NUM_TAGS];
  logic [BURST_BEATS_W-1:0] shadow_arrived[NUM_TAGS];
  logic [RB_SLOTS-1:0] shadow_owned;
  logic [RB_SLOTS-1:0] shadow_filled;
  tag_index_t shadow_owner[RB_SLOTS];
  logic [SLOT_BITS:0] owned_count;
  logic [RB_SLOTS-1:0] write_mask;

  always_comb begin
    slot_index_t offset;
    write_mask = '0;
    for (int s = 0; s < RB_SLOTS; s++) begin
      offset = slot_index_t'(s) - write_slot;
      if (int'(offset) < int'(burst_entry.beats)) begin
        write_mask[s] = burst_valid;
      end
    end
  end

  // Classify each R beat by its tag
  tag_index_t r_tag;
  tag_index_t ar_tag;
  logic r_known;
  slot_index_t r_slot;

  assign r_tag = tag_index_t'(r_id);
  assign ar_tag = tag_index_t'(ar_id);
  assign r_known = {1'b0, r_id} < (GATHER_ID_W + 1)'(NUM_TAGS) && shadow_live[r_tag]
      && shadow_sent[r_tag] && shadow_arrived[r_tag] != shadow_size[r_tag];
  assign r_slot = shadow_base[r_tag] + slot_index_t'(shadow_arrived[r_tag]);

  // Hold beats on their way to land
  logic pend_valid;
  logic pend_unknown;
  tag_index_t pend_tag;
  slot_index_t pend_slot;
  logic landed_seen;
  logic unknown_seen;
  logic released_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_unknown <= 1'b0;
      landed_seen <= 1'b0;
      unknown_seen <= 1'b0;
      released_seen <= 1'b0;
    end else begin
      pend_valid <= r_valid && r_known;
      pend_unknown <= r_valid && !r_known;
      landed_seen <= pend_valid;
      unknown_seen <= pend_unknown;
      released_seen <= release_go;
    end
  end

  always_ff @(posedge clk) begin
    pend_tag  <= r_tag;
    pend_slot <= r_slot;
  end

  // Update the shadow: release, then arrival, write and landing
  tag_index_t head_shadow_tag;
  slot_index_t head_index;
  logic [BURST_BEATS_W-1:0] head_size;

  assign head_shadow_tag = shadow_owner[head_slot];
  assign head_index = head_slot - shadow_base[head_shadow_tag];
  assign head_size = shadow_size[head_shadow_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live   <= '0;
      shadow_sent   <= '0;
      shadow_owned  <= '0;
      shadow_filled <= '0;
      owned_count   <= '0;
    end else begin
      owned_count <= owned_count + (burst_valid ? (SLOT_BITS + 1)'(burst_entry.beats) : '0)
          - (SLOT_BITS + 1)'(release_go);

      if (release_go) begin
        shadow_owned[head_slot]  <= 1'b0;
        shadow_filled[head_slot] <= 1'b0;
        if (int'(head_index) == int'(head_size) - 1) begin
          shadow_live[head_shadow_tag] <= 1'b0;
        end
      end

      if (r_valid && r_known) begin
        shadow_arrived[r_tag] <= shadow_arrived[r_tag] + 1'b1;
      end

      if (ar_valid && ar_ready) begin
        shadow_sent[ar_tag] <= 1'b1;
      end

      if (burst_valid) begin
        shadow_live[write_tag] <= 1'b1;
        shadow_sent[write_tag] <= 1'b0;
        shadow_base[write_tag] <= write_slot;
        shadow_size[write_tag] <= burst_entry.beats;
        shadow_arrived[write_tag] <= '0;
        for (int s = 0; s < RB_SLOTS; s++) begin
          if (write_mask[s]) begin
            shadow_owned[s]  <= 1'b1;
            shadow_filled[s] <= 1'b0;
            shadow_owner[s]  <= write_tag;
          end
        end
      end

      if (pend_valid) begin
        shadow_filled[pend_slot] <= 1'b1;
      end
    end
  end

  // Count stalls of the consumer and of the head beat. The gap counters
  // saturate one past their gap, so a long stall keeps the window closed.
  logic head_hungry;
  logic head_arrives;
  logic fair;
  logic [WAIT_BITS-1:0] ready_wait;
  logic [WAIT_BITS-1:0] arrival_wait;
  logic [WAIT_BITS-1:0] head_wait;
  logic [WAIT_BITS-1:0] ring_wait;

  assign head_hungry = shadow_owned[head_slot] && !shadow_filled[head_slot]
      && !(pend_valid && pend_slot == head_slot);
  assign head_arrives = r_valid && r_known && r_slot == head_slot;
  assign fair = int'(ready_wait) <= READY_GAP && int'(arrival_wait) <= ARRIVAL_GAP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_wait   <= '0;
      arrival_wait <= '0;
      head_wait    <= '0;
      ring_wait    <= '0;
    end else begin
      if (!(beat_valid && !beat_ready)) begin
        ready_wait <= '0;
      end else if (int'(ready_wait) <= READY_GAP) begin
        ready_wait <= ready_wait + 1'b1;
      end
      if (!(head_hungry && !head_arrives)) begin
        arrival_wait <= '0;
      end else if (int'(arrival_wait) <= ARRIVAL_GAP) begin
        arrival_wait <= arrival_wait + 1'b1;
      end
      if (slot_filled[head_slot] && !release_go) begin
        head_wait <= head_wait + WAIT_BITS'(beat_ready);
      end else begin
        head_wait <= '0;
      end
      if (owned_count != '0 && !release_go && fair) begin
        ring_wait <= ring_wait + 1'b1;
      end else begin
        ring_wait <= '0;
      end
    end
  end

  // Check that each AR follows the table write of its live tag, once
  a_ar_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready |-> {1'b0, ar_id} < (GATHER_ID_W + 1)'(NUM_TAGS)
      && shadow_live[ar_tag] && !shadow_sent[ar_tag]);

  // Check the ring order of burst writes
  a_write_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> write_tag == tag_tail && write_slot == slot_tail);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> int'(burst_entry.beats) + int'(slots_held) - int'(free_slot_valid) <= RB_SLOTS
      && int'(tags_held) - int'(free_tag_valid) < NUM_TAGS);

  // Check that each expected beat fills its own slot once
  a_land_expected :
  assert property (@(posedge clk) disable iff (!rst_n) land == pend_valid);

  a_land_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid |-> land_slot == pend_slot);

  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid |-> shadow_owned[pend_slot] && !shadow_filled[pend_slot]
      && shadow_owner[pend_slot] == pend_tag);

  a_filled_match :
  assert property (@(posedge clk) disable iff (!rst_n) slot_filled == shadow_filled);

  a_beat_event :
  assert property (@(posedge clk) disable iff (!rst_n) free_beat_valid == landed_seen);

  // Check that an unknown ID is flagged and touches no slot
  a_unknown_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) pend_unknown |-> !land);

  a_unknown_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) gather_id_error == unknown_seen);

  // Check that slots leave once, filled and in ring order
  a_release_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) release_go |-> shadow_filled[head_slot]);

  a_release_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_slot == slot_tail - slot_index_t'(owned_count));

  a_release_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_go |-> head_tag == head_shadow_tag && int'(head_beat) == int'(head_index)
      && burst_end == (int'(head_index) == int'(head_size) - 1));

  a_slot_event :
  assert property (@(posedge clk) disable iff (!rst_n) free_slot_valid == released_seen);

  a_slot_free_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_slot_valid |-> slots_held > owned_count && !shadow_owned[slot_oldest]);

  a_write_slots_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (write_mask & shadow_owned) == '0);

  // Check that a tag is reused only after its last beat leaves
  a_tag_live_match :
  assert property (@(posedge clk) disable iff (!rst_n) tag_live == shadow_live);

  a_tag_free_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_tag_valid |-> tags_held != '0 && !shadow_live[tag_oldest]);

  a_write_tag_idle :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> !shadow_live[write_tag]);

  // Check the bounded waits. The ring wait counts only cycles in which the
  // consumer and the head beat keep to their gaps.
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n) int'(head_wait) < HEAD_BOUND);

  a_ring_progress :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_wait) < RING_BOUND);

endmodule

bind hgm_return_buf hgm_return_buf_chk #(
    .RB_SLOTS(RB_SLOTS),
    .NUM_TAGS(NUM_TAGS),
    .JOB_BITS(JOB_BITS)
) u_return_buf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .burst_valid    (burst.valid),
    .burst_entry    (burst.entry),
    .write_tag      (write_tag),
    .tag_live       (tag_live),
    .tag_dead       (tag_dead),
    .slot_filled    (slot_filled),
    .land           (land),
    .land_slot      (land_slot),
    .land_tag_slot  (tag_slot[in_tag]),
    .land_tag_count (tag_count[in_tag]),
    .head_slot      (head_slot),
    .head_tag       (head_tag),
    .head_tag_slot  (tag_slot[head_tag]),
    .head_beat      (head_beat),
    .head_tag_beats (tag_beats[head_tag]),
    .release_go     (release_go),
    .release_read   (release_read),
    .abort_mask     (abort_mask),
    .head_owner     (head_owner),
    .read_valid     (read_valid),
    .out_count      (out_count),
    .out_in_ready   (out_in_ready),
    .out_read       (u_out_fifo.read_index),
    .out_write      (u_out_fifo.write_index),
    .beat_valid     (beat.valid),
    .beat_ready     (beat.ready),
    .beat_info      (beat.info),
    .beat_data      (beat.data),
    .ar_valid       (m_gather_arvalid),
    .ar_ready       (m_gather_arready),
    .ar_id          (m_gather_arid),
    .r_valid        (m_gather_rvalid),
    .r_id           (m_gather_rid),
    .burst_end      (burst_end),
    .free_beat_valid(free.beat_valid),
    .free_slot_valid(free.slot_valid),
    .free_tag_valid (free.tag_valid),
    .gather_id_error(status.gather_id_error)
);
