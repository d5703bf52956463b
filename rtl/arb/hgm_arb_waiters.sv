// Accumulator waiter order

module hgm_arb_waiters
  import hgm_pkg::*;
#(
    parameter  int NUM_QUEUES = 16,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    // First request of each queue that found no block, and the order of same-cycle joins
    input logic [ NUM_QUEUES-1:0] enter,
    input logic [    JSLOT_W-1:0] enter_job   [NUM_QUEUES],
    input logic [   STREAM_W-1:0] enter_stream[NUM_QUEUES],
    input logic [ACC_CLASS_W-1:0] enter_class [NUM_QUEUES],
    input logic [ QUEUE_BITS-1:0] enter_start,

    // Block grants and withdrawals
    input logic                  take_valid,
    input logic [QUEUE_BITS-1:0] take_queue,
    input logic [  STREAM_W-1:0] take_stream,
    input logic [ JOB_SLOTS-1:0] abort_jobs [NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] abort_flush,

    // Eligibility of the waiting request
    input logic [   STREAMS-1:0] head_fits[NUM_QUEUES],
    input logic [ JOB_SLOTS-1:0] barred   [NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] under,

    output logic [ NUM_QUEUES-1:0] waiting,
    output logic [   STREAM_W-1:0] waiting_stream[NUM_QUEUES],
    output logic [ACC_CLASS_W-1:0] waiting_class [NUM_QUEUES],
    output logic [ NUM_QUEUES-1:0] under_waiting,
    output logic [ NUM_QUEUES-1:0] first
);

  // older[i][j] is set when queue i joined before queue j
  logic [NUM_QUEUES-1:0] older[NUM_QUEUES];
  logic [JSLOT_W-1:0] waiting_job[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] eligible_before;
  logic [NUM_QUEUES-1:0] leave;
  logic [NUM_QUEUES-1:0] joining;
  logic [NUM_QUEUES-1:0] candidates;
  logic [NUM_QUEUES-1:0] chosen;
  logic [QUEUE_BITS-1:0] position[NUM_QUEUES];

  // Leave at the grant of the waiting stream's block, or when the request is withdrawn
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      leave[q] = (take_valid && take_queue == QUEUE_BITS'(q) && take_stream == waiting_stream[q])
          || abort_jobs[q][waiting_job[q]] || abort_flush[q];
    end
  end

  // A join and a leave in one cycle leave the queue out. The leave is kept off the age
  // matrix, which a later join rewrites anyway.
  assign joining = enter & ~waiting;

  // Order simultaneous joins by their distance from enter_start
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q >= int'(enter_start)) begin
        position[q] = QUEUE_BITS'(q - int'(enter_start));
      end else begin
        position[q] = QUEUE_BITS'(q + NUM_QUEUES - int'(enter_start));
      end
    end
  end

  // Eligible while the request fits its caps and the job is not aborted. The gate on
  // over-share queues takes the eligibility of the cycle before, to keep the caps off the
  // grant path.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = waiting[q] && !barred[q][waiting_job[q]] && head_fits[q][waiting_stream[q]];
    end
  end

  always_ff @(posedge clk) begin
    eligible_before <= rst_n ? eligible : '0;
  end

  assign under_waiting = eligible_before & waiting & under;
  assign first = chosen & waiting;

  always_comb begin
    candidates = ((eligible & under) != '0) ? eligible & under : eligible;
  end

  // First waiter, registered, so it trails the eligibility by one cycle. A choice that falls
  // on a waiter leaving in that cycle reads as no first waiter, which keeps the grant off
  // this path at the cost of one cycle without a claim.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      logic passed;
      passed = 1'b0;
      for (int j = 0; j < NUM_QUEUES; j++) begin
        if (j != i && candidates[j] && older[j][i]) begin
          passed = 1'b1;
        end
      end
      if (!rst_n) begin
        chosen[i] <= 1'b0;
      end else begin
        chosen[i] <= candidates[i] && !passed;
      end
    end
  end

  // Membership, request and age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        older[i] <= '0;
        waiting_job[i] <= '0;
        waiting_stream[i] <= '0;
        waiting_class[i] <= '0;
      end
    end else begin
      waiting <= (waiting | joining) & ~leave;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (joining[i]) begin
          waiting_job[i] <= enter_job[i];
          waiting_stream[i] <= enter_stream[i];
          waiting_class[i] <= enter_class[i];
        end
        for (int j = 0; j < NUM_QUEUES; j++) begin
          if (joining[i] && joining[j]) begin
            older[i][j] <= position[i] < position[j];
          end else if (joining[j]) begin
            older[i][j] <= 1'b1;
          end else if (joining[i]) begin
            older[i][j] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
