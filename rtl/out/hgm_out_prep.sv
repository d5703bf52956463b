// Slice address and mean reciprocal

module hgm_out_prep
  import hgm_pkg::*;
  import hgm_out_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  slice_req_t               in_req,
    input  logic       [  NNZ_W-1:0] in_row_nnz,
    output logic                     job_read,
    output logic       [QUEUE_W-1:0] job_qid,
    output logic       [JSLOT_W-1:0] job_slot,
    input  logic       [ ADDR_W-1:0] job_out_addr,
    input  logic       [       31:0] job_out_stride,
    input  logic       [  ROW_W-1:0] job_rows,
    input  logic       [SLICE_W-1:0] job_last_slice,
    output logic                     out_valid,
    output slice_t                   out_slice
);

  localparam int REQ_W = $bits(slice_req_t);

  // Reciprocal of the row count
  logic                   recip_valid;
  fp32_t                  recip_value;
  logic       [REQ_W-1:0] recip_payload;
  slice_req_t             recip_req;
  logic                   early_valid;
  logic       [REQ_W-1:0] early_payload;
  // Only the queue and job of the early payload are needed, to address the table
  /* verilator lint_off UNUSEDSIGNAL */
  slice_req_t             early_req;
  /* verilator lint_on UNUSEDSIGNAL */

  hgm_out_recip #(
      .PAYLOAD_W(REQ_W)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_count    (in_row_nnz),
      .in_payload  (in_req),
      .next_valid  (early_valid),
      .next_payload(early_payload),
      .out_valid   (recip_valid),
      .out_recip   (recip_value),
      .out_payload (recip_payload)
  );

  assign recip_req = slice_req_t'(recip_payload);

  // Read the job fields from the table RAM a cycle ahead
  assign early_req = slice_req_t'(early_payload);
  assign job_read  = early_valid;
  assign job_qid   = early_req.qid;
  assign job_slot  = early_req.job;

  // Take the job fields
  logic                     fields_valid;
  slice_req_t               fields_req;
  fp32_t                    fields_recip;
  logic       [ ADDR_W-1:0] fields_out_addr;
  logic       [       31:0] fields_stride;
  logic       [  ROW_W-1:0] fields_rows;
  logic       [SLICE_W-1:0] fields_last_slice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fields_valid <= 1'b0;
    end else begin
      fields_valid <= recip_valid;
    end
  end

  always_ff @(posedge clk) begin
    fields_req <= recip_req;
    fields_recip <= recip_req.mean ? recip_value : FP32_ONE;
    fields_out_addr <= job_out_addr;
    fields_stride <= job_out_stride;
    fields_rows <= job_rows;
    fields_last_slice <= job_last_slice;
  end

  // Partial products of row times stride
  logic                    partial_valid;
  slice_req_t              partial_req;
  fp32_t                   partial_recip;
  logic       [ADDR_W-1:0] partial_out_addr;
  logic       [      31:0] partial_00;
  logic       [      31:0] partial_01;
  logic       [      31:0] partial_10;
  logic       [      31:0] partial_11;
  logic       [      11:0] partial_slice_offset;
  logic                    partial_row_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
    end else begin
      partial_valid <= fields_valid;
    end
  end

  always_ff @(posedge clk) begin
    partial_req <= fields_req;
    partial_recip <= fields_recip;
    partial_out_addr <= fields_out_addr;
    partial_00 <= fields_req.row[15:0] * fields_stride[15:0];
    partial_01 <= fields_req.row[15:0] * fields_stride[31:16];
    partial_10 <= fields_req.row[31:16] * fields_stride[15:0];
    partial_11 <= fields_req.row[31:16] * fields_stride[31:16];
    partial_slice_offset <= (fields_req.out_fmt == OUT_BF16) ? {1'b0, fields_req.slice, 9'd0}
                                                              : {fields_req.slice, 10'd0};
    partial_row_ok <= (fields_req.row < fields_rows) && (fields_req.slice <= fields_last_slice);
  end

  // Middle partial sum
  logic                    middle_valid;
  slice_req_t              middle_req;
  fp32_t                   middle_recip;
  logic       [ADDR_W-1:0] middle_out_addr;
  logic       [      31:0] middle_00;
  logic       [      32:0] middle_sum;
  logic       [      31:0] middle_11;
  logic       [      11:0] middle_slice_offset;
  logic                    middle_row_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      middle_valid <= 1'b0;
    end else begin
      middle_valid <= partial_valid;
    end
  end

  always_ff @(posedge clk) begin
    middle_req <= partial_req;
    middle_recip <= partial_recip;
    middle_out_addr <= partial_out_addr;
    middle_00 <= partial_00;
    middle_sum <= {1'b0, partial_01} + {1'b0, partial_10};
    middle_11 <= partial_11;
    middle_slice_offset <= partial_slice_offset;
    middle_row_ok <= partial_row_ok;
  end

  // Both address halves, carry of the low half still open
  logic              halves_valid;
  slice_req_t        halves_req;
  fp32_t             halves_recip;
  logic       [33:0] halves_low;
  logic       [31:0] halves_high;
  logic              halves_row_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halves_valid <= 1'b0;
    end else begin
      halves_valid <= middle_valid;
    end
  end

  always_ff @(posedge clk) begin
    halves_req <= middle_req;
    halves_recip <= middle_recip;
    halves_low <= 34'(middle_00) + 34'({middle_sum[15:0], 16'd0}) + 34'(middle_out_addr[31:0])
                + 34'(middle_slice_offset);
    halves_high <= middle_11 + 32'(middle_sum[32:16]) + middle_out_addr[63:32];
    halves_row_ok <= middle_row_ok;
  end

  // Final address and write geometry
  logic [SLICE_BYTES_W-1:0] slice_bytes;
  logic [SLICE_BYTES_W:0] slice_end;
  logic [12:0] page_end;

  assign slice_bytes = (halves_req.out_fmt == OUT_BF16) ? {1'b0, halves_req.elems, 1'b0}
                                                        : {halves_req.elems, 2'b00};
  assign slice_end = (SLICE_BYTES_W + 1)'(halves_low[4:0]) + (SLICE_BYTES_W + 1)'(slice_bytes);
  assign page_end = 13'(halves_low[11:0]) + 13'(slice_bytes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= halves_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_slice.req <= halves_req;
    out_slice.recip <= halves_recip;
    out_slice.addr <= {halves_high + 32'(halves_low[33:32]), halves_low[31:0]};
    out_slice.bytes <= slice_bytes;
    out_slice.beats <= WRITE_BEATS_OUT_W'((slice_end + 12'd31) >> 5);
    out_slice.split <= (page_end > 13'h1000);
    out_slice.first_beats <= WRITE_BEATS_OUT_W'(8'd128 - 8'(halves_low[11:5]));
    out_slice.row_ok <= halves_row_ok;
  end

endmodule
