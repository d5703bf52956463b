// Completion and fault record builder

module hgm_out_record
  import hgm_pkg::*;
  import hgm_out_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  queue_cfg_t                  qcfg             [NUM_QUEUES],
    input  logic       [           2:0] instance_id,
    input  logic                        fault_valid,
    output logic                        fault_ready,
    input  record_t                     fault_record,
    input  logic       [NUM_QUEUES-1:0] cpl_want,
    input  logic       [   JSLOT_W-1:0] cpl_job          [NUM_QUEUES],
    output logic                        take_valid,
    output logic       [   QUEUE_W-1:0] take_qid,
    input  logic                        lookup_busy,
    output logic                        lookup_read,
    output logic                        lookup_hold,
    output logic       [   QUEUE_W-1:0] lookup_qid,
    output logic       [   JSLOT_W-1:0] lookup_job,
    input  logic       [DESC_IDX_W-1:0] lookup_desc_index,
    input  logic       [ JOB_TAG_W-1:0] lookup_job_tag,
    output logic                        pending,
    output logic                        pending_fault,
    output logic       [   QUEUE_W-1:0] pending_qid,
    output logic       [   JSLOT_W-1:0] pending_job,
    output logic       [    ADDR_W-1:0] pending_addr,
    output logic       [MEM_DATA_W-1:0] pending_data,
    output logic       [MEM_STRB_W-1:0] pending_strb,
    input  logic                        issued,
    input  logic                        sent
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  typedef enum logic [2:0] {
    REC_IDLE,
    REC_LOOKUP,
    REC_FETCH,
    REC_BUILD,
    REC_READY,
    REC_ISSUED
  } rec_state_e;

  localparam int CPL_OFFSET_W = DESC_IDX_W + CPL_INDEX_BYTES_LOG;

  rec_state_e                    state;
  record_t                       request;
  logic                          request_fault;
  logic       [     QUEUE_W-1:0] pointer;
  logic                          pick_valid;
  logic       [     QUEUE_W-1:0] pick;
  logic       [  DESC_IDX_W-1:0] desc_index;
  logic       [   JOB_TAG_W-1:0] job_tag;
  logic       [      ADDR_W-1:0] ring_base;
  logic       [CPL_OFFSET_W-1:0] ring_offset;
  logic       [  DESC_IDX_W-1:0] ring_mask;
  logic       [           127:0] record_bytes;

  // Round robin over queues with a finished job
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int i = NUM_QUEUES - 1; i >= 0; i--) begin
      if (cpl_want[i]) begin
        pick_valid = 1'b1;
        pick = QUEUE_W'(i);
      end
    end
    for (int i = NUM_QUEUES - 1; i >= 0; i--) begin
      if (cpl_want[i] && QUEUE_W'(i) >= pointer) begin
        pick = QUEUE_W'(i);
      end
    end
  end

  // Fault records go first
  assign fault_ready = (state == REC_IDLE);
  assign take_valid = (state == REC_IDLE) && !fault_valid && pick_valid;
  assign take_qid = pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= REC_IDLE;
      pointer <= '0;
    end else begin
      unique case (state)
        REC_IDLE: begin
          if (fault_valid) begin
            state <= REC_LOOKUP;
          end else if (pick_valid) begin
            state   <= REC_LOOKUP;
            pointer <= pick + 1'b1;
          end
        end
        REC_LOOKUP: begin
          if (lookup_read) begin
            state <= REC_FETCH;
          end
        end
        REC_FETCH: state <= REC_BUILD;
        REC_BUILD: state <= REC_READY;
        REC_READY: begin
          if (issued) begin
            state <= REC_ISSUED;
          end
        end
        REC_ISSUED: begin
          if (sent) begin
            state <= REC_IDLE;
          end
        end
        default: state <= REC_IDLE;
      endcase
    end
  end

  // Take the request
  always_ff @(posedge clk) begin
    if (state == REC_IDLE) begin
      if (fault_valid) begin
        request <= fault_record;
        request_fault <= 1'b1;
      end else begin
        request <= '{
            qid: pick,
            job: cpl_job[QUEUE_BITS'(pick)],
            code: FAULT_NONE,
            row: '0,
            nnz: '0
        };
        request_fault <= 1'b0;
      end
    end
  end

  assign lookup_qid  = request.qid;
  assign lookup_job  = request.job;
  assign lookup_read = (state == REC_LOOKUP) && !lookup_busy;
  assign ring_mask   = ~(DESC_IDX_W'('1) << qcfg[QUEUE_BITS'(request.qid)].ring_log);

  // Hold new row slices after a refused read, so that the slice reads of the
  // job table leave a free cycle within the reciprocal latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_hold <= 1'b0;
    end else begin
      lookup_hold <= (state == REC_LOOKUP) && lookup_busy;
    end
  end

  // Take the job and ring fields
  always_ff @(posedge clk) begin
    if (state == REC_FETCH) begin
      desc_index <= lookup_desc_index;
      job_tag <= lookup_job_tag;
      ring_base <= qcfg[QUEUE_BITS'(request.qid)].cpl_base;
      ring_offset <= {lookup_desc_index & ring_mask, 4'd0};
    end
  end

  // Record address and bytes
  assign record_bytes = {
    request.nnz,
    request.row,
    12'd0,
    request.qid,
    desc_index,
    1'b1,
    4'd0,
    instance_id,
    request.code,
    job_tag
  };

  always_ff @(posedge clk) begin
    if (state == REC_BUILD) begin
      pending_addr <= ring_base + ADDR_W'(ring_offset);
      pending_data <= {record_bytes, record_bytes};
      pending_strb <= (ring_base[4] ^ ring_offset[4]) ? {16'hffff, 16'h0000} : {16'h0000, 16'hffff};
      pending_fault <= request_fault;
      pending_qid <= request.qid;
      pending_job <= request.job;
    end
  end

  assign pending = (state == REC_READY);

endmodule
