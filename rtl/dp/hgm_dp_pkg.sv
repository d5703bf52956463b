// Datapath constants and element widening

package hgm_dp_pkg;

  // Each datapath module uses only part of this package
  /* verilator lint_off UNUSEDPARAM */

  // FMA lane timing in pipeline advances
  localparam int FMA_LATENCY = 10;
  localparam int FMA_ADDEND_STAGE = 3;

  // Dequant lane timing in pipeline advances
  localparam int DQ_LATENCY = 5;

  // Dequant window: sticky bit, two spare bits, the 31-bit product, a
  // two-bit gap and the 24-bit bias significand at the top
  localparam int DQ_MANT_W = 24;
  localparam int DQ_Q_W = 8;
  localparam int DQ_PROD_W = DQ_MANT_W + DQ_Q_W - 1;
  localparam int DQ_PROD_LSB = 3;
  localparam int DQ_LOW_W = DQ_PROD_LSB + DQ_PROD_W;
  localparam int DQ_WIN_W = DQ_LOW_W + 2 + DQ_MANT_W;
  localparam int DQ_HIGH_W = DQ_WIN_W - DQ_LOW_W;
  localparam int DQ_SHIFT_W = 6;
  localparam int DQ_EXP_W = 10;

  // Scale and bias as the lanes see them at the multiply
  typedef struct packed {
    logic [DQ_MANT_W-1:0] mant;
    logic sign;
    logic zero;
    logic infinite;
    logic nan_in;
    logic [31:0] bias;
    logic bias_zero;
    logic bias_infinite;
  } dq_scale_t;

  // Aligned bias as the lanes see it at the add
  typedef struct packed {
    logic [DQ_LOW_W-1:0] low;
    logic [DQ_HIGH_W-1:0] high;
    logic [DQ_HIGH_W-1:0] high_inc;
    logic [DQ_HIGH_W-1:0] high_dec;
    logic high_zero;
    logic sign;
  } dq_addend_t;

  // Window exponent as the lanes see it at normalization
  typedef struct packed {
    logic [DQ_EXP_W-1:0]   exp_base;
    logic [DQ_SHIFT_W-1:0] norm_limit;
  } dq_norm_t;

  // Binary32 constants
  localparam logic [31:0] FP32_POS_ZERO = 32'h0000_0000;
  localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;
  localparam logic [31:0] FP32_CANON_NAN = 32'h7fc0_0000;

  // Exact binary16 to binary32, subnormals become normal
  function automatic logic [31:0] widen_fp16(logic [15:0] half);
    logic [4:0] exponent;
    logic [9:0] fraction;
    logic [9:0] shifted;
    logic [3:0] top;
    exponent = half[14:10];
    fraction = half[9:0];
    top = '0;
    for (int i = 0; i < 10; i++) begin
      if (fraction[i]) begin
        top = 4'(i);
      end
    end
    shifted = fraction << (4'd10 - top);
    if (exponent == 5'h1f) begin
      return (fraction == '0) ? {half[15], 8'hff, 23'd0} : FP32_CANON_NAN;
    end else if (exponent != '0) begin
      return {half[15], 8'(exponent) + 8'd112, fraction, 13'd0};
    end else if (fraction == '0) begin
      return {half[15], 31'd0};
    end else begin
      return {half[15], 8'(top) + 8'd103, shifted, 13'd0};
    end
  endfunction

  // Binary32 with any NaN made canonical
  function automatic logic [31:0] canonical_nan(logic [31:0] value);
    return (value[30:23] == 8'hff && value[22:0] != '0) ? FP32_CANON_NAN : value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
