// Two-entry skid buffer with visible entries

module hgm_dp_skid #(
    parameter int WIDTH = 32,
    parameter int SPARE_VIEW_W = WIDTH,
    parameter int READY_COPIES = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    output logic [READY_COPIES-1:0] in_ready,
    input  logic [       WIDTH-1:0] in_data,
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic [       WIDTH-1:0] out_data,
    output logic                    spare_valid,
    output logic [SPARE_VIEW_W-1:0] spare_view
);

  logic main_full;
  logic spare_full;
  logic [WIDTH-1:0] main_data;
  logic [WIDTH-1:0] spare_data;

  assign out_valid = main_full;
  assign out_data = main_data;
  assign spare_valid = spare_full;
  assign spare_view = spare_data[SPARE_VIEW_W-1:0];

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_full  <= 1'b0;
      spare_full <= 1'b0;
    end else if (out_ready || !main_full) begin
      main_full  <= spare_full || in_valid;
      spare_full <= 1'b0;
    end else if (in_valid && !spare_full) begin
      spare_full <= 1'b1;
    end
  end

  // Copies of in_ready for separate groups of loads. The keep attribute
  // stops synthesis from merging the identical flops back into one net.
  logic [READY_COPIES-1:0] spare_copy;

  assign spare_copy[0] = spare_full;

  for (genvar copy = 1; copy < READY_COPIES; copy++) begin : g_ready
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spare_copy[copy] <= 1'b0;
      end else if (out_ready || !main_full) begin
        spare_copy[copy] <= 1'b0;
      end else if (in_valid && !spare_full) begin
        spare_copy[copy] <= 1'b1;
      end
    end
  end

  assign in_ready = ~spare_copy;

  // Entries
  always_ff @(posedge clk) begin
    if (out_ready || !main_full) begin
      main_data <= spare_full ? spare_data : in_data;
    end
    if (in_valid && !spare_full && main_full && !out_ready) begin
      spare_data <= in_data;
    end
  end

endmodule
