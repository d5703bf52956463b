// Return buffer proof harness

module hgm_return_buf_formal
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 2,
    parameter int RB_SLOTS = 8,
    parameter int NUM_TAGS = 4,
    parameter bit UNKNOWN_IDS = 1'b0,
    parameter bit ABORTS = 1'b1,
    parameter bit RESETS = 1'b1,
    parameter int MAX_REQUEST = 4,
    parameter int DATA_BITS = 16,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int TAG_BITS = $clog2(NUM_TAGS),
    localparam int QUEUE_BITS = $clog2(NUM_QUEUES),
    localparam int ROW_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                     write_valid,
    input logic [     TAG_BITS-1:0] write_tag,
    input logic [BURST_BEATS_W-1:0] write_beats,
    input logic [      BEATS_W-1:0] write_total,
    input logic [   QUEUE_BITS-1:0] write_queue,
    input logic [      JSLOT_W-1:0] write_job,
    input logic [     ROW_BITS-1:0] write_row,

    input logic                ar_valid,
    input logic [TAG_BITS-1:0] ar_tag,

    input logic                   r_valid,
    input logic [GATHER_ID_W-1:0] r_id,
    input logic [            1:0] r_resp,
    input logic                   r_last,
    input logic [           15:0] r_word,

    input logic beat_ready,

    input logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] abort_set,
    input logic [NUM_QUEUES-1:0]                flush_set,
    input logic [NUM_QUEUES-1:0]                release_pick,
    input logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] dispatch_pick,
    input logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] finish_pick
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

  hgm_return_buf #(
      .NUM_QUEUES(NUM_QUEUES),
      .RB_SLOTS  (RB_SLOTS),
      .NUM_TAGS  (NUM_TAGS)
  ) u_return_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_gather_arvalid(ar_valid),
      .m_gather_arready(1'b1),
      .m_gather_arid   (GATHER_ID_W'(ar_tag)),
      .m_gather_rvalid (r_valid),
      .m_gather_rready (r_ready),
      .m_gather_rid    (r_id),
      .m_gather_rdata  (GATHER_DATA_W'(r_word[DATA_BITS-1:0])),
      .m_gather_rresp  (r_resp),
      .m_gather_rlast  (r_last),
      .burst           (burst.ret),
      .beat            (beat.src),
      .free            (free.ret),
      .fault           (fault.src),
      .abort           (abort.ret),
      .status          (status.return_src)
  );

  // Start in reset, and allow resets later only where asked
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else if (!RESETS) begin
      assume (rst_n);
    end
    if (!rst_n) begin
      assume (!write_valid && !ar_valid && !r_valid);
    end
  end

  // Follow the request being written
  logic request_open;
  logic [QUEUE_BITS-1:0] request_queue;
  logic [JSLOT_W-1:0] request_job;
  logic [ROW_BITS-1:0] request_row;
  logic [BEATS_W-1:0] request_total;
  logic [BEATS_W-1:0] request_done;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] present;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] abort_held;
  logic [NUM_QUEUES-1:0] flush_held;
  logic [NUM_QUEUES-1:0] release_now;
  logic [QUEUE_BITS-1:0] burst_queue;
  logic [JSLOT_W-1:0] burst_job;
  logic [ROW_BITS-1:0] burst_row;
  logic [BEATS_W-1:0] burst_total;

  assign burst_queue = request_open ? request_queue : write_queue;
  assign burst_job   = request_open ? request_job : write_job;
  assign burst_row   = request_open ? request_row : write_row;
  assign burst_total = request_open ? request_total : write_total;

  // Model the issuer's pool of free IDs
  logic [NUM_TAGS-1:0] in_pool;
  logic [NUM_TAGS-1:0] busy;
  logic [NUM_TAGS-1:0] armed;
  logic [BURST_BEATS_W-1:0] left[NUM_TAGS];
  logic [NUM_TAGS-1:0] used;
  logic [QUEUE_BITS-1:0] id_queue[NUM_TAGS];
  tag_index_t r_tag;
  logic r_known;

  assign r_tag = tag_index_t'(r_id);
  assign r_known = {1'b0, r_id} < (GATHER_ID_W + 1)'(NUM_TAGS) && busy[r_tag] && armed[r_tag]
      && left[r_tag] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pool <= '1;
      busy <= '0;
      armed <= '0;
      used <= '0;
    end else begin
      if (free.tag_valid) begin
        in_pool[tag_index_t'(free.tag)] <= 1'b1;
        busy[tag_index_t'(free.tag)] <= 1'b0;
      end
      if (ar_valid) begin
        armed[ar_tag] <= 1'b1;
      end
      if (r_valid && r_known) begin
        left[r_tag] <= left[r_tag] - 1'b1;
      end
      if (write_valid) begin
        in_pool[write_tag] <= 1'b0;
        used[write_tag] <= 1'b1;
        busy[write_tag] <= 1'b1;
        armed[write_tag] <= 1'b0;
        left[write_tag] <= write_beats;
        id_queue[write_tag] <= burst_queue;
      end
    end
  end

  // Model the arbiter's slot ring
  slot_index_t slot_tail;
  logic [SLOT_BITS:0] slots_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_tail  <= '0;
      slots_held <= '0;
    end else begin
      if (write_valid) begin
        slot_tail <= slot_tail + slot_index_t'(write_beats);
      end
      slots_held <= slots_held + (write_valid ? (SLOT_BITS + 1)'(write_beats) : '0)
          - (SLOT_BITS + 1)'(free.slot_valid);
    end
  end

  // Track the open request and the jobs in each job slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_open <= 1'b0;
    end else if (write_valid) begin
      request_open  <= !burst.entry.last_burst;
      request_queue <= burst_queue;
      request_job   <= burst_job;
      request_row   <= burst_row;
      request_total <= burst_total;
      request_done  <= BEATS_W'(write_beats);
    end
  end

  // End an abort only once the return buffer is drained and the issuer has
  // sent the AR of every burst of the queue, as the fault manager would. The
  // drain report is registered, so it is read only after the abort has been
  // held unchanged for a cycle.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic open_here;
    logic unsent_here;
    logic [JOB_SLOTS-1:0] abort_prev;
    logic flush_prev;
    logic steady;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        abort_prev <= '0;
        flush_prev <= 1'b0;
      end else begin
        abort_prev <= abort_held[q];
        flush_prev <= flush_held[q];
      end
    end

    assign open_here = request_open && int'(request_queue) == q;
    assign steady = abort_prev == abort_held[q] && flush_prev == flush_held[q];
    assign release_now[q] = ABORTS && release_pick[q] && (|abort_held[q] || flush_held[q])
        && steady && abort.drained[DRAIN_RETURN][q] && !open_here && !unsent_here;

    always_comb begin
      unsent_here = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (busy[t] && !armed[t] && int'(id_queue[t]) == q) begin
          unsent_here = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        present[q] <= '0;
        abort_held[q] <= '0;
        flush_held[q] <= 1'b0;
      end else if (release_now[q]) begin
        abort_held[q] <= '0;
        flush_held[q] <= 1'b0;
        present[q] <= flush_held[q] ? '0 : present[q] & ~abort_held[q];
      end else begin
        abort_held[q] <= abort_held[q] | (ABORTS ? abort_set[q] & present[q] : '0);
        flush_held[q] <= flush_held[q] | (ABORTS && flush_set[q]);
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (!present[q][j] && dispatch_pick[q][j] && !abort.fence[q][j] && !abort_held[q][j]
              && !flush_held[q]) begin
            present[q][j] <= 1'b1;
          end
          if (present[q][j] && finish_pick[q][j] && !abort_held[q][j] && !flush_held[q]
              && !(open_here && int'(request_job) == j)) begin
            present[q][j] <= 1'b0;
          end
        end
      end
    end

    assign abort.jobs[q] = abort_held[q];
    assign abort.state[q] = flush_held[q] ? QSTATE_RESETTING
        : |abort_held[q] ? QSTATE_ABORTING : QSTATE_ACTIVE;
  end

  assign abort.flush = flush_held;
  assign abort.release_q = release_now;
  assign beat.ready = beat_ready;

  // Write bursts of whole requests, in slot order, on IDs from the pool
  assign burst.valid = write_valid;
  assign burst.tag = TAG_W'(write_tag);
  meta_t burst_meta;

  always_comb begin
    burst_meta = '0;
    burst_meta.qid = QUEUE_W'(burst_queue);
    burst_meta.job = burst_job;
    burst_meta.row = ROW_W'(burst_row);
    burst_meta.beats = burst_total;
  end

  assign burst.entry = '{
          slot: SLOT_W'(slot_tail),
          beats: write_beats,
          first_burst: !request_open,
          last_burst: request_open || BEATS_W'(write_beats) == write_total,
          meta: burst_meta
      };

  always_comb begin
    if (write_valid) begin
      assume (in_pool[write_tag]);
      assume (write_beats != '0);
      assume (int'(write_beats) + int'(slots_held) - int'(free.slot_valid) <= RB_SLOTS);
      assume (present[burst_queue][burst_job] && !release_now[burst_queue]);
      if (request_open) begin
        assume (BEATS_W'(write_beats) == request_total - request_done);
      end else begin
        assume (int'(write_total) <= MAX_REQUEST && BEATS_W'(write_beats) <= write_total);
        assume (int'(write_queue) < NUM_QUEUES);
      end
    end
  end

  // Send each AR at least a cycle after its burst entry
  always_comb begin
    if (ar_valid) begin
      assume (busy[ar_tag] && !armed[ar_tag]);
    end
  end

  // Return beats of armed IDs in any order across IDs
  always_comb begin
    if (r_valid && !UNKNOWN_IDS) begin
      assume (r_known);
      assume (r_last == (left[r_tag] == BURST_BEATS_W'(1)));
    end
  end

  // Cover full rings, ID reuse, drops and aborts
  logic slot_lap;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] left_behind;
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] aborted_again;
  logic [NUM_QUEUES-1:0] released_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_lap <= 1'b0;
      left_behind <= '0;
      aborted_again <= '0;
      released_prev <= '0;
    end else begin
      released_prev <= release_now;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (release_now[q] && (abort_held[q][j] || flush_held[q]) && abort.fence[q][j]) begin
            left_behind[q][j] <= 1'b1;
          end else if (!abort.fence[q][j]) begin
            left_behind[q][j] <= 1'b0;
          end
          if (left_behind[q][j] && !release_now[q] && (abort_held[q][j] || flush_held[q])) begin
            aborted_again[q][j] <= 1'b1;
          end else if (!abort.fence[q][j]) begin
            aborted_again[q][j] <= 1'b0;
          end
        end
      end
      if (write_valid && int'(slot_tail) + int'(write_beats) >= RB_SLOTS) begin
        slot_lap <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_slots_full : cover (int'(slots_held) == RB_SLOTS);
      c_ids_full : cover (in_pool == '0);
      c_slot_reuse : cover (write_valid && slot_lap);
      c_id_reuse : cover (write_valid && used[write_tag]);
      c_stray_beat : cover (r_valid && !r_known && used[r_tag] && !busy[r_tag]);
      c_beat_released : cover (beat.valid && beat.ready);
      c_fault : cover (fault.valid[FSRC_RETURN]);
      c_unknown_id : cover (status.gather_id_error);
      c_abort_released : cover (|release_now);
      c_records_left : cover (|left_behind);
      c_aborted_again : cover (|aborted_again);
      c_stale_passed :
      cover (|(aborted_again[0] & ~abort.fence[0]) && abort_held[0] == '0 && !flush_held[0]
          && !released_prev[0]);
      c_fence_wait : cover (|(dispatch_pick[0] & abort.fence[0] & ~present[0]));
    end
  end

endmodule
