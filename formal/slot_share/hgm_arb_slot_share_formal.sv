// Slot share proof harness

module hgm_arb_slot_share_formal
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 4,
    parameter int RB_SLOTS = 64,
    // Cycles by which weight_sum trails work and weight. The arbiter sums them in two.
    parameter int SUM_LAG = 2,
    // Highest weight the environment writes
    parameter int MAX_WEIGHT = (1 << WEIGHT_W) - 1,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int SLOT_COUNT_W = SLOT_BITS + 1,
    localparam int WEIGHT_SUM_W = WEIGHT_W + QUEUE_BITS + 1,
    localparam int SHARE_W = SLOT_COUNT_W + 3,
    localparam int LIMIT_W = SLOT_COUNT_W + 1,
    localparam int PRODUCT_W = SHARE_W + WEIGHT_SUM_W,
    // Cycles from the read of a share to its new value
    localparam int WRITE_LAG = 4,
    // The first read that sees the whole sum comes at most NUM_QUEUES - 1 cycles after the
    // sum is complete
    localparam int VISIT_FIRST = NUM_QUEUES - 1 + WRITE_LAG + SUM_LAG,
    // Cycles after a change of work or weight by which every share is exact. A share starts
    // at most RB_SLOTS from its value and each visit halves the distance, so it needs
    // SHARE_W - 1 visits, NUM_QUEUES cycles apart.
    localparam int SETTLE = VISIT_FIRST + (SHARE_W - 2) * NUM_QUEUES
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_QUEUES-1:0][    WEIGHT_W-1:0] weight_bus,
    input logic [NUM_QUEUES-1:0]                   work,
    input logic [NUM_QUEUES-1:0][     BEATS_W-1:0] largest_bus,
    input logic [                SLOT_COUNT_W-1:0] slots_free,
    input logic [NUM_QUEUES-1:0]                   waiting
);

  logic [WEIGHT_W-1:0] weight[NUM_QUEUES];
  logic [BEATS_W-1:0] largest[NUM_QUEUES];
  logic [WEIGHT_SUM_W-1:0] work_sum;
  logic [WEIGHT_SUM_W-1:0] weight_sum;
  logic [SHARE_W-1:0] share[NUM_QUEUES];
  logic [LIMIT_W-1:0] slot_limit[NUM_QUEUES];
  logic started;
  logic [7:0] held;

  always_comb begin
    work_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      weight[q]  = weight_bus[q];
      largest[q] = largest_bus[q];
      if (work[q]) begin
        work_sum = work_sum + WEIGHT_SUM_W'(weight[q]);
      end
    end
  end

  // Sum the weights of the queues with work as late as the arbiter does
  if (SUM_LAG == 0) begin : g_sum_now
    assign weight_sum = work_sum;
  end else begin : g_sum_late
    logic [WEIGHT_SUM_W-1:0] sum_line[SUM_LAG];
    always_ff @(posedge clk) begin
      sum_line[0] <= rst_n ? work_sum : '0;
      for (int i = 1; i < SUM_LAG; i++) begin
        sum_line[i] <= rst_n ? sum_line[i-1] : '0;
      end
    end
    assign weight_sum = sum_line[SUM_LAG-1];

    always_ff @(posedge clk) begin
      if (int'(held) >= SUM_LAG) begin
        a_visit_sum : assert (weight_sum == work_sum);
      end
    end
  end

  hgm_arb_slot_share #(
      .NUM_QUEUES(NUM_QUEUES),
      .RB_SLOTS  (RB_SLOTS)
  ) u_slot_share (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight     (weight),
      .work       (work),
      .weight_sum (weight_sum),
      .largest    (largest),
      .slots_free (slots_free),
      .waiting    (waiting),
      .share      (share),
      .slot_limit (slot_limit)
  );

  // Start in reset, then reset at will
  initial started = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Keep every weight at 1 or more and the free slots within the buffer
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      assume (weight[q] != '0 && int'(weight[q]) <= MAX_WEIGHT);
    end
    assume (int'(slots_free) <= RB_SLOTS);
  end

  // Slot limit

  logic [1:0] run_seen;
  logic [1:0] limit_seen;
  logic [BEATS_W-1:0] largest_before[NUM_QUEUES];
  logic [SHARE_W-1:0] share_before[NUM_QUEUES];
  logic [SHARE_W+1:0] limit_eighths[NUM_QUEUES];

  // Find a queue with work whose share is below two of its largest requests
  logic floor_over;
  always_comb begin
    floor_over = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (work[q] && int'(share[q]) < int'(largest[q]) * 16) begin
        floor_over = 1'b1;
      end
    end
  end

  // Keep reset, limiting, request and share of the cycles before
  always_ff @(posedge clk) begin
    run_seen <= {run_seen[0], rst_n} & {2{started}};
    limit_seen <= {limit_seen[0], int'(slots_free) < RB_SLOTS / 4 && waiting != '0 && !floor_over};
    largest_before <= largest;
    share_before <= share;
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      limit_eighths[q] = (SHARE_W + 2)'(share_before[q])
          + ((SHARE_W + 2)'(largest_before[q]) << 2);
    end
  end

  // Share

  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_before;
  logic [NUM_QUEUES-1:0] work_before;
  logic run_before;
  logic [7:0] held_before;
  logic [WEIGHT_SUM_W-1:0] sum[NUM_QUEUES];
  logic [PRODUCT_W-1:0] held_part[NUM_QUEUES];
  logic [PRODUCT_W-1:0] fair_part[NUM_QUEUES];

  // Count the cycles since reset or since work or a weight last changed
  always_comb begin
    if (!run_before || !rst_n || weight_bus != weight_before || work != work_before) begin
      held = '0;
    end else begin
      held = (int'(held_before) < SETTLE) ? held_before + 1'b1 : held_before;
    end
  end

  always_ff @(posedge clk) begin
    run_before <= started && rst_n;
    weight_before <= weight_bus;
    work_before <= work;
    held_before <= held;
  end

  // Weigh each share against RB_SLOTS x weight / W, W counting the queue itself
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sum[q] = work[q] ? work_sum : work_sum + WEIGHT_SUM_W'(weight[q]);
      held_part[q] = PRODUCT_W'(share[q]) * PRODUCT_W'(sum[q]);
      fair_part[q] = PRODUCT_W'(weight[q]) << (SLOT_BITS + 3);
    end
  end

  // Visits

  logic [QUEUE_BITS-1:0] scan;
  logic [WRITE_LAG-1:0] visit_valid;
  logic [QUEUE_BITS-1:0] visit_queue[WRITE_LAG];
  logic [NUM_QUEUES-1:0][3:0] visits_before;
  logic [NUM_QUEUES-1:0][3:0] visits;

  // Follow the rotation from reset, one queue per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan <= '0;
    end else begin
      scan <= (int'(scan) == NUM_QUEUES - 1) ? '0 : scan + 1'b1;
    end
    visit_valid <= {visit_valid[WRITE_LAG-2:0], 1'b1} & {WRITE_LAG{rst_n}};
    visit_queue[0] <= scan;
    for (int i = 1; i < WRITE_LAG; i++) begin
      visit_queue[i] <= visit_queue[i-1];
    end
    visits_before <= visits;
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_visit_scan : assert (scan == u_slot_share.scan_queue);
    end
  end

  // Count the new values of each share whose read saw the whole sum
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (held == '0) begin
        visits[q] = '0;
      end else if (visit_valid[WRITE_LAG-1] && visit_queue[WRITE_LAG-1] == QUEUE_BITS'(q)
                   && int'(held) >= WRITE_LAG + SUM_LAG
                   && int'(visits_before[q]) < SHARE_W - 1) begin
        visits[q] = visits_before[q] + 1'b1;
      end else begin
        visits[q] = visits_before[q];
      end
    end
  end

  // Step

  logic [1:0] step_within;
  logic [1:0] step_exact;

  // Take each read whose sum counts its own weight, and the reads of a share already exact
  always_ff @(posedge clk) begin
    logic [PRODUCT_W-1:0] read_held;
    logic [PRODUCT_W-1:0] read_fair;
    read_held = PRODUCT_W'(u_slot_share.read_share) * PRODUCT_W'(u_slot_share.read_sum);
    read_fair = PRODUCT_W'(u_slot_share.read_weight) << (SLOT_BITS + 3);
    step_within[0] <= u_slot_share.read_valid && u_slot_share.read_weight != '0
        && WEIGHT_SUM_W'(u_slot_share.read_weight) <= u_slot_share.read_sum
        && int'(u_slot_share.read_share) <= RB_SLOTS << 3;
    step_exact[0] <= u_slot_share.read_valid && u_slot_share.read_sum != '0
        && read_held <= read_fair && read_fair < read_held + PRODUCT_W'(u_slot_share.read_sum);
    step_within[1] <= step_within[0];
    step_exact[1] <= step_exact[0];
  end

  // Check the step of each such read two cycles later, for any weights
  always_ff @(posedge clk) begin
    if (started && rst_n && u_slot_share.gap_valid) begin
      if (step_within[1]) begin
        a_step_max : assert (int'(u_slot_share.next_share) <= RB_SLOTS << 3);
      end
      if (step_exact[1]) begin
        a_step_exact : assert (u_slot_share.next_share == u_slot_share.gap_share);
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue

    // Check the limit of the cycle after a limiting one against the floor and the share
    always_ff @(posedge clk) begin
      if (started && run_seen == 2'b11 && limit_seen[1]) begin
        a_limit_floor : assert (slot_limit[q] >= LIMIT_W'(largest_before[q]));
        a_limit_share :
        assert (slot_limit[q] == LIMIT_W'(largest_before[q])
            || (SHARE_W + 2)'(slot_limit[q]) == limit_eighths[q] >> 3);
        a_limit_closed : assert (slot_limit[q] != '1);
      end
    end

    // Check the limit open two cycles after limiting stops and after reset
    always_ff @(posedge clk) begin
      if (started && (run_seen != 2'b11 || !limit_seen[1])) begin
        a_limit_open : assert (slot_limit[q] == '1);
      end
    end

    // Bound the visits by the cycles of the current work and weights
    always_ff @(posedge clk) begin
      if (int'(held) >= VISIT_FIRST) begin
        a_visit_due :
        assert (int'(visits[q]) >= SHARE_W - 1
            || int'(visits[q]) >= (int'(held) - VISIT_FIRST) / NUM_QUEUES + 1);
      end
      if (int'(held) < WRITE_LAG + SUM_LAG) begin
        a_visit_none : assert (visits[q] == '0);
      end else begin
        a_visit_most :
        assert (int'(visits[q]) <= (int'(held) - WRITE_LAG - SUM_LAG) / NUM_QUEUES + 1);
      end
    end

    // Check that no share exceeds every slot
    always_ff @(posedge clk) begin
      if (started) begin
        a_share_max : assert (int'(share[q]) <= RB_SLOTS << 3);
      end
    end

    // Check that each visit halves the distance to the exact share, rounded down to an
    // eighth of a slot. After v visits it is below 2^(SHARE_W - 1 - v) eighths.
    always_ff @(posedge clk) begin
      if (rst_n && visits[q] != '0) begin
        logic [PRODUCT_W-1:0] margin;
        margin = PRODUCT_W'(sum[q]) << (SHARE_W - 1 - int'(visits[q]));
        a_share_halved :
        assert (held_part[q] + sum[q] <= fair_part[q] + margin
            && fair_part[q] < held_part[q] + margin);
      end
    end

    // Check the share exact from SETTLE cycles on
    always_ff @(posedge clk) begin
      if (int'(held) >= SETTLE) begin
        a_share_settled :
        assert (held_part[q] <= fair_part[q] && fair_part[q] < held_part[q] + sum[q]);
      end
    end

  end

endmodule
