// Reduction lanes and accumulator

module hgm_reduce
  import hgm_pkg::*;
  import hgm_dp_pkg::FMA_LATENCY;
  import hgm_dp_pkg::FMA_ADDEND_STAGE;
#(
    parameter int ACC_VECTORS = 256
) (
    input logic             clk,
    input logic             rst_n,
          hgm_vec_if.dst    vec,
          hgm_vec_if.src    final_vec,
          hgm_abort_if.unit abort
);

  localparam int NUM_QUEUES = abort.NUM_QUEUES;
  localparam int ADDR_BITS = (ACC_VECTORS > 1) ? $clog2(ACC_VECTORS) : 1;
  localparam int INFO_BITS = $bits(vec_info_t);
  localparam int LOOP = FMA_LATENCY - FMA_ADDEND_STAGE;
  localparam int READ_STAGE = FMA_ADDEND_STAGE - 1;
  localparam int LAST_STAGE = FMA_LATENCY;
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = LANES / GROUP_LANES;

  typedef struct packed {
    logic valid;
    logic first;
    logic writes;
    logic max_mode;
    logic [ADDR_BITS-1:0] addr;
    vec_info_t info;
  } ctrl_t;

  // Stall copies: one per lane, one for the control pipeline, one for the
  // forwarding register
  localparam int LANE_COPY = 0;
  localparam int CTRL_COPY = LANES;
  localparam int LATE_COPY = LANES + 1;
  localparam int STALL_COPIES = LANES + 2;

  ctrl_t ctrl[1:LAST_STAGE];
  logic advance;
  logic [STALL_COPIES-1:0] advance_copy;

  // Stage views for the interlock
  logic [LAST_STAGE:1] stage_valid;
  logic [LAST_STAGE:1] stage_writes;
  logic [LAST_STAGE:1] stage_reads;
  logic [LAST_STAGE:1][ADDR_BITS-1:0] stage_addr;

  always_comb begin
    for (int stage = 1; stage <= LAST_STAGE; stage++) begin
      stage_valid[stage]  = ctrl[stage].valid;
      stage_writes[stage] = ctrl[stage].valid && ctrl[stage].writes;
      stage_reads[stage]  = ctrl[stage].valid && !ctrl[stage].first;
      stage_addr[stage]   = ctrl[stage].addr;
    end
  end

  // Jobs under abort, as a packed table
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] abort_jobs;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_jobs[q] = abort.jobs[q];
    end
  end

  function automatic logic job_aborted(logic [QUEUE_W-1:0] qid, logic [JSLOT_W-1:0] job);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (qid == QUEUE_W'(q)) begin
        hit = abort_jobs[q][job];
      end
    end
    return hit;
  endfunction

  // Input skid and interlock

  logic in_skid_ready;
  logic in_push;
  logic in_valid;
  logic in_pop;
  logic in_spare_valid;
  logic in_main_load;
  logic in_spare_load;
  vec_info_t in_info;
  // Drain looks only at the queue and job of a spare entry
  /* verilator lint_off UNUSEDSIGNAL */
  vec_info_t in_spare_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADDR_BITS-1:0] in_addr;
  logic in_aborted;
  logic hazard;
  logic accept;

  // Gate the ports with a registered copy of rst_n. The reset buffer tree
  // then stays off the port paths, and the extra cycle is harmless because
  // every unit resets on the same edge.
  logic ports_live;

  always_ff @(posedge clk) begin
    ports_live <= rst_n;
  end

  // The skid holds the vector info here and the vector data in the lane
  // groups, which load their entries with the same enables
  hgm_dp_skid #(
      .WIDTH       (INFO_BITS),
      .SPARE_VIEW_W(INFO_BITS)
  ) u_in_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_push),
      .in_ready   (in_skid_ready),
      .in_data    (vec.info),
      .out_valid  (in_valid),
      .out_ready  (in_pop),
      .out_data   (in_info),
      .spare_valid(in_spare_valid),
      .spare_view (in_spare_info)
  );

  assign in_push = vec.valid && ports_live;
  assign in_main_load = in_pop || !in_valid;
  assign in_spare_load = in_push && !in_spare_valid && in_valid && !in_pop;
  assign vec.ready = ports_live && in_skid_ready;
  assign in_addr = ADDR_BITS'(in_info.meta.acc_base) + ADDR_BITS'(in_info.vec_index);
  assign in_aborted = job_aborted(in_info.meta.qid, in_info.meta.job);

  // An accumulation may not enter while an older write to its address is
  // closer than the loop, because neither the RAM nor forwarding has it yet
  always_comb begin
    hazard = 1'b0;
    for (int stage = 1; stage < LOOP; stage++) begin
      if (stage_writes[stage] && stage_addr[stage] == in_addr) begin
        hazard = !in_info.meta.first;
      end
    end
  end

  assign accept = in_valid && !in_aborted && advance && !hazard;
  assign in_pop = in_valid && (in_aborted || accept);

  // Control pipeline

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LAST_STAGE; stage++) begin
        ctrl[stage].valid <= 1'b0;
      end
    end else if (advance) begin
      ctrl[1].valid <= accept;
      for (int stage = 2; stage <= LAST_STAGE; stage++) begin
        ctrl[stage].valid <= ctrl[stage-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance_copy[CTRL_COPY]) begin
      ctrl[1].first <= in_info.meta.first;
      ctrl[1].writes <= !in_info.meta.last;
      ctrl[1].max_mode <= in_info.meta.mode == MODE_MAX;
      ctrl[1].addr <= in_addr;
      ctrl[1].info <= in_info;
      for (int stage = 2; stage <= LAST_STAGE; stage++) begin
        ctrl[stage].first <= ctrl[stage-1].first;
        ctrl[stage].writes <= ctrl[stage-1].writes;
        ctrl[stage].max_mode <= ctrl[stage-1].max_mode;
        ctrl[stage].addr <= ctrl[stage-1].addr;
        ctrl[stage].info <= ctrl[stage-1].info;
      end
    end
  end

  // Accumulator read and forwarding

  logic acc_read_en;
  logic [ADDR_BITS-1:0] acc_read_addr;
  logic acc_write_en;
  logic fwd_now_q;
  logic fwd_late_q;

  // A stalled pipeline reads the address of the waiting operation again,
  // so the read data never has to be held
  assign acc_read_en   = advance ? stage_reads[READ_STAGE] : stage_reads[FMA_ADDEND_STAGE];
  assign acc_read_addr = advance ? ctrl[READ_STAGE].addr : ctrl[FMA_ADDEND_STAGE].addr;

  // Choose the forwarding source one stage ahead. The write leaving the
  // lanes at this advance is not in the RAM in time for this read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_now_q  <= 1'b0;
      fwd_late_q <= 1'b0;
    end else if (advance) begin
      fwd_now_q <= stage_writes[LAST_STAGE-1] && stage_addr[LAST_STAGE-1] == stage_addr[READ_STAGE];
      fwd_late_q <= stage_writes[LAST_STAGE] && stage_addr[LAST_STAGE] == stage_addr[READ_STAGE];
    end
  end

  // Write-back and final vectors

  logic last_aborted;
  logic final_push;
  logic out_valid;
  logic out_spare_valid;
  logic out_main_load;
  logic out_spare_load;
  vec_info_t out_info;
  // Drain looks only at the queue and job of a spare entry
  /* verilator lint_off UNUSEDSIGNAL */
  vec_info_t out_spare_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_aborted = job_aborted(ctrl[LAST_STAGE].info.meta.qid, ctrl[LAST_STAGE].info.meta.job);
  assign acc_write_en = advance && ctrl[LAST_STAGE].valid && ctrl[LAST_STAGE].writes &&
      !last_aborted;
  assign final_push = advance && ctrl[LAST_STAGE].valid && !ctrl[LAST_STAGE].writes &&
      !last_aborted;

  // The lanes advance only while the output skid has its spare entry
  // free, so the stall is a register and not a path from final_vec.ready.
  // Its vector data sits in the lane groups, like that of the input skid.
  hgm_dp_skid #(
      .WIDTH       (INFO_BITS),
      .SPARE_VIEW_W(INFO_BITS),
      .READY_COPIES(STALL_COPIES + 1)
  ) u_out_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (final_push),
      .in_ready   ({advance_copy, advance}),
      .in_data    (ctrl[LAST_STAGE].info),
      .out_valid  (out_valid),
      .out_ready  (final_vec.ready),
      .out_data   (out_info),
      .spare_valid(out_spare_valid),
      .spare_view (out_spare_info)
  );

  assign out_main_load   = final_vec.ready || !out_valid;
  assign out_spare_load  = final_push && !out_spare_valid && out_valid && !final_vec.ready;
  assign final_vec.valid = ports_live && out_valid;
  assign final_vec.info  = out_info;

  // Lane groups, each with its lanes, accumulator columns and skid entries

  logic [31:0] weight;
  logic op_max;
  vec_t final_data;

  // The lane valid copies repeat ctrl valid and are compared by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign weight = in_info.meta.weight;
  assign op_max = in_info.meta.mode == MODE_MAX;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    hgm_reduce_group #(
        .GROUP_LANES(GROUP_LANES),
        .ACC_VECTORS(ACC_VECTORS)
    ) u_group (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_data       (vec.data[group*GROUP_LANES+:GROUP_LANES]),
        .in_main_load  (in_main_load),
        .in_spare_load (in_spare_load),
        .in_spare_full (in_spare_valid),
        .lane_advance  (advance_copy[LANE_COPY+group*GROUP_LANES+:GROUP_LANES]),
        .late_advance  (advance_copy[LATE_COPY]),
        .accept        (accept),
        .op_max        (op_max),
        .weight        (weight),
        .addend_first  (ctrl[FMA_ADDEND_STAGE].first),
        .addend_max    (ctrl[FMA_ADDEND_STAGE].max_mode),
        .fwd_now       (fwd_now_q),
        .fwd_late      (fwd_late_q),
        .acc_read_en   (acc_read_en),
        .acc_read_addr (acc_read_addr),
        .acc_write_en  (acc_write_en),
        .acc_write_addr(ctrl[LAST_STAGE].addr),
        .lane_valid    (lane_valid[group*GROUP_LANES+:GROUP_LANES]),
        .out_main_load (out_main_load),
        .out_spare_load(out_spare_load),
        .out_spare_full(out_spare_valid),
        .out_data      (final_data[group*GROUP_LANES+:GROUP_LANES])
    );
  end

  assign final_vec.data = final_data;

  // Drain report

  logic [NUM_QUEUES-1:0] holds_aborted;

  always_comb begin
    holds_aborted = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int stage = 1; stage <= LAST_STAGE; stage++) begin
        if (ctrl[stage].valid && ctrl[stage].info.meta.qid == QUEUE_W'(q) &&
            abort_jobs[q][ctrl[stage].info.meta.job]) begin
          holds_aborted[q] = 1'b1;
        end
      end
      if (in_valid && in_info.meta.qid == QUEUE_W'(q) && abort_jobs[q][in_info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      if (in_spare_valid && in_spare_info.meta.qid == QUEUE_W'(q) &&
          abort_jobs[q][in_spare_info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      if (out_valid && out_info.meta.qid == QUEUE_W'(q) && abort_jobs[q][out_info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      if (out_spare_valid && out_spare_info.meta.qid == QUEUE_W'(q) &&
          abort_jobs[q][out_spare_info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
    end
  end

  // Report from a register, so abort.jobs reaches no output port in the
  // cycle it changes. The fault manager allows for the one cycle of lag.
  logic [NUM_QUEUES-1:0] drained_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q <= '1;
    end else begin
      drained_q <= ~holds_aborted;
    end
  end

  assign abort.drained[DRAIN_REDUCE] = drained_q;

endmodule
