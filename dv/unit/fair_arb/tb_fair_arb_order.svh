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

// Cycle at which a queue's scripted requests have all been taken, or -1
function automatic int served_at(input int q, input int seen);
  return (seen < 0 && !queue_holds(q)) ? now : seen;
endfunction

// Let the output writer free the block at a base
task automatic release_block(input int base);
  foreach (live_blocks[i]) begin
    if (live_blocks[i].base == base) begin
      live_blocks[i].free_time = now;
      $display("[%s] waiter_order: queue %0d frees block %0d", NAME, live_blocks[i].queue, base);
      return;
    end
  end
  fail($sformatf("no live block at %0d to free", base));
endtask

// Shared block held by a queue, or -1
function automatic int shared_block_of(input int q);
  foreach (live_blocks[i]) begin
    if (live_blocks[i].queue == q && live_blocks[i].base < SHARED_VECTORS) begin
      return live_blocks[i].base;
    end
  end
  return -1;
endfunction

// Watch the claim for a while, and check its owner and size
task automatic expect_claim(input int owner, input int acc_class, input string step);
  repeat (ORDER_SETTLE) @(posedge clk);
  if (!u_dut.claim_valid || int'(u_dut.claim_queue) != owner
      || int'(u_dut.claim_class) != acc_class) begin
    fail($sformatf("%s: claim %0d of queue %0d class %0d, expected queue %0d class %0d", step,
                   u_dut.claim_valid, u_dut.claim_queue, u_dut.claim_class, owner, acc_class));
  end else begin
    $display("[%s] waiter_order: %s, queue %0d claims vectors %0d to %0d", NAME, step, owner,
             u_dut.claim_base, int'(u_dut.claim_base) + (1 << acc_class) - 1);
  end
endtask

// An older waiter for eight vectors and a younger one for one vector, both under their
// share, and queue 0 over its share asking for one vector. Space is freed outside the
// claim first, then inside it.
task automatic test_waiter_order();
  int errors_before;
  int filler;
  int older;
  int younger;
  int older_at;
  int younger_at;
  int over_at;
  int blocks;
  int delay_min;
  int delay_max;
  int claimed;
  errors_before = errors;
  begin_test("waiter_order");
  filler = NUM_QUEUES - 1;
  older = 1;
  younger = 2;
  older_at = -1;
  younger_at = -1;
  over_at = -1;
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

  // Queue the eight-vector block, the younger one-vector block and queue 0's one-vector block
  script_list[older].push_back(scripted(1, 1, 1'b1, 1'b1, 3, 1));
  wait_pushed(older);
  expect_claim(older, 3, "older waiter first");
  claimed = int'(u_dut.claim_base);
  script_list[younger].push_back(scripted(1, 1, 1'b1, 1'b1, 0, 1));
  wait_pushed(younger);
  script_list[0].push_back(scripted(0, blocks, 1'b1, 1'b1, 0, 1));
  wait_pushed(0);
  repeat (ORDER_SETTLE) @(posedge clk);
  if (queue_holds(older) + queue_holds(younger) + queue_holds(0) != 3) begin
    fail("a first request was granted while no accumulator space was free");
  end

  // Hold the older waiter by its own vector cap, so it is passed over and the younger claims
  set_queue(older, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 8);
  expect_claim(younger, 0, "older waiter over its cap");
  set_queue(older, 1, DEFAULT_QUANTUM, 16'hffff, 16'hffff, 16'hffff);
  expect_claim(older, 3, "cap restored");
  if (int'(u_dut.claim_base) != claimed) begin
    fail($sformatf("claim moved from %0d to %0d", claimed, u_dut.claim_base));
  end

  // Free four shared vectors outside the claim. The younger waiter is under its share and
  // takes one of them, queue 0 is over its share and must wait.
  release_shared(filler, 2);
  repeat (ORDER_HOLD) begin
    @(posedge clk);
    older_at = served_at(older, older_at);
    younger_at = served_at(younger, younger_at);
    over_at = served_at(0, over_at);
  end
  if (younger_at < 0 || older_at >= 0 || over_at >= 0) begin
    fail($sformatf("after a free outside the claim, served at %0d (older), %0d (younger), %0d (over its share)",
                   older_at, younger_at, over_at));
  end

  // Free the block inside the claim. The older waiter takes the claimed region, and queue 0
  // takes the space left outside once no waiter under its share is left.
  release_block(claimed);
  repeat (ORDER_HOLD) begin
    @(posedge clk);
    older_at = served_at(older, older_at);
    over_at = served_at(0, over_at);
  end
  if (older_at < 0 || shared_block_of(older) != claimed) begin
    fail($sformatf("older waiter served at %0d with block %0d, claim %0d", older_at,
                   shared_block_of(older), claimed));
  end else if (over_at < older_at) begin
    fail($sformatf("queue 0 over its share served at %0d, before the older waiter at %0d",
                   over_at, older_at));
  end else begin
    $display("[%s] waiter_order: younger served at %0d, older at %0d in its claim, queue 0 at %0d",
             NAME, younger_at, older_at, over_at);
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
