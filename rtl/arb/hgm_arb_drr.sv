// Deficit round robin scheduler

module hgm_arb_drr #(
    parameter int NUM_QUEUES = 16,
    parameter int COST_W = 7,
    parameter int CREDIT_W = 16,
    parameter int DEFICIT_W = CREDIT_W + 2,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Per-queue inputs of the evaluation cycle
    input logic [  COST_W-1:0] cost   [NUM_QUEUES],
    input logic [CREDIT_W-1:0] credit [NUM_QUEUES],
    input logic [  COST_W-1:0] largest[NUM_QUEUES],
    input logic [  COST_W-1:0] carry  [NUM_QUEUES],

    // Registered per-queue state of the evaluation cycle, used in the pick cycle
    input logic [NUM_QUEUES-1:0] work,
    input logic [NUM_QUEUES-1:0] backlog,
    input logic [NUM_QUEUES-1:0] ready,

    // Pick cycle
    input  logic                  pick,
    input  logic [NUM_QUEUES-1:0] stop,
    input  logic                  commit,
    output logic                  found,
    output logic [QUEUE_BITS-1:0] winner,
    output logic [NUM_QUEUES-1:0] passed,
    output logic [QUEUE_BITS-1:0] pointer,
    output logic                  late,

    // Charge of a held grant
    input logic                  hold_charge,
    input logic [QUEUE_BITS-1:0] hold_queue,

    // Queue reset
    input logic [NUM_QUEUES-1:0] clear,

    output logic [DEFICIT_W-1:0] deficit[NUM_QUEUES]
);

  logic turn_started;
  logic [NUM_QUEUES-1:0] now_ok;
  logic [NUM_QUEUES-1:0] credit_ok;
  logic [NUM_QUEUES-1:0] has_credit;
  logic [NUM_QUEUES-1:0] spare;
  logic [DEFICIT_W-1:0] credited[NUM_QUEUES];
  logic [DEFICIT_W-1:0] now_less[NUM_QUEUES];
  logic [DEFICIT_W-1:0] credited_less[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] go;
  logic [NUM_QUEUES-1:0] rotated;
  logic [QUEUE_BITS-1:0] offset;
  logic [NUM_QUEUES-1:0] before_winner;

  // Fold a sum below 2 * NUM_QUEUES back into the queue range
  function automatic logic [QUEUE_BITS-1:0] wrap(input int unsigned value);
    return QUEUE_BITS'((value >= NUM_QUEUES) ? value - NUM_QUEUES : value);
  endfunction

  // Evaluate deficits a cycle ahead of the pick
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [DEFICIT_W-1:0] sum;
      logic [DEFICIT_W-1:0] bound;
      sum   = deficit[q] + DEFICIT_W'(credit[q]);
      bound = DEFICIT_W'(credit[q]) + DEFICIT_W'(largest[q]);
      now_ok[q] <= deficit[q] >= DEFICIT_W'(cost[q]);
      credit_ok[q] <= sum >= DEFICIT_W'(cost[q]);
      has_credit[q] <= credit[q] != '0;
      spare[q] <= deficit[q] > DEFICIT_W'(carry[q]);
      credited[q] <= (sum < bound) ? sum : bound;
      now_less[q] <= deficit[q] - DEFICIT_W'(cost[q]);
      credited_less[q] <= ((sum < bound) ? sum : bound) - DEFICIT_W'(cost[q]);
    end
  end

  // Find the first queue that can go, starting at the pointer
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic own_turn;
      own_turn = (QUEUE_BITS'(q) == pointer) && turn_started;
      go[q] = work[q] && ready[q] && !stop[q] && has_credit[q] && (own_turn ? now_ok[q] : credit_ok[q]);
    end
    for (int i = 0; i < NUM_QUEUES; i++) begin
      rotated[i] = go[wrap(int'(pointer)+i)];
    end
    found  = |rotated;
    offset = '0;
    for (int i = NUM_QUEUES - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        offset = QUEUE_BITS'(i);
      end
    end
    winner = wrap(int'(pointer) + int'(offset));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      before_winner[q] = wrap(q + NUM_QUEUES - int'(pointer)) < offset;
    end
    passed = found ? before_winner : '1;
  end

  // Flag a turn whose next offer is late while the queue holds more than one credit of deficit
  assign late = turn_started && !work[pointer] && backlog[pointer] && spare[pointer]
      && has_credit[pointer];

  // Pointer and turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      turn_started <= 1'b0;
    end else if (pick) begin
      if (found) begin
        pointer <= winner;
        turn_started <= 1'b1;
      end else begin
        turn_started <= 1'b0;
      end
    end else if (clear[pointer]) begin
      turn_started <= 1'b0;
    end
  end

  // Deficit counters. A queue passed at the end of its own turn keeps its deficit and is
  // credited again only when the pointer comes round. The credit is bounded by largest, which
  // the caller sets to several credits, so that a queue can make up turns it missed.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic own_turn;
      own_turn = (QUEUE_BITS'(q) == pointer) && turn_started;
      if (!rst_n || clear[q]) begin
        deficit[q] <= '0;
      end else if (pick && passed[q]) begin
        if (!work[q] && !backlog[q]) begin
          deficit[q] <= '0;
        end else if (!own_turn) begin
          // A queue between two offers of a running job is credited as if it had one
          deficit[q] <= credited[q];
        end
      end else if (pick && found && winner == QUEUE_BITS'(q)) begin
        if (commit) begin
          deficit[q] <= own_turn ? now_less[q] : credited_less[q];
        end else if (!own_turn) begin
          deficit[q] <= credited[q];
        end
      end else if (hold_charge && hold_queue == QUEUE_BITS'(q)) begin
        deficit[q] <= now_less[q];
      end
    end
  end

endmodule
