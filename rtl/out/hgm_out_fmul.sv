// Binary32 multiply by the shared scale, one lane

module hgm_out_fmul
  import hgm_out_pkg::*;
(
    input  logic                        clk,
    input  logic                        enable,
    input  logic        [         31:0] a,
    input  fmul_scale_t                 scale,
    input  logic        [         23:0] scale_significand,
    input  logic        [         25:0] scale_triple,
    input  logic        [FMUL_TZ_W-1:0] scale_zeros,
    output logic        [         31:0] product
);

  localparam logic [31:0] FP32_INF = 32'h7f80_0000;
  localparam int EXP_W = FMUL_EXP_W;
  localparam int STICKY_SHIFT_MAX = 26;
  localparam int STICKY_W = FMUL_TZ_W + 1;
  localparam int DIGITS = 12;
  localparam int ROW_W = 26;
  localparam int PROD_W = 48;

  // Carry-save add of three rows, carry in the upper half
  function automatic logic [2*PROD_W-1:0] add3(
      input logic [PROD_W-1:0] x, input logic [PROD_W-1:0] y, input logic [PROD_W-1:0] z);
    logic [PROD_W-1:0] carry;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
    return {carry, x ^ y ^ z};
  endfunction

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } special_t;

  // Unpack and normalize a subnormal operand
  logic     [     23:0] a_significand;
  logic     [      4:0] a_shift;
  logic                 a_nan;
  logic                 a_inf;
  logic                 a_zero;

  special_t             unpack_special;
  logic     [     23:0] unpack_a;
  logic     [EXP_W-1:0] unpack_exponent;

  assign a_significand = {a[30:23] != 8'd0, a[22:0]};
  assign a_shift = leading_zeros24(a_significand);
  assign a_nan = (a[30:23] == 8'hff) && (a[22:0] != '0);
  assign a_inf = (a[30:23] == 8'hff) && (a[22:0] == '0);
  assign a_zero = (a[30:0] == '0);

  always_ff @(posedge clk) begin
    if (enable) begin
      unpack_special.nan <= a_nan || scale.nan || (a_inf && scale.zero) || (a_zero && scale.infinite);
      unpack_special.infinite <= a_inf || scale.infinite;
      unpack_special.zero <= a_zero || scale.zero;
      unpack_special.sign <= a[31] ^ scale.sign;
      unpack_a <= a_significand << a_shift;
      unpack_exponent <= EXP_W'(a[30:23] == 8'd0 ? 8'd1 : a[30:23]) - EXP_W'(a_shift)
                       + scale.exponent;
    end
  end

  // Radix-4 rows from the shared multiples of the scale, reduced to two.
  // The carry out of bit 47 is dropped, which is exact because the product fits.
  logic [PROD_W-1:0] rows[DIGITS];
  logic [PROD_W-1:0] level1[8];
  logic [PROD_W-1:0] level2[6];
  logic [PROD_W-1:0] level3[4];
  logic [PROD_W-1:0] level4[3];
  logic [PROD_W-1:0] level5[2];

  always_comb begin
    for (int k = 0; k < DIGITS; k++) begin
      logic [ROW_W-1:0] row;
      unique case (unpack_a[2*k+:2])
        2'd0: row = '0;
        2'd1: row = ROW_W'(scale_significand);
        2'd2: row = ROW_W'({scale_significand, 1'b0});
        default: row = scale_triple;
      endcase
      rows[k] = PROD_W'(row) << (2 * k);
    end
    for (int g = 0; g < 4; g++) begin
      {level1[2*g+1], level1[2*g]} = add3(rows[3*g], rows[3*g+1], rows[3*g+2]);
    end
    for (int g = 0; g < 2; g++) begin
      {level2[2*g+1], level2[2*g]} = add3(level1[3*g], level1[3*g+1], level1[3*g+2]);
    end
    level2[4] = level1[6];
    level2[5] = level1[7];
    for (int g = 0; g < 2; g++) begin
      {level3[2*g+1], level3[2*g]} = add3(level2[3*g], level2[3*g+1], level2[3*g+2]);
    end
    {level4[1], level4[0]} = add3(level3[0], level3[1], level3[2]);
    level4[2] = level3[3];
    {level5[1], level5[0]} = add3(level4[0], level4[1], level4[2]);
  end

  // Product in carry-save form, and the trailing zeros of the exact product
  special_t                 partial_special;
  logic     [   PROD_W-1:0] partial_sum;
  logic     [   PROD_W-1:0] partial_carry;
  logic     [    EXP_W-1:0] partial_exponent;
  logic     [FMUL_TZ_W-1:0] partial_zeros;

  always_ff @(posedge clk) begin
    if (enable) begin
      partial_special <= unpack_special;
      partial_sum <= level5[0];
      partial_carry <= level5[1];
      partial_exponent <= unpack_exponent;
      partial_zeros <= FMUL_TZ_W'(trailing_zeros24(unpack_a)) + scale_zeros;
    end
  end

  // Full product
  special_t                 full_special;
  logic     [         47:0] full_product;
  logic     [    EXP_W-1:0] full_exponent;
  logic     [FMUL_TZ_W-1:0] full_zeros;

  always_ff @(posedge clk) begin
    if (enable) begin
      full_special  <= partial_special;
      full_product  <= partial_sum + partial_carry;
      full_exponent <= partial_exponent;
      full_zeros    <= partial_zeros;
    end
  end

  // Put the leading one at bit 47 and find the subnormal shift
  special_t                 norm_special;
  // Bits below the round position count only through the trailing zeros
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [         47:0] norm_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    EXP_W-1:0] norm_exponent;
  logic     [          4:0] norm_extra;
  logic     [FMUL_TZ_W-1:0] norm_zeros;
  logic     [    EXP_W-1:0] biased;

  assign biased = full_exponent - EXP_W'(127) + EXP_W'(full_product[47]);

  always_ff @(posedge clk) begin
    if (enable) begin
      norm_special  <= full_special;
      norm_product  <= full_product[47] ? full_product : {full_product[46:0], 1'b0};
      norm_exponent <= biased;
      norm_zeros    <= full_zeros + FMUL_TZ_W'(!full_product[47]);
      if (!biased[EXP_W-1] && biased != '0) begin
        norm_extra <= '0;
      end else if ($signed(biased) <= $signed(-EXP_W'(STICKY_SHIFT_MAX - 1))) begin
        norm_extra <= 5'(STICKY_SHIFT_MAX);
      end else begin
        norm_extra <= 5'(EXP_W'(1) - biased);
      end
    end
  end

  // Shift into the result position. Every bit below the round bit is set
  // somewhere only if the product has fewer trailing zeros than that
  // position, so the sticky bit needs no mask of the shifted-out bits.
  special_t             shift_special;
  logic     [     23:0] shift_significand;
  logic                 shift_round;
  logic                 shift_sticky;
  logic     [EXP_W-1:0] shift_exponent;
  logic                 shift_subnormal;
  logic     [     24:0] shifted;

  assign shifted = norm_product[47:23] >> norm_extra;

  always_ff @(posedge clk) begin
    if (enable) begin
      shift_special <= norm_special;
      shift_significand <= shifted[24:1];
      shift_round <= shifted[0];
      shift_sticky <= STICKY_W'(norm_zeros) < STICKY_W'(23) + STICKY_W'(norm_extra);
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
