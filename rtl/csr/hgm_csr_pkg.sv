// CSR streamer definitions

package hgm_csr_pkg;
  import hgm_pkg::*;

  // Staging and buffering depths
  localparam int ROWPTR_BEATS = 4;
  localparam int ROW_FIFO_DEPTH = 4;
  localparam int SEG_FIFO_DEPTH = 16;
  localparam int HEAD_DEPTH = 2;

  // Entries of a stream in the arbiter that the stream has not yet seen taken or
  // dropped, one more than OFFER_DEPTH because take and drop arrive a cycle late
  localparam int OFFER_ENTRIES = OFFER_DEPTH + 1;

  localparam int CHUNK_WORDS = 8;
  localparam int WORD_W = 3;
  localparam int BEAT_ADDR_W = ADDR_W - 5;
  localparam int USES_W = 6;
  localparam int BEAT_COUNT_W = 2;

  // Low row bits that block ownership compares. A stream's owned row is never
  // more than a few dozen rows behind the walker, far below 2^ROW_TAG_W.
  localparam int ROW_TAG_W = 8;

  // Memory-port tags: bit 6 set for row-pointer beats (low bits name the queue),
  // clear for chunk beats (low bits name the chunk)
  localparam int TAG_ROWPTR_BIT = MEM_TAG_W - 1;

  // Chunk operations requested by a walker
  typedef enum logic [1:0] {
    OP_ALLOC = 2'd0,
    OP_CLOSE = 2'd1,
    OP_MARK  = 2'd2
  } chunk_op_e;

  // Run of nonzeros of one row slice inside one staged chunk
  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic [CHUNK_W-1:0] chunk;
    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] extra;
    logic unit_end;
  } segment_t;

  // Row handed to a stream
  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic [ROW_W-1:0]   row;
    logic [NNZ_W-1:0]   nnz;
    logic [NNZ_W-1:0]   base;
  } row_entry_t;

  // Row and progress of a stream, held in the cursor RAM of the refill pipeline
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [NNZ_W-1:0] nnz;
    logic [NNZ_W-1:0] base;
    logic [NNZ_W-1:0] remaining;
  } cursor_t;

  // Per-job constants that the refill pipeline reads, one job a cycle
  typedef struct packed {
    logic read_values;
    out_fmt_e out_fmt;
    elem_fmt_e fmt;
    logic [SLICE_W-1:0] last_slice;
    logic [SLICE_ELEMS_W-1:0] last_elems;
    logic [11:0] base_low;
    logic [11:0] stride_low;
    logic [ROW_W-1:0] table_rows;
    logic [WORD_W-1:0] value_skew;
  } refill_info_t;

  // What a stream hands to the refill pipeline when it is picked. A pick of an
  // idle stream either only loads its next row into the cursor RAM or, when
  // the row can start at once, also makes its first request.
  typedef struct packed {
    logic load;
    logic direct;
    logic [JSLOT_W-1:0] job;
    logic empty;
    logic [SLICE_W-1:0] slice;
    logic [CHUNK_W-1:0] chunk;
    logic [WORD_W-1:0] word;
  } pick_t;

  // A picked stream with its cursor
  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic empty;
    logic [ROW_W-1:0] row;
    logic [SLICE_W-1:0] slice;
    logic [NNZ_W-1:0] nnz;
    logic [NNZ_W-1:0] remaining;
    logic [NNZ_W-1:0] base;
    logic [CHUNK_W-1:0] chunk;
    logic [WORD_W-1:0] word;
  } refill_t;

  // Fields of a pushed request that the stream keeps until it is taken or dropped
  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic empty;
    logic first;
    logic last;
    logic [ROW_TAG_W-1:0] row;
    logic [SLICE_W-1:0] slice;
  } sent_t;

endpackage
