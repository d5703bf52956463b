// Row stream of one queue

module hgm_csr_lane
  import hgm_pkg::*;
  import hgm_csr_pkg::*;
#(
    parameter int CSR_CHUNKS = 64,
    parameter int OFFERS = OFFER_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // Rows and segments from the queue's stores. The row itself goes to the
    // cursor RAM of the refill pipeline.
    output logic                     row_read,
    input  logic                     row_ready,
    input  logic                     row_valid,
    input  logic     [  JSLOT_W-1:0] row_job,
    input  logic     [ROW_TAG_W-1:0] row_tag_in,
    input  logic     [JOB_SLOTS-1:0] row_holds,
    input  logic                     row_single,
    input  logic                     row_walking,
    output logic                     seg_read,
    input  logic                     seg_valid,
    input  segment_t                 seg_entry,
    input  logic     [JOB_SLOTS-1:0] seg_holds,

    // Job state
    input logic [SLICE_W-1:0] last_slice[JOB_SLOTS],
    input logic [JOB_SLOTS-1:0] drop_jobs,
    input logic [JOB_SLOTS-1:0] stopped,
    input logic flush,

    // Staged chunks
    input logic [CSR_CHUNKS-1:0] chunk_ready,

    // Refill pipeline
    output logic  eligible,
    output logic  urgent,
    output logic  blocked,
    output pick_t refill,
    input  logic  pick,
    input  logic  cursor_valid,
    input  logic  cursor_last,
    input  logic  cursor_empty,
    input  logic  cursor_done,
    input  logic  fill_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The stream writes the payload fields into the arbiter's RAM
    input  req_t  fill_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  fill_drop,

    // Payload slot that the next fill takes
    output logic [PAYLOAD_SLOT_W-1:0] fill_slot,

    // Row of the next push, and jobs whose row starts are held back
    output logic                 front_valid,
    output logic [  JSLOT_W-1:0] front_job,
    output logic [ROW_TAG_W-1:0] front_row,
    input  logic [JOB_SLOTS-1:0] hold_first,

    // Offer register queue of this stream in the arbiter
    output logic   push,
    output offer_t offer,
    input  logic   take,
    input  logic   drop,

    // Block ownership and jobs held
    output logic                 owner,
    output logic [ROW_TAG_W-1:0] owner_row,
    output logic [  SLICE_W-1:0] owner_slice,
    output logic [  JSLOT_W-1:0] owner_job,
    output logic [JOB_SLOTS-1:0] busy_jobs,
    output logic [JOB_SLOTS-1:0] sent_jobs
);

  localparam int CHUNK_BITS = $clog2(CSR_CHUNKS);
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  // Every request from its fill to the cycle after its take or drop holds a payload
  // slot, so the slots bound the requests of a stream in flight
  localparam int STREAM_DEPTH = (HEAD_DEPTH + OFFERS < PAYLOAD_SLOTS) ? HEAD_DEPTH + OFFERS
      : PAYLOAD_SLOTS;
  localparam int SENT_COUNT_W = $clog2(OFFERS + 1);
  localparam int FLIGHT_W = $clog2(STREAM_DEPTH + 1);

  // Staged request: its offer, and the row slice that block ownership follows
  typedef struct packed {
    offer_t offer;
    logic [ROW_TAG_W-1:0] row;
    logic [SLICE_W-1:0] slice;
  } head_t;

  initial begin
    if (OFFERS < 1 || OFFERS > OFFER_ENTRIES) begin
      $error("hgm_csr_lane: unsupported offer depth");
    end
  end

  logic active;
  logic [JSLOT_W-1:0] job;
  logic [SLICE_W-1:0] slice;
  logic [ROW_TAG_W-1:0] row_tag;
  logic empty_unit;
  logic unit_first;
  logic unit_last;
  logic [WORD_W-1:0] word_offset;
  head_t heads[HEAD_DEPTH];
  logic [HEAD_COUNT_W-1:0] head_count;
  logic [HEAD_COUNT_W-1:0] head_kept;
  logic [FLIGHT_W-1:0] pending_count;
  logic [JOB_SLOTS-1:0] pending_jobs;
  logic [JOB_SLOTS-1:0] heads_hold;
  logic [PAYLOAD_SLOTS-1:0] slots_held;
  sent_t sent[OFFERS];
  logic [PAYLOAD_SLOT_W-1:0] sent_slot[OFFERS];
  logic [SENT_COUNT_W-1:0] sent_count;
  logic [SENT_COUNT_W-1:0] sent_after;
  logic sent_pop;
  logic sent_live;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] in_flight_after;
  logic next_front_valid;
  logic staged_stop;
  logic [JSLOT_W-1:0] next_front_job;
  logic start_held;

  logic row_load;
  logic row_finish;
  logic row_loading;
  /* verilator lint_off UNUSEDSIGNAL */
  // unit_end of a segment is checked by the checker only
  segment_t seg_front;
  segment_t seg_front_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seg_front_valid;
  logic seg_front_valid_q;
  logic seg_pop;
  logic load_pick;
  logic unit_pick;
  logic direct_pick;
  logic direct_arrive;
  logic direct_known;
  logic direct_ready;
  logic direct_wait;
  logic direct_pop;
  logic [JSLOT_W-1:0] next_job;
  logic unit_done;
  logic drop_any;

  assign drop_any = (drop_jobs != '0) || flush;

  // Load a row one cycle after its read, unless its job went under abort. The
  // read goes out with the pick of the last unit of a row, so the next row
  // arrives as the stream goes idle. An idle stream reads its row when it is
  // picked, because only the refill pipeline writes the cursor RAM.
  assign load_pick = pick && !active && !direct_ready;
  assign direct_pick = pick && !active && direct_ready;
  assign unit_pick = pick && active;
  assign row_finish = active && unit_done && slice == last_slice[job];
  assign row_loading = row_valid;
  assign row_load = row_valid && !drop_jobs[row_job];
  assign row_read = (row_finish || load_pick || direct_pick) && !row_loading && !drop_any;

  // Find the job of the next stored row. With rows of both jobs stored, the
  // older one is not known here, so the row is loaded by a load pick.
  always_comb begin
    next_job = '0;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (row_holds[j]) begin
        next_job = JSLOT_W'(j);
      end
    end
  end

  // Start an idle stream's row with its first request when the front segment
  // shows what the row needs. A front segment of another job means the row is
  // empty. Otherwise the stream waits for the chunk, for credit or for the
  // first segment of the row that the walker is on, instead of spending a pick
  // on the load.
  always_comb begin
    logic clear;
    logic chunk_ok;
    logic credit;
    logic segment_due;
    direct_known = row_ready && row_holds != '0 && (row_holds & (row_holds - 1'b1)) == '0
        && seg_front_valid;
    segment_due = row_ready && row_single && row_walking && !seg_front_valid;
    clear = !stopped[next_job] && !staged_stop && !hold_first[next_job];
    chunk_ok = seg_front.job != next_job || chunk_ready[CHUNK_BITS'(seg_front.chunk)];
    credit = in_flight_after < FLIGHT_W'(STREAM_DEPTH);
    direct_ready = direct_known && clear && chunk_ok && credit && !row_loading && !drop_any;
    direct_wait = clear && (segment_due || (direct_known && !(chunk_ok && credit)));
  end

  // Take the first unit of a direct pick as its row arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_arrive <= 1'b0;
    end else begin
      direct_arrive <= direct_pick;
    end
  end

  assign direct_pop = direct_arrive && row_load && !cursor_empty && seg_front.extra == '0;

  // Front segment, straight from the store in the cycle it arrives
  assign seg_front = seg_valid ? seg_entry : seg_front_q;
  assign seg_front_valid = seg_valid || seg_front_valid_q;
  assign seg_read = !drop_any && (!seg_front_valid || seg_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seg_front_valid_q <= 1'b0;
    end else begin
      seg_front_valid_q <= seg_front_valid && !seg_pop && !drop_jobs[seg_front.job];
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid) begin
      seg_front_q <= seg_entry;
    end
  end

  // Refill eligibility counts every request of the stream in the pipeline, in
  // staging or in the arbiter. A take or drop this cycle already counts, because
  // eligibility is registered before the pick.
  assign sent_pop = take || drop;
  assign in_flight = pending_count + FLIGHT_W'(head_count) + FLIGHT_W'(sent_count);
  assign in_flight_after = in_flight - FLIGHT_W'(sent_pop);
  // A staged request of a stopped job is never pushed, so the stream is not
  // refilled behind it. Otherwise the next job's requests could overflow the
  // staging before the abort arrives.
  assign staged_stop = (head_count != '0) && stopped[heads[0].offer.job];

  // A held row start is not refilled at all, because a staged request that
  // could not be pushed would let the refills behind it overflow the staging
  assign start_held = hold_first[job] && unit_first;

  always_comb begin
    if (active) begin
      eligible = in_flight_after < FLIGHT_W'(STREAM_DEPTH) && !stopped[job] && !drop_any
          && !staged_stop && !start_held
          && (empty_unit || (seg_front_valid && chunk_ready[CHUNK_BITS'(seg_front.chunk)]));
      blocked = in_flight >= FLIGHT_W'(STREAM_DEPTH) || stopped[job] || drop_any || staged_stop
          || start_held;
    end else begin
      eligible = row_ready && !row_loading && !drop_any && !direct_wait;
      blocked  = row_loading || drop_any;
    end
  end

  assign urgent = in_flight_after < FLIGHT_W'(OFFERS);

  assign refill = '{
          load: !active && !direct_ready,
          direct: !active && direct_ready,
          job: active ? job : next_job,
          empty: empty_unit,
          slice: active ? slice : '0,
          chunk: seg_front.chunk,
          word: seg_front.word + word_offset
      };

  assign seg_pop = (unit_pick && !empty_unit && (word_offset == seg_front.extra)) || direct_pop;
  assign unit_done = unit_pick && (empty_unit || unit_last);

  // Unit sequence: rows of this stream, each slice in turn
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
      word_offset <= '0;
    end else if (active && drop_jobs[job]) begin
      active <= 1'b0;
      word_offset <= '0;
    end else if (row_load && direct_arrive) begin
      active <= !(cursor_done && last_slice[row_job] == '0);
      word_offset <= (cursor_empty || direct_pop) ? '0 : WORD_W'(1);
    end else if (row_load) begin
      active <= 1'b1;
      word_offset <= '0;
    end else if (unit_pick) begin
      if (!empty_unit) begin
        word_offset <= seg_pop ? '0 : word_offset + 1'b1;
      end
      if (row_finish) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_load) begin
      job     <= row_job;
      row_tag <= row_tag_in;
      slice   <= SLICE_W'(direct_arrive && cursor_done);
    end else if (unit_done) begin
      slice <= slice + 1'b1;
    end
  end

  // Mark the first pick of every row slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_first <= 1'b0;
    end else if (row_load) begin
      unit_first <= !direct_arrive || cursor_done;
    end else if (unit_done) begin
      unit_first <= 1'b1;
    end else if (unit_pick) begin
      unit_first <= 1'b0;
    end
  end

  // Take the unit flags from the pipeline in the cycle after each pick, before
  // the stream can be picked again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_last  <= 1'b0;
      empty_unit <= 1'b0;
    end else if (cursor_valid) begin
      unit_last <= cursor_last;
      if (row_valid) begin
        empty_unit <= cursor_empty;
      end
    end
  end

  // Staged requests, dropping the younger job from the back. The front entry is
  // left alone while it is pushed, because the arbiter drops it in its own queue.
  // The payload goes to the arbiter's RAM, so only the offer and the row slice stay here.
  assign offer = heads[0].offer;

  always_comb begin
    head_kept = head_count;
    for (int i = HEAD_DEPTH - 1; i >= 0; i--) begin
      if (HEAD_COUNT_W'(i) < head_count && drop_jobs[heads[i].offer.job] && !(i == 0 && push)) begin
        head_kept = HEAD_COUNT_W'(i);
      end
    end
    head_kept = head_kept - HEAD_COUNT_W'(push);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_count <= '0;
      pending_count <= '0;
      pending_jobs <= '0;
    end else begin
      pending_count <= pending_count + FLIGHT_W'(unit_pick || direct_pick)
          - FLIGHT_W'(fill_valid || fill_drop);
      if (unit_pick) begin
        pending_jobs[job] <= 1'b1;
      end else if (direct_pick) begin
        pending_jobs[next_job] <= 1'b1;
      end else if (pending_count == FLIGHT_W'(1) && (fill_valid || fill_drop)) begin
        pending_jobs <= '0;
      end
      head_count <= head_kept + HEAD_COUNT_W'(fill_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      for (int i = 0; i < HEAD_DEPTH - 1; i++) begin
        heads[i] <= heads[i+1];
      end
    end
    for (int i = 0; i < HEAD_DEPTH; i++) begin
      if (fill_valid && head_kept == HEAD_COUNT_W'(i)) begin
        heads[i] <= '{
            offer: offer_of(fill_req, fill_slot),
            row: fill_req.row[ROW_TAG_W-1:0],
            slice: fill_req.slice
        };
      end
    end
  end

  // Oldest row still to be pushed
  assign front_valid = (head_count != '0) || active;
  assign front_job   = (head_count != '0) ? heads[0].offer.job : job;
  assign front_row   = (head_count != '0) ? heads[0].row : row_tag;

  // Push the next front entry while the arbiter has room for it. The count of
  // entries in the arbiter includes the push on the wire.
  assign sent_after  = sent_count + SENT_COUNT_W'(push) - SENT_COUNT_W'(sent_pop);

  always_comb begin
    next_front_valid = (head_kept != '0) || fill_valid;
    next_front_job   = fill_req.job;
    if (head_kept != '0) begin
      next_front_job = push ? heads[1].offer.job : heads[0].offer.job;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      push <= 1'b0;
    end else begin
      push <= next_front_valid && sent_after < SENT_COUNT_W'(OFFERS)
          && !stopped[next_front_job] && !drop_jobs[next_front_job];
    end
  end

  // Entries in the arbiter, oldest first. They are never flushed here, because a
  // queue is released only after the arbiter has dropped every entry of its jobs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count <= '0;
    end else begin
      sent_count <= sent_after;
    end
  end

  always_ff @(posedge clk) begin
    logic [SENT_COUNT_W-1:0] sent_index;
    sent_index = sent_count - SENT_COUNT_W'(sent_pop);
    if (sent_pop) begin
      for (int i = 0; i < OFFERS - 1; i++) begin
        sent[i] <= sent[i+1];
        sent_slot[i] <= sent_slot[i+1];
      end
    end
    for (int i = 0; i < OFFERS; i++) begin
      if (push && sent_index == SENT_COUNT_W'(i)) begin
        sent[i] <= '{
            job: heads[0].offer.job,
            empty: heads[0].offer.empty,
            first: heads[0].offer.first,
            last: heads[0].offer.last,
            row: heads[0].row,
            slice: heads[0].slice
        };
        sent_slot[i] <= heads[0].offer.slot;
      end
    end
  end

  // A row slice owns its block from the take of its first request to the take
  // of its last
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owner <= 1'b0;
    end else if (take) begin
      if (sent[0].first && !sent[0].empty && !sent[0].last) begin
        owner <= 1'b1;
      end else if (sent[0].last) begin
        owner <= 1'b0;
      end
    end else if (owner && drop_jobs[owner_job]) begin
      owner <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && sent[0].first) begin
      owner_row   <= sent[0].row;
      owner_slice <= sent[0].slice;
      owner_job   <= sent[0].job;
    end
  end

  // Payload slots in use by staged and pushed requests. A slot freed by a take or
  // drop is reused from the next cycle on, after the arbiter has read it.
  always_comb begin
    slots_held = '0;
    for (int i = 0; i < HEAD_DEPTH; i++) begin
      if (HEAD_COUNT_W'(i) < head_count) begin
        slots_held[heads[i].offer.slot] = 1'b1;
      end
    end
    for (int i = 0; i < OFFERS; i++) begin
      if (SENT_COUNT_W'(i) < sent_count) begin
        slots_held[sent_slot[i]] = 1'b1;
      end
    end
    fill_slot = '0;
    for (int i = PAYLOAD_SLOTS - 1; i >= 0; i--) begin
      if (!slots_held[i]) begin
        fill_slot = PAYLOAD_SLOT_W'(i);
      end
    end
  end

  // Anything held of each job
  always_comb begin
    heads_hold = '0;
    for (int i = 0; i < HEAD_DEPTH; i++) begin
      if (HEAD_COUNT_W'(i) < head_count) begin
        heads_hold[heads[i].offer.job] = 1'b1;
      end
    end
    // An aborted entry behind a live one of the older job is left to the
    // arbiter, which keeps its kill mark past the release. Waiting for it would
    // close a loop through the accumulator blocks of the aborted rows, which are
    // swept only at the release.
    sent_jobs = '0;
    sent_live = 1'b0;
    for (int i = 0; i < OFFERS; i++) begin
      if (SENT_COUNT_W'(i) < sent_count && !sent_live) begin
        sent_jobs[sent[i].job] = 1'b1;
        sent_live = !drop_jobs[sent[i].job];
      end
    end
    for (int j = 0; j < JOB_SLOTS; j++) begin
      busy_jobs[j] = row_holds[j] || seg_holds[j]
          || (seg_front_valid_q && seg_front_q.job == JSLOT_W'(j))
          || (active && job == JSLOT_W'(j))
          || heads_hold[j]
          || pending_jobs[j];
    end
  end

endmodule
