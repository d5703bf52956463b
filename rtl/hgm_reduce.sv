// Reduction lanes and accumulator

module hgm_reduce
  import hgm_pkg::*;
  import hgm_dp_pkg::FMA_LATENCY;
  import hgm_dp_pkg::FMA_ADDEND_STAGE;
  import hgm_dp_pkg::FP32_POS_ZERO;
  import hgm_dp_pkg::FP32_NEG_INF;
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
  localparam int VEC_BITS = $bits(vec_t);
  localparam int INFO_BITS = $bits(vec_info_t);
  localparam int LOOP = FMA_LATENCY - FMA_ADDEND_STAGE;
  localparam int READ_STAGE = FMA_ADDEND_STAGE - 1;
  localparam int LAST_STAGE = FMA_LATENCY;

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
  logic in_valid;
  logic in_pop;
  logic [VEC_BITS+INFO_BITS-1:0] in_data;
  logic in_spare_valid;
  vec_info_t in_info;
  // Drain looks only at the queue and job of a spare entry
  /* verilator lint_off UNUSEDSIGNAL */
  vec_info_t in_spare_info;
  /* verilator lint_on UNUSEDSIGNAL */
  vec_t in_vec;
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

  hgm_dp_skid #(
      .WIDTH       (VEC_BITS + INFO_BITS),
      .SPARE_VIEW_W(INFO_BITS)
  ) u_in_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (vec.valid && ports_live),
      .in_ready   (in_skid_ready),
      .in_data    ({vec.data, vec.info}),
      .out_valid  (in_valid),
      .out_ready  (in_pop),
      .out_data   (in_data),
      .spare_valid(in_spare_valid),
      .spare_view (in_spare_info)
  );

  assign vec.ready = ports_live && in_skid_ready;
  assign in_info = in_data[INFO_BITS-1:0];
  assign in_vec = in_data[INFO_BITS+:VEC_BITS];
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

  logic [LANES-1:0][31:0] lane_result;
  logic [LANES-1:0][31:0] result_late_q;
  logic [VEC_BITS-1:0] acc_read;
  logic acc_read_en;
  logic [ADDR_BITS-1:0] acc_read_addr;
  logic acc_write_en;
  logic fwd_now_q;
  logic fwd_late_q;
  logic [LANES-1:0][31:0] acc_old;

  // Keep the result one advance after it leaves the lanes, for forwarding
  always_ff @(posedge clk) begin
    if (advance_copy[LATE_COPY]) begin
      result_late_q <= lane_result;
    end
  end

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

  hgm_ram_1r1w #(
      .WIDTH(VEC_BITS),
      .DEPTH(ACC_VECTORS)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (acc_write_en),
      .wr_addr(ctrl[LAST_STAGE].addr),
      .wr_data(lane_result),
      .rd_en  (acc_read_en),
      .rd_addr(acc_read_addr),
      .rd_data(acc_read)
  );

  // Old value: +0 for a first sum, -Inf for a first max (max(-Inf, x) is x
  // with NaN made canonical), else forwarded or read
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (ctrl[FMA_ADDEND_STAGE].first) begin
        acc_old[lane] = ctrl[FMA_ADDEND_STAGE].max_mode ? FP32_NEG_INF : FP32_POS_ZERO;
      end else if (fwd_now_q) begin
        acc_old[lane] = lane_result[lane];
      end else if (fwd_late_q) begin
        acc_old[lane] = result_late_q[lane];
      end else begin
        acc_old[lane] = acc_read[lane*32+:32];
      end
    end
  end

  // FMA lanes

  logic [31:0] weight;

  // The lane valid copies repeat ctrl valid and are compared by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign weight = in_info.meta.weight;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hgm_fma32 u_fma (
        .clk      (clk),
        .rst_n    (rst_n),
        .advance  (advance_copy[LANE_COPY+lane]),
        .in_valid (accept),
        .op_max   (in_info.meta.mode == MODE_MAX),
        .a        (weight),
        .b        (in_vec[lane]),
        .addend   (acc_old[lane]),
        .out_valid(lane_valid[lane]),
        .result   (lane_result[lane])
    );
  end

  // Write-back and final vectors

  logic last_aborted;
  logic final_push;
  logic out_valid;
  logic [VEC_BITS+INFO_BITS-1:0] out_data;
  logic out_spare_valid;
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
  // free, so the stall is a register and not a path from final_vec.ready
  hgm_dp_skid #(
      .WIDTH       (VEC_BITS + INFO_BITS),
      .SPARE_VIEW_W(INFO_BITS),
      .READY_COPIES(STALL_COPIES + 1)
  ) u_out_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (final_push),
      .in_ready   ({advance_copy, advance}),
      .in_data    ({lane_result, ctrl[LAST_STAGE].info}),
      .out_valid  (out_valid),
      .out_ready  (final_vec.ready),
      .out_data   (out_data),
      .spare_valid(out_spare_valid),
      .spare_view (out_spare_info)
  );

  assign out_info = out_data[INFO_BITS-1:0];
  assign final_vec.valid = ports_live && out_valid;
  assign final_vec.data = out_data[INFO_BITS+:VEC_BITS];
  assign final_vec.info = out_info;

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
