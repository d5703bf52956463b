// Fair arbiter waiter order test

localparam int ORDER_STEP_LIMIT = 2000;
localparam int ORDER_SETTLE = 50;
localparam int ORDER_HOLD = 200;

// First-and-last requests of one vector beat, one per stream in turn
task automatic push_blocks(input int q, input int count, input int acc_class);
  for (int i = 0; i < count; i++) begin
    script_list[q].push_back(scripted(i % STREAMS, i, 1'b1, 1'b1, acc_class, 1));
  end
endtask

// Wait until the given number of blocks is live
task automatic wait_blocks(input int count, input string step);
  int waited;
  waited = 0;
  while (live_blocks.size() < count && waited < ORDER_STEP_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (live_blocks.size() != count) begin
    fail($sformatf("%s holds %0d blocks, expected %0d", step, live_blocks.size(), count));
  end
endtask

// Count the shared vectors held by live blocks
function automatic int shared_in_use();
  int total;
  total = 0;
  foreach (live_blocks[i]) begin
    if (live_blocks[i].base < SHARED_VECTORS) begin
      total += 1 << live_blocks[i].acc_class;
    end
  end
  return total;
endfunction

// Let the output writer free one shared block of a queue
task automatic release_shared(input int q, input int acc_class);
  foreach (live_blocks[i]) begin
    if (live_blocks[i].queue == q && live_blocks[i].acc_class == acc_class
        && live_blocks[i].base < SHARED_VECTORS && live_blocks[i].free_time > now) begin
      live_blocks[i].free_time = now;
      $display("[%s] waiter_order: queue %0d frees shared block %0d class %0d", NAME, q,
               live_blocks[i].base, acc_class);
      return;
    end
  end
  fail($sformatf("queue %0d holds no shared block of class %0d to free", q, acc_class));
endtask

// Count the requests of a queue staged but not yet pushed
function automatic int staged_count(input int q);
  int total;
  total = 0;
  for (int s = 0; s < STREAMS; s++) begin
    total += staged[q][s].size();
  end
  return total;
endfunction

// Wait until a queue's scripted requests are all in its offer registers
task automatic wait_pushed(input int q);
  int waited;
  waited = 0;
  while ((script_list[q].size() != 0 || staged_count(
      q
  ) != 0) && waited < ORDER_STEP_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (script_list[q].size() != 0 || staged_count(q) != 0) begin
    fail($sformatf("queue %0d did not push its requests", q));
  end
endtask

// Record the cycle each pushed waiter's request is taken
task automatic watch_waiters(input int cycles, input int older, input int younger,
                             input bit younger_pushed, inout int older_at, inout int younger_at);
  repeat (cycles) begin
    @(posedge clk);
    if (older_at < 0 && !queue_holds(older)) begin
      older_at = now;
    end
    if (younger_pushed && younger_at < 0 && !queue_holds(younger)) begin
      younger_at = now;
    end
  end
endtask

// Two waiters, the younger one's small block fits first
task automatic test_waiter_order();
  int errors_before;
  int filler;
  int older;
  int younger;
  int older_at;
  int younger_at;
  int blocks;
  int delay_min;
  int delay_max;
  errors_before = errors;
  begin_test("waiter_order");
  filler = NUM_QUEUES - 1;
  older = 1;
  younger = 2;
  older_at = -1;
  younger_at = -1;
  delay_min = free_delay_min;
  delay_max = free_delay_max;
  free_delay_min = LEAK_HOLD;
  free_delay_max = LEAK_HOLD;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].script = 1'b1;
  end

  // Fill queue 0's reservation and all shared space but one eight-vector block
  blocks = SHARED_VECTORS / 8;
  push_blocks(0, blocks, 3);
  wait_blocks(blocks, "queue 0 fill");

  // Fill the filler's reservation, then the last eight shared vectors with two halves
  push_blocks(filler, 1, 3);
  blocks++;
  wait_blocks(blocks, "filler reservation");
  push_blocks(filler, 2, 2);
  blocks += 2;
  wait_blocks(blocks, "filler halves");

  // Fill both waiters' reservations
  push_blocks(older, 1, 3);
  push_blocks(younger, 1, 3);
  blocks += 2;
  wait_blocks(blocks, "waiter reservations");
  if (shared_in_use() != SHARED_VECTORS) begin
    fail($sformatf("fill left %0d shared vectors free", SHARED_VECTORS - shared_in_use()));
  end

  // Queue an eight-vector block, then a one-vector block on a younger queue
  script_list[older].push_back(scripted(1, 1, 1'b1, 1'b1, 3, 1));
  wait_pushed(older);
  watch_waiters(ORDER_SETTLE, older, younger, 1'b0, older_at, younger_at);
  script_list[younger].push_back(scripted(1, 1, 1'b1, 1'b1, 0, 1));
  wait_pushed(younger);
  watch_waiters(ORDER_SETTLE, older, younger, 1'b1, older_at, younger_at);
  if (older_at >= 0 || younger_at >= 0) begin
    fail("a first request was granted while no accumulator space was free");
  end
  $display("[%s] waiter_order: queue %0d waits for eight vectors, queue %0d for one", NAME, older,
           younger);

  // Free four shared vectors, which fit only the younger waiter's block
  release_shared(filler, 2);
  watch_waiters(ORDER_HOLD, older, younger, 1'b1, older_at, younger_at);
  if (younger_at >= 0) begin
    fail($sformatf(
         "queue %0d took shared space at cycle %0d ahead of the older waiter, queue %0d",
         younger,
         younger_at,
         older
         ));
  end
  if (older_at >= 0) begin
    fail($sformatf("queue %0d was granted eight vectors with four free", older));
  end

  // Free the other half, the older waiter must come first
  release_shared(filler, 2);
  watch_waiters(ORDER_HOLD, older, younger, 1'b1, older_at, younger_at);
  if (older_at < 0) begin
    fail($sformatf("queue %0d not served after eight shared vectors came back", older));
  end
  release_shared(0, 3);
  watch_waiters(ORDER_HOLD, older, younger, 1'b1, older_at, younger_at);
  if (younger_at < 0) begin
    fail($sformatf("queue %0d not served after more shared space came back", younger));
  end else if (older_at < 0 || younger_at < older_at) begin
    fail($sformatf(
         "queue %0d served at cycle %0d before the older waiter, queue %0d at %0d",
         younger,
         younger_at,
         older,
         older_at
         ));
  end else begin
    $display("[%s] waiter_order: queue %0d served at cycle %0d, queue %0d at %0d", NAME, older,
             older_at, younger, younger_at);
  end

  // Give every block back
  free_delay_min = delay_min;
  free_delay_max = delay_max;
  foreach (live_blocks[i]) begin
    live_blocks[i].free_time = now + 2 + i;
  end
  drain(4000);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    profile[q].script = 1'b0;
  end
  end_test("waiter_order", errors_before);
endtask
