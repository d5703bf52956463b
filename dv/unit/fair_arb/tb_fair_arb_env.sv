// Fair arbiter test environment

module tb_fair_arb_env
  import hgm_pkg::*;
#(
    parameter string NAME = "reduced",
    parameter int NUM_QUEUES = 4,
    parameter int RB_SLOTS = 64,
    parameter int NUM_TAGS = 16,
    parameter int ACC_VECTORS = 64
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE;
  localparam int NO_BASE = -1;
  localparam int JOB_DIM = 256;
  localparam int LEAK_HOLD = 1_000_000;
  localparam int STAGED_DEPTH = PAYLOAD_SLOTS - OFFER_DEPTH;

  // Entries of a stream that the streamer may count in the arbiter, one more than
  // OFFER_DEPTH because take and drop come a cycle after the grant
  localparam int OFFER_ENTRIES = OFFER_DEPTH + 1;

  // A cap write takes up to three cycles to reach a grant, whose take comes a cycle later
  localparam int CAP_HISTORY = 5;
  localparam int RESET_TAIL = 6;
  localparam int RESET_LIMIT = 20000;

  // The fault manager reads the drain reports only this many cycles after an abort changes
  localparam int DRAIN_HOLD = 4;

  logic rst_n;

  hgm_cfg_if #(.NUM_QUEUES(NUM_QUEUES)) cfg ();
  hgm_job_if job ();
  hgm_req_if #(.NUM_QUEUES(NUM_QUEUES)) req ();
  hgm_grant_if grant ();
  hgm_free_if free ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();

  hgm_fair_arb #(
      .NUM_QUEUES (NUM_QUEUES),
      .RB_SLOTS   (RB_SLOTS),
      .NUM_TAGS   (NUM_TAGS),
      .ACC_VECTORS(ACC_VECTORS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .job  (job.dst),
      .req  (req.arb),
      .grant(grant.arb),
      .free (free.arb),
      .abort(abort.arb)
  );

  // Streamer profile of a queue
  typedef struct {
    bit enable;
    bit script;
    int beats_min;
    int beats_max;
    int nnz_min;
    int nnz_max;
    int empty_pct;
    int class_max;
    int slices_max;
    int rows_min;
    int rows_max;
    int gap_pct;
  } profile_t;

  typedef struct {
    bit dispatched;
    bit known;
    bit current;
    bit pushed_all;
    int rows;
    int slices;
    int max_beats;
    int max_class;
  } job_model_t;

  typedef struct {
    req_t req;
    int   slot;
    bit   killed;
    int   pushed_at;
  } entry_t;

  typedef struct {
    bit busy;
    int job;
    int row;
    int slice;
    int slices;
    int nnz;
    int index;
    int acc_class;
    bit empty;
    int write_beats;
    int beats_fixed;
  } stream_t;

  typedef struct {
    int   queue;
    int   job;
    int   stream;
    int   row;
    int   slice;
    bit   first;
    bit   last;
    bit   empty;
    int   beats;
    int   bursts;
    int   acc_class;
    int   slice_id;
    req_t req;
  } taken_t;

  typedef struct {
    int queue;
    int beats;
    int bursts;
    int slot;
    int returned;
    int ready_time;
    int ids[MAX_BURSTS];
  } flight_t;

  typedef struct {
    int base;
    int acc_class;
    int queue;
    int job;
    int stream;
    int slice_id;
    int free_time;
  } block_t;

  typedef struct {
    int queue;
    bit first;
  } take_event_t;

  // Test controls
  profile_t profile[NUM_QUEUES];
  int latency_min;
  int latency_max;
  int grant_ready_pct;
  int slot_stall_pct;
  int free_delay_min;
  int free_delay_max;
  int job_dim;
  int now;
  bit dispatch_at_release;

  // Streamer state
  job_model_t jobs[NUM_QUEUES][JOB_SLOTS];
  stream_t streams[NUM_QUEUES][STREAMS];
  int current_job[NUM_QUEUES];
  entry_t held[NUM_QUEUES][STREAMS][$];
  entry_t staged[NUM_QUEUES][STREAMS][$];
  int write_pointer;
  int job_out[NUM_QUEUES][JOB_SLOTS];
  bit job_aborted[NUM_QUEUES][JOB_SLOTS];
  bit releasing[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] jobs_before[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] flush_before;
  logic [JOB_SLOTS-1:0] jobs_earlier[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] flush_earlier;
  req_t script_list[NUM_QUEUES][$];
  int dispatch_budget[NUM_QUEUES];
  int dispatch_queue[$];
  int dispatch_slot[$];

  // Return buffer, output writer and reference state
  taken_t taken_list[$];
  flight_t flights[$];
  int slot_owner[RB_SLOTS];
  bit slot_busy[RB_SLOTS];
  bit slot_filled[RB_SLOTS];
  bit slot_burst_end[RB_SLOTS];
  int slot_release;
  int slot_alloc;
  int tags_out;
  int slots_out;
  int id_pool[$];
  block_t live_blocks[$];
  block_t swept_blocks[$];
  longint sweep_deadline[$];
  int row_base[NUM_QUEUES][STREAMS];
  int beats_out[NUM_QUEUES];
  int slots_held[NUM_QUEUES];
  int slots_peak[NUM_QUEUES];
  int acc_held[NUM_QUEUES];
  int cap_beats_hist[NUM_QUEUES][CAP_HISTORY];
  int cap_slots_hist[NUM_QUEUES][CAP_HISTORY];
  int cap_acc_hist[NUM_QUEUES][CAP_HISTORY];
  int job_floor_beats[NUM_QUEUES][JOB_SLOTS];
  int job_floor_vectors[NUM_QUEUES][JOB_SLOTS];
  longint share_beats[NUM_QUEUES];
  longint grants_total;
  longint drops_total;
  longint shared_claims;
  longint first_waits;

  // Row slices of every stream as the arbiter takes them, numbered per stream
  int slice_count[NUM_QUEUES][STREAMS];
  int slice_taken[NUM_QUEUES][STREAMS];
  int slice_nnz[NUM_QUEUES][STREAMS];

  // Claim of the first waiter, and its wait against the bound of the interface
  bit claim_open;
  bit claim_rated;
  int claim_start;
  int claim_queue;
  int claim_base;
  int claim_class;
  longint claim_limit;
  int claim_count_at[NUM_QUEUES][STREAMS];
  int claim_taken_at[NUM_QUEUES][STREAMS];
  int claim_nnz_at[NUM_QUEUES][STREAMS];

  // Claim and waiters of the previous cycle, the cycle of the grants whose takes arrive now
  logic claim_valid_seen;
  int claim_queue_seen;
  int claim_base_seen;
  int claim_class_seen;
  logic [NUM_QUEUES-1:0] waiting_seen;
  int waiting_stream_seen[NUM_QUEUES];
  int claims_made;
  int claims_served;
  int claim_wait_max;
  real claim_ratio_max;
  longint claim_limit_max;
  int first_wait_max;
  int returned_at[NUM_QUEUES];
  int reset_span_max;
  longint grant_cycles;
  logic [WEIGHT_W+QUANTUM_W-1:0] setting_seen[NUM_QUEUES];
  int setting_seen_at[NUM_QUEUES];
  bit log_takes;
  take_event_t take_log[$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("[%s] ERROR at cycle %0d: %s", NAME, now, message);
    end
  endtask

  function automatic int urange(input int low, input int high);
    if (high <= low) begin
      return low;
    end
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic bit overlaps(input int base_a, input int class_a, input int base_b,
                                  input int class_b);
    int end_a;
    int end_b;
    end_a = base_a + (1 << class_a);
    end_b = base_b + (1 << class_b);
    return base_a < end_b && base_b < end_a;
  endfunction

  function automatic int max_of(input int values[CAP_HISTORY], input int floor_value);
    int result;
    result = floor_value;
    foreach (values[i]) begin
      if (values[i] > result) begin
        result = values[i];
      end
    end
    return result;
  endfunction

  function automatic int job_floor(input int values[JOB_SLOTS]);
    int result;
    result = 0;
    foreach (values[i]) begin
      if (values[i] > result) begin
        result = values[i];
      end
    end
    return result;
  endfunction

  // Default profile and environment settings
  task automatic set_defaults();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      profile[q].enable = 1'b0;
      profile[q].script = 1'b0;
      profile[q].beats_min = 1;
      profile[q].beats_max = 8;
      profile[q].nnz_min = 1;
      profile[q].nnz_max = 12;
      profile[q].empty_pct = 5;
      profile[q].class_max = 3;
      profile[q].slices_max = 2;
      profile[q].rows_min = 2;
      profile[q].rows_max = 8;
      profile[q].gap_pct = 0;
      dispatch_budget[q] = -1;
    end
    latency_min = 20;
    latency_max = 120;
    grant_ready_pct = 80;
    slot_stall_pct = 5;
    free_delay_min = 5;
    free_delay_max = 80;
    job_dim = JOB_DIM;
  endtask

  // Clear every model, used at each reset
  task automatic clear_models();
    claim_open = 1'b0;
    claim_valid_seen = 1'b0;
    waiting_seen = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        jobs[q][j] = '{default: 0};
        job_aborted[q][j] = 1'b0;
        job_floor_beats[q][j] = 0;
        job_floor_vectors[q][j] = 0;
      end
      for (int s = 0; s < STREAMS; s++) begin
        streams[q][s]  = '{default: 0};
        row_base[q][s] = NO_BASE;
      end
      for (int s = 0; s < STREAMS; s++) begin
        held[q][s].delete();
        staged[q][s].delete();
      end
      for (int j = 0; j < JOB_SLOTS; j++) begin
        job_out[q][j] = 0;
      end
      current_job[q] = 0;
      script_list[q].delete();
      beats_out[q]  = 0;
      slots_held[q] = 0;
      slots_peak[q] = 0;
      acc_held[q]   = 0;
      releasing[q]  = 1'b0;
      returned_at[q] = 0;
    end
    dispatch_queue.delete();
    dispatch_slot.delete();
    write_pointer = 0;
    taken_list.delete();
    flights.delete();
    for (int s = 0; s < RB_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      slot_filled[s] = 1'b0;
      slot_burst_end[s] = 1'b0;
      slot_owner[s] = 0;
    end
    slot_release = 0;
    slot_alloc = 0;
    tags_out = 0;
    slots_out = 0;
    id_pool.delete();
    for (int i = 0; i < NUM_TAGS; i++) begin
      id_pool.push_back(i);
    end
    live_blocks.delete();
    swept_blocks.delete();
    sweep_deadline.delete();
  endtask

  // Dispatch a job into a free slot of the queue
  task automatic new_job(input int q, input int j);
    profile_t p;
    p = profile[q];
    jobs[q][j] = '{default: 0};
    jobs[q][j].dispatched = 1'b1;
    jobs[q][j].rows = urange(p.rows_min, p.rows_max);
    jobs[q][j].slices = urange(1, p.slices_max);
    jobs[q][j].max_beats = p.beats_max;
    jobs[q][j].max_class = p.class_max;
    job_aborted[q][j] = 1'b0;
    dispatch_queue.push_back(q);
    dispatch_slot.push_back(j);
  endtask

  // Open a row slice on a stream
  task automatic open_slice(input int q, input int s);
    streams[q][s].busy = 1'b1;
    streams[q][s].index = 0;
    streams[q][s].empty = (streams[q][s].nnz == 0);
    streams[q][s].write_beats = urange(1, 33);
    streams[q][s].acc_class = urange(0, profile[q].class_max);
    streams[q][s].beats_fixed = urange(profile[q].beats_min, profile[q].beats_max);
  endtask

  // Move a stream to its next row
  task automatic next_row(input int q, input int s);
    int j;
    j = streams[q][s].job;
    streams[q][s].row += STREAMS;
    if (streams[q][s].row >= jobs[q][j].rows || !jobs[q][j].current || job_aborted[q][j]) begin
      streams[q][s].busy = 1'b0;
      return;
    end
    streams[q][s].slice = 0;
    streams[q][s].slices = jobs[q][j].slices;
    streams[q][s].nnz = chance(profile[q].empty_pct) ? 0 :
        urange(profile[q].nnz_min, profile[q].nnz_max);
    open_slice(q, s);
  endtask

  // Move a stream on after the last request of a row slice
  task automatic advance_stream(input int q, input int s);
    if (streams[q][s].slice + 1 < streams[q][s].slices) begin
      streams[q][s].slice++;
      open_slice(q, s);
    end else begin
      next_row(q, s);
    end
  endtask

  // Make a job current and prime its streams
  task automatic start_job(input int q, input int j);
    current_job[q] = j;
    jobs[q][j].current = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      streams[q][s] = '{default: 0};
      streams[q][s].job = j;
      streams[q][s].row = s - STREAMS;
      next_row(q, s);
    end
  endtask

  function automatic bit job_finished(input int q);
    for (int s = 0; s < STREAMS; s++) begin
      if (streams[q][s].busy) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Keep both job slots dispatched and one job pushing its requests. A slot is retired
  // only when every request it pushed is taken or dropped.
  task automatic roll_jobs(input int q);
    int j;
    j = current_job[q];
    if (jobs[q][j].current && job_finished(q)) begin
      jobs[q][j].current = 1'b0;
      jobs[q][j].pushed_all = 1'b1;
    end
    for (int k = 0; k < JOB_SLOTS; k++) begin
      if (jobs[q][k].dispatched && jobs[q][k].pushed_all && job_out[q][k] == 0
          && !profile[q].script) begin
        jobs[q][k].dispatched = 1'b0;
      end
    end
    if (profile[q].enable || profile[q].script) begin
      for (int k = 0; k < JOB_SLOTS; k++) begin
        if (!jobs[q][k].dispatched && !job_aborted[q][k] && dispatch_budget[q] != 0) begin
          new_job(q, k);
          if (dispatch_budget[q] > 0) begin
            dispatch_budget[q]--;
          end
        end
      end
    end
    if (profile[q].script) begin
      return;
    end
    if (!jobs[q][0].current && !jobs[q][1].current) begin
      for (int i = 1; i >= 0; i--) begin
        int k;
        k = (i == 1) ? 1 - j : j;
        if (jobs[q][k].dispatched && jobs[q][k].known && !jobs[q][k].pushed_all
            && !job_aborted[q][k]) begin
          start_job(q, k);
          break;
        end
      end
    end
  endtask

  // Next request of a stream, or none
  function automatic bit build_offer(input int q, input int stream, output req_t offer);
    stream_t st;
    int beats;
    offer = '0;
    if (profile[q].script) begin
      if (script_list[q].size() == 0 || int'(script_list[q][0].stream) != stream
          || !jobs[q][script_list[q][0].job].known) begin
        return 1'b0;
      end
      offer = script_list[q][0];
      return 1'b1;
    end
    st = streams[q][stream];
    if (!st.busy || !jobs[q][st.job].current) begin
      return 1'b0;
    end
    beats = st.empty ? 0 : st.beats_fixed;
    offer.job = JSLOT_W'(st.job);
    offer.stream = STREAM_W'(stream);
    offer.empty = st.empty;
    offer.row = ROW_W'(st.row);
    offer.slice = SLICE_W'(st.slice);
    offer.row_nnz = NNZ_W'(st.nnz);
    offer.first = (st.index == 0);
    offer.last = st.empty || (st.index == st.nnz - 1);
    offer.column = COL_W'($urandom);
    offer.weight = fp32_t'($urandom);
    offer.beats = BEATS_W'(beats);
    offer.bursts = st.empty ? '0 : BURSTS_W'(urange(1, (beats < MAX_BURSTS) ? beats : MAX_BURSTS));
    offer.addr_low = 12'($urandom);
    offer.acc_class = ACC_CLASS_W'(st.acc_class);
    offer.write_beats = st.empty ? WRITE_BEATS_W'(st.write_beats) : '0;
    return 1'b1;
  endfunction

  // A payload slot of a stream that no staged or pushed request holds, picked at random
  function automatic bit free_slot(input int q, input int stream, output int slot);
    bit [PAYLOAD_SLOTS-1:0] used;
    int choices[$];
    used = '0;
    foreach (staged[q][stream][i]) used[staged[q][stream][i].slot] = 1'b1;
    foreach (held[q][stream][i]) used[held[q][stream][i].slot] = 1'b1;
    for (int i = 0; i < PAYLOAD_SLOTS; i++) begin
      if (!used[i]) begin
        choices.push_back(i);
      end
    end
    slot = 0;
    if (choices.size() == 0) begin
      return 1'b0;
    end
    slot = choices[$urandom%choices.size()];
    return 1'b1;
  endfunction

  // Stage a request whose payload is written, and move its stream on
  task automatic prepared(input int q, input int stream, input req_t offer, input int slot);
    entry_t entry;
    entry.req = offer;
    entry.slot = slot;
    entry.killed = 1'b0;
    entry.pushed_at = 0;
    staged[q][stream].push_back(entry);
    job_out[q][offer.job]++;
    if (profile[q].script) begin
      void'(script_list[q].pop_front());
    end else begin
      streams[q][stream].index++;
      if (offer.last) begin
        advance_stream(q, stream);
      end
    end
  endtask

  // Check a new block against the reference map
  task automatic claim_block(input int q, input int j, input int base, input int acc_class,
                            input int stream, input int slice_id);
    int size;
    size = 1 << acc_class;
    if (base % size != 0 || base + size > ACC_VECTORS) begin
      fail($sformatf("queue %0d block %0d class %0d misaligned or out of range", q, base, acc_class
           ));
    end
    if (!(base < SHARED_VECTORS || (base >= SHARED_VECTORS + q * ACC_RESERVED_PER_QUEUE
        && base + size <= SHARED_VECTORS + (q + 1) * ACC_RESERVED_PER_QUEUE))) begin
      fail($sformatf("queue %0d block %0d lies in another queue's reservation", q, base));
    end
    for (int i = swept_blocks.size() - 1; i >= 0; i--) begin
      if (overlaps(base, acc_class, swept_blocks[i].base, swept_blocks[i].acc_class)) begin
        swept_blocks.delete(i);
        sweep_deadline.delete(i);
      end
    end
    foreach (live_blocks[i]) begin
      if (overlaps(base, acc_class, live_blocks[i].base, live_blocks[i].acc_class)) begin
        fail($sformatf(
             "queue %0d block %0d class %0d overlaps live block %0d class %0d",
             q,
             base,
             acc_class,
             live_blocks[i].base,
             live_blocks[i].acc_class
             ));
      end
    end
    if (base < SHARED_VECTORS) begin
      shared_claims++;
    end
    begin
      block_t block;
      block.base = base;
      block.acc_class = acc_class;
      block.queue = q;
      block.job = j;
      block.stream = stream;
      block.slice_id = slice_id;
      block.free_time = -1;
      live_blocks.push_back(block);
    end
  endtask

  function automatic longint ceil_div(input longint value, input longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Credit per round and largest request of a queue, as the interface defines them
  function automatic int credit_of(input int q);
    int product;
    product = int'(cfg.qcfg[q].weight) * int'(cfg.qcfg[q].quantum);
    return (product == 0) ? 8 : product;
  endfunction

  function automatic int largest_of(input int q);
    int largest;
    largest = ((job_dim < SLICE_ELEMS ? job_dim : SLICE_ELEMS) * 4 + 62) / 32;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (jobs[q][j].dispatched && jobs[q][j].max_beats > largest) begin
        largest = jobs[q][j].max_beats;
      end
    end
    return largest;
  endfunction

  // Bound on the first waiter's wait from its claim, from the requests left at the claim of
  // the row slices inside it (remaining[q] below 0 for a queue with none there)
  function automatic longint wait_bound(input int remaining[NUM_QUEUES], input int first_queue);
    longint memory;
    longint per_release;
    longint round_trip;
    longint per_beat;
    longint credit_sum;
    longint limit_sum;
    longint rounds;
    longint first_rounds;
    longint held;
    memory = latency_max + 16;
    per_release = 8 + ceil_div(memory + 32, 32);
    round_trip = memory + 96 + RB_SLOTS * per_release;
    per_beat = per_release + ceil_div(memory + 32, NUM_TAGS);
    credit_sum = 0;
    limit_sum = 0;
    rounds = 0;
    held = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      longint credit;
      longint largest;
      credit = credit_of(q);
      largest = largest_of(q);
      credit_sum += credit;
      limit_sum += credit + largest;
      if (remaining[q] >= 0) begin
        longint cap;
        longint beats;
        beats = 4 * longint'(remaining[q]) * largest;
        if (ceil_div(beats + credit + largest, credit) > rounds) begin
          rounds = ceil_div(beats + credit + largest, credit);
        end
        cap = (cfg.qcfg[q].cap_beats < cfg.qcfg[q].cap_slots) ? cfg.qcfg[q].cap_beats
            : cfg.qcfg[q].cap_slots;
        cap = (cap < largest) ? largest : cap;
        if (cap < RB_SLOTS) begin
          held += ceil_div(beats, cap - largest + 1) * round_trip;
        end
      end
    end
    first_rounds = ceil_div(5 * largest_of(first_queue) + credit_of(first_queue),
                            credit_of(first_queue));
    return per_beat * ((rounds + first_rounds) * credit_sum + 2 * limit_sum) + rounds
        + first_rounds + held + 2 * round_trip;
  endfunction

  // Rate a claim a few cycles after it is made, once the grants taken before it have reached
  // the grant port and the block list
  task automatic rate_claim();
    int remaining[NUM_QUEUES];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      remaining[q] = -1;
    end
    foreach (live_blocks[i]) begin
      block_t block;
      block = live_blocks[i];
      if (overlaps(block.base, block.acc_class, claim_base, claim_class)) begin
        int left;
        left = 0;
        if (block.slice_id > claim_count_at[block.queue][block.stream]) begin
          fail($sformatf("queue %0d block %0d placed inside the claim of queue %0d", block.queue,
                         block.base, claim_queue));
        end else if (block.slice_id == claim_count_at[block.queue][block.stream]) begin
          left = claim_nnz_at[block.queue][block.stream]
              - claim_taken_at[block.queue][block.stream];
        end
        if (left > remaining[block.queue]) begin
          remaining[block.queue] = left;
        end
      end
    end
    claim_limit = wait_bound(remaining, claim_queue);
    claim_rated = 1'b1;
  endtask

  // End the wait of the first waiter when its waiting stream takes a block
  task automatic claim_served(input int q, input int s);
    if (claim_open && q == claim_queue && waiting_seen[q] && waiting_stream_seen[q] == s) begin
      int waited;
      waited = now - claim_start;
      if (!claim_rated) begin
        rate_claim();
      end
      claims_served++;
      if (waited > claim_wait_max) begin
        claim_wait_max = waited;
      end
      if (real'(waited) / real'(claim_limit) > claim_ratio_max) begin
        claim_ratio_max = real'(waited) / real'(claim_limit);
        claim_limit_max = claim_limit;
      end
      if (waited > claim_limit) begin
        fail($sformatf("queue %0d waited %0d cycles from its claim, bound %0d", q, waited,
                       claim_limit));
      end
      claim_open = 1'b0;
    end
  endtask

  // Follow the claim of the first waiter, before the takes of the cycle are counted
  task automatic follow_claim();
    begin
      if (claim_open && (!claim_valid_seen || claim_queue_seen != claim_queue)) begin
        if (claim_rated && now - claim_start > claim_limit + 2) begin
          fail($sformatf("claim of queue %0d held %0d cycles, bound %0d", claim_queue,
                         now - claim_start, claim_limit));
        end
        claim_open = 1'b0;
      end
      if (!claim_open && claim_valid_seen) begin
        claim_open = 1'b1;
        claim_rated = 1'b0;
        claim_start = now;
        claim_queue = claim_queue_seen;
        claim_base = claim_base_seen;
        claim_class = claim_class_seen;
        claim_count_at = slice_count;
        claim_taken_at = slice_taken;
        claim_nnz_at = slice_nnz;
        claims_made++;
      end else if (claim_open && !claim_rated && now - claim_start >= 4) begin
        rate_claim();
      end
    end
  endtask

  // Reset the environment and the arbiter
  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;
  endtask

  // Report a dispatched job that has requests left to push as backlog, from the cycle after
  // its dispatch
  function automatic bit has_backlog(input int q);
    if (!job_finished(q)) begin
      return 1'b1;
    end
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (jobs[q][j].dispatched && jobs[q][j].known && !jobs[q][j].pushed_all
          && !job_aborted[q][j]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      req.backlog[q] <= rst_n && has_backlog(q);
    end
  end

  // Report each job slot whose job has requests not yet pushed, through the cycle of its last
  // push, as the streamer does. A request pushed in this cycle is on the wire until the next.
  function automatic logic [JOB_SLOTS-1:0] job_backlog_of(input int q);
    logic [JOB_SLOTS-1:0] result;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      result[j] = jobs[q][j].dispatched && jobs[q][j].known && !jobs[q][j].pushed_all
          && !job_aborted[q][j];
    end
    for (int s = 0; s < STREAMS; s++) begin
      foreach (staged[q][s][i]) result[staged[q][s][i].req.job] = 1'b1;
      foreach (held[q][s][i]) begin
        if (held[q][s][i].pushed_at == now) begin
          result[held[q][s][i].req.job] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic bit queue_holds(input int q);
    for (int s = 0; s < STREAMS; s++) begin
      if (held[q][s].size() != 0 || staged[q][s].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Wait until every queue is idle and every resource has come back
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      profile[q].enable = 1'b0;
    end
    while (waited < limit) begin
      bit idle;
      @(posedge clk);
      waited++;
      idle = (taken_list.size() == 0) && (flights.size() == 0) && (slots_out == 0)
          && (tags_out == 0) && (live_blocks.size() == 0) && (swept_blocks.size() == 0);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_holds(q) || !job_finished(q)) begin
          idle = 1'b0;
        end
      end
      if (idle) begin
        return;
      end
    end
    fail($sformatf(
         "drain did not finish in %0d cycles (%0d taken, %0d in flight, %0d blocks)",
         limit,
         taken_list.size(),
         flights.size(),
         live_blocks.size()
         ));
  endtask

  // Per-queue configuration
  task automatic set_queue(input int q, input int weight, input int quantum, input int cap_beats,
                           input int cap_slots, input int cap_acc);
    cfg.qcfg[q].weight <= WEIGHT_W'(weight);
    cfg.qcfg[q].quantum <= QUANTUM_W'(quantum);
    cfg.qcfg[q].cap_beats <= CAP_W'(cap_beats);
    cfg.qcfg[q].cap_slots <= CAP_W'(cap_slots);
    cfg.qcfg[q].cap_acc <= CAP_W'(cap_acc);
  endtask

  // Measure beat shares over windows against the weights
  task automatic measure_shares(input string label, input int windows, input int window_cycles,
                                input int weights[NUM_QUEUES], input real tolerance);
    for (int w = 0; w < windows; w++) begin
      longint total;
      int weight_sum;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        share_beats[q] = 0;
      end
      repeat (window_cycles) @(posedge clk);
      total = 0;
      weight_sum = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        total += share_beats[q];
        weight_sum += weights[q];
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        real expected;
        real got;
        expected = real'(weights[q]) / real'(weight_sum);
        got = (total == 0) ? 0.0 : real'(share_beats[q]) / real'(total);
        if (got < expected * (1.0 - tolerance) || got > expected * (1.0 + tolerance)) begin
          fail($sformatf(
               "%s window %0d queue %0d share %.4f, weight share %.4f", label, w, q, got, expected
               ));
        end
      end
      $display("[%s] %s window %0d: %0d beats, queue 0 share %.4f, queue %0d share %.4f", NAME,
               label, w, total, real'(share_beats[0]) / real'(total), NUM_QUEUES - 1,
               real'(share_beats[NUM_QUEUES-1]) / real'(total));
    end
  endtask

  // Model of the streamer, return buffer and output writer, one step per cycle
  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      free.beat_valid <= 1'b0;
      free.slot_valid <= 1'b0;
      free.tag_valid <= 1'b0;
      free.acc_valid <= 1'b0;
      grant.ready <= 1'b0;
      req.push <= '0;
      req.payload_valid <= 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        req.job_backlog[q] <= '0;
      end
      job.valid <= dispatch_at_release;
      if (dispatch_at_release) begin
        job.qid <= '0;
        job.slot <= '0;
        job.fields <= '0;
        job.fields.max_beats <= BEATS_W'(jobs[0][0].max_beats);
        job.fields.max_acc_class <= ACC_CLASS_W'(jobs[0][0].max_class);
        job.fields.window.dim <= DIM_W'(JOB_DIM);
      end
    end else begin
      bit grant_fire;
      int q_dispatch;
      int j_dispatch;
      dispatch_at_release = 1'b0;
      grant_fire = grant.valid && grant.ready;
      follow_claim();

      // Cap history
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int i = CAP_HISTORY - 1; i > 0; i--) begin
          cap_beats_hist[q][i] = cap_beats_hist[q][i-1];
          cap_slots_hist[q][i] = cap_slots_hist[q][i-1];
          cap_acc_hist[q][i]   = cap_acc_hist[q][i-1];
        end
        cap_beats_hist[q][0] = int'(cfg.qcfg[q].cap_beats);
        cap_slots_hist[q][0] = int'(cfg.qcfg[q].cap_slots);
        cap_acc_hist[q][0]   = int'(cfg.qcfg[q].cap_acc);
      end

      // Note weight and quantum changes. A change is seen one edge after its write, and a
      // take one edge after its cycle, so the difference of the two is the cycles between them.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if ({cfg.qcfg[q].weight, cfg.qcfg[q].quantum} != setting_seen[q]) begin
          setting_seen[q] = {cfg.qcfg[q].weight, cfg.qcfg[q].quantum};
          setting_seen_at[q] = now;
        end
      end

      // Takes and drops
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < STREAMS; s++) begin
          int index;
          index = q * STREAMS + s;
          if (req.take[index] && req.drop[index]) begin
            fail($sformatf("queue %0d stream %0d taken and dropped at once", q, s));
          end
          if ((req.take[index] || req.drop[index]) && held[q][s].size() == 0) begin
            fail($sformatf("queue %0d stream %0d taken or dropped while empty", q, s));
          end else if (req.drop[index]) begin
            entry_t entry;
            entry = held[q][s].pop_front();
            job_out[q][entry.req.job]--;
            drops_total++;
            if (!entry.killed) begin
              fail($sformatf("queue %0d stream %0d dropped a request of a live job", q, s));
            end
          end else if (req.take[index]) begin
            entry_t entry;
            req_t offer;
            int cost;
            entry = held[q][s].pop_front();
            offer = entry.req;
            job_out[q][offer.job]--;
            if ((jobs_before[q][offer.job] && jobs_earlier[q][offer.job])
                || (flush_before[q] && flush_earlier[q])) begin
              fail($sformatf(
                   "queue %0d job %0d granted a cycle or more into its abort", q, offer.job));
            end
            if (entry.killed && !(jobs_before[q][offer.job] || flush_before[q])) begin
              fail($sformatf(
                   "queue %0d stream %0d took a request of job %0d pushed at cycle %0d and killed by an earlier abort",
                   q,
                   s,
                   offer.job,
                   entry.pushed_at
                   ));
            end
            if (!offer.empty) begin
              int floor_beats;
              floor_beats = job_floor(job_floor_beats[q]);
              if (beats_out[q] + int'(offer.beats) > max_of(cap_beats_hist[q], floor_beats)) begin
                fail($sformatf(
                     "queue %0d beats %0d + %0d over cap %0d",
                     q,
                     beats_out[q],
                     offer.beats,
                     max_of(
                         cap_beats_hist[q], floor_beats
                     )
                     ));
              end
              if (slots_held[q] + int'(offer.beats) > max_of(cap_slots_hist[q], floor_beats)) begin
                fail($sformatf("queue %0d slots %0d + %0d over cap", q, slots_held[q], offer.beats
                     ));
              end
              if (offer.first && acc_held[q] + (1 << offer.acc_class) > max_of(
                      cap_acc_hist[q], job_floor(job_floor_vectors[q])
                  )) begin
                fail($sformatf(
                     "queue %0d vectors %0d + %0d over cap", q, acc_held[q], 1 << offer.acc_class));
              end
              if (tags_out + int'(offer.bursts) > NUM_TAGS
                  || slots_out + int'(offer.beats) > RB_SLOTS) begin
                fail($sformatf("queue %0d request takes more IDs or slots than are free", q));
              end
              beats_out[q] += int'(offer.beats);
              slots_held[q] += int'(offer.beats);
              if (slots_held[q] > slots_peak[q]) begin
                slots_peak[q] = slots_held[q];
              end
              tags_out += int'(offer.bursts);
              slots_out += int'(offer.beats);
              if (offer.first) begin
                acc_held[q] += 1 << offer.acc_class;
              end
            end
            cost = offer.empty ? int'(offer.write_beats) : int'(offer.beats);
            share_beats[q] += cost;
            if (log_takes) begin
              take_log.push_back('{queue: q, first: offer.first});
            end
            grants_total++;
            if (offer.first) begin
              claim_served(q, s);
              slice_count[q][s]++;
              slice_taken[q][s] = 1;
              slice_nnz[q][s] = int'(offer.row_nnz);
            end else begin
              slice_taken[q][s]++;
            end
            if (offer.first && !offer.empty) begin
              first_waits++;
              if (now - entry.pushed_at > first_wait_max) begin
                first_wait_max = now - entry.pushed_at;
              end
            end
            begin
              taken_t taken;
              taken.queue = q;
              taken.job = int'(offer.job);
              taken.stream = s;
              taken.row = int'(offer.row);
              taken.slice = int'(offer.slice);
              taken.first = offer.first;
              taken.last = offer.last;
              taken.empty = offer.empty;
              taken.beats = int'(offer.beats);
              taken.bursts = int'(offer.bursts);
              taken.acc_class = int'(offer.acc_class);
              taken.slice_id = slice_count[q][s];
              taken.req = offer;
              taken_list.push_back(taken);
            end
          end
        end
        if (req.take[q*STREAMS+:STREAMS] != '0) begin
          grant_cycles++;
        end
      end

      // Mark the requests held under an abort as the arbiter registers it
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < STREAMS; s++) begin
          foreach (held[q][s][i]) begin
            if (abort.jobs[q][held[q][s][i].req.job] || abort.flush[q]) begin
              held[q][s][i].killed = 1'b1;
            end
          end
        end
      end

      // Staged requests of a job aborted since the previous cycle are never pushed
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < STREAMS; s++) begin
          for (int i = staged[q][s].size() - 1; i >= 0; i--) begin
            int j;
            j = int'(staged[q][s][i].req.job);
            if ((abort.jobs[q][j] && jobs_before[q][j]) || (abort.flush[q] && flush_before[q])) begin
              job_out[q][j]--;
              staged[q][s].delete(i);
            end
          end
        end
      end

      // Abort state of the last two cycles
      for (int q = 0; q < NUM_QUEUES; q++) begin
        jobs_earlier[q]  = jobs_before[q];
        flush_earlier[q] = flush_before[q];
        jobs_before[q]   = abort.jobs[q];
        flush_before[q]  = abort.flush[q];
      end

      // Keep the claim and the waiters for the takes of the next cycle
      claim_valid_seen = u_dut.claim_valid;
      claim_queue_seen = int'(u_dut.claim_queue);
      claim_base_seen  = int'(u_dut.claim_base);
      claim_class_seen = int'(u_dut.claim_class);
      waiting_seen     = u_dut.waiting;
      foreach (waiting_stream_seen[q]) begin
        waiting_stream_seen[q] = int'(u_dut.waiting_stream[q]);
      end

      // Grant port
      if (grant_fire) begin
        grant_t info;
        taken_t expected;
        info = grant.info;
        if (taken_list.size() == 0) begin
          fail("grant without a take");
        end else begin
          expected = taken_list.pop_front();
          if (int'(info.qid) != expected.queue || int'(info.req.job) != expected.job
              || int'(info.req.stream) != expected.stream || int'(info.req.row) != expected.row
              || info.req.first != expected.first || info.req.last != expected.last
              || int'(info.req.beats) != expected.beats) begin
            fail($sformatf(
                 "grant of queue %0d does not match the taken request of queue %0d",
                 info.qid,
                 expected.queue
                 ));
          end else if (info.req != expected.req) begin
            fail($sformatf(
                 "grant of queue %0d stream %0d row %0d carries column %0h weight %0h low %0h, expected %0h %0h %0h",
                 info.qid,
                 info.req.stream,
                 info.req.row,
                 info.req.column,
                 info.req.weight,
                 info.req.addr_low,
                 expected.req.column,
                 expected.req.weight,
                 expected.req.addr_low
                 ));
          end
          if (!expected.empty) begin
            if (int'(info.slot) != slot_alloc) begin
              fail($sformatf("grant slot %0d, expected %0d", info.slot, slot_alloc));
            end
            for (int b = 0; b < expected.beats; b++) begin
              int slot;
              slot = (slot_alloc + b) % RB_SLOTS;
              if (slot_busy[slot]) begin
                fail($sformatf("slot %0d granted twice", slot));
              end
              slot_busy[slot] = 1'b1;
              slot_filled[slot] = 1'b0;
              slot_owner[slot] = expected.queue;
              slot_burst_end[slot] = (b < expected.bursts - 1) || (b == expected.beats - 1);
            end
            begin
              flight_t entry;
              entry.queue = expected.queue;
              entry.beats = expected.beats;
              entry.bursts = expected.bursts;
              entry.slot = slot_alloc;
              entry.returned = 0;
              entry.ready_time = now + urange(latency_min, latency_max);
              for (int b = 0; b < MAX_BURSTS; b++) begin
                entry.ids[b] = 0;
                if (b < expected.bursts) begin
                  if (id_pool.size() == 0) begin
                    fail("grant with no gather ID left in the issuer's pool");
                  end else begin
                    entry.ids[b] = id_pool.pop_front();
                  end
                end
              end
              flights.push_back(entry);
            end
            slot_alloc = (slot_alloc + expected.beats) % RB_SLOTS;
            if (expected.first) begin
              claim_block(expected.queue, expected.job, int'(info.acc_base), expected.acc_class,
                          expected.stream, expected.slice_id);
              row_base[expected.queue][expected.stream] = int'(info.acc_base);
            end else if (int'(info.acc_base) != row_base[expected.queue][expected.stream]) begin
              fail($sformatf(
                   "queue %0d stream %0d grant base %0d, row slice owns %0d",
                   expected.queue,
                   expected.stream,
                   info.acc_base,
                   row_base[expected.queue][expected.stream]
                   ));
            end
            if (expected.last) begin
              foreach (live_blocks[i]) begin
                if (live_blocks[i].base == row_base[expected.queue][expected.stream]) begin
                  live_blocks[i].free_time = now + urange(free_delay_min, free_delay_max);
                end
              end
            end
          end
        end
      end
      grant.ready <= chance(grant_ready_pct);

      // Land one beat, and free its ID at the last beat of a burst
      free.beat_valid <= 1'b0;
      free.tag_valid <= 1'b0;
      begin
        int ready_list[$];
        ready_list.delete();
        foreach (flights[i]) begin
          if (flights[i].ready_time <= now && flights[i].returned < flights[i].beats) begin
            ready_list.push_back(i);
          end
        end
        if (ready_list.size() != 0) begin
          int pick;
          int slot;
          int burst;
          pick = ready_list[$urandom%ready_list.size()];
          slot = (flights[pick].slot + flights[pick].returned) % RB_SLOTS;
          burst = (flights[pick].returned < flights[pick].bursts - 1) ? flights[pick].returned
              : flights[pick].bursts - 1;
          slot_filled[slot] = 1'b1;
          flights[pick].returned++;
          free.beat_valid <= 1'b1;
          free.beat_queue <= QUEUE_W'(flights[pick].queue);
          returned_at[flights[pick].queue] = now;
          beats_out[flights[pick].queue]--;
          if (slot_burst_end[slot]) begin
            free.tag_valid <= 1'b1;
            free.tag <= TAG_W'(flights[pick].ids[burst]);
            id_pool.push_back(flights[pick].ids[burst]);
            tags_out--;
          end
          if (flights[pick].returned == flights[pick].beats) begin
            flights.delete(pick);
          end
        end
      end

      // Release one slot in ring order
      free.slot_valid <= 1'b0;
      if (slot_busy[slot_release] && slot_filled[slot_release] && !chance(slot_stall_pct)) begin
        free.slot_valid <= 1'b1;
        free.slot_queue <= QUEUE_W'(slot_owner[slot_release]);
        returned_at[slot_owner[slot_release]] = now;
        slots_held[slot_owner[slot_release]]--;
        slots_out--;
        slot_busy[slot_release] = 1'b0;
        slot_release = (slot_release + 1) % RB_SLOTS;
      end

      // Output writer frees one block
      free.acc_valid <= 1'b0;
      foreach (live_blocks[i]) begin
        if (live_blocks[i].free_time >= 0 && live_blocks[i].free_time <= now
            && !(releasing[live_blocks[i].queue]
                 && job_aborted[live_blocks[i].queue][live_blocks[i].job])) begin
          free.acc_valid <= 1'b1;
          free.acc_base  <= ACC_W'(live_blocks[i].base);
          free.acc_class <= ACC_CLASS_W'(live_blocks[i].acc_class);
          acc_held[live_blocks[i].queue] -= 1 << live_blocks[i].acc_class;
          live_blocks.delete(i);
          break;
        end
      end

      // Swept blocks are surely free after one pass of the owner table
      for (int i = swept_blocks.size() - 1; i >= 0; i--) begin
        if (sweep_deadline[i] <= now) begin
          swept_blocks.delete(i);
          sweep_deadline.delete(i);
        end
      end

      // Job dispatch
      job.valid <= 1'b0;
      if (dispatch_queue.size() != 0) begin
        q_dispatch = dispatch_queue.pop_front();
        j_dispatch = dispatch_slot.pop_front();
        job.valid <= 1'b1;
        job.qid <= QUEUE_W'(q_dispatch);
        job.slot <= JSLOT_W'(j_dispatch);
        job.fields <= '0;
        job.fields.max_beats <= BEATS_W'(jobs[q_dispatch][j_dispatch].max_beats);
        job.fields.max_acc_class <= ACC_CLASS_W'(jobs[q_dispatch][j_dispatch].max_class);
        job.fields.window.dim <= DIM_W'(job_dim);
        job.fields.out_fmt <= OUT_FP32;
        job_floor_beats[q_dispatch][j_dispatch]   = jobs[q_dispatch][j_dispatch].max_beats;
        job_floor_vectors[q_dispatch][j_dispatch] = 1 << jobs[q_dispatch][j_dispatch].max_class;
      end else begin
        q_dispatch = -1;
      end

      // Write one payload per cycle, for the next stream in turn with a free staging entry
      for (int q = 0; q < NUM_QUEUES; q++) begin
        roll_jobs(q);
      end
      req.payload_valid <= 1'b0;
      for (int k = 0; k < NUM_QUEUES * STREAMS; k++) begin
        int   index;
        int   slot;
        req_t offer;
        index = (write_pointer + k) % (NUM_QUEUES * STREAMS);
        if (staged[index/STREAMS][index%STREAMS].size() < STAGED_DEPTH && free_slot(
                index / STREAMS, index % STREAMS, slot
            ) && build_offer(
                index / STREAMS, index % STREAMS, offer
            )) begin
          req.payload_valid <= 1'b1;
          req.payload_index <= $bits(req.payload_index)'(index);
          req.payload_slot  <= PAYLOAD_SLOT_W'(slot);
          req.payload       <= payload_of(offer);
          prepared(index / STREAMS, index % STREAMS, offer, slot);
          write_pointer = (index + 1) % (NUM_QUEUES * STREAMS);
          break;
        end
      end

      // Push the oldest staged request of every stream that has room, from flops. A
      // payload written in this cycle may be pushed with it.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < STREAMS; s++) begin
          int index;
          index = q * STREAMS + s;
          req.push[index] <= 1'b0;
          if (held[q][s].size() < OFFER_ENTRIES && staged[q][s].size() != 0 && !chance(
                  profile[q].gap_pct
              )) begin
            entry_t entry;
            entry = staged[q][s].pop_front();
            entry.killed = abort.jobs[q][entry.req.job] || abort.flush[q];
            entry.pushed_at = now;
            held[q][s].push_back(entry);
            req.push[index]  <= 1'b1;
            req.offer[index] <= offer_of(entry.req, PAYLOAD_SLOT_W'(entry.slot));
          end
        end
      end

      // A dispatched job may push from the next cycle on
      if (q_dispatch >= 0) begin
        jobs[q_dispatch][j_dispatch].known = 1'b1;
      end

      // Report the job backlog after this cycle's pushes
      for (int q = 0; q < NUM_QUEUES; q++) begin
        req.job_backlog[q] <= job_backlog_of(q);
      end
    end
  end

  // Abort a queue's jobs, or reset the queue, and release once the arbiter has drained
  task automatic abort_queue(input int q, input logic [JOB_SLOTS-1:0] mask, input bit flush);
    int waited;
    int released;
    abort.jobs[q]  <= mask;
    abort.flush[q] <= flush;
    if (flush) begin
      abort.state[q] <= QSTATE_RESETTING;
    end
    $display("[%s] cycle %0d: abort of queue %0d jobs %b flush %0d", NAME, now, q, mask, flush);
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (mask[j]) begin
        job_aborted[q][j] = 1'b1;
      end
    end
    @(posedge clk);
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (mask[j]) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (streams[q][s].job == j) begin
            streams[q][s].busy = 1'b0;
          end
        end
        if (jobs[q][j].current) begin
          jobs[q][j].current = 1'b0;
        end
        jobs[q][j].dispatched = 1'b0;
      end
    end
    repeat (DRAIN_HOLD) @(posedge clk);
    waited = 0;
    while (!abort.drained[DRAIN_ARB][q]) begin
      @(posedge clk);
      waited++;
      if (waited > 200) begin
        fail($sformatf("queue %0d did not drain", q));
        break;
      end
    end
    repeat (urange(1, 30)) @(posedge clk);
    releasing[q] = 1'b1;
    repeat (2) @(posedge clk);
    abort.release_q[q] <= 1'b1;
    @(posedge clk);
    released = now;
    abort.release_q[q] <= 1'b0;
    abort.jobs[q] <= '0;
    abort.flush[q] <= 1'b0;
    for (int i = live_blocks.size() - 1; i >= 0; i--) begin
      if (live_blocks[i].queue == q && mask[live_blocks[i].job]) begin
        acc_held[q] -= 1 << live_blocks[i].acc_class;
        swept_blocks.push_back(live_blocks[i]);
        sweep_deadline.push_back(now + ACC_VECTORS + 4);
        live_blocks.delete(i);
      end
    end
    releasing[q] = 1'b0;
    if (flush) begin
      finish_reset(q, released);
    end
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (mask[j]) begin
        job_aborted[q][j] = 1'b0;
        if (flush) begin
          job_floor_beats[q][j]   = 0;
          job_floor_vectors[q][j] = 0;
        end
      end
    end
  endtask

  // A reset queue stays RESETTING while the arbiter holds it. That must last through the
  // sweep, and end within RESET_TAIL cycles of the sweep's end or of the queue's last beat or
  // slot return, whichever is later. The checker asserts that nothing of the queue is left.
  task automatic finish_reset(input int q, input int released);
    int span;
    int bound;
    @(posedge clk);
    while (abort.holding[q] && now - released < RESET_LIMIT) begin
      @(posedge clk);
    end
    span = now - released;
    bound = ACC_VECTORS + RESET_TAIL;
    if (returned_at[q] + RESET_TAIL - released > bound) begin
      bound = returned_at[q] + RESET_TAIL - released;
    end
    if (abort.holding[q] || span > bound) begin
      fail($sformatf("queue %0d held %0d cycles after its reset's release, bound %0d", q, span,
                     bound));
    end else if (span < ACC_VECTORS) begin
      fail($sformatf("queue %0d let go %0d cycles after its reset's release, before its sweep ended",
                     q, span));
    end
    $display("[%s] cycle %0d: queue %0d reset ends %0d cycles after its release (%0d after its last return)",
             NAME, now, q, span, now - returned_at[q]);
    reset_span_max = (span > reset_span_max) ? span : reset_span_max;
    abort.state[q] <= QSTATE_DISABLED;
    @(posedge clk);
    abort.state[q] <= QSTATE_ACTIVE;
  endtask

  // Fill the whole accumulator with largest blocks to find leaks. Every request is a whole
  // row, so the requests still in the offer registers drain once the blocks come back.
  task automatic leak_check();
    int granted;
    int delay_min;
    int delay_max;
    delay_min = free_delay_min;
    delay_max = free_delay_max;
    free_delay_min = LEAK_HOLD;
    free_delay_max = LEAK_HOLD;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      profile[q].script = 1'b1;
      for (int s = 0; s < STREAMS; s++) begin
        for (int r = 0; r < ACC_VECTORS / 8; r++) begin
          req_t offer;
          offer = '0;
          offer.stream = STREAM_W'(s);
          offer.row = ROW_W'(r);
          offer.first = 1'b1;
          offer.last = 1'b1;
          offer.row_nnz = 1;
          offer.beats = 1;
          offer.bursts = 1;
          offer.acc_class = 3;
          script_list[q].push_back(offer);
        end
      end
    end
    repeat (3000) @(posedge clk);
    granted = live_blocks.size();
    if (granted != ACC_VECTORS / 8) begin
      fail($sformatf(
           "leak check holds %0d eight-vector blocks, expected %0d", granted, ACC_VECTORS / 8));
    end
    $display("[%s] leak check: %0d of %0d eight-vector blocks granted", NAME, granted,
             ACC_VECTORS / 8);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      script_list[q].delete();
    end
    repeat (20) @(posedge clk);
    free_delay_min = delay_min;
    free_delay_max = delay_max;
    foreach (live_blocks[i]) begin
      live_blocks[i].free_time = now + 2 + i;
    end
    drain(4000);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      profile[q].script = 1'b0;
    end
  endtask

  `include "tb_fair_arb_tests.svh"
  `include "tb_fair_arb_order.svh"

  initial begin
    done = 1'b0;
    errors = 0;
    dispatch_at_release = 1'b0;
    log_takes = 1'b0;
    reset_span_max = 0;
    now = 0;
    rst_n = 1'b0;
    cfg.quiesce = 1'b0;
    cfg.resume = '0;
    cfg.queue_reset = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cfg.qcfg[q] = '0;
      cfg.qcfg[q].enable = 1'b1;
      cfg.qcfg[q].weight = 1;
      cfg.qcfg[q].quantum = DEFAULT_QUANTUM;
      cfg.qcfg[q].cap_beats = '1;
      cfg.qcfg[q].cap_slots = '1;
      cfg.qcfg[q].cap_acc = '1;
      cfg.qcfg[q].cap_chunks = '1;
      abort.jobs[q] = '0;
    end
    req.push = '0;
    req.payload_valid = 1'b0;
    for (int i = 0; i < NUM_QUEUES * STREAMS; i++) begin
      req.offer[i] = '0;
    end
    abort.flush = '0;
    abort.release_q = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort.state[q] = QSTATE_ACTIVE;
    end
    free.beat_valid = 1'b0;
    free.slot_valid = 1'b0;
    free.tag_valid = 1'b0;
    free.acc_valid = 1'b0;
    grant.ready = 1'b0;
    job.valid = 1'b0;
    set_defaults();
    clear_models();
    repeat (2) @(posedge clk);
    wait (start === 1'b1);
    run_tests();
    if (selected("waiter_order")) begin
      test_waiter_order();
    end
    $display("[%s] %0d grants, %0d drops, %0d shared blocks, %0d errors", NAME, grants_total,
             drops_total, shared_claims, errors);
    done = 1'b1;
  end

endmodule
