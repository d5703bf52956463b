// Shared accumulator share

module hgm_arb_share
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int ACC_VECTORS = 256,
    parameter int RB_SLOTS = 512,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int ACC_BITS = $clog2(ACC_VECTORS),
    localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE,
    localparam int SHARED_W = $clog2(SHARED_VECTORS + 1),
    localparam int WEIGHT_SUM_W = WEIGHT_W + QUEUE_BITS + 1,
    localparam int SLOT_COUNT_W = $clog2(RB_SLOTS) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [  WEIGHT_W-1:0] weight[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] work,

    // Shared block granted in the cycle before
    input logic                   taken_valid,
    input logic [ QUEUE_BITS-1:0] taken_queue,
    input logic [ACC_CLASS_W-1:0] taken_class,

    // Shared blocks handed back by the output writer and the sweep
    input logic                   freed_valid,
    input logic [ QUEUE_BITS-1:0] freed_queue,
    input logic [ACC_CLASS_W-1:0] freed_class,
    input logic                   swept_valid,
    input logic [ QUEUE_BITS-1:0] swept_queue,
    input logic [ACC_CLASS_W-1:0] swept_class,

    // First requests that found no block, grants of blocks and withdrawals
    input logic [ NUM_QUEUES-1:0] enter,
    input logic [    JSLOT_W-1:0] enter_job   [NUM_QUEUES],
    input logic [   STREAM_W-1:0] enter_stream[NUM_QUEUES],
    input logic [ACC_CLASS_W-1:0] enter_class [NUM_QUEUES],
    input logic [ QUEUE_BITS-1:0] enter_start,
    input logic                   take_valid,
    input logic [ QUEUE_BITS-1:0] take_queue,
    input logic [   STREAM_W-1:0] take_stream,
    input logic [  JOB_SLOTS-1:0] abort_jobs  [NUM_QUEUES],
    input logic [ NUM_QUEUES-1:0] abort_flush,
    input logic [    STREAMS-1:0] head_fits   [NUM_QUEUES],
    input logic [  JOB_SLOTS-1:0] barred      [NUM_QUEUES],

    // Shared vectors in use
    input logic [SHARED_VECTORS-1:0] used,

    // Return-buffer slots
    input logic [     BEATS_W-1:0] largest   [NUM_QUEUES],
    input logic [SLOT_COUNT_W-1:0] slots_free,
    output logic [SLOT_COUNT_W:0] slot_limit[NUM_QUEUES],

    output logic [    SHARED_W-1:0] shared_held[NUM_QUEUES],
    output logic [WEIGHT_SUM_W-1:0] weight_sum,
    output logic [  NUM_QUEUES-1:0] under,

    output logic [    NUM_QUEUES-1:0] waiting,
    output logic [      STREAM_W-1:0] waiting_stream[NUM_QUEUES],
    output logic [    NUM_QUEUES-1:0] under_waiting,
    output logic [    NUM_QUEUES-1:0] first_waiter,
    output logic                      claim_valid,
    output logic [    QUEUE_BITS-1:0] claim_queue,
    output logic [      ACC_BITS-1:0] claim_base,
    output logic [   ACC_CLASS_W-1:0] claim_class,
    output logic [SHARED_VECTORS-1:0] claim_mask,
    output logic                      claim_starting,
    output logic                      claim_empty
);

  localparam int PRODUCT_W = SHARED_W + WEIGHT_SUM_W;
  localparam int SUM_GROUPS = (NUM_QUEUES + 3) / 4;

  logic [WEIGHT_SUM_W-1:0] partial_sum[SUM_GROUPS];
  logic [NUM_QUEUES-1:0] under_flag;
  logic [QUEUE_BITS-1:0] scan_queue;
  logic read_valid;
  logic read_dead;
  logic [QUEUE_BITS-1:0] read_queue;
  logic [SHARED_W-1:0] read_held;
  logic [WEIGHT_W-1:0] read_weight;
  logic [WEIGHT_SUM_W-1:0] read_sum;
  logic [PRODUCT_W-1:0] used_part;
  logic [PRODUCT_W-1:0] fair_part;
  logic [ACC_CLASS_W-1:0] waiting_class[NUM_QUEUES];
  logic [ACC_CLASS_W-1:0] first_class;

  // Count shared vectors per queue
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        shared_held[q] <= '0;
      end else begin
        logic [SHARED_W-1:0] added;
        logic [SHARED_W-1:0] freed;
        added = (taken_valid && taken_queue == QUEUE_BITS'(q)) ? SHARED_W'(1) << taken_class : '0;
        freed = (freed_valid && freed_queue == QUEUE_BITS'(q)) ? SHARED_W'(1) << freed_class : '0;
        if (swept_valid && swept_queue == QUEUE_BITS'(q)) begin
          freed = freed + (SHARED_W'(1) << swept_class);
        end
        shared_held[q] <= shared_held[q] + added - freed;
      end
    end
  end

  // Sum the weights of the queues with work, four queues at a time and then the four partial
  // sums, so that the sum trails the work by two cycles
  always_ff @(posedge clk) begin
    for (int g = 0; g < SUM_GROUPS; g++) begin
      logic [WEIGHT_SUM_W-1:0] pair[2];
      for (int h = 0; h < 2; h++) begin
        pair[h] = '0;
        for (int k = 0; k < 2; k++) begin
          if (4 * g + 2 * h + k < NUM_QUEUES && work[4*g+2*h+k]) begin
            pair[h] = pair[h] + WEIGHT_SUM_W'(weight[4*g+2*h+k]);
          end
        end
      end
      partial_sum[g] <= rst_n ? pair[0] + pair[1] : '0;
    end
  end

  always_ff @(posedge clk) begin
    logic [WEIGHT_SUM_W-1:0] sum[2];
    sum = '{default: '0};
    for (int g = 0; g < SUM_GROUPS; g++) begin
      sum[g%2] = sum[g%2] + partial_sum[g];
    end
    weight_sum <= rst_n ? sum[0] + sum[1] : '0;
  end

  // Read one queue per cycle in rotation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_queue <= '0;
      read_valid <= 1'b0;
    end else begin
      scan_queue <= (int'(scan_queue) == NUM_QUEUES - 1) ? '0 : scan_queue + 1'b1;
      read_valid <= 1'b1;
    end
    read_queue  <= scan_queue;
    read_held   <= shared_held[scan_queue];
    read_weight <= weight[scan_queue];
    read_sum    <= weight_sum;
  end

  // The count read misses the grant of the cycle before, so that compare is dropped. A grant
  // in the read cycle itself clears the flag as the compare writes it.
  always_ff @(posedge clk) begin
    read_dead <= taken_valid && taken_queue == scan_queue;
  end

  // Compare H x W against S x weight without a divider
  assign used_part = PRODUCT_W'(read_held) * PRODUCT_W'(read_sum);
  assign fair_part = PRODUCT_W'(SHARED_VECTORS) * PRODUCT_W'(read_weight);

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        under_flag[q] <= 1'b0;
      end else if (taken_valid && taken_queue == QUEUE_BITS'(q)) begin
        under_flag[q] <= 1'b0;
      end else if (read_valid && !read_dead && read_queue == QUEUE_BITS'(q)) begin
        under_flag[q] <= used_part < fair_part;
      end
    end
  end

  // The flag reads clear from the cycle after a shared grant
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      under[q] = under_flag[q] && !(taken_valid && taken_queue == QUEUE_BITS'(q));
    end
  end

  // Slot shares of the same weight sum
  /* verilator lint_off PINCONNECTEMPTY */
  // The share itself is read only by the bound checker
  hgm_arb_slot_share #(
      .NUM_QUEUES(NUM_QUEUES),
      .RB_SLOTS  (RB_SLOTS)
  ) u_slot_share (
      .clk       (clk),
      .rst_n     (rst_n),
      .weight    (weight),
      .work      (work),
      .weight_sum(weight_sum),
      .largest   (largest),
      .slots_free(slots_free),
      .waiting   (waiting),
      .share     (),
      .slot_limit(slot_limit)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Waiters in order of age
  hgm_arb_waiters #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_waiters (
      .clk           (clk),
      .rst_n         (rst_n),
      .enter         (enter),
      .enter_job     (enter_job),
      .enter_stream  (enter_stream),
      .enter_class   (enter_class),
      .enter_start   (enter_start),
      .take_valid    (take_valid),
      .take_queue    (take_queue),
      .take_stream   (take_stream),
      .abort_jobs    (abort_jobs),
      .abort_flush   (abort_flush),
      .head_fits     (head_fits),
      .barred        (barred),
      .under         (under),
      .waiting       (waiting),
      .waiting_stream(waiting_stream),
      .waiting_class (waiting_class),
      .under_waiting (under_waiting),
      .first         (first_waiter)
  );

  // Claim of the first waiter, for a block of its own size
  always_comb begin
    first_class = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (first_waiter[q]) begin
        first_class = first_class | waiting_class[q];
      end
    end
  end

  hgm_arb_claim #(
      .NUM_QUEUES (NUM_QUEUES),
      .ACC_VECTORS(ACC_VECTORS)
  ) u_claim (
      .clk           (clk),
      .rst_n         (rst_n),
      .used          (used),
      .first         (first_waiter),
      .first_class   (first_class),
      .claim_valid   (claim_valid),
      .claim_queue   (claim_queue),
      .claim_base    (claim_base),
      .claim_class   (claim_class),
      .claim_mask    (claim_mask),
      .claim_starting(claim_starting),
      .claim_empty   (claim_empty)
  );

endmodule
