// Accumulator waiter order

module hgm_arb_waiters #(
    parameter  int NUM_QUEUES = 16,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_QUEUES-1:0] enter,
    input logic [QUEUE_BITS-1:0] enter_start,
    input logic [NUM_QUEUES-1:0] leave,

    output logic [NUM_QUEUES-1:0] waiting,
    output logic [NUM_QUEUES-1:0] head,
    output logic [NUM_QUEUES-1:0] allowed
);

  // older[i][j] is set when queue i joined before queue j
  logic [NUM_QUEUES-1:0] older[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] joining;
  logic [QUEUE_BITS-1:0] position[NUM_QUEUES];

  assign joining = enter & ~waiting & ~leave;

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

  // Oldest waiter
  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < NUM_QUEUES; j++) begin
        if (j != i && waiting[j] && older[j][i]) begin
          blocked = 1'b1;
        end
      end
      head[i] = waiting[i] && !blocked;
    end
    allowed = (waiting == '0) ? '1 : head;
  end

  // Membership and age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        older[i] <= '0;
      end
    end else begin
      waiting <= (waiting | joining) & ~leave;
      for (int i = 0; i < NUM_QUEUES; i++) begin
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
