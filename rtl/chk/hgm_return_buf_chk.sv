// Return buffer checker

module hgm_return_buf_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int RB_SLOTS = 512,
    parameter int NUM_TAGS = 128,
    parameter int LAND_LAG = 2,
    parameter int FREE_LAG = 2,
    parameter int EVENT_LAG = 2,
    parameter int ERROR_LAG = 2,
    parameter int FAULT_LAG = 2,
    parameter int OUT_DEPTH = 8,
    parameter int READY_GAP = 2,
    parameter int ARRIVAL_GAP = 3,
    parameter int RING_BOUND = 12,
    parameter int OUT_BOUND = 6,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int TAG_BITS = $clog2(NUM_TAGS),
    localparam int OUT_BITS = $clog2(OUT_DEPTH),
    localparam int MAX_BURST = 1 << BURST_BEATS_W,
    localparam int SIG_W = 16,
    localparam int LAG_DEPTH = 4,
    localparam int WAIT_BITS = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [GATHER_ID_W-1:0] ar_id,

    input logic                     r_valid,
    input logic                     r_ready,
    input logic [  GATHER_ID_W-1:0] r_id,
    input logic [GATHER_DATA_W-1:0] r_data,
    input logic [              1:0] r_resp,
    input logic                     r_last,

    input logic               burst_valid,
    input logic   [TAG_W-1:0] burst_tag,
    input burst_t             burst_entry,

    input logic                           beat_valid,
    input logic                           beat_ready,
    input logic       [GATHER_DATA_W-1:0] beat_data,
    input beat_info_t                     beat_info,

    input logic               free_beat_valid,
    input logic [QUEUE_W-1:0] free_beat_queue,
    input logic               free_slot_valid,
    input logic [QUEUE_W-1:0] free_slot_queue,
    input logic               free_tag_valid,
    input logic [  TAG_W-1:0] free_tag,

    input logic   fault_valid,
    input fault_t fault_info,

    input logic [JOB_SLOTS-1:0] abort_jobs[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] abort_flush,
    input logic [JOB_SLOTS-1:0] abort_fence[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] abort_drained,

    input logic               beat_event,
    input logic [QUEUE_W-1:0] beat_event_queue,
    input logic               gather_id_error
);

  typedef logic [SLOT_BITS-1:0] slot_index_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;
  typedef logic [SIG_W-1:0] sig_t;
  typedef logic [QUEUE_BITS-1:0] queue_index_t;

  // One R handshake on its way to landing
  typedef struct packed {
    logic known;
    logic unknown;
    logic last;
    logic last_wrong;
    logic err;
    logic [1:0] resp;
    logic dead;
    logic touched;
    tag_index_t tag;
    slot_index_t slot;
    logic [QUEUE_W-1:0] owner_queue;
    logic [JSLOT_W-1:0] job;
    logic [ROW_W-1:0] row;
    sig_t sig;
  } landing_t;

  // One released beat on its way to the beat port
  typedef struct packed {
    sig_t sig;
    meta_t meta;
    logic [BEATS_W-1:0] index;
    logic seen;
    logic over;
  } expected_t;

  function automatic sig_t fold(logic [GATHER_DATA_W-1:0] data);
    sig_t folded = '0;
    for (int k = 0; k < GATHER_DATA_W / SIG_W; k++) begin
      folded ^= data[k*SIG_W+:SIG_W];
    end
    return folded;
  endfunction

  // Decode the aborts
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] held;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] held_prev;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] held_older;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] rise;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] held_long;

  assign held_long = held & held_prev & held_older;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        held[q][j] = abort_jobs[q][j] || abort_flush[q];
        rise[q][j] = held[q][j] && !held_prev[q][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_prev  <= '0;
      held_older <= '0;
    end else begin
      held_prev  <= held;
      held_older <= held_prev;
    end
  end

  // Mirror the ID table
  logic [NUM_TAGS-1:0] id_busy;
  logic [NUM_TAGS-1:0] id_armed;
  logic [NUM_TAGS-1:0] id_dead;
  logic [NUM_TAGS-1:0] id_dead_old;
  logic [BURST_BEATS_W-1:0] id_left[NUM_TAGS];
  slot_index_t id_next[NUM_TAGS];
  logic [QUEUE_W-1:0] id_queue[NUM_TAGS];
  logic [JSLOT_W-1:0] id_job[NUM_TAGS];
  logic [ROW_W-1:0] id_row[NUM_TAGS];

  // Mirror the slots
  logic [RB_SLOTS-1:0] slot_owned;
  logic [RB_SLOTS-1:0] slot_taken;
  logic [RB_SLOTS-1:0] slot_filled;
  logic [RB_SLOTS-1:0] slot_err;
  logic [RB_SLOTS-1:0] slot_doomed;
  sig_t slot_sig[RB_SLOTS];
  meta_t slot_meta[RB_SLOTS];
  logic [BEATS_W-1:0] slot_index[RB_SLOTS];
  slot_index_t head;
  slot_index_t tail;
  slot_index_t request_start;
  logic request_open;
  logic [SLOT_BITS:0] owned_count;
  logic [SLOT_BITS:0] job_slots[NUM_QUEUES][JOB_SLOTS];

  // Classify the R beat of this cycle
  logic r_fire;
  tag_index_t r_tag;
  logic r_in_range;
  logic r_known;
  landing_t arrival;
  landing_t landing[LAG_DEPTH];

  assign r_fire = r_valid && r_ready;
  assign r_tag = tag_index_t'(r_id);
  assign r_in_range = {1'b0, r_id} < (GATHER_ID_W + 1)'(NUM_TAGS);
  assign r_known = r_fire && r_in_range && id_busy[r_tag] && id_armed[r_tag]
      && id_left[r_tag] != '0;

  always_comb begin
    arrival = '{
        known: r_known,
        unknown: r_fire && !r_known,
        last: id_left[r_tag] == BURST_BEATS_W'(1),
        last_wrong: r_last != (id_left[r_tag] == BURST_BEATS_W'(1)),
        err: r_resp[1],
        resp: r_resp,
        dead: id_dead[r_tag],
        touched: held[id_queue[r_tag]][id_job[r_tag]],
        tag: r_tag,
        slot: id_next[r_tag],
        owner_queue: id_queue[r_tag],
        job: id_job[r_tag],
        row: id_row[r_tag],
        sig: fold(r_data)
    };
  end

  // Delay each beat to its landing, noting any abort of its job on the way
  landing_t landing_q[1:LAG_DEPTH-1];

  always_ff @(posedge clk) begin
    for (int k = 1; k < LAG_DEPTH; k++) begin
      if (!rst_n) begin
        landing_q[k] <= '0;
      end else begin
        landing_q[k] <= landing[k-1];
        landing_q[k].touched <= landing[k-1].touched || held[landing[k-1].owner_queue][landing[k-1].job];
      end
    end
  end

  always_comb begin
    landing[0] = arrival;
    for (int k = 1; k < LAG_DEPTH; k++) begin
      landing[k] = landing_q[k];
    end
  end

  // Name the slots of the burst entry
  slot_index_t write_slot;
  slot_index_t write_start;
  tag_index_t write_tag;
  logic write_in_range;
  logic [QUEUE_W-1:0] write_queue;
  logic [JSLOT_W-1:0] write_job;
  logic write_held;

  assign write_slot = slot_index_t'(burst_entry.slot);
  assign write_start = burst_entry.first_burst ? write_slot : request_start;
  assign write_tag = tag_index_t'(burst_tag);
  assign write_in_range = {1'b0, burst_tag} < (TAG_W + 1)'(NUM_TAGS);
  assign write_queue = burst_entry.meta.qid;
  assign write_job = burst_entry.meta.job;
  assign write_held = held[write_queue][write_job];

  // Find beats of the freed ID that have not landed yet
  logic tag_landing;
  logic [BURST_BEATS_W-1:0] freed_left;
  tag_index_t free_index;

  assign free_index = tag_index_t'(free_tag);
  assign freed_left = id_left[free_index];

  always_comb begin
    tag_landing = 1'b0;
    for (int k = 0; k < LAND_LAG; k++) begin
      if (landing[k].known && landing[k].tag == free_index) begin
        tag_landing = 1'b1;
      end
    end
  end

  // Decide the slot that passes the head. It passed in the cycle before its
  // free.slot_valid, so the abort test uses the aborts of that cycle.
  logic pass;
  logic [QUEUE_W-1:0] head_queue;
  logic [JSLOT_W-1:0] head_job;
  logic pass_live;
  expected_t pass_entry;

  assign pass = free_slot_valid;
  assign head_queue = slot_meta[head].qid;
  assign head_job = slot_meta[head].job;
  assign pass_live = pass && !slot_doomed[head] && !slot_err[head] && !held_prev[head_queue][head_job];
  assign pass_entry = '{
          sig: slot_sig[head],
          meta: slot_meta[head],
          index: slot_index[head],
          seen: 1'b0,
          over: 1'b0
      };

  // Queue the released beats
  expected_t expected[OUT_DEPTH];
  logic [OUT_BITS-1:0] out_read;
  logic [OUT_BITS-1:0] out_write;
  logic [OUT_BITS:0] out_count;
  logic beat_fire;
  sig_t beat_sig;
  logic out_available;
  /* verilator lint_off UNUSEDSIGNAL */
  expected_t out_front;
  /* verilator lint_on UNUSEDSIGNAL */
  logic front_match;

  assign beat_fire = beat_valid && beat_ready;
  assign beat_sig = fold(beat_data);
  assign out_available = out_count != '0 || pass_live;
  assign out_front = out_count != '0 ? expected[out_read] : pass_entry;
  assign front_match = beat_sig == out_front.sig && beat_info.meta == out_front.meta
      && beat_info.index == out_front.index && !beat_info.err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_read  <= '0;
      out_write <= '0;
      out_count <= '0;
    end else begin
      for (int k = 0; k < OUT_DEPTH; k++) begin
        if (held[expected[k].meta.qid][expected[k].meta.job]) begin
          expected[k].seen <= 1'b1;
        end else if (expected[k].seen) begin
          expected[k].over <= 1'b1;
        end
      end
      if (pass_live) begin
        expected[out_write] <= pass_entry;
        out_write <= out_write + 1'b1;
      end
      if (beat_fire) begin
        out_read <= out_read + 1'b1;
      end
      out_count <= out_count + (OUT_BITS + 1)'(pass_live) - (OUT_BITS + 1)'(beat_fire);
    end
  end

  // Update the ID table, with the burst entry last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
      id_armed <= '0;
      id_dead <= '0;
      id_dead_old <= '0;
    end else begin
      id_dead_old <= id_dead;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (id_busy[t] && held[id_queue[t]][id_job[t]]) begin
          id_dead[t] <= 1'b1;
        end
      end

      if (free_tag_valid) begin
        id_busy[free_index] <= 1'b0;
      end

      if (ar_valid && ar_ready) begin
        id_armed[tag_index_t'(ar_id)] <= 1'b1;
      end

      if (r_known) begin
        id_left[r_tag] <= id_left[r_tag] - 1'b1;
        id_next[r_tag] <= id_next[r_tag] + 1'b1;
      end

      if (burst_valid) begin
        id_busy[write_tag] <= 1'b1;
        id_armed[write_tag] <= 1'b0;
        id_dead[write_tag] <= write_held;
        id_dead_old[write_tag] <= 1'b0;
        id_left[write_tag] <= burst_entry.beats;
        id_next[write_tag] <= write_slot;
        id_queue[write_tag] <= write_queue;
        id_job[write_tag] <= write_job;
        id_row[write_tag] <= burst_entry.meta.row;
      end
    end
  end

  // Update the slots, with the burst entry last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_owned <= '0;
      slot_taken <= '0;
      slot_filled <= '0;
      head <= '0;
      tail <= '0;
      owned_count <= '0;
      request_open <= 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          job_slots[q][j] <= '0;
        end
      end
    end else begin
      if (|rise) begin
        for (int s = 0; s < RB_SLOTS; s++) begin
          if (slot_owned[s] && rise[slot_meta[s].qid][slot_meta[s].job]) begin
            slot_doomed[s] <= 1'b1;
          end
        end
      end

      if (pass) begin
        slot_owned[head] <= 1'b0;
        slot_taken[head] <= 1'b0;
        slot_filled[head] <= 1'b0;
        head <= head + 1'b1;
        job_slots[queue_index_t'(head_queue)][head_job] <=
            job_slots[queue_index_t'(head_queue)][head_job] - 1'b1;
      end

      if (r_known) begin
        slot_taken[landing[0].slot] <= 1'b1;
      end

      if (landing[LAND_LAG].known) begin
        slot_filled[landing[LAND_LAG].slot] <= 1'b1;
        slot_err[landing[LAND_LAG].slot] <= landing[LAND_LAG].err;
        slot_sig[landing[LAND_LAG].slot] <= landing[LAND_LAG].sig;
      end

      if (burst_valid) begin
        for (int k = 0; k < MAX_BURST; k++) begin
          if (k < int'(burst_entry.beats)) begin
            slot_owned[write_slot+slot_index_t'(k)] <= 1'b1;
            slot_taken[write_slot+slot_index_t'(k)] <= 1'b0;
            slot_filled[write_slot+slot_index_t'(k)] <= 1'b0;
            slot_doomed[write_slot+slot_index_t'(k)] <= write_held;
            slot_meta[write_slot+slot_index_t'(k)] <= burst_entry.meta;
            slot_index[write_slot+slot_index_t'(k)] <=
                BEATS_W'(slot_index_t'(write_slot + slot_index_t'(k) - write_start));
          end
        end
        tail <= write_slot + slot_index_t'(burst_entry.beats);
        request_start <= write_start;
        request_open <= !burst_entry.last_burst;
        if (!(pass && head_queue == write_queue && head_job == write_job)) begin
          job_slots[queue_index_t'(write_queue)][write_job] <=
              job_slots[queue_index_t'(write_queue)][write_job]
              + (SLOT_BITS + 1)'(burst_entry.beats);
        end else begin
          job_slots[queue_index_t'(write_queue)][write_job] <=
              job_slots[queue_index_t'(write_queue)][write_job]
              + (SLOT_BITS + 1)'(burst_entry.beats) - 1'b1;
        end
      end

      owned_count <= owned_count + (burst_valid ? (SLOT_BITS + 1)'(burst_entry.beats) : '0)
          - (SLOT_BITS + 1)'(pass);
    end
  end

  // Find the drain and fence state of each queue. A dead mark or an abort
  // counts against the drain report only after a cycle or two, because the
  // buffer registers both before it reports. The report itself is registered,
  // so it is checked against the state of the cycle before.
  logic [NUM_QUEUES-1:0] dead_waiting;
  logic [NUM_QUEUES-1:0] aborted_waiting;
  logic [NUM_QUEUES-1:0] undrained;
  logic [NUM_QUEUES-1:0] undrained_prev;
  logic [NUM_QUEUES-1:0] drain_ok;
  logic [NUM_QUEUES-1:0] fence_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undrained_prev <= '0;
    end else begin
      undrained_prev <= undrained;
    end
  end

  always_comb begin
    dead_waiting = '0;
    aborted_waiting = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (id_busy[t] && id_dead_old[t] && id_left[t] != '0) begin
        dead_waiting[queue_index_t'(id_queue[t])] = 1'b1;
      end
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if ((OUT_BITS + 1)'(OUT_BITS'(k - int'(out_read))) < out_count && expected[k].seen
          && held_long[expected[k].meta.qid][expected[k].meta.job]) begin
        aborted_waiting[queue_index_t'(expected[k].meta.qid)] = 1'b1;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      undrained[q] = |held[q] && (dead_waiting[q] || aborted_waiting[q]);
      drain_ok[q]  = !(abort_drained[q] && undrained_prev[q]);
      fence_ok[q]  = 1'b1;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (abort_fence[q][j] != (job_slots[q][j]
            != (SLOT_BITS + 1)'(pass && int'(head_queue) == q && int'(head_job) == j))) begin
          fence_ok[q] = 1'b0;
        end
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
  logic [WAIT_BITS-1:0] ring_wait;
  logic [WAIT_BITS-1:0] out_wait;

  assign head_hungry = slot_owned[head] && !slot_taken[head];
  assign head_arrives = r_known && landing[0].slot == head;
  assign fair = int'(ready_wait) <= READY_GAP && int'(arrival_wait) <= ARRIVAL_GAP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_wait   <= '0;
      arrival_wait <= '0;
      ring_wait    <= '0;
      out_wait     <= '0;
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
      if (owned_count != '0 && !pass && fair) begin
        ring_wait <= ring_wait + 1'b1;
      end else begin
        ring_wait <= '0;
      end
      if (out_count != '0 && !beat_fire && fair) begin
        out_wait <= out_wait + 1'b1;
      end else begin
        out_wait <= '0;
      end
    end
  end

  // Name the landing-stage expectations
  tag_index_t ar_tag;
  logic ar_in_range;
  logic free_in_range;
  logic free_due;
  tag_index_t free_due_tag;
  logic beat_landed;
  logic [QUEUE_W-1:0] beat_landed_queue;
  logic id_error_due;
  /* verilator lint_off UNUSEDSIGNAL */
  landing_t faulting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fault_match;
  logic fault_due;

  assign ar_tag = tag_index_t'(ar_id);
  assign ar_in_range = {1'b0, ar_id} < (GATHER_ID_W + 1)'(NUM_TAGS);
  assign free_in_range = {1'b0, free_tag} < (TAG_W + 1)'(NUM_TAGS);
  assign free_due = landing[FREE_LAG].known && landing[FREE_LAG].last;
  assign free_due_tag = landing[FREE_LAG].tag;
  assign beat_landed = landing[EVENT_LAG].known;
  assign beat_landed_queue = landing[EVENT_LAG].owner_queue;
  assign id_error_due = landing[ERROR_LAG].unknown
      || (landing[ERROR_LAG].known && landing[ERROR_LAG].last_wrong);
  assign faulting = landing[FAULT_LAG];
  assign fault_match = faulting.known && faulting.err && !faulting.dead
      && fault_info.qid == faulting.owner_queue && fault_info.job == faulting.job
      && fault_info.row == faulting.row && fault_info.nnz == '0
      && fault_info.code == (faulting.resp == RESP_DECERR ? FAULT_GATHER_DECERR
          : FAULT_GATHER_SLVERR);
  assign fault_due = faulting.known && faulting.err && !faulting.dead && !faulting.touched;

  // Hold the beat port for the handshake check
  logic beat_stalled;
  beat_info_t beat_info_prev;
  sig_t beat_sig_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_stalled <= 1'b0;
    end else begin
      beat_stalled <= beat_valid && !beat_ready;
    end
    beat_info_prev <= beat_info;
    beat_sig_prev  <= beat_sig;
  end

  // Check the issuer and the arbiter
  a_write_id_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !burst_valid || (write_in_range && !id_busy[write_tag]));

  a_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      !burst_valid || (burst_entry.beats != '0
      && BEATS_W'(burst_entry.beats) <= burst_entry.meta.beats
      && burst_entry.first_burst == !request_open
      && (!(burst_entry.first_burst && burst_entry.last_burst)
          || BEATS_W'(burst_entry.beats) == burst_entry.meta.beats)));

  a_write_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      !burst_valid || (write_slot == tail
      && int'(owned_count) - int'(pass) + int'(burst_entry.beats) <= RB_SLOTS));

  a_write_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ar_valid && ar_ready) || (ar_in_range && id_busy[ar_tag] && !id_armed[ar_tag]));

  a_write_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !r_known || (slot_owned[arrival.slot] && !slot_taken[arrival.slot]));

  // Check that every reserved slot is filled and passes the head once, in order
  a_slot_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) r_ready);

  a_slot_pass_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pass || (slot_owned[head] && slot_filled[head] && free_slot_queue == head_queue));

  a_slot_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(out_count) + int'(pass_live) <= OUT_DEPTH);

  a_slot_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !beat_stalled || (beat_valid && beat_info == beat_info_prev && beat_sig == beat_sig_prev));

  // Check that exactly the live records leave, each with its own beat
  a_record_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_valid || out_available);

  a_record_beat_match :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_valid || front_match);

  a_record_not_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_valid || !out_front.over);

  a_record_fence :
  assert property (@(posedge clk) disable iff (!rst_n) &fence_ok);

  a_drain_reported :
  assert property (@(posedge clk) disable iff (!rst_n) &drain_ok);

  // Check the landing events
  a_event_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_beat_valid == beat_landed && beat_event == beat_landed
      && (!beat_landed || (free_beat_queue == beat_landed_queue
          && beat_event_queue == beat_landed_queue)));

  a_event_id_error :
  assert property (@(posedge clk) disable iff (!rst_n) gather_id_error == id_error_due);

  a_event_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_valid || fault_match);

  a_event_fault_raised :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_due || fault_valid);

  // Check that no ID is issued again while a beat of its burst can land
  a_reuse_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_tag_valid || (free_in_range && id_busy[free_index] && freed_left == '0));

  a_reuse_landed :
  assert property (@(posedge clk) disable iff (!rst_n) !free_tag_valid || !tag_landing);

  // Check that an ID returns once per burst, after its last beat
  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_tag_valid == free_due && (!free_tag_valid || free_index == free_due_tag));

  // Check the bounded waits, counted only while the consumer and the head
  // beat keep to their gaps
  a_progress_ring :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_wait) < RING_BOUND);

  a_progress_out :
  assert property (@(posedge clk) disable iff (!rst_n) int'(out_wait) < OUT_BOUND);

  // The beat port follows a registered copy of rst_n, one edge later. The flag starts
  // at 0 because it must not fire before the first edge, and the proofs do not take
  // the |=> form that would need no flag.
  /* verilator lint_off PROCASSINIT */
  logic reset_sampled = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  a_progress_reset :
  assert property (@(posedge clk) !reset_sampled || !beat_valid);

endmodule

bind hgm_return_buf hgm_return_buf_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .RB_SLOTS  (RB_SLOTS),
    .NUM_TAGS  (NUM_TAGS)
) u_return_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ar_valid        (m_gather_arvalid),
    .ar_ready        (m_gather_arready),
    .ar_id           (m_gather_arid),
    .r_valid         (m_gather_rvalid),
    .r_ready         (m_gather_rready),
    .r_id            (m_gather_rid),
    .r_data          (m_gather_rdata),
    .r_resp          (m_gather_rresp),
    .r_last          (m_gather_rlast),
    .burst_valid     (burst.valid),
    .burst_tag       (burst.tag),
    .burst_entry     (burst.entry),
    .beat_valid      (beat.valid),
    .beat_ready      (beat.ready),
    .beat_data       (beat.data),
    .beat_info       (beat.info),
    .free_beat_valid (free.beat_valid),
    .free_beat_queue (free.beat_queue),
    .free_slot_valid (free.slot_valid),
    .free_slot_queue (free.slot_queue),
    .free_tag_valid  (free.tag_valid),
    .free_tag        (free.tag),
    .fault_valid     (fault.valid[hgm_pkg::FSRC_RETURN]),
    .fault_info      (fault.info[hgm_pkg::FSRC_RETURN]),
    .abort_jobs      (abort.jobs),
    .abort_flush     (abort.flush),
    .abort_fence     (abort.fence),
    .abort_drained   (abort.drained[hgm_pkg::DRAIN_RETURN]),
    .beat_event      (status.beat_event),
    .beat_event_queue(status.beat_queue),
    .gather_id_error (status.gather_id_error)
);
