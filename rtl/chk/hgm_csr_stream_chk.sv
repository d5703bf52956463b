// CSR streamer checker

module hgm_csr_stream_chk
  import hgm_pkg::*;
  import hgm_csr_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int CSR_CHUNKS = 64,
    parameter int OFFERS = OFFER_ENTRIES,
    localparam int HELD_W = $clog2(CSR_CHUNKS) + 1,
    localparam int OFFER_BITS = $clog2(NUM_QUEUES * STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Offers, one register queue per stream in the arbiter, and payload writes
    input logic     [NUM_QUEUES*STREAMS-1:0] push,
    input offer_t                            offer        [NUM_QUEUES*STREAMS],
    input logic                              payload_valid,
    input logic     [        OFFER_BITS-1:0] payload_index,
    input logic     [    PAYLOAD_SLOT_W-1:0] payload_slot,
    input payload_t                          payload,
    input logic     [NUM_QUEUES*STREAMS-1:0] take,
    input logic     [NUM_QUEUES*STREAMS-1:0] drop,
    input logic     [         JOB_SLOTS-1:0] drop_jobs    [        NUM_QUEUES],
    input logic     [        NUM_QUEUES-1:0] release_q,

    // Dispatches and the job backlog that the arbiter's cap floors follow
    input logic                              job_valid,
    input logic     [           QUEUE_W-1:0] job_qid,
    input logic     [           JSLOT_W-1:0] job_slot,
    input logic     [         JOB_SLOTS-1:0] job_backlog  [        NUM_QUEUES],

    // Walk position and block ownership of every stream
    input logic       [        NUM_QUEUES-1:0] walker_busy,
    input row_entry_t                          walker_entry  [        NUM_QUEUES],
    input logic       [NUM_QUEUES*STREAMS-1:0] lane_owner,
    input logic       [         ROW_TAG_W-1:0] lane_owner_row[NUM_QUEUES*STREAMS],

    // Pool counts and operations
    input logic [    HELD_W-1:0] used            [NUM_QUEUES],
    input logic [    HELD_W-1:0] used_marked     [NUM_QUEUES],
    input logic [     CAP_W-1:0] cap_eff         [NUM_QUEUES],
    input logic [    HELD_W-1:0] free_count,
    input logic [NUM_QUEUES-1:0] needs_reserve,
    input logic [NUM_QUEUES-1:0] established,
    input logic                  do_alloc,
    input logic                  do_mark,
    input logic                  op_owner_granted,
    input logic [NUM_QUEUES-1:0] op_grant,

    // Chunk requests of the walkers
    input logic      [NUM_QUEUES-1:0] op_req,
    input chunk_op_e                  op_type    [NUM_QUEUES],
    input logic      [NUM_QUEUES-1:0] op_owner,
    input logic                       fetch_space
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  logic [QUEUE_BITS-1:0] granted_queue;
  logic [HELD_W:0] reserve_count;
  logic [CAP_W-1:0] cap_prev[NUM_QUEUES];
  logic [CAP_W-1:0] granted_cap;
  payload_t stored[NUM_QUEUES*STREAMS][PAYLOAD_SLOTS];

  // Shadow of the arbiter's payload RAM
  always_ff @(posedge clk) begin
    if (payload_valid) begin
      stored[payload_index][payload_slot] <= payload;
    end
  end

  // Caps as the pool rules saw them one cycle earlier
  always_ff @(posedge clk) begin
    cap_prev <= cap_eff;
  end

  always_comb begin
    granted_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (op_grant[q]) begin
        granted_queue = QUEUE_BITS'(q);
      end
    end
    reserve_count = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      reserve_count = reserve_count + (HELD_W + 1)'(needs_reserve[q] && established[q]);
    end
    granted_cap = cap_prev[granted_queue];
  end

  // At most one chunk operation per cycle
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_grant));

  // Every established queue without an unmarked chunk keeps one chunk in the pool
  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (HELD_W + 1)'(free_count) >= reserve_count);

  // Chunk cap at each allocation. At or above the cap a queue takes only its
  // kept-back chunk, for a row slice that owns a block, and rows without a block
  // stay one below the cap.
  a_cap_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_alloc && CAP_W'(used[granted_queue]) >= granted_cap
      |-> op_owner_granted && needs_reserve[granted_queue]);
  a_cap_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_alloc && !op_owner_granted
      |-> CAP_W'(used[granted_queue]) + 1'b1 < granted_cap);
  a_mark_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_mark |-> CAP_W'(used_marked[granted_queue]) + 1'b1 < granted_cap);

  // A row slice that owns a block waits for the pool arbiter only, once its queue
  // has its kept-back chunk: rules registered a cycle ahead, one grant every
  // second cycle, round robin over the queues
  localparam int KEPT_BACK_WAIT = 2 * NUM_QUEUES;
  localparam int WAIT_W = $clog2(KEPT_BACK_WAIT + 2);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [JOB_SLOTS-1:0] drop_last;
    logic [JOB_SLOTS-1:0] drop_before;
    logic [HELD_W:0] ceiling;
    logic kept_back_due;
    logic [WAIT_W-1:0] kept_back_wait;

    // Track the chunks a queue may hold. That is one beyond its cap, or one beyond
    // the fewest it has held since a cap below its chunks was written.
    always_ff @(posedge clk) begin
      logic [HELD_W:0] lowest;
      logic [HELD_W:0] above_cap;
      if (!rst_n) begin
        ceiling <= (HELD_W + 1)'(MIN_CHUNK_CAP + 1);
      end else begin
        lowest = ((HELD_W + 1)'(used[q]) + 1'b1 < ceiling) ? (HELD_W + 1)'(used[q]) + 1'b1 : ceiling;
        above_cap = (cap_prev[q] >= CAP_W'(CSR_CHUNKS)) ? (HELD_W + 1)'(CSR_CHUNKS + 1)
            : (HELD_W + 1)'(cap_prev[q]) + 1'b1;
        ceiling <= (lowest < above_cap) ? above_cap : lowest;
      end
    end

    a_beyond_cap :
    assert property (@(posedge clk) disable iff (!rst_n) (HELD_W + 1)'(used[q]) <= ceiling);

    // Count the cycles an owning row slice waits with its kept-back chunk free
    assign kept_back_due = op_req[q] && op_type[q] == OP_ALLOC && op_owner[q] && needs_reserve[q]
        && fetch_space;

    always_ff @(posedge clk) begin
      if (!rst_n || !kept_back_due || op_grant[q]) begin
        kept_back_wait <= '0;
      end else if (kept_back_wait <= WAIT_W'(KEPT_BACK_WAIT)) begin
        kept_back_wait <= kept_back_wait + 1'b1;
      end
    end

    a_kept_back_wait :
    assert property (@(posedge clk) disable iff (!rst_n) kept_back_wait <= WAIT_W'(KEPT_BACK_WAIT));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_last   <= '0;
        drop_before <= '0;
      end else begin
        drop_last   <= drop_jobs[q];
        drop_before <= drop_last;
      end
    end

    // Job slots dispatched in this cycle and the one before, and slots whose backlog has
    // ended since their dispatch
    logic [JOB_SLOTS-1:0] dispatching;
    logic [JOB_SLOTS-1:0] dispatched;
    logic [JOB_SLOTS-1:0] backlog_before;
    logic [JOB_SLOTS-1:0] backlog_ended;

    always_comb begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        dispatching[j] = job_valid && job_qid == QUEUE_W'(q) && job_slot == JSLOT_W'(j)
            && !drop_jobs[q][j];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dispatched <= '0;
        backlog_before <= '0;
        backlog_ended <= '0;
      end else begin
        dispatched <= dispatching;
        backlog_before <= job_backlog[q];
        backlog_ended <= (backlog_ended | (backlog_before & ~job_backlog[q])) & ~dispatching;
      end
    end

    // The backlog covers a job from the cycle after its dispatch to its last push, in one span
    a_backlog_from_dispatch :
    assert property (@(posedge clk) disable iff (!rst_n) (dispatched & ~job_backlog[q]) == '0);
    a_backlog_one_span :
    assert property (@(posedge clk) disable iff (!rst_n) (backlog_ended & job_backlog[q]) == '0);

    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      localparam int L = q * STREAMS + s;
      localparam int SENT_W = $clog2(OFFERS + 2);

      req_t sent[OFFERS];
      logic [PAYLOAD_SLOT_W-1:0] sent_slot[OFFERS];
      logic [SENT_W-1:0] sent_count;
      logic [PAYLOAD_SLOTS-1:0] written;
      logic [PAYLOAD_SLOTS-1:0] in_arbiter;
      logic write_here;
      payload_t push_payload;
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the ordering fields of a taken request are tracked
      req_t front;
      /* verilator lint_on UNUSEDSIGNAL */
      logic open;
      logic owned;
      logic [JSLOT_W-1:0] open_job;
      logic [ROW_W-1:0] open_row;
      logic [SLICE_W-1:0] open_slice;
      logic [NNZ_W-1:0] taken;

      assign front = sent[0];
      assign write_here = payload_valid && payload_index == OFFER_BITS'(L);

      // Payload of a push, written in an earlier cycle or in this one
      always_comb begin
        push_payload = stored[L][offer[L].slot];
        if (write_here && payload_slot == offer[L].slot) begin
          push_payload = payload;
        end
        in_arbiter = '0;
        for (int i = 0; i < OFFERS; i++) begin
          if (SENT_W'(i) < sent_count) begin
            in_arbiter[sent_slot[i]] = 1'b1;
          end
        end
      end

      // Slots written since their last push
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          written <= '0;
        end else begin
          logic [PAYLOAD_SLOTS-1:0] next;
          next = written;
          if (write_here) begin
            next[payload_slot] = 1'b1;
          end
          if (push[L]) begin
            next[offer[L].slot] = 1'b0;
          end
          written <= next;
        end
      end

      // Mirror the arbiter's offer register queue of this stream
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sent_count <= '0;
        end else begin
          sent_count <= sent_count + SENT_W'(push[L]) - SENT_W'(take[L] || drop[L]);
        end
      end

      always_ff @(posedge clk) begin
        logic [SENT_W-1:0] index;
        index = sent_count - SENT_W'(take[L] || drop[L]);
        if (take[L] || drop[L]) begin
          for (int i = 0; i < OFFERS - 1; i++) begin
            sent[i] <= sent[i+1];
            sent_slot[i] <= sent_slot[i+1];
          end
        end
        for (int i = 0; i < OFFERS; i++) begin
          if (push[L] && index == SENT_W'(i)) begin
            sent[i] <= join_request(offer[L], push_payload, STREAM_W'(s));
            sent_slot[i] <= offer[L].slot;
          end
        end
      end

      // Credit: never more entries than the arbiter holds, and a take or drop
      // only of an entry that was pushed
      a_credit :
      assert property (@(posedge clk) disable iff (!rst_n) sent_count <= SENT_W'(OFFERS));
      a_take_pushed :
      assert property (@(posedge clk) disable iff (!rst_n)
          take[L] || drop[L] |-> sent_count != '0 && !(take[L] && drop[L]));
      a_empty_at_release :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_q[q] && drop_jobs[q] == '1 |-> sent_count == '0);

      // A payload is written before or with its push, and never over a slot that the
      // arbiter may still read
      a_payload_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          push[L] |-> written[offer[L].slot] || (write_here && payload_slot == offer[L].slot));
      a_payload_not_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_here |-> !in_arbiter[payload_slot]);
      a_push_slot_unique :
      assert property (@(posedge clk) disable iff (!rst_n) push[L] |-> !in_arbiter[offer[L].slot]);

      // Pushes carry rows of their stream and never a job aborted a cycle earlier
      a_offer_stream :
      assert property (@(posedge clk) disable iff (!rst_n)
          push[L] |-> push_payload.row[STREAM_W-1:0] == STREAM_W'(s) || offer[L].empty);
      a_push_not_dropped :
      assert property (@(posedge clk) disable iff (!rst_n) push[L] |-> !drop_last[offer[L].job]);
      a_push_in_backlog :
      assert property (@(posedge clk) disable iff (!rst_n) push[L] |-> job_backlog[q][offer[L].job]);
      a_empty_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
          push[L] && offer[L].empty |-> offer[L].first && offer[L].last && offer[L].beats == '0
              && offer[L].bursts == '0);
      a_bursts_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          push[L] && !offer[L].empty |-> offer[L].bursts >= BURSTS_W'(1)
              && offer[L].bursts <= BURSTS_W'(MAX_BURSTS) && offer[L].beats >= BEATS_W'(offer[L].bursts));

      // Taken requests run first to last in nonzero count, within one row slice
      // at a time. The arbiter registers its kill mark, so it can still grant an
      // entry in the first cycle of the entry's abort, and it may return the take
      // a cycle after the grant. Such a take counts, and the row slice is closed
      // in the cycle after the abort is first seen.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          open <= 1'b0;
        end else if (take[L]) begin
          if (front.first) begin
            open <= !front.last;
            open_job <= front.job;
            open_row <= front.row;
            open_slice <= front.slice;
            taken <= 1;
          end else begin
            taken <= taken + 1'b1;
            if (front.last) begin
              open <= 1'b0;
            end
          end
        end else if (open && drop_last[open_job]) begin
          open <= 1'b0;
        end
      end

      // Track block ownership as the stream sees it, ended by the abort at once
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          owned <= 1'b0;
        end else if (take[L]) begin
          if (front.first) begin
            owned <= !front.last;
          end else if (front.last) begin
            owned <= 1'b0;
          end
        end else if (owned && drop_jobs[q][open_job]) begin
          owned <= 1'b0;
        end
      end

      // No take after the first cycle of an abort, or after the second when the
      // arbiter returns its takes a cycle late
      a_take_live :
      assert property (@(posedge clk) disable iff (!rst_n) take[L] |-> !drop_before[front.job]);

      a_first_when_idle :
      assert property (@(posedge clk) disable iff (!rst_n) take[L] && !open |-> front.first);
      a_no_first_inside :
      assert property (@(posedge clk) disable iff (!rst_n)
          take[L] && open |-> !front.first && front.row == open_row && front.slice == open_slice
              && front.job == open_job);
      a_count_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          take[L] && open |-> (taken + 1'b1 == front.row_nnz) == front.last);

      // The walker compares only the low row bits with the owned row, so it must
      // never run 2^ROW_TAG_W rows of the stream's job ahead of it
      a_owner_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_owner[L] == owned && (!owned || lane_owner_row[L] == open_row[ROW_TAG_W-1:0]));
      a_owner_near :
      assert property (@(posedge clk) disable iff (!rst_n)
          open && walker_busy[q] && walker_entry[q].job == open_job
              && walker_entry[q].row[STREAM_W-1:0] == STREAM_W'(s)
          |-> walker_entry[q].row - open_row < ROW_W'(1 << ROW_TAG_W));
    end
  end

endmodule

bind hgm_csr_stream hgm_csr_stream_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .CSR_CHUNKS(CSR_CHUNKS),
    .OFFERS    (OFFER_QUEUE_DEPTH)
) u_csr_stream_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .push            (req.push),
    .offer           (req.offer),
    .payload_valid   (req.payload_valid),
    .payload_index   (req.payload_index),
    .payload_slot    (req.payload_slot),
    .payload         (req.payload),
    .take            (req.take),
    .drop            (req.drop),
    .drop_jobs       (drop_jobs),
    .release_q       (abort.release_q),
    .job_valid       (job.valid),
    .job_qid         (job.qid),
    .job_slot        (job.slot),
    .job_backlog     (req.job_backlog),
    .walker_busy     (walker_busy),
    .walker_entry    (row_entry),
    .lane_owner      (lane_owner),
    .lane_owner_row  (lane_owner_row),
    .used            (u_pool.used),
    .used_marked     (u_pool.used_marked),
    .cap_eff         (u_pool.cap_eff),
    .free_count      (u_pool.free_count),
    .needs_reserve   (u_pool.needs_reserve),
    .established     (u_pool.established),
    .do_alloc        (u_pool.do_alloc),
    .do_mark         (u_pool.do_mark),
    .op_owner_granted(u_pool.op_owner[u_pool.op_queue]),
    .op_grant        (u_pool.op_grant),
    .op_req          (u_pool.op_req),
    .op_type         (u_pool.op_type),
    .op_owner        (u_pool.op_owner),
    .fetch_space     (u_pool.fetch_space)
);
