// First waiter's claim on the shared space

module hgm_arb_claim
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int ACC_VECTORS = 256,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int ACC_BITS = $clog2(ACC_VECTORS),
    localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE
) (
    input logic clk,
    input logic rst_n,

    // Shared vectors in use, and the first waiter with the size of its block
    input logic [SHARED_VECTORS-1:0] used,
    input logic [    NUM_QUEUES-1:0] first,
    input logic [   ACC_CLASS_W-1:0] first_class,

    output logic                      claim_valid,
    output logic [    QUEUE_BITS-1:0] claim_queue,
    output logic [      ACC_BITS-1:0] claim_base,
    output logic [   ACC_CLASS_W-1:0] claim_class,
    output logic [SHARED_VECTORS-1:0] claim_mask,
    output logic                      claim_starting,
    output logic                      claim_empty
);

  localparam int GROUP = ACC_RESERVED_PER_QUEUE;
  localparam int GROUPS = SHARED_VECTORS / GROUP;
  localparam int GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int LOCAL_BITS = $clog2(GROUP);
  localparam int USED_W = $clog2(GROUP + 1);

  logic [NUM_QUEUES-1:0] owner;
  logic [NUM_QUEUES-1:0] search_first;
  logic [ACC_CLASS_W-1:0] search_class;
  logic [USED_W-1:0] group_count[GROUPS];
  logic [LOCAL_BITS-1:0] group_local[GROUPS];
  logic [ACC_BITS-1:0] best_base;
  logic [QUEUE_BITS-1:0] owner_queue;
  logic held;
  logic held_next;
  logic held_before;

  // Stage 1: least used region of the class inside each group of eight vectors, the lowest
  // on a tie
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [USED_W-1:0] best_count[ACC_CLASSES];
      logic [LOCAL_BITS-1:0] best_local[ACC_CLASSES];
      for (int c = 0; c < ACC_CLASSES; c++) begin
        best_count[c] = USED_W'(GROUP);
        best_local[c] = '0;
        for (int r = 0; r < (GROUP >> c); r++) begin
          logic [USED_W-1:0] count;
          count = '0;
          for (int v = 0; v < (1 << c); v++) begin
            count = count + USED_W'(used[g*GROUP+(r<<c)+v]);
          end
          if (count < best_count[c]) begin
            best_count[c] = count;
            best_local[c] = LOCAL_BITS'(r << c);
          end
        end
      end
      group_count[g] <= best_count[first_class];
      group_local[g] <= best_local[first_class];
    end
    search_class <= first_class;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_first <= '0;
    end else begin
      search_first <= first;
    end
  end

  // Stage 2: least used group, the lowest on a tie
  always_comb begin
    logic [USED_W-1:0] best_count;
    logic [GROUP_BITS-1:0] best_group;
    best_count = group_count[0];
    best_group = '0;
    for (int g = 1; g < GROUPS; g++) begin
      if (group_count[g] < best_count) begin
        best_count = group_count[g];
        best_group = GROUP_BITS'(g);
      end
    end
    best_base = (ACC_BITS'(best_group) << LOCAL_BITS) | ACC_BITS'(group_local[best_group]);
  end

  always_comb begin
    owner_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (first[q]) begin
        owner_queue = owner_queue | QUEUE_BITS'(q);
      end
    end
  end

  // Hold the claim while the first waiter stays. A new first waiter drops it and takes
  // the search result that was started for it.
  assign held_next = first == owner && first != '0 && (held || search_first == first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= '0;
      held <= 1'b0;
      held_before <= 1'b0;
    end else begin
      owner <= first;
      held <= held_next;
      held_before <= held;
    end
    if (!held) begin
      claim_queue <= owner_queue;
      claim_base  <= best_base;
      claim_class <= search_class;
    end
  end

  // A claim made as its owner left lapses at once
  assign claim_valid = held && first[claim_queue];

  // Candidates found before the claim was held for two cycles may lie inside it
  assign claim_starting = held_next && !(held && held_before);

  // Vectors of the claim, one group of eight selected
  always_comb begin
    logic [GROUP-1:0] local_mask;
    local_mask = GROUP'((1 << (1 << claim_class)) - 1) << claim_base[LOCAL_BITS-1:0];
    for (int g = 0; g < GROUPS; g++) begin
      claim_mask[g*GROUP+:GROUP] = (claim_valid
          && claim_base[ACC_BITS-1:LOCAL_BITS] == (ACC_BITS - LOCAL_BITS)'(g)) ? local_mask : '0;
    end
  end

  // Empty claim, registered, and only for the claim it was found for
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_empty <= 1'b0;
    end else begin
      claim_empty <= held && first == owner && (used & claim_mask) == '0;
    end
  end

endmodule
