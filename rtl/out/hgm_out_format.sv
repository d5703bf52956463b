// Mean scale and output format

module hgm_out_format
  import hgm_pkg::*;
  import hgm_out_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enable,
    input  logic                            in_valid,
    input  logic     [WORD_LANES-1:0][31:0] in_lanes,
    input  fp32_t                           in_scale,
    input  out_fmt_e                        in_fmt,
    output logic                            out_valid,
    output logic     [MEM_DATA_W-1:0]       out_word
);

  localparam int MUL_LATENCY = 6;

  function automatic logic [15:0] to_bf16(input logic [31:0] value);
    if (value[30:23] == 8'hff && value[22:0] != '0) begin
      return BF16_QNAN;
    end
    return 16'((value + 32'h0000_7fff + 32'(value[16])) >> 16);
  endfunction

  // Register the selected lanes
  logic                            lanes_valid;
  logic     [WORD_LANES-1:0][31:0] lanes;
  fp32_t                           scale;
  out_fmt_e                        lanes_fmt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lanes_valid <= 1'b0;
    end else if (enable) begin
      lanes_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      lanes <= in_lanes;
      scale <= in_scale;
      lanes_fmt <= in_fmt;
    end
  end

  // Unpack the scale once for every lane
  logic        [         23:0] scale_raw;
  logic        [          4:0] scale_shift;
  fmul_scale_t                 scale_op;
  logic        [         23:0] scale_normal;
  logic        [         23:0] scale_significand;
  logic        [         25:0] scale_triple;
  logic        [FMUL_TZ_W-1:0] scale_zeros;

  assign scale_raw = {scale[30:23] != 8'd0, scale[22:0]};
  assign scale_shift = leading_zeros24(scale_raw);
  assign scale_normal = scale_raw << scale_shift;
  assign scale_op.nan = (scale[30:23] == 8'hff) && (scale[22:0] != '0);
  assign scale_op.infinite = (scale[30:23] == 8'hff) && (scale[22:0] == '0);
  assign scale_op.zero = (scale[30:0] == '0);
  assign scale_op.sign = scale[31];
  assign scale_op.exponent = FMUL_EXP_W'(scale[30:23] == 8'd0 ? 8'd1 : scale[30:23])
                           - FMUL_EXP_W'(scale_shift);

  always_ff @(posedge clk) begin
    if (enable) begin
      scale_significand <= scale_normal;
      scale_triple <= {2'b00, scale_normal} + {1'b0, scale_normal, 1'b0};
      scale_zeros <= FMUL_TZ_W'(trailing_zeros24(scale_raw)) + FMUL_TZ_W'(scale_shift);
    end
  end

  // Scale every lane
  logic [WORD_LANES-1:0][31:0] products;

  for (genvar lane = 0; lane < WORD_LANES; lane++) begin : g_lane
    hgm_out_fmul u_fmul (
        .clk              (clk),
        .enable           (enable),
        .a                (lanes[lane]),
        .scale            (scale_op),
        .scale_significand(scale_significand),
        .scale_triple     (scale_triple),
        .scale_zeros      (scale_zeros),
        .product          (products[lane])
    );
  end

  // Carry valid and format along the multiply
  logic     [MUL_LATENCY-1:0] delay_valid;
  out_fmt_e                   delay_fmt   [MUL_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else if (enable) begin
      delay_valid <= {delay_valid[MUL_LATENCY-2:0], lanes_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      delay_fmt[0] <= lanes_fmt;
      for (int i = 1; i < MUL_LATENCY; i++) begin
        delay_fmt[i] <= delay_fmt[i-1];
      end
    end
  end

  // Pack one 256-bit word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= delay_valid[MUL_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (delay_fmt[MUL_LATENCY-1] == OUT_BF16) begin
        for (int lane = 0; lane < WORD_LANES; lane++) begin
          out_word[16*lane+:16] <= to_bf16(products[lane]);
        end
      end else begin
        for (int lane = 0; lane < WORD_LANES / 2; lane++) begin
          out_word[32*lane+:32] <= products[lane];
        end
      end
    end
  end

endmodule
