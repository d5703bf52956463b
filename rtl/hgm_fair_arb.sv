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
    hgm_abort_if.arb  abort
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int NUM_OFFERS = NUM_QUEUES * STREAMS;
  localparam int TAG_BITS = $clog2(NUM_TAGS);
  localparam int SLOT_BITS = $clog2(RB_SLOTS);
  localparam int ACC_BITS = $clog2(ACC_VECTORS);
  localparam int TAG_COUNT_W = TAG_BITS + 1;
  localparam int SLOT_COUNT_W = SLOT_BITS + 1;
  localparam int HELD_W = ((SLOT_BITS > ACC_BITS) ? SLOT_BITS : ACC_BITS) + 1;
  localparam int CAP_HELD_W = HELD_W + 1;
  localparam int CAP_HELD_MAX = (1 << CAP_HELD_W) - 1;
  localparam int ROOM_W = 6;
  localparam int ROOM_MAX = (1 << ROOM_W) - 1;
  localparam int COST_W = WRITE_BEATS_W;
  localparam int CREDIT_W = WEIGHT_W + QUANTUM_W;
  localparam int DEFICIT_W = CREDIT_W + 1;
  localparam int GRANT_DEPTH = 2;
  localparam int PENDING_W = $clog2(GRANT_DEPTH + 1);
  localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int PAYLOAD_DEPTH = NUM_OFFERS * PAYLOAD_SLOTS;
  localparam int PAYLOAD_ADDR_W = $clog2(PAYLOAD_DEPTH);
  localparam int OFFER_BITS = $clog2(NUM_OFFERS);
  localparam int RESOURCES = 3;
  localparam int RES_BEATS = 0;
  localparam int RES_SLOTS = 1;
  localparam int RES_ACC = 2;
  localparam int ROOMS = 2;
  localparam int ROOM_GATHER = 0;
  localparam int ROOM_ACC = 1;
  localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE;
  localparam int SHARED_W = $clog2(SHARED_VECTORS + 1);

  // One entry more than OFFER_DEPTH per stream, because take and drop leave a cycle late
  localparam int OFFER_ENTRIES = OFFER_DEPTH + 1;

  initial begin
    if (NUM_QUEUES > MAX_QUEUES || (NUM_TAGS & (NUM_TAGS - 1)) != 0
        || (RB_SLOTS & (RB_SLOTS - 1)) != 0 || TAG_BITS > TAG_W || SLOT_BITS > SLOT_W
        || ACC_BITS > ACC_W) begin
      $error("hgm_fair_arb: unsupported parameters");
    end
  end

  // Job limits and effective settings
  logic [COST_W-1:0] dispatch_largest;
  logic [BEATS_W-1:0] beats_floor[NUM_QUEUES];
  logic [ACC_CLASS_W-1:0] class_floor[NUM_QUEUES];
  logic [CAP_HELD_W-1:0] cap[NUM_QUEUES][RESOURCES];
  logic [CREDIT_W-1:0] credit[NUM_QUEUES];
  logic [DEFICIT_W-1:0] limit[NUM_QUEUES];

  // Settings read by the credit scan
  logic [WEIGHT_W-1:0] weight[NUM_QUEUES];
  logic [QUANTUM_W-1:0] quantum[NUM_QUEUES];

  // Abort view, registered before arbitration
  logic [JOB_SLOTS-1:0] kill[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] barred[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] released;
  logic [NUM_QUEUES-1:0] flush_release;
  logic [JOB_SLOTS-1:0] aborted_seen[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] sweep_jobs[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] sweep_busy[NUM_QUEUES];

  // Offer registers
  logic [STREAMS-1:0] head_valid[NUM_QUEUES];
  logic [STREAMS-1:0] head_dead[NUM_QUEUES];
  offer_t head_offer[NUM_QUEUES][STREAMS];
  logic [COST_W-1:0] head_cost[NUM_QUEUES][STREAMS];
  logic [JOB_SLOTS-1:0] live_jobs[NUM_QUEUES][STREAMS];
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [NUM_OFFERS-1:0] overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] backlog;
  logic [NUM_OFFERS-1:0] take_now;
  logic [NUM_OFFERS-1:0] drop_now;

  // Head decode
  logic [STREAMS-1:0] needs_block[NUM_QUEUES];
  logic [BEATS_W-1:0] gather_beats[NUM_QUEUES][STREAMS];
  logic [BURSTS_W-1:0] gather_bursts[NUM_QUEUES][STREAMS];
  logic [ACC_CLASS_W-1:0] head_class[NUM_QUEUES][STREAMS];
  logic [ROOM_W-1:0] usage[NUM_QUEUES][STREAMS][ROOMS];

  // Eligibility
  logic [STREAMS-1:0] ready[NUM_QUEUES];
  logic [STREAMS-1:0] fits[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] work;
  logic [STREAMS-1:0] rooms_ok[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] blocked;
  logic [JSLOT_W-1:0] blocked_job[NUM_QUEUES];
  logic [STREAM_W-1:0] blocked_stream[NUM_QUEUES];
  logic [ACC_CLASS_W-1:0] blocked_class[NUM_QUEUES];

  // Resource counts and rooms
  logic [HELD_W-1:0] count[NUM_QUEUES][RESOURCES];
  logic [ROOM_W-1:0] room[NUM_QUEUES][ROOMS];
  logic [ROOM_W-1:0] room_eff[NUM_QUEUES][ROOMS];
  logic [HELD_W-1:0] next_count[NUM_QUEUES][RESOURCES];
  logic [ROOM_W-1:0] next_room[NUM_QUEUES][ROOMS];
  logic [ROOM_W-1:0] chosen_room[ROOMS];
  logic [ROOM_W-1:0] chosen_use[ROOMS];
  logic last_valid;
  logic [QUEUE_BITS-1:0] last_queue;
  logic [ROOM_W-1:0] last_use[ROOMS];
  logic [ROOM_W-1:0] last_room[ROOMS];
  logic last_shared;
  logic [ACC_CLASS_W-1:0] last_class;
  logic beat_freed;
  logic [QUEUE_W-1:0] beat_freed_queue;
  logic slot_freed;
  logic [QUEUE_W-1:0] slot_freed_queue;
  logic acc_freed;
  logic acc_freed_shared;
  logic [QUEUE_BITS-1:0] acc_freed_queue;
  logic [ACC_CLASS_W-1:0] acc_freed_class;
  logic acc_swept;
  logic acc_swept_shared;
  logic [QUEUE_BITS-1:0] acc_swept_queue;
  logic [ACC_CLASS_W-1:0] acc_swept_class;
  logic tag_freed;
  logic [TAG_COUNT_W-1:0] tags_free;
  logic [SLOT_BITS-1:0] slot_head;
  logic [SLOT_COUNT_W-1:0] slots_free;
  logic ids_plenty;
  logic slots_plenty;

  // Allocator
  logic [ACC_CLASSES-1:0] own_fit[NUM_QUEUES];
  logic [ACC_BITS-1:0] own_base[NUM_QUEUES][ACC_CLASSES];
  logic [ACC_CLASSES-1:0] cand_ok;
  logic [ACC_CLASSES-1:0] cand_pending;
  logic [ACC_BITS-1:0] cand_base[ACC_CLASSES];
  logic freed_valid;
  logic [ACC_BITS-1:0] freed_base;
  logic [QUEUE_BITS-1:0] freed_queue;
  logic [ACC_CLASS_W-1:0] freed_class;
  logic swept_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [ACC_BITS-1:0] swept_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_BITS-1:0] swept_queue;
  logic [ACC_CLASS_W-1:0] swept_class;

  // Shares of the shared space. The count, the sum and the claim are also read by the
  // bound checker and the top-level tests.
  logic [SHARED_W-1:0] shared_held[NUM_QUEUES];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WEIGHT_W+QUEUE_BITS:0] weight_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] under;
  logic [NUM_QUEUES-1:0] share_gate;
  logic [SLOT_COUNT_W:0] slot_limit[NUM_QUEUES];

  // Waiters and the claim
  logic [NUM_QUEUES-1:0] waiting;
  logic [STREAM_W-1:0] waiting_stream[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] under_waiting;
  logic [NUM_QUEUES-1:0] first_waiter;
  logic claim_valid;
  logic [QUEUE_BITS-1:0] claim_queue;
  logic [ACC_BITS-1:0] claim_base;
  logic [ACC_CLASS_W-1:0] claim_class;
  logic [SHARED_VECTORS-1:0] claim_mask;
  logic claim_starting;
  logic claim_empty;
  logic [SHARED_VECTORS-1:0] shared_used;
  logic [STREAMS-1:0] claim_take[NUM_QUEUES];

  // Scheduler
  logic [STREAMS-1:0] chosen[NUM_QUEUES];
  logic [STREAMS-1:0] granted[NUM_QUEUES];
  logic commit;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [DEFICIT_W-1:0] deficit[NUM_QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_BITS-1:0] pointer;

  // Commit
  logic [QUEUE_BITS-1:0] commit_queue;
  logic [STREAM_W-1:0] commit_stream;
  offer_t commit_offer;
  logic commit_read;
  logic commit_needs_block;
  logic [ACC_BITS-1:0] commit_block;
  logic [ACC_BITS-1:0] head_block[NUM_QUEUES][STREAMS];
  logic [BEATS_W-1:0] commit_beats;
  logic [BURSTS_W-1:0] commit_bursts;
  logic [SLOT_BITS-1:0] commit_slot;
  logic [PENDING_W-1:0] pending[NUM_QUEUES][JOB_SLOTS];

  // Payload join and grant queue
  logic join_valid;
  logic [QUEUE_BITS-1:0] join_queue;
  logic [STREAM_W-1:0] join_stream;
  offer_t join_offer;
  logic [SLOT_BITS-1:0] join_slot;
  logic join_needs_block;
  logic [ACC_BITS-1:0] join_block;
  logic [ACC_BITS-1:0] row_read_base;
  logic row_hit;
  logic [ACC_BITS-1:0] row_hit_base;
  payload_t join_payload;
  grant_t joined;
  logic queue_valid;
  grant_t queue_info;
  logic [GRANT_COUNT_W-1:0] grant_count;
  logic grant_room;
  logic grant_bypass;

  // Largest write of an empty slice, for any output alignment
  function automatic logic [COST_W-1:0] write_bound(input logic [DIM_W-1:0] dim,
                                                    input out_fmt_e out_fmt);
    logic [DIM_W-1:0] elems;
    logic [DIM_W+2:0] bytes;
    elems = (dim > DIM_W'(SLICE_ELEMS)) ? DIM_W'(SLICE_ELEMS) : dim;
    bytes = (out_fmt == OUT_BF16) ? (DIM_W + 3)'(elems) << 1 : (DIM_W + 3)'(elems) << 2;
    return COST_W'((bytes + (DIM_W + 3)'(62)) >> 5);
  endfunction

  // Room under a cap, held between 0 and ROOM_MAX
  function automatic logic [ROOM_W-1:0] room_of(input logic [CAP_HELD_W-1:0] cap_value,
                                                input logic [HELD_W-1:0] held);
    logic [CAP_HELD_W:0] left;
    left = {1'b0, cap_value} - (CAP_HELD_W + 1)'(held);
    if (left[CAP_HELD_W]) begin
      return '0;
    end else if (left[CAP_HELD_W-1:ROOM_W] != '0) begin
      return ROOM_W'(ROOM_MAX);
    end
    return ROOM_W'(left);
  endfunction

  // Effective cap, at most the ceiling and never below the floor. No count exceeds HELD_W
  // bits, so a cap is held saturated at CAP_HELD_MAX, which still leaves the full room above
  // any count.
  function automatic logic [CAP_HELD_W-1:0] cap_of(
      input logic [CAP_W-1:0] cap_value, input logic [CAP_HELD_W-1:0] floor_value,
      input logic [CAP_HELD_W-1:0] ceiling = CAP_HELD_W'(CAP_HELD_MAX));
    logic [CAP_HELD_W-1:0] held_cap;
    held_cap = (cap_value > CAP_W'(ceiling)) ? ceiling : CAP_HELD_W'(cap_value);
    return (held_cap > floor_value) ? held_cap : floor_value;
  endfunction

  // Largest request of a dispatched job
  always_comb begin
    logic [COST_W-1:0] write_largest;
    write_largest = write_bound(job.fields.window.dim, job.fields.out_fmt);
    dispatch_largest = (write_largest > COST_W'(job.fields.max_beats)) ? write_largest
        : COST_W'(job.fields.max_beats);
  end

  // Effective caps
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        for (int r = 0; r < RESOURCES; r++) begin
          cap[q][r] <= '0;
        end
      end else begin
        cap[q][RES_BEATS] <= cap_of(cfg.qcfg[q].cap_beats, CAP_HELD_W'(beats_floor[q]));
        cap[q][RES_SLOTS] <= cap_of(cfg.qcfg[q].cap_slots, CAP_HELD_W'(beats_floor[q]),
                                    CAP_HELD_W'(slot_limit[q]));
        cap[q][RES_ACC]   <= cap_of(cfg.qcfg[q].cap_acc, CAP_HELD_W'(1) << class_floor[q]);
      end
    end
  end

  // Credits and deficit limits
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weight[q]  = cfg.qcfg[q].weight;
      quantum[q] = cfg.qcfg[q].quantum;
    end
  end

  hgm_arb_credit_scan #(
      .NUM_QUEUES(NUM_QUEUES),
      .COST_W    (COST_W)
  ) u_credit_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .weight          (weight),
      .quantum         (quantum),
      .dispatch_valid  (job.valid),
      .dispatch_queue  (QUEUE_BITS'(job.qid)),
      .dispatch_slot   (job.slot),
      .dispatch_beats  (job.fields.max_beats),
      .dispatch_class  (job.fields.max_acc_class),
      .dispatch_largest(dispatch_largest),
      .job_backlog     (req.job_backlog),
      .live_jobs       (live_jobs),
      .beats_floor     (beats_floor),
      .class_floor     (class_floor),
      .credit          (credit),
      .limit           (limit)
  );

  // Register the abort view. Kill covers aborted jobs and the reset queue, barred also
  // the release cycle and job slots under sweep.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        kill[q] <= '0;
        released[q] <= 1'b0;
        backlog[q] <= 1'b0;
      end else begin
        kill[q] <= abort.jobs[q] | {JOB_SLOTS{abort.flush[q]}};
        released[q] <= abort.release_q[q];
        backlog[q] <= req.backlog[q];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      barred[q] = kill[q] | sweep_busy[q] | {JOB_SLOTS{released[q]}};
    end
  end

  // Gate the output ports with a registered copy of rst_n, so the reset buffer tree
  // stays off the port paths. Every unit resets on the same edge.
  logic ports_live;

  always_ff @(posedge clk) begin
    ports_live <= rst_n;
  end

  // Offer registers, one per stream
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      localparam int Index = q * STREAMS + s;

      hgm_arb_offer #(
          .DEPTH(OFFER_ENTRIES)
      ) u_offer (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (req.push[Index] && rst_n),
          .push_offer(req.offer[Index]),
          .kill      (kill[q]),
          .pop       (take_now[Index] || drop_now[Index]),
          .head_valid(head_valid[q][s]),
          .head_dead (head_dead[q][s]),
          .head_offer(head_offer[q][s]),
          .live_jobs (live_jobs[q][s]),
          .overflow  (overflow[Index])
      );

      assign take_now[Index] = granted[q][s];
      assign drop_now[Index] = head_valid[q][s] && head_dead[q][s];
    end
  end

  // Return take and drop from flops, a cycle after the pop, to keep the grant decision off
  // the port. The streamer counts the popped entry for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req.take <= '0;
      req.drop <= '0;
    end else begin
      req.take <= take_now;
      req.drop <= drop_now;
    end
  end

  // Decode the heads
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int s = 0; s < STREAMS; s++) begin
        logic [ACC_CLASS_W-1:0] acc_class;
        acc_class = head_offer[q][s].acc_class;
        needs_block[q][s] = head_offer[q][s].first && !head_offer[q][s].empty;
        gather_beats[q][s] = head_offer[q][s].empty ? '0 : head_offer[q][s].beats;
        gather_bursts[q][s] = head_offer[q][s].empty ? '0 : head_offer[q][s].bursts;
        head_class[q][s] = acc_class;
        head_block[q][s] = own_fit[q][acc_class] ? own_base[q][acc_class]
            : cand_ok[acc_class] ? cand_base[acc_class] : claim_base;
        usage[q][s][ROOM_GATHER] = ROOM_W'(gather_beats[q][s]);
        usage[q][s][ROOM_ACC] = needs_block[q][s] ? ROOM_W'(1) << acc_class : '0;
        head_cost[q][s] = head_offer[q][s].empty ? head_offer[q][s].write_beats
            : COST_W'(head_offer[q][s].beats);
        if (head_cost[q][s] == '0) begin
          head_cost[q][s] = COST_W'(1);
        end
      end
    end
  end

  // A free count too large for any request covers every head
  assign ids_plenty   = tags_free > TAG_COUNT_W'((1 << BURSTS_W) - 1);
  assign slots_plenty = slots_free > SLOT_COUNT_W'((1 << BEATS_W) - 1);

  // Rooms of every head
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int s = 0; s < STREAMS; s++) begin
        rooms_ok[q][s] = usage[q][s][ROOM_GATHER] <= room_eff[q][ROOM_GATHER]
            && usage[q][s][ROOM_ACC] <= room_eff[q][ROOM_ACC];
      end
    end
  end

  // Over-share queues take no shared space while an eligible under-share waiter waits
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      share_gate[q] = under_waiting == '0 || under[q];
    end
  end

  // Eligibility of every head against rooms and blocks that include the last grant
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      work[q] = backlog[q];
      blocked[q] = 1'b0;
      blocked_job[q] = '0;
      blocked_stream[q] = '0;
      blocked_class[q] = '0;
      for (int s = 0; s < STREAMS; s++) begin
        logic live;
        logic shared_ok;
        logic shared_wait;
        logic [ACC_CLASS_W-1:0] acc_class;
        acc_class = head_class[q][s];
        live = head_valid[q][s] && !head_dead[q][s];
        shared_ok = share_gate[q] && cand_ok[acc_class];
        shared_wait = share_gate[q] && cand_pending[acc_class];
        claim_take[q][s] = share_gate[q] && claim_valid && claim_empty && first_waiter[q]
            && claim_queue == QUEUE_BITS'(q) && waiting_stream[q] == STREAM_W'(s);
        // Keep the own fit, the latest input, at the last gate
        ready[q][s] = live && !barred[q][head_offer[q][s].job] && rooms_ok[q][s]
            && (!needs_block[q][s] || shared_ok || claim_take[q][s] || own_fit[q][acc_class]);
        fits[q][s] = (ids_plenty || gather_bursts[q][s] <= BURSTS_W'(tags_free))
            && (slots_plenty || gather_beats[q][s] <= BEATS_W'(slots_free));
        if (live) begin
          work[q] = 1'b1;
        end
        if (live && !barred[q][head_offer[q][s].job] && needs_block[q][s]
            && rooms_ok[q][s] && !own_fit[q][acc_class] && !shared_ok && !shared_wait
            && !claim_take[q][s] && !blocked[q]) begin
          blocked[q] = 1'b1;
          blocked_job[q] = head_offer[q][s].job;
          blocked_stream[q] = STREAM_W'(s);
          blocked_class[q] = acc_class;
        end
      end
    end
  end

  hgm_arb_drr #(
      .NUM_QUEUES(NUM_QUEUES),
      .STREAMS   (STREAMS),
      .COST_W    (COST_W),
      .CREDIT_W  (CREDIT_W),
      .DEFICIT_W (DEFICIT_W)
  ) u_drr (
      .clk    (clk),
      .rst_n  (rst_n),
      .cost   (head_cost),
      .ready  (ready),
      .fits   (fits),
      .advance(grant_room && ports_live),
      .credit (credit),
      .limit  (limit),
      .work   (work),
      .clear  (flush_release),
      .chosen (chosen),
      .grant  (granted),
      .commit (commit),
      .pointer(pointer),
      .deficit(deficit)
  );

  // Select the chosen head. The choice is one-hot and known before the grant, so the wide
  // select and the payload read do not load the grant and take nets.
  always_comb begin
    commit_queue  = '0;
    commit_stream = '0;
    commit_offer  = '0;
    commit_read   = 1'b0;
    for (int r = 0; r < ROOMS; r++) begin
      chosen_room[r] = '0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (chosen[q] != '0) begin
        commit_queue = commit_queue | QUEUE_BITS'(q);
        commit_read  = 1'b1;
        for (int r = 0; r < ROOMS; r++) begin
          chosen_room[r] = chosen_room[r] | next_room[q][r];
        end
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (chosen[q][s]) begin
          commit_stream = commit_stream | STREAM_W'(s);
          commit_offer  = commit_offer | head_offer[q][s];
        end
      end
    end
  end

  // Resources of the grant. An empty row slice takes no ID, slot or block.
  always_comb begin
    logic [ACC_CLASS_W-1:0] acc_class;
    acc_class = commit_offer.acc_class;
    commit_needs_block = commit_offer.first && !commit_offer.empty;
    commit_beats = commit_offer.empty ? '0 : commit_offer.beats;
    commit_bursts = commit_offer.empty ? '0 : commit_offer.bursts;
    commit_slot = commit_offer.empty ? '0 : slot_head;
    commit_block = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int s = 0; s < STREAMS; s++) begin
        commit_block = commit_block | (chosen[q][s] ? head_block[q][s] : '0);
      end
    end
    chosen_use[ROOM_GATHER] = ROOM_W'(commit_beats);
    chosen_use[ROOM_ACC] = commit_needs_block ? ROOM_W'(1) << acc_class : '0;
  end

  // Read the payload of the chosen head. Its data arrives with the registered grant in the
  // next cycle, and the streamer reuses the slot only after that.
  hgm_ram_1r1w #(
      .WIDTH($bits(payload_t)),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_payload (
      .clk    (clk),
      .wr_en  (req.payload_valid),
      .wr_addr(PAYLOAD_ADDR_W'({req.payload_index, req.payload_slot})),
      .wr_data(req.payload),
      .rd_en  (commit_read),
      .rd_addr(PAYLOAD_ADDR_W'({commit_queue, commit_stream, commit_offer.slot})),
      .rd_data(join_payload)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_valid <= 1'b0;
    end else begin
      join_valid <= commit;
    end
  end

  always_ff @(posedge clk) begin
    join_queue <= commit_queue;
    join_stream <= commit_stream;
    join_offer <= commit_offer;
    join_slot <= commit_slot;
    join_needs_block <= commit_needs_block;
    join_block <= commit_block;
  end

  // Block bases of the open row slices, one entry per stream. A base is written from the join
  // stage, so a read in that same cycle takes the joined block instead.
  hgm_ram_1r1w #(
      .WIDTH  (ACC_BITS),
      .DEPTH  (NUM_OFFERS),
      .REGFILE(1'b1)
  ) u_row_base (
      .clk    (clk),
      .wr_en  (join_valid && join_needs_block),
      .wr_addr(OFFER_BITS'({join_queue, join_stream})),
      .wr_data(join_block),
      .rd_en  (commit_read),
      .rd_addr(OFFER_BITS'({commit_queue, commit_stream})),
      .rd_data(row_read_base)
  );

  always_ff @(posedge clk) begin
    row_hit <= join_valid && join_needs_block && join_queue == commit_queue
        && join_stream == commit_stream;
    row_hit_base <= join_block;
  end

  always_comb begin
    joined.qid  = QUEUE_W'(join_queue);
    joined.req  = join_request(join_offer, join_payload, join_stream);
    joined.slot = SLOT_W'(join_slot);
    if (join_needs_block) begin
      joined.acc_base = ACC_W'(join_block);
    end else if (join_offer.empty) begin
      joined.acc_base = '0;
    end else begin
      joined.acc_base = ACC_W'(row_hit ? row_hit_base : row_read_base);
    end
  end

  // Grant queue towards the gather issuer. A grant is joined one cycle after its commit, so
  // the arbiter commits only while the join stage and the queue hold at most one grant
  // together. Both are registers, and they hold grants exactly as a two-entry skid would.
  hgm_fifo #(
      .WIDTH($bits(grant_t)),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (join_valid && !(grant_bypass && grant.ready)),
      /* verilator lint_off PINCONNECTEMPTY */
      // Room is kept by grant_room, the checker asserts it
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (joined),
      .out_valid(queue_valid),
      .out_ready(grant.ready),
      .out_data (queue_info),
      .count    (grant_count)
  );

  assign grant_room   = grant_count == '0 || (grant_count == GRANT_COUNT_W'(1) && !join_valid);

  // Pass the joined grant straight to the port while the queue is empty, so a grant leaves
  // together with its take, in the cycle after the decision. The RAM output reaches the port
  // through one mux.
  assign grant_bypass = grant_count == '0;
  assign grant.info   = grant_bypass ? joined : queue_info;

  // Keep the grant port quiet from the first reset edge, the queue clears only at that edge
  assign grant.valid  = (join_valid || queue_valid) && ports_live;

  // Register the returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_freed <= 1'b0;
      slot_freed <= 1'b0;
      acc_freed  <= 1'b0;
      acc_swept  <= 1'b0;
      tag_freed  <= 1'b0;
    end else begin
      beat_freed <= free.beat_valid;
      slot_freed <= free.slot_valid;
      acc_freed  <= freed_valid;
      acc_swept  <= swept_valid;
      tag_freed  <= free.tag_valid;
    end
    beat_freed_queue <= free.beat_queue;
    slot_freed_queue <= free.slot_queue;
    acc_freed_queue  <= freed_queue;
    acc_freed_class  <= freed_class;
    acc_freed_shared <= int'(freed_base) < SHARED_VECTORS;
    acc_swept_queue  <= swept_queue;
    acc_swept_class  <= swept_class;
    acc_swept_shared <= int'(swept_base) < SHARED_VECTORS;
  end

  // Tag and slot rings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_free  <= TAG_COUNT_W'(NUM_TAGS);
      slot_head  <= '0;
      slots_free <= SLOT_COUNT_W'(RB_SLOTS);
    end else begin
      if (commit) begin
        slot_head <= slot_head + SLOT_BITS'(commit_beats);
      end
      tags_free <= tags_free + TAG_COUNT_W'(tag_freed)
          - (commit ? TAG_COUNT_W'(commit_bursts) : '0);
      slots_free <= slots_free + SLOT_COUNT_W'(slot_freed)
          - (commit ? SLOT_COUNT_W'(commit_beats) : '0);
    end
  end

  // Per-queue counts and rooms, up to the grant of the previous cycle. That grant is held
  // separately with the room it leaves in its own queue, so no adder waits for the grant.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int r = 0; r < RESOURCES; r++) begin
        logic [HELD_W-1:0] freed;
        logic [HELD_W-1:0] added;
        freed = '0;
        unique case (r)
          RES_BEATS: freed = HELD_W'(beat_freed && beat_freed_queue == QUEUE_W'(q));
          RES_SLOTS: freed = HELD_W'(slot_freed && slot_freed_queue == QUEUE_W'(q));
          default: begin
            if (acc_freed && acc_freed_queue == QUEUE_BITS'(q)) begin
              freed = HELD_W'(1) << acc_freed_class;
            end
            if (acc_swept && acc_swept_queue == QUEUE_BITS'(q)) begin
              freed = freed + (HELD_W'(1) << acc_swept_class);
            end
          end
        endcase
        added = '0;
        if (last_valid && last_queue == QUEUE_BITS'(q)) begin
          added = HELD_W'(last_use[(r==RES_ACC)?ROOM_ACC : ROOM_GATHER]);
        end
        next_count[q][r] = count[q][r] + added - freed;
      end
    end
  end

  // Beats and slots take the same use, so only the smaller of their rooms is kept
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [ROOM_W-1:0] beats_room;
      logic [ROOM_W-1:0] slots_room;
      beats_room = room_of(cap[q][RES_BEATS], next_count[q][RES_BEATS]);
      slots_room = room_of(cap[q][RES_SLOTS], next_count[q][RES_SLOTS]);
      next_room[q][ROOM_GATHER] = (beats_room < slots_room) ? beats_room : slots_room;
      next_room[q][ROOM_ACC] = room_of(cap[q][RES_ACC], next_count[q][RES_ACC]);
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int r = 0; r < RESOURCES; r++) begin
        if (!rst_n) begin
          count[q][r] <= '0;
        end else begin
          count[q][r] <= next_count[q][r];
        end
      end
      for (int r = 0; r < ROOMS; r++) begin
        if (!rst_n) begin
          room[q][r] <= '0;
        end else begin
          room[q][r] <= next_room[q][r];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= commit;
    end
    last_queue  <= commit_queue;
    last_shared <= commit_needs_block && int'(commit_block) < SHARED_VECTORS;
    last_class  <= commit_offer.acc_class;
    for (int r = 0; r < ROOMS; r++) begin
      last_use[r]  <= chosen_use[r];
      last_room[r] <= (chosen_room[r] > chosen_use[r]) ? chosen_room[r] - chosen_use[r] : '0;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int r = 0; r < ROOMS; r++) begin
        room_eff[q][r] = (last_valid && last_queue == QUEUE_BITS'(q)) ? last_room[r] : room[q][r];
      end
    end
  end

  // Accumulator blocks
  hgm_arb_acc_alloc #(
      .NUM_QUEUES (NUM_QUEUES),
      .ACC_VECTORS(ACC_VECTORS)
  ) u_acc_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .own_fit       (own_fit),
      .own_base      (own_base),
      .cand_ok       (cand_ok),
      .cand_pending  (cand_pending),
      .cand_base     (cand_base),
      .take_valid    (commit && commit_needs_block),
      .take_base     (commit_block),
      .take_class    (commit_offer.acc_class),
      .take_queue    (commit_queue),
      .take_job      (commit_offer.job),
      .claim_mask    (claim_mask),
      .claim_starting(claim_starting),
      .shared_used   (shared_used),
      .free_valid    (free.acc_valid),
      .free_base     (ACC_BITS'(free.acc_base)),
      .free_class    (free.acc_class),
      .sweep_start   (abort.release_q[NUM_QUEUES-1:0]),
      .sweep_jobs    (sweep_jobs),
      .sweep_busy    (sweep_busy),
      .freed_valid   (freed_valid),
      .freed_base    (freed_base),
      .freed_queue   (freed_queue),
      .freed_class   (freed_class),
      .swept_valid   (swept_valid),
      .swept_base    (swept_base),
      .swept_queue   (swept_queue),
      .swept_class   (swept_class)
  );

  // Shares of the shared space, waiters and the first waiter's claim
  hgm_arb_share #(
      .NUM_QUEUES (NUM_QUEUES),
      .ACC_VECTORS(ACC_VECTORS),
      .RB_SLOTS   (RB_SLOTS)
  ) u_share (
      .clk           (clk),
      .rst_n         (rst_n),
      .weight        (weight),
      .work          (work),
      .taken_valid   (last_valid && last_shared),
      .taken_queue   (last_queue),
      .taken_class   (last_class),
      .freed_valid   (acc_freed && acc_freed_shared),
      .freed_queue   (acc_freed_queue),
      .freed_class   (acc_freed_class),
      .swept_valid   (acc_swept && acc_swept_shared),
      .swept_queue   (acc_swept_queue),
      .swept_class   (acc_swept_class),
      .enter         (blocked),
      .enter_job     (blocked_job),
      .enter_stream  (blocked_stream),
      .enter_class   (blocked_class),
      .enter_start   (pointer),
      .take_valid    (commit && commit_needs_block),
      .take_queue    (commit_queue),
      .take_stream   (commit_stream),
      .abort_jobs    (abort.jobs[0:NUM_QUEUES-1]),
      .abort_flush   (abort.flush[NUM_QUEUES-1:0]),
      .head_fits     (rooms_ok),
      .barred        (barred),
      .used          (shared_used),
      .largest       (beats_floor),
      .slots_free    (slots_free),
      .slot_limit    (slot_limit),
      .shared_held   (shared_held),
      .weight_sum    (weight_sum),
      .under         (under),
      .waiting       (waiting),
      .waiting_stream(waiting_stream),
      .under_waiting (under_waiting),
      .first_waiter  (first_waiter),
      .claim_valid   (claim_valid),
      .claim_queue   (claim_queue),
      .claim_base    (claim_base),
      .claim_class   (claim_class),
      .claim_mask    (claim_mask),
      .claim_starting(claim_starting),
      .claim_empty   (claim_empty)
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

  // Grants waiting in the join stage and the grant queue, per job
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        logic push;
        logic pop;
        push = commit && commit_queue == QUEUE_BITS'(q) && commit_offer.job == JSLOT_W'(j);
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

  // Drained when no live offer, arriving offer or queued grant belongs to an aborted job. The
  // report is registered, and the fault manager allows for its one cycle of lag.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [JOB_SLOTS-1:0] stopped;
      logic busy;
      stopped = abort.jobs[q] | {JOB_SLOTS{abort.flush[q]}};
      busy = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if ((live_jobs[q][s] & stopped) != '0) begin
          busy = 1'b1;
        end
        if (req.push[q*STREAMS+s] && stopped[req.offer[q*STREAMS+s].job]) begin
          busy = 1'b1;
        end
      end
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (stopped[j] && pending[q][j] != '0) begin
          busy = 1'b1;
        end
      end
      abort.drained[DRAIN_ARB][q] <= !rst_n || !busy;
    end
  end

  // Report queues that still hold resources here. The release pulse counts as well, because
  // its sweep only starts in the next cycle, and the counts trail the free map by a cycle.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic busy;
      busy = abort.release_q[q] || sweep_busy[q] != '0 || shared_held[q] != '0
          || (last_valid && last_queue == QUEUE_BITS'(q));
      for (int r = 0; r < RESOURCES; r++) begin
        busy = busy || count[q][r] != '0;
      end
      for (int j = 0; j < JOB_SLOTS; j++) begin
        busy = busy || pending[q][j] != '0;
      end
      abort.holding[q] <= rst_n && busy;
    end
  end

endmodule
