// Fault manager checker

// A checker takes whole buses and looks only at the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
module hgm_fault_mgr_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic    [ JOB_SLOTS-1:0] jobs         [ NUM_QUEUES],
    input logic    [NUM_QUEUES-1:0] flush,
    input logic    [NUM_QUEUES-1:0] release_q,
    input qstate_e                  state        [ NUM_QUEUES],
    input logic    [NUM_QUEUES-1:0] drained      [DRAIN_UNITS],
    input logic    [NUM_QUEUES-1:0] holding,
    input logic                     fault_valid,
    input logic                     fault_ready,
    input record_t                  fault_record,
    input logic                     done_valid,
    input logic    [   QUEUE_W-1:0] done_queue,
    input logic    [   JSLOT_W-1:0] done_job,
    input logic                     done_fault,
    input logic                     job_valid,
    input logic                     job_bad_valid,
    input logic    [   QUEUE_W-1:0] job_qid,
    input logic    [   JSLOT_W-1:0] job_slot,
    input logic    [NUM_QUEUES-1:0] fault_event
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Record request handshake
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && !fault_ready |=> fault_valid && $stable(
      fault_record
  ));
  // Outputs hold their power-up value until the first reset edge, so the check starts one cycle later
  a_no_record_in_reset :
  assert property (@(posedge clk) !rst_n |=> rst_n || !fault_valid);

  // Live jobs, cleared at completion and at release
  logic [JOB_SLOTS-1:0] live[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        live[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (release_q[q]) begin
          live[q] <= live[q] & ~jobs[q];
        end
      end
      if (done_valid) begin
        live[QUEUE_BITS'(done_queue)][done_job] <= 1'b0;
      end
      if (job_valid || job_bad_valid) begin
        live[QUEUE_BITS'(job_qid)][job_slot] <= 1'b1;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic all_drained;
    logic all_drained_before;
    logic [JOB_SLOTS-1:0] queue_jobs;
    logic [JOB_SLOTS-1:0] jobs_before;
    logic flush_before;
    logic release_before;
    logic record_before;
    logic resetting_before;
    logic holding_before;

    assign queue_jobs = jobs[q];

    always_comb begin
      all_drained = 1'b1;
      for (int u = 0; u < DRAIN_UNITS; u++) begin
        all_drained = all_drained && drained[u][q];
      end
    end

    // Previous-cycle values, kept here because $past inside a generate loop is not reliable.
    // They take the design's reset values in reset, because a one-cycle rst_n pulse would
    // otherwise compare the first cycle after it with the cycle before it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        all_drained_before <= 1'b0;
        jobs_before <= '0;
        flush_before <= 1'b0;
        release_before <= 1'b0;
        record_before <= 1'b0;
        resetting_before <= 1'b0;
        holding_before <= 1'b0;
      end else begin
        all_drained_before <= all_drained;
        jobs_before <= queue_jobs;
        flush_before <= flush[q];
        release_before <= release_q[q];
        record_before <= fault_valid && fault_record.qid == QUEUE_W'(q);
        resetting_before <= state[q] == QSTATE_RESETTING;
        holding_before <= holding[q];
      end
    end

    // Release only after every unit has drained, with the jobs still asserted
    a_release_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_q[q] |-> all_drained_before && (queue_jobs != '0));

    // Aborted jobs and flush stay asserted until the release
    a_jobs_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((jobs_before & ~queue_jobs) != '0) |-> release_before);
    a_flush_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_before && !flush[q] |-> release_before);

    // A queue reset ends after its release, and only once the arbiter holds nothing of the queue
    a_reset_end_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        resetting_before && state[q] != QSTATE_RESETTING |-> !holding_before && !flush[q]);

    // No record for a queue reset, and none ahead of an older running job
    a_no_record_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_valid && fault_record.qid == QUEUE_W'(q) && !record_before |-> !flush[q]);
    a_record_after_older :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_valid && fault_record.qid == QUEUE_W'(q) && !record_before |->
        !(live[q][~fault_record.job] && !queue_jobs[~fault_record.job]));

    // Every fault record written raises one fault event, held back only while the queue aborts
    logic [1:0] uncounted;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        uncounted <= '0;
      end else begin
        uncounted <= uncounted + 2'(done_valid && done_fault && done_queue == QUEUE_W'(q))
                   - 2'(fault_event[q]);
      end
    end

    a_record_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        uncounted <= 2'(fault_event[q]) + 2'(state[q] == QSTATE_ABORTING));

    // Legal states
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) state[q] <= QSTATE_RESETTING);
  end

endmodule

bind hgm_fault_mgr hgm_fault_mgr_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_fault_mgr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .jobs         (abort.jobs),
    .flush        (abort.flush),
    .release_q    (abort.release_q),
    .state        (abort.state),
    .drained      (abort.drained),
    .holding      (abort.holding),
    .fault_valid  (record.fault_valid),
    .fault_ready  (record.fault_ready),
    .fault_record (record.fault_record),
    .done_valid   (record.done_valid),
    .done_queue   (record.done_queue),
    .done_job     (record.done_job),
    .done_fault   (record.done_fault),
    .job_valid    (job.valid),
    .job_bad_valid(job.bad_valid),
    .job_qid      (job.qid),
    .job_slot     (job.slot),
    .fault_event  (status.fault_event)
);
