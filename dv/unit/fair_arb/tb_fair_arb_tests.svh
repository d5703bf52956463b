// Fair arbiter test sequences

localparam int RATE_WINDOW = 4000;
localparam real MIN_GRANT_RATE = 0.95;
localparam int FIRST_WAIT_PRESSURE = 50;
localparam int CLAIMS_SERVED_MIN = 3;

// A weight or quantum change reaches the queue's credit within 4 cycles
localparam int CREDIT_LATENCY = 4;
localparam int SETTING_TRIALS = 32;
localparam int SETTING_WATCH = 40;

// Scripted request of a row slice
function automatic req_t scripted(input int stream, input int row, input bit first, input bit last,
                                  input int acc_class, input int beats);
  req_t offer;
  offer = '0;
  offer.stream = STREAM_W'(stream);
  offer.row = ROW_W'(row);
  offer.row_nnz = 2;
  offer.first = first;
  offer.last = last;
  offer.beats = BEATS_W'(beats);
  offer.bursts = 1;
  offer.acc_class = ACC_CLASS_W'(acc_class);
  offer.weight = FP32_ONE;
  return offer;
endfunction

task automatic enable_all(input int count);
  for (int q = 0; q < count; q++) begin
    profile[q].enable = 1'b1;
  end
endtask

task automatic begin_test(input string label);
  set_defaults();
  for (int q = 0; q < NUM_QUEUES; q++) begin
    set_queue(q, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  end
  apply_reset(4);
  $display("[%s] test %s: start", NAME, label);
endtask

task automatic end_test(input string label, input int errors_before);
  string verdict;
  verdict = (errors == errors_before) ? "done" : "FAILED";
  $display("[%s] test %s: %s", NAME, label, verdict);
endtask

// One queue, random traffic
task automatic test_smoke();
  int errors_before;
  longint grants_before;
  errors_before = errors;
  begin_test("smoke");
  grants_before = grants_total;
  profile[0].enable = 1'b1;
  repeat (4000) @(posedge clk);
  drain(40000);
  if (grants_total - grants_before < 100) begin
    fail($sformatf("one queue got only %0d grants", grants_total - grants_before));
  end
  end_test("smoke", errors_before);
endtask

// Reset under traffic, a dispatch in the first cycle after it and the offer taken soon after
task automatic test_reset_in_traffic();
  int errors_before;
  longint grants_before;
  longint released;
  errors_before = errors;
  begin_test("reset_in_traffic");
  enable_all(NUM_QUEUES);
  repeat (1500) @(posedge clk);
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  clear_models();
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].enable = 1'b0;
  end
  profile[0].script = 1'b1;
  script_list[0].push_back(scripted(0, 0, 1'b1, 1'b0, 2, 3));
  script_list[0].push_back(scripted(0, 0, 1'b0, 1'b1, 2, 2));
  jobs[0][0].dispatched = 1'b1;
  jobs[0][0].known = 1'b1;
  jobs[0][0].max_beats = profile[0].beats_max;
  jobs[0][0].max_class = profile[0].class_max;
  job_floor_beats[0][0] = profile[0].beats_max;
  job_floor_vectors[0][0] = 1 << profile[0].class_max;
  grants_before = grants_total;
  dispatch_at_release = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  released = now;
  while (grants_total == grants_before && now - released < 20) begin
    @(posedge clk);
  end
  if (grants_total == grants_before) begin
    fail("offer pushed after the first-cycle dispatch was not taken within 20 cycles");
  end else begin
    $display("[%s] offer after reset taken %0d cycles after release", NAME, now - released);
  end
  repeat (50) @(posedge clk);
  profile[0].script = 1'b0;
  enable_all(NUM_QUEUES);
  repeat (1500) @(posedge clk);
  drain(40000);
  end_test("reset_in_traffic", errors_before);
endtask

// Shares against unequal weights
task automatic test_weighted_shares();
  int errors_before;
  int weights[NUM_QUEUES];
  errors_before = errors;
  begin_test("weighted_shares");
  for (int q = 0; q < NUM_QUEUES; q++) begin
    weights[q] = q + 1;
    set_queue(q, weights[q], DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
    profile[q].nnz_min = 4;
    profile[q].nnz_max = 20;
    profile[q].class_max = 1;
    profile[q].enable = 1'b1;
  end
  repeat (3000) @(posedge clk);
  measure_shares("weighted", 3, 20000, weights, 0.05);
  drain(40000);
  end_test("weighted_shares", errors_before);
endtask

// A small block taken from the top, then a large block asked for
task automatic test_overlap(input int small_queue, input int large_queue);
  int errors_before;
  longint grants_before;
  errors_before = errors;
  begin_test($sformatf("overlap_%0d_%0d", small_queue, large_queue));
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].script = 1'b1;
  end

  // Fill queue 0's reservation and all but the top eight shared vectors
  for (int s = 0; s < STREAMS; s++) begin
    script_list[0].push_back(scripted(s, s, 1'b1, 1'b0, 3, 1));
  end
  script_list[small_queue].push_back(scripted(0, 0, 1'b1, 1'b0, 3, 1));
  script_list[large_queue].push_back(scripted(0, 0, 1'b1, 1'b0, 3, 1));
  repeat (60) @(posedge clk);
  if (live_blocks.size() != 6) begin
    fail($sformatf("fill phase holds %0d blocks, expected 6", live_blocks.size()));
  end

  // Ask for both at once
  grants_before = grants_total;
  script_list[small_queue].push_back(scripted(1, 1, 1'b1, 1'b0, 0, 1));
  script_list[large_queue].push_back(scripted(1, 1, 1'b1, 1'b0, 3, 1));
  repeat (100) @(posedge clk);
  if (grants_total - grants_before != 1
      || held[small_queue][1].size() + held[large_queue][1].size() != 1) begin
    fail($sformatf(
         "overlap phase gave %0d grants and holds %0d requests, expected 1 and 1",
         grants_total - grants_before,
         held[small_queue][1].size() + held[large_queue][1].size()
         ));
  end
  $display("[%s] overlap phase: %0d grant, one request waiting for space", NAME,
           grants_total - grants_before);

  // Free queue 0's rows, then the waiter gets its block
  for (int s = 0; s < STREAMS; s++) begin
    script_list[0].push_back(scripted(s, s, 1'b0, 1'b1, 3, 1));
  end
  repeat (400) @(posedge clk);
  if (script_list[small_queue].size() != 0 || script_list[large_queue].size() != 0) begin
    fail("waiting first request not served after space came back");
  end
  script_list[small_queue].push_back(scripted(0, 0, 1'b0, 1'b1, 3, 1));
  script_list[small_queue].push_back(scripted(1, 1, 1'b0, 1'b1, 0, 1));
  script_list[large_queue].push_back(scripted(0, 0, 1'b0, 1'b1, 3, 1));
  script_list[large_queue].push_back(scripted(1, 1, 1'b0, 1'b1, 3, 1));
  repeat (100) @(posedge clk);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].script = 1'b0;
  end
  drain(40000);
  end_test($sformatf("overlap_%0d_%0d", small_queue, large_queue), errors_before);
endtask

// Waiters under pressure for large blocks, each claim's wait against the interface's bound
task automatic test_waiters();
  int errors_before;
  longint shared_before;
  errors_before = errors;
  begin_test("waiters");
  shared_before  = shared_claims;
  first_wait_max = 0;
  claims_made = 0;
  claims_served = 0;
  claim_wait_max = 0;
  claim_ratio_max = 0.0;
  claim_limit_max = 0;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].nnz_min = 10;
    profile[q].nnz_max = 60;
    profile[q].class_max = 3;
    profile[q].empty_pct = 2;
    profile[q].enable = 1'b1;
  end
  free_delay_max = 300;

  // Sixteen queues share the port, so their rows turn over slowly. Shorter rows and blocks
  // held longer by the output writer run the shared space out as often as at the reduced size.
  if (NUM_QUEUES >= 16) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      profile[q].nnz_min = 4;
      profile[q].nnz_max = 20;
    end
    free_delay_min = 200;
    free_delay_max = 1000;
  end

  // Four queues turn over their blocks faster, but claims there often last thousands of cycles
  repeat ((NUM_QUEUES >= 16) ? 20000 : 40000) @(posedge clk);
  drain(40000);
  $display("[%s] waiters: %0d shared blocks, longest wait of a first request %0d cycles", NAME,
           shared_claims - shared_before, first_wait_max);
  $display(
      "[%s] waiters: %0d claims, %0d served, longest wait from a claim %0d cycles, highest wait over bound %.4f (bound %0d)",
      NAME, claims_made, claims_served, claim_wait_max, claim_ratio_max, claim_limit_max);
  if (first_wait_max < FIRST_WAIT_PRESSURE || shared_claims - shared_before < 20) begin
    fail("waiter test did not run out of accumulator space");
  end
  if (claims_served < CLAIMS_SERVED_MIN) begin
    fail($sformatf("only %0d claims ended in a grant, so the bound was hardly checked",
                   claims_served));
  end
  end_test("waiters", errors_before);
endtask

// Random caps, rewritten in mid-stream, down to zero
task automatic test_caps();
  int errors_before;
  longint grants_before;
  errors_before = errors;
  begin_test("caps");
  enable_all(NUM_QUEUES);
  for (int round = 0; round < 10; round++) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int low;
      low = chance(30) ? 0 : 1;
      set_queue(q, 1 + q % 2, DEFAULT_QUANTUM, low * urange(0, 40), low * urange(0, 40),
                low * urange(0, 24));
    end
    grants_before = grants_total;
    repeat (2000) @(posedge clk);
    if (grants_total == grants_before) begin
      fail($sformatf("no grant in cap round %0d", round));
    end
  end
  $display("[%s] caps: ten rounds of cap writes", NAME);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    set_queue(q, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  end
  drain(40000);
  end_test("caps", errors_before);
endtask

// Every cap at zero from the start, so only the largest-request floor applies
task automatic test_min_caps();
  int errors_before;
  longint grants_before;
  errors_before = errors;
  begin_test("min_caps");
  for (int q = 0; q < NUM_QUEUES; q++) begin
    set_queue(q, 1, DEFAULT_QUANTUM, 0, 0, 0);
  end
  enable_all(NUM_QUEUES);
  grants_before = grants_total;
  repeat (6000) @(posedge clk);
  drain(40000);
  if (grants_total - grants_before < 200) begin
    fail($sformatf("zero caps allowed only %0d grants", grants_total - grants_before));
  end
  $display("[%s] min_caps: %0d grants with every cap at zero", NAME, grants_total - grants_before);
  end_test("min_caps", errors_before);
endtask

// A queue cut to weight 1 while its rows hold and wait for blocks goes on at that weight, and
// so does a queue whose ENABLE is cleared. Neither setting pauses a queue here.
task automatic test_weight_cut();
  int errors_before;
  int weights[NUM_QUEUES];
  int waited;
  int firsts;
  errors_before = errors;
  begin_test("weight_cut");
  for (int q = 0; q < NUM_QUEUES; q++) begin
    weights[q] = 4;
    set_queue(q, weights[q], DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
    profile[q].nnz_min = 4;
    profile[q].nnz_max = 20;
    profile[q].class_max = 3;
    profile[q].enable = 1'b1;
  end
  waited = 0;
  while ((u_dut.shared_held[1] == '0 || !u_dut.waiting[1]) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  $display("[%s] weight_cut: queue 1 holds %0d shared vectors and %s at the cut", NAME,
           u_dut.shared_held[1], u_dut.waiting[1] ? "waits for a block" : "does not wait");
  if (!u_dut.waiting[1]) begin
    fail("queue 1 never waited for a block while it held shared space");
  end

  // Cut queue 1 to weight 1 and clear its ENABLE
  weights[1] = 1;
  set_queue(1, weights[1], DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  cfg.qcfg[1].enable <= 1'b0;
  repeat (3000) @(posedge clk);
  take_log.delete();
  log_takes = 1'b1;
  measure_shares("weight_cut", 3, 20000, weights, 0.05);
  log_takes = 1'b0;
  firsts = 0;
  foreach (take_log[i]) begin
    if (take_log[i].queue == 1 && take_log[i].first) begin
      firsts++;
    end
  end
  $display("[%s] weight_cut: queue 1 started %0d row slices at weight 1 with ENABLE clear", NAME,
           firsts);
  if (firsts == 0) begin
    fail("queue 1 started no row slice after its cut");
  end
  cfg.qcfg[1].enable <= 1'b1;
  drain(40000);
  end_test("weight_cut", errors_before);
endtask

// Move one queue at a time between the lowest setting (weight and quantum 1) and a higher one,
// at random phases. The new credit must be in force within CREDIT_LATENCY cycles of the
// change.
task automatic test_weight_latency();
  int errors_before;
  int delay_min;
  int delay_max;
  errors_before = errors;
  begin_test("weight_latency");
  grant_ready_pct = 100;
  slot_stall_pct = 0;
  latency_min = 8;
  latency_max = 24;
  free_delay_min = 2;
  free_delay_max = 10;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].beats_max = 4;
    profile[q].empty_pct = 0;
    profile[q].nnz_min = 20;
    profile[q].nnz_max = 60;
    profile[q].class_max = 0;
    profile[q].enable = 1'b1;
    set_queue(q, 1, 1, 16'hffff, 16'hffff, 16'hffff);
  end
  repeat (200) @(posedge clk);
  delay_min = SETTING_WATCH;
  delay_max = 0;

  for (int trial = 0; trial < 2 * SETTING_TRIALS; trial++) begin
    int q;
    int weight;
    int quantum;
    int delay;
    q = urange(0, NUM_QUEUES - 1);
    if (cfg.qcfg[q].weight == 1 && cfg.qcfg[q].quantum == 1) begin
      weight  = urange(1, 4);
      quantum = urange(2, 8);
    end else begin
      weight  = 1;
      quantum = 1;
    end
    repeat (urange(0, 2 * NUM_QUEUES + 8)) @(posedge clk);
    set_queue(q, weight, quantum, 16'hffff, 16'hffff, 16'hffff);
    repeat (2) @(posedge clk);
    while (int'(u_dut.credit[q]) != weight * quantum && now - setting_seen_at[q] < SETTING_WATCH)
    begin
      @(posedge clk);
    end
    delay = now - setting_seen_at[q];
    if (delay > CREDIT_LATENCY) begin
      fail($sformatf("queue %0d credit %0d reached %0d only %0d cycles after the change, bound %0d",
                     q, u_dut.credit[q], weight * quantum, delay, CREDIT_LATENCY));
    end
    delay_min = (delay < delay_min) ? delay : delay_min;
    delay_max = (delay > delay_max) ? delay : delay_max;
    repeat (urange(0, 40)) @(posedge clk);
  end
  $display("[%s] weight_latency: %0d changes, credit in force %0d to %0d cycles after the change (bound %0d)",
           NAME, 2 * SETTING_TRIALS, delay_min, delay_max, CREDIT_LATENCY);

  for (int q = 0; q < NUM_QUEUES; q++) begin
    set_queue(q, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  end
  drain(40000);
  end_test("weight_latency", errors_before);
endtask

// Aborts and queue resets under traffic
task automatic test_abort();
  int errors_before;
  errors_before = errors;
  begin_test("abort");
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].nnz_max = 30;
    profile[q].enable  = 1'b1;
  end
  for (int round = 0; round < 16; round++) begin
    int q;
    int mode;
    string kind;
    logic [JOB_SLOTS-1:0] mask;
    repeat (urange(300, 1500)) @(posedge clk);
    q = urange(0, NUM_QUEUES - 1);
    mode = urange(0, 2);
    mask = (mode == 0) ? JOB_SLOTS'(1) << current_job[q] : '1;
    kind = (mode == 2) ? "queue reset" : ((mode == 0) ? "current job" : "both jobs");
    $display("[%s] abort round %0d: queue %0d, %s", NAME, round, q, kind);
    abort_queue(q, mask, mode == 2);
  end
  repeat (1000) @(posedge clk);
  $display("[%s] abort: longest queue reset %0d cycles from its release", NAME, reset_span_max);
  drain(40000);
  leak_check();
  end_test("abort", errors_before);
endtask

// Repeated aborts of one queue under a low slot cap, with its slots held in the ring long
// after each abort. The slot count must come back only as the slots are released.
task automatic test_abort_slot_cap();
  int errors_before;
  int q;
  int cap;
  int held_rounds;
  errors_before = errors;
  begin_test("abort_slot_cap");
  q = 1;
  cap = 12;
  latency_min = 150;
  latency_max = 400;
  slot_stall_pct = 20;
  for (int p = 0; p < NUM_QUEUES; p++) begin
    profile[p].nnz_max = 30;
    profile[p].enable  = 1'b1;
  end
  profile[q].beats_min = 2;
  profile[q].beats_max = 4;
  set_queue(q, 1, DEFAULT_QUANTUM, 16'hffff, cap, 16'hffff);
  held_rounds = 0;
  for (int round = 0; round < 8; round++) begin
    logic [JOB_SLOTS-1:0] mask;
    repeat (urange(150, 400)) @(posedge clk);
    mask = (round % 2 == 0) ? JOB_SLOTS'(1) << current_job[q] : '1;
    $display("[%s] abort_slot_cap round %0d: queue %0d holds %0d slots at the abort", NAME, round,
             q, slots_held[q]);
    if (slots_held[q] > 0) begin
      held_rounds++;
    end
    abort_queue(q, mask, 1'b0);
  end
  repeat (1000) @(posedge clk);
  $display(
      "[%s] abort_slot_cap: queue %0d held at most %0d slots, cap %0d, %0d of 8 aborts with slots held",
      NAME, q, slots_peak[q], cap, held_rounds);
  if (held_rounds < 4) begin
    fail($sformatf("only %0d of 8 aborts found slots held in the ring", held_rounds));
  end
  if (slots_peak[q] > cap) begin
    fail($sformatf("queue %0d held %0d slots against a cap of %0d", q, slots_peak[q], cap));
  end
  // Latencies of up to 400 cycles and a slow ring head leave long jobs to finish
  drain(150000);
  end_test("abort_slot_cap", errors_before);
endtask

// Equal weights, one queue of 17-beat requests, the rest of 1-beat requests
task automatic test_shares_mixed();
  int errors_before;
  int weights[NUM_QUEUES];
  errors_before = errors;
  begin_test("shares_mixed");
  latency_min = 100;
  latency_max = 250;
  grant_ready_pct = 95;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    weights[q] = 1;
    profile[q].beats_min = (q == 0) ? 17 : 1;
    profile[q].beats_max = (q == 0) ? 17 : 1;
    profile[q].nnz_min = 8;
    profile[q].nnz_max = 40;
    profile[q].empty_pct = 0;
    profile[q].class_max = 2;
    profile[q].enable = 1'b1;
  end
  repeat (5000) @(posedge clk);
  measure_shares("mixed", 3, 20000, weights, 0.05);
  drain(40000);
  end_test("shares_mixed", errors_before);
endtask

// Small queues whose next offer is often a cycle late, tag bound as at the top level
task automatic test_shares_late();
  int errors_before;
  int weights[NUM_QUEUES];
  errors_before = errors;
  begin_test("shares_late");
  latency_min = 192;
  latency_max = 384;
  grant_ready_pct = 95;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    weights[q] = 1;
    profile[q].beats_min = (q == 0) ? 16 : 2;
    profile[q].beats_max = (q == 0) ? 16 : 2;
    profile[q].nnz_min = 8;
    profile[q].nnz_max = 16;
    profile[q].empty_pct = 0;
    profile[q].class_max = (q == 0) ? 3 : 0;
    profile[q].gap_pct = (q == 0) ? 0 : 30;
    profile[q].enable = 1'b1;
  end
  repeat (5000) @(posedge clk);
  measure_shares("late", 3, 20000, weights, 0.05);
  drain(40000);
  end_test("shares_late", errors_before);
endtask

// One queue of one-beat requests alone, then fifteen of them with one of 17 beats, with
// tags and slots to spare. The return model passes one beat a cycle, which bounds the
// second part below one grant a cycle.
task automatic test_grant_rate();
  int errors_before;
  int weights[NUM_QUEUES];
  longint cycles_before;
  longint grants_before;
  real rate;
  errors_before = errors;
  begin_test("grant_rate");
  latency_min = 10;
  latency_max = 30;
  grant_ready_pct = 100;
  slot_stall_pct = 0;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    weights[q] = 1;
    profile[q].beats_min = 1;
    profile[q].beats_max = 1;
    profile[q].nnz_min = 20;
    profile[q].nnz_max = 60;
    profile[q].empty_pct = 0;
    profile[q].class_max = 0;
  end
  profile[0].enable = 1'b1;
  repeat (500) @(posedge clk);
  cycles_before = now;
  grants_before = grant_cycles;
  repeat (RATE_WINDOW) @(posedge clk);
  rate = real'(grant_cycles - grants_before) / real'(now - cycles_before);
  $display("[%s] grant_rate: one queue of one-beat requests, %.3f grants per cycle", NAME, rate);
  if (rate < MIN_GRANT_RATE) begin
    fail($sformatf(
         "one queue reached %.3f grants per cycle, expected at least %.2f", rate, MIN_GRANT_RATE));
  end
  drain(40000);

  profile[0].beats_min = 17;
  profile[0].beats_max = 17;
  profile[0].class_max = 3;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].enable = 1'b1;
  end
  repeat (2000) @(posedge clk);
  cycles_before = now;
  grants_before = grant_cycles;
  measure_shares("rate_mixed", 3, 20000, weights, 0.05);
  rate = real'(grant_cycles - grants_before) / real'(now - cycles_before);
  $display("[%s] grant_rate: sixteen queues, %.3f grants per cycle", NAME, rate);
  drain(40000);
  end_test("grant_rate", errors_before);
endtask

// Jobs of 6-beat requests run to their end in both job slots, CAP_BEATS is written 2, and one
// job of 2-beat requests follows. The finished jobs must no longer hold the cap up.
task automatic test_finished_floor();
  int errors_before;
  int peak;
  longint grants_before;
  errors_before = errors;
  begin_test("finished_floor");
  latency_min = 20;
  latency_max = 200;
  profile[0].beats_min = 6;
  profile[0].beats_max = 6;
  profile[0].nnz_min = 4;
  profile[0].nnz_max = 4;
  profile[0].empty_pct = 0;
  profile[0].rows_min = 4;
  profile[0].rows_max = 4;
  profile[0].slices_max = 1;
  profile[0].enable = 1'b1;
  repeat (300) @(posedge clk);
  drain(40000);
  repeat (50) @(posedge clk);

  // The slots of the finished jobs set no floor from here on
  for (int j = 0; j < JOB_SLOTS; j++) begin
    job_floor_beats[0][j] = 0;
  end
  set_queue(0, 1, DEFAULT_QUANTUM, 2, 16'hffff, 16'hffff);
  profile[0].beats_min = 2;
  profile[0].beats_max = 2;
  profile[0].nnz_min = 20;
  profile[0].nnz_max = 20;
  dispatch_budget[0] = 1;
  profile[0].enable = 1'b1;
  grants_before = grants_total;
  peak = 0;
  repeat (4000) begin
    @(posedge clk);
    if (beats_out[0] > peak) begin
      peak = beats_out[0];
    end
  end
  $display("[%s] finished_floor: %0d grants under CAP_BEATS 2, at most %0d beats outstanding",
           NAME, grants_total - grants_before, peak);
  if (peak > 2) begin
    fail($sformatf("queue 0 held %0d beats outstanding under CAP_BEATS 2", peak));
  end
  if (grants_total == grants_before) begin
    fail("no grant under CAP_BEATS 2");
  end
  set_queue(0, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  drain(40000);
  end_test("finished_floor", errors_before);
endtask

// A job of 6-beat requests runs under CAP_BEATS 2 while a job of 2-beat requests waits in the
// other slot. Once the first job's requests are all granted and its beats are back, the waiting
// job runs on, and the finished job must no longer hold the cap up although its queue still
// has requests to come.
task automatic test_floor_next_job();
  int errors_before;
  int first;
  int peak;
  longint grants_before;
  errors_before = errors;
  begin_test("floor_next_job");
  latency_min = 20;
  latency_max = 200;
  set_queue(0, 1, DEFAULT_QUANTUM, 2, 16'hffff, 16'hffff);
  profile[0].beats_min = 6;
  profile[0].beats_max = 6;
  profile[0].nnz_min = 4;
  profile[0].nnz_max = 4;
  profile[0].empty_pct = 0;
  profile[0].rows_min = 4;
  profile[0].rows_max = 4;
  profile[0].slices_max = 1;
  dispatch_budget[0] = 1;
  profile[0].enable = 1'b1;

  // Start the first job, then dispatch the second with 2-beat requests
  first = -1;
  while (first < 0) begin
    @(posedge clk);
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (jobs[0][j].current) begin
        first = j;
      end
    end
  end
  profile[0].beats_min = 2;
  profile[0].beats_max = 2;
  profile[0].nnz_min = 40;
  profile[0].nnz_max = 40;
  dispatch_budget[0] = 1;

  // Wait for the first job's last take and for its beats to come back
  while (!jobs[0][first].pushed_all || job_out[0][first] != 0) begin
    @(posedge clk);
  end
  $display("[%s] floor_next_job: last request of the 6-beat job taken at cycle %0d", NAME, now);
  repeat (latency_max + free_delay_max + 64) @(posedge clk);

  grants_before = grants_total;
  peak = 0;
  repeat (3000) begin
    @(posedge clk);
    if (beats_out[0] > peak) begin
      peak = beats_out[0];
    end
  end
  $display("[%s] floor_next_job: %0d grants of the 2-beat job, at most %0d beats outstanding",
           NAME, grants_total - grants_before, peak);
  if (peak > 2) begin
    fail($sformatf("queue 0 held %0d beats outstanding under CAP_BEATS 2 after the 6-beat job",
                   peak));
  end
  if (grants_total == grants_before) begin
    fail("no grant of the 2-beat job under CAP_BEATS 2");
  end
  set_queue(0, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  drain(40000);
  end_test("floor_next_job", errors_before);
endtask

// Queues 0 and 1 at weights 1 and 4 have work but nothing ready for 600 cycles, then both
// offer one-beat requests. A queue with work gains no credit while no queue has a ready
// request, so the grants that follow come in rounds of the credits, 8 and 32 beats. Credit
// gained in the idle cycles would let queue 0 take its whole deficit limit in one turn.
task automatic test_idle_credit();
  int errors_before;
  int taken_first[NUM_QUEUES];
  int window;
  errors_before = errors;
  begin_test("idle_credit");
  set_queue(0, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  set_queue(1, 4, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  for (int q = 0; q < 2; q++) begin
    profile[q].script = 1'b1;
    profile[q].beats_max = 1;
  end
  repeat (600) @(posedge clk);
  for (int q = 0; q < 2; q++) begin
    if (u_dut.deficit[q] != '0) begin
      fail($sformatf("queue %0d gained a deficit of %0d with no request ready anywhere", q,
                     u_dut.deficit[q]));
    end
  end

  // One row slice of 40 one-beat requests on every stream of both queues
  for (int n = 0; n < 40; n++) begin
    for (int s = 0; s < STREAMS; s++) begin
      for (int q = 0; q < 2; q++) begin
        script_list[q].push_back(scripted(s, s, n == 0, n == 39, 0, 1));
      end
    end
  end
  window = credit_of(0) + credit_of(1) + largest_of(0) + largest_of(1);
  taken_first = '{default: 0};
  take_log.delete();
  log_takes = 1'b1;
  while (take_log.size() < window) begin
    @(posedge clk);
  end
  log_takes = 1'b0;
  for (int i = 0; i < window; i++) begin
    taken_first[take_log[i].queue]++;
  end
  $display("[%s] idle_credit: queue 0 took %0d and queue 1 %0d of the first %0d grants", NAME,
           taken_first[0], taken_first[1], window);
  if (taken_first[0] > (window + 4) / 5 + credit_of(0)) begin
    fail($sformatf("queue 0 took %0d of the first %0d grants at weight 1 beside weight 4",
                   taken_first[0], window));
  end

  // Let the scripted slices end before the streams take new rows
  repeat (2000) begin
    if (script_list[0].size() == 0 && script_list[1].size() == 0 && !queue_holds(0)
        && !queue_holds(1)) begin
      break;
    end
    @(posedge clk);
  end
  for (int q = 0; q < 2; q++) begin
    profile[q].script = 1'b0;
  end
  drain(40000);
  end_test("idle_credit", errors_before);
endtask

// A plusarg fair_arb_test=NAME runs one test only
function automatic bit selected(input string label);
  string only;
  if (!$value$plusargs("fair_arb_test=%s", only)) begin
    return 1'b1;
  end
  return only == label;
endfunction

task automatic run_tests();
  if (NUM_QUEUES >= 16) begin
    if (selected("grant_rate")) begin
      test_grant_rate();
    end
    if (selected("shares_mixed")) begin
      test_shares_mixed();
    end
    if (selected("shares_late")) begin
      test_shares_late();
    end
    if (selected("abort_full")) begin
      test_abort();
    end
    if (selected("weight_latency")) begin
      test_weight_latency();
    end
    if (selected("waiters")) begin
      test_waiters();
    end
  end else begin
    if (selected("smoke")) begin
      test_smoke();
    end
    if (selected("reset_in_traffic")) begin
      test_reset_in_traffic();
    end
    if (selected("weighted_shares")) begin
      test_weighted_shares();
    end
    if (selected("overlap")) begin
      test_overlap(1, 2);
      test_overlap(2, 1);
    end
    if (selected("waiters")) begin
      test_waiters();
    end
    if (selected("caps")) begin
      test_caps();
    end
    if (selected("min_caps")) begin
      test_min_caps();
    end
    if (selected("weight_cut")) begin
      test_weight_cut();
    end
    if (selected("weight_latency")) begin
      test_weight_latency();
    end
    if (selected("abort")) begin
      test_abort();
    end
    if (selected("abort_slot_cap")) begin
      test_abort_slot_cap();
    end
    if (selected("finished_floor")) begin
      test_finished_floor();
    end
    if (selected("floor_next_job")) begin
      test_floor_next_job();
    end
    if (selected("idle_credit")) begin
      test_idle_credit();
    end
  end
endtask
