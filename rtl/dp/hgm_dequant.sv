// INT8 dequant lane

module hgm_dequant
  import hgm_pkg::FP32_QNAN;
  import hgm_dp_pkg::DQ_LATENCY;
  import hgm_dp_pkg::DQ_MANT_W;
  import hgm_dp_pkg::DQ_Q_W;
  import hgm_dp_pkg::DQ_PROD_W;
  import hgm_dp_pkg::DQ_PROD_LSB;
  import hgm_dp_pkg::DQ_LOW_W;
  import hgm_dp_pkg::DQ_WIN_W;
  import hgm_dp_pkg::DQ_SHIFT_W;
  import hgm_dp_pkg::DQ_EXP_W;
  import hgm_dp_pkg::FP32_POS_ZERO;
  import hgm_dp_pkg::dq_scale_t;
  import hgm_dp_pkg::dq_addend_t;
  import hgm_dp_pkg::dq_norm_t;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic                       in_valid,
    input  logic                       pass,
    input  logic       [         31:0] pass_value,
    input  logic       [          7:0] q,
    input  dq_scale_t                  scale_op,
    input  logic       [DQ_MANT_W+1:0] scale_triple,
    input  dq_addend_t                 addend_op,
    input  dq_norm_t                   norm_op,
    output logic                       out_valid,
    output logic       [         31:0] result
);

  localparam int MANT_LSB = DQ_WIN_W - DQ_MANT_W;
  localparam int ZERO_COUNT = DQ_WIN_W;

  // Valid pipeline
  logic [DQ_LATENCY:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[DQ_LATENCY-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[DQ_LATENCY];

  // Values that skip the arithmetic (pass-through elements and special
  // results) ride in the datapath registers with a pass flag, so the lane
  // needs no separate 32-bit carry register per stage.

  // Stage 0: magnitude of q

  logic [31:0] s1_word;
  logic s1_pass;

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_word <= pass ? pass_value : {q[7], 23'd0, q[7] ? 8'(-q) : q};
      s1_pass <= pass;
    end
  end

  // Stage 1: exact product and special results

  logic q_sign;
  logic [DQ_Q_W-1:0] q_mag;
  logic q_zero;
  logic prod_sign;
  logic eff_sub;
  logic [DQ_PROD_W-1:0] product;
  logic special;
  logic [31:0] special_value;

  assign q_sign = s1_word[31];
  assign q_mag = s1_word[DQ_Q_W-1:0];
  assign q_zero = q_mag == '0;
  assign prod_sign = scale_op.sign ^ q_sign;
  assign eff_sub = prod_sign ^ scale_op.bias[31];

  // Radix-4 rows from the shared multiples of the scale, two carry-save levels
  localparam int DIGITS = DQ_Q_W / 2;
  localparam int ROW_W = DQ_MANT_W + 2;

  logic [DQ_PROD_W-1:0] rows[DIGITS];
  logic [DQ_PROD_W-1:0] first_sum;
  logic [DQ_PROD_W-1:0] first_carry;
  logic [DQ_PROD_W-1:0] second_sum;
  logic [DQ_PROD_W-1:0] second_carry;

  always_comb begin
    for (int k = 0; k < DIGITS; k++) begin
      logic [ROW_W-1:0] row;
      unique case (q_mag[2*k+:2])
        2'd0: row = '0;
        2'd1: row = ROW_W'(scale_op.mant);
        2'd2: row = ROW_W'({scale_op.mant, 1'b0});
        default: row = scale_triple;
      endcase
      rows[k] = DQ_PROD_W'(row) << (2 * k);
    end
    first_sum = rows[0] ^ rows[1] ^ rows[2];
    first_carry = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;
    second_sum = first_sum ^ first_carry ^ rows[3];
    second_carry = ((first_sum & first_carry) | (first_sum & rows[3]) | (first_carry & rows[3])) << 1;
  end

  // The product of a 24-bit significand and a magnitude of at most 128 fits
  assign product = second_sum + second_carry;

  // A zero q is +0, so scale and bias decide the sign of a zero result
  always_comb begin
    special = 1'b1;
    special_value = FP32_QNAN;
    if (scale_op.nan_in || (scale_op.infinite && (q_zero || (scale_op.bias_infinite && eff_sub)))) begin
      special_value = FP32_QNAN;
    end else if (scale_op.infinite) begin
      special_value = {prod_sign, 8'hff, 23'd0};
    end else if (scale_op.bias_infinite) begin
      special_value = scale_op.bias;
    end else if (scale_op.zero || q_zero) begin
      special_value = scale_op.bias_zero ? {prod_sign && scale_op.bias[31], 31'd0} : scale_op.bias;
    end else begin
      special = 1'b0;
    end
  end

  logic [31:0] s2_word;
  logic s2_pass;
  logic s2_eff_sub;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (s1_pass) begin
        s2_word <= s1_word;
      end else if (special) begin
        s2_word <= special_value;
      end else begin
        s2_word <= {prod_sign, product};
      end
      s2_pass <= s1_pass || special;
      s2_eff_sub <= eff_sub;
    end
  end

  // Stage 2: add the aligned bias

  logic [DQ_LOW_W-1:0] prod_low;
  logic [DQ_LOW_W-1:0] bias_low;
  logic [DQ_LOW_W:0] sum_low;
  logic [DQ_LOW_W:0] dif_low;
  logic [DQ_WIN_W-1:0] window;
  logic window_sign;

  assign prod_low = {s2_word[DQ_PROD_W-1:0], DQ_PROD_LSB'(0)};
  assign bias_low = s2_eff_sub ? ~addend_op.low : addend_op.low;

  // prod + bias or prod - bias, and bias - prod
  assign sum_low  = {1'b0, prod_low} + {1'b0, bias_low} + (DQ_LOW_W + 1)'(s2_eff_sub);
  assign dif_low  = {1'b0, addend_op.low} + {1'b0, ~prod_low} + (DQ_LOW_W + 1)'(1);

  // The product is below the upper part of the window, so that part is the
  // bias plus a carry, less a borrow, or zero
  always_comb begin
    if (!s2_eff_sub) begin
      window = {sum_low[DQ_LOW_W] ? addend_op.high_inc : addend_op.high, sum_low[DQ_LOW_W-1:0]};
      window_sign = s2_word[31];
    end else if (!addend_op.high_zero) begin
      window = {dif_low[DQ_LOW_W] ? addend_op.high : addend_op.high_dec, dif_low[DQ_LOW_W-1:0]};
      window_sign = addend_op.sign;
    end else if (sum_low[DQ_LOW_W]) begin
      window = DQ_WIN_W'(sum_low[DQ_LOW_W-1:0]);
      window_sign = s2_word[31];
    end else begin
      window = DQ_WIN_W'(dif_low[DQ_LOW_W-1:0]);
      window_sign = addend_op.sign;
    end
  end

  logic [DQ_WIN_W-1:0] s3_window;
  logic s3_sign;
  logic s3_pass;

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_window <= s2_pass ? DQ_WIN_W'(s2_word) : window;
      s3_sign   <= window_sign;
      s3_pass   <= s2_pass;
    end
  end

  // Stage 3: normalize

  logic [DQ_SHIFT_W-1:0] window_lz;
  logic [DQ_SHIFT_W-1:0] norm_shift;
  logic [DQ_WIN_W-1:0] normalized;
  logic [DQ_MANT_W-1:0] mant;
  logic guard;
  logic sticky;
  logic [DQ_EXP_W-1:0] result_exp;

  hgm_lzc #(
      .WIDTH(DQ_WIN_W)
  ) u_window_lzc (
      .bits (s3_window),
      .count(window_lz)
  );

  assign norm_shift = (window_lz > norm_op.norm_limit) ? norm_op.norm_limit : window_lz;
  assign normalized = s3_window << norm_shift;
  assign mant = normalized[DQ_WIN_W-1-:DQ_MANT_W];
  assign guard = normalized[MANT_LSB-1];
  assign sticky = |normalized[MANT_LSB-2:0];
  assign result_exp = norm_op.exp_base - DQ_EXP_W'(norm_shift);

  logic [31:0] s4_word;
  logic s4_round_up;
  logic s4_overflow;
  logic s4_zero;

  // An exact cancellation is +0 in round to nearest even
  always_ff @(posedge clk) begin
    if (advance) begin
      if (s3_pass) begin
        s4_word <= s3_window[31:0];
      end else begin
        s4_word <= {s3_sign, mant[DQ_MANT_W-1] ? result_exp[7:0] : 8'd0, mant[DQ_MANT_W-2:0]};
      end
      s4_round_up <= !s3_pass && guard && (sticky || mant[0]);
      s4_overflow <= !s3_pass && mant[DQ_MANT_W-1] && result_exp > DQ_EXP_W'(254);
      s4_zero <= !s3_pass && window_lz == DQ_SHIFT_W'(ZERO_COUNT);
    end
  end

  // Stage 4: round and pack

  // A carry out of the fraction moves into the exponent field, which also
  // turns the largest subnormal into the smallest normal and 254 into Inf
  logic [30:0] rounded;

  assign rounded = s4_word[30:0] + 31'(s4_round_up);

  always_ff @(posedge clk) begin
    if (advance) begin
      if (s4_overflow) begin
        result <= {s4_word[31], 8'hff, 23'd0};
      end else if (s4_zero) begin
        result <= FP32_POS_ZERO;
      end else begin
        result <= {s4_word[31], rounded};
      end
    end
  end

endmodule
