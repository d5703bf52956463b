// Hingham-SpMM descriptor checks

module hgm_desc_check
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int ENTRIES = 4,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Landed descriptors
    input logic                     start_valid,
    input logic [      ENTRY_W-1:0] start_entry,
    input logic [QUEUE_INDEX_W-1:0] entry_qid       [ENTRIES],
    input logic [             31:0] entry_control   [ENTRIES],
    input logic [        ROW_W-1:0] entry_rows      [ENTRIES],
    input logic [       ADDR_W-1:0] entry_rowptr    [ENTRIES],
    input logic [       ADDR_W-1:0] entry_col       [ENTRIES],
    input logic [       ADDR_W-1:0] entry_val       [ENTRIES],
    input logic [       ADDR_W-1:0] entry_out       [ENTRIES],
    input logic [             31:0] entry_out_stride[ENTRIES],
    input logic [      ENTRIES-1:0] entry_reserved,

    // Setting lookups, answered a cycle after each select
    output logic      [QUEUE_INDEX_W-1:0] format_queue,
    output logic      [     WINDOW_W-1:0] format_window,
    input  logic      [        DIM_W-1:0] format_dim,
    input  elem_fmt_e                     format_fmt,
    input  logic                          format_valid,
    output logic      [QUEUE_INDEX_W-1:0] cap_queue,
    input  logic      [        CAP_W-1:0] cap_beats,
    input  logic      [        CAP_W-1:0] cap_slots,
    input  logic      [        CAP_W-1:0] cap_acc,
    input  logic      [        CAP_W-1:0] cap_chunks,
    output logic      [QUEUE_INDEX_W-1:0] dispatch_queue,
    output logic      [     WINDOW_W-1:0] dispatch_window,
    input  window_t                       dispatch_setting,

    // Outcome at the last stage
    output logic                      check_valid,
    output logic    [    ENTRY_W-1:0] check_entry,
    output fault_e                    check_code,
    output window_t                   check_window,
    output logic    [    SLICE_W-1:0] check_last_slice,
    output logic    [    BEATS_W-1:0] check_max_beats,
    output logic    [ACC_CLASS_W-1:0] check_acc_class
);

  localparam int ROW_BYTES_W = DIM_W + 2;
  localparam int SLICE_BYTES_W = 11;

  // Worst-case 4-byte start offset within a 64-byte beat, plus rounding up
  localparam int BEAT_ROUND = (GATHER_BEAT_BYTES - 4) + (GATHER_BEAT_BYTES - 1);
  localparam int INT8_SPLIT_HDR_BEATS = 2;

  // INT8 rows wider than one slice are charged a full slice plus a split header
  localparam int INT8_SPLIT_BEATS = INT8_SPLIT_HDR_BEATS + (BEAT_ROUND + SLICE_ELEMS) / 64;
  localparam logic [DIM_W-1:0] MIN_DIM_VALUE = DIM_W'(MIN_DIM);
  localparam logic [DIM_W-1:0] MAX_DIM_VALUE = DIM_W'(MAX_DIM);
  localparam logic [DIM_W-1:0] SLICE_DIM = DIM_W'(SLICE_ELEMS);

  // Descriptor control word
  localparam int CTRL_MODE_LSB = 0;
  localparam int CTRL_OUT_BF16 = 3;
  localparam int CTRL_WINDOW_LSB = 4;
  localparam int CTRL_RESERVED_LSB = 6;
  localparam int CTRL_RESERVED_W = 10;

  // Advance every cycle, never stall
  localparam int STAGES = 9;
  logic [ STAGES-1:1] stage_valid;
  logic [ENTRY_W-1:0] stage_entry [STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:1], start_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_entry[1] <= start_entry;
    for (int s = 2; s < STAGES; s++) begin
      stage_entry[s] <= stage_entry[s-1];
    end
  end

  // Carry the queue and window down for the lookups. Each select comes straight
  // from a flop, because the lookup answers across the unit boundary
  localparam int LOOKUP_STAGES = 7;
  logic [QUEUE_INDEX_W-1:0] stage_qid[LOOKUP_STAGES];
  logic [WINDOW_W-1:0] stage_window[LOOKUP_STAGES];

  always_ff @(posedge clk) begin
    stage_qid[1] <= entry_qid[start_entry];
    stage_window[1] <= entry_control[start_entry][CTRL_WINDOW_LSB+:WINDOW_W];
    for (int s = 2; s < LOOKUP_STAGES; s++) begin
      stage_qid[s] <= stage_qid[s-1];
      stage_window[s] <= stage_window[s-1];
    end
  end

  // Check fields, look up the window format, step the row count
  logic [1:0] s1_mode;
  logic [CTRL_RESERVED_W-1:0] s1_reserved;
  logic s2_mode_bad;
  logic s2_align_bad;
  logic [ROW_W-1:0] s2_rows_minus_one;
  logic [ROW_W:0] s2_rows_plus_one;
  logic [DIM_W-1:0] s2_dim;
  elem_fmt_e s2_fmt;
  logic s2_window_valid;

  assign s1_mode = entry_control[stage_entry[1]][CTRL_MODE_LSB+:2];
  assign s1_reserved = entry_control[stage_entry[1]][CTRL_RESERVED_LSB+:CTRL_RESERVED_W];
  assign format_queue = stage_qid[1];
  assign format_window = stage_window[1];
  assign s2_dim = format_dim;
  assign s2_fmt = format_fmt;
  assign s2_window_valid = format_valid;

  always_ff @(posedge clk) begin
    s2_mode_bad <= s1_mode > 2'(MODE_MAX) || s1_reserved != '0 || entry_reserved[stage_entry[1]];
    s2_align_bad <= |{
        entry_rowptr[stage_entry[1]][1:0],
        entry_col[stage_entry[1]][1:0],
        entry_val[stage_entry[1]][1:0],
        entry_out[stage_entry[1]][1:0],
        entry_out_stride[stage_entry[1]][1:0]
    };
    s2_rows_minus_one <= entry_rows[stage_entry[1]] - 1'b1;
    s2_rows_plus_one <= {1'b0, entry_rows[stage_entry[1]]} + 1'b1;
  end

  // Check window limits, start the products and the row-pointer sum
  logic [31:0] s2_stride;
  logic [31:0] s2_rowptr_low;
  logic [ROW_BYTES_W-1:0] s2_row_bytes;
  logic s3_window_bad;
  logic s3_mode_bad;
  logic s3_align_bad;
  logic [ROW_BYTES_W-1:0] s3_row_bytes;
  logic [SLICE_ELEMS_W-1:0] s3_slice_elems;
  logic s3_multi_slice;
  elem_fmt_e s3_fmt;
  logic [SLICE_W-1:0] s3_last_slice;
  logic [31:0] s3_product_ll;
  logic [31:0] s3_product_lh;
  logic [31:0] s3_product_hl;
  logic [31:0] s3_product_hh;
  logic [32:0] s3_rowptr_low;
  logic [2:0] s3_rowptr_len_high;

  assign s2_stride = entry_out_stride[stage_entry[2]];
  assign s2_rowptr_low = entry_rowptr[stage_entry[2]][31:0];
  assign s2_row_bytes = entry_control[stage_entry[2]][CTRL_OUT_BF16] ?
      ROW_BYTES_W'({s2_dim, 1'b0}) : ROW_BYTES_W'({s2_dim, 2'b00});

  always_ff @(posedge clk) begin
    s3_window_bad <= !s2_window_valid || s2_dim < MIN_DIM_VALUE || s2_dim > MAX_DIM_VALUE;
    s3_mode_bad <= s2_mode_bad;
    s3_align_bad <= s2_align_bad;
    s3_row_bytes <= s2_row_bytes;
    s3_slice_elems <= (s2_dim > SLICE_DIM) ? SLICE_ELEMS_W'(SLICE_ELEMS) : SLICE_ELEMS_W'(s2_dim);
    s3_multi_slice <= s2_dim > SLICE_DIM;
    s3_fmt <= s2_fmt;
    s3_last_slice <= SLICE_W'((s2_dim - 1'b1) >> 8);
    s3_product_ll <= s2_rows_minus_one[15:0] * s2_stride[15:0];
    s3_product_lh <= s2_rows_minus_one[15:0] * s2_stride[31:16];
    s3_product_hl <= s2_rows_minus_one[31:16] * s2_stride[15:0];
    s3_product_hh <= s2_rows_minus_one[31:16] * s2_stride[31:16];
    s3_rowptr_low <= {1'b0, s2_rowptr_low} + {1'b0, s2_rows_plus_one[29:0], 2'b00};
    s3_rowptr_len_high <= s2_rows_plus_one[32:30];
  end

  // Size beats and blocks, add the middle products
  logic [ROW_W-1:1] s3_rows_high;
  logic [63:32] s3_rowptr_high;
  logic [31:0] s3_out_low;
  logic [SLICE_BYTES_W:0] s3_slice_bytes;
  logic [SLICE_BYTES_W:0] s3_first_span;
  logic [BEATS_W-1:0] s3_first_beats;
  logic [BEATS_W-1:0] s3_second_beats;
  logic [SLICE_ELEMS_W-5:0] s3_vectors;
  logic s4_window_bad;
  logic s4_mode_bad;
  logic s4_align_bad;
  logic s4_stride_bad;
  logic [SLICE_W-1:0] s4_last_slice;
  logic [BEATS_W-1:0] s4_first_beats;
  logic [BEATS_W-1:0] s4_second_beats;
  logic [ACC_CLASS_W-1:0] s4_acc_class;
  logic [32:0] s4_product_mid;
  logic [31:0] s4_product_ll;
  logic [31:0] s4_product_hh;
  logic [32:0] s4_rowptr_high;
  logic [31:0] s4_rowptr_low;
  logic [32:0] s4_out_low;

  assign s3_rows_high = entry_rows[stage_entry[3]][ROW_W-1:1];
  assign s3_rowptr_high = entry_rowptr[stage_entry[3]][63:32];
  assign s3_out_low = entry_out[stage_entry[3]][31:0];

  // Size the largest slice at a 60-byte start offset
  always_comb begin
    logic [SLICE_BYTES_W:0] elems;

    elems = (SLICE_BYTES_W + 1)'(s3_slice_elems);
    unique case (s3_fmt)
      ELEM_FP32: s3_slice_bytes = elems << 2;
      ELEM_BF16, ELEM_FP16: s3_slice_bytes = elems << 1;
      default: s3_slice_bytes = elems + (SLICE_BYTES_W + 1)'(INT8_HDR_BYTES);
    endcase
    s3_first_span = s3_slice_bytes + (SLICE_BYTES_W + 1)'(BEAT_ROUND);
    s3_first_beats = BEATS_W'(s3_first_span >> 6);
    s3_second_beats = (s3_fmt == ELEM_INT8 && s3_multi_slice) ? BEATS_W'(INT8_SPLIT_BEATS) : '0;
    s3_vectors = (SLICE_ELEMS_W - 4)'((elems + (SLICE_BYTES_W + 1)'(LANES - 1)) >> 5);
  end

  always_ff @(posedge clk) begin
    s4_window_bad <= s3_window_bad;
    s4_mode_bad <= s3_mode_bad;
    s4_align_bad <= s3_align_bad;
    s4_stride_bad <= s3_rows_high != '0 && entry_out_stride[stage_entry[3]] < 32'(s3_row_bytes);
    s4_last_slice <= s3_last_slice;
    s4_first_beats <= s3_first_beats;
    s4_second_beats <= s3_second_beats;
    if (s3_vectors > 4) begin
      s4_acc_class <= 2'd3;
    end else if (s3_vectors > 2) begin
      s4_acc_class <= 2'd2;
    end else if (s3_vectors > 1) begin
      s4_acc_class <= 2'd1;
    end else begin
      s4_acc_class <= 2'd0;
    end
    s4_product_mid <= {1'b0, s3_product_lh} + {1'b0, s3_product_hl};
    s4_product_ll <= s3_product_ll;
    s4_product_hh <= s3_product_hh;
    s4_rowptr_high <= {1'b0, s3_rowptr_high} + 33'(s3_rowptr_len_high) + 33'(s3_rowptr_low[32]);
    s4_rowptr_low <= s3_rowptr_low[31:0];
    s4_out_low <= {1'b0, s3_out_low} + 33'(s3_row_bytes);
  end

  // Check row-pointer wrap, add the product halves, look up the caps
  logic [63:32] s4_out_high;
  logic [BEATS_W-1:0] s4_max_beats;
  logic s5_window_bad;
  logic s5_mode_bad;
  logic s5_align_bad;
  logic s5_range_bad;
  logic [SLICE_W-1:0] s5_last_slice;
  logic [BEATS_W-1:0] s5_max_beats;
  logic [ACC_CLASS_W-1:0] s5_acc_class;
  logic [32:0] s5_product_low;
  logic [31:0] s5_product_high;
  logic [ADDR_W:0] s5_out_sum;

  assign s4_out_high = entry_out[stage_entry[4]][63:32];
  assign cap_queue = stage_qid[4];
  assign s4_max_beats = (s4_second_beats > s4_first_beats) ? s4_second_beats : s4_first_beats;

  always_ff @(posedge clk) begin
    s5_window_bad <= s4_window_bad;
    s5_mode_bad <= s4_mode_bad;
    s5_align_bad <= s4_align_bad;
    s5_range_bad <= s4_stride_bad || (s4_rowptr_high[32] && {s4_rowptr_high[31:0], s4_rowptr_low} != '0);
    s5_last_slice <= s4_last_slice;
    s5_max_beats <= s4_max_beats;
    s5_acc_class <= s4_acc_class;
    s5_product_low <= {1'b0, s4_product_ll} + {1'b0, s4_product_mid[15:0], 16'h0000};
    s5_product_high <= s4_product_hh + 32'(s4_product_mid[32:16]);
    s5_out_sum <= {({1'b0, s4_out_high} + 33'(s4_out_low[32])), s4_out_low[31:0]};
  end

  // Check the caps, finish the output range end, look up the window
  logic s6_window_bad;
  logic s6_mode_bad;
  logic s6_align_bad;
  logic s6_range_bad;
  logic s6_cap_bad;
  logic [SLICE_W-1:0] s6_last_slice;
  logic [BEATS_W-1:0] s6_max_beats;
  logic [ACC_CLASS_W-1:0] s6_acc_class;
  logic [63:0] s6_product;
  logic [ADDR_W:0] s6_out_sum;
  logic s7_window_bad;
  logic s7_mode_bad;
  logic s7_align_bad;
  logic s7_range_bad;
  logic s7_cap_bad;
  logic [SLICE_W-1:0] s7_last_slice;
  logic [BEATS_W-1:0] s7_max_beats;
  logic [ACC_CLASS_W-1:0] s7_acc_class;
  logic [63:32] s7_product_high;
  logic [32:0] s7_end_low;
  logic [ADDR_W:32] s7_out_sum_high;
  logic [ADDR_W+1:0] s7_end;
  logic s7_out_wrap;
  logic s8_window_bad;
  logic s8_mode_bad;
  logic s8_align_bad;
  logic s8_range_bad;
  logic s8_cap_bad;
  logic [SLICE_W-1:0] s8_last_slice;
  logic [BEATS_W-1:0] s8_max_beats;
  logic [ACC_CLASS_W-1:0] s8_acc_class;
  window_t s8_window;

  always_ff @(posedge clk) begin
    s6_window_bad <= s5_window_bad;
    s6_mode_bad <= s5_mode_bad;
    s6_align_bad <= s5_align_bad;
    s6_range_bad <= s5_range_bad;
    s6_cap_bad <= CAP_W'(s5_max_beats) > cap_beats || CAP_W'(s5_max_beats) > cap_slots
        || (CAP_W'(1) << s5_acc_class) > cap_acc || cap_chunks < CAP_W'(MIN_CHUNK_CAP);
    s6_last_slice <= s5_last_slice;
    s6_max_beats <= s5_max_beats;
    s6_acc_class <= s5_acc_class;
    s6_product <= {s5_product_high + 32'(s5_product_low[32]), s5_product_low[31:0]};
    s6_out_sum <= s5_out_sum;

    s7_window_bad <= s6_window_bad;
    s7_mode_bad <= s6_mode_bad;
    s7_align_bad <= s6_align_bad;
    s7_range_bad <= s6_range_bad;
    s7_cap_bad <= s6_cap_bad;
    s7_last_slice <= s6_last_slice;
    s7_max_beats <= s6_max_beats;
    s7_acc_class <= s6_acc_class;
    s7_product_high <= s6_product[63:32];
    s7_end_low <= {1'b0, s6_out_sum[31:0]} + {1'b0, s6_product[31:0]};
    s7_out_sum_high <= s6_out_sum[ADDR_W:32];
  end

  assign dispatch_queue = stage_qid[6];
  assign dispatch_window = stage_window[6];

  // Check the output range end against 2^64
  assign s7_end = {
    ({1'b0, s7_out_sum_high} + 34'(s7_product_high) + 34'(s7_end_low[32])), s7_end_low[31:0]
  };
  assign s7_out_wrap = entry_rows[stage_entry[7]] != '0
      && (s7_end[ADDR_W+1] || (s7_end[ADDR_W] && s7_end[ADDR_W-1:0] != '0));

  always_ff @(posedge clk) begin
    s8_window_bad <= s7_window_bad;
    s8_mode_bad <= s7_mode_bad;
    s8_align_bad <= s7_align_bad;
    s8_range_bad <= s7_range_bad || s7_out_wrap;
    s8_cap_bad <= s7_cap_bad;
    s8_last_slice <= s7_last_slice;
    s8_max_beats <= s7_max_beats;
    s8_acc_class <= s7_acc_class;
    s8_window <= dispatch_setting;
  end

  // Pick the fault code at the last stage
  always_comb begin
    if (s8_mode_bad) begin
      check_code = FAULT_DESC_MODE;
    end else if (s8_window_bad) begin
      check_code = FAULT_DESC_WINDOW;
    end else if (s8_align_bad) begin
      check_code = FAULT_DESC_ALIGN;
    end else if (s8_range_bad) begin
      check_code = FAULT_DESC_RANGE;
    end else if (s8_cap_bad) begin
      check_code = FAULT_DESC_CAP;
    end else begin
      check_code = FAULT_NONE;
    end
  end

  assign check_valid = stage_valid[STAGES-1];
  assign check_entry = stage_entry[STAGES-1];
  assign check_window = s8_window;
  assign check_last_slice = s8_last_slice;
  assign check_max_beats = s8_max_beats;
  assign check_acc_class = s8_acc_class;

endmodule
