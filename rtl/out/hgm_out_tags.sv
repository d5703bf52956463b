// Write tags and B responses

module hgm_out_tags
  import hgm_pkg::*;
  import hgm_out_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES,
    parameter int WR_TAGS = 64,
    localparam int WTAG_BITS = $clog2(WR_TAGS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   alloc_valid,
    input  logic                   alloc_split,
    input  wtag_t                  alloc_entry,
    output logic  [ WTAG_BITS-1:0] tag_first,
    output logic  [ WTAG_BITS-1:0] tag_second,
    output logic                   one_free,
    output logic                   two_free,
    input  logic                   b_valid_in,
    input  logic  [ WTAG_BITS-1:0] b_tag_in,
    input  logic  [           1:0] b_resp_in,
    output logic                   written_valid,
    output logic  [   QUEUE_W-1:0] written_qid,
    output logic  [   JSLOT_W-1:0] written_job,
    output logic  [  HALVES_W-1:0] written_halves,
    output logic                   written_error,
    output logic  [     ROW_W-1:0] written_row,
    output logic                   done_valid,
    output logic  [   QUEUE_W-1:0] done_queue,
    output logic  [   JSLOT_W-1:0] done_job,
    output logic                   done_fault,
    output logic  [NUM_QUEUES-1:0] complete_event
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int ENTRY_W = $bits(wtag_t);

  // Pad the table to a 128-entry register file. The wrapper keeps 64 entries of
  // this width in flops, which take several times the area of the macro.
  localparam int TABLE_DEPTH = (WR_TAGS < 128) ? 128 : WR_TAGS;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  logic [WTAG_BITS:0] tag_tail;
  logic [WTAG_BITS:0] tag_head;
  logic [WTAG_BITS:0] tags_used;
  logic [WR_TAGS-1:0] tag_returned;

  assign tags_used  = tag_tail - tag_head;
  assign one_free   = (tags_used < (WTAG_BITS + 1)'(WR_TAGS));
  assign two_free   = (tags_used < (WTAG_BITS + 1)'(WR_TAGS - 1));
  assign tag_first  = tag_tail[WTAG_BITS-1:0];
  assign tag_second = tag_first + 1'b1;

  // Allocate one tag, or two for a split slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_tail <= '0;
    end else if (alloc_valid) begin
      tag_tail <= tag_tail + (alloc_split ? (WTAG_BITS + 1)'(2) : (WTAG_BITS + 1)'(1));
    end
  end

  // Write the second tag of a split slice in the next cycle. The scheduler
  // never allocates in that cycle, and the B of that tag comes much later.
  logic                  second_pending;
  logic  [WTAG_BITS-1:0] second_tag;
  wtag_t                 second_entry;
  logic                  table_write;
  logic  [WTAG_BITS-1:0] table_addr;
  wtag_t                 table_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_pending <= 1'b0;
    end else begin
      second_pending <= alloc_valid && alloc_split;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      second_tag   <= tag_second;
      second_entry <= alloc_entry;
    end
  end

  assign table_write = alloc_valid || second_pending;
  assign table_addr  = second_pending ? second_tag : tag_first;
  assign table_data  = second_pending ? second_entry : alloc_entry;

  // Tag table, read as the B response arrives
  logic b_valid;
  logic [WTAG_BITS-1:0] b_tag;
  logic b_error;
  wtag_t b_entry;

  hgm_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(TABLE_ADDR_W'(table_addr)),
      .wr_data(table_data),
      .rd_en  (b_valid_in),
      .rd_addr(TABLE_ADDR_W'(b_tag_in)),
      .rd_data(b_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= b_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    b_tag   <= b_tag_in;
    b_error <= (b_resp_in != RESP_OKAY);
  end

  // Row writes count toward their job, records finish
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid  <= 1'b0;
      done_valid     <= 1'b0;
      complete_event <= '0;
    end else begin
      written_valid  <= b_valid && (b_entry.kind == WKIND_ROW);
      done_valid     <= b_valid && (b_entry.kind != WKIND_ROW);
      complete_event <= '0;
      if (b_valid && b_entry.kind == WKIND_CPL) begin
        complete_event[QUEUE_BITS'(b_entry.qid)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    written_qid <= b_entry.qid;
    written_job <= b_entry.job;
    written_halves <= b_entry.halves;
    written_error <= b_error;
    written_row <= b_entry.row;
    done_queue <= b_entry.qid;
    done_job <= b_entry.job;
    done_fault <= (b_entry.kind == WKIND_FAULT);
  end

  // Retire tags in ring order once their B has returned
  logic tag_release;

  assign tag_release = (tags_used != '0) && tag_returned[tag_head[WTAG_BITS-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_head <= '0;
      tag_returned <= '0;
    end else begin
      if (tag_release) begin
        tag_head <= tag_head + 1'b1;
        tag_returned[tag_head[WTAG_BITS-1:0]] <= 1'b0;
      end
      if (b_valid) begin
        tag_returned[b_tag] <= 1'b1;
      end
    end
  end

endmodule
