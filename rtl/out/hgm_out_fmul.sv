// Binary32 multiply, one lane

module hgm_out_fmul (
    input  logic        clk,
    input  logic        enable,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] product
);

  localparam logic [31:0] FP32_INF = 32'h7f80_0000;
  localparam int EXP_W = 11;
  localparam int STICKY_SHIFT_MAX = 26;

  function automatic logic [4:0] leading_zeros24(input logic [23:0] value);
    logic [4:0] count;
    count = 5'd23;
    for (int i = 0; i < 24; i++) begin
      if (value[i]) begin
        count = 5'(23 - i);
      end
    end
    return count;
  endfunction

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } special_t;

  // Unpack and normalize subnormal operands
  logic     [     23:0] a_significand;
  logic     [     23:0] b_significand;
  logic     [      4:0] a_shift;
  logic     [      4:0] b_shift;
  logic                 a_nan;
  logic                 b_nan;
  logic                 a_inf;
  logic                 b_inf;
  logic                 a_zero;
  logic                 b_zero;

  special_t             unpack_special;
  logic     [     23:0] unpack_a;
  logic     [     23:0] unpack_b;
  logic     [EXP_W-1:0] unpack_exponent;

  assign a_significand = {a[30:23] != 8'd0, a[22:0]};
  assign b_significand = {b[30:23] != 8'd0, b[22:0]};
  assign a_shift = leading_zeros24(a_significand);
  assign b_shift = leading_zeros24(b_significand);
  assign a_nan = (a[30:23] == 8'hff) && (a[22:0] != '0);
  assign b_nan = (b[30:23] == 8'hff) && (b[22:0] != '0);
  assign a_inf = (a[30:23] == 8'hff) && (a[22:0] == '0);
  assign b_inf = (b[30:23] == 8'hff) && (b[22:0] == '0);
  assign a_zero = (a[30:0] == '0);
  assign b_zero = (b[30:0] == '0);

  always_ff @(posedge clk) begin
    if (enable) begin
      unpack_special.nan <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
      unpack_special.infinite <= a_inf || b_inf;
      unpack_special.zero <= a_zero || b_zero;
      unpack_special.sign <= a[31] ^ b[31];
      unpack_a <= a_significand << a_shift;
      unpack_b <= b_significand << b_shift;
      unpack_exponent <= EXP_W'(a[30:23] == 8'd0 ? 8'd1 : a[30:23])
                       + EXP_W'(b[30:23] == 8'd0 ? 8'd1 : b[30:23])
                       - EXP_W'(a_shift) - EXP_W'(b_shift);
    end
  end

  // Partial products
  special_t             partial_special;
  logic     [     35:0] partial_low;
  logic     [     35:0] partial_high;
  logic     [EXP_W-1:0] partial_exponent;

  always_ff @(posedge clk) begin
    if (enable) begin
      partial_special <= unpack_special;
      partial_low <= unpack_a * unpack_b[11:0];
      partial_high <= unpack_a * unpack_b[23:12];
      partial_exponent <= unpack_exponent;
    end
  end

  // Full product
  special_t             full_special;
  logic     [     47:0] full_product;
  logic     [EXP_W-1:0] full_exponent;

  always_ff @(posedge clk) begin
    if (enable) begin
      full_special  <= partial_special;
      full_product  <= {12'd0, partial_low} + {partial_high, 12'd0};
      full_exponent <= partial_exponent;
    end
  end

  // Put the leading one at bit 47 and find the subnormal shift
  special_t             norm_special;
  logic     [     47:0] norm_product;
  logic     [EXP_W-1:0] norm_exponent;
  logic     [      4:0] norm_extra;
  logic     [EXP_W-1:0] biased;

  assign biased = full_exponent - EXP_W'(127) + EXP_W'(full_product[47]);

  always_ff @(posedge clk) begin
    if (enable) begin
      norm_special  <= full_special;
      norm_product  <= full_product[47] ? full_product : {full_product[46:0], 1'b0};
      norm_exponent <= biased;
      if (!biased[EXP_W-1] && biased != '0) begin
        norm_extra <= '0;
      end else if ($signed(biased) <= $signed(-EXP_W'(STICKY_SHIFT_MAX - 1))) begin
        norm_extra <= 5'(STICKY_SHIFT_MAX);
      end else begin
        norm_extra <= 5'(EXP_W'(1) - biased);
      end
    end
  end

  // Shift into the result position with a sticky bit
  special_t             shift_special;
  logic     [     23:0] shift_significand;
  logic                 shift_round;
  logic                 shift_sticky;
  logic     [EXP_W-1:0] shift_exponent;
  logic                 shift_subnormal;
  logic     [     47:0] shifted;
  logic     [     47:0] lost_mask;

  assign shifted   = norm_product >> norm_extra;
  assign lost_mask = ~(48'hffff_ffff_ffff << norm_extra);

  always_ff @(posedge clk) begin
    if (enable) begin
      shift_special <= norm_special;
      shift_significand <= shifted[47:24];
      shift_round <= shifted[23];
      shift_sticky <= (shifted[22:0] != '0) || ((norm_product & lost_mask) != '0);
      shift_exponent <= norm_exponent;
      shift_subnormal <= (norm_extra != '0);
    end
  end

  // Round to nearest even and pack
  logic [24:0] rounded;
  logic [31:0] magnitude;
  logic [31:0] exponent_field;

  assign rounded = {1'b0, shift_significand}
                 + 25'(shift_round && (shift_sticky || shift_significand[0]));
  assign exponent_field = shift_subnormal ? 32'd0 : {shift_exponent[8:0] - 9'd1, 23'd0};
  assign magnitude = exponent_field + 32'(rounded);

  always_ff @(posedge clk) begin
    if (enable) begin
      if (shift_special.nan) begin
        product <= hgm_pkg::FP32_QNAN;
      end else if (shift_special.infinite) begin
        product <= {shift_special.sign, FP32_INF[30:0]};
      end else if (shift_special.zero) begin
        product <= {shift_special.sign, 31'd0};
      end else if (!shift_subnormal && (shift_exponent >= EXP_W'(255) || magnitude >= FP32_INF)) begin
        product <= {shift_special.sign, FP32_INF[30:0]};
      end else begin
        product <= {shift_special.sign, magnitude[30:0]};
      end
    end
  end

endmodule
