// Two-stage free block search

module hgm_arb_block_search #(
    parameter int NUM_BLOCKS = 128,
    parameter bit FROM_TOP = 1'b1,
    parameter int GROUP_BLOCKS = 16,
    localparam int INDEX_BITS = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1,
    localparam int GROUP_SIZE = (NUM_BLOCKS < GROUP_BLOCKS) ? NUM_BLOCKS : GROUP_BLOCKS,
    localparam int GROUPS = (NUM_BLOCKS + GROUP_SIZE - 1) / GROUP_SIZE,
    localparam int LOCAL_BITS = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_BLOCKS-1:0] block_free,

    output logic                  found,
    output logic [INDEX_BITS-1:0] index
);

  logic [GROUPS*GROUP_SIZE-1:0] padded;
  logic [GROUPS-1:0] group_any;
  logic [LOCAL_BITS-1:0] group_local[GROUPS];

  assign padded = (GROUPS * GROUP_SIZE)'(block_free);

  // Stage 1: best block inside each group
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [LOCAL_BITS-1:0] best;
      best = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (FROM_TOP) begin
          if (padded[g*GROUP_SIZE+i]) begin
            best = LOCAL_BITS'(i);
          end
        end else if (padded[g*GROUP_SIZE+GROUP_SIZE-1-i]) begin
          best = LOCAL_BITS'(GROUP_SIZE - 1 - i);
        end
      end
      group_local[g] <= best;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_any <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any[g] <= |padded[g*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  end

  // Stage 2: best group
  always_comb begin
    int best_group;
    best_group = 0;
    for (int i = 0; i < GROUPS; i++) begin
      if (FROM_TOP) begin
        if (group_any[i]) begin
          best_group = i;
        end
      end else if (group_any[GROUPS-1-i]) begin
        best_group = GROUPS - 1 - i;
      end
    end
    found = |group_any;
    index = INDEX_BITS'(best_group * GROUP_SIZE + int'(group_local[best_group]));
  end

endmodule
