// Fault and isolation manager

module hgm_fault_mgr
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = MAX_QUEUES,
    parameter int MIN_HOLD   = 4
) (
    input logic                   clk,
    input logic                   rst_n,
          hgm_cfg_if.unit         cfg,
          hgm_job_if.dst          job,
          hgm_fault_if.mgr        fault,
          hgm_abort_if.mgr        abort,
          hgm_record_if.mgr       record,
          hgm_status_if.fault_src status
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  typedef enum logic [2:0] {
    PHASE_NONE,
    PHASE_HOLD,
    PHASE_RELEASE,
    PHASE_SWEEP,
    PHASE_WAIT_OLDER,
    PHASE_REQUEST,
    PHASE_WAIT_DONE
  } phase_e;

  localparam int HOLD_W = $clog2(MIN_HOLD + 1);

  // Register the fault reports
  logic   source_valid[FAULT_SRCS];
  fault_t source_info [FAULT_SRCS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < FAULT_SRCS; i++) begin
      if (!rst_n) begin
        source_valid[i] <= 1'b0;
      end else begin
        source_valid[i] <= fault.valid[i];
      end
      source_info[i] <= fault.info[i];
    end
  end

  // Fault record offer, one queue at a time
  logic                     offer_valid;
  logic    [   QUEUE_W-1:0] offer_qid;
  record_t                  offer_record;
  logic                     offer_taken;
  logic    [NUM_QUEUES-1:0] want_record;
  logic    [NUM_QUEUES-1:0] offer_mask;
  record_t                  queue_record [NUM_QUEUES];
  logic                     pick_valid;
  logic    [   QUEUE_W-1:0] pick;
  logic    [   QUEUE_W-1:0] pointer;

  assign offer_taken = offer_valid && record.fault_ready;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      offer_mask[q] = offer_valid && offer_qid == QUEUE_W'(q);
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    qstate_e                  state;
    phase_e                   phase;
    logic    [ JOB_SLOTS-1:0] live;
    logic    [ JOB_SLOTS-1:0] mask;
    logic                     older;
    logic    [DESC_IDX_W-1:0] desc_index    [JOB_SLOTS];
    logic    [    HOLD_W-1:0] hold;
    logic                     owed;
    record_t                  owed_record;
    logic                     reset_pending;
    logic                     flush;
    logic                     release_pulse;
    logic                     rearm;

    logic                     dispatch;
    logic    [ JOB_SLOTS-1:0] dispatch_bit;
    logic    [ JOB_SLOTS-1:0] live_now;
    logic    [ JOB_SLOTS-1:0] live_base;
    logic                     older_now;
    logic    [   JSLOT_W-1:0] oldest;
    logic    [ JOB_SLOTS-1:0] hit;
    fault_t                   hit_info      [JOB_SLOTS];
    logic                     fault_hit;
    logic    [   JSLOT_W-1:0] fault_slot;
    // Queue and slot of the report are known already
    /* verilator lint_off UNUSEDSIGNAL */
    fault_t                   fault_info;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [ JOB_SLOTS-1:0] fault_mask;
    logic                     accept;
    logic                     all_drained;
    logic                     done_hit;
    logic                     reset_now;
    logic                     offered;
    logic                     record_done;
    logic                     event_deferred;
    logic                     event_now;

    // Dispatch order
    assign dispatch = (job.valid || job.bad_valid) && job.qid == QUEUE_W'(q);
    assign dispatch_bit = dispatch ? (JOB_SLOTS'(1) << job.slot) : '0;
    assign live_now = live | dispatch_bit;
    assign older_now = dispatch ? (live[~job.slot] ? ~job.slot : job.slot) : older;
    assign oldest = (live_now == 2'b11) ? older_now : (live_now[1] ? 1'b1 : 1'b0);

    // Faults per slot, the lowest source first
    always_comb begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        hit[s] = 1'b0;
        hit_info[s] = '0;
        for (int i = FAULT_SRCS - 1; i >= 0; i--) begin
          if (source_valid[i] && source_info[i].qid == QUEUE_W'(q)
              && source_info[i].job == JSLOT_W'(s)) begin
            hit[s] = 1'b1;
            hit_info[s] = source_info[i];
          end
        end
      end
    end

    // A fault of the older job wins, because it aborts the younger one as well
    always_comb begin
      fault_hit  = 1'b0;
      fault_slot = oldest;
      if (hit[oldest] && live_now[oldest]) begin
        fault_hit = 1'b1;
      end else if (hit[~oldest] && live_now[~oldest]) begin
        fault_hit  = 1'b1;
        fault_slot = ~oldest;
      end
      fault_info = hit_info[fault_slot];
      fault_mask = JOB_SLOTS'(1) << fault_slot;
      if (live_now == 2'b11 && oldest == fault_slot) begin
        fault_mask = 2'b11;
      end
    end

    assign accept = fault_hit && state != QSTATE_RESETTING && state != QSTATE_FAULTED
                  && !mask[fault_slot] && !(owed && owed_record.job == fault_slot);

    always_comb begin
      all_drained = 1'b1;
      for (int u = 0; u < DRAIN_UNITS; u++) begin
        all_drained = all_drained && abort.drained[u][q];
      end
    end

    assign done_hit = record.done_valid && record.done_queue == QUEUE_W'(q);
    assign offered = offer_mask[q] && !offer_taken;
    assign live_base = live_now & ~((done_hit && !record.done_fault) ? (JOB_SLOTS'(1) << record.done_job) : '0);
    assign reset_now = (cfg.queue_reset[q] && !offered)
                     || (reset_pending && offer_taken && offer_qid == QUEUE_W'(q));

    // Queue state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state <= QSTATE_DISABLED;
        phase <= PHASE_NONE;
        live <= '0;
        mask <= '0;
        older <= 1'b0;
        hold <= '0;
        owed <= 1'b0;
        reset_pending <= 1'b0;
        flush <= 1'b0;
        release_pulse <= 1'b0;
        rearm <= 1'b0;
      end else begin
        release_pulse <= 1'b0;
        live <= live_base;
        older <= older_now;

        if (reset_now) begin
          // Queue reset aborts every job and owes no record
          state <= QSTATE_RESETTING;
          phase <= PHASE_HOLD;
          mask <= '1;
          hold <= '0;
          owed <= 1'b0;
          reset_pending <= 1'b0;
          flush <= 1'b1;
        end else if (cfg.queue_reset[q]) begin
          reset_pending <= 1'b1;
        end else if (accept) begin
          state <= QSTATE_ABORTING;
          phase <= PHASE_HOLD;
          mask <= mask | fault_mask;
          hold <= '0;
          owed <= 1'b1;
          owed_record <= '{
              qid: QUEUE_W'(q),
              job: fault_slot,
              code: fault_info.code,
              row: fault_info.row,
              nnz: fault_info.nnz
          };
        end else begin
          unique case (state)
            // After a queue reset the enable bit must be cleared and set again
            QSTATE_DISABLED: begin
              if (!cfg.qcfg[q].enable) begin
                rearm <= 1'b0;
              end else if (!rearm) begin
                state <= QSTATE_ACTIVE;
              end
            end
            QSTATE_ACTIVE: begin
              if (!cfg.qcfg[q].enable) begin
                state <= QSTATE_DISABLED;
              end
            end
            QSTATE_FAULTED: begin
              if (cfg.resume[q]) begin
                state <= QSTATE_ACTIVE;
              end
            end
            QSTATE_ABORTING, QSTATE_RESETTING: begin
              // A job dispatched during the abort is aborted as well
              if (dispatch) begin
                mask <= mask | dispatch_bit;
                hold <= '0;
                if (phase == PHASE_WAIT_OLDER || phase == PHASE_SWEEP) begin
                  phase <= PHASE_HOLD;
                end
              end
              unique case (phase)
                PHASE_HOLD: begin
                  if (!dispatch && hold != HOLD_W'(MIN_HOLD)) begin
                    hold <= hold + 1'b1;
                  end
                  if (!dispatch && hold == HOLD_W'(MIN_HOLD) && all_drained) begin
                    release_pulse <= 1'b1;
                    phase <= PHASE_RELEASE;
                  end
                end
                PHASE_RELEASE: begin
                  mask <= dispatch_bit;
                  if (dispatch) begin
                    phase <= PHASE_HOLD;
                  end else if (state == QSTATE_RESETTING) begin
                    phase <= PHASE_SWEEP;
                    flush <= 1'b0;
                    live  <= '0;
                  end else if (owed) begin
                    phase <= PHASE_WAIT_OLDER;
                    live  <= live_base & ~(mask & ~(JOB_SLOTS'(1) << owed_record.job));
                  end else begin
                    state <= QSTATE_FAULTED;
                    phase <= PHASE_NONE;
                    live  <= '0;
                  end
                end
                // Wait for the arbiter's sweep and the slots still in the ring
                PHASE_SWEEP: begin
                  if (!dispatch && !abort.holding[q]) begin
                    state <= QSTATE_DISABLED;
                    phase <= PHASE_NONE;
                    rearm <= 1'b1;
                  end
                end
                PHASE_WAIT_OLDER: begin
                  if (!dispatch && !live_base[~owed_record.job]) begin
                    phase <= PHASE_REQUEST;
                  end
                end
                PHASE_REQUEST: begin
                  if (offer_taken && offer_qid == QUEUE_W'(q)) begin
                    phase <= PHASE_WAIT_DONE;
                  end
                end
                PHASE_WAIT_DONE: begin
                  if (done_hit && record.done_fault) begin
                    owed <= 1'b0;
                    if ((mask | dispatch_bit) != '0) begin
                      phase <= PHASE_HOLD;
                      hold  <= '0;
                    end else begin
                      state <= QSTATE_FAULTED;
                      phase <= PHASE_NONE;
                      live  <= '0;
                    end
                  end
                end
                default: phase <= PHASE_NONE;
              endcase
            end
            default: state <= QSTATE_DISABLED;
          endcase
        end
      end
    end

    // Count every fault record whose write completes. A record that completes while a job
    // dispatched during the abort still drains is counted when the queue leaves ABORTING, and a
    // queue reset or a new fault that ends the abort early must not lose that count.
    assign record_done = done_hit && record.done_fault;
    assign event_deferred = state == QSTATE_ABORTING && phase == PHASE_WAIT_DONE && record_done
                          && (mask | dispatch_bit) != '0 && !reset_now && !accept;
    assign event_now = (record_done && !event_deferred)
                     || (state == QSTATE_ABORTING && !owed
                         && (reset_now || accept || (phase == PHASE_RELEASE && !dispatch)));

    // Keep the record and its descriptor index for software
    always_ff @(posedge clk) begin
      if (dispatch) begin
        desc_index[job.slot] <= job.fields.desc_index;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        status.fault_event[q] <= 1'b0;
        status.fault_record[q] <= '0;
        status.fault_desc_index[q] <= '0;
      end else begin
        status.fault_event[q] <= event_now;
        if (record_done) begin
          status.fault_record[q] <= fault_t'(owed_record);
          status.fault_desc_index[q] <= desc_index[owed_record.job];
        end
      end
    end

    assign abort.jobs[q] = mask;
    assign abort.flush[q] = flush;
    assign abort.release_q[q] = release_pulse;
    assign abort.state[q] = state;
    // Withdraw the request in the cycle of a queue reset, because the reset takes over the abort
    assign want_record[q] = (state == QSTATE_ABORTING) && (phase == PHASE_REQUEST) && !offer_mask[q]
                          && !cfg.queue_reset[q];
    assign queue_record[q] = owed_record;
  end

  // Offer one owed record at a time, round robin over queues
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int i = NUM_QUEUES - 1; i >= 0; i--) begin
      if (want_record[i]) begin
        pick_valid = 1'b1;
        pick = QUEUE_W'(i);
      end
    end
    for (int i = NUM_QUEUES - 1; i >= 0; i--) begin
      if (want_record[i] && QUEUE_W'(i) >= pointer) begin
        pick = QUEUE_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_qid <= '0;
      pointer <= '0;
    end else if (offer_valid) begin
      if (record.fault_ready) begin
        offer_valid <= 1'b0;
      end
    end else if (pick_valid) begin
      offer_valid <= 1'b1;
      offer_qid <= pick;
      pointer <= pick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!offer_valid && pick_valid) begin
      offer_record <= queue_record[QUEUE_BITS'(pick)];
    end
  end

  assign record.fault_valid  = offer_valid;
  assign record.fault_record = offer_record;

endmodule
