// Fair arbiter

module hgm_fair_arb
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES  = 16,
    parameter int RB_SLOTS    = 512,
    parameter int NUM_TAGS    = 128,
    parameter int ACC_VECTORS = 256
) (
    input logic clk,
    input logic rst_n,

    hgm_cfg_if.unit   cfg,
    hgm_job_if.dst    job,
    hgm_req_if.arb    req,
    hgm_grant_if.arb  grant,
    hgm_free_if.arb   free,
    hgm_abort_if.unit abort
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int TAG_BITS = $clog2(NUM_TAGS);
  localparam int SLOT_BITS = $clog2(RB_SLOTS);
  localparam int ACC_BITS = $clog2(ACC_VECTORS);
  localparam int TAG_COUNT_W = TAG_BITS + 1;
  localparam int SLOT_COUNT_W = SLOT_BITS + 1;
  localparam int ACC_COUNT_W = ACC_BITS + 1;
  localparam int CAP_CMP_W = CAP_W + 1;
  localparam int COST_W = WRITE_BEATS_W;
  localparam int CREDIT_W = WEIGHT_W + QUANTUM_W;
  localparam int DEFICIT_W = CREDIT_W + 2;
  localparam int PENDING_W = 2;
  localparam int MAX_COST = (1 << COST_W) - 1;
  localparam int DEFER_CYCLES = 4;
  localparam int BANK_SHIFT = 2;
  localparam int DEFER_W = $clog2(DEFER_CYCLES + 1);

  initial begin
    if (NUM_QUEUES > MAX_QUEUES || (NUM_TAGS & (NUM_TAGS - 1)) != 0
        || (RB_SLOTS & (RB_SLOTS - 1)) != 0 || TAG_BITS > TAG_W || SLOT_BITS > SLOT_W
        || ACC_BITS > ACC_W) begin
      $error("hgm_fair_arb: unsupported parameters");
    end
  end

  // Configuration, registered ahead of use
  logic [CREDIT_W-1:0] credit[NUM_QUEUES];
  logic [COST_W-1:0] carry[NUM_QUEUES];
  logic [COST_W-1:0] bank[NUM_QUEUES];
  logic [BEATS_W-1:0] job_beats[NUM_QUEUES][JOB_SLOTS];
  logic [ACC_CLASS_W-1:0] job_acc_class[NUM_QUEUES][JOB_SLOTS];
  logic [BEATS_W-1:0] floor_beats[NUM_QUEUES];
  logic [ACC_CLASS_W-1:0] floor_acc_class[NUM_QUEUES];
  logic [CAP_W-1:0] cap_beats[NUM_QUEUES];
  logic [CAP_W-1:0] cap_slots[NUM_QUEUES];
  logic [CAP_W-1:0] cap_acc[NUM_QUEUES];

  // Resource counts
  logic [SLOT_COUNT_W-1:0] beats_out[NUM_QUEUES];
  logic [SLOT_COUNT_W-1:0] slots_held[NUM_QUEUES];
  logic [ACC_COUNT_W-1:0] acc_held[NUM_QUEUES];
  logic [TAG_BITS-1:0] tag_head;
  logic [TAG_COUNT_W-1:0] tags_free;
  logic [SLOT_BITS-1:0] slot_head;
  logic [SLOT_COUNT_W-1:0] slots_free;

  // Evaluation registers, one cycle ahead of the pick
  logic [NUM_QUEUES-1:0] eval_work;
  logic [NUM_QUEUES-1:0] eval_backlog;
  // Abort view of the offer, registered so that no input reaches req.take in the same cycle.
  // An abort therefore stops grants one cycle after abort.jobs rises.
  logic [NUM_QUEUES-1:0] stop;
  logic [NUM_QUEUES-1:0] eval_ready;
  logic [NUM_QUEUES-1:0] eval_caps_ok;
  logic [NUM_QUEUES-1:0] eval_res_ok;
  logic [NUM_QUEUES-1:0] eval_no_block;
  logic [NUM_QUEUES-1:0] eval_no_space;
  logic [NUM_QUEUES-1:0] eval_own_fit;
  logic [ACC_BITS-1:0] eval_own_base[NUM_QUEUES];

  // Per-queue views of the current offer
  logic [NUM_QUEUES-1:0] needs_block;
  logic [BEATS_W-1:0] gather_beats[NUM_QUEUES];
  logic [BURSTS_W-1:0] gather_bursts[NUM_QUEUES];
  logic [COST_W-1:0] cost[NUM_QUEUES];
  logic [COST_W-1:0] largest[NUM_QUEUES];
  logic [ACC_CLASS_W-1:0] offer_class[NUM_QUEUES];

  // Allocator
  logic [NUM_QUEUES-1:0] own_fit;
  logic [ACC_BITS-1:0] own_base[NUM_QUEUES];
  logic [ACC_CLASSES-1:0] cand_ok;
  logic [ACC_CLASSES-1:0] cand_pending;
  logic [ACC_BITS-1:0] cand_base[ACC_CLASSES];
  logic [JOB_SLOTS-1:0] sweep_busy[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] sweep_jobs[NUM_QUEUES];
  logic freed_valid;
  logic [QUEUE_BITS-1:0] freed_queue;
  logic [ACC_CLASS_W-1:0] freed_class;
  logic swept_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [ACC_BITS-1:0] swept_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_BITS-1:0] swept_queue;
  logic [ACC_CLASS_W-1:0] swept_class;

  // Waiters
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [NUM_QUEUES-1:0] waiting;
  logic [NUM_QUEUES-1:0] waiter_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] shared_allowed;
  logic [NUM_QUEUES-1:0] waiter_enter;
  logic [NUM_QUEUES-1:0] waiter_leave;
  logic [JSLOT_W-1:0] waiting_job[NUM_QUEUES];

  // Scheduler
  logic pick_slot;
  logic pick;
  logic drr_late;
  logic defer;
  logic [DEFER_W-1:0] defer_count;
  logic drr_found;
  logic [QUEUE_BITS-1:0] drr_winner;
  logic [NUM_QUEUES-1:0] drr_passed;
  logic [QUEUE_BITS-1:0] drr_pointer;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [DEFICIT_W-1:0] deficit[NUM_QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic settle;

  // Hold
  logic hold_valid;
  logic hold_fresh;
  logic [QUEUE_BITS-1:0] hold_queue;
  logic hold_commit;
  logic hold_drop;
  logic hold_no_block;

  // Commit
  logic pick_commit;
  logic commit;
  logic [QUEUE_BITS-1:0] commit_queue;
  req_t commit_req;
  logic commit_needs_block;
  logic [ACC_BITS-1:0] commit_block;
  logic [ACC_BITS-1:0] row_base[NUM_QUEUES][STREAMS];
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [STREAMS-1:0] row_base_valid[NUM_QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */
  grant_t commit_grant;
  logic skid_ready;
  logic skid_valid;
  logic [PENDING_W-1:0] pending[NUM_QUEUES][JOB_SLOTS];
  logic [JOB_SLOTS-1:0] aborted_seen[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] flush_release;

  // Current abort view of a job
  function automatic logic job_stopped(input logic [QUEUE_BITS-1:0] q,
                                       input logic [JSLOT_W-1:0] job_slot);
    return abort.jobs[int'(q)][job_slot] || abort.flush[int'(q)] || abort.release_q[int'(q)]
        || sweep_busy[q][job_slot];
  endfunction

  // Store job limits at dispatch
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (!rst_n || flush_release[q]) begin
          job_beats[q][j] <= '0;
          job_acc_class[q][j] <= '0;
        end else if (job.valid && job.qid == QUEUE_W'(q) && job.slot == JSLOT_W'(j)) begin
          job_beats[q][j] <= job.fields.max_beats;
          job_acc_class[q][j] <= job.fields.max_acc_class;
        end
      end
    end
  end

  // Effective caps and credit. The deficit bound uses bank, BANK_TURNS credits capped at MAX_COST
  // and at least the largest job request, so a queue whose offers stall for a few turns makes the
  // turns up later instead of losing them. Carry is the same with one credit.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [BEATS_W-1:0] beats_floor;
      logic [ACC_CLASS_W-1:0] class_floor;
      logic [CAP_W-1:0] acc_floor;
      logic [COST_W-1:0] credit_carry;
      logic [COST_W-1:0] credit_bank;
      logic [CREDIT_W+BANK_SHIFT-1:0] credit_turns;
      beats_floor = '0;
      class_floor = '0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (job_beats[q][j] > beats_floor) begin
          beats_floor = job_beats[q][j];
        end
        if (job_acc_class[q][j] > class_floor) begin
          class_floor = job_acc_class[q][j];
        end
      end
      acc_floor = CAP_W'(1) << floor_acc_class[q];
      credit_carry = (credit[q] > CREDIT_W'(MAX_COST)) ? COST_W'(MAX_COST) : COST_W'(credit[q]);
      credit_turns = (CREDIT_W + BANK_SHIFT)'(credit[q]) << BANK_SHIFT;
      credit_bank = (credit_turns > (CREDIT_W + BANK_SHIFT)'(MAX_COST)) ? COST_W'(MAX_COST)
          : COST_W'(credit_turns);
      if (!rst_n) begin
        floor_beats[q] <= '0;
        floor_acc_class[q] <= '0;
        cap_beats[q] <= '0;
        cap_slots[q] <= '0;
        cap_acc[q] <= '0;
        credit[q] <= '0;
        carry[q] <= '0;
        bank[q] <= '0;
      end else begin
        floor_beats[q] <= beats_floor;
        floor_acc_class[q] <= class_floor;
        cap_beats[q] <= (cfg.qcfg[q].cap_beats > CAP_W'(floor_beats[q]))
            ? cfg.qcfg[q].cap_beats : CAP_W'(floor_beats[q]);
        cap_slots[q] <= (cfg.qcfg[q].cap_slots > CAP_W'(floor_beats[q]))
            ? cfg.qcfg[q].cap_slots : CAP_W'(floor_beats[q]);
        cap_acc[q] <= (cfg.qcfg[q].cap_acc > acc_floor) ? cfg.qcfg[q].cap_acc : acc_floor;
        credit[q] <= cfg.qcfg[q].weight * cfg.qcfg[q].quantum;
        carry[q] <= (COST_W'(floor_beats[q]) > credit_carry) ? COST_W'(floor_beats[q]) : credit_carry;
        bank[q] <= (COST_W'(floor_beats[q]) > credit_bank) ? COST_W'(floor_beats[q]) : credit_bank;
      end
    end
  end

  // Decode the offers
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic empty;
      logic [COST_W-1:0] charge;
      logic [COST_W-1:0] offer_cost;
      empty = req.offer[q].empty;
      needs_block[q] = req.offer[q].first && !empty;
      gather_beats[q] = empty ? '0 : req.offer[q].beats;
      gather_bursts[q] = empty ? '0 : req.offer[q].bursts;
      offer_class[q] = req.offer[q].acc_class;
      charge = empty ? req.offer[q].write_beats : COST_W'(req.offer[q].beats);
      cost[q] = (charge == '0) ? COST_W'(1) : charge;
      offer_cost = req.valid[q] ? cost[q] : '0;
      largest[q] = (bank[q] > offer_cost) ? bank[q] : offer_cost;
    end
  end

  // Evaluate every queue
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic beats_ok;
      logic slots_ok;
      logic acc_cap_ok;
      logic shared_ok;
      logic shared_wait;
      logic no_space;
      logic [ACC_COUNT_W:0] acc_after;
      acc_after = (ACC_COUNT_W + 1)'(acc_held[q]) + ((ACC_COUNT_W + 1)'(1) << offer_class[q]);
      beats_ok = CAP_CMP_W'(beats_out[q]) + CAP_CMP_W'(gather_beats[q]) <= CAP_CMP_W'(cap_beats[q]);
      slots_ok = CAP_CMP_W'(slots_held[q]) + CAP_CMP_W'(gather_beats[q]) <= CAP_CMP_W'(cap_slots[q]);
      acc_cap_ok = !needs_block[q] || CAP_CMP_W'(acc_after) <= CAP_CMP_W'(cap_acc[q]);
      shared_ok = shared_allowed[q] && cand_ok[offer_class[q]];
      shared_wait = shared_allowed[q] && cand_pending[offer_class[q]];
      no_space = needs_block[q] && !own_fit[q] && !shared_ok && !shared_wait;
      eval_work[q] <= req.valid[q];
      eval_backlog[q] <= req.valid[q] || req.backlog[q];
      stop[q] <= job_stopped(QUEUE_BITS'(q), req.offer[q].job);
      eval_caps_ok[q] <= beats_ok && slots_ok && acc_cap_ok;
      eval_ready[q] <= beats_ok && slots_ok && acc_cap_ok && !no_space;
      eval_no_block[q] <= needs_block[q] && (!acc_cap_ok || no_space);
      eval_no_space[q] <= acc_cap_ok && no_space;
      eval_res_ok[q] <= TAG_COUNT_W'(gather_bursts[q]) <= tags_free
          && SLOT_COUNT_W'(gather_beats[q]) <= slots_free;
      eval_own_fit[q] <= needs_block[q] && own_fit[q];
      eval_own_base[q] <= own_base[q];
    end
  end

  // Pick at most every other cycle, and never while a grant is held
  assign pick_slot = rst_n && !hold_valid && !settle;

  // Hold the pick back for up to DEFER_CYCLES cycles while the queue on its turn has a running
  // job, no offer yet and more than one credit of deficit. Passing it would cut its turn short, so a
  // queue whose offers often come a cycle late would fall below its share.
  assign defer = pick_slot && drr_late && defer_count != DEFER_W'(DEFER_CYCLES);
  assign pick = pick_slot && !defer;

  always_ff @(posedge clk) begin
    if (!rst_n || pick) begin
      defer_count <= '0;
    end else if (defer) begin
      defer_count <= defer_count + 1'b1;
    end
  end

  // Start settled one cycle after reset so the evaluation registers have seen the reset state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= 1'b1;
    end else begin
      settle <= pick || hold_commit || hold_drop;
    end
  end

  hgm_arb_drr #(
      .NUM_QUEUES(NUM_QUEUES),
      .COST_W    (COST_W),
      .CREDIT_W  (CREDIT_W),
      .DEFICIT_W (DEFICIT_W)
  ) u_drr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cost       (cost),
      .credit     (credit),
      .largest    (largest),
      .carry      (carry),
      .work       (eval_work),
      .backlog    (eval_backlog),
      .ready      (eval_ready),
      .pick       (pick),
      .stop       (stop),
      .commit     (pick_commit),
      .found      (drr_found),
      .winner     (drr_winner),
      .passed     (drr_passed),
      .pointer    (drr_pointer),
      .late       (drr_late),
      .hold_charge(hold_commit),
      .hold_queue (hold_queue),
      .clear      (flush_release),
      .deficit    (deficit)
  );

  // Block for a request that needs one, as seen now
  function automatic logic block_now(input logic [QUEUE_BITS-1:0] q);
    return !needs_block[q] || eval_own_fit[q] || (shared_allowed[q] && cand_ok[offer_class[q]]);
  endfunction

  // Commit at the pick when every resource is there, otherwise hold. The live offer valid
  // is checked too, because the streamer withdraws an offer in the first cycle of its
  // job's abort, before the registered abort state reaches the pick
  always_comb begin
    pick_commit = pick && drr_found && eval_res_ok[drr_winner] && skid_ready &&
        block_now(drr_winner) && req.valid[drr_winner];
  end

  // A held grant waits out its first cycle because the deficit evaluation has not yet seen the
  // credit given at the pick. Caps and the abort state are checked again every cycle.
  always_comb begin
    hold_no_block = eval_no_block[hold_queue];
    hold_drop = rst_n && hold_valid && !hold_fresh && (stop[hold_queue] || !eval_work[hold_queue]
        || !eval_caps_ok[hold_queue] || hold_no_block);
    hold_commit = rst_n && hold_valid && !hold_fresh && !hold_drop && eval_res_ok[hold_queue]
        && skid_ready && block_now(hold_queue) && req.valid[hold_queue];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_fresh <= 1'b0;
    end else begin
      if (pick && drr_found && !pick_commit) begin
        hold_valid <= 1'b1;
      end else if (hold_commit || hold_drop) begin
        hold_valid <= 1'b0;
      end
      hold_fresh <= pick && drr_found && !pick_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (pick && drr_found) begin
      hold_queue <= drr_winner;
    end
  end

  // Commit
  assign commit = pick_commit || hold_commit;
  assign commit_queue = pick_commit ? drr_winner : hold_queue;
  assign commit_req = req.offer[int'(commit_queue)];
  assign commit_needs_block = needs_block[commit_queue];
  assign commit_block = eval_own_fit[commit_queue] ? eval_own_base[commit_queue]
      : cand_base[offer_class[commit_queue]];

  always_comb begin
    commit_grant = '0;
    commit_grant.qid = QUEUE_W'(commit_queue);
    commit_grant.req = commit_req;
    commit_grant.tag = TAG_W'(tag_head);
    commit_grant.slot = SLOT_W'(slot_head);
    if (commit_needs_block) begin
      commit_grant.acc_base = ACC_W'(commit_block);
    end else if (!commit_req.empty) begin
      commit_grant.acc_base = ACC_W'(row_base[commit_queue][commit_req.stream]);
    end
    if (commit_req.empty) begin
      commit_grant.tag  = '0;
      commit_grant.slot = '0;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      req.take[q] = commit && commit_queue == QUEUE_BITS'(q);
      req.no_block[q] = (pick && drr_passed[q] && eval_work[q] && eval_no_block[q] && !stop[q])
          || (hold_drop && hold_no_block && !stop[q] && hold_queue == QUEUE_BITS'(q));
    end
  end

  hgm_skid #(
      .WIDTH($bits(grant_t))
  ) u_grant_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit),
      .in_ready (skid_ready),
      .in_data  (commit_grant),
      .out_valid(skid_valid),
      .out_ready(grant.ready),
      .out_data (grant.info)
  );

  // Keep the grant port quiet while rst_n is low, the skid clears only at the first reset edge
  assign grant.valid = skid_valid && rst_n;

  // Block bases of the open row slices
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n || flush_release[q]) begin
        row_base_valid[q] <= '0;
      end else if (commit && commit_needs_block && commit_queue == QUEUE_BITS'(q)) begin
        row_base_valid[q][commit_req.stream] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit && commit_needs_block) begin
      row_base[commit_queue][commit_req.stream] <= commit_block;
    end
  end

  // Tag and slot rings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_head   <= '0;
      tags_free  <= TAG_COUNT_W'(NUM_TAGS);
      slot_head  <= '0;
      slots_free <= SLOT_COUNT_W'(RB_SLOTS);
    end else begin
      logic [BURSTS_W-1:0] bursts_taken;
      logic [ BEATS_W-1:0] beats_taken;
      bursts_taken = commit ? gather_bursts[commit_queue] : '0;
      beats_taken  = commit ? gather_beats[commit_queue] : '0;
      tag_head   <= tag_head + TAG_BITS'(bursts_taken);
      slot_head  <= slot_head + SLOT_BITS'(beats_taken);
      tags_free  <= tags_free + TAG_COUNT_W'(free.tag_valid) - TAG_COUNT_W'(bursts_taken);
      slots_free <= slots_free + SLOT_COUNT_W'(free.slot_valid) - SLOT_COUNT_W'(beats_taken);
    end
  end

  // Per-queue counts
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic granted;
      logic [ACC_COUNT_W-1:0] acc_in;
      logic [ACC_COUNT_W-1:0] acc_out;
      granted = commit && commit_queue == QUEUE_BITS'(q);
      acc_in  = (granted && needs_block[q]) ? ACC_COUNT_W'(1) << offer_class[q] : '0;
      acc_out = '0;
      if (freed_valid && freed_queue == QUEUE_BITS'(q)) begin
        acc_out = ACC_COUNT_W'(1) << freed_class;
      end
      if (swept_valid && swept_queue == QUEUE_BITS'(q)) begin
        acc_out = acc_out + (ACC_COUNT_W'(1) << swept_class);
      end
      if (!rst_n) begin
        beats_out[q]  <= '0;
        slots_held[q] <= '0;
        acc_held[q]   <= '0;
      end else begin
        beats_out[q] <= beats_out[q] + (granted ? SLOT_COUNT_W'(gather_beats[q]) : '0)
            - SLOT_COUNT_W'(free.beat_valid && free.beat_queue == QUEUE_W'(q));
        slots_held[q] <= slots_held[q] + (granted ? SLOT_COUNT_W'(gather_beats[q]) : '0)
            - SLOT_COUNT_W'(free.slot_valid && free.slot_queue == QUEUE_W'(q));
        acc_held[q] <= acc_held[q] + acc_in - acc_out;
      end
    end
  end

  // Accumulator blocks
  hgm_arb_acc_alloc #(
      .NUM_QUEUES (NUM_QUEUES),
      .ACC_VECTORS(ACC_VECTORS)
  ) u_acc_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .query_class (offer_class),
      .own_fit     (own_fit),
      .own_base    (own_base),
      .cand_ok     (cand_ok),
      .cand_pending(cand_pending),
      .cand_base   (cand_base),
      .claim_valid (commit && commit_needs_block),
      .claim_base  (commit_block),
      .claim_class (commit_req.acc_class),
      .claim_queue (commit_queue),
      .claim_job   (commit_req.job),
      .free_valid  (free.acc_valid),
      .free_base   (ACC_BITS'(free.acc_base)),
      .free_class  (free.acc_class),
      .sweep_start (abort.release_q[NUM_QUEUES-1:0]),
      .sweep_jobs  (sweep_jobs),
      .sweep_busy  (sweep_busy),
      .freed_valid (freed_valid),
      .freed_queue (freed_queue),
      .freed_class (freed_class),
      .swept_valid (swept_valid),
      .swept_base  (swept_base),
      .swept_queue (swept_queue),
      .swept_class (swept_class)
  );

  // Waiters for shared space
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      waiter_enter[q] = req.no_block[q] && eval_no_space[q];
      waiter_leave[q] = (commit && commit_needs_block && commit_queue == QUEUE_BITS'(q))
          || abort.jobs[q][waiting_job[q]] || abort.flush[q];
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        waiting_job[q] <= '0;
      end else if (waiter_enter[q]) begin
        waiting_job[q] <= req.offer[q].job;
      end
    end
  end

  hgm_arb_waiters #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_waiters (
      .clk        (clk),
      .rst_n      (rst_n),
      .enter      (waiter_enter),
      .enter_start(drr_pointer),
      .leave      (waiter_leave),
      .waiting    (waiting),
      .head       (waiter_head),
      .allowed    (shared_allowed)
  );

  // Abort: jobs seen under abort are swept at release
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n || abort.release_q[q]) begin
        aborted_seen[q] <= '0;
      end else begin
        aborted_seen[q] <= aborted_seen[q] | abort.jobs[q];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sweep_jobs[q] = aborted_seen[q] | abort.jobs[q] | {JOB_SLOTS{abort.flush[q]}};
      flush_release[q] = abort.release_q[q] && abort.flush[q];
    end
  end

  // Grants waiting in the skid, per job
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        logic push;
        logic pop;
        push = commit && commit_queue == QUEUE_BITS'(q) && commit_req.job == JSLOT_W'(j);
        pop = grant.valid && grant.ready && grant.info.qid == QUEUE_W'(q)
            && grant.info.req.job == JSLOT_W'(j);
        if (!rst_n) begin
          pending[q][j] <= '0;
        end else begin
          pending[q][j] <= pending[q][j] + PENDING_W'(push) - PENDING_W'(pop);
        end
      end
    end
  end

  // Drained when nothing of an aborted job is held or waiting in the skid
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic busy;
      busy = hold_valid && hold_queue == QUEUE_BITS'(q) && abort.jobs[q][req.offer[q].job];
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (abort.jobs[q][j] && pending[q][j] != '0) begin
          busy = 1'b1;
        end
      end
      abort.drained[DRAIN_ARB][q] = !busy;
    end
  end

endmodule
