// Fair arbiter checker

module hgm_fair_arb_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES  = 16,
    parameter int RB_SLOTS    = 512,
    parameter int NUM_TAGS    = 128,
    parameter int ACC_VECTORS = 256,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int ACC_BITS = $clog2(ACC_VECTORS)
) (
    input logic clk,
    input logic rst_n,

    input queue_cfg_t qcfg[NUM_QUEUES],

    input logic                   job_valid,
    input logic [    QUEUE_W-1:0] job_qid,
    input logic [    JSLOT_W-1:0] job_slot,
    input logic [    BEATS_W-1:0] job_max_beats,
    input logic [ACC_CLASS_W-1:0] job_max_acc_class,

    input logic [NUM_QUEUES-1:0] req_valid,
    input req_t                  req_offer   [NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] req_take,
    input logic [NUM_QUEUES-1:0] req_no_block,

    input logic   grant_valid,
    input logic   grant_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block base of a grant is checked by the testbench
    input grant_t grant_info,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   free_beat_valid,
    input logic [    QUEUE_W-1:0] free_beat_queue,
    input logic                   free_slot_valid,
    input logic [    QUEUE_W-1:0] free_slot_queue,
    input logic                   free_tag_valid,
    input logic                   free_acc_valid,
    input logic [      ACC_W-1:0] free_acc_base,
    input logic [ACC_CLASS_W-1:0] free_acc_class,

    input logic [JOB_SLOTS-1:0] abort_jobs[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] abort_flush,
    input logic [NUM_QUEUES-1:0] abort_release,
    input logic [NUM_QUEUES-1:0] abort_drained,

    input logic                   commit,
    input logic [ QUEUE_BITS-1:0] commit_queue,
    input logic                   commit_needs_block,
    input logic [   ACC_BITS-1:0] commit_block,
    input logic [    STREAMS-1:0] row_base_valid    [NUM_QUEUES],
    input logic                   swept_valid,
    input logic [   ACC_BITS-1:0] swept_base,
    input logic [ACC_CLASS_W-1:0] swept_class,

    input logic                  pick,
    input logic                  defer,
    input logic                  drr_found,
    input logic [QUEUE_BITS-1:0] drr_winner,
    input logic [NUM_QUEUES-1:0] eval_work,
    input logic [NUM_QUEUES-1:0] eval_ready,
    input logic [NUM_QUEUES-1:0] stop,
    input logic [NUM_QUEUES-1:0] waiting,
    input logic [NUM_QUEUES-1:0] waiter_head
);

  localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE;
  localparam int MAX_COST = (1 << WRITE_BEATS_W) - 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that hold resources are checked
  req_t commit_req;
  /* verilator lint_on UNUSEDSIGNAL */
  assign commit_req = req_offer[commit_queue];

  // Picks are deferred for at most four cycles in a row
  int deferred;
  always_ff @(posedge clk) begin
    if (!rst_n || !defer) begin
      deferred <= 0;
    end else begin
      deferred <= deferred + 1;
    end
  end

  a_defer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) deferred <= 3 || !defer);
  a_defer_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !(defer && pick));

  // Shadow counts, kept from the ports
  int beats_out[NUM_QUEUES];
  int slots_held[NUM_QUEUES];
  int acc_held[NUM_QUEUES];
  int tags_out;
  int slots_out;
  int tag_next;
  int slot_next;
  int job_beats[NUM_QUEUES][JOB_SLOTS];
  int job_vectors[NUM_QUEUES][JOB_SLOTS];
  int cap_beats_seen[NUM_QUEUES][3];
  int cap_slots_seen[NUM_QUEUES][3];
  int cap_acc_seen[NUM_QUEUES][3];
  logic [ACC_VECTORS-1:0] used;
  logic [ACC_VECTORS-1:0] owned;
  int owner_queue[ACC_VECTORS];
  int owner_class[ACC_VECTORS];
  int credit_max[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] jobs_seen[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] flush_seen;

  // Largest request floor
  function automatic int floor_of(input int values[JOB_SLOTS]);
    int result;
    result = 0;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (values[j] > result) begin
        result = values[j];
      end
    end
    return result;
  endfunction

  // Cap as the arbiter may still see it, a write takes two cycles to act
  function automatic int cap_of(input int seen[3], input int floor_value);
    int result;
    result = floor_value;
    for (int i = 0; i < 3; i++) begin
      if (seen[i] > result) begin
        result = seen[i];
      end
    end
    return result;
  endfunction

  function automatic logic block_free(input logic [ACC_VECTORS-1:0] map, input int base,
                                      input int size);
    for (int v = 0; v < size; v++) begin
      if (map[base+v]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Update the shadow state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_out <= 0;
      slots_out <= 0;
      tag_next <= 0;
      slot_next <= 0;
      used <= '0;
      owned <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        beats_out[q]  <= 0;
        slots_held[q] <= 0;
        acc_held[q]   <= 0;
        for (int j = 0; j < JOB_SLOTS; j++) begin
          job_beats[q][j]   <= 0;
          job_vectors[q][j] <= 0;
        end
      end
    end else begin
      int tags_delta;
      int slots_delta;
      logic [ACC_VECTORS-1:0] used_next;
      logic [ACC_VECTORS-1:0] owned_next;
      tags_delta  = free_tag_valid ? -1 : 0;
      slots_delta = free_slot_valid ? -1 : 0;
      used_next   = used;
      owned_next  = owned;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int beats_delta;
        int held_delta;
        beats_delta = (free_beat_valid && int'(free_beat_queue) == q) ? -1 : 0;
        held_delta  = (free_slot_valid && int'(free_slot_queue) == q) ? -1 : 0;
        if (req_take[q] && !req_offer[q].empty) begin
          beats_delta += int'(req_offer[q].beats);
          held_delta += int'(req_offer[q].beats);
          tags_delta += int'(req_offer[q].bursts);
          slots_delta += int'(req_offer[q].beats);
        end
        beats_out[q]  <= beats_out[q] + beats_delta;
        slots_held[q] <= slots_held[q] + held_delta;
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (abort_release[q] && abort_flush[q]) begin
            job_beats[q][j]   <= 0;
            job_vectors[q][j] <= 0;
          end else if (job_valid && int'(job_qid) == q && int'(job_slot) == j) begin
            job_beats[q][j]   <= int'(job_max_beats);
            job_vectors[q][j] <= 1 << job_max_acc_class;
          end
        end
      end
      tags_out  <= tags_out + tags_delta;
      slots_out <= slots_out + slots_delta;

      if (commit && commit_needs_block) begin
        int size;
        size = 1 << commit_req.acc_class;
        for (int v = 0; v < size; v++) begin
          used_next[int'(commit_block)+v] = 1'b1;
        end
        owned_next[commit_block] = 1'b1;
        owner_queue[commit_block] <= int'(commit_queue);
        owner_class[commit_block] <= int'(commit_req.acc_class);
        acc_held[commit_queue] <= acc_held[commit_queue] + size;
      end
      if (free_acc_valid && owned[free_acc_base[ACC_BITS-1:0]]) begin
        for (int v = 0; v < (1 << free_acc_class); v++) begin
          used_next[int'(free_acc_base)+v] = 1'b0;
        end
        owned_next[free_acc_base[ACC_BITS-1:0]] = 1'b0;
        acc_held[owner_queue[free_acc_base[ACC_BITS-1:0]]]
            <= acc_held[owner_queue[free_acc_base[ACC_BITS-1:0]]] - (1 << free_acc_class);
      end
      if (swept_valid && owned[swept_base]) begin
        for (int v = 0; v < (1 << swept_class); v++) begin
          used_next[int'(swept_base)+v] = 1'b0;
        end
        owned_next[swept_base] = 1'b0;
        acc_held[owner_queue[swept_base]] <= acc_held[owner_queue[swept_base]] - (1 << swept_class);
      end
      used  <= used_next;
      owned <= owned_next;

      if (grant_valid && grant_ready && !grant_info.req.empty) begin
        tag_next  <= (tag_next + int'(grant_info.req.bursts)) % NUM_TAGS;
        slot_next <= (slot_next + int'(grant_info.req.beats)) % RB_SLOTS;
      end
    end
  end

  // Abort state of the previous cycle
  always_ff @(posedge clk) begin
    jobs_seen  <= abort_jobs;
    flush_seen <= abort_flush;
  end

  // Largest credit of every queue since reset
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        credit_max[q] <= 0;
      end else if (int'(qcfg[q].weight) * int'(qcfg[q].quantum) > credit_max[q]) begin
        credit_max[q] <= int'(qcfg[q].weight) * int'(qcfg[q].quantum);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cap_beats_seen[q][0] <= int'(qcfg[q].cap_beats);
      cap_slots_seen[q][0] <= int'(qcfg[q].cap_slots);
      cap_acc_seen[q][0]   <= int'(qcfg[q].cap_acc);
      for (int i = 1; i < 3; i++) begin
        cap_beats_seen[q][i] <= cap_beats_seen[q][i-1];
        cap_slots_seen[q][i] <= cap_slots_seen[q][i-1];
        cap_acc_seen[q][i]   <= cap_acc_seen[q][i-1];
      end
    end
  end

  // Global rings
  a_tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) tags_out >= 0 && tags_out <= NUM_TAGS);
  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slots_out >= 0 && slots_out <= RB_SLOTS);
  a_grant_tag_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_info.req.empty |-> int'(grant_info.tag) == tag_next);
  a_grant_slot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_info.req.empty |-> int'(grant_info.slot) == slot_next);
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_take));
  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst_n |-> !grant_valid && req_take == '0);

  // Blocks
  a_block_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_needs_block
      |-> (int'(commit_block) & ((1 << commit_req.acc_class) - 1)) == 0);
  a_block_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_needs_block |-> block_free(
      used, int'(commit_block), 1 << commit_req.acc_class
  ));
  a_block_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_needs_block
      |-> int'(commit_block) < SHARED_VECTORS
          || (int'(commit_block) >= SHARED_VECTORS + int'(commit_queue) * ACC_RESERVED_PER_QUEUE
              && int'(commit_block) < SHARED_VECTORS
                 + (int'(commit_queue) + 1) * ACC_RESERVED_PER_QUEUE));
  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_acc_valid |-> owned[free_acc_base[ACC_BITS-1:0]]
          && owner_class[free_acc_base[ACC_BITS-1:0]] == int'(free_acc_class));
  a_sweep_owned :
  assert property (@(posedge clk) disable iff (!rst_n) swept_valid |-> owned[swept_base]);
  a_row_base_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !commit_req.first && !commit_req.empty
      |-> row_base_valid[commit_queue][commit_req.stream]);
  a_shared_by_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_needs_block && int'(commit_block) < SHARED_VECTORS && waiting != '0
      |-> waiter_head[commit_queue]);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    int beats_cap;
    int slots_cap;
    int acc_cap;
    assign beats_cap = cap_of(cap_beats_seen[q], floor_of(job_beats[q]));
    assign slots_cap = cap_of(cap_slots_seen[q], floor_of(job_beats[q]));
    assign acc_cap   = cap_of(cap_acc_seen[q], floor_of(job_vectors[q]));

    // Caps, never below the largest request of a dispatched job
    a_beats_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_take[q] && !req_offer[q].empty
        |-> beats_out[q] + int'(req_offer[q].beats) <= beats_cap);
    a_slots_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_take[q] && !req_offer[q].empty
        |-> slots_held[q] + int'(req_offer[q].beats) <= slots_cap);
    a_acc_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_take[q] && req_offer[q].first && !req_offer[q].empty
        |-> acc_held[q] + (1 << req_offer[q].acc_class) <= acc_cap);

    // Nothing of a job aborted since the previous cycle is taken, and drained means
    // nothing is pending
    a_no_aborted_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_take[q] |-> !(abort_jobs[q][req_offer[q].job] && jobs_seen[q][req_offer[q].job])
            && !(abort_flush[q] && flush_seen[q]));
    a_drained_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid && int'(grant_info.qid) == q && abort_drained[q]
        |-> !abort_jobs[q][grant_info.req.job]);
    a_take_and_no_block :
    assert property (@(posedge clk) disable iff (!rst_n) !(req_take[q] && req_no_block[q]));
    a_take_needs_offer :
    assert property (@(posedge clk) disable iff (!rst_n) req_take[q] |-> req_valid[q]);

    // Bounded wait in picks for a queue that stays eligible. The bound is
    // (MAX_COST + 2) * (1 + sum over the other queues of (credit + MAX_COST)),
    // with the largest credit each queue has had since reset.
    longint other_credit;
    longint bound;
    longint waited;
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waited <= 0;
      end else begin
        if (pick) begin
          if (!(eval_work[q] && eval_ready[q] && !stop[q] && qcfg[q].weight != '0
                && qcfg[q].quantum != '0)
              || (drr_found && int'(drr_winner) == q)) begin
            waited <= 0;
          end else begin
            waited <= waited + 1;
          end
        end
      end
    end

    always_comb begin
      other_credit = 0;
      for (int p = 0; p < NUM_QUEUES; p++) begin
        if (p != q) begin
          other_credit += longint'(credit_max[p]) + longint'(MAX_COST);
        end
      end
      bound = (longint'(MAX_COST) + longint'(2)) * (other_credit + longint'(1));
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= bound);
  end

endmodule

bind hgm_fair_arb hgm_fair_arb_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .RB_SLOTS   (RB_SLOTS),
    .NUM_TAGS   (NUM_TAGS),
    .ACC_VECTORS(ACC_VECTORS)
) u_fair_arb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .qcfg              (cfg.qcfg[0:NUM_QUEUES-1]),
    .job_valid         (job.valid),
    .job_qid           (job.qid),
    .job_slot          (job.slot),
    .job_max_beats     (job.fields.max_beats),
    .job_max_acc_class (job.fields.max_acc_class),
    .req_valid         (req.valid[NUM_QUEUES-1:0]),
    .req_offer         (req.offer[0:NUM_QUEUES-1]),
    .req_take          (req.take[NUM_QUEUES-1:0]),
    .req_no_block      (req.no_block[NUM_QUEUES-1:0]),
    .grant_valid       (grant.valid),
    .grant_ready       (grant.ready),
    .grant_info        (grant.info),
    .free_beat_valid   (free.beat_valid),
    .free_beat_queue   (free.beat_queue),
    .free_slot_valid   (free.slot_valid),
    .free_slot_queue   (free.slot_queue),
    .free_tag_valid    (free.tag_valid),
    .free_acc_valid    (free.acc_valid),
    .free_acc_base     (free.acc_base),
    .free_acc_class    (free.acc_class),
    .abort_jobs        (abort.jobs[0:NUM_QUEUES-1]),
    .abort_flush       (abort.flush[NUM_QUEUES-1:0]),
    .abort_release     (abort.release_q[NUM_QUEUES-1:0]),
    .abort_drained     (abort.drained[DRAIN_ARB][NUM_QUEUES-1:0]),
    .commit            (commit),
    .commit_queue      (commit_queue),
    .commit_needs_block(commit_needs_block),
    .commit_block      (commit_block),
    .row_base_valid    (row_base_valid),
    .swept_valid       (swept_valid),
    .swept_base        (swept_base),
    .swept_class       (swept_class),
    .pick              (pick),
    .defer             (defer),
    .drr_found         (drr_found),
    .drr_winner        (drr_winner),
    .eval_work         (eval_work),
    .eval_ready        (eval_ready),
    .stop              (stop),
    .waiting           (waiting),
    .waiter_head       (waiter_head)
);
