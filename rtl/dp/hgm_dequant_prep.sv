// Dequant scale and bias preparation

module hgm_dequant_prep
  import hgm_dp_pkg::DQ_MANT_W;
  import hgm_dp_pkg::DQ_PROD_LSB;
  import hgm_dp_pkg::DQ_LOW_W;
  import hgm_dp_pkg::DQ_WIN_W;
  import hgm_dp_pkg::DQ_HIGH_W;
  import hgm_dp_pkg::DQ_SHIFT_W;
  import hgm_dp_pkg::DQ_EXP_W;
  import hgm_dp_pkg::dq_scale_t;
  import hgm_dp_pkg::dq_addend_t;
  import hgm_dp_pkg::dq_norm_t;
(
    input  logic                       clk,
    input  logic                       advance,
    input  logic       [         31:0] scale,
    input  logic       [         31:0] bias,
    output dq_scale_t                  scale_op,
    output logic       [DQ_MANT_W+1:0] scale_triple,
    output dq_addend_t                 addend_op,
    output dq_norm_t                   norm_op
);

  localparam int ALIGN_W = DQ_WIN_W + DQ_MANT_W - 1;
  localparam int STICKY_W = ALIGN_W - DQ_WIN_W + 1;
  localparam int TOP_LSB = DQ_LOW_W + 2;
  localparam int MAX_ALIGN_SHIFT = DQ_WIN_W - 1;
  localparam int MAX_NORM_SHIFT = DQ_WIN_W;
  localparam int SCALE_OFFSET = DQ_WIN_W - DQ_MANT_W - DQ_PROD_LSB;
  localparam int BIAS_OFFSET = DQ_WIN_W - DQ_MANT_W - TOP_LSB;

  typedef logic signed [DQ_EXP_W:0] exp_t;

  // Subnormals and zeros take the exponent of the smallest normal
  function automatic exp_t effective_exp(logic [7:0] field);
    return (field == 8'd0) ? exp_t'(1) : exp_t'({3'b000, field});
  endfunction

  // Unpack both operands

  exp_t scale_exp;
  exp_t bias_exp;
  logic scale_nan;
  logic bias_zero;
  logic bias_inf;
  logic bias_nan;

  logic [DQ_MANT_W-1:0] scale_mant;

  assign scale_mant = {scale[30:23] != 8'd0, scale[22:0]};
  assign scale_exp  = effective_exp(scale[30:23]);
  assign bias_exp   = effective_exp(bias[30:23]);
  assign scale_nan  = scale[30:23] == 8'hff && scale[22:0] != '0;
  assign bias_zero  = bias[30:0] == '0;
  assign bias_inf   = bias[30:23] == 8'hff && bias[22:0] == '0;
  assign bias_nan   = bias[30:23] == 8'hff && bias[22:0] != '0;

  // Place the bias against the product. A bias more than 33 binades above
  // the product LSB sits at the top of the window instead, where the
  // product only acts as a sticky term.
  exp_t align_raw;
  logic clamp_top;
  logic [DQ_SHIFT_W-1:0] align_shift;
  exp_t exp_base;
  exp_t norm_limit_raw;
  logic [DQ_SHIFT_W-1:0] norm_limit;

  assign align_raw = exp_t'(TOP_LSB - DQ_PROD_LSB) + scale_exp - bias_exp;
  assign clamp_top = !bias_zero && align_raw < 0;

  always_comb begin
    if (align_raw < 0) begin
      align_shift = '0;
    end else if (align_raw > exp_t'(MAX_ALIGN_SHIFT)) begin
      align_shift = DQ_SHIFT_W'(MAX_ALIGN_SHIFT);
    end else begin
      align_shift = DQ_SHIFT_W'(align_raw);
    end
  end

  // Exponent of a result whose leading one is the window MSB, and the
  // largest shift that keeps the result out of the subnormal range
  assign exp_base = clamp_top ? bias_exp + exp_t'(BIAS_OFFSET) : scale_exp + exp_t'(SCALE_OFFSET);
  assign norm_limit_raw = exp_base - exp_t'(1);
  assign norm_limit = (norm_limit_raw > exp_t'(MAX_NORM_SHIFT)) ? DQ_SHIFT_W'(MAX_NORM_SHIFT) :
      DQ_SHIFT_W'(norm_limit_raw);

  logic [DQ_MANT_W-1:0] bias_mant_q;
  logic [DQ_SHIFT_W-1:0] align_shift_q;
  dq_norm_t norm_q;
  dq_norm_t norm_add_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      scale_op.mant <= scale_mant;
      scale_triple <= (DQ_MANT_W + 2)'(scale_mant) + (DQ_MANT_W + 2)'({scale_mant, 1'b0});
      scale_op.sign <= scale[31];
      scale_op.zero <= scale[30:0] == '0;
      scale_op.infinite <= scale[30:23] == 8'hff && scale[22:0] == '0;
      scale_op.nan_in <= scale_nan || bias_nan;
      scale_op.bias <= bias;
      scale_op.bias_zero <= bias_zero;
      scale_op.bias_infinite <= bias_inf;
      bias_mant_q <= {bias[30:23] != 8'd0, bias[22:0]};
      align_shift_q <= align_shift;
      norm_q.exp_base <= DQ_EXP_W'(exp_base);
      norm_q.norm_limit <= norm_limit;
    end
  end

  // Align the bias and prepare the carry and borrow of its upper part

  logic [  ALIGN_W-1:0] bias_aligned;
  logic [ DQ_WIN_W-1:0] bias_window;
  logic [DQ_HIGH_W-1:0] bias_high;

  assign bias_aligned = {bias_mant_q, {(ALIGN_W - DQ_MANT_W) {1'b0}}} >> align_shift_q;
  assign bias_window = {bias_aligned[ALIGN_W-1-:DQ_WIN_W-1], |bias_aligned[STICKY_W-1:0]};
  assign bias_high = bias_window[DQ_WIN_W-1:DQ_LOW_W];

  always_ff @(posedge clk) begin
    if (advance) begin
      addend_op.low <= bias_window[DQ_LOW_W-1:0];
      addend_op.high <= bias_high;
      addend_op.high_inc <= bias_high + DQ_HIGH_W'(1);
      addend_op.high_dec <= bias_high - DQ_HIGH_W'(1);
      addend_op.high_zero <= bias_high == '0;
      addend_op.sign <= scale_op.bias[31];
      norm_add_q <= norm_q;
      norm_op <= norm_add_q;
    end
  end

endmodule
