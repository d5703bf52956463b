// Output writer checker

// A checker takes whole buses and looks only at the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
module hgm_out_writer_chk
  import hgm_pkg::*;
  import hgm_out_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        aw_valid,
    input logic                        aw_ready,
    input logic       [    ADDR_W-1:0] aw_addr,
    input logic       [           7:0] aw_len,
    input logic       [ MEM_TAG_W-1:0] aw_tag,
    input logic                        w_valid,
    input logic                        w_ready,
    input logic       [MEM_DATA_W-1:0] w_data,
    input logic       [MEM_STRB_W-1:0] w_strb,
    input logic                        w_last,
    input logic                        vec_valid,
    input logic                        vec_ready,
    input vec_info_t                   vec_info,
    input logic                        empty_valid,
    input logic                        empty_ready,
    input logic                        job_valid,
    input logic       [   QUEUE_W-1:0] job_qid,
    input logic       [   JSLOT_W-1:0] job_slot,
    input job_t                        job_fields,
    input logic                        done_valid,
    input logic       [   QUEUE_W-1:0] done_queue,
    input logic       [   JSLOT_W-1:0] done_job,
    input logic                        done_fault,
    input logic       [ JOB_SLOTS-1:0] abort_jobs      [NUM_QUEUES],
    input logic       [NUM_QUEUES-1:0] release_q,
    input logic                        commit_go,
    input logic                        record_go,
    input slice_t                      slice,
    input logic       [    ADDR_W-1:0] record_addr,
    input logic       [   QUEUE_W-1:0] record_qid,
    input queue_cfg_t                  qcfg            [NUM_QUEUES],
    input logic                        prep_valid,
    input logic                        slice_in_ready,
    input logic                        in_open,
    input logic                        item_in_valid,
    input logic                        item_in_ready,
    input item_t                       item_in,
    input logic                        vec_head_valid,
    input vec_info_t                   vec_head_info,
    input logic                        vec_spare_full,
    input logic                        empty_head_valid,
    input meta_t                       empty_head_meta,
    input logic                        empty_spare_full,
    input logic       [NUM_QUEUES-1:0] drained
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int LEN_FIFO = 64;
  localparam int LEN_INDEX_W = $clog2(LEN_FIFO);

  // Channel handshakes
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ) && $stable(
      aw_tag
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));
  // Outputs hold their power-up value until the first reset edge, so the check starts one cycle later
  a_no_aw_in_reset :
  assert property (@(posedge clk) !rst_n |=> rst_n || !aw_valid && !w_valid);
  // Internal ports follow a registered copy of rst_n, one edge later
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |=> !vec_ready && !empty_ready);

  // Bursts stay in one 4 KB page and start on a beat
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> (aw_addr[4:0] == '0) && (13'(aw_addr[11:5]) + 13'(aw_len) < 13'd128));

  // W beats per burst match the AW lengths, in order
  logic [7:0] aw_lens[LEN_FIFO];
  logic [7:0] w_lens[LEN_FIFO];
  logic [LEN_INDEX_W:0] aw_in;
  logic [LEN_INDEX_W:0] aw_out;
  logic [LEN_INDEX_W:0] w_in;
  logic [LEN_INDEX_W:0] w_out;
  logic [7:0] w_count;
  logic compare;

  assign compare = (aw_in != aw_out) && (w_in != w_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_in <= '0;
      aw_out <= '0;
      w_in <= '0;
      w_out <= '0;
      w_count <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_lens[aw_in[LEN_INDEX_W-1:0]] <= aw_len;
        aw_in <= aw_in + 1'b1;
      end
      if (w_valid && w_ready) begin
        if (w_last) begin
          w_lens[w_in[LEN_INDEX_W-1:0]] <= w_count;
          w_in <= w_in + 1'b1;
          w_count <= '0;
        end else begin
          w_count <= w_count + 1'b1;
        end
      end
      if (compare) begin
        aw_out <= aw_out + 1'b1;
        w_out  <= w_out + 1'b1;
      end
    end
  end

  a_w_count_per_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare |-> aw_lens[aw_out[LEN_INDEX_W-1:0]] == w_lens[w_out[LEN_INDEX_W-1:0]]);
  a_len_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_in - aw_out) < (LEN_INDEX_W + 1)'(LEN_FIFO) && (w_in - w_out) < (LEN_INDEX_W + 1)'(LEN_FIFO));

  // Job windows and dispatch order, from the dispatch broadcast
  logic [ADDR_W-1:0] window_base[NUM_QUEUES][JOB_SLOTS];
  logic [ADDR_W-1:0] window_stride[NUM_QUEUES][JOB_SLOTS];
  logic [ADDR_W-1:0] window_row_bytes[NUM_QUEUES][JOB_SLOTS];
  logic [ROW_W-1:0] window_rows[NUM_QUEUES][JOB_SLOTS];
  logic [JOB_SLOTS-1:0] live[NUM_QUEUES];
  logic [15:0] sequence_number[NUM_QUEUES][JOB_SLOTS];
  logic [15:0] next_sequence[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        live[q] <= '0;
        next_sequence[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < JOB_SLOTS; s++) begin
          if (release_q[q] && abort_jobs[q][s]) begin
            live[q][s] <= 1'b0;
          end
        end
      end
      if (done_valid) begin
        live[QUEUE_BITS'(done_queue)][done_job] <= 1'b0;
      end
      if (job_valid) begin
        live[QUEUE_BITS'(job_qid)][job_slot] <= 1'b1;
        sequence_number[QUEUE_BITS'(job_qid)][job_slot] <= next_sequence[QUEUE_BITS'(job_qid)];
        next_sequence[QUEUE_BITS'(job_qid)] <= next_sequence[QUEUE_BITS'(job_qid)] + 1'b1;
        window_base[QUEUE_BITS'(job_qid)][job_slot] <= job_fields.out_addr;
        window_stride[QUEUE_BITS'(job_qid)][job_slot] <= ADDR_W'(job_fields.out_stride);
        window_row_bytes[QUEUE_BITS'(job_qid)][job_slot] <= ADDR_W'(job_fields.window.dim)
            * (job_fields.out_fmt == OUT_BF16 ? ADDR_W'(2) : ADDR_W'(4));
        window_rows[QUEUE_BITS'(job_qid)][job_slot] <= job_fields.rows;
      end
    end
  end

  // Row slices are written inside their own output row
  logic [ADDR_W-1:0] row_low;
  logic [ADDR_W-1:0] row_high;

  assign row_low = window_base[QUEUE_BITS'(slice.req.qid)][slice.req.job]
      + ADDR_W'(slice.req.row) * window_stride[QUEUE_BITS'(slice.req.qid)][slice.req.job];
  assign row_high = row_low + window_row_bytes[QUEUE_BITS'(slice.req.qid)][slice.req.job];

  a_slice_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_go |-> live[QUEUE_BITS'(slice.req.qid)][slice.req.job]
      && slice.req.row < window_rows[QUEUE_BITS'(slice.req.qid)][slice.req.job]
      && slice.addr >= row_low
      && slice.addr + ADDR_W'(slice.bytes) <= row_high);

  // Records are written inside their completion ring
  a_record_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go |-> record_addr >= qcfg[QUEUE_BITS'(record_qid)].cpl_base
      && record_addr + ADDR_W'(CPL_BYTES)
         <= qcfg[QUEUE_BITS'(record_qid)].cpl_base + (ADDR_W'(CPL_BYTES) << qcfg[QUEUE_BITS'(record_qid)].ring_log));

  // Aborted jobs are never committed
  a_no_commit_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_go |-> !abort_jobs[QUEUE_BITS'(slice.req.qid)][slice.req.job]);

  // Jobs of one queue complete in dispatch order
  a_completion_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_fault |-> live[QUEUE_BITS'(done_queue)][done_job]
      && !(live[QUEUE_BITS'(done_queue)][~done_job]
           && (sequence_number[QUEUE_BITS'(done_queue)][~done_job] - sequence_number[QUEUE_BITS'(done_queue)][done_job]) >= 16'h8000));

  // The second tag of a split slice is written in the next cycle, which must allocate nothing
  a_second_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_go && slice.split |=> !commit_go && !record_go);

  // The slice queue never refuses the prepared slice
  a_slice_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) prep_valid |-> slice_in_ready);

  // An item waiting for the item queue is never withdrawn, and an open slice closes only
  // with its terminal item, so the scheduler pairs every slice with its own items
  a_item_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_in_valid && !item_in_ready |=> item_in_valid);
  a_open_until_terminal :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_open && !(item_in_valid && item_in_ready && item_in.terminal) |=> in_open);

  // Vectors of one request arrive in order and together
  logic in_request;
  // Only the request fields of the previous vector are compared
  /* verilator lint_off UNUSEDSIGNAL */
  vec_info_t last_info;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_request <= 1'b0;
    end else if (vec_valid && vec_ready) begin
      in_request <= !vec_info.last_vec;
      last_info  <= vec_info;
    end
  end

  a_vec_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec_ready && in_request && vec_info.vec_index != '0 |->
      vec_info.vec_index == last_info.vec_index + 1'b1 && vec_info.meta.qid == last_info.meta.qid
      && vec_info.meta.row == last_info.meta.row && vec_info.meta.slice == last_info.meta.slice);

  // Input skids fill their spare entry only behind a waiting head
  a_vec_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) vec_spare_full |-> vec_head_valid);
  a_empty_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) empty_spare_full |-> empty_head_valid);

  // The drain report leaves reset high and stays low in the cycle after a skid head
  // of an aborted job
  logic                  head_held;
  logic [QUEUE_BITS-1:0] head_held_qid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_held <= 1'b0;
    end else begin
      head_held <= 1'b0;
      if (vec_head_valid && abort_jobs[QUEUE_BITS'(vec_head_info.meta.qid)][vec_head_info.meta.job]) begin
        head_held <= 1'b1;
        head_held_qid <= QUEUE_BITS'(vec_head_info.meta.qid);
      end else if (empty_head_valid
                   && abort_jobs[QUEUE_BITS'(empty_head_meta.qid)][empty_head_meta.job]) begin
        head_held <= 1'b1;
        head_held_qid <= QUEUE_BITS'(empty_head_meta.qid);
      end
    end
  end

  a_drained_after_reset :
  assert property (@(posedge clk) !rst_n |=> drained == '1);
  a_drained_skid_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_held |-> !drained[head_held_qid]);

endmodule

bind hgm_out_writer hgm_out_writer_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_out_writer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .aw_valid        (mem_wr.aw_valid),
    .aw_ready        (mem_wr.aw_ready),
    .aw_addr         (mem_wr.aw_addr),
    .aw_len          (mem_wr.aw_len),
    .aw_tag          (mem_wr.aw_tag),
    .w_valid         (mem_wr.w_valid),
    .w_ready         (mem_wr.w_ready),
    .w_data          (mem_wr.w_data),
    .w_strb          (mem_wr.w_strb),
    .w_last          (mem_wr.w_last),
    .vec_valid       (final_vec.valid),
    .vec_ready       (final_vec.ready),
    .vec_info        (final_vec.info),
    .empty_valid     (empty.valid),
    .empty_ready     (empty.ready),
    .job_valid       (job.valid),
    .job_qid         (job.qid),
    .job_slot        (job.slot),
    .job_fields      (job.fields),
    .done_valid      (record.done_valid),
    .done_queue      (record.done_queue),
    .done_job        (record.done_job),
    .done_fault      (record.done_fault),
    .abort_jobs      (abort.jobs),
    .release_q       (abort.release_q),
    .commit_go       (commit_go),
    .record_go       (record_go),
    .slice           (slice),
    .record_addr     (record_pending_addr),
    .record_qid      (record_pending_qid),
    .qcfg            (cfg.qcfg),
    .prep_valid      (prep_out_valid),
    .slice_in_ready  (slice_in_ready),
    .in_open         (in_open),
    .item_in_valid   (item_in_valid),
    .item_in_ready   (item_in_ready),
    .item_in         (item_in),
    .vec_head_valid  (vec_valid),
    .vec_head_info   (vec_info),
    .vec_spare_full  (vec_spare_full),
    .empty_head_valid(empty_valid),
    .empty_head_meta (empty_meta),
    .empty_spare_full(empty_spare_full),
    .drained         (drained)
);
