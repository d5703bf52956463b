// Free gather ID pool

module hgm_id_pool #(
    parameter  int NUM_TAGS = 128,
    localparam int TAG_BITS = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,

    // Next free ID, taken as a burst leaves
    output logic                id_valid,
    output logic [TAG_BITS-1:0] id,
    input  logic                take,

    // ID freed by the return buffer
    input logic                free_valid,
    input logic [TAG_BITS-1:0] free_id
);

  // IDs never used since reset come from a counter, then freed IDs in free order
  logic [TAG_BITS:0] fresh;
  logic fresh_left;
  logic refill;

  assign fresh_left = fresh != (TAG_BITS + 1)'(NUM_TAGS);
  assign refill = !id_valid || take;

  // Register the freed ID, which keeps the landing logic off the FIFO write decode
  logic freed_valid;
  logic [TAG_BITS-1:0] freed_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_valid <= 1'b0;
    end else begin
      freed_valid <= free_valid;
    end
  end

  always_ff @(posedge clk) begin
    freed_id <= free_id;
  end

  // Queue freed IDs. At most NUM_TAGS IDs exist, so the FIFO never fills
  logic queued_valid;
  logic [TAG_BITS-1:0] queued_id;

  hgm_fifo #(
      .WIDTH(TAG_BITS),
      .DEPTH(NUM_TAGS)
  ) u_freed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (freed_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (freed_id),
      .out_valid(queued_valid),
      .out_ready(refill && !fresh_left),
      .out_data (queued_id),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold the next ID in a register, so the burst entry and the AR take it from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_valid <= 1'b1;
      id <= '0;
      fresh <= (TAG_BITS + 1)'(1);
    end else if (refill) begin
      if (fresh_left) begin
        id_valid <= 1'b1;
        id <= fresh[TAG_BITS-1:0];
        fresh <= fresh + 1'b1;
      end else begin
        id_valid <= queued_valid;
        id <= queued_id;
      end
    end
  end

endmodule
