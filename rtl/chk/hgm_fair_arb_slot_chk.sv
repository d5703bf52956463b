// Fair arbiter slot share checker

module hgm_fair_arb_slot_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int RB_SLOTS = 512,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int SLOT_COUNT_W = $clog2(RB_SLOTS) + 1,
    localparam int FRACTION_BITS = 3,
    localparam int SHARE_W = SLOT_COUNT_W + FRACTION_BITS
) (
    input logic clk,
    input logic rst_n,

    input logic [WEIGHT_W-1:0] weight[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] work,
    input logic [BEATS_W-1:0] largest[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] waiting,

    input logic                  commit,
    input logic [QUEUE_BITS-1:0] commit_queue,
    input logic [   BEATS_W-1:0] commit_beats,
    input logic                  free_slot_valid,
    input logic [   QUEUE_W-1:0] free_slot_queue,

    input logic [     SHARE_W-1:0] share     [NUM_QUEUES],
    input logic [SLOT_COUNT_W:0] slot_limit[NUM_QUEUES]
);

  // A share settles within SHARE_W visits of its queue once the weight sum is steady, and
  // the weight sum trails the work by two cycles
  localparam int SETTLE = (SHARE_W + 1) * NUM_QUEUES + 8;

  // The limit reaches the grant through the active flag, the limit and the cap registers and
  // the room register
  localparam int SHORT_DEPTH = 6;
  localparam int AGE_MAX = 1 << 20;

  int held[NUM_QUEUES];
  int in_use;
  int exact[NUM_QUEUES];
  int limit[NUM_QUEUES];
  int steady_for;
  int largest_steady[NUM_QUEUES];
  int largest_age[NUM_QUEUES];
  logic [SHORT_DEPTH-1:0] short_seen;
  logic [SHORT_DEPTH-1:0] open_seen;
  logic [SHORT_DEPTH-1:0] waiter_seen;
  logic [SHORT_DEPTH-1:0] idle_seen;
  logic [SHORT_DEPTH-1:0] within_seen;
  logic [SHORT_DEPTH-1:0] over_seen;
  logic floors_within;
  logic [WEIGHT_W-1:0] weight_before[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] work_before;
  logic [BEATS_W-1:0] largest_before[NUM_QUEUES];
  logic changed;
  logic settled;
  logic short_sure;
  logic open_sure;
  int releases[NUM_QUEUES];

  // Slots held per queue from grants and releases
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int delta;
      delta = (commit && int'(commit_queue) == q) ? int'(commit_beats) : 0;
      delta -= (free_slot_valid && int'(free_slot_queue) == q) ? 1 : 0;
      held[q] <= rst_n ? held[q] + delta : 0;
    end
  end

  // Exact share with its fraction bits, counting a queue without work in, and the limit
  always_comb begin
    int weight_total;
    weight_total = 0;
    in_use = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weight_total += work[q] ? int'(weight[q]) : 0;
      in_use += held[q];
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int total;
      int middle;
      total = work[q] ? weight_total : weight_total + int'(weight[q]);
      exact[q] = (total == 0) ? RB_SLOTS << FRACTION_BITS
          : (RB_SLOTS << FRACTION_BITS) * int'(weight[q]) / total;
      middle = (exact[q] + (int'(largest[q]) << (FRACTION_BITS - 1))) >> FRACTION_BITS;
      limit[q] = (middle > int'(largest[q])) ? middle : int'(largest[q]);
    end
  end

  // Age the weights and the work, and the largest request of each queue
  always_comb begin
    changed = work != work_before;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      changed |= weight[q] != weight_before[q];
    end
  end

  // Count the cycles the largest request has stayed, 0 in the cycle it changes
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      largest_age[q] = (largest[q] != largest_before[q]) ? 0 : largest_steady[q];
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      largest_steady[q] <= !rst_n ? 0 : (largest_age[q] < AGE_MAX) ? largest_age[q] + 1
          : largest_age[q];
    end
    steady_for <= (!rst_n || changed) ? 0 : (steady_for < AGE_MAX) ? steady_for + 1 : steady_for;
    weight_before <= weight;
    work_before <= work;
    largest_before <= largest;
  end

  // Shares of every queue with work cover 1.75 of its largest requests
  always_comb begin
    floors_within = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      floors_within &= !work[q] || int'(share[q]) >= int'(largest[q]) * 14;
    end
  end

  // Short in every one of the last cycles by the count here, which sees releases a cycle
  // before the arbiter does, or open by a margin of that release. The limit acts only while
  // a queue also waits for an accumulator block and every share covers its floor.
  always_ff @(posedge clk) begin
    short_seen <= rst_n ? {short_seen[SHORT_DEPTH-2:0], in_use > RB_SLOTS - RB_SLOTS / 4} : '0;
    open_seen <= rst_n ? {open_seen[SHORT_DEPTH-2:0], in_use < RB_SLOTS - RB_SLOTS / 4 - 1} : '0;
    waiter_seen <= rst_n ? {waiter_seen[SHORT_DEPTH-2:0], waiting != '0} : '0;
    idle_seen <= rst_n ? {idle_seen[SHORT_DEPTH-2:0], waiting == '0} : '0;
    within_seen <= rst_n ? {within_seen[SHORT_DEPTH-2:0], floors_within} : '0;
    over_seen <= rst_n ? {over_seen[SHORT_DEPTH-2:0], !floors_within} : '0;
  end

  assign settled = steady_for > SETTLE && !changed;
  assign short_sure = short_seen == '1 && waiter_seen == '1 && within_seen == '1;
  assign open_sure = open_seen == '1 || idle_seen == '1 || over_seen == '1;

  // Slot releases while a queue waits on its slot share for its largest request, ended by a
  // grant to it
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n || !(settled && short_sure && work[q] && held[q] + int'(largest[q]) > limit[q])
          || (commit && int'(commit_queue) == q)) begin
        releases[q] <= 0;
      end else begin
        releases[q] <= releases[q] + int'(free_slot_valid);
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    // The share is RB_SLOTS x weight / weight sum, rounded down to its fraction bits
    a_share_exact :
    assert property (@(posedge clk) disable iff (!rst_n) settled |-> int'(share[q]) == exact[q]);

    // The limit holds while slots are short and a queue waits, and lifts otherwise
    a_limit_short :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && short_sure && largest_age[q] > 2 |-> int'(slot_limit[q]) == limit[q]);
    a_limit_open :
    assert property (@(posedge clk) disable iff (!rst_n) open_sure |-> slot_limit[q] == '1);

    // Hold of a queue granted while the limit acts
    a_hold_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit && int'(commit_queue) == q && commit_beats != '0 && settled && short_sure
            && largest_age[q] > SHORT_DEPTH
        |-> held[q] + int'(commit_beats) <= limit[q]);

    // The limit is never below the largest request, and release is in ring order, so a queue
    // held by its slot share holds no slot once every slot in use has been released, and then
    // waits only for the deficit round robin's bounded wait
    a_limit_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) releases[q] <= RB_SLOTS);
  end

endmodule

bind hgm_fair_arb hgm_fair_arb_slot_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .RB_SLOTS  (RB_SLOTS)
) u_fair_arb_slot_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .weight         (weight),
    .work           (work),
    .largest        (beats_floor),
    .waiting        (waiting),
    .commit         (commit),
    .commit_queue   (commit_queue),
    .commit_beats   (commit_beats),
    .free_slot_valid(free.slot_valid),
    .free_slot_queue(free.slot_queue),
    .share          (u_share.u_slot_share.share),
    .slot_limit     (slot_limit)
);
