// Return-buffer slot share

module hgm_arb_slot_share
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int RB_SLOTS = 512,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int SLOT_COUNT_W = SLOT_BITS + 1,
    localparam int WEIGHT_SUM_W = WEIGHT_W + QUEUE_BITS + 1,
    localparam int FRACTION_BITS = 3,
    localparam int SHARE_W = SLOT_COUNT_W + FRACTION_BITS,
    localparam int LIMIT_W = SLOT_COUNT_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [    WEIGHT_W-1:0] weight     [NUM_QUEUES],
    input logic [  NUM_QUEUES-1:0] work,
    input logic [WEIGHT_SUM_W-1:0] weight_sum,
    input logic [     BEATS_W-1:0] largest    [NUM_QUEUES],
    input logic [SLOT_COUNT_W-1:0] slots_free,
    input logic [  NUM_QUEUES-1:0] waiting,

    // Share in slots with FRACTION_BITS fraction bits, and the slot limit of each queue while
    // slots are short and a queue waits for an accumulator block, all ones otherwise
    output logic [SHARE_W-1:0] share[NUM_QUEUES],
    output logic [LIMIT_W-1:0] slot_limit[NUM_QUEUES]
);

  localparam int PRODUCT_W = SHARE_W + WEIGHT_SUM_W + 1;
  localparam int FAIR_SHIFT = SLOT_BITS + FRACTION_BITS;

  logic [QUEUE_BITS-1:0] scan_queue;
  logic read_valid;
  logic [QUEUE_BITS-1:0] read_queue;
  logic [SHARE_W-1:0] read_share;
  logic [WEIGHT_W-1:0] read_weight;
  logic [WEIGHT_SUM_W-1:0] own_sum;
  logic [WEIGHT_SUM_W-1:0] read_sum;
  logic product_valid;
  logic [QUEUE_BITS-1:0] product_queue;
  logic [SHARE_W-1:0] product_share;
  logic [WEIGHT_SUM_W-1:0] product_sum;
  logic [PRODUCT_W-1:0] held_part;
  logic [PRODUCT_W-1:0] fair_part;
  logic gap_valid;
  logic [QUEUE_BITS-1:0] gap_queue;
  logic [SHARE_W-1:0] gap_share;
  logic [WEIGHT_SUM_W-1:0] gap_sum;
  logic gap_down;
  logic [PRODUCT_W-1:0] gap;
  logic [SHARE_W-1:0] next_share;
  logic limit_active;

  // Count a queue without work in as if it joined, so its share is ready when it gets work.
  // The weight sum trails work and WEIGHT by two cycles, so a queue that just joined or was
  // raised can read a sum below its own weight. Hold the sum at that weight to keep the share
  // within RB_SLOTS.
  always_comb begin
    own_sum = work[scan_queue] ? weight_sum : weight_sum + WEIGHT_SUM_W'(weight[scan_queue]);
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
    read_share  <= share[scan_queue];
    read_weight <= weight[scan_queue];
    read_sum    <= (own_sum < WEIGHT_SUM_W'(weight[scan_queue])) ? WEIGHT_SUM_W'(weight[scan_queue])
        : own_sum;
  end

  // Multiply the share so far by the weight sum. RB_SLOTS is a power of two, so the fair
  // part is a shift of the weight.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= read_valid;
    end
    product_queue <= read_queue;
    product_share <= read_share;
    product_sum   <= read_sum;
    held_part     <= PRODUCT_W'(read_share) * PRODUCT_W'(read_sum);
    fair_part     <= PRODUCT_W'(read_weight) << FAIR_SHIFT;
  end

  // Register the distance to the floor of RB_SLOTS x weight / sum, in units of the sum. A
  // step of 2^k is allowed while the gap is at least sum x 2^k, in either direction.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_valid <= 1'b0;
    end else begin
      gap_valid <= product_valid;
    end
    gap_queue <= product_queue;
    gap_share <= product_share;
    gap_sum   <= product_sum;
    gap_down  <= held_part > fair_part;
    if (held_part > fair_part) begin
      gap <= held_part + PRODUCT_W'(product_sum) - fair_part - 1'b1;
    end else begin
      gap <= fair_part - held_part;
    end
  end

  // Step by the largest power of two the gap allows, so a change settles within SHARE_W
  // visits of the queue
  always_comb begin
    next_share = gap_share;
    for (int k = 0; k < SHARE_W; k++) begin
      if (gap_sum != '0 && gap >= PRODUCT_W'(gap_sum) << k) begin
        next_share = gap_down ? gap_share - (SHARE_W'(1) << k) : gap_share + (SHARE_W'(1) << k);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        share[q] <= SHARE_W'(RB_SLOTS << FRACTION_BITS);
      end else if (gap_valid && gap_queue == QUEUE_BITS'(q)) begin
        share[q] <= next_share;
      end
    end
  end

  // Limit only while slots are short and a queue waits for a block. At full port rate the
  // ring is nearly full as well, and a limit there would cost the low weights their beats.
  // Every queue with work must also have a share of at least two of its largest requests.
  // Below that the limit rounds a hold to whole requests by more than a quarter of the share,
  // and a queue held only by its floor would take the beats the limit keeps from the others.
  always_ff @(posedge clk) begin
    logic floors_within;
    floors_within = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (work[q] && share[q] < SHARE_W'(largest[q]) << (FRACTION_BITS + 1)) begin
        floors_within = 1'b0;
      end
    end
    limit_active <= rst_n && slots_free < SLOT_COUNT_W'(RB_SLOTS / 4) && waiting != '0
        && floors_within;
  end

  // Limit a queue to its share plus half its largest request, and never below that request,
  // so its average hold sits at the share for any request size
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [LIMIT_W+FRACTION_BITS-1:0] sum;
      logic [LIMIT_W-1:0] middle;
      sum = (LIMIT_W + FRACTION_BITS)'(share[q])
          + ((LIMIT_W + FRACTION_BITS)'(largest[q]) << (FRACTION_BITS - 1));
      middle = LIMIT_W'(sum >> FRACTION_BITS);
      if (!rst_n || !limit_active) begin
        slot_limit[q] <= '1;
      end else begin
        slot_limit[q] <= (middle > LIMIT_W'(largest[q])) ? middle : LIMIT_W'(largest[q]);
      end
    end
  end

endmodule
