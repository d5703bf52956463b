// Return buffer slot and tag proofs

module hgm_return_buf_formal
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 2,
    parameter int RB_SLOTS = 8,
    parameter int NUM_TAGS = 4,
    parameter bit UNKNOWN_IDS = 1'b0,
    parameter bit CHECK_SLOTS = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b0,
    parameter int HEAD_BOUND = 2,
    parameter int READY_GAP = 2,
    parameter int ARRIVAL_GAP = 3,
    parameter int RING_BOUND = 6,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int TAG_BITS = $clog2(NUM_TAGS),
    localparam int WAIT_BITS = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                      write_valid,
    input logic  [BURST_BEATS_W-1:0] write_beats,
    input logic                      write_first,
    input logic                      write_last,
    input meta_t                     write_meta,

    input logic ar_fire,

    input logic                   r_valid,
    input logic [GATHER_ID_W-1:0] r_id,
    input logic [            1:0] r_resp,
    input logic                   r_last,

    input logic beat_ready,

    input logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] abort_jobs,
    input logic [NUM_QUEUES-1:0]                abort_flush
);

  typedef logic [SLOT_BITS-1:0] slot_index_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;

  hgm_burst_if burst ();
  hgm_beat_if beat ();
  hgm_free_if free ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();
  hgm_status_if #(.NUM_QUEUES(NUM_QUEUES)) status ();

  logic r_ready;
  logic [GATHER_ID_W-1:0] ar_id;

  hgm_return_buf #(
      .NUM_QUEUES(NUM_QUEUES),
      .RB_SLOTS  (RB_SLOTS),
      .NUM_TAGS  (NUM_TAGS)
  ) u_return_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_gather_arvalid(ar_fire),
      .m_gather_arready(1'b1),
      .m_gather_arid   (ar_id),
      .m_gather_rvalid (r_valid),
      .m_gather_rready (r_ready),
      .m_gather_rid    (r_id),
      .m_gather_rdata  ('0),
      .m_gather_rresp  (r_resp),
      .m_gather_rlast  (r_last),
      .burst           (burst.ret),
      .beat            (beat.src),
      .free            (free.ret),
      .fault           (fault.src),
      .abort           (abort.unit),
      .status          (status.return_src)
  );

  // Drive the aborts
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_abort
    assign abort.jobs[q]  = abort_jobs[q];
    assign abort.state[q] = QSTATE_ACTIVE;
  end

  assign abort.flush = abort_flush;
  assign abort.release_q = '0;
  assign beat.ready = beat_ready;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Track the arbiter rings
  tag_index_t tag_tail;
  slot_index_t slot_tail;
  logic [TAG_BITS:0] tags_held;
  logic [SLOT_BITS:0] slots_held;
  tag_index_t tag_oldest;
  slot_index_t slot_oldest;

  assign tag_oldest  = tag_tail - tag_index_t'(tags_held);
  assign slot_oldest = slot_tail - slot_index_t'(slots_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_tail   <= '0;
      slot_tail  <= '0;
      tags_held  <= '0;
      slots_held <= '0;
    end else begin
      if (write_valid) begin
        tag_tail  <= tag_tail + 1'b1;
        slot_tail <= slot_tail + slot_index_t'(write_beats);
      end
      tags_held <= tags_held + (TAG_BITS + 1)'(write_valid) - (TAG_BITS + 1)'(free.tag_valid);
      slots_held <= slots_held + (write_valid ? (SLOT_BITS + 1)'(write_beats) : '0)
          - (SLOT_BITS + 1)'(free.slot_valid);
    end
  end

  // Write bursts in ring order into tags and slots the arbiter has back.
  // Count a free pulse in its own cycle, one cycle earlier than the arbiter
  // does, so the rings are reused as early as the interface allows.
  assign burst.valid = write_valid;
  assign burst.tag = TAG_W'(tag_tail);
  assign burst.entry = '{
          slot: SLOT_W'(slot_tail),
          beats: write_beats,
          first_burst: write_first,
          last_burst: write_last,
          meta: write_meta
      };

  always_comb begin
    if (write_valid) begin
      assume (rst_n);
      assume (write_beats != '0);
      assume (int'(write_beats) + int'(slots_held) - int'(free.slot_valid) <= RB_SLOTS);
      assume (int'(tags_held) - int'(free.tag_valid) < NUM_TAGS);
    end
  end

  // Send the AR of the oldest written burst in tag order, at least a cycle
  // after its write
  logic [TAG_BITS:0] unsent;
  tag_index_t ar_tag;
  logic [NUM_TAGS-1:0] shadow_sent;

  assign ar_tag = tag_tail - tag_index_t'(unsent);
  assign ar_id  = GATHER_ID_W'(ar_tag);

  always_comb begin
    if (ar_fire) begin
      assume (rst_n);
      assume (unsent != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent <= '0;
      shadow_sent <= '0;
    end else begin
      unsent <= unsent + (TAG_BITS + 1)'(write_valid) - (TAG_BITS + 1)'(ar_fire);
      if (ar_fire) begin
        shadow_sent[ar_tag] <= 1'b1;
      end
      if (write_valid) begin
        shadow_sent[tag_tail] <= 1'b0;
      end
    end
  end

  // Mirror the slots with their tag, beat index and burst end
  logic [RB_SLOTS-1:0] shadow_owned;
  logic [RB_SLOTS-1:0] shadow_filled;
  slot_index_t [RB_SLOTS-1:0] shadow_index;
  logic [RB_SLOTS-1:0] shadow_last;
  tag_index_t [RB_SLOTS-1:0] shadow_owner;
  logic [NUM_TAGS-1:0] shadow_live;
  logic [SLOT_BITS:0] owned_count;
  slot_index_t shadow_head;
  logic [RB_SLOTS-1:0] write_mask;
  slot_index_t [RB_SLOTS-1:0] write_offset;

  // Hold beats on their way to land
  logic pend_valid;
  logic pend_unknown;
  tag_index_t pend_tag;
  slot_index_t pend_slot;
  logic landed_seen;
  logic unknown_seen;
  logic released_seen;

  always_comb begin
    owned_count = '0;
    shadow_live = '0;
    write_mask  = '0;
    for (int s = 0; s < RB_SLOTS; s++) begin
      write_offset[s] = slot_index_t'(s) - slot_tail;
      owned_count = owned_count + (SLOT_BITS + 1)'(shadow_owned[s]);
      if (shadow_owned[s]) begin
        shadow_live[shadow_owner[s]] = 1'b1;
      end
      if (int'(write_offset[s]) < int'(write_beats)) begin
        write_mask[s] = write_valid;
      end
    end
  end

  assign shadow_head = slot_tail - slot_index_t'(owned_count);

  // Find the landing slot of each R beat
  tag_index_t r_tag;
  logic r_found;
  slot_index_t r_slot;
  logic r_known;

  assign r_tag = tag_index_t'(r_id);

  always_comb begin
    slot_index_t s;
    r_found = 1'b0;
    r_slot  = '0;
    for (int k = 0; k < RB_SLOTS; k++) begin
      s = shadow_head + slot_index_t'(k);
      if (!r_found && shadow_owned[s] && !shadow_filled[s] && shadow_owner[s] == r_tag
          && shadow_sent[r_tag] && !(pend_valid && pend_slot == s)) begin
        r_found = 1'b1;
        r_slot  = s;
      end
    end
  end

  assign r_known = {1'b0, r_id} < (GATHER_ID_W + 1)'(NUM_TAGS) && r_found;

  always_comb begin
    if (r_valid) begin
      assume (rst_n);
      if (!UNKNOWN_IDS) begin
        assume (r_known);
      end
    end
  end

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
      released_seen <= u_return_buf.release_go;
    end
  end

  always_ff @(posedge clk) begin
    pend_tag  <= r_tag;
    pend_slot <= r_slot;
  end

  // Update the shadow: release, then write, then landing
  slot_index_t head_slot;
  tag_index_t  head_owner;

  assign head_slot  = u_return_buf.head_slot;
  assign head_owner = shadow_owner[head_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_owned  <= '0;
      shadow_filled <= '0;
    end else begin
      if (u_return_buf.release_go) begin
        shadow_owned[head_slot]  <= 1'b0;
        shadow_filled[head_slot] <= 1'b0;
      end

      for (int s = 0; s < RB_SLOTS; s++) begin
        if (write_mask[s]) begin
          shadow_owned[s]  <= 1'b1;
          shadow_filled[s] <= 1'b0;
        end
      end

      if (pend_valid) begin
        shadow_filled[pend_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RB_SLOTS; s++) begin
      if (write_mask[s]) begin
        shadow_owner[s] <= tag_tail;
        shadow_index[s] <= write_offset[s];
        shadow_last[s]  <= int'(write_offset[s]) == int'(write_beats) - 1;
      end
    end
  end

  // Count stalls of the consumer and of the head beat. The gap counters
  // saturate one past their gap, so a long stall keeps the window closed.
  logic head_hungry;
  logic head_arrives;
  logic [WAIT_BITS-1:0] ready_wait;
  logic [WAIT_BITS-1:0] arrival_wait;
  logic [WAIT_BITS-1:0] head_wait;
  logic [WAIT_BITS-1:0] ring_wait;
  logic fair;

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
      if (!(beat.valid && !beat.ready)) begin
        ready_wait <= '0;
      end else if (int'(ready_wait) <= READY_GAP) begin
        ready_wait <= ready_wait + 1'b1;
      end
      if (!(head_hungry && !head_arrives)) begin
        arrival_wait <= '0;
      end else if (int'(arrival_wait) <= ARRIVAL_GAP) begin
        arrival_wait <= arrival_wait + 1'b1;
      end
      if (u_return_buf.slot_filled[head_slot] && !u_return_buf.release_go) begin
        head_wait <= head_wait + WAIT_BITS'(beat.ready);
      end else begin
        head_wait <= '0;
      end
      if (owned_count != '0 && !u_return_buf.release_go && fair) begin
        ring_wait <= ring_wait + 1'b1;
      end else begin
        ring_wait <= '0;
      end
    end
  end

  // Look up the shadow at the landing slot, the head and the ring ends
  logic pend_owned;
  logic pend_empty;
  logic pend_owner_ok;
  logic head_filled;
  logic head_first;
  logic head_last;
  logic oldest_slot_owned;
  logic oldest_tag_live;
  logic tail_tag_live;

  assign pend_owned = shadow_owned[pend_slot];
  assign pend_empty = !shadow_filled[pend_slot];
  assign pend_owner_ok = shadow_owner[pend_slot] == pend_tag;
  assign head_filled = shadow_filled[head_slot];
  assign head_first = shadow_index[head_slot] == '0;
  assign head_last = shadow_last[head_slot];
  assign oldest_slot_owned = shadow_owned[slot_oldest];
  assign oldest_tag_live = shadow_live[tag_oldest];
  assign tail_tag_live = shadow_live[tag_tail];

  // Look up the design state through the shadow
  logic [NUM_TAGS-1:0] design_live;
  logic [TAG_BITS:0] live_count;
  slot_index_t [RB_SLOTS-1:0] ring_position;
  slot_index_t [RB_SLOTS-1:0] owner_base;
  logic [RB_SLOTS-1:0][BURST_BEATS_W-1:0] owner_beats;
  logic [RB_SLOTS-1:0][BURST_BEATS_W-1:0] owner_count;
  logic [RB_SLOTS-1:0] newest;
  tag_index_t [RB_SLOTS-1:0] next_owner;
  slot_index_t [RB_SLOTS-1:0] next_index;
  logic [NUM_TAGS-1:0][BURST_BEATS_W-1:0] tag_beats;
  logic [NUM_TAGS-1:0][BURST_BEATS_W-1:0] tag_count;
  slot_index_t head_index;
  logic head_moves;
  logic head_right_beat;
  logic head_idle_match;
  logic pend_in_design;
  logic [2:0] out_credit;

  assign design_live = u_return_buf.tag_live;
  assign head_index  = shadow_index[head_slot];
  assign head_moves  = u_return_buf.release_go;
  assign out_credit  = 3'(u_return_buf.out_count) + 3'(u_return_buf.read_valid);

  always_comb begin
    live_count = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      live_count   = live_count + (TAG_BITS + 1)'(shadow_live[t]);
      tag_beats[t] = u_return_buf.tag_beats[t];
      tag_count[t] = u_return_buf.tag_count[t];
    end
    for (int s = 0; s < RB_SLOTS; s++) begin
      ring_position[s] = slot_index_t'(s) - shadow_head;
      owner_base[s] = u_return_buf.tag_slot[shadow_owner[s]];
      owner_beats[s] = tag_beats[shadow_owner[s]];
      owner_count[s] = tag_count[shadow_owner[s]];
      newest[s] = slot_index_t'(s) == slot_tail - 1'b1;
      next_owner[s] = shadow_owner[(s+1)%RB_SLOTS];
      next_index[s] = shadow_index[(s+1)%RB_SLOTS];
    end
  end

  assign head_right_beat = u_return_buf.head_tag == head_owner
      && int'(u_return_buf.head_beat) == int'(head_index)
      && int'(head_index) <= int'(tag_count[head_owner]);
  assign head_idle_match = u_return_buf.head_beat == '0 && u_return_buf.head_tag == tag_tail;
  assign pend_in_design = u_return_buf.in_known && u_return_buf.in_tag == pend_tag
      && int'(shadow_index[pend_slot]) == int'(tag_count[pend_tag]);

  if (CHECK_SLOTS) begin : g_slots
    // Check landing, release and tag reuse
    always_comb begin
      if (rst_n) begin
        a_land_expected : assert (u_return_buf.land == pend_valid);
        a_land_slot : assert (!pend_valid || u_return_buf.land_slot == pend_slot);
        a_fill_once : assert (!pend_valid || (pend_owned && pend_empty && pend_owner_ok));
        a_filled_match : assert (u_return_buf.slot_filled == shadow_filled);
        a_beat_event : assert (free.beat_valid == landed_seen);
        a_unknown_dropped : assert (!pend_unknown || !u_return_buf.land);
        a_unknown_flagged : assert (status.gather_id_error == unknown_seen);

        a_release_filled : assert (!head_moves || head_filled);
        a_release_ring : assert (head_slot == shadow_head);
        a_release_beat :
        assert (!head_moves || (u_return_buf.head_tag == head_owner
            && (u_return_buf.head_beat == '0) == head_first
            && u_return_buf.burst_end == head_last));
        a_slot_event : assert (free.slot_valid == released_seen);
        a_slot_free_released :
        assert (!free.slot_valid || (slots_held > owned_count && !oldest_slot_owned));
        a_write_slots_idle :
        assert ((write_mask & (shadow_owned | u_return_buf.slot_filled)) == '0);
        a_out_room : assert (!u_return_buf.read_valid || u_return_buf.out_count < 2'd3);

        a_tag_live_match : assert (design_live == shadow_live);
        a_tag_free_released : assert (!free.tag_valid || (tags_held != '0 && !oldest_tag_live));
        a_write_tag_idle : assert (!write_valid || !tail_tag_live);
      end
    end

    // Strengthen the induction with the ring layout. Owned slots form one
    // run of whole bursts in tag order that matches the tag table.
    for (genvar s = 0; s < RB_SLOTS; s++) begin : g_slot
      always_comb begin
        if (rst_n) begin
          a_owned_run :
          assert (shadow_owned[s] == ((SLOT_BITS + 1)'(ring_position[s]) < owned_count));
          a_unowned_empty : assert (shadow_owned[s] || !shadow_filled[s]);
          if (shadow_owned[s]) begin
            a_owned_burst :
            assert (design_live[shadow_owner[s]]
                && owner_base[s] + shadow_index[s] == slot_index_t'(s)
                && int'(shadow_index[s]) < int'(owner_beats[s])
                && shadow_last[s] == (int'(shadow_index[s]) == int'(owner_beats[s]) - 1)
                && shadow_filled[s] == (int'(shadow_index[s]) < int'(owner_count[s])));
            if (newest[s]) begin
              a_owned_newest : assert (shadow_last[s] && tag_tail == shadow_owner[s] + 1'b1);
            end else if (shadow_last[s]) begin
              a_owned_next_burst :
              assert (next_owner[s] == shadow_owner[s] + 1'b1 && next_index[s] == '0);
            end else begin
              a_owned_next_beat :
              assert (next_owner[s] == shadow_owner[s] && next_index[s] == shadow_index[s] + 1'b1);
            end
          end
        end
      end
    end

    for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
      logic unsent_tag;

      // The unsent tags are the newest ones, and each of them is live
      assign unsent_tag = (TAG_BITS + 1)'(tag_index_t'(tag_tail - tag_index_t'(t) - 1'b1)) < unsent;

      always_comb begin
        if (rst_n && design_live[t]) begin
          a_live_count : assert (tag_beats[t] != '0 && tag_count[t] <= tag_beats[t]);
          a_live_next :
          assert (u_return_buf.tag_next[t] == u_return_buf.tag_slot[t] + slot_index_t'(tag_count[t]));
          a_tag_sent_match : assert (u_return_buf.tag_sent[t] == shadow_sent[t]);
          a_tag_sent_order : assert (shadow_sent[t] == !unsent_tag);
          a_unsent_empty : assert (shadow_sent[t] || tag_count[t] == '0);
        end
        if (rst_n && unsent_tag) begin
          a_unsent_live : assert (shadow_live[t]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_head_match : assert (shadow_owned[head_slot] ? head_right_beat : head_idle_match);
        a_tags_held : assert (tags_held == live_count + (TAG_BITS + 1)'(u_return_buf.tag_free));
        a_slots_held :
        assert (slots_held == owned_count + (SLOT_BITS + 1)'(u_return_buf.slot_free));
        a_pend_match :
        assert (u_return_buf.in_valid == (pend_valid || pend_unknown)
            && (!pend_valid || pend_in_design));
        a_out_credit : assert (out_credit <= 3'd3);
        a_unsent_count : assert (unsent <= live_count);
      end
    end
  end

  if (CHECK_PROGRESS) begin : g_progress
    logic head_pending;
    logic out_full;
    int   filled_limit;

    assign head_pending = pend_valid && pend_slot == head_slot;
    assign out_full = out_credit >= 3'd3;
    assign filled_limit = (ARRIVAL_GAP + 2 > READY_GAP + 1) ? ARRIVAL_GAP + 2 : READY_GAP + 1;

    // Check the bounded waits
    always_comb begin
      if (rst_n) begin
        a_head_progress : assert (int'(head_wait) < HEAD_BOUND);
        a_ring_progress : assert (int'(ring_wait) < RING_BOUND);
      end
    end

    // Bound the waits by the phase of the head slot
    always_comb begin
      if (rst_n) begin
        a_head_wait_credit : assert (head_wait == '0 || (head_wait == 1 && out_credit <= 3'd2));
        a_ring_idle : assert (owned_count != '0 || ring_wait == '0);
        a_ring_hungry : assert (!head_hungry || ring_wait <= arrival_wait);
        a_ring_pending : assert (!head_pending || int'(ring_wait) <= ARRIVAL_GAP + 1);
        a_ring_full : assert (!(owned_count != '0 && out_full) || ring_wait <= ready_wait);
        a_ring_filled : assert (!head_filled || int'(ring_wait) <= filled_limit);
      end
    end
  end

  // Cover full rings, wraps, drops, unknown IDs and both bounds
  logic tag_lap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_lap <= 1'b0;
    end else if (write_valid && tag_tail == tag_index_t'(NUM_TAGS - 1)) begin
      tag_lap <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_slots_full : cover (shadow_filled == '1);
      c_tags_full : cover (live_count == (TAG_BITS + 1)'(NUM_TAGS));
      c_slot_wrap : cover (u_return_buf.release_go && head_slot == slot_index_t'(RB_SLOTS - 1));
      c_tag_reuse : cover (write_valid && tag_lap);
      c_release_sent : cover (u_return_buf.release_read);
      c_release_dropped : cover (u_return_buf.release_go && u_return_buf.head_drop);
      c_unknown_id : cover (pend_unknown);
      c_unknown_unsent :
      cover (r_valid && shadow_live[r_tag] && !shadow_sent[r_tag] && u_return_buf.tag_live[r_tag]);
      c_head_bound : cover (int'(head_wait) == HEAD_BOUND - 1);
      c_ring_bound : cover (int'(ring_wait) == RING_BOUND - 1);
    end
  end

endmodule
