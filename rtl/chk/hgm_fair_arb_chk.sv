// Fair arbiter checker

module hgm_fair_arb_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES  = 16,
    parameter int RB_SLOTS    = 512,
    parameter int NUM_TAGS    = 128,
    parameter int ACC_VECTORS = 256,
    parameter int DEFICIT_W   = 17,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int ACC_BITS = $clog2(ACC_VECTORS),
    localparam int NUM_OFFERS = NUM_QUEUES * STREAMS,
    localparam int OFFER_BITS = $clog2(NUM_OFFERS),
    localparam int CREDIT_W = DEFICIT_W - 1,
    localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE,
    localparam int SHARED_W = $clog2(SHARED_VECTORS + 1),
    localparam int WEIGHT_SUM_W = WEIGHT_W + QUEUE_BITS + 1
) (
    input logic clk,
    input logic rst_n,

    input queue_cfg_t qcfg[NUM_QUEUES],

    input logic                       job_valid,
    input logic     [    QUEUE_W-1:0] job_qid,
    input logic     [    JSLOT_W-1:0] job_slot,
    input logic     [    BEATS_W-1:0] job_max_beats,
    input logic     [ACC_CLASS_W-1:0] job_max_acc_class,
    input logic     [      DIM_W-1:0] job_dim,
    input out_fmt_e                   job_out_fmt,

    input logic     [    NUM_OFFERS-1:0] req_push,
    input offer_t                        req_offer        [NUM_OFFERS],
    input logic                          req_payload_valid,
    input logic     [    OFFER_BITS-1:0] req_payload_index,
    input logic     [PAYLOAD_SLOT_W-1:0] req_payload_slot,
    input payload_t                      req_payload,
    input logic     [    NUM_OFFERS-1:0] req_take,
    input logic     [    NUM_OFFERS-1:0] req_drop,
    input logic     [    NUM_OFFERS-1:0] take_now,
    input logic     [    NUM_OFFERS-1:0] drop_now,
    input logic     [     JOB_SLOTS-1:0] req_job_backlog[NUM_QUEUES],

    input logic   grant_valid,
    input logic   grant_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block base of a grant is checked by the testbench
    input grant_t grant_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   join_valid,
    input logic   grant_queue_ready,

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
    input qstate_e abort_state[NUM_QUEUES],
    input logic [JOB_SLOTS-1:0] sweep_busy[NUM_QUEUES],

    input logic                   commit,
    input logic [ QUEUE_BITS-1:0] commit_queue,
    input logic                   commit_needs_block,
    input logic [   ACC_BITS-1:0] commit_block,
    input logic                   swept_valid,
    input logic [   ACC_BITS-1:0] swept_base,
    input logic [ACC_CLASS_W-1:0] swept_class,
    input logic [ NUM_OFFERS-1:0] overflow,

    input logic [STREAMS-1:0] ready[NUM_QUEUES],
    input logic [DEFICIT_W-1:0] deficit[NUM_QUEUES],
    input logic [CREDIT_W-1:0] credit[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] work,
    input logic [$clog2(RB_SLOTS)+1:0] slot_limit[NUM_QUEUES],

    // Shares, waiters and the claim
    input logic [    SHARED_W-1:0] shared_held   [NUM_QUEUES],
    input logic [WEIGHT_SUM_W-1:0] weight_sum,
    input logic [  NUM_QUEUES-1:0] under,
    input logic [  NUM_QUEUES-1:0] waiting,
    input logic [    STREAM_W-1:0] waiting_stream[NUM_QUEUES],
    input logic [  NUM_QUEUES-1:0] first_waiter,
    input logic                    claim_valid,
    input logic [  QUEUE_BITS-1:0] claim_queue,
    input logic [    ACC_BITS-1:0] claim_base,
    input logic [ ACC_CLASS_W-1:0] claim_class
);

  localparam int EXPECT_DEPTH = 8;

  // A weight or quantum change reaches the credit after CREDIT_LATENCY cycles when no other
  // queue changed in the NUM_QUEUES cycles before it, and every credit is current once no
  // queue has changed for CREDIT_SETTLE cycles
  localparam int CREDIT_LATENCY = 4;
  localparam int CREDIT_SETTLE = NUM_QUEUES + 3;
  localparam int AGE_MAX = 1 << 20;

  // A job's limits count until it has had no request left to grant for FLOOR_END cycles. The
  // arbiter sees an abort two cycles after this checker, and its caps follow the floors three
  // cycles later.
  localparam int FLOOR_END = 6;

  // Entries of a stream's offer register queue, one more than OFFER_DEPTH because take and
  // drop leave a cycle after the pop
  localparam int OFFER_ENTRIES = OFFER_DEPTH + 1;

  // Shadow offer registers and payload RAM, kept from the push and payload ports and from the
  // arbiter's own pops. The take and drop ports are checked against the pops separately.
  offer_t shadow[NUM_OFFERS][OFFER_ENTRIES];
  int shadow_count[NUM_OFFERS];
  offer_t head[NUM_OFFERS];
  offer_t taken;
  int taken_index;
  payload_t stored[NUM_OFFERS][PAYLOAD_SLOTS];

  // Granted requests in commit order, as the grant port must carry them
  logic [QUEUE_W-1:0] expect_qid[EXPECT_DEPTH];
  req_t expect_req[EXPECT_DEPTH];
  int expect_read;
  int expect_count;

  // Shadow counts
  int beats_out[NUM_QUEUES];
  int slots_held[NUM_QUEUES];
  int acc_held[NUM_QUEUES];
  int tags_out;
  int slots_out;
  int slot_next;
  int job_beats[NUM_QUEUES][JOB_SLOTS];
  int job_vectors[NUM_QUEUES][JOB_SLOTS];
  int job_largest[NUM_QUEUES][JOB_SLOTS];
  int largest_max[NUM_QUEUES];
  int cap_beats_seen[NUM_QUEUES][4];
  int cap_slots_seen[NUM_QUEUES][4];
  int cap_acc_seen[NUM_QUEUES][4];
  logic [ACC_VECTORS-1:0] used;
  logic [ACC_VECTORS-1:0] owned;
  int owner_queue[ACC_VECTORS];
  int owner_class[ACC_VECTORS];
  int credit_max[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] jobs_seen[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] flush_seen;
  logic none_ready;
  int ended_for[NUM_QUEUES][JOB_SLOTS];
  logic [JOB_SLOTS-1:0] running_before[NUM_QUEUES];

  // Charge of a request in beats
  function automatic int cost_of(input logic empty, input logic [WRITE_BEATS_W-1:0] write_beats,
                                 input logic [BEATS_W-1:0] beats);
    int result;
    result = empty ? int'(write_beats) : int'(beats);
    return (result == 0) ? 1 : result;
  endfunction

  // Largest write of an empty slice of the job, from the output row rule
  function automatic int write_bound(input int dim, input out_fmt_e out_fmt);
    int elems;
    elems = (dim > SLICE_ELEMS) ? SLICE_ELEMS : dim;
    return (elems * ((out_fmt == OUT_BF16) ? 2 : 4) + 31 + 31) / 32;
  endfunction

  function automatic int floor_of(input int values[JOB_SLOTS],
                                  input logic [JOB_SLOTS-1:0] counted = '1);
    int result;
    result = 0;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (counted[j] && values[j] > result) begin
        result = values[j];
      end
    end
    return result;
  endfunction

  // Highest or lowest cap the arbiter may still see, a write takes up to three cycles to act.
  // The slot cap includes the slot share limit.
  function automatic int cap_of(input int seen[4], input int floor_value, input bit lowest = 1'b0);
    int result;
    result = seen[0];
    for (int i = 1; i < 4; i++) begin
      result = ((seen[i] < result) == lowest) ? seen[i] : result;
    end
    return (result > floor_value) ? result : floor_value;
  endfunction

  // Row slice that holds a block on each stream, by job, row and slice
  logic [NUM_OFFERS-1:0] slice_open;
  logic [JSLOT_W+ROW_W+SLICE_W-1:0] slice_key[NUM_OFFERS];
  logic [JSLOT_W+ROW_W+SLICE_W-1:0] taken_key;
  logic [JSLOT_W-1:0] slice_job[NUM_OFFERS];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the row and slice are compared
  payload_t taken_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] resetting_before;

  // Weight and quantum changes. The first cycle out of reset counts as a change of every queue.
  logic out_of_reset;
  logic [WEIGHT_W+QUANTUM_W-1:0] setting_before[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] setting_changed;
  int since_change[NUM_QUEUES];
  int since_other[NUM_QUEUES];
  int since_any;
  logic [NUM_QUEUES-1:0] changed_alone;

  // Arrival order of the waiters
  longint cycle_count;
  longint joined_at[NUM_QUEUES];
  longint arrival[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] waiting_before;

  // Shared vectors per queue from grants and frees, and the same events of the cycles before
  int shared_count[NUM_QUEUES];
  int count_before[NUM_QUEUES];
  int acc_added[NUM_QUEUES];
  int shared_added[NUM_QUEUES];
  int returned[NUM_QUEUES];
  int shared_freed[NUM_QUEUES];
  int shared_swept[NUM_QUEUES];
  int returned_before[NUM_QUEUES][2];
  int freed_before[NUM_QUEUES][2];
  logic commit_shared;

  // Waiters surely eligible, and who of them ranks first, as seen in the cycle before
  logic [NUM_QUEUES-1:0] sure_eligible;
  logic [NUM_QUEUES-1:0] sure_before;
  logic [NUM_QUEUES-1:0] outranked;
  logic into_claim;
  logic owner_take;
  logic first_known;
  logic [NUM_QUEUES-1:0] under_before;
  longint arrival_before[NUM_QUEUES];
  int since_release[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] beat_back;
  logic [NUM_QUEUES-1:0] slot_back;

  // Last cycle each queue met its share test, and its last shared grant
  longint share_met[NUM_QUEUES];
  longint share_met_before[NUM_QUEUES];
  longint shared_taken_at[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] work_before[2];
  int weight_sum_expected;
  logic settled;
  logic share_settled;

  function automatic logic block_free(input logic [ACC_VECTORS-1:0] map, input int base,
                                      input int size);
    for (int v = 0; v < size; v++) begin
      if (map[base+v]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic blocks_overlap(input int base_a, input int class_a, input int base_b,
                                          input int class_b);
    return base_a < base_b + (1 << class_b) && base_b < base_a + (1 << class_a);
  endfunction

  // Heads and the taken request
  always_comb begin
    taken = '0;
    taken_index = 0;
    for (int i = 0; i < NUM_OFFERS; i++) begin
      head[i] = shadow[i][0];
      if (take_now[i]) begin
        taken = shadow[i][0];
        taken_index = i;
      end
    end
  end

  assign taken_payload = stored[taken_index][taken.slot];
  assign taken_key = {taken.job, taken_payload.row, taken_payload.slice};

  // Open a slice at the take of its first request and close it at its last, or at an abort
  // of its job
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_OFFERS; i++) begin
      if (take_now[i] && !taken.empty) begin
        slice_open[i] <= rst_n && (taken.first || slice_open[i]) && !taken.last;
        slice_key[i]  <= taken.first ? taken_key : slice_key[i];
        slice_job[i]  <= taken.first ? taken.job : slice_job[i];
      end else if (!rst_n || abort_flush[i/STREAMS] || abort_jobs[i/STREAMS][slice_job[i]]) begin
        slice_open[i] <= 1'b0;
      end
    end
  end

  // Shadow payload RAM. Record each commit with its payload, and retire it at the grant
  // handshake.
  always_ff @(posedge clk) begin
    if (req_payload_valid) begin
      stored[req_payload_index][req_payload_slot] <= req_payload;
    end
    if (!rst_n) begin
      expect_read  <= 0;
      expect_count <= 0;
    end else begin
      int count;
      count = expect_count;
      if (grant_valid && grant_ready && count > 0) begin
        expect_read <= (expect_read + 1) % EXPECT_DEPTH;
        count--;
      end
      if (commit) begin
        expect_qid[(expect_read+expect_count)%EXPECT_DEPTH] <= QUEUE_W'(commit_queue);
        expect_req[(expect_read+expect_count)%EXPECT_DEPTH] <= join_request(taken,
            stored[taken_index][taken.slot], STREAM_W'(taken_index % STREAMS));
        count++;
      end
      expect_count <= count;
    end
  end

  // Stamp each waiter with the cycle it joined
  always_ff @(posedge clk) begin
    cycle_count <= rst_n ? cycle_count + 1 : 0;
    waiting_before <= rst_n ? waiting : '0;
    joined_at <= arrival;
  end

  // Queues that join in the same cycle share one arrival. The design orders them by the
  // round-robin pointer, which is not visible here.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      arrival[q] = waiting_before[q] ? joined_at[q] : cycle_count;
    end
  end

  // Vectors granted and handed back in this cycle per queue, in all and in the shared space
  always_comb begin
    logic [ACC_BITS-1:0] freed_index;
    freed_index   = free_acc_base[ACC_BITS-1:0];
    commit_shared = commit && commit_needs_block && int'(commit_block) < SHARED_VECTORS;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      acc_added[q] = (commit && commit_needs_block && int'(commit_queue) == q)
          ? 1 << taken.acc_class : 0;
      shared_added[q] = commit_shared ? acc_added[q] : 0;
      {returned[q], shared_freed[q], shared_swept[q]} = '0;
    end
    if (free_acc_valid && owned[freed_index]) begin
      returned[owner_queue[freed_index]] += 1 << owner_class[freed_index];
      shared_freed[owner_queue[freed_index]] = (int'(freed_index) < SHARED_VECTORS)
          ? 1 << owner_class[freed_index] : 0;
    end
    if (swept_valid && owned[swept_base]) begin
      returned[owner_queue[swept_base]] += 1 << owner_class[swept_base];
      shared_swept[owner_queue[swept_base]] = (int'(swept_base) < SHARED_VECTORS)
          ? 1 << owner_class[swept_base] : 0;
    end
  end

  // Shared count one cycle ahead of the design's, whose writer frees take one cycle more
  // than its grants and sweeps
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        count_before[q] <= 0;
        shared_count[q] <= 0;
        shared_taken_at[q] <= -(longint'(1) << 40);
        returned_before[q] <= '{0, 0};
        freed_before[q] <= '{0, 0};
      end else begin
        count_before[q] <= shared_count[q];
        shared_count[q] <= shared_count[q] + shared_added[q] - freed_before[q][0] - shared_swept[q];
        shared_taken_at[q] <= (shared_added[q] != 0) ? cycle_count : shared_taken_at[q];
        returned_before[q] <= '{returned[q], returned_before[q][0]};
        freed_before[q] <= '{shared_freed[q], freed_before[q][0]};
      end
    end
  end

  // Weight sum over the queues with work two cycles before
  always_comb begin
    settled = since_any > CREDIT_SETTLE && setting_changed == '0;
    share_settled = since_any > CREDIT_SETTLE + NUM_QUEUES + 2 && setting_changed == '0;
    weight_sum_expected = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weight_sum_expected += work_before[1][q] ? int'(setting_before[q][QUANTUM_W+:WEIGHT_W]) : 0;
    end
  end

  // Cycles in which each queue met its share test, with the values the rotation reads
  always_ff @(posedge clk) begin
    work_before <= '{work, work_before[0]};
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        share_met[q] <= -(longint'(1) << 40);
      end else if (longint'(shared_held[q]) * longint'(weight_sum)
          < longint'(SHARED_VECTORS) * longint'(qcfg[q].weight)) begin
        share_met[q] <= cycle_count;
      end
      share_met_before[q] <= share_met[q];
    end
  end

  // Returns that the design's counts may not hold yet, releases that start a sweep, and the
  // cycles since each job had a request to push or an offer of its own not under abort
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [JOB_SLOTS-1:0] running;
      running = req_job_backlog[q];
      for (int i = q * STREAMS; i < (q + 1) * STREAMS; i++) begin
        for (int e = 0; e < shadow_count[i]; e++) begin
          running[shadow[i][e].job] |= !abort_jobs[q][shadow[i][e].job] && !abort_flush[q];
        end
      end
      running_before[q] <= running;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        running[j] |= !rst_n || (job_valid && int'(job_qid) == q && int'(job_slot) == j);
        ended_for[q][j] <= running[j] ? 0 : ended_for[q][j] + int'(ended_for[q][j] < FLOOR_END);
      end
      beat_back[q] <= free_beat_valid && int'(free_beat_queue) == q;
      resetting_before[q] <= rst_n && abort_state[q] == QSTATE_RESETTING;
      slot_back[q] <= free_slot_valid && int'(free_slot_queue) == q;
      since_release[q] <= (!rst_n || abort_release[q]) ? 0
          : (since_release[q] < AGE_MAX) ? since_release[q] + 1 : since_release[q];
    end
  end

  // Waiters whose request surely fits the caps, of a job that is not aborted, and whether any
  // queue has a ready request
  always_comb begin
    none_ready = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [OFFER_BITS-1:0] index;
      int beats;
      int floor_beats;
      logic beats_fit;
      logic slots_fit;
      logic vectors_fit;
      none_ready &= ready[q] == '0;
      index = OFFER_BITS'(q * STREAMS + int'(waiting_stream[q]));
      beats = head[index].empty ? 0 : int'(head[index].beats);
      floor_beats = floor_of(job_beats[q], running_before[q]);
      beats_fit = beats_out[q] + int'(beat_back[q]) + beats <=
          cap_of(cap_beats_seen[q], floor_beats, 1'b1);
      slots_fit = slots_held[q] + int'(slot_back[q]) + beats <=
          cap_of(cap_slots_seen[q], floor_beats, 1'b1);
      vectors_fit = acc_held[q] + returned_before[q][0] + returned_before[q][1]
          + (1 << head[index].acc_class)
          <= cap_of(cap_acc_seen[q], floor_of(job_vectors[q], running_before[q]), 1'b1);
      sure_eligible[q] = waiting[q] && settled && shadow_count[index] > 0
          && abort_jobs[q] == '0 && jobs_seen[q] == '0 && !abort_flush[q] && !flush_seen[q]
          && since_release[q] > ACC_VECTORS + 4 && beats_fit && slots_fit && vectors_fit;
    end
  end

  // Blocks placed inside the claim, and the owner's own take of it
  always_comb begin
    into_claim = commit && commit_needs_block && claim_valid && blocks_overlap(
        int'(commit_block), int'(taken.acc_class), int'(claim_base), int'(claim_class));
    owner_take = commit_queue == claim_queue && first_waiter[claim_queue]
        && taken_index % STREAMS == int'(waiting_stream[claim_queue])
        && commit_block == claim_base && taken.acc_class == claim_class;
    first_known = $onehot0(first_waiter) && (first_waiter & ~waiting_before) == '0;
  end

  // A waiter outranks the first one when it is under its share and the first is not, or
  // when both are in one class and it joined earlier
  always_comb begin
    for (int w = 0; w < NUM_QUEUES; w++) begin
      outranked[w] = 1'b0;
      for (int f = 0; f < NUM_QUEUES; f++) begin
        outranked[w] |= first_waiter[f] && f != w && ((under_before[w] && !under_before[f])
            || (under_before[w] == under_before[f] && arrival_before[w] < arrival_before[f]));
      end
    end
  end

  // Waiter and abort state of the previous cycle
  always_ff @(posedge clk) begin
    sure_before <= rst_n ? sure_eligible : '0;
    under_before <= under;
    arrival_before <= arrival;
    jobs_seen <= abort_jobs;
    flush_seen <= abort_flush;
  end

  // Update the shadow offer registers
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_OFFERS; i++) begin
      if (!rst_n) begin
        shadow_count[i] <= 0;
      end else begin
        int kept;
        kept = shadow_count[i];
        if ((take_now[i] || drop_now[i]) && kept > 0) begin
          for (int e = 0; e + 1 < OFFER_ENTRIES; e++) begin
            shadow[i][e] <= shadow[i][e+1];
          end
          kept--;
        end
        if (req_push[i] && kept < OFFER_ENTRIES) begin
          shadow[i][kept] <= req_offer[i];
          kept++;
        end
        shadow_count[i] <= kept;
      end
    end
  end

  // Update the shadow counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_out <= 0;
      slots_out <= 0;
      slot_next <= 0;
      used <= '0;
      owned <= '0;
      beats_out <= '{default: 0};
      slots_held <= '{default: 0};
      acc_held <= '{default: 0};
      largest_max <= '{default: 0};
      job_beats <= '{default: '{default: 0}};
      job_vectors <= '{default: '{default: 0}};
      job_largest <= '{default: '{default: 0}};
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
        if (commit && int'(commit_queue) == q && !taken.empty) begin
          beats_delta += int'(taken.beats);
          held_delta += int'(taken.beats);
          tags_delta += int'(taken.bursts);
          slots_delta += int'(taken.beats);
        end
        beats_out[q]  <= beats_out[q] + beats_delta;
        slots_held[q] <= slots_held[q] + held_delta;
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (job_valid && int'(job_qid) == q && int'(job_slot) == j) begin
            int largest;
            largest = write_bound(int'(job_dim), job_out_fmt);
            if (int'(job_max_beats) > largest) begin
              largest = int'(job_max_beats);
            end
            job_beats[q][j]   <= int'(job_max_beats);
            job_vectors[q][j] <= 1 << job_max_acc_class;
            job_largest[q][j] <= largest;
            if (largest > largest_max[q]) begin
              largest_max[q] <= largest;
            end
          end else if (ended_for[q][j] >= FLOOR_END) begin
            job_beats[q][j]   <= 0;
            job_vectors[q][j] <= 0;
            job_largest[q][j] <= 0;
          end
        end
      end
      tags_out  <= tags_out + tags_delta;
      slots_out <= slots_out + slots_delta;

      if (commit && commit_needs_block) begin
        int size;
        size = 1 << taken.acc_class;
        for (int v = 0; v < size; v++) begin
          used_next[int'(commit_block)+v] = 1'b1;
        end
        owned_next[commit_block] = 1'b1;
        owner_queue[commit_block] <= int'(commit_queue);
        owner_class[commit_block] <= int'(taken.acc_class);
      end
      if (free_acc_valid && owned[free_acc_base[ACC_BITS-1:0]]) begin
        for (int v = 0; v < (1 << free_acc_class); v++) begin
          used_next[int'(free_acc_base)+v] = 1'b0;
        end
        owned_next[free_acc_base[ACC_BITS-1:0]] = 1'b0;
      end
      if (swept_valid && owned[swept_base]) begin
        for (int v = 0; v < (1 << swept_class); v++) begin
          used_next[int'(swept_base)+v] = 1'b0;
        end
        owned_next[swept_base] = 1'b0;
      end
      used  <= used_next;
      owned <= owned_next;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        acc_held[q] <= acc_held[q] + acc_added[q] - returned[q];
      end

      if (grant_valid && grant_ready && !grant_info.req.empty) begin
        slot_next <= (slot_next + int'(grant_info.req.beats)) % RB_SLOTS;
      end
    end
  end

  // Largest credit of every queue since reset, and the caps of the last four cycles
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int product;
      product = int'(qcfg[q].weight) * int'(qcfg[q].quantum);
      credit_max[q] <= !rst_n ? 0 : (product > credit_max[q]) ? product : credit_max[q];
      cap_beats_seen[q][0] <= int'(qcfg[q].cap_beats);
      cap_slots_seen[q][0] <= (CAP_W'(slot_limit[q]) < qcfg[q].cap_slots) ? int'(slot_limit[q])
          : int'(qcfg[q].cap_slots);
      cap_acc_seen[q][0]   <= int'(qcfg[q].cap_acc);
      for (int i = 1; i < 4; i++) begin
        cap_beats_seen[q][i] <= cap_beats_seen[q][i-1];
        cap_slots_seen[q][i] <= cap_slots_seen[q][i-1];
        cap_acc_seen[q][i]   <= cap_acc_seen[q][i-1];
      end
    end
  end

  // Age every queue's last setting change, and note whether it came alone
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setting_changed[q] = !out_of_reset || {qcfg[q].weight, qcfg[q].quantum} != setting_before[q];
    end
  end

  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setting_before[q] <= {qcfg[q].weight, qcfg[q].quantum};
    end
    if (!rst_n) begin
      since_any <= 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        since_change[q]  <= 0;
        since_other[q]   <= 0;
        changed_alone[q] <= 1'b0;
      end
    end else begin
      since_any <= (setting_changed != '0) ? 1 : (since_any < AGE_MAX) ? since_any + 1 : since_any;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic other_changed;
        other_changed = (setting_changed & ~(NUM_QUEUES'(1) << q)) != '0;
        since_change[q] <= setting_changed[q] ? 1
            : (since_change[q] < AGE_MAX) ? since_change[q] + 1 : since_change[q];
        since_other[q] <= other_changed ? 1
            : (since_other[q] < AGE_MAX) ? since_other[q] + 1 : since_other[q];
        if (setting_changed[q]) begin
          changed_alone[q] <= !other_changed && since_other[q] > NUM_QUEUES;
        end
      end
    end
  end

  // Offer contract
  a_offer_credit :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == '0);
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(take_now) && commit == (take_now != '0));
  a_take_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> taken_index / STREAMS == int'(commit_queue));
  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst_n |=> !grant_valid && req_take == '0 && req_drop == '0);

  // Grants leave in commit order with the payload written for their offer, and the grant
  // queue always has room for the grant of the previous cycle
  a_grant_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> expect_count > 0 && grant_info.qid == expect_qid[expect_read]
          && grant_info.req == expect_req[expect_read]);
  a_grant_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) join_valid |-> grant_queue_ready);
  a_expect_depth :
  assert property (@(posedge clk) disable iff (!rst_n) expect_count <= EXPECT_DEPTH);

  // Gather IDs reserved by grants and not yet freed, and the slot ring
  a_ids_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) tags_out >= 0 && tags_out <= NUM_TAGS);
  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slots_out >= 0 && slots_out <= RB_SLOTS);
  a_grant_slot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_info.req.empty |-> int'(grant_info.slot) == slot_next);

  // Blocks
  a_block_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_needs_block
      |-> (int'(commit_block) & ((1 << taken.acc_class) - 1)) == 0);
  a_block_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_needs_block |-> block_free(used, int'(commit_block), 1 << taken.acc_class));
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

  // A later request of a row slice is taken only while that slice holds its block, and a
  // stream opens a slice only once its previous one has ended
  a_slice_owns_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !taken.empty
      |-> (taken.first != slice_open[taken_index])
          && (taken.first || slice_key[taken_index] == taken_key));

  // The shared count equals the grants less the frees of shared blocks
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_share
    a_shared_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(shared_held[q]) == count_before[q]);

    // An under flag comes from a share test no older than one rotation, with no shared
    // grant since the cycle before the test
    a_under_sound :
    assert property (@(posedge clk) disable iff (!rst_n)
        under[q] && share_settled |-> share_met_before[q] >= cycle_count - longint'(NUM_QUEUES) - 1
            && shared_taken_at[q] < share_met_before[q] - 1);
  end

  // The weight sum covers the queues with work
  a_weight_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_settled |-> int'(weight_sum) == weight_sum_expected);

  // No queue over its share takes shared space while an eligible under-share waiter waits
  a_over_share_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_shared && (sure_before & waiting & under) != '0 |-> under[commit_queue]);

  // Nothing is placed inside the claim except the first waiter's own block
  a_claim_kept :
  assert property (@(posedge clk) disable iff (!rst_n) into_claim |-> owner_take);

  // The first waiter was a waiter, and every waiter it passed over was not surely eligible.
  // The cycle after a waiter leaves may have no first waiter.
  a_first_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) first_known);

  for (genvar w = 0; w < NUM_QUEUES; w++) begin : g_waiter
    a_passed_not_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        sure_before[w] && waiting[w]
        |-> (first_waiter != '0 || (waiting_before & ~waiting) != '0) && !outranked[w]);
  end

  for (genvar i = 0; i < NUM_OFFERS; i++) begin : g_offer
    localparam int Queue = i / STREAMS;

    // A request within the largest of its job
    a_push_largest :
    assert property (@(posedge clk) disable iff (!rst_n) req_push[i]
        |-> cost_of(req_offer[i].empty, req_offer[i].write_beats, req_offer[i].beats)
            <= job_largest[Queue][req_offer[i].job]);

    // Nothing of a job aborted since the previous cycle is granted
    a_no_aborted_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_now[i] |-> !(abort_jobs[Queue][head[i].job] && jobs_seen[Queue][head[i].job])
            && !(abort_flush[Queue] && flush_seen[Queue]));
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    int   beats_cap;
    int   slots_cap;
    int   acc_cap;
    logic taken_here;
    assign beats_cap = cap_of(cap_beats_seen[q], floor_of(job_beats[q]));
    assign slots_cap = cap_of(cap_slots_seen[q], floor_of(job_beats[q]));
    assign acc_cap = cap_of(cap_acc_seen[q], floor_of(job_vectors[q]));
    assign taken_here = commit && int'(commit_queue) == q;

    // Caps, never below the largest request of a running job
    a_beats_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken_here && !taken.empty |-> beats_out[q] + int'(taken.beats) <= beats_cap);
    a_slots_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken_here && !taken.empty |-> slots_held[q] + int'(taken.beats) <= slots_cap);
    a_acc_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken_here && taken.first && !taken.empty
        |-> acc_held[q] + (1 << taken.acc_class) <= acc_cap);

    // A queue leaves RESETTING only once it holds no block, shared vector or slot here and
    // has no beat in flight, so no gather ID and no queued grant, and its sweep has ended
    a_reset_end_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        resetting_before[q] && abort_state[q] != QSTATE_RESETTING
        |-> acc_held[q] == 0 && shared_held[q] == '0 && slots_held[q] == 0 && beats_out[q] == 0
            && sweep_busy[q] == '0);

    // Returns never exceed what was granted
    a_beats_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        beats_out[q] >= 0 && slots_held[q] >= 0 && acc_held[q] >= 0);

    // The drain report shows the previous cycle
    a_drained_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid && int'(grant_info.qid) == q && abort_drained[q]
        |-> !jobs_seen[q][grant_info.req.job] && !flush_seen[q]);

    // Deficit within one credit plus the largest request of the queue's jobs
    a_deficit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(deficit[q]) <= credit_max[q] + largest_max[q]);

    // Credit equal to the product of the current weight and quantum, within CREDIT_LATENCY
    // cycles of a change that came alone, and within CREDIT_SETTLE cycles of the last change
    int product;
    assign product = int'(qcfg[q].weight) * int'(qcfg[q].quantum);

    a_credit_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
        changed_alone[q] && !setting_changed[q] && since_change[q] >= CREDIT_LATENCY
        |-> int'(credit[q]) == product);
    a_credit_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        setting_changed == '0 && since_any >= CREDIT_SETTLE |-> int'(credit[q]) == product);

    // Bounded wait for a queue that keeps a ready head and a credit, counted in grants to
    // other queues: (largest + 2) * (1 + sum over the other queues of (credit + largest))
    longint waited;
    longint bound;
    logic was_idle;
    logic [DEFICIT_W-1:0] last_deficit;
    always_ff @(posedge clk) begin
      was_idle <= rst_n && none_ready;
      last_deficit <= deficit[q];
      if (!rst_n) begin
        waited <= 0;
      end else if (ready[q] == '0 || credit[q] == '0 || taken_here) begin
        waited <= 0;
      end else if (commit) begin
        waited <= waited + 1;
      end
    end

    always_comb begin
      longint others;
      others = 0;
      for (int p = 0; p < NUM_QUEUES; p++) begin
        if (p != q) begin
          others += longint'(credit_max[p]) + longint'(largest_max[p]);
        end
      end
      bound = (longint'(largest_max[q]) + 2) * (others + 1);
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= bound);

    // No deficit grows in a cycle in which no queue has a ready request
    a_no_idle_credit :
    assert property (@(posedge clk) disable iff (!rst_n) was_idle |-> deficit[q] <= last_deficit);
  end

endmodule

bind hgm_fair_arb hgm_fair_arb_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .RB_SLOTS   (RB_SLOTS),
    .NUM_TAGS   (NUM_TAGS),
    .ACC_VECTORS(ACC_VECTORS),
    .DEFICIT_W  (DEFICIT_W)
) u_fair_arb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .qcfg              (cfg.qcfg[0:NUM_QUEUES-1]),
    .job_valid         (job.valid),
    .job_qid           (job.qid),
    .job_slot          (job.slot),
    .job_max_beats     (job.fields.max_beats),
    .job_max_acc_class (job.fields.max_acc_class),
    .job_dim           (job.fields.window.dim),
    .job_out_fmt       (job.fields.out_fmt),
    .req_push          (req.push[NUM_QUEUES*STREAMS-1:0]),
    .req_offer         (req.offer[0:NUM_QUEUES*STREAMS-1]),
    .req_payload_valid (req.payload_valid),
    .req_payload_index (OFFER_BITS'(req.payload_index)),
    .req_payload_slot  (req.payload_slot),
    .req_payload       (req.payload),
    .req_take          (req.take[NUM_QUEUES*STREAMS-1:0]),
    .req_drop          (req.drop[NUM_QUEUES*STREAMS-1:0]),
    .take_now          (take_now),
    .drop_now          (drop_now),
    .req_job_backlog   (req.job_backlog[0:NUM_QUEUES-1]),
    .grant_valid       (grant.valid),
    .grant_ready       (grant.ready),
    .grant_info        (grant.info),
    .join_valid        (join_valid),
    .grant_queue_ready (u_grant_fifo.in_ready),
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
    .abort_state       (abort.state[0:NUM_QUEUES-1]),
    .sweep_busy        (sweep_busy),
    .commit            (commit),
    .commit_queue      (commit_queue),
    .commit_needs_block(commit_needs_block),
    .commit_block      (commit_block),
    .swept_valid       (swept_valid),
    .swept_base        (swept_base),
    .swept_class       (swept_class),
    .overflow          (overflow),
    .ready             (ready),
    .deficit           (deficit),
    .credit            (credit),
    .work              (work),
    .slot_limit        (slot_limit),
    .shared_held       (shared_held),
    .weight_sum        (weight_sum),
    .under             (under),
    .waiting           (waiting),
    .waiting_stream    (waiting_stream),
    .first_waiter      (first_waiter),
    .claim_valid       (claim_valid),
    .claim_queue       (claim_queue),
    .claim_base        (claim_base),
    .claim_class       (claim_class)
);
