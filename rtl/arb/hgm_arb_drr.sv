// Deficit round robin scheduler

module hgm_arb_drr #(
    parameter int NUM_QUEUES = 16,
    parameter int STREAMS = 4,
    parameter int COST_W = 7,
    parameter int CREDIT_W = 16,
    parameter int DEFICIT_W = CREDIT_W + 1,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int STREAM_BITS = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Head of every stream, from registers
    input logic [ COST_W-1:0] cost   [NUM_QUEUES][STREAMS],
    input logic [STREAMS-1:0] ready  [NUM_QUEUES],
    input logic [STREAMS-1:0] fits   [NUM_QUEUES],
    input logic               advance,

    // Per-queue settings and state
    input logic [  CREDIT_W-1:0] credit[NUM_QUEUES],
    input logic [ DEFICIT_W-1:0] limit [NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] work,
    input logic [NUM_QUEUES-1:0] clear,

    // Choice of this cycle, and its grant once it fits and the skid has room
    output logic [   STREAMS-1:0] chosen [NUM_QUEUES],
    output logic [   STREAMS-1:0] grant  [NUM_QUEUES],
    output logic                  commit,
    output logic [QUEUE_BITS-1:0] pointer,

    output logic [DEFICIT_W-1:0] deficit[NUM_QUEUES]
);

  logic [STREAMS-1:0] own_ok[NUM_QUEUES];
  logic [STREAMS-1:0] new_ok[NUM_QUEUES];
  logic [STREAMS-1:0] own_choice[NUM_QUEUES];
  logic [STREAMS-1:0] new_choice[NUM_QUEUES];
  logic [STREAM_BITS-1:0] rotation[NUM_QUEUES];
  logic [COST_W-1:0] own_cost[NUM_QUEUES];
  logic [COST_W-1:0] new_cost[NUM_QUEUES];
  logic [DEFICIT_W-1:0] own_less[NUM_QUEUES];
  logic [DEFICIT_W-1:0] credited[NUM_QUEUES];
  logic [DEFICIT_W-1:0] credited_less[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] any_new;
  logic [NUM_QUEUES-1:0] any_own;
  logic [NUM_QUEUES-1:0] fill;
  logic [NUM_QUEUES-1:0] fill_high;
  logic [NUM_QUEUES-1:0] fill_first;
  logic [NUM_QUEUES-1:0] stalled;
  logic [NUM_QUEUES-1:0] above;
  logic [NUM_QUEUES-1:0] high;
  logic [NUM_QUEUES-1:0] high_first;
  logic [NUM_QUEUES-1:0] low_first;
  logic [NUM_QUEUES-1:0] high_below;
  logic [NUM_QUEUES-1:0] low_below;
  logic [NUM_QUEUES-1:0] winner;
  logic [NUM_QUEUES-1:0] passed;
  logic [NUM_QUEUES-1:0] at_pointer;
  logic own_turn;
  logic fill_turn;
  logic none_ready;
  logic found;
  logic turn_active;
  logic [QUEUE_BITS-1:0] chosen_queue;

  // First set bit at or after a start position, over the streams of a queue
  function automatic logic [STREAMS-1:0] first_from(input logic [STREAMS-1:0] bits,
                                                    input logic [STREAM_BITS-1:0] start);
    logic [STREAMS-1:0] result;
    result = '0;
    for (int i = STREAMS - 1; i >= 0; i--) begin
      logic [STREAM_BITS-1:0] s;
      s = STREAM_BITS'((int'(start) + i) % STREAMS);
      if (bits[s]) begin
        result = '0;
        result[s] = 1'b1;
      end
    end
    return result;
  endfunction

  // Positions below the lowest set bit
  function automatic logic [NUM_QUEUES-1:0] below_first(input logic [NUM_QUEUES-1:0] bits);
    logic [NUM_QUEUES-1:0] result;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      result[i] = (bits & ((NUM_QUEUES'(1) << (i + 1)) - 1'b1)) == '0;
    end
    return result;
  endfunction

  // Candidates of every queue, for its own turn and for a new turn. The deficit after a
  // grant is prepared from the queue's own choice, so the grant only selects it.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [DEFICIT_W:0] sum;
      logic [DEFICIT_W+1:0] over;
      logic own_large;
      logic sum_large;
      sum = (DEFICIT_W + 1)'(deficit[q]) + (DEFICIT_W + 1)'(credit[q]);
      over = (DEFICIT_W + 2)'(limit[q]) - (DEFICIT_W + 2)'(sum);
      credited[q] = over[DEFICIT_W+1] ? limit[q] : DEFICIT_W'(sum);

      // Compare with the cost on its own width, a wider deficit covers any cost
      own_large = deficit[q][DEFICIT_W-1:COST_W] != '0;
      sum_large = sum[DEFICIT_W:COST_W] != '0;
      for (int s = 0; s < STREAMS; s++) begin
        own_ok[q][s] = ready[q][s] && (own_large || deficit[q][COST_W-1:0] >= cost[q][s]);
        new_ok[q][s] = ready[q][s] && credit[q] != '0
            && (sum_large || sum[COST_W-1:0] >= cost[q][s]);
      end
      own_choice[q] = first_from(own_ok[q], rotation[q]);
      new_choice[q] = first_from(new_ok[q], rotation[q]);
      own_cost[q]   = '0;
      new_cost[q]   = '0;
      for (int s = 0; s < STREAMS; s++) begin
        own_cost[q] = own_cost[q] | (own_choice[q][s] ? cost[q][s] : '0);
        new_cost[q] = new_cost[q] | (new_choice[q][s] ? cost[q][s] : '0);
      end
      own_less[q] = deficit[q] - DEFICIT_W'(own_cost[q]);
      begin
        logic [DEFICIT_W:0] left;
        left = (DEFICIT_W + 1)'(credited[q]) - (DEFICIT_W + 1)'(new_cost[q]);
        credited_less[q] = left[DEFICIT_W] ? '0 : DEFICIT_W'(left);
      end
      any_new[q] = new_ok[q] != '0;
      any_own[q] = own_ok[q] != '0;
      stalled[q] = ready[q] == '0;
      at_pointer[q] = pointer == QUEUE_BITS'(q);
      above[q] = QUEUE_BITS'(q) > pointer;
    end
  end

  // Keep the turn while its queue has a request within its deficit. Otherwise serve a queue
  // with a ready request within the deficit it kept, and move the turn only when there is
  // none, so a queue that missed its turn spends that credit before the next pass cuts it.
  always_comb begin
    own_turn = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (at_pointer[q]) begin
        own_turn = turn_active && any_own[q];
      end
    end
    none_ready = stalled == '1;
    fill = any_own & ~at_pointer;
    fill_high = below_first(fill & above);
    fill_first = ((fill & above) != '0) ? fill & above & ((fill_high << 1) | NUM_QUEUES'(1))
        : fill & ((below_first(fill) << 1) | NUM_QUEUES'(1));
    fill_turn = !own_turn && fill != '0;
  end

  // Otherwise find the next queue after the pointer, the pointer's own queue last
  always_comb begin
    high = any_new & above;
    high_below = below_first(high);
    low_below = below_first(any_new);
    high_first = high & ((high_below << 1) | NUM_QUEUES'(1));
    low_first = any_new & ((low_below << 1) | NUM_QUEUES'(1));
    found = any_new != '0;
    if (high != '0) begin
      winner = high_first;
      passed = above & high_below;
    end else begin
      winner = low_first;
      passed = above | low_below;
    end
    if (!found) begin
      passed = '1;
    end
  end

  // Choice and grant
  always_comb begin
    chosen_queue = '0;
    commit = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (own_turn) begin
        chosen[q] = at_pointer[q] ? own_choice[q] : '0;
      end else if (fill_turn) begin
        chosen[q] = fill_first[q] ? own_choice[q] : '0;
      end else begin
        chosen[q] = winner[q] ? new_choice[q] : '0;
      end
      grant[q] = advance ? (chosen[q] & fits[q]) : '0;
      if (chosen[q] != '0) begin
        chosen_queue = QUEUE_BITS'(q);
      end
      if (grant[q] != '0) begin
        commit = 1'b1;
      end
    end
  end

  // Pointer and turn, moved at a turn change even when the choice must wait. Nothing moves
  // while no queue has a ready request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      turn_active <= 1'b0;
    end else if (!own_turn && !fill_turn && !none_ready) begin
      if (found) begin
        pointer <= chosen_queue;
        turn_active <= 1'b1;
      end else begin
        turn_active <= 1'b0;
      end
    end else if (clear[pointer]) begin
      turn_active <= 1'b0;
    end
  end

  // Stream rotation inside each queue
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        rotation[q] <= '0;
      end else begin
        for (int s = 0; s < STREAMS; s++) begin
          if (grant[q][s]) begin
            rotation[q] <= STREAM_BITS'((s + 1) % STREAMS);
          end
        end
      end
    end
  end

  // Deficits. A queue passed with work is credited up to its limit, a queue without work is
  // cleared, and the queue whose turn ends keeps what it has left. No queue gains credit
  // while none has a ready request.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n || clear[q]) begin
        deficit[q] <= '0;
      end else if (own_turn || fill_turn) begin
        if (grant[q] != '0) begin
          deficit[q] <= own_less[q];
        end
      end else if (none_ready) begin
        if (!work[q]) begin
          deficit[q] <= '0;
        end
      end else if (winner[q] && found) begin
        deficit[q] <= (grant[q] != '0) ? credited_less[q] : credited[q];
      end else if (passed[q]) begin
        deficit[q] <= work[q] ? credited[q] : '0;
      end else if (at_pointer[q] && !work[q]) begin
        deficit[q] <= '0;
      end
    end
  end

endmodule
