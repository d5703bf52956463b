// Descriptor fetch checker

module hgm_desc_fetch_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ar_valid,
    input logic                     ar_ready,
    input logic    [    ADDR_W-1:0] ar_addr,
    input logic    [ MEM_TAG_W-1:0] ar_tag,
    input logic    [   QUEUE_W-1:0] ar_queue,
    input logic    [   JSLOT_W-1:0] ar_job,
    input logic                     job_valid,
    input logic                     bad_valid,
    input logic    [   QUEUE_W-1:0] job_qid,
    input logic    [   JSLOT_W-1:0] job_slot,
    input qstate_e                  job_state,
    input logic    [ JOB_SLOTS-1:0] fence           [NUM_QUEUES],
    input logic                     fault_valid,
    input logic                     job_window_valid,
    input logic    [     DIM_W-1:0] job_dim,
    input mode_e                    job_mode,
    input logic    [   SLICE_W-1:0] job_last_slice,
    input logic                     pick_fire,
    input logic                     pick_active,
    input logic                     quiesce,
    input logic                     quiesced,
    input logic    [NUM_QUEUES-1:0] busy,
    input logic    [           1:0] in_flight       [NUM_QUEUES],
    input logic    [ JOB_SLOTS-1:0] slot_used       [NUM_QUEUES]
);

  localparam int QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  // Read request holds until taken
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_tag
  ) && $stable(
      ar_queue
  ) && $stable(
      ar_job
  ));
  a_no_ar_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ar_valid);

  // Descriptors are 64-byte aligned reads of two beats
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[5:0] == '0);

  // A descriptor is either dispatched or faulted, never both
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_valid && bad_valid));
  a_fault_with_bad :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid == bad_valid);

  // Neither a job nor a fault goes into a job slot that still has records in the ring
  a_no_fenced_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid || bad_valid |->
      32'(job_qid) < NUM_QUEUES && !fence[job_qid[QUEUE_INDEX_W-1:0]][job_slot]);

  // A descriptor that fetch counted runs on an active or a paused queue only. The
  // state is the one seen at the decision, a cycle before the outcome leaves
  a_dispatch_state :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid || bad_valid |-> $past(
      job_state == QSTATE_ACTIVE || job_state == QSTATE_DISABLED
  ));

  // Dispatched jobs passed validation
  a_job_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job_window_valid && job_dim >= DIM_W'(MIN_DIM) && job_dim <= DIM_W'(MAX_DIM));
  a_job_mode :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_mode != 2'd3);
  a_job_slices :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> 32'(job_last_slice) == (32'(job_dim) - 1) / SLICE_ELEMS);

  // A fetch starts only on an active queue and never while quiescing
  a_pick_active :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> pick_active && !quiesce);

  // Quiesced means no job slot is held and nothing is fetched. The flag is
  // registered from the QUIESCE of the cycle before
  a_quiesced_empty :
  assert property (@(posedge clk) disable iff (!rst_n) quiesced |-> $past(
      quiesce
  ) && busy == '0 && !ar_valid && !job_valid);

  // Reads in flight never exceed the job slots held
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_in_flight_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight[q]) <= 32'($countones(
        slot_used[q]
    )));
  end

endmodule

bind hgm_desc_fetch hgm_desc_fetch_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_desc_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ar_valid        (mem_rd.ar_valid),
    .ar_ready        (mem_rd.ar_ready),
    .ar_addr         (mem_rd.ar_addr),
    .ar_tag          (mem_rd.ar_tag),
    .ar_queue        (mem_rd.ar_queue),
    .ar_job          (mem_rd.ar_job),
    .job_valid       (job.valid),
    .bad_valid       (job.bad_valid),
    .job_qid         (job.qid),
    .job_slot        (job.slot),
    .job_state       (abort.state[final_queue]),
    .fence           (abort.fence),
    .fault_valid     (fault.valid[hgm_pkg::FSRC_DESC]),
    .job_window_valid(job.fields.window.valid),
    .job_dim         (job.fields.window.dim),
    .job_mode        (job.fields.mode),
    .job_last_slice  (job.fields.last_slice),
    .pick_fire       (pick_fire),
    .pick_active     (abort.state[pick_choice] == hgm_pkg::QSTATE_ACTIVE),
    .quiesce         (cfg.quiesce),
    .quiesced        (status.quiesced),
    .busy            (status.busy),
    .in_flight       (in_flight),
    .slot_used       (slot_used)
);
