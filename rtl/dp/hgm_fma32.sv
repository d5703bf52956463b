// Binary32 fused multiply-add lane

module hgm_fma32
  import hgm_pkg::FP32_QNAN;
  import hgm_dp_pkg::FMA_LATENCY;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        advance,
    input  logic        in_valid,
    input  logic        op_max,
    input  logic [31:0] a,
    input  logic [31:0] b,
    input  logic [31:0] addend,
    output logic        out_valid,
    output logic [31:0] result
);

  localparam int MANT_W = 24;
  localparam int PROD_W = 48;
  localparam int EXP_W = 11;
  localparam int LZ24_W = 5;
  localparam int WIN_W = 75;
  localparam int LOW_W = 38;
  localparam int HIGH_W = WIN_W - LOW_W;
  localparam int PROD_HIGH_W = PROD_W - LOW_W + 1;
  localparam int ALIGN_W = WIN_W + MANT_W - 1;
  localparam int STICKY_W = ALIGN_W - WIN_W + 1;
  localparam int SHIFT_W = 7;
  localparam int MAX_ALIGN_SHIFT = 74;
  localparam int MAX_NORM_SHIFT = 75;
  localparam int BIAS = 127;
  localparam int TOP_GAP = 27;
  localparam int MANT_LSB = WIN_W - MANT_W;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Subnormals and zeros take the exponent of the smallest normal
  function automatic exp_t effective_exp(logic [7:0] field);
    return (field == 8'd0) ? exp_t'(1) : exp_t'({3'b000, field});
  endfunction

  // Valid pipeline
  logic [FMA_LATENCY:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[FMA_LATENCY-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[FMA_LATENCY];

  // Stage 0: unpack a and b

  logic [MANT_W-1:0] a_mant_raw;
  logic [MANT_W-1:0] b_mant_raw;
  logic [LZ24_W-1:0] a_lz;
  logic [LZ24_W-1:0] b_lz;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;

  assign a_mant_raw = {a[30:23] != 8'd0, a[22:0]};
  assign b_mant_raw = {b[30:23] != 8'd0, b[22:0]};
  assign a_zero = a[30:0] == 31'd0;
  assign b_zero = b[30:0] == 31'd0;
  assign a_inf = a[30:23] == 8'hff && a[22:0] == 23'd0;
  assign b_inf = b[30:23] == 8'hff && b[22:0] == 23'd0;
  assign a_nan = a[30:23] == 8'hff && a[22:0] != 23'd0;
  assign b_nan = b[30:23] == 8'hff && b[22:0] != 23'd0;

  hgm_lzc #(
      .WIDTH(MANT_W)
  ) u_a_lzc (
      .bits (a_mant_raw),
      .count(a_lz)
  );

  hgm_lzc #(
      .WIDTH(MANT_W)
  ) u_b_lzc (
      .bits (b_mant_raw),
      .count(b_lz)
  );

  logic [MANT_W-1:0] s1_a_mant;
  logic [MANT_W-1:0] s1_b_mant;
  exp_t s1_a_exp;
  exp_t s1_b_exp;
  logic s1_prod_sign;
  logic s1_prod_zero;
  logic s1_prod_inf;
  logic s1_prod_nan;
  logic s1_b_nan;
  logic [31:0] s1_b;
  logic s1_op_max;

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_a_mant <= a_mant_raw << a_lz;
      s1_b_mant <= b_mant_raw << b_lz;
      s1_a_exp <= effective_exp(a[30:23]) - exp_t'(a_lz);
      s1_b_exp <= effective_exp(b[30:23]) - exp_t'(b_lz);
      s1_prod_sign <= a[31] ^ b[31];
      s1_prod_zero <= a_zero || b_zero;
      s1_prod_inf <= a_inf || b_inf;
      s1_prod_nan <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
      s1_b_nan <= b_nan;
      s1_b <= b;
      s1_op_max <= op_max;
    end
  end

  // Stage 1: partial products

  logic [31:0] s2_pp_low;
  logic [23:0] s2_pp_cross_a;
  logic [23:0] s2_pp_cross_b;
  logic [15:0] s2_pp_high;
  exp_t s2_prod_exp;
  logic s2_prod_sign;
  logic s2_prod_zero;
  logic s2_prod_inf;
  logic s2_prod_nan;
  logic s2_b_nan;
  logic [31:0] s2_b;
  logic s2_op_max;

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_pp_low <= 32'(s1_a_mant[15:0]) * 32'(s1_b_mant[15:0]);
      s2_pp_cross_a <= 24'(s1_a_mant[15:0]) * 24'(s1_b_mant[23:16]);
      s2_pp_cross_b <= 24'(s1_a_mant[23:16]) * 24'(s1_b_mant[15:0]);
      s2_pp_high <= 16'(s1_a_mant[23:16]) * 16'(s1_b_mant[23:16]);
      s2_prod_exp <= s1_a_exp + s1_b_exp - exp_t'(BIAS);
      s2_prod_sign <= s1_prod_sign;
      s2_prod_zero <= s1_prod_zero;
      s2_prod_inf <= s1_prod_inf;
      s2_prod_nan <= s1_prod_nan;
      s2_b_nan <= s1_b_nan;
      s2_b <= s1_b;
      s2_op_max <= s1_op_max;
    end
  end

  // Stage 2: cross products

  logic [31:0] s3_pp_low;
  logic [24:0] s3_pp_cross;
  logic [15:0] s3_pp_high;
  exp_t s3_prod_exp;
  exp_t s3_shift_base;
  logic s3_prod_sign;
  logic s3_prod_zero;
  logic s3_prod_inf;
  logic s3_prod_nan;
  logic s3_b_nan;
  logic [31:0] s3_b;
  logic s3_op_max;

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_pp_low <= s2_pp_low;
      s3_pp_cross <= 25'(s2_pp_cross_a) + 25'(s2_pp_cross_b);
      s3_pp_high <= s2_pp_high;
      s3_prod_exp <= s2_prod_exp;
      s3_shift_base <= s2_prod_exp + exp_t'(TOP_GAP);
      s3_prod_sign <= s2_prod_sign;
      s3_prod_zero <= s2_prod_zero;
      s3_prod_inf <= s2_prod_inf;
      s3_prod_nan <= s2_prod_nan;
      s3_b_nan <= s2_b_nan;
      s3_b <= s2_b;
      s3_op_max <= s2_op_max;
    end
  end

  // Stage 3: product, addend placement, special results

  logic [PROD_W-1:0] product;
  logic [MANT_W-1:0] c_mant;
  exp_t c_exp;
  logic c_zero;
  logic c_inf;
  logic c_nan;
  exp_t align_raw;
  logic clamp_top;
  logic [SHIFT_W-1:0] align_shift;
  exp_t window_exp;
  logic tiny_product;
  logic eff_sub;
  logic [31:0] b_key;
  logic [31:0] c_key;
  logic [31:0] max_value;
  logic special;
  logic [31:0] special_value;

  assign product = {{s3_pp_high, s3_pp_low[31:16]} + 32'(s3_pp_cross), s3_pp_low[15:0]};

  // Unpack the addend
  assign c_mant = {addend[30:23] != 8'd0, addend[22:0]};
  assign c_exp = effective_exp(addend[30:23]);
  assign c_zero = addend[30:0] == 31'd0;
  assign c_inf = addend[30:23] == 8'hff && addend[22:0] == 23'd0;
  assign c_nan = addend[30:23] == 8'hff && addend[22:0] != 23'd0;
  assign eff_sub = s3_prod_sign ^ addend[31];

  // The addend sits at the top of the window when it is more than 27
  // binades above the product, and the product then only rounds as a
  // sticky term. A zero product keeps the addend at the top too.
  assign align_raw = s3_shift_base - c_exp;
  assign clamp_top = s3_prod_zero || (!c_zero && align_raw < 0);
  always_comb begin
    if (clamp_top || align_raw < 0) begin
      align_shift = '0;
    end else if (align_raw > exp_t'(MAX_ALIGN_SHIFT)) begin
      align_shift = SHIFT_W'(MAX_ALIGN_SHIFT);
    end else begin
      align_shift = SHIFT_W'(align_raw);
    end
  end
  assign window_exp = clamp_top ? c_exp - exp_t'(TOP_GAP) : s3_prod_exp;

  // A product below a quarter of the smallest subnormal added to zero
  // rounds to a zero of its own sign
  assign tiny_product = c_zero && !s3_prod_zero && s3_prod_exp < -exp_t'(TOP_GAP - 1);

  // Max orders keys so that +0 is above -0
  assign b_key = s3_b[31] ? ~s3_b : {1'b1, s3_b[30:0]};
  assign c_key = addend[31] ? ~addend : {1'b1, addend[30:0]};
  assign max_value = (b_key > c_key) ? s3_b : addend;

  // Resolve results that bypass the adder
  always_comb begin
    special = 1'b1;
    special_value = FP32_QNAN;
    if (s3_op_max) begin
      if (!(s3_b_nan || c_nan)) begin
        special_value = max_value;
      end
    end else if (s3_prod_nan || c_nan || (s3_prod_inf && c_inf && eff_sub)) begin
      special_value = FP32_QNAN;
    end else if (s3_prod_inf) begin
      special_value = {s3_prod_sign, 8'hff, 23'd0};
    end else if (c_inf) begin
      special_value = {addend[31], 8'hff, 23'd0};
    end else if (tiny_product) begin
      special_value = {s3_prod_sign, 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  logic [PROD_W-1:0] s4_product;
  logic [MANT_W-1:0] s4_c_mant;
  logic [SHIFT_W-1:0] s4_align_shift;
  exp_t s4_window_exp;
  logic s4_prod_sign;
  logic s4_c_sign;
  logic s4_eff_sub;
  logic s4_special;
  logic [31:0] s4_special_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_product <= product;
      s4_c_mant <= c_mant;
      s4_align_shift <= align_shift;
      s4_window_exp <= window_exp;
      s4_prod_sign <= s3_prod_sign;
      s4_c_sign <= addend[31];
      s4_eff_sub <= eff_sub;
      s4_special <= special;
      s4_special_value <= special_value;
    end
  end

  // Stage 4: align the addend

  logic [ALIGN_W-1:0] c_aligned;
  logic [WIN_W-1:0] c_window;
  exp_t norm_limit_raw;
  logic [SHIFT_W-1:0] norm_limit;

  assign c_aligned = {s4_c_mant, {(ALIGN_W - MANT_W) {1'b0}}} >> s4_align_shift;
  assign c_window = {c_aligned[ALIGN_W-1-:WIN_W-1], |c_aligned[STICKY_W-1:0]};

  // Normalization may not take the exponent below the subnormal range
  assign norm_limit_raw = s4_window_exp + exp_t'(TOP_GAP - 1);
  always_comb begin
    if (norm_limit_raw < 0) begin
      norm_limit = '0;
    end else if (norm_limit_raw > exp_t'(MAX_NORM_SHIFT)) begin
      norm_limit = SHIFT_W'(MAX_NORM_SHIFT);
    end else begin
      norm_limit = SHIFT_W'(norm_limit_raw);
    end
  end

  logic [PROD_W-1:0] s5_product;
  logic [WIN_W-1:0] s5_c_window;
  logic [SHIFT_W-1:0] s5_norm_limit;
  exp_t s5_exp_base;
  logic s5_prod_sign;
  logic s5_c_sign;
  logic s5_eff_sub;
  logic s5_special;
  logic [31:0] s5_special_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_product <= s4_product;
      s5_c_window <= c_window;
      s5_norm_limit <= norm_limit;
      s5_exp_base <= s4_window_exp + exp_t'(TOP_GAP);
      s5_prod_sign <= s4_prod_sign;
      s5_c_sign <= s4_c_sign;
      s5_eff_sub <= s4_eff_sub;
      s5_special <= s4_special;
      s5_special_value <= s4_special_value;
    end
  end

  // Stage 5: low half of the add

  logic [LOW_W-1:0] p_low;
  logic [LOW_W-1:0] addend_low;
  logic [  LOW_W:0] sum_low;
  logic [  LOW_W:0] dif_low;

  // The product occupies window bits 48 to 1 and bit 0 is the sticky bit
  assign p_low = {s5_product[LOW_W-2:0], 1'b0};
  assign addend_low = s5_eff_sub ? ~s5_c_window[LOW_W-1:0] : s5_c_window[LOW_W-1:0];
  assign sum_low = {1'b0, p_low} + {1'b0, addend_low} + (LOW_W + 1)'(s5_eff_sub);
  assign dif_low = {1'b0, s5_c_window[LOW_W-1:0]} + {1'b0, ~p_low} + (LOW_W + 1)'(1);

  logic [LOW_W-1:0] s6_sum_low;
  logic [LOW_W-1:0] s6_dif_low;
  logic s6_sum_carry;
  logic s6_dif_carry;
  logic [PROD_HIGH_W-1:0] s6_p_high;
  logic [HIGH_W-1:0] s6_c_high;
  logic [SHIFT_W-1:0] s6_norm_limit;
  exp_t s6_exp_base;
  logic s6_prod_sign;
  logic s6_c_sign;
  logic s6_eff_sub;
  logic s6_special;
  logic [31:0] s6_special_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      s6_sum_low <= sum_low[LOW_W-1:0];
      s6_dif_low <= dif_low[LOW_W-1:0];
      s6_sum_carry <= sum_low[LOW_W];
      s6_dif_carry <= dif_low[LOW_W];
      s6_p_high <= s5_product[PROD_W-1:LOW_W-1];
      s6_c_high <= s5_c_window[WIN_W-1:LOW_W];
      s6_norm_limit <= s5_norm_limit;
      s6_exp_base <= s5_exp_base;
      s6_prod_sign <= s5_prod_sign;
      s6_c_sign <= s5_c_sign;
      s6_eff_sub <= s5_eff_sub;
      s6_special <= s5_special;
      s6_special_value <= s5_special_value;
    end
  end

  // Stage 6: high half of the add

  logic [HIGH_W-1:0] p_high;
  logic [HIGH_W-1:0] addend_high;
  logic [HIGH_W:0] sum_high;
  logic [HIGH_W-1:0] dif_high;
  logic negative;

  assign p_high = HIGH_W'(s6_p_high);
  assign addend_high = s6_eff_sub ? ~s6_c_high : s6_c_high;
  assign sum_high = {1'b0, p_high} + {1'b0, addend_high} + (HIGH_W + 1)'(s6_sum_carry);
  assign dif_high = s6_c_high + ~p_high + HIGH_W'(s6_dif_carry);

  // An effective subtraction without carry out went negative
  assign negative = s6_eff_sub && !sum_high[HIGH_W];

  logic [WIN_W-1:0] s7_window;
  logic s7_sign;
  logic [SHIFT_W-1:0] s7_norm_limit;
  exp_t s7_exp_base;
  logic s7_prod_sign;
  logic s7_eff_sub;
  logic s7_special;
  logic [31:0] s7_special_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      s7_window <= negative ? {dif_high, s6_dif_low} : {sum_high[HIGH_W-1:0], s6_sum_low};
      s7_sign <= negative ? s6_c_sign : s6_prod_sign;
      s7_norm_limit <= s6_norm_limit;
      s7_exp_base <= s6_exp_base;
      s7_prod_sign <= s6_prod_sign;
      s7_eff_sub <= s6_eff_sub;
      s7_special <= s6_special;
      s7_special_value <= s6_special_value;
    end
  end

  // Stage 7: normalization amount

  logic [SHIFT_W-1:0] window_lz;

  hgm_lzc #(
      .WIDTH(WIN_W)
  ) u_window_lzc (
      .bits (s7_window),
      .count(window_lz)
  );

  logic [WIN_W-1:0] s8_window;
  logic [SHIFT_W-1:0] s8_norm_shift;
  logic s8_zero;
  logic s8_sign;
  exp_t s8_exp_base;
  logic s8_zero_sign;
  logic s8_special;
  logic [31:0] s8_special_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      s8_window <= s7_window;
      s8_norm_shift <= (window_lz > s7_norm_limit) ? s7_norm_limit : window_lz;
      s8_zero <= window_lz == SHIFT_W'(WIN_W);
      s8_sign <= s7_sign;
      s8_exp_base <= s7_exp_base;
      s8_zero_sign <= s7_prod_sign && !s7_eff_sub;
      s8_special <= s7_special;
      s8_special_value <= s7_special_value;
    end
  end

  // Stage 8: normalize

  logic [WIN_W-1:0] normalized;
  exp_t result_exp;
  logic [MANT_W-1:0] mant;
  logic guard;
  logic sticky;

  assign normalized = s8_window << s8_norm_shift;
  assign result_exp = s8_exp_base - exp_t'(s8_norm_shift);
  assign mant = normalized[WIN_W-1-:MANT_W];
  assign guard = normalized[MANT_LSB-1];
  assign sticky = |normalized[MANT_LSB-2:0];

  logic [7:0] s9_exp_field;
  logic [MANT_W-2:0] s9_fraction;
  logic s9_round_up;
  logic s9_overflow;
  logic s9_zero;
  logic s9_sign;
  logic s9_zero_sign;
  logic s9_special;
  logic [31:0] s9_special_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      s9_exp_field <= mant[MANT_W-1] ? result_exp[7:0] : 8'd0;
      s9_fraction <= mant[MANT_W-2:0];
      s9_round_up <= guard && (sticky || mant[0]);
      s9_overflow <= mant[MANT_W-1] && result_exp > exp_t'(254);
      s9_zero <= s8_zero;
      s9_sign <= s8_sign;
      s9_zero_sign <= s8_zero_sign;
      s9_special <= s8_special;
      s9_special_value <= s8_special_value;
    end
  end

  // Stage 9: round and pack

  // A carry out of the fraction moves into the exponent field, which also
  // turns the largest subnormal into the smallest normal and 254 into Inf
  logic [30:0] rounded;

  assign rounded = {s9_exp_field, s9_fraction} + 31'(s9_round_up);

  always_ff @(posedge clk) begin
    if (advance) begin
      if (s9_special) begin
        result <= s9_special_value;
      end else if (s9_zero) begin
        result <= {s9_zero_sign, 31'd0};
      end else if (s9_overflow) begin
        result <= {s9_sign, 8'hff, 23'd0};
      end else begin
        result <= {s9_sign, rounded};
      end
    end
  end

endmodule
