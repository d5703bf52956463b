// Output writer

module hgm_out_writer
  import hgm_pkg::*;
  import hgm_out_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES,
    parameter int WR_TAGS = 64,
    parameter int ITEM_DEPTH = 64
) (
    input logic                 clk,
    input logic                 rst_n,
          hgm_cfg_if.unit       cfg,
          hgm_job_if.dst        job,
          hgm_vec_if.dst        final_vec,
          hgm_empty_if.dst      empty,
          hgm_mem_wr_if.client  mem_wr,
          hgm_free_if.out       free,
          hgm_record_if.out     record,
          hgm_fault_if.src      fault,
          hgm_abort_if.unit     abort,
          hgm_status_if.out_src status
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  localparam int WTAG_BITS = $clog2(WR_TAGS);
  localparam int CLOSED_W = $clog2(ITEM_DEPTH) + 2;
  localparam int ITEM_W = $bits(item_t);
  localparam int SLICE_ENTRY_W = $bits(slice_t);
  localparam int AW_QUEUE_DEPTH = 4;
  localparam int ORDER_DEPTH = 8;
  localparam int AW_CMD_W = $bits(aw_cmd_t);
  localparam int ORDER_W = $bits(order_t);

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_STREAM,
    SCHED_DROP
  } sched_state_e;

  // Input skids

  logic      ports_live;
  logic      vec_valid;
  logic      vec_ready;
  vec_t      vec_data;
  vec_info_t vec_info;
  logic      vec_spare_full;
  vec_t      vec_spare_data;
  vec_info_t vec_spare_info;
  logic      empty_valid;
  logic      empty_ready;
  // Gather fields of the metadata are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t     empty_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      empty_spare_full;
  meta_t     empty_spare_meta;

  // Gate the internal ports with a registered copy of rst_n. The reset buffer
  // tree then stays off the port paths, and the extra cycle is harmless
  // because every unit resets on the same edge.
  always_ff @(posedge clk) begin
    ports_live <= rst_n;
  end

  // Take every final vector and empty slice into a two-entry skid, so that both
  // readies come from flops. The choice between them and the drop of aborted
  // items are made at the skid heads.
  assign final_vec.ready = ports_live && !vec_spare_full;
  assign empty.ready = ports_live && !empty_spare_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vec_valid <= 1'b0;
      vec_spare_full <= 1'b0;
      empty_valid <= 1'b0;
      empty_spare_full <= 1'b0;
    end else begin
      if (vec_ready || !vec_valid) begin
        vec_valid <= vec_spare_full || (final_vec.valid && ports_live);
        vec_spare_full <= 1'b0;
      end else if (final_vec.valid && final_vec.ready) begin
        vec_spare_full <= 1'b1;
      end
      if (empty_ready || !empty_valid) begin
        empty_valid <= empty_spare_full || (empty.valid && ports_live);
        empty_spare_full <= 1'b0;
      end else if (empty.valid && empty.ready) begin
        empty_spare_full <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vec_ready || !vec_valid) begin
      vec_data <= vec_spare_full ? vec_spare_data : final_vec.data;
      vec_info <= vec_spare_full ? vec_spare_info : final_vec.info;
    end
    if (final_vec.valid && final_vec.ready && vec_valid && !vec_ready) begin
      vec_spare_data <= final_vec.data;
      vec_spare_info <= final_vec.info;
    end
    if (empty_ready || !empty_valid) begin
      empty_meta <= empty_spare_full ? empty_spare_meta : empty.meta;
    end
    if (empty.valid && empty.ready && empty_valid && !empty_ready) begin
      empty_spare_meta <= empty.meta;
    end
  end

  // Input selection

  // Gather fields of the metadata are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t               vec_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                vec_first;
  logic                vec_aborted;
  logic                empty_aborted;
  logic                in_open;
  logic  [QUEUE_W-1:0] in_qid;
  logic  [JSLOT_W-1:0] in_job;
  logic                prefer_empty;
  logic                lookup_hold;
  logic                abandon_now;
  logic                abandon_fire;
  logic                take_empty;
  logic                vec_take;
  logic                empty_take;
  logic                vec_keep;
  logic                empty_keep;
  logic                slice_start;
  logic                slice_close;

  logic                item_in_valid;
  logic                item_in_ready;
  item_t               item_in;
  logic                item_out_valid;
  logic                item_out_ready;
  item_t               item_out;

  assign vec_meta = vec_info.meta;
  assign vec_first = (vec_info.vec_index == '0);
  assign vec_aborted = abort.jobs[QUEUE_BITS'(vec_meta.qid)][vec_meta.job];
  assign empty_aborted = abort.jobs[QUEUE_BITS'(empty_meta.qid)][empty_meta.job];

  // Close an open request whose job was aborted, so that its slice can be dropped whole.
  // The marker waits for room in the item queue, because the scheduler pairs every
  // closed slice with its terminal item.
  assign abandon_now = in_open && abort.jobs[QUEUE_BITS'(in_qid)][in_job];
  assign abandon_fire = abandon_now && item_in_ready;
  assign take_empty = !in_open && empty_valid && (prefer_empty || !vec_valid);

  assign vec_ready = item_in_ready && !abandon_now && !take_empty && !lookup_hold;
  assign empty_ready = item_in_ready && take_empty && !lookup_hold;

  assign vec_take = vec_valid && vec_ready;
  assign empty_take = empty_valid && empty_ready;
  assign vec_keep = vec_take && (vec_first ? !vec_aborted : in_open);
  assign empty_keep = empty_take && !empty_aborted;
  assign slice_start = (vec_take && vec_first && !vec_aborted) || empty_keep;
  assign slice_close = (vec_keep && vec_info.last_vec) || empty_keep || abandon_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open <= 1'b0;
      in_qid <= '0;
      in_job <= '0;
      prefer_empty <= 1'b0;
    end else begin
      if (abandon_fire) begin
        in_open <= 1'b0;
      end else if (vec_take) begin
        if (vec_first) begin
          in_open <= !vec_aborted && !vec_info.last_vec;
          in_qid  <= vec_meta.qid;
          in_job  <= vec_meta.job;
        end else if (vec_info.last_vec) begin
          in_open <= 1'b0;
        end
      end
      if (vec_take && vec_first) begin
        prefer_empty <= 1'b1;
      end else if (empty_take) begin
        prefer_empty <= 1'b0;
      end
    end
  end

  // Queue the item
  always_comb begin
    item_in_valid = abandon_now || vec_keep || empty_keep;
    item_in.data = vec_data;
    item_in.vec_index = vec_info.vec_index;
    item_in.terminal = 1'b1;
    item_in.empty = 1'b0;
    if (!abandon_now && vec_keep) begin
      item_in.terminal = vec_info.last_vec;
    end else if (!abandon_now) begin
      item_in.empty = 1'b1;
    end
  end

  hgm_out_queue #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEM_DEPTH)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_in_valid),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_out_valid),
      .out_ready(item_out_ready),
      .out_data (item_out)
  );

  // Free the accumulator block after the last final vector of the row slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free.acc_valid <= 1'b0;
    end else begin
      free.acc_valid <= vec_take && vec_info.last_vec && vec_meta.last;
    end
  end

  always_ff @(posedge clk) begin
    free.acc_base  <= vec_meta.acc_base;
    free.acc_class <= vec_meta.acc_class;
  end

  // Slice address and reciprocal

  slice_req_t               prep_req;
  logic       [  NNZ_W-1:0] prep_nnz;
  logic                     prep_read;
  logic       [QUEUE_W-1:0] prep_qid;
  logic       [JSLOT_W-1:0] prep_job;
  logic       [ ADDR_W-1:0] prep_out_addr;
  logic       [       31:0] prep_out_stride;
  logic       [  ROW_W-1:0] prep_rows;
  logic       [SLICE_W-1:0] prep_last_slice;
  logic                     prep_out_valid;
  slice_t                   prep_out;
  // Never low, because every slice in the pipeline holds an item in the item queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     slice_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     slice_valid;
  logic                     slice_ready;
  slice_t                   slice;

  always_comb begin
    if (empty_take) begin
      prep_req.qid = empty_meta.qid;
      prep_req.job = empty_meta.job;
      prep_req.row = empty_meta.row;
      prep_req.slice = empty_meta.slice;
      prep_req.elems = empty_meta.elems;
      prep_req.mean = 1'b0;
      prep_req.empty = 1'b1;
      prep_req.out_fmt = empty_meta.out_fmt;
      prep_nnz = empty_meta.row_nnz;
    end else begin
      prep_req.qid = vec_meta.qid;
      prep_req.job = vec_meta.job;
      prep_req.row = vec_meta.row;
      prep_req.slice = vec_meta.slice;
      prep_req.elems = vec_meta.elems;
      prep_req.mean = (vec_meta.mode == MODE_MEAN);
      prep_req.empty = 1'b0;
      prep_req.out_fmt = vec_meta.out_fmt;
      prep_nnz = vec_meta.row_nnz;
    end
  end

  hgm_out_prep u_prep (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (slice_start),
      .in_req        (prep_req),
      .in_row_nnz    (prep_nnz),
      .job_read      (prep_read),
      .job_qid       (prep_qid),
      .job_slot      (prep_job),
      .job_out_addr  (prep_out_addr),
      .job_out_stride(prep_out_stride),
      .job_rows      (prep_rows),
      .job_last_slice(prep_last_slice),
      .out_valid     (prep_out_valid),
      .out_slice     (prep_out)
  );

  hgm_out_queue #(
      .WIDTH(SLICE_ENTRY_W),
      .DEPTH(ITEM_DEPTH)
  ) u_slices (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prep_out_valid),
      .in_ready (slice_in_ready),
      .in_data  (prep_out),
      .out_valid(slice_valid),
      .out_ready(slice_ready),
      .out_data (slice)
  );

  // Slices whose items are all queued, in order
  logic [CLOSED_W-1:0] closed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= '0;
    end else begin
      closed <= closed + CLOSED_W'(slice_close) - CLOSED_W'(slice_valid && slice_ready);
    end
  end

  // Write tags

  logic         [    WTAG_BITS-1:0]       tag_first;
  logic         [    WTAG_BITS-1:0]       tag_second;
  logic                                   tag_one_free;
  logic                                   tag_two_free;
  wtag_t                                  alloc_entry;
  logic                                   written_valid;
  logic         [      QUEUE_W-1:0]       written_qid;
  logic         [      JSLOT_W-1:0]       written_job;
  logic         [     HALVES_W-1:0]       written_halves;
  logic                                   written_error;
  logic         [        ROW_W-1:0]       written_row;

  // Scheduler

  sched_state_e                           sched_state;
  logic                                   record_pending;
  logic                                   record_pending_fault;
  logic         [      QUEUE_W-1:0]       record_pending_qid;
  logic         [      JSLOT_W-1:0]       record_pending_job;
  logic         [       ADDR_W-1:0]       record_pending_addr;
  logic         [   MEM_DATA_W-1:0]       record_pending_data;
  logic         [   MEM_STRB_W-1:0]       record_pending_strb;
  logic                                   record_sent;

  logic                                   aw_cmd_valid;
  logic                                   aw_cmd_ready;
  aw_cmd_t                                aw_cmd;
  logic                                   aw_out_valid;
  logic                                   aw_out_ready;
  aw_cmd_t                                aw_out;
  logic                                   order_valid;
  logic                                   order_ready;
  order_t                                 order;
  logic                                   order_out_valid;
  logic                                   order_out_ready;
  order_t                                 order_out;

  logic                                   room;
  logic                                   slice_available;
  logic                                   slice_drop;
  logic                                   record_go;
  logic                                   drop_go;
  logic                                   commit_go;
  logic         [              4:0]       slice_end;

  logic         [      QUEUE_W-1:0]       current_qid;
  logic         [      JSLOT_W-1:0]       current_job;
  fp32_t                                  current_scale;
  out_fmt_e                               current_fmt;
  logic         [SLICE_ELEMS_W-1:0]       current_elems;
  logic         [      WORDS_W-1:0]       group_index;
  logic         [SLICE_ELEMS_W-1:0]       item_left;
  logic         [SLICE_ELEMS_W-1:0]       item_lanes;
  logic         [      WORDS_W-1:0]       item_words;
  logic         [      WORDS_W-1:0]       item_groups;
  logic                                   item_last_group;
  logic                                   format_enable;
  logic                                   group_issue;
  logic                                   drop_done;
  logic         [   FMUL_LANES-1:0][31:0] issue_lanes;

  assign room = aw_cmd_ready && order_ready;
  assign slice_available = slice_valid && (closed != '0);
  assign slice_drop = !slice.row_ok || abort.jobs[QUEUE_BITS'(slice.req.qid)][slice.req.job];
  assign record_go = (sched_state == SCHED_IDLE) && record_pending && room && tag_one_free;
  assign drop_go = (sched_state == SCHED_IDLE) && !record_go && slice_available && slice_drop;

  // Records go ahead of every queued row slice
  assign commit_go = (sched_state == SCHED_IDLE) && !record_pending && slice_available
                   && !slice_drop && room && tag_two_free;
  assign slice_ready = drop_go || commit_go;
  assign slice_end = slice.addr[4:0] + slice.bytes[4:0];

  // AW and W work in the same order
  always_comb begin
    aw_cmd_valid = record_go || commit_go;
    order_valid  = record_go || commit_go;
    if (record_go) begin
      aw_cmd.addr = record_pending_addr;
      aw_cmd.beats = WRITE_BEATS_OUT_W'(1);
      aw_cmd.split = 1'b0;
      aw_cmd.first_beats = WRITE_BEATS_OUT_W'(1);
      order.record = 1'b1;
      order.rotate = '0;
      order.words = '0;
      order.beats = WRITE_BEATS_OUT_W'(1);
      order.first_last = '0;
      order.end_offset = '0;
      order.start_offset = '0;
    end else begin
      aw_cmd.addr = slice.addr;
      aw_cmd.beats = slice.beats;
      aw_cmd.split = slice.split;
      aw_cmd.first_beats = slice.first_beats;
      order.record = 1'b0;
      order.rotate = slice.addr[4:2];
      order.words = WORDS_W'((slice.bytes + SLICE_BYTES_W'(31)) >> 5);
      order.beats = slice.beats;
      order.first_last = (slice.split ? slice.first_beats : slice.beats) - 1'b1;
      order.end_offset = slice_end;
      order.start_offset = slice.addr[4:0];
    end
    aw_cmd.tag = MEM_TAG_W'(tag_first);
    aw_cmd.second_tag = MEM_TAG_W'(tag_second);
  end

  hgm_fifo #(
      .WIDTH(AW_CMD_W),
      .DEPTH(AW_QUEUE_DEPTH)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_cmd_valid),
      .in_ready (aw_cmd_ready),
      .in_data  (aw_cmd),
      .out_valid(aw_out_valid),
      .out_ready(aw_out_ready),
      .out_data (aw_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, in_ready says enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hgm_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_valid),
      .in_ready (order_ready),
      .in_data  (order),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data (order_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, in_ready says enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Multiplier groups of the current item. A BF16 word of a vector takes two
  // groups, and an empty slice writes zero words without the multipliers.
  assign item_left = current_elems - {item_out.vec_index, 5'd0};
  assign item_lanes = item_out.empty ? current_elems
                    : (item_left > SLICE_ELEMS_W'(LANES) ? SLICE_ELEMS_W'(LANES) : item_left);
  assign item_words = (current_fmt == OUT_BF16) ? WORDS_W'((item_lanes + 9'd15) >> 4)
                                                : WORDS_W'((item_lanes + 9'd7) >> 3);
  assign item_groups = (current_fmt == OUT_BF16 && !item_out.empty) ? item_words << 1 : item_words;
  assign item_last_group = (group_index == item_groups - 1'b1);
  assign group_issue = (sched_state == SCHED_STREAM) && item_out_valid && format_enable;
  assign drop_done = (sched_state == SCHED_DROP) && item_out_valid && item_out.terminal;
  assign item_out_ready = (group_issue && item_last_group) || ((sched_state == SCHED_DROP) && item_out_valid);

  always_comb begin
    for (int lane = 0; lane < FMUL_LANES; lane++) begin
      issue_lanes[lane] = item_out.data[FMUL_LANES*group_index[1:0]+lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_state <= SCHED_IDLE;
      group_index <= '0;
    end else begin
      unique case (sched_state)
        SCHED_IDLE: begin
          group_index <= '0;
          if (commit_go) begin
            sched_state <= SCHED_STREAM;
          end else if (drop_go) begin
            sched_state <= SCHED_DROP;
          end
        end
        SCHED_STREAM: begin
          if (group_issue) begin
            if (item_last_group) begin
              group_index <= '0;
              if (item_out.terminal) begin
                sched_state <= SCHED_IDLE;
              end
            end else begin
              group_index <= group_index + 1'b1;
            end
          end
        end
        SCHED_DROP: begin
          if (drop_done) begin
            sched_state <= SCHED_IDLE;
          end
        end
        default: sched_state <= SCHED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (commit_go || drop_go) begin
      current_qid   <= slice.req.qid;
      current_job   <= slice.req.job;
      current_scale <= slice.recip;
      current_fmt   <= slice.req.out_fmt;
      current_elems <= slice.req.elems;
    end
  end

  // Record tags carry no row, row tags count their B responses as halves
  always_comb begin
    if (record_go) begin
      alloc_entry = '{
          kind: record_pending_fault ? WKIND_FAULT : WKIND_CPL,
          qid: record_pending_qid,
          job: record_pending_job,
          halves: '0,
          row: '0
      };
    end else begin
      alloc_entry = '{
          kind: WKIND_ROW,
          qid: slice.req.qid,
          job: slice.req.job,
          halves: slice.split ? HALVES_W'(1) : HALVES_W'(2),
          row: slice.req.row
      };
    end
  end

  hgm_out_tags #(
      .NUM_QUEUES(NUM_QUEUES),
      .WR_TAGS   (WR_TAGS)
  ) u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (record_go || commit_go),
      .alloc_split   (commit_go && slice.split),
      .alloc_entry   (alloc_entry),
      .tag_first     (tag_first),
      .tag_second    (tag_second),
      .one_free      (tag_one_free),
      .two_free      (tag_two_free),
      .b_valid_in    (mem_wr.b_valid),
      .b_tag_in      (WTAG_BITS'(mem_wr.b_tag)),
      .b_resp_in     (mem_wr.b_resp),
      .written_valid (written_valid),
      .written_qid   (written_qid),
      .written_job   (written_job),
      .written_halves(written_halves),
      .written_error (written_error),
      .written_row   (written_row),
      .done_valid    (record.done_valid),
      .done_queue    (record.done_queue),
      .done_job      (record.done_job),
      .done_fault    (record.done_fault),
      .complete_event(status.complete_event)
  );

  // Scale, format and W beats

  logic                  format_valid;
  logic [MEM_DATA_W-1:0] format_word;
  logic                  word_valid;
  logic                  word_ready;
  logic [MEM_DATA_W-1:0] word;

  hgm_out_format u_format (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (format_enable),
      .in_valid (group_issue),
      .in_lanes (issue_lanes),
      .in_high  ((current_fmt == OUT_BF16) && group_index[0]),
      .in_zero  (item_out.empty),
      .in_scale (current_scale),
      .in_fmt   (current_fmt),
      .out_valid(format_valid),
      .out_word (format_word)
  );

  hgm_skid #(
      .WIDTH(MEM_DATA_W)
  ) u_word_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (format_valid),
      .in_ready (format_enable),
      .in_data  (format_word),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data (word)
  );

  hgm_out_beats u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .order_valid(order_out_valid),
      .order_ready(order_out_ready),
      .order      (order_out),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word       (word),
      .record_data(record_pending_data),
      .record_strb(record_pending_strb),
      .record_sent(record_sent),
      .w_valid    (mem_wr.w_valid),
      .w_ready    (mem_wr.w_ready),
      .w_data     (mem_wr.w_data),
      .w_strb     (mem_wr.w_strb),
      .w_last     (mem_wr.w_last)
  );

  hgm_out_aw u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .cmd_valid(aw_out_valid),
      .cmd_ready(aw_out_ready),
      .cmd      (aw_out),
      .aw_valid (mem_wr.aw_valid),
      .aw_ready (mem_wr.aw_ready),
      .aw_addr  (mem_wr.aw_addr),
      .aw_len   (mem_wr.aw_len),
      .aw_tag   (mem_wr.aw_tag)
  );

  // A failed row write faults its job
  assign fault.valid[FSRC_OUT] = written_valid && written_error;
  assign fault.info[FSRC_OUT] = '{
          qid: written_qid,
          job: written_job,
          code: FAULT_WRITE_RESP,
          row: written_row,
          nnz: '0
      };

  // Jobs and records

  logic [NUM_QUEUES-1:0] cpl_want;
  logic [   JSLOT_W-1:0] cpl_job           [NUM_QUEUES];
  logic [ JOB_SLOTS-1:0] pending_zero      [NUM_QUEUES];
  logic                  take_valid;
  logic [   QUEUE_W-1:0] take_qid;
  logic                  lookup_read;
  logic [   QUEUE_W-1:0] lookup_qid;
  logic [   JSLOT_W-1:0] lookup_job;
  logic [DESC_IDX_W-1:0] lookup_desc_index;
  logic [ JOB_TAG_W-1:0] lookup_job_tag;
  logic                  fault_ready;
  logic [NUM_QUEUES-1:0] record_busy;

  hgm_out_jobs #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_jobs (
      .clk              (clk),
      .rst_n            (rst_n),
      .job              (job),
      .abort_jobs       (abort.jobs),
      .release_q        (abort.release_q),
      .push_valid       (slice_start),
      .push_qid         (prep_req.qid),
      .push_job         (prep_req.job),
      .drop_valid       (drop_done),
      .drop_qid         (current_qid),
      .drop_job         (current_job),
      .written_valid    (written_valid),
      .written_qid      (written_qid),
      .written_job      (written_job),
      .written_halves   (written_halves),
      .written_error    (written_error),
      .take_valid       (take_valid),
      .take_qid         (take_qid),
      .done_valid       (record.done_valid),
      .done_qid         (record.done_queue),
      .done_job         (record.done_job),
      .prep_read        (prep_read),
      .prep_qid         (prep_qid),
      .prep_job         (prep_job),
      .prep_out_addr    (prep_out_addr),
      .prep_out_stride  (prep_out_stride),
      .prep_rows        (prep_rows),
      .prep_last_slice  (prep_last_slice),
      .record_read      (lookup_read),
      .record_qid       (lookup_qid),
      .record_job       (lookup_job),
      .record_desc_index(lookup_desc_index),
      .record_job_tag   (lookup_job_tag),
      .cpl_want         (cpl_want),
      .cpl_job          (cpl_job),
      .pending_zero     (pending_zero)
  );

  hgm_out_record #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .qcfg             (cfg.qcfg),
      .instance_id      (cfg.instance_id),
      .fault_valid      (record.fault_valid && ports_live),
      .fault_ready      (fault_ready),
      .fault_record     (record.fault_record),
      .cpl_want         (cpl_want),
      .cpl_job          (cpl_job),
      .take_valid       (take_valid),
      .take_qid         (take_qid),
      .lookup_busy      (prep_read),
      .lookup_read      (lookup_read),
      .lookup_hold      (lookup_hold),
      .lookup_qid       (lookup_qid),
      .lookup_job       (lookup_job),
      .lookup_desc_index(lookup_desc_index),
      .lookup_job_tag   (lookup_job_tag),
      .pending          (record_pending),
      .pending_fault    (record_pending_fault),
      .pending_qid      (record_pending_qid),
      .pending_job      (record_pending_job),
      .pending_addr     (record_pending_addr),
      .pending_data     (record_pending_data),
      .pending_strb     (record_pending_strb),
      .issued           (record_go),
      .sent             (record_sent)
  );

  assign record.fault_ready = ports_live && fault_ready;

  // One record per queue is in flight at most
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_busy <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (record.fault_valid && record.fault_ready && record.fault_record.qid == QUEUE_W'(q)) begin
          record_busy[q] <= 1'b1;
        end else if (take_valid && take_qid == QUEUE_W'(q)) begin
          record_busy[q] <= 1'b1;
        end else if (record.done_valid && record.done_queue == QUEUE_W'(q)) begin
          record_busy[q] <= 1'b0;
        end
      end
    end
  end

  // Drain report

  logic [NUM_QUEUES-1:0] drained;
  logic [NUM_QUEUES-1:0] drained_next;
  logic [NUM_QUEUES-1:0] skid_held;

  // Skid entries of aborted jobs
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      skid_held[q] =
          (vec_valid && vec_info.meta.qid == QUEUE_W'(q) && abort.jobs[q][vec_info.meta.job])
          || (vec_spare_full && vec_spare_info.meta.qid == QUEUE_W'(q)
              && abort.jobs[q][vec_spare_info.meta.job])
          || (empty_valid && empty_meta.qid == QUEUE_W'(q) && abort.jobs[q][empty_meta.job])
          || (empty_spare_full && empty_spare_meta.qid == QUEUE_W'(q)
              && abort.jobs[q][empty_spare_meta.job]);
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      drained_next[q] = ((~abort.jobs[q] | pending_zero[q]) == '1)
                      && !(in_open && in_qid == QUEUE_W'(q) && abort.jobs[q][in_job])
                      && !skid_held[q]
                      && !(abort.flush[q] && record_busy[q]);
    end
  end

  // Register the report, so that it lags the present condition by exactly one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= '1;
    end else begin
      drained <= drained_next;
    end
  end

  assign abort.drained[DRAIN_OUT] = drained;

endmodule
