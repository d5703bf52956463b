// Output writer job table

module hgm_out_jobs
  import hgm_pkg::*;
  import hgm_out_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES
) (
    input  logic                           clk,
    input  logic                           rst_n,
           hgm_job_if.dst                  job,
    input  logic          [ JOB_SLOTS-1:0] abort_jobs       [NUM_QUEUES],
    input  logic          [NUM_QUEUES-1:0] release_q,
    input  logic                           push_valid,
    input  logic          [   QUEUE_W-1:0] push_qid,
    input  logic          [   JSLOT_W-1:0] push_job,
    input  logic                           drop_valid,
    input  logic          [   QUEUE_W-1:0] drop_qid,
    input  logic          [   JSLOT_W-1:0] drop_job,
    input  logic                           written_valid,
    input  logic          [   QUEUE_W-1:0] written_qid,
    input  logic          [   JSLOT_W-1:0] written_job,
    input  logic          [  HALVES_W-1:0] written_halves,
    input  logic                           written_error,
    input  logic                           take_valid,
    input  logic          [   QUEUE_W-1:0] take_qid,
    input  logic                           done_valid,
    input  logic          [   QUEUE_W-1:0] done_qid,
    input  logic          [   JSLOT_W-1:0] done_job,
    // Queue IDs have the package width, and a reduced build reads only their low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [   QUEUE_W-1:0] prep_qid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           prep_read,
    input  logic          [   JSLOT_W-1:0] prep_job,
    output logic          [    ADDR_W-1:0] prep_out_addr,
    output logic          [          31:0] prep_out_stride,
    output logic          [     ROW_W-1:0] prep_rows,
    output logic          [   SLICE_W-1:0] prep_last_slice,
    input  logic                           record_read,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [   QUEUE_W-1:0] record_qid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   JSLOT_W-1:0] record_job,
    output logic          [DESC_IDX_W-1:0] record_desc_index,
    output logic          [ JOB_TAG_W-1:0] record_job_tag,
    output logic          [NUM_QUEUES-1:0] cpl_want,
    output logic          [   JSLOT_W-1:0] cpl_job          [NUM_QUEUES],
    output logic          [ JOB_SLOTS-1:0] pending_zero     [NUM_QUEUES]
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int FIELDS_W = $bits(job_fields_t);
  localparam int FIELD_ENTRIES = NUM_QUEUES * JOB_SLOTS;
  localparam int FLOP_RAM_MAX_BITS = 4096;
  localparam int MACRO_MIN_DEPTH = 64;

  // A table too large for flops is padded to the smallest register-file macro
  localparam int FIELD_DEPTH = (FIELD_ENTRIES * FIELDS_W > FLOP_RAM_MAX_BITS
                                && FIELD_ENTRIES < MACRO_MIN_DEPTH) ? MACRO_MIN_DEPTH : FIELD_ENTRIES;
  localparam int FIELD_ADDR_W = $clog2(FIELD_DEPTH);

  // Count two halves per slice, so that each burst of a split slice returns one
  logic [REMAINING_W-1:0] dispatch_target;
  logic [      ROW_W+1:0] dispatch_slices;

  always_comb begin
    unique case (job.fields.last_slice)
      2'd0: dispatch_slices = (ROW_W + 2)'(job.fields.rows);
      2'd1: dispatch_slices = (ROW_W + 2)'(job.fields.rows) << 1;
      2'd2: dispatch_slices = (ROW_W + 2)'(job.fields.rows) + ((ROW_W + 2)'(job.fields.rows) << 1);
      default: dispatch_slices = (ROW_W + 2)'(job.fields.rows) << 2;
    endcase
  end

  assign dispatch_target = REMAINING_W'(dispatch_slices) << 1;

  // Count down the job of the B response. At most one job is written each
  // cycle, so one subtractor serves every slot.
  logic [REMAINING_W-1:0] remaining_all[NUM_QUEUES][JOB_SLOTS];
  logic [REMAINING_W-1:0] written_remaining;
  logic                   written_zero;

  assign written_remaining = remaining_all[QUEUE_BITS'(written_qid)][written_job]
                           - REMAINING_W'(written_halves);
  assign written_zero = (written_remaining == '0);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [JOB_SLOTS-1:0] live;
    logic [JOB_SLOTS-1:0] blocked;
    logic [JOB_SLOTS-1:0] finished;
    logic                 older;
    logic [  JSLOT_W-1:0] oldest;

    // The older slot is only meaningful while both slots are live
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older <= 1'b0;
      end else if ((job.valid || job.bad_valid) && job.qid == QUEUE_W'(q)) begin
        older <= live[~job.slot] ? ~job.slot : job.slot;
      end
    end

    assign oldest = (live == 2'b11) ? older : (live[1] ? 1'b1 : 1'b0);
    assign cpl_job[q] = oldest;
    assign cpl_want[q] = live[oldest] && !blocked[oldest] && finished[oldest]
                      && !abort_jobs[q][oldest];

    for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
      logic                   dispatch_hit;
      logic                   push_hit;
      logic                   drop_hit;
      logic                   written_hit;
      logic                   take_hit;
      logic                   done_hit;
      logic                   release_hit;
      logic                   bad;
      logic                   errored;
      logic                   completing;
      logic [REMAINING_W-1:0] remaining;
      logic                   remaining_zero;
      logic [  PENDING_W-1:0] pending;

      assign dispatch_hit = (job.valid || job.bad_valid) && job.qid == QUEUE_W'(q)
                          && job.slot == JSLOT_W'(s);
      assign push_hit = push_valid && push_qid == QUEUE_W'(q) && push_job == JSLOT_W'(s);
      assign drop_hit = drop_valid && drop_qid == QUEUE_W'(q) && drop_job == JSLOT_W'(s);
      assign written_hit = written_valid && written_qid == QUEUE_W'(q)
                         && written_job == JSLOT_W'(s);
      assign take_hit = take_valid && take_qid == QUEUE_W'(q) && oldest == JSLOT_W'(s);
      assign done_hit = done_valid && done_qid == QUEUE_W'(q) && done_job == JSLOT_W'(s);
      assign release_hit = release_q[q] && abort_jobs[q][s];

      // Job state
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live[s] <= 1'b0;
          bad <= 1'b0;
          errored <= 1'b0;
          completing <= 1'b0;
          remaining <= '0;
          remaining_zero <= 1'b0;
          pending <= '0;
        end else begin
          if (dispatch_hit) begin
            live[s] <= 1'b1;
            bad <= job.bad_valid;
            errored <= 1'b0;
            completing <= 1'b0;
          end else begin
            if (done_hit || release_hit) begin
              live[s] <= 1'b0;
              completing <= 1'b0;
            end else if (take_hit) begin
              completing <= 1'b1;
            end
            if (written_hit && written_error) begin
              errored <= 1'b1;
            end
          end
          // The target is zero exactly when the job has no rows, which keeps
          // the target adder off the path to the flag
          if (dispatch_hit) begin
            remaining <= dispatch_target;
            remaining_zero <= (job.fields.rows == '0);
          end else if (written_hit) begin
            remaining <= written_remaining;
            remaining_zero <= written_zero;
          end
          pending <= pending + (push_hit ? PENDING_W'(2) : '0) - (drop_hit ? PENDING_W'(2) : '0)
                   - (written_hit ? PENDING_W'(written_halves) : '0);
        end
      end

      assign blocked[s] = bad || errored || completing;
      assign finished[s] = remaining_zero;
      assign pending_zero[q][s] = (pending == '0);
      assign remaining_all[q][s] = remaining;
    end
  end

  // Slice and record fields of every job, read a cycle before use. Slice reads
  // come at a fixed time and go first, and the record builder reads in a free
  // cycle.
  job_fields_t                    fields_in;
  job_fields_t                    fields_out;
  logic        [FIELD_ADDR_W-1:0] fields_wr_addr;
  logic        [FIELD_ADDR_W-1:0] fields_rd_addr;

  assign fields_in = '{
          out_addr: job.fields.out_addr,
          out_stride: job.fields.out_stride,
          rows: job.fields.rows,
          last_slice: job.fields.last_slice,
          desc_index: job.fields.desc_index,
          job_tag: job.fields.job_tag
      };
  assign fields_wr_addr = FIELD_ADDR_W'({job.qid[QUEUE_BITS-1:0], job.slot});
  assign fields_rd_addr = prep_read ? FIELD_ADDR_W'({prep_qid[QUEUE_BITS-1:0], prep_job})
                                    : FIELD_ADDR_W'({record_qid[QUEUE_BITS-1:0], record_job});

  hgm_ram_1r1w #(
      .WIDTH(FIELDS_W),
      .DEPTH(FIELD_DEPTH)
  ) u_fields (
      .clk    (clk),
      .wr_en  (job.valid || job.bad_valid),
      .wr_addr(fields_wr_addr),
      .wr_data(fields_in),
      .rd_en  (prep_read || record_read),
      .rd_addr(fields_rd_addr),
      .rd_data(fields_out)
  );

  assign prep_out_addr = fields_out.out_addr;
  assign prep_out_stride = fields_out.out_stride;
  assign prep_rows = fields_out.rows;
  assign prep_last_slice = fields_out.last_slice;

  assign record_desc_index = fields_out.desc_index;
  assign record_job_tag = fields_out.job_tag;

endmodule
