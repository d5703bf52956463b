// Fair arbiter slot share checker

module hgm_fair_arb_slot_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int RB_SLOTS = 512,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int SLOT_COUNT_W = $clog2(RB_SLOTS) + 1,
    localparam int FRACTION_BITS = 3,
    localparam int SHARE_W = SLOT_COUNT_W + FRACTION_BITS,
    localparam int ROOM_W = 6,
    localparam int ROOMS = 2
) (
    input logic clk,
    input logic rst_n,

    input queue_cfg_t qcfg[NUM_QUEUES],
    input logic [WEIGHT_W-1:0] weight[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] work,
    input logic [BEATS_W-1:0] largest[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] waiting,

    input logic                  commit,
    input logic [QUEUE_BITS-1:0] commit_queue,
    input logic [   BEATS_W-1:0] commit_beats,
    input logic                  free_beat_valid,
    input logic [   QUEUE_W-1:0] free_beat_queue,
    input logic                  free_slot_valid,
    input logic [   QUEUE_W-1:0] free_slot_queue,

    // Heads and the gather room of each queue, which holds the smaller of the beats and the
    // slots room
    input logic [STREAMS-1:0] head_valid[NUM_QUEUES],
    input logic [STREAMS-1:0] head_dead[NUM_QUEUES],
    input logic [BEATS_W-1:0] head_beats[NUM_QUEUES][STREAMS],
    input logic [ROOM_W-1:0] room[NUM_QUEUES][ROOMS],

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

  // The gather room follows a cap or floor change through the cap and room registers, and a
  // floor change through the limit one cycle later
  localparam int ROOM_LAG = 3;
  localparam int ROOM_GATHER = 0;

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
  int beats_out[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] slot_back;
  logic [NUM_QUEUES-1:0] beat_back;
  int slot_cap[NUM_QUEUES];
  int beat_cap[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] room_short;
  logic [NUM_QUEUES-1:0] model_fits;
  int refused_for[NUM_QUEUES];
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

  // Beats in flight per queue, counted as the arbiter's beats cap counts them
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int delta;
      delta = (commit && int'(commit_queue) == q) ? int'(commit_beats) : 0;
      delta -= (free_beat_valid && int'(free_beat_queue) == q) ? 1 : 0;
      beats_out[q] <= rst_n ? beats_out[q] + delta : 0;
    end
  end

  // The arbiter registers every return before its counts, so its rooms see a return a cycle
  // later than the counts here
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      slot_back[q] <= rst_n && free_slot_valid && int'(free_slot_queue) == q;
      beat_back[q] <= rst_n && free_beat_valid && int'(free_beat_queue) == q;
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

  // Shares of every queue with work cover two of its largest requests
  always_comb begin
    floors_within = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      floors_within &= !work[q] || int'(share[q]) >= int'(largest[q]) << (FRACTION_BITS + 1);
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

  // Lowest caps the arbiter may apply. The slot limit counts while it may act, with the exact
  // share once that has settled. Before that the limit is only known to be at least the floor.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int ceiling;
      ceiling = open_sure ? int'(qcfg[q].cap_slots)
          : settled ? ((int'(qcfg[q].cap_slots) < limit[q]) ? int'(qcfg[q].cap_slots) : limit[q])
          : 0;
      slot_cap[q] = (ceiling > int'(largest[q])) ? ceiling : int'(largest[q]);
      beat_cap[q] = (int'(qcfg[q].cap_beats) > int'(largest[q])) ? int'(qcfg[q].cap_beats)
          : int'(largest[q]);
    end
  end

  // Live heads refused by the gather room, and whether the checker's counts and caps take them
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      room_short[q] = 1'b0;
      model_fits[q] = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (head_valid[q][s] && !head_dead[q][s]
            && int'(head_beats[q][s]) > int'(room[q][ROOM_GATHER])) begin
          room_short[q] = 1'b1;
          model_fits[q] |= held[q] + int'(slot_back[q]) + int'(head_beats[q][s]) <= slot_cap[q]
              && beats_out[q] + int'(beat_back[q]) + int'(head_beats[q][s]) <= beat_cap[q];
        end
      end
    end
  end

  // Count the cycles a head fits by the checker but not by the room, and the slot releases
  // while a head is refused by the room, both ended by a grant to the queue
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic granted;
      granted = commit && int'(commit_queue) == q;
      if (!rst_n || !room_short[q] || !model_fits[q] || granted) begin
        refused_for[q] <= 0;
      end else begin
        refused_for[q] <= refused_for[q] + 1;
      end
      if (!rst_n || !room_short[q] || granted) begin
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

    // A head that fits the caps by the checker's own counts, settings and share is refused by
    // the room for no more than the ROOM_LAG cycles the room takes to follow
    a_room_follows_caps :
    assert property (@(posedge clk) disable iff (!rst_n) refused_for[q] <= ROOM_LAG);

    // Slots are released in ring order and the floor covers the largest request, so a queue
    // that is refused holds no slot and no beat once every slot in use has been released
    a_refused_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n) releases[q] <= RB_SLOTS + ROOM_LAG);
  end

  // Grant to a queue under its slot limit
  slot_limit_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && slot_limit[commit_queue] != '1);

endmodule

bind hgm_fair_arb hgm_fair_arb_slot_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .RB_SLOTS  (RB_SLOTS)
) u_fair_arb_slot_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .qcfg           (cfg.qcfg[0:NUM_QUEUES-1]),
    .weight         (weight),
    .work           (work),
    .largest        (beats_floor),
    .waiting        (waiting),
    .commit         (commit),
    .commit_queue   (commit_queue),
    .commit_beats   (commit_beats),
    .free_beat_valid(free.beat_valid),
    .free_beat_queue(free.beat_queue),
    .free_slot_valid(free.slot_valid),
    .free_slot_queue(free.slot_queue),
    .head_valid     (head_valid),
    .head_dead      (head_dead),
    .head_beats     (gather_beats),
    .room           (room_eff),
    .share          (u_share.u_slot_share.share),
    .slot_limit     (slot_limit)
);
