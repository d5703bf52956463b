// Top-level cover points

module hgm_top_cover
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int RB_SLOTS   = 512,
    parameter int NUM_TAGS   = 128
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input logic       s_axil_awvalid,
    input logic       s_axil_awready,
    input logic       s_axil_wvalid,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_arvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic       s_axil_rready,

    // Gather port
    input logic                   m_gather_arvalid,
    input logic                   m_gather_arready,
    input logic [GATHER_ID_W-1:0] m_gather_arid,
    input logic [            7:0] m_gather_arlen,
    input logic                   m_gather_rvalid,
    input logic                   m_gather_rready,
    input logic [GATHER_ID_W-1:0] m_gather_rid,
    input logic [            1:0] m_gather_rresp,
    input logic                   m_gather_rlast,

    // Memory port
    input logic m_mem_awvalid,
    input logic m_mem_awready,
    input logic m_mem_wvalid,
    input logic m_mem_wready,
    input logic m_mem_wlast,
    input logic m_mem_bvalid,
    input logic m_mem_bready,
    input logic m_mem_arvalid,
    input logic m_mem_arready,
    input logic m_mem_rvalid,
    input logic m_mem_rready,
    input logic m_mem_rlast,

    // Configuration and status
    input queue_cfg_t                  qcfg        [NUM_QUEUES],
    input logic                        quiesce,
    input logic       [NUM_QUEUES-1:0] resume_q,
    input logic       [NUM_QUEUES-1:0] queue_reset,
    input logic       [DESC_IDX_W-1:0] head        [NUM_QUEUES],
    input logic       [NUM_QUEUES-1:0] busy,
    input logic                        quiesced,
    input logic       [NUM_QUEUES-1:0] complete_event,
    input logic                        gather_id_error,
    input logic                        mem_id_error,

    // Job dispatch and records
    input logic               job_valid,
    input logic               job_bad_valid,
    input logic [QUEUE_W-1:0] job_qid,
    input logic [JSLOT_W-1:0] job_slot,
    input job_t               job_fields,
    input logic               done_valid,
    input logic [QUEUE_W-1:0] done_queue,
    input logic [JSLOT_W-1:0] done_job,
    input logic               done_fault,

    // Requests, grants and bursts
    input logic [NUM_QUEUES*STREAMS-1:0] req_push,
    input logic [NUM_QUEUES*STREAMS-1:0] req_take,
    input logic [NUM_QUEUES*STREAMS-1:0] req_drop,
    input logic                  grant_valid,
    input logic                  grant_ready,
    input grant_t                grant_info,
    input logic                  burst_valid,
    input logic [     TAG_W-1:0] burst_tag,
    input burst_t                burst_entry,
    input logic                  free_beat_valid,
    input logic [   QUEUE_W-1:0] free_beat_queue,
    input logic                  free_slot_valid,
    input logic                  free_tag_valid,

    // CSR reads
    input logic                  csr_ar_valid,
    input logic                  csr_ar_ready,
    input logic [    ADDR_W-1:0] csr_ar_addr,
    input logic [ MEM_TAG_W-1:0] csr_ar_tag,
    input logic [   QUEUE_W-1:0] csr_ar_queue,
    input logic [   JSLOT_W-1:0] csr_ar_job,
    input logic                  csr_r_valid,
    input logic [MEM_DATA_W-1:0] csr_r_data,
    input logic [ MEM_TAG_W-1:0] csr_r_tag,

    // Rows into and out of the output writer
    input logic      final_valid,
    input logic      final_ready,
    input vec_info_t final_info,
    input logic      empty_valid,
    input logic      empty_ready,
    input meta_t     empty_meta,

    // Faults and aborts
    input logic    fault_valid[FAULT_SRCS],
    input fault_t  fault_info [FAULT_SRCS],
    input logic    [JOB_SLOTS-1:0] abort_jobs [NUM_QUEUES],
    input logic    [NUM_QUEUES-1:0] abort_release,
    input qstate_e abort_state[NUM_QUEUES]
);

  localparam logic [8:0] STALL_LIMIT = 9'd16;
  localparam logic [8:0] STALL_LONG = 9'd256;
  localparam logic [8:0] FLOW_STALL = 9'd128;
  localparam logic [3:0] FLOW_BEATS = 4'd4;
  localparam int CSR_WORDS = MEM_DATA_W / 32;

  typedef enum int {
    CH_GATHER_AR,
    CH_GATHER_R,
    CH_MEM_AR,
    CH_MEM_R,
    CH_MEM_AW,
    CH_MEM_W,
    CH_MEM_B,
    CH_REG_AW,
    CH_REG_W,
    CH_REG_B,
    CH_REG_AR,
    CH_REG_R,
    CHANNELS
  } channel_e;

  // Handshakes
  logic grant_fire;
  logic gather_ar_fire;
  logic gather_r_fire;
  logic mem_ar_fire;
  logic mem_r_fire;
  logic mem_aw_fire;
  logic mem_w_fire;
  logic mem_b_fire;
  logic final_fire;
  logic empty_fire;

  assign grant_fire = rst_n && grant_valid && grant_ready && !grant_info.req.empty;
  assign gather_ar_fire = rst_n && m_gather_arvalid && m_gather_arready;
  assign gather_r_fire = rst_n && m_gather_rvalid && m_gather_rready;
  assign mem_ar_fire = rst_n && m_mem_arvalid && m_mem_arready;
  assign mem_r_fire = rst_n && m_mem_rvalid && m_mem_rready;
  assign mem_aw_fire = rst_n && m_mem_awvalid && m_mem_awready;
  assign mem_w_fire = rst_n && m_mem_wvalid && m_mem_wready;
  assign mem_b_fire = rst_n && m_mem_bvalid && m_mem_bready;
  assign final_fire = rst_n && final_valid && final_ready;
  assign empty_fire = rst_n && empty_valid && empty_ready;

  // Start high so that time zero is not taken for the end of a reset. The
  // counters mean nothing until the first reset has ended
  logic rst_prev = 1'b1;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    rst_prev <= rst_n;
    if (rst_n && !rst_prev) begin
      started <= 1'b1;
    end
  end

  // Job table
  job_t jobs[NUM_QUEUES][JOB_SLOTS];
  logic [JOB_SLOTS-1:0] job_live[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] job_rows_seen[NUM_QUEUES];
  logic [JSLOT_W-1:0] newest[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        job_live[q] <= '0;
        job_rows_seen[q] <= '0;
        newest[q] <= '0;
      end
    end else begin
      if (done_valid) begin
        job_live[done_queue][done_job] <= 1'b0;
      end
      if (final_fire) begin
        job_rows_seen[final_info.meta.qid][final_info.meta.job] <= 1'b1;
      end
      if (job_valid) begin
        jobs[job_qid][job_slot] <= job_fields;
        job_live[job_qid][job_slot] <= !job_bad_valid;
        job_rows_seen[job_qid][job_slot] <= 1'b0;
        newest[job_qid] <= job_slot;
      end
    end
  end

  // Completed jobs
  logic done_ok;
  job_t done_fields;
  job_t grant_job;
  job_t final_job;

  assign done_ok = rst_n && done_valid && !done_fault && job_live[done_queue][done_job];
  assign done_fields = jobs[done_queue][done_job];
  assign grant_job = jobs[grant_info.qid][grant_info.req.job];
  assign final_job = jobs[final_info.meta.qid][final_info.meta.job];

  // Tag owners and gather beats outstanding per queue
  logic [QUEUE_W-1:0] tag_queue[NUM_TAGS];
  logic [JSLOT_W-1:0] tag_job[NUM_TAGS];
  logic tag_last[NUM_TAGS];
  logic [COUNT_W-1:0] beats_out[NUM_QUEUES];
  logic [COUNT_W-1:0] grants_before_ar[NUM_QUEUES][JOB_SLOTS];
  logic [COUNT_W-1:0] gather_bursts_out;

  always_ff @(posedge clk) begin
    if (burst_valid) begin
      tag_queue[burst_tag] <= burst_entry.meta.qid;
      tag_job[burst_tag] <= burst_entry.meta.job;
      tag_last[burst_tag] <= burst_entry.last_burst;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        beats_out[q] <= '0;
        for (int j = 0; j < JOB_SLOTS; j++) begin
          grants_before_ar[q][j] <= '0;
        end
      end
      gather_bursts_out <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        beats_out[q] <= beats_out[q]
            + ((gather_ar_fire && tag_queue[m_gather_arid] == QUEUE_W'(q))
               ? COUNT_W'(m_gather_arlen) + 1 : 0)
            - COUNT_W'(free_beat_valid && free_beat_queue == QUEUE_W'(q));
        for (int j = 0; j < JOB_SLOTS; j++) begin
          // Requests dropped before their AR are forgotten when the queue is released
          if (abort_release[q] && abort_jobs[q][j]) begin
            grants_before_ar[q][j] <= '0;
          end else begin
            grants_before_ar[q][j] <= grants_before_ar[q][j]
                + COUNT_W'(grant_fire && grant_info.qid == QUEUE_W'(q)
                           && grant_info.req.job == JSLOT_W'(j))
                - COUNT_W'(gather_ar_fire && tag_last[m_gather_arid]
                           && tag_queue[m_gather_arid] == QUEUE_W'(q)
                           && tag_job[m_gather_arid] == JSLOT_W'(j)
                           && grants_before_ar[q][j] != '0);
          end
        end
      end
      gather_bursts_out <= gather_bursts_out + COUNT_W'(gather_ar_fire)
          - COUNT_W'(gather_r_fire && m_gather_rlast && gather_bursts_out != '0);
    end
  end

  // Abort starts
  logic [JOB_SLOTS-1:0] abort_prev[NUM_QUEUES];
  logic abort_with_beats;
  logic abort_before_ar;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_prev[q] <= rst_n ? abort_jobs[q] : '0;
    end
  end

  always_comb begin
    abort_with_beats = 1'b0;
    abort_before_ar = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (abort_jobs[q][j] && !abort_prev[q][j]) begin
          abort_with_beats |= beats_out[q] != '0;
          abort_before_ar |= grants_before_ar[q][j] != '0;
        end
      end
    end
  end

  // Older job faults while the younger aborts
  logic older_fault;

  always_comb begin
    older_fault = 1'b0;
    for (int s = 0; s < FAULT_SRCS; s++) begin
      if (rst_n && fault_valid[s]) begin
        older_fault |= abort_jobs[fault_info[s].qid][!fault_info[s].job]
            && newest[fault_info[s].qid] != fault_info[s].job;
      end
    end
  end

  // Fault codes reported by any source
  logic [255:0] fault_seen;

  always_comb begin
    fault_seen = '0;
    for (int s = 0; s < FAULT_SRCS; s++) begin
      if (rst_n && fault_valid[s]) begin
        fault_seen[fault_info[s].code] = 1'b1;
      end
    end
  end

  // Error beats by position in their burst
  logic [7:0] r_count[NUM_TAGS];
  logic r_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        r_count[t] <= '0;
      end
    end else if (gather_r_fire) begin
      r_count[m_gather_rid] <= m_gather_rlast ? '0 : r_count[m_gather_rid] + 1'b1;
    end
  end

  assign r_first = r_count[m_gather_rid] == '0;

  // Bursts that returned after later-issued ones
  logic [COUNT_W-1:0] issue_seq;
  logic [COUNT_W-1:0] tag_seq[NUM_TAGS];
  logic [COUNT_W-1:0] overtaken[NUM_TAGS];
  logic [NUM_TAGS-1:0] tag_out;
  logic [COUNT_W-1:0] depth;

  assign depth = overtaken[m_gather_rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_seq <= '0;
      tag_out <= '0;
    end else begin
      if (gather_r_fire && m_gather_rlast && tag_out[m_gather_rid]) begin
        tag_out[m_gather_rid] <= 1'b0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (tag_out[t] && tag_seq[t] < tag_seq[m_gather_rid]) begin
            overtaken[t] <= overtaken[t] + 1'b1;
          end
        end
      end
      if (gather_ar_fire) begin
        issue_seq <= issue_seq + 1'b1;
        tag_seq[m_gather_arid] <= issue_seq;
        overtaken[m_gather_arid] <= '0;
        tag_out[m_gather_arid] <= 1'b1;
      end
    end
  end

  // Return slots and tags in use
  logic [COUNT_W-1:0] slots_used;
  logic [COUNT_W-1:0] tags_used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_used <= '0;
      tags_used  <= '0;
    end else begin
      slots_used <= slots_used + (grant_fire ? COUNT_W'(grant_info.req.beats) : '0)
          - COUNT_W'(free_slot_valid);
      tags_used <= tags_used + (grant_fire ? COUNT_W'(grant_info.req.bursts) : '0)
          - COUNT_W'(free_tag_valid);
    end
  end

  // Queue state events
  logic [NUM_QUEUES-1:0] reset_prev;
  logic [NUM_QUEUES-1:0] resumed;
  logic quiesce_busy_seen;
  logic [2:0] reset_in_state;
  logic resume_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_prev <= '0;
      resumed <= '0;
      quiesce_busy_seen <= 1'b0;
    end else begin
      reset_prev <= queue_reset;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (resume_q[q] && abort_state[q] == QSTATE_FAULTED) begin
          resumed[q] <= 1'b1;
        end else if (queue_reset[q]) begin
          resumed[q] <= 1'b0;
        end
      end
      if (!quiesce) begin
        quiesce_busy_seen <= 1'b0;
      end else if (busy != '0) begin
        quiesce_busy_seen <= 1'b1;
      end
    end
  end

  always_comb begin
    reset_in_state = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queue_reset[q] && !reset_prev[q]) begin
        reset_in_state[0] |= abort_state[q] == QSTATE_ACTIVE;
        reset_in_state[1] |= abort_state[q] == QSTATE_ABORTING;
        reset_in_state[2] |= abort_state[q] == QSTATE_FAULTED;
      end
    end
  end

  assign resume_done = (resumed & complete_event) != '0;

  // Track offers pushed and not yet taken or dropped
  localparam int OFFER_COUNT_W = $clog2(OFFER_DEPTH + 1);

  logic [OFFER_COUNT_W-1:0] offers_held[NUM_QUEUES*STREAMS];
  logic [NUM_QUEUES-1:0] req_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int o = 0; o < NUM_QUEUES * STREAMS; o++) begin
        offers_held[o] <= '0;
      end
    end else begin
      for (int o = 0; o < NUM_QUEUES * STREAMS; o++) begin
        offers_held[o] <= offers_held[o] + OFFER_COUNT_W'(req_push[o])
            - OFFER_COUNT_W'(req_take[o]) - OFFER_COUNT_W'(req_drop[o]);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      req_pending[q] = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        req_pending[q] |= offers_held[q*STREAMS+s] != '0;
      end
    end
  end

  // Doorbells, ring wrap and caps
  queue_cfg_t qcfg_prev[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] head_prev[NUM_QUEUES];
  logic ring_wrap;
  logic tail_wrapped;
  logic doorbell_with_head;
  logic [3:0] cap_changed;
  logic below_floor;
  logic weight_to_floor;

  always_ff @(posedge clk) begin
    qcfg_prev <= qcfg;
    head_prev <= head;
  end

  always_comb begin
    ring_wrap = 1'b0;
    tail_wrapped = 1'b0;
    doorbell_with_head = 1'b0;
    cap_changed = '0;
    below_floor = 1'b0;
    weight_to_floor = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [DESC_IDX_W:0] size;
      logic [DESC_IDX_W:0] span;
      logic [DESC_IDX_W:0] position;

      size = (DESC_IDX_W + 1)'(1) << qcfg[q].ring_log;
      span = {1'b0, qcfg[q].tail - head[q]};
      position = {1'b0, head[q]} & (size - 1'b1);
      if (rst_n && rst_prev && qcfg[q].tail != qcfg_prev[q].tail) begin
        ring_wrap |= span != '0 && position + span > size;
        tail_wrapped |= qcfg[q].tail < qcfg_prev[q].tail && qcfg[q].tail != '0;
        doorbell_with_head |= head[q] != head_prev[q];
      end
      if (rst_n && rst_prev && busy[q]) begin
        cap_changed[0] |= qcfg[q].cap_beats != qcfg_prev[q].cap_beats;
        cap_changed[1] |= qcfg[q].cap_slots != qcfg_prev[q].cap_slots;
        cap_changed[2] |= qcfg[q].cap_acc != qcfg_prev[q].cap_acc;
        cap_changed[3] |= qcfg[q].cap_chunks != qcfg_prev[q].cap_chunks;
      end
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (job_live[q][j]) begin
          below_floor |= qcfg[q].cap_beats < CAP_W'(jobs[q][j].max_beats)
              || qcfg[q].cap_slots < CAP_W'(jobs[q][j].max_beats)
              || qcfg[q].cap_acc < CAP_W'(acc_class_vectors(jobs[q][j].max_acc_class));
        end
      end
      if (rst_n && rst_prev && busy[q]) begin
        weight_to_floor |= (qcfg[q].weight == WEIGHT_W'(1) && qcfg_prev[q].weight > WEIGHT_W'(1))
            || (qcfg[q].quantum == QUANTUM_W'(1) && qcfg_prev[q].quantum > QUANTUM_W'(1));
      end
    end
  end

  // Job dispatched with every cap at its own minimum
  logic caps_at_minimum;

  assign caps_at_minimum = job_valid && !job_bad_valid
      && qcfg[job_qid].cap_beats == CAP_W'(job_fields.max_beats)
      && qcfg[job_qid].cap_slots == CAP_W'(job_fields.max_beats)
      && qcfg[job_qid].cap_acc == CAP_W'(acc_class_vectors(job_fields.max_acc_class))
      && qcfg[job_qid].cap_chunks <= CAP_W'(MIN_CHUNK_CAP);

  // Column words equal to the row count, matched to a later index fault. The
  // streamer keeps several one-beat reads in flight under one tag, and each
  // tag returns in order, so every tag keeps a short queue of addresses
  localparam int CSR_TAGS = 1 << MEM_TAG_W;
  localparam int CSR_DEPTH = 8;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [QUEUE_W-1:0] qid;
    logic [JSLOT_W-1:0] slot;
  } csr_read_t;

  csr_read_t csr_reads[CSR_TAGS][CSR_DEPTH];
  logic [2:0] csr_head[CSR_TAGS];
  logic [2:0] csr_tail[CSR_TAGS];
  logic [ADDR_W-1:0] equal_addr[NUM_QUEUES][JOB_SLOTS];
  logic equal_seen[NUM_QUEUES][JOB_SLOTS];
  logic index_equal_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < CSR_TAGS; t++) begin
        csr_head[t] <= '0;
        csr_tail[t] <= '0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          equal_seen[q][j] <= 1'b0;
        end
      end
    end else begin
      if (csr_r_valid) begin
        csr_read_t read;
        job_t owner;

        read = csr_reads[csr_r_tag][csr_head[csr_r_tag]];
        owner = jobs[read.qid][read.slot];
        for (int w = 0; w < CSR_WORDS; w++) begin
          logic [ADDR_W-1:0] word_addr;

          word_addr = read.addr + ADDR_W'(4 * w);
          if (word_addr >= owner.col_addr && csr_r_data[32*w+:32] == owner.window.rows) begin
            equal_addr[read.qid][read.slot] <= word_addr;
            equal_seen[read.qid][read.slot] <= 1'b1;
          end
        end
        csr_head[csr_r_tag] <= csr_head[csr_r_tag] + 1'b1;
      end
      if (csr_ar_valid && csr_ar_ready) begin
        csr_reads[csr_ar_tag][csr_tail[csr_ar_tag]] <= '{
            addr: csr_ar_addr & ~ADDR_W'(MEM_BEAT_BYTES - 1),
            qid: csr_ar_queue,
            slot: csr_ar_job
        };
        csr_tail[csr_ar_tag] <= csr_tail[csr_ar_tag] + 1'b1;
      end
    end
  end

  always_comb begin
    fault_t bad;

    bad = fault_info[FSRC_CSR];
    index_equal_hit = rst_n && fault_valid[FSRC_CSR] && bad.code == FAULT_INDEX_RANGE
        && equal_seen[bad.qid][bad.job]
        && equal_addr[bad.qid][bad.job] == jobs[bad.qid][bad.job].col_addr + ADDR_W'({bad.nnz, 2'b00});
  end

  // Stalls of sixteen and 256 cycles on every channel
  logic [CHANNELS-1:0] waiting;
  logic [8:0] stall[CHANNELS];
  logic gather_mid_burst;
  logic mem_mid_burst;
  logic [COUNT_W-1:0] writes_unanswered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_mid_burst <= 1'b0;
      mem_mid_burst <= 1'b0;
      writes_unanswered <= '0;
    end else begin
      if (gather_r_fire) begin
        gather_mid_burst <= !m_gather_rlast;
      end
      if (mem_r_fire) begin
        mem_mid_burst <= !m_mem_rlast;
      end
      writes_unanswered <= writes_unanswered + COUNT_W'(mem_w_fire && m_mem_wlast)
          - COUNT_W'(mem_b_fire && writes_unanswered != '0);
    end
  end

  always_comb begin
    waiting = '0;
    waiting[CH_GATHER_AR] = m_gather_arvalid && !m_gather_arready;
    waiting[CH_GATHER_R] = gather_mid_burst && !m_gather_rvalid;
    waiting[CH_MEM_AR] = m_mem_arvalid && !m_mem_arready;
    waiting[CH_MEM_R] = mem_mid_burst && !m_mem_rvalid;
    waiting[CH_MEM_AW] = m_mem_awvalid && !m_mem_awready;
    waiting[CH_MEM_W] = m_mem_wvalid && !m_mem_wready;
    waiting[CH_MEM_B] = writes_unanswered != '0 && !m_mem_bvalid;
    waiting[CH_REG_AW] = s_axil_awvalid && !s_axil_awready;
    waiting[CH_REG_W] = s_axil_wvalid && !s_axil_wready;
    waiting[CH_REG_B] = s_axil_bvalid && !s_axil_bready;
    waiting[CH_REG_AR] = s_axil_arvalid && !s_axil_arready;
    waiting[CH_REG_R] = s_axil_rvalid && !s_axil_rready;
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (!rst_n || !waiting[c]) begin
        stall[c] <= '0;
      end else if (stall[c] != 9'h1ff) begin
        stall[c] <= stall[c] + 1'b1;
      end
    end
  end

  // Traffic outstanding on both ports at reset
  logic [COUNT_W-1:0] mem_reads_out;
  logic [COUNT_W-1:0] mem_writes_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_reads_out  <= '0;
      mem_writes_out <= '0;
    end else begin
      mem_reads_out <= mem_reads_out + COUNT_W'(mem_ar_fire)
          - COUNT_W'(mem_r_fire && m_mem_rlast && mem_reads_out != '0);
      mem_writes_out <= mem_writes_out + COUNT_W'(mem_aw_fire)
          - COUNT_W'(mem_b_fire && mem_writes_out != '0);
    end
  end

  // R silent with bursts outstanding on either port, and B silent while W is accepted
  logic [8:0] r_silent;
  logic [8:0] mem_r_silent;
  logic [3:0] ar_in_silence;
  logic [3:0] w_in_b_stall;

  always_ff @(posedge clk) begin
    if (!rst_n || gather_r_fire || gather_bursts_out == '0) begin
      r_silent <= '0;
      ar_in_silence <= '0;
    end else begin
      if (r_silent != 9'h1ff) begin
        r_silent <= r_silent + 1'b1;
      end
      if (gather_ar_fire && ar_in_silence != 4'hf) begin
        ar_in_silence <= ar_in_silence + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || mem_r_fire || mem_reads_out == '0) begin
      mem_r_silent <= '0;
    end else if (mem_r_silent != 9'h1ff) begin
      mem_r_silent <= mem_r_silent + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting[CH_MEM_B]) begin
      w_in_b_stall <= '0;
    end else if (mem_w_fire && w_in_b_stall != 4'hf) begin
      w_in_b_stall <= w_in_b_stall + 1'b1;
    end
  end

  // Table formats, modes and output formats of completed jobs
  fmt_fp32: cover property (@(posedge clk) done_ok && done_fields.window.fmt == ELEM_FP32);
  fmt_bf16: cover property (@(posedge clk) done_ok && done_fields.window.fmt == ELEM_BF16);
  fmt_fp16: cover property (@(posedge clk) done_ok && done_fields.window.fmt == ELEM_FP16);
  fmt_int8: cover property (@(posedge clk) done_ok && done_fields.window.fmt == ELEM_INT8);
  mode_sum: cover property (@(posedge clk)
      done_ok && done_fields.mode == MODE_SUM && !done_fields.weighted);
  mode_sum_weighted: cover property (@(posedge clk)
      done_ok && done_fields.mode == MODE_SUM && done_fields.weighted);
  mode_mean: cover property (@(posedge clk)
      done_ok && done_fields.mode == MODE_MEAN && !done_fields.weighted);
  mode_mean_weighted: cover property (@(posedge clk)
      done_ok && done_fields.mode == MODE_MEAN && done_fields.weighted);
  mode_max: cover property (@(posedge clk) done_ok && done_fields.mode == MODE_MAX);
  out_fp32: cover property (@(posedge clk)
      (final_fire && final_info.meta.out_fmt == OUT_FP32)
      || (empty_fire && empty_meta.out_fmt == OUT_FP32));
  out_bf16: cover property (@(posedge clk)
      (final_fire && final_info.meta.out_fmt == OUT_BF16)
      || (empty_fire && empty_meta.out_fmt == OUT_BF16));

  // Request start offsets within a gather beat
  align_class_0: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd0);
  align_class_1: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd1);
  align_class_2: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd2);
  align_class_3: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd3);
  align_class_4: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd4);
  align_class_5: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd5);
  align_class_6: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd6);
  align_class_7: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd7);
  align_class_8: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd8);
  align_class_9: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd9);
  align_class_10: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd10);
  align_class_11: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd11);
  align_class_12: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd12);
  align_class_13: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd13);
  align_class_14: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd14);
  align_class_15: cover property (@(posedge clk) grant_fire && grant_info.req.addr_low[5:2] == 4'd15);

  // Requests split at 4 KB. An INT8 slice past the first has two ranges of its own
  straddle_4k: cover property (@(posedge clk)
      grant_fire && grant_info.req.bursts
      > ((grant_job.window.fmt == ELEM_INT8 && grant_info.req.slice != '0) ? 3'd2 : 3'd1));
  straddle_4k_int8_header: cover property (@(posedge clk)
      grant_fire && grant_job.window.fmt == ELEM_INT8 && grant_info.req.addr_low == 12'hffc);

  // Rows by slice count, empty rows and empty jobs
  slices_1: cover property (@(posedge clk)
      final_fire && final_info.last_vec && final_job.last_slice == 2'd0);
  slices_2: cover property (@(posedge clk)
      final_fire && final_info.last_vec && final_job.last_slice == 2'd1
      && final_info.meta.slice == 2'd1);
  slices_3: cover property (@(posedge clk)
      final_fire && final_info.last_vec && final_job.last_slice == 2'd2
      && final_info.meta.slice == 2'd2);
  slices_4: cover property (@(posedge clk)
      final_fire && final_info.last_vec && final_job.last_slice == 2'd3
      && final_info.meta.slice == 2'd3);
  empty_row: cover property (@(posedge clk) empty_fire);
  empty_job: cover property (@(posedge clk) done_ok && done_fields.rows == '0);
  all_empty_rows: cover property (@(posedge clk)
      done_ok && done_fields.rows != '0 && !job_rows_seen[done_queue][done_job]);

  // Fault codes. ADDR_CHECK is covered at the gather issuer
  fault_DESC_MODE: cover property (@(posedge clk) fault_seen[FAULT_DESC_MODE]);
  fault_DESC_WINDOW: cover property (@(posedge clk) fault_seen[FAULT_DESC_WINDOW]);
  fault_DESC_ALIGN: cover property (@(posedge clk) fault_seen[FAULT_DESC_ALIGN]);
  fault_DESC_RANGE: cover property (@(posedge clk) fault_seen[FAULT_DESC_RANGE]);
  fault_DESC_CAP: cover property (@(posedge clk) fault_seen[FAULT_DESC_CAP]);
  fault_ROWPTR_ORDER: cover property (@(posedge clk) fault_seen[FAULT_ROWPTR_ORDER]);
  fault_INDEX_RANGE: cover property (@(posedge clk) fault_seen[FAULT_INDEX_RANGE]);
  fault_DESC_READ: cover property (@(posedge clk) fault_seen[FAULT_DESC_READ]);
  fault_CSR_READ: cover property (@(posedge clk) fault_seen[FAULT_CSR_READ]);
  fault_GATHER_SLVERR: cover property (@(posedge clk) fault_seen[FAULT_GATHER_SLVERR]);
  fault_GATHER_DECERR: cover property (@(posedge clk) fault_seen[FAULT_GATHER_DECERR]);
  fault_WRITE_RESP: cover property (@(posedge clk) fault_seen[FAULT_WRITE_RESP]);
  index_equal_rows: cover property (@(posedge clk) index_equal_hit);

  // Aborts
  abort_slots_outstanding: cover property (@(posedge clk) rst_n && abort_with_beats);
  abort_grant_to_ar: cover property (@(posedge clk) rst_n && abort_before_ar);
  abort_older_fault: cover property (@(posedge clk) rst_n && older_fault);

  // Error responses by beat position
  error_beat_first: cover property (@(posedge clk)
      gather_r_fire && m_gather_rresp[1] && r_first);
  error_beat_middle: cover property (@(posedge clk)
      gather_r_fire && m_gather_rresp[1] && !r_first && !m_gather_rlast);
  error_beat_last: cover property (@(posedge clk)
      gather_r_fire && m_gather_rresp[1] && !r_first && m_gather_rlast);

  // Queue control
  resume: cover property (@(posedge clk) rst_n && resume_done);
  queue_reset_active: cover property (@(posedge clk) rst_n && reset_in_state[0]);
  queue_reset_aborting: cover property (@(posedge clk) rst_n && reset_in_state[1]);
  queue_reset_faulted: cover property (@(posedge clk) rst_n && reset_in_state[2]);
  quiesce_busy: cover property (@(posedge clk) rst_n && quiesce_busy_seen && quiesced);

  // Rings and doorbells
  ring_wrap_doorbell: cover property (@(posedge clk) ring_wrap);
  tail_wrap: cover property (@(posedge clk) tail_wrapped);
  doorbell_head_same_cycle: cover property (@(posedge clk) doorbell_with_head);
  rw_star_refused: cover property (@(posedge clk)
      rst_n && s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_SLVERR);

  // Caps and weights
  cap_change_beats: cover property (@(posedge clk) cap_changed[0]);
  cap_change_slots: cover property (@(posedge clk) cap_changed[1]);
  cap_change_acc: cover property (@(posedge clk) cap_changed[2]);
  cap_change_chunks: cover property (@(posedge clk) cap_changed[3]);
  cap_floor: cover property (@(posedge clk) rst_n && below_floor);
  min_caps: cover property (@(posedge clk) rst_n && caps_at_minimum);
  weight_floor: cover property (@(posedge clk) weight_to_floor);

  // Return order and resources
  reorder_depth_1: cover property (@(posedge clk)
      gather_r_fire && m_gather_rlast && depth >= 1);
  reorder_depth_8: cover property (@(posedge clk)
      gather_r_fire && m_gather_rlast && depth >= 8);
  reorder_depth_64: cover property (@(posedge clk)
      gather_r_fire && m_gather_rlast && depth >= 64);
  ring_full: cover property (@(posedge clk) rst_n && slots_used >= COUNT_W'(RB_SLOTS));
  tags_full: cover property (@(posedge clk) rst_n && tags_used >= COUNT_W'(NUM_TAGS));

  // Backpressure
  backpressure_gather_ar: cover property (@(posedge clk) stall[CH_GATHER_AR] == STALL_LIMIT);
  backpressure_gather_r: cover property (@(posedge clk) stall[CH_GATHER_R] == STALL_LIMIT);
  backpressure_mem_ar: cover property (@(posedge clk) stall[CH_MEM_AR] == STALL_LIMIT);
  backpressure_mem_r: cover property (@(posedge clk) stall[CH_MEM_R] == STALL_LIMIT);
  backpressure_mem_aw: cover property (@(posedge clk) stall[CH_MEM_AW] == STALL_LIMIT);
  backpressure_mem_w: cover property (@(posedge clk) stall[CH_MEM_W] == STALL_LIMIT);
  backpressure_mem_b: cover property (@(posedge clk) stall[CH_MEM_B] == STALL_LIMIT);
  backpressure_reg_aw: cover property (@(posedge clk) stall[CH_REG_AW] == STALL_LIMIT);
  backpressure_reg_w: cover property (@(posedge clk) stall[CH_REG_W] == STALL_LIMIT);
  backpressure_reg_b: cover property (@(posedge clk) stall[CH_REG_B] == STALL_LIMIT);
  backpressure_reg_ar: cover property (@(posedge clk) stall[CH_REG_AR] == STALL_LIMIT);
  backpressure_reg_r: cover property (@(posedge clk) stall[CH_REG_R] == STALL_LIMIT);
  long_stall_gather_ar: cover property (@(posedge clk) stall[CH_GATHER_AR] == STALL_LONG);
  long_stall_gather_r: cover property (@(posedge clk) rst_n && r_silent == STALL_LONG);
  long_stall_mem_ar: cover property (@(posedge clk) stall[CH_MEM_AR] == STALL_LONG);
  long_stall_mem_r: cover property (@(posedge clk) rst_n && mem_r_silent == STALL_LONG);
  long_stall_mem_aw: cover property (@(posedge clk) stall[CH_MEM_AW] == STALL_LONG);
  long_stall_mem_w: cover property (@(posedge clk) stall[CH_MEM_W] == STALL_LONG);
  long_stall_mem_b: cover property (@(posedge clk) stall[CH_MEM_B] == STALL_LONG);
  long_stall_reg_b: cover property (@(posedge clk) stall[CH_REG_B] == STALL_LONG);
  long_stall_reg_r: cover property (@(posedge clk) stall[CH_REG_R] == STALL_LONG);
  r_held_ar_flows: cover property (@(posedge clk)
      rst_n && r_silent == FLOW_STALL && ar_in_silence >= FLOW_BEATS);
  b_held_w_flows: cover property (@(posedge clk)
      stall[CH_MEM_B] == FLOW_STALL && w_in_b_stall >= FLOW_BEATS);

  // Unknown IDs and resets
  unknown_id_gather: cover property (@(posedge clk) rst_n && gather_id_error);
  unknown_id_mem: cover property (@(posedge clk) rst_n && mem_id_error);
  reset_mid_traffic: cover property (@(posedge clk)
      started && !rst_n && rst_prev && gather_bursts_out != '0
      && (mem_reads_out != '0 || mem_writes_out != '0));
  access_first_cycle: cover property (@(posedge clk)
      rst_n && !rst_prev && (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid
                             || m_gather_rvalid || m_mem_rvalid || m_mem_bvalid));

  // Write the coverage file when the harness calls final
  import "DPI-C" function void hgm_cover_save();
  final hgm_cover_save();

endmodule

bind hgm_top hgm_top_cover #(
    .NUM_QUEUES(NUM_QUEUES),
    .RB_SLOTS  (RB_SLOTS),
    .NUM_TAGS  (NUM_TAGS)
) u_top_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .m_gather_arvalid(m_gather_arvalid),
    .m_gather_arready(m_gather_arready),
    .m_gather_arid   (m_gather_arid),
    .m_gather_arlen  (m_gather_arlen),
    .m_gather_rvalid (m_gather_rvalid),
    .m_gather_rready (m_gather_rready),
    .m_gather_rid    (m_gather_rid),
    .m_gather_rresp  (m_gather_rresp),
    .m_gather_rlast  (m_gather_rlast),
    .m_mem_awvalid   (m_mem_awvalid),
    .m_mem_awready   (m_mem_awready),
    .m_mem_wvalid    (m_mem_wvalid),
    .m_mem_wready    (m_mem_wready),
    .m_mem_wlast     (m_mem_wlast),
    .m_mem_bvalid    (m_mem_bvalid),
    .m_mem_bready    (m_mem_bready),
    .m_mem_arvalid   (m_mem_arvalid),
    .m_mem_arready   (m_mem_arready),
    .m_mem_rvalid    (m_mem_rvalid),
    .m_mem_rready    (m_mem_rready),
    .m_mem_rlast     (m_mem_rlast),
    .qcfg            (cfg.qcfg),
    .quiesce         (cfg.quiesce),
    .resume_q        (cfg.resume),
    .queue_reset     (cfg.queue_reset),
    .head            (status.head),
    .busy            (status.busy),
    .quiesced        (status.quiesced),
    .complete_event  (status.complete_event),
    .gather_id_error (status.gather_id_error),
    .mem_id_error    (status.mem_id_error),
    .job_valid       (job.valid),
    .job_bad_valid   (job.bad_valid),
    .job_qid         (job.qid),
    .job_slot        (job.slot),
    .job_fields      (job.fields),
    .done_valid      (record.done_valid),
    .done_queue      (record.done_queue),
    .done_job        (record.done_job),
    .done_fault      (record.done_fault),
    .req_push        (req.push),
    .req_take        (req.take),
    .req_drop        (req.drop),
    .grant_valid     (grant.valid),
    .grant_ready     (grant.ready),
    .grant_info      (grant.info),
    .burst_valid     (burst.valid),
    .burst_tag       (burst.tag),
    .burst_entry     (burst.entry),
    .free_beat_valid (free.beat_valid),
    .free_beat_queue (free.beat_queue),
    .free_slot_valid (free.slot_valid),
    .free_tag_valid  (free.tag_valid),
    .csr_ar_valid    (csr_rd.ar_valid),
    .csr_ar_ready    (csr_rd.ar_ready),
    .csr_ar_addr     (csr_rd.ar_addr),
    .csr_ar_tag      (csr_rd.ar_tag),
    .csr_ar_queue    (csr_rd.ar_queue),
    .csr_ar_job      (csr_rd.ar_job),
    .csr_r_valid     (csr_rd.r_valid),
    .csr_r_data      (csr_rd.r_data),
    .csr_r_tag       (csr_rd.r_tag),
    .final_valid     (final_vec.valid),
    .final_ready     (final_vec.ready),
    .final_info      (final_vec.info),
    .empty_valid     (empty.valid),
    .empty_ready     (empty.ready),
    .empty_meta      (empty.meta),
    .fault_valid     (fault.valid),
    .fault_info      (fault.info),
    .abort_jobs      (abort.jobs),
    .abort_release   (abort.release_q),
    .abort_state     (abort.state)
);
