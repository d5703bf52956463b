// Job limits, credits and deficit limits

module hgm_arb_credit_scan
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int COST_W = 7,
    localparam int CREDIT_W = WEIGHT_W + QUANTUM_W,
    localparam int DEFICIT_W = CREDIT_W + 1,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [ WEIGHT_W-1:0] weight [NUM_QUEUES],
    input logic [QUANTUM_W-1:0] quantum[NUM_QUEUES],

    // Limits of a dispatched job, and the jobs with requests still to push or in offers
    input logic                   dispatch_valid,
    input logic [QUEUE_BITS-1:0]  dispatch_queue,
    input logic [   JSLOT_W-1:0]  dispatch_slot,
    input logic [   BEATS_W-1:0]  dispatch_beats,
    input logic [ACC_CLASS_W-1:0] dispatch_class,
    input logic [    COST_W-1:0]  dispatch_largest,
    input logic [ JOB_SLOTS-1:0]  job_backlog[NUM_QUEUES],
    input logic [ JOB_SLOTS-1:0]  live_jobs  [NUM_QUEUES][STREAMS],

    output logic [   BEATS_W-1:0] beats_floor[NUM_QUEUES],
    output logic [ACC_CLASS_W-1:0] class_floor[NUM_QUEUES],
    output logic [  CREDIT_W-1:0] credit     [NUM_QUEUES],
    output logic [ DEFICIT_W-1:0] limit      [NUM_QUEUES]
);

  // Job limits, and the job slots with a request left to grant
  logic [BEATS_W-1:0] job_beats[NUM_QUEUES][JOB_SLOTS];
  logic [ACC_CLASS_W-1:0] job_class[NUM_QUEUES][JOB_SLOTS];
  logic [COST_W-1:0] largest[NUM_QUEUES][JOB_SLOTS];
  logic [JOB_SLOTS-1:0] running[NUM_QUEUES];

  // Settings as last read, and queues whose register has moved since
  logic [WEIGHT_W-1:0] seen_weight[NUM_QUEUES];
  logic [QUANTUM_W-1:0] seen_quantum[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] marked;
  logic [NUM_QUEUES-1:0] lowest;
  logic [QUEUE_BITS-1:0] sweep_queue;
  logic [NUM_QUEUES-1:0] visit;
  logic [COST_W-1:0] queue_largest[NUM_QUEUES];

  // Read, multiply and write stages
  logic [NUM_QUEUES-1:0] read_visit;
  logic [WEIGHT_W-1:0] read_weight;
  logic [QUANTUM_W-1:0] read_quantum;
  logic [COST_W-1:0] read_largest;
  logic [NUM_QUEUES-1:0] product_visit;
  logic [CREDIT_W-1:0] product;
  logic [COST_W-1:0] product_largest;

  // Pick the lowest marked queue, else the sweep's own queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      lowest[q] = marked[q] && (marked & ((NUM_QUEUES'(1) << q) - 1'b1)) == '0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      visit[q] = (marked != '0) ? lowest[q] : sweep_queue == QUEUE_BITS'(q);
    end
  end

  // Mark a queue whose setting differs from the copy. The queue read in this cycle takes
  // the register value into its copy, so its mark is dropped even while it still differs.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        seen_weight[q] <= '0;
        seen_quantum[q] <= '0;
        marked[q] <= 1'b0;
      end else begin
        if (visit[q]) begin
          seen_weight[q]  <= weight[q];
          seen_quantum[q] <= quantum[q];
        end
        marked[q] <= !visit[q] && (weight[q] != seen_weight[q] || quantum[q] != seen_quantum[q]);
      end
    end
  end

  // Advance the sweep only in cycles that no mark takes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_queue <= '0;
    end else if (marked == '0) begin
      sweep_queue <= (int'(sweep_queue) == NUM_QUEUES - 1) ? '0 : sweep_queue + 1'b1;
    end
  end

  // Find the jobs that still have a request to push or an offer not yet taken or dropped.
  // The streamer's backlog covers a job from the cycle after its dispatch through the cycle
  // of its last push, and the offer registers hold that push from the next cycle.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      running[q] = job_backlog[q];
      for (int s = 0; s < STREAMS; s++) begin
        running[q] = running[q] | live_jobs[q][s];
      end
    end
  end

  // Store job limits at dispatch, and clear them once the job has no request left to grant
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (!rst_n) begin
          job_beats[q][j] <= '0;
          job_class[q][j] <= '0;
          largest[q][j]   <= '0;
        end else if (dispatch_valid && dispatch_queue == QUEUE_BITS'(q)
            && dispatch_slot == JSLOT_W'(j)) begin
          job_beats[q][j] <= dispatch_beats;
          job_class[q][j] <= dispatch_class;
          largest[q][j]   <= dispatch_largest;
        end else if (!running[q][j]) begin
          job_beats[q][j] <= '0;
          job_class[q][j] <= '0;
          largest[q][j]   <= '0;
        end
      end
    end
  end

  // Find the floors and the largest request of each queue over its job slots
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      beats_floor[q] = '0;
      class_floor[q] = '0;
      queue_largest[q] = '0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (job_beats[q][j] > beats_floor[q]) begin
          beats_floor[q] = job_beats[q][j];
        end
        if (job_class[q][j] > class_floor[q]) begin
          class_floor[q] = job_class[q][j];
        end
        if (largest[q][j] > queue_largest[q]) begin
          queue_largest[q] = largest[q][j];
        end
      end
    end
  end

  // Read the visited queue
  always_ff @(posedge clk) begin
    logic [WEIGHT_W-1:0] weight_pick;
    logic [QUANTUM_W-1:0] quantum_pick;
    logic [COST_W-1:0] largest_pick;
    weight_pick  = '0;
    quantum_pick = '0;
    largest_pick = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (visit[q]) begin
        weight_pick  = weight_pick | weight[q];
        quantum_pick = quantum_pick | quantum[q];
        largest_pick = largest_pick | queue_largest[q];
      end
    end
    read_weight  <= weight_pick;
    read_quantum <= quantum_pick;
    read_largest <= largest_pick;
  end

  // Multiply
  always_ff @(posedge clk) begin
    product <= read_weight * read_quantum;
    product_largest <= read_largest;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_visit <= '0;
      product_visit <= '0;
    end else begin
      read_visit <= visit;
      product_visit <= read_visit;
    end
  end

  // Write the credit and limit
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        credit[q] <= '0;
        limit[q]  <= '0;
      end else if (product_visit[q]) begin
        credit[q] <= product;
        limit[q]  <= DEFICIT_W'(product) + DEFICIT_W'(product_largest);
      end
    end
  end

endmodule
