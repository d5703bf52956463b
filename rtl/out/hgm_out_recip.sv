// Row count reciprocal

module hgm_out_recip #(
    parameter int PAYLOAD_W = 1,
    localparam int STEPS = 24
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [         31:0] in_count,
    input  logic [PAYLOAD_W-1:0] in_payload,
    output logic                 next_valid,
    output logic [PAYLOAD_W-1:0] next_payload,
    output logic                 out_valid,
    output logic [         31:0] out_recip,
    output logic [PAYLOAD_W-1:0] out_payload
);

  localparam logic [31:0] FP32_INF = 32'h7f80_0000;
  localparam logic [31:0] DIVISOR_POW2 = 32'h8000_0000;
  localparam int QUOT_W = STEPS + 1;

  function automatic logic [4:0] leading_zeros(input logic [31:0] value);
    logic [4:0] count;
    count = 5'd31;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        count = 5'(31 - i);
      end
    end
    return count;
  endfunction

  logic                 norm_valid;
  logic [         31:0] norm_divisor;
  logic [          7:0] norm_exponent;
  logic                 norm_zero;
  logic [PAYLOAD_W-1:0] norm_payload;

  logic                 step_valid    [STEPS+1];
  logic [         31:0] step_remainder[STEPS+1];
  logic [         31:0] step_divisor  [STEPS+1];
  logic [   QUOT_W-1:0] step_quotient [STEPS+1];
  logic [          7:0] step_exponent [STEPS+1];
  logic                 step_pow2     [STEPS+1];
  logic                 step_zero     [STEPS+1];
  logic [PAYLOAD_W-1:0] step_payload  [STEPS+1];

  // Normalize the count so that its leading one is bit 31
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    norm_divisor <= in_count << leading_zeros(in_count);
    norm_exponent <= 8'd95 + 8'(leading_zeros(in_count));
    norm_zero <= (in_count == '0);
    norm_payload <= in_payload;
  end

  // First quotient digit is always one for a divisor above 2^31
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid[0] <= 1'b0;
    end else begin
      step_valid[0] <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    step_remainder[0] <= 32'(33'h1_0000_0000 - {1'b0, norm_divisor});
    step_divisor[0] <= norm_divisor;
    step_quotient[0] <= QUOT_W'(1);
    step_exponent[0] <= norm_exponent;
    step_pow2[0] <= (norm_divisor == DIVISOR_POW2);
    step_zero[0] <= norm_zero;
    step_payload[0] <= norm_payload;
  end

  // Restoring recurrence, one quotient bit per stage
  for (genvar i = 1; i <= STEPS; i++) begin : g_step
    logic [32:0] doubled;
    // Bit 32 of a non-negative difference is always zero, because the remainder stays below the divisor
    /* verilator lint_off UNUSEDSIGNAL */
    logic [33:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        digit;

    assign doubled = {step_remainder[i-1], 1'b0};
    assign difference = {1'b0, doubled} - {2'b00, step_divisor[i-1]};
    assign digit = !difference[33];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_valid[i] <= 1'b0;
      end else begin
        step_valid[i] <= step_valid[i-1];
      end
    end

    always_ff @(posedge clk) begin
      step_remainder[i] <= digit ? difference[31:0] : doubled[31:0];
      step_divisor[i] <= step_divisor[i-1];
      step_quotient[i] <= {step_quotient[i-1][QUOT_W-2:0], digit};
      step_exponent[i] <= step_exponent[i-1];
      step_pow2[i] <= step_pow2[i-1];
      step_zero[i] <= step_zero[i-1];
      step_payload[i] <= step_payload[i-1];
    end
  end

  // The payload a cycle ahead, for table reads that line up with the result
  assign next_valid   = step_valid[STEPS];
  assign next_payload = step_payload[STEPS];

  // Round to nearest even and pack
  logic [23:0] significand;
  logic        round_bit;
  logic        sticky;
  // Bit 23 is the hidden bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 7:0] exponent;

  assign significand = step_quotient[STEPS][QUOT_W-1:1];
  assign round_bit = step_quotient[STEPS][0];
  assign sticky = (step_remainder[STEPS] != '0);
  assign rounded = {1'b0, significand} + 25'(round_bit && (sticky || significand[0]));
  assign exponent = step_exponent[STEPS] + 8'(rounded[24]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= step_valid[STEPS];
    end
  end

  always_ff @(posedge clk) begin
    if (step_zero[STEPS]) begin
      out_recip <= FP32_INF;
    end else if (step_pow2[STEPS]) begin
      out_recip <= {1'b0, step_exponent[STEPS] + 8'd1, 23'd0};
    end else begin
      out_recip <= {1'b0, exponent, rounded[24] ? 23'd0 : rounded[22:0]};
    end
    out_payload <= step_payload[STEPS];
  end

endmodule
