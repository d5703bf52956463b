// Hingham-SpMM shared definitions

package hgm_pkg;

  // Every unit imports this package and none uses all of it
  /* verilator lint_off UNUSEDPARAM */

  // Build limits (full build; the reduced build uses fewer entries)
  localparam int MAX_QUEUES = 16;
  localparam int QUEUE_W = 4;
  localparam int JOB_SLOTS = 2;
  localparam int JSLOT_W = 1;
  localparam int STREAMS = 4;
  localparam int STREAM_W = 2;
  localparam int OFFER_DEPTH = 2;
  localparam int PAYLOAD_SLOTS = 4;
  localparam int PAYLOAD_SLOT_W = 2;
  localparam int LANES = 32;
  localparam int WINDOWS = 4;
  localparam int WINDOW_W = 2;

  localparam int SLOT_W = 9;
  localparam int TAG_W = 7;
  localparam int ACC_W = 8;
  localparam int CHUNK_W = 6;

  // Job-slot generation, advanced by every abort of the slot
  localparam int GEN_W = 1;

  // AXI ports
  localparam int ADDR_W = 64;
  localparam int GATHER_DATA_W = 512;
  localparam int GATHER_STRB_W = GATHER_DATA_W / 8;
  localparam int GATHER_ID_W = 7;
  localparam int MEM_DATA_W = 256;
  localparam int MEM_STRB_W = MEM_DATA_W / 8;
  localparam int MEM_ID_W = 8;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int GATHER_BEAT_BYTES = GATHER_DATA_W / 8;
  localparam int MEM_BEAT_BYTES = MEM_DATA_W / 8;

  // Job, row and element fields
  localparam int ROW_W = 32;
  localparam int NNZ_W = 32;
  localparam int COL_W = 32;
  localparam int STRIDE_W = 24;
  localparam int DIM_W = 11;
  localparam int MIN_DIM = 4;
  localparam int MAX_DIM = 1024;
  localparam int DESC_IDX_W = 16;
  localparam int JOB_TAG_W = 16;
  localparam int RING_LOG_W = 4;
  localparam int WEIGHT_W = 8;
  localparam int QUANTUM_W = 8;
  localparam int DEFAULT_QUANTUM = 8;

  // Row slices: a wide row is reduced as slices of at most 256 elements
  localparam int SLICE_ELEMS = 256;
  localparam int SLICE_W = 2;
  localparam int SLICE_ELEMS_W = 9;
  localparam int VEC_IN_SLICE_W = 3;

  // Requests and accumulator blocks
  localparam int BEATS_W = 5;
  localparam int BURSTS_W = 3;
  localparam int MAX_BURSTS = 4;
  localparam int BURST_BEATS_W = 5;
  localparam int ACC_CLASS_W = 2;
  localparam int ACC_CLASSES = 4;
  localparam int WRITE_BEATS_W = 7;
  localparam int ACC_RESERVED_PER_QUEUE = 8;
  localparam int MIN_CHUNK_CAP = 2;

  // Caps and counts
  localparam int CAP_W = 16;
  localparam int COUNT_W = 32;

  // Descriptor and completion record
  localparam int DESC_BYTES = 64;
  localparam int DESC_BEATS = DESC_BYTES / MEM_BEAT_BYTES;
  localparam int CPL_BYTES = 16;

  // INT8 row header
  localparam int INT8_HDR_BYTES = 8;

  // Binary32 constants
  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [31:0] FP32_ONE = 32'h3f80_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;

  typedef enum logic [1:0] {
    MODE_SUM  = 2'd0,
    MODE_MEAN = 2'd1,
    MODE_MAX  = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    ELEM_FP32 = 2'd0,
    ELEM_BF16 = 2'd1,
    ELEM_FP16 = 2'd2,
    ELEM_INT8 = 2'd3
  } elem_fmt_e;

  typedef enum logic {
    OUT_FP32 = 1'b0,
    OUT_BF16 = 1'b1
  } out_fmt_e;

  typedef enum logic [2:0] {
    QSTATE_DISABLED  = 3'd0,
    QSTATE_ACTIVE    = 3'd1,
    QSTATE_ABORTING  = 3'd2,
    QSTATE_FAULTED   = 3'd3,
    QSTATE_RESETTING = 3'd4
  } qstate_e;

  typedef enum logic [7:0] {
    FAULT_NONE          = 8'h00,
    FAULT_DESC_MODE     = 8'h01,
    FAULT_DESC_WINDOW   = 8'h02,
    FAULT_DESC_ALIGN    = 8'h03,
    FAULT_DESC_RANGE    = 8'h04,
    FAULT_DESC_CAP      = 8'h05,
    FAULT_ROWPTR_ORDER  = 8'h10,
    FAULT_INDEX_RANGE   = 8'h11,
    FAULT_DESC_READ     = 8'h20,
    FAULT_CSR_READ      = 8'h21,
    FAULT_GATHER_SLVERR = 8'h22,
    FAULT_GATHER_DECERR = 8'h23,
    FAULT_WRITE_RESP    = 8'h24,
    FAULT_ADDR_CHECK    = 8'h30
  } fault_e;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Fault sources, one element each in hgm_fault_if
  localparam int FSRC_DESC = 0;
  localparam int FSRC_CSR = 1;
  localparam int FSRC_GATHER = 2;
  localparam int FSRC_RETURN = 3;
  localparam int FSRC_OUT = 4;
  localparam int FAULT_SRCS = 5;

  // Drain reporters, one element each in hgm_abort_if
  localparam int DRAIN_DESC = 0;
  localparam int DRAIN_CSR = 1;
  localparam int DRAIN_ARB = 2;
  localparam int DRAIN_GATHER = 3;
  localparam int DRAIN_RETURN = 4;
  localparam int DRAIN_ALIGN = 5;
  localparam int DRAIN_REDUCE = 6;
  localparam int DRAIN_OUT = 7;
  localparam int DRAIN_UNITS = 8;

  // Memory-port read clients
  localparam int MEM_CLIENT_DESC = 0;
  localparam int MEM_CLIENT_CSR = 1;
  localparam int MEM_CLIENTS = 2;
  localparam int MEM_TAG_W = MEM_ID_W - 1;

  typedef logic [31:0] fp32_t;
  typedef logic [LANES-1:0][31:0] vec_t;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [ROW_W-1:0] rows;
    logic [STRIDE_W-1:0] stride;
    logic [DIM_W-1:0] dim;
    elem_fmt_e fmt;
    logic valid;
  } window_t;

  typedef struct packed {
    logic enable;
    logic [ADDR_W-1:0] ring_base;
    logic [RING_LOG_W-1:0] ring_log;
    logic [ADDR_W-1:0] cpl_base;
    logic [DESC_IDX_W-1:0] tail;
    logic [WEIGHT_W-1:0] weight;
    logic [QUANTUM_W-1:0] quantum;
    logic [CAP_W-1:0] cap_beats;
    logic [CAP_W-1:0] cap_slots;
    logic [CAP_W-1:0] cap_acc;
    logic [CAP_W-1:0] cap_chunks;
  } queue_cfg_t;

  // Fields of a dispatched job, with its table window resolved
  typedef struct packed {
    logic [DESC_IDX_W-1:0] desc_index;
    logic [JOB_TAG_W-1:0] job_tag;
    mode_e mode;
    logic weighted;
    out_fmt_e out_fmt;
    logic [WINDOW_W-1:0] window_index;
    window_t window;
    logic [ROW_W-1:0] rows;
    logic [ADDR_W-1:0] rowptr_addr;
    logic [ADDR_W-1:0] col_addr;
    logic [ADDR_W-1:0] val_addr;
    logic [ADDR_W-1:0] out_addr;
    logic [31:0] out_stride;
    logic [SLICE_W-1:0] last_slice;
    logic [BEATS_W-1:0] max_beats;
    logic [ACC_CLASS_W-1:0] max_acc_class;
  } job_t;

  // One request of the CSR streamer: one nonzero of one row slice, or an
  // empty-row slice that gathers nothing
  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic [STREAM_W-1:0] stream;
    logic empty;
    logic [ROW_W-1:0] row;
    logic [SLICE_W-1:0] slice;
    logic [NNZ_W-1:0] row_nnz;
    logic first;
    logic last;
    logic [COL_W-1:0] column;
    fp32_t weight;
    logic [BEATS_W-1:0] beats;
    logic [BURSTS_W-1:0] bursts;
    logic [11:0] addr_low;
    logic [ACC_CLASS_W-1:0] acc_class;
    logic [WRITE_BEATS_W-1:0] write_beats;
  } req_t;

  // Fields of a request that arbitration reads, held in the offer registers.
  // The slot names the request's payload entry within its stream.
  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic empty;
    logic first;
    logic last;
    logic [BEATS_W-1:0] beats;
    logic [BURSTS_W-1:0] bursts;
    logic [ACC_CLASS_W-1:0] acc_class;
    logic [WRITE_BEATS_W-1:0] write_beats;
    logic [PAYLOAD_SLOT_W-1:0] slot;
  } offer_t;

  // Fields of a request that only the gather issuer reads, held in the payload RAM
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [SLICE_W-1:0] slice;
    logic [NNZ_W-1:0] row_nnz;
    logic [COL_W-1:0] column;
    fp32_t weight;
    logic [11:0] addr_low;
  } payload_t;

  // A granted request with the resources it holds. Its gather IDs come from the
  // issuer's free pool, one per burst.
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    req_t req;
    logic [SLOT_W-1:0] slot;
    logic [ACC_W-1:0] acc_base;
  } grant_t;

  // What every beat, vector and final vector of a request carries
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic [JSLOT_W-1:0] job;
    logic [ROW_W-1:0] row;
    logic [SLICE_W-1:0] slice;
    logic [NNZ_W-1:0] row_nnz;
    logic first;
    logic last;
    fp32_t weight;
    logic [ACC_W-1:0] acc_base;
    logic [ACC_CLASS_W-1:0] acc_class;
    mode_e mode;
    elem_fmt_e fmt;
    out_fmt_e out_fmt;
    logic [SLICE_ELEMS_W-1:0] elems;
    logic [5:0] hdr_off;
    logic [1:0] hdr_beats;
    logic [5:0] elem_off;
    logic [BEATS_W-1:0] beats;
  } meta_t;

  // Burst entry, written by the issuer before its AR leaves. The return buffer
  // keeps the owner and landing state under the ID and the rest as the burst
  // record of its first slot.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BURST_BEATS_W-1:0] beats;
    logic first_burst;
    logic last_burst;
    meta_t meta;
  } burst_t;

  // A released return-buffer beat
  typedef struct packed {
    meta_t meta;
    logic [BEATS_W-1:0] index;
    logic err;
  } beat_info_t;

  // A vector entering the reduction
  typedef struct packed {
    meta_t meta;
    logic [VEC_IN_SLICE_W-1:0] vec_index;
    logic last_vec;
  } vec_info_t;

  // Fault report
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic [JSLOT_W-1:0] job;
    fault_e code;
    logic [ROW_W-1:0] row;
    logic [NNZ_W-1:0] nnz;
  } fault_t;

  // Completion or fault record request
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic [JSLOT_W-1:0] job;
    fault_e code;
    logic [ROW_W-1:0] row;
    logic [NNZ_W-1:0] nnz;
  } record_t;

  // Split a request into its offer and its payload, and join them again. Each half
  // reads only its own fields of the request, and the join does not read the slot.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic offer_t offer_of(req_t request, logic [PAYLOAD_SLOT_W-1:0] slot);
    return
    '{
        job: request.job,
        empty: request.empty,
        first: request.first,
        last: request.last,
        beats: request.beats,
        bursts: request.bursts,
        acc_class: request.acc_class,
        write_beats: request.write_beats,
        slot: slot
    }
    ;
  endfunction

  function automatic payload_t payload_of(req_t request);
    return
    '{
        row: request.row,
        slice: request.slice,
        row_nnz: request.row_nnz,
        column: request.column,
        weight: request.weight,
        addr_low: request.addr_low
    }
    ;
  endfunction

  function automatic req_t join_request(offer_t offer, payload_t payload,
                                        logic [STREAM_W-1:0] stream);
    return
    '{
        job: offer.job,
        stream: stream,
        empty: offer.empty,
        row: payload.row,
        slice: payload.slice,
        row_nnz: payload.row_nnz,
        first: offer.first,
        last: offer.last,
        column: payload.column,
        weight: payload.weight,
        beats: offer.beats,
        bursts: offer.bursts,
        addr_low: payload.addr_low,
        acc_class: offer.acc_class,
        write_beats: offer.write_beats
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Accumulator vectors of a block size class
  function automatic int unsigned acc_class_vectors(logic [ACC_CLASS_W-1:0] acc_class);
    return 1 << acc_class;
  endfunction

  // Bytes per element of a table format
  function automatic logic [2:0] elem_bytes(elem_fmt_e fmt);
    unique case (fmt)
      ELEM_FP32: return 3'd4;
      ELEM_BF16, ELEM_FP16: return 3'd2;
      default: return 3'd1;
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
