// Mean scale and output format

module hgm_out_format
  import hgm_pkg::*;
  import hgm_out_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enable,
    input  logic                            in_valid,
    input  logic     [FMUL_LANES-1:0][31:0] in_lanes,
    input  logic                            in_high,
    input  logic                            in_zero,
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

  typedef struct packed {
    out_fmt_e fmt;
    logic high;
    logic zero;
  } group_t;

  // Register the selected lanes
  logic                            lanes_valid;
  logic     [FMUL_LANES-1:0][31:0] lanes;
  fp32_t                           scale;
  group_t                          lanes_group;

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
      lanes_group <= '{fmt: in_fmt, high: in_high, zero: in_zero};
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
  logic [FMUL_LANES-1:0][31:0] products;

  for (genvar lane = 0; lane < FMUL_LANES; lane++) begin : g_lane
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

  // Carry valid and group along the multiply
  logic   [MUL_LATENCY-1:0] delay_valid;
  group_t                   delay_group [MUL_LATENCY];
  group_t                   done_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else if (enable) begin
      delay_valid <= {delay_valid[MUL_LATENCY-2:0], lanes_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      delay_group[0] <= lanes_group;
      for (int i = 1; i < MUL_LATENCY; i++) begin
        delay_group[i] <= delay_group[i-1];
      end
    end
  end

  assign done_group = delay_group[MUL_LATENCY-1];

  // Pack one 256-bit word. A BF16 word takes two groups, low half first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= delay_valid[MUL_LATENCY-1]
                && (done_group.zero || done_group.fmt != OUT_BF16 || done_group.high);
    end
  end

  always_ff @(posedge clk) begin
    if (enable && delay_valid[MUL_LATENCY-1]) begin
      if (done_group.zero) begin
        out_word <= '0;
      end else if (done_group.fmt == OUT_BF16) begin
        for (int lane = 0; lane < FMUL_LANES; lane++) begin
          out_word[(done_group.high ? MEM_DATA_W / 2 : 0)+16*lane+:16] <= to_bf16(products[lane]);
        end
      end else begin
        out_word <= products;
      end
    end
  end

endmodule
