// Datapath constants and element widening

package hgm_dp_pkg;

  // FMA lane timing in pipeline advances
  localparam int FMA_LATENCY = 10;
  localparam int FMA_ADDEND_STAGE = 3;

  // Binary32 constants
  localparam logic [31:0] FP32_POS_ZERO = 32'h0000_0000;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;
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

  // Exact two's complement byte to binary32
  function automatic logic [31:0] int8_to_fp32(logic [7:0] value);
    logic [7:0] magnitude;
    logic [7:0] shifted;
    logic [2:0] top;
    magnitude = value[7] ? 8'(-value) : value;
    top = '0;
    for (int i = 0; i < 8; i++) begin
      if (magnitude[i]) begin
        top = 3'(i);
      end
    end
    shifted = magnitude << (4'd8 - 4'(top));
    if (magnitude == '0) begin
      return FP32_POS_ZERO;
    end
    return {value[7], 8'd127 + 8'(top), shifted, 15'd0};
  endfunction

endpackage
