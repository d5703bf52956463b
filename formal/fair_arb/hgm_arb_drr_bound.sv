// Bounded wait of the deficit round robin scheduler

module hgm_arb_drr_bound #(
    parameter int NUM_QUEUES = 3,
    parameter int COST_W = 2,
    parameter int CREDIT_W = 2,
    parameter int DEFICIT_W = 4,
    parameter int MAX_COST = 2,
    parameter int MAX_CREDIT = 2,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    // Picks that queue 0 may wait while eligible: (MAX_COST + 2) visits, each
    // after at most one turn of every other queue
    localparam int BOUND = (MAX_COST + 2) * (1 + (NUM_QUEUES - 1) * (MAX_CREDIT + MAX_COST))
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_QUEUES*COST_W-1:0] cost_bus,
    input logic [NUM_QUEUES*CREDIT_W-1:0] credit_bus,
    input logic [NUM_QUEUES*COST_W-1:0] largest_bus,
    input logic [NUM_QUEUES-1:0] work,
    input logic [NUM_QUEUES-1:0] backlog,
    input logic [NUM_QUEUES-1:0] ready,
    input logic [NUM_QUEUES-1:0] stop,
    input logic pick
);

  logic [COST_W-1:0] cost[NUM_QUEUES];
  logic [CREDIT_W-1:0] credit[NUM_QUEUES];
  logic [COST_W-1:0] largest[NUM_QUEUES];
  logic found;
  /* verilator lint_off UNUSEDSIGNAL */
  // A late turn only holds picks back, and pick is free here
  logic late;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_BITS-1:0] winner;
  logic [NUM_QUEUES-1:0] passed;
  logic [QUEUE_BITS-1:0] pointer;
  logic [DEFICIT_W-1:0] deficit[NUM_QUEUES];
  logic started;
  logic last_pick;
  logic [7:0] waited;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cost[q] = cost_bus[q*COST_W+:COST_W];
      credit[q] = credit_bus[q*CREDIT_W+:CREDIT_W];
      largest[q] = largest_bus[q*COST_W+:COST_W];
    end
  end

  hgm_arb_drr #(
      .NUM_QUEUES(NUM_QUEUES),
      .COST_W    (COST_W),
      .CREDIT_W  (CREDIT_W),
      .DEFICIT_W (DEFICIT_W)
  ) u_drr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cost       (cost),
      .credit     (credit),
      .largest    (largest),
      .carry      (largest),
      .work       (work),
      .backlog    (backlog),
      .ready      (ready),
      .pick       (pick),
      .stop       (stop),
      .commit     (pick && found),
      .found      (found),
      .winner     (winner),
      .passed     (passed),
      .pointer    (pointer),
      .late       (late),
      .hold_charge(1'b0),
      .hold_queue ('0),
      .clear      ('0),
      .deficit    (deficit)
  );

  // Start in reset, then never reset again
  initial started = 1'b0;
  always_ff @(posedge clk) begin
    started   <= 1'b1;
    last_pick <= pick && rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Environment: costs 1 to MAX_COST, fixed credits, the deficit evaluation
  // always one cycle old at a pick
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      assume (cost[q] >= 1 && int'(cost[q]) <= MAX_COST);
      assume (largest[q] >= cost[q] && int'(largest[q]) <= MAX_COST);
      assume (int'(credit[q]) <= MAX_CREDIT);
    end
    assume (credit[0] != '0);
    assume (!(pick && last_pick));
  end

  always_ff @(posedge clk) begin
    if (started) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assume (credit[q] == $past(credit[q]));
      end
    end
  end

  // Count picks while queue 0 stays eligible and loses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else if (pick) begin
      if (!(work[0] && ready[0] && !stop[0]) || (found && winner == '0)) begin
        waited <= '0;
      end else begin
        waited <= waited + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (int'(waited) <= BOUND);
    end
  end

  // Deficits stay within one credit plus the largest request
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (int'(deficit[q]) <= MAX_CREDIT + MAX_COST);
      end
    end
  end

endmodule
