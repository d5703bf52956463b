// Output writer definitions

package hgm_out_pkg;
  import hgm_pkg::*;

  // Write-side sizes. The output multipliers cover the FP32 words of one write
  // beat, and a BF16 beat takes them twice.
  localparam int FMUL_LANES = MEM_DATA_W / 32;
  localparam int SLICE_BYTES_W = 11;
  localparam int WRITE_BEATS_OUT_W = 6;
  localparam int WORDS_W = 6;
  localparam int HALVES_W = 2;
  localparam int PENDING_W = 9;
  localparam int REMAINING_W = ROW_W + 4;
  localparam int CPL_INDEX_BYTES_LOG = 4;

  // Scale operand of the output multipliers, shared by every lane
  localparam int FMUL_EXP_W = 11;
  localparam int FMUL_TZ_W = 6;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
    logic [FMUL_EXP_W-1:0] exponent;
  } fmul_scale_t;

  // Zero counts of a 24-bit significand, 23 for zero
  function automatic logic [4:0] leading_zeros24(input logic [23:0] value);
    logic [4:0] count;
    count = 5'd23;
    for (int i = 0; i < 24; i++) begin
      if (value[i]) begin
        count = 5'(23 - i);
      end
    end
    return count;
  endfunction

  function automatic logic [4:0] trailing_zeros24(input logic [23:0] value);
    logic [4:0] count;
    count = 5'd23;
    for (int i = 23; i >= 0; i--) begin
      if (value[i]) begin
        count = 5'(i);
      end
    end
    return count;
  endfunction

  // A row slice on its way into the address and reciprocal pipeline
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic [JSLOT_W-1:0] job;
    logic [ROW_W-1:0] row;
    logic [SLICE_W-1:0] slice;
    logic [SLICE_ELEMS_W-1:0] elems;
    logic mean;
    logic empty;
    out_fmt_e out_fmt;
  } slice_req_t;

  // A row slice ready to be written
  typedef struct packed {
    slice_req_t req;
    fp32_t recip;
    logic [ADDR_W-1:0] addr;
    logic [SLICE_BYTES_W-1:0] bytes;
    logic [WRITE_BEATS_OUT_W-1:0] beats;
    logic split;
    logic [WRITE_BEATS_OUT_W-1:0] first_beats;
    logic row_ok;
  } slice_t;

  // One final vector, an empty slice or the marker that closes an abandoned slice
  typedef struct packed {
    vec_t data;
    logic [VEC_IN_SLICE_W-1:0] vec_index;
    logic terminal;
    logic empty;
  } item_t;

  // W work in AW order
  typedef struct packed {
    logic record;
    logic [2:0] rotate;
    logic [WORDS_W-1:0] words;
    logic [WRITE_BEATS_OUT_W-1:0] beats;
    logic [WRITE_BEATS_OUT_W-1:0] first_last;
    logic [4:0] end_offset;
    logic [4:0] start_offset;
  } order_t;

  // AW work, one or two bursts
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [WRITE_BEATS_OUT_W-1:0] beats;
    logic split;
    logic [WRITE_BEATS_OUT_W-1:0] first_beats;
    logic [MEM_TAG_W-1:0] tag;
    logic [MEM_TAG_W-1:0] second_tag;
  } aw_cmd_t;

  typedef enum logic [1:0] {
    WKIND_ROW   = 2'd0,
    WKIND_CPL   = 2'd1,
    WKIND_FAULT = 2'd2
  } wkind_e;

  // Job fields read per slice and per record, one table RAM entry per queue
  // and job slot
  typedef struct packed {
    logic [ADDR_W-1:0] out_addr;
    logic [31:0] out_stride;
    logic [ROW_W-1:0] rows;
    logic [SLICE_W-1:0] last_slice;
    logic [DESC_IDX_W-1:0] desc_index;
    logic [JOB_TAG_W-1:0] job_tag;
  } job_fields_t;

  // Write tag table entry
  typedef struct packed {
    wkind_e kind;
    logic [QUEUE_W-1:0] qid;
    logic [JSLOT_W-1:0] job;
    logic [HALVES_W-1:0] halves;
    logic [ROW_W-1:0] row;
  } wtag_t;

endpackage
