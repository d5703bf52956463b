// Hingham-SpMM descriptor fetch

module hgm_desc_fetch
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16
) (
    input logic clk,
    input logic rst_n,

    hgm_cfg_if.fetch        cfg,
    hgm_status_if.fetch_src status,
    hgm_mem_rd_if.client    mem_rd,
    hgm_job_if.src          job,
    hgm_fault_if.src        fault,
    hgm_abort_if.fetch      abort,
    hgm_record_if.watch     record
);

  localparam int ENTRIES = 4;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int IN_FLIGHT_W = 2;
  localparam int DESC_ALIGN_BITS = 6;

  // Descriptor control word
  localparam int CTRL_MODE_LSB = 0;
  localparam int CTRL_WEIGHTED = 2;
  localparam int CTRL_OUT_BF16 = 3;
  localparam int CTRL_WINDOW_LSB = 4;
  localparam int CTRL_TAG_LSB = 16;

  typedef logic [QUEUE_INDEX_W-1:0] qindex_t;

  // Ring state per queue
  logic [DESC_IDX_W-1:0] head[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] fetch_index[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] slot_used[NUM_QUEUES];
  logic [IN_FLIGHT_W-1:0] in_flight[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] drop_sticky;
  logic [NUM_QUEUES-1:0] fault_pending;
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] was_faulted;
  logic quiesced;

  // Landing entries, one per outstanding descriptor read
  logic [ENTRIES-1:0] entry_used;
  qindex_t entry_qid[ENTRIES];
  logic [JSLOT_W-1:0] entry_slot[ENTRIES];
  logic [DESC_IDX_W-1:0] entry_index[ENTRIES];
  logic [ENTRIES-1:0] entry_second;
  logic [ENTRIES-1:0] entry_landed;
  logic [ENTRIES-1:0] entry_error;
  logic [31:0] entry_control[ENTRIES];
  logic [ROW_W-1:0] entry_rows[ENTRIES];
  logic [ADDR_W-1:0] entry_rowptr[ENTRIES];
  logic [ADDR_W-1:0] entry_col[ENTRIES];
  logic [ADDR_W-1:0] entry_val[ENTRIES];
  logic [ADDR_W-1:0] entry_out[ENTRIES];
  logic [31:0] entry_out_stride[ENTRIES];
  logic [ENTRIES-1:0] entry_reserved;

  // Register the eligibility
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        eligible[q] <= abort.state[q] == QSTATE_ACTIVE && cfg.enable[q]
            && abort.jobs[q] == '0 && !abort.flush[q] && !cfg.quiesce
            && fetch_index[q] != cfg.tail[q] && !(&slot_used[q])
            && !drop_sticky[q] && !fault_pending[q];
      end
    end
  end

  // Pick a queue round robin
  logic pick_valid;
  qindex_t pick_queue;
  logic [JSLOT_W-1:0] pick_slot;
  logic [DESC_IDX_W-1:0] pick_index;
  logic [ENTRY_W-1:0] pick_entry;
  logic prep_valid;
  qindex_t last_queue;

  logic pick_looked;
  logic pick_fire;
  qindex_t pick_choice;
  logic [ENTRY_W-1:0] free_entry;
  logic entry_free;
  logic [JSLOT_W-1:0] free_slot;
  logic [NUM_QUEUES-1:0] above_last;
  logic [NUM_QUEUES-1:0] can_pick;

  // The registered eligibility is a cycle old, so a queue that was stopped by a
  // fault, an abort or software in the last cycle is masked again here
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_can_pick
    assign can_pick[q] = eligible[q] && abort.state[q] == QSTATE_ACTIVE && cfg.enable[q]
        && abort.jobs[q] == '0 && !abort.flush[q] && !fault_pending[q] && !drop_sticky[q];
  end

  always_comb begin
    above_last = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      above_last[q] = can_pick[q] && qindex_t'(q) > last_queue;
    end
    pick_choice = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (can_pick[q]) begin
        pick_choice = qindex_t'(q);
      end
    end
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (above_last[q]) begin
        pick_choice = qindex_t'(q);
      end
    end
  end

  always_comb begin
    entry_free = 1'b0;
    free_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_used[e]) begin
        entry_free = 1'b1;
        free_entry = ENTRY_W'(e);
      end
    end
  end

  // Prefer a free job slot without a fence, so that a job waits only when every
  // free slot still has records in the return buffer
  always_comb begin
    free_slot = '0;
    for (int slot = JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_used[pick_choice][slot]) begin
        free_slot = JSLOT_W'(slot);
      end
    end
    for (int slot = JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_used[pick_choice][slot] && !abort.fence[pick_choice][slot]) begin
        free_slot = JSLOT_W'(slot);
      end
    end
  end

  // Picks are at least two cycles apart, so slots, ring indices and entries
  // seen by the eligibility are never stale. A pick waits one cycle for its ring
  // lookup and can be replaced in the cycle it moves on
  assign pick_fire = (!pick_valid || (pick_looked && !prep_valid)) && |can_pick && entry_free
      && !cfg.quiesce;

  // Look up the ring, mask the slot, then add the base. The lookup answers a
  // cycle after its select
  logic [ADDR_W-1:DESC_ALIGN_BITS] prep_base;
  logic [DESC_IDX_W-1:0] prep_offset;
  qindex_t prep_queue;
  logic [JSLOT_W-1:0] prep_slot;
  logic [ENTRY_W-1:0] prep_entry;
  logic prep_load;
  logic ar_load;
  logic [DESC_IDX_W-1:0] ring_mask;

  assign cfg.ring_queue = pick_queue;
  assign ar_load = prep_valid && (!mem_rd.ar_valid || mem_rd.ar_ready);
  assign prep_load = pick_valid && pick_looked && (!prep_valid || ar_load);
  assign ring_mask = DESC_IDX_W'((17'd1 << cfg.ring_log) - 17'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_looked <= 1'b0;
      prep_valid <= 1'b0;
      mem_rd.ar_valid <= 1'b0;
      last_queue <= '0;
    end else begin
      if (pick_fire) begin
        pick_valid  <= 1'b1;
        pick_looked <= 1'b0;
        last_queue  <= pick_choice;
      end else if (prep_load) begin
        pick_valid  <= 1'b0;
        pick_looked <= 1'b0;
      end else begin
        pick_looked <= pick_valid;
      end
      if (prep_load) begin
        prep_valid <= 1'b1;
      end else if (ar_load) begin
        prep_valid <= 1'b0;
      end
      if (ar_load) begin
        mem_rd.ar_valid <= 1'b1;
      end else if (mem_rd.ar_ready) begin
        mem_rd.ar_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      pick_queue <= pick_choice;
      pick_slot  <= free_slot;
      pick_index <= fetch_index[pick_choice];
      pick_entry <= free_entry;
    end
    if (prep_load) begin
      prep_base   <= cfg.ring_base;
      prep_offset <= pick_index & ring_mask;
      prep_queue  <= pick_queue;
      prep_slot   <= pick_slot;
      prep_entry  <= pick_entry;
    end
    if (ar_load) begin
      mem_rd.ar_addr <= {prep_base + (ADDR_W - DESC_ALIGN_BITS)'(prep_offset), DESC_ALIGN_BITS'(0)};
      mem_rd.ar_tag <= MEM_TAG_W'(prep_entry);
      mem_rd.ar_queue <= QUEUE_W'(prep_queue);
      mem_rd.ar_job <= prep_slot;
    end
  end

  assign mem_rd.ar_len = 8'(DESC_BEATS - 1);

  // Land the two beats of each descriptor
  logic land_valid;
  logic [ENTRY_W-1:0] land_entry;
  logic land_done;

  assign land_entry = ENTRY_W'(mem_rd.r_tag);
  assign land_valid = mem_rd.r_valid && entry_used[land_entry] && !entry_landed[land_entry];
  assign land_done  = land_valid && (entry_second[land_entry] || mem_rd.r_last);

  // Register the fence of each entry's job slot. A landed descriptor waits here
  // while its slot is fenced, and the next descriptor of its queue waits behind it
  logic [ENTRIES-1:0] entry_fenced;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_fenced[e] <= abort.fence[entry_qid[e]][entry_slot[e]];
    end
  end

  // Start checks in fetch order within each queue, because reads return in any order
  logic [ENTRIES-1:0] entry_started;
  logic [ENTRIES-1:0] entry_waits;
  logic [ENTRY_W-1:0] entry_older[ENTRIES];
  logic start_valid;
  logic [ENTRY_W-1:0] start_entry;
  logic pick_waits;
  logic [ENTRY_W-1:0] pick_older;

  always_comb begin
    start_valid = 1'b0;
    start_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (entry_used[e] && entry_landed[e] && !entry_started[e] && !entry_waits[e]
          && !entry_fenced[e]) begin
        start_valid = 1'b1;
        start_entry = ENTRY_W'(e);
      end
    end
  end

  always_comb begin
    pick_waits = 1'b0;
    pick_older = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_used[e] && !entry_started[e] && entry_qid[e] == pick_choice
          && !(start_valid && start_entry == ENTRY_W'(e))) begin
        pick_waits = 1'b1;
        pick_older = ENTRY_W'(e);
      end
    end
  end

  // Land, start and retire entries
  logic final_valid;
  logic [ENTRY_W-1:0] final_entry;
  qindex_t final_queue;
  logic [JSLOT_W-1:0] final_slot;
  logic final_drop;
  logic final_dispatch;
  logic final_fault;
  fault_e final_code;

  assign final_queue = qindex_t'(entry_qid[final_entry]);
  assign final_slot  = entry_slot[final_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_used    <= '0;
      entry_second  <= '0;
      entry_landed  <= '0;
      entry_error   <= '0;
      entry_started <= '0;
      entry_waits   <= '0;
    end else begin
      if (start_valid) begin
        entry_started[start_entry] <= 1'b1;
        for (int e = 0; e < ENTRIES; e++) begin
          if (entry_older[e] == start_entry) begin
            entry_waits[e] <= 1'b0;
          end
        end
      end
      if (pick_fire) begin
        entry_used[free_entry]    <= 1'b1;
        entry_second[free_entry]  <= 1'b0;
        entry_landed[free_entry]  <= 1'b0;
        entry_error[free_entry]   <= 1'b0;
        entry_started[free_entry] <= 1'b0;
        entry_waits[free_entry]   <= pick_waits;
      end
      if (land_valid) begin
        entry_second[land_entry] <= 1'b1;
        entry_landed[land_entry] <= land_done;

        // A burst that ends early or runs long counts as a read error
        if (mem_rd.r_resp != RESP_OKAY || mem_rd.r_last != entry_second[land_entry]) begin
          entry_error[land_entry] <= 1'b1;
        end
      end
      if (final_valid) begin
        entry_used[final_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      entry_qid[free_entry]   <= pick_choice;
      entry_slot[free_entry]  <= free_slot;
      entry_index[free_entry] <= fetch_index[pick_choice];
      entry_older[free_entry] <= pick_older;
    end
    if (land_valid && !entry_second[land_entry]) begin
      entry_control[land_entry] <= mem_rd.r_data[31:0];
      entry_rows[land_entry] <= mem_rd.r_data[63:32];
      entry_rowptr[land_entry] <= mem_rd.r_data[127:64];
      entry_col[land_entry] <= mem_rd.r_data[191:128];
      entry_val[land_entry] <= mem_rd.r_data[255:192];
    end
    if (land_valid && entry_second[land_entry]) begin
      entry_out[land_entry] <= mem_rd.r_data[63:0];
      entry_out_stride[land_entry] <= mem_rd.r_data[95:64];
      entry_reserved[land_entry] <= |mem_rd.r_data[255:96];
    end
  end

  // Check fields and size the job
  fault_e check_code;
  window_t check_window;
  logic [SLICE_W-1:0] check_last_slice;
  logic [BEATS_W-1:0] check_max_beats;
  logic [ACC_CLASS_W-1:0] check_acc_class;

  hgm_desc_check #(
      .NUM_QUEUES(NUM_QUEUES),
      .ENTRIES   (ENTRIES)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_entry     (start_entry),
      .entry_qid       (entry_qid),
      .entry_control   (entry_control),
      .entry_rows      (entry_rows),
      .entry_rowptr    (entry_rowptr),
      .entry_col       (entry_col),
      .entry_val       (entry_val),
      .entry_out       (entry_out),
      .entry_out_stride(entry_out_stride),
      .entry_reserved  (entry_reserved),
      .format_queue    (cfg.format_queue),
      .format_window   (cfg.format_window),
      .format_dim      (cfg.format_dim),
      .format_fmt      (cfg.format_fmt),
      .format_valid    (cfg.format_valid),
      .cap_queue       (cfg.cap_queue),
      .cap_beats       (cfg.cap_beats),
      .cap_slots       (cfg.cap_slots),
      .cap_acc         (cfg.cap_acc),
      .cap_chunks      (cfg.cap_chunks),
      .dispatch_queue  (cfg.dispatch_queue),
      .dispatch_window (cfg.dispatch_window),
      .dispatch_setting(cfg.dispatch_setting),
      .check_valid     (final_valid),
      .check_entry     (final_entry),
      .check_code      (check_code),
      .check_window    (check_window),
      .check_last_slice(check_last_slice),
      .check_max_beats (check_max_beats),
      .check_acc_class (check_acc_class)
  );

  // A read error outranks every field check
  assign final_code = entry_error[final_entry] ? FAULT_DESC_READ : check_code;

  // A descriptor that lands after an abort, a fault or a reset of its queue is dropped
  // and fetched again later. So is one whose slot was fenced after its check started,
  // which the return buffer never does to a free slot. The younger descriptor then
  // follows it through drop_sticky. Fetch counted the descriptor, so a queue that was
  // only paused by ENABLE or QUIESCE still runs it
  logic [NUM_QUEUES-1:0] queue_stopped;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_stopped
    assign queue_stopped[q] = abort.state[q] == QSTATE_ABORTING
        || abort.state[q] == QSTATE_FAULTED || abort.state[q] == QSTATE_RESETTING;
  end

  assign final_drop = final_valid && (queue_stopped[final_queue]
      || abort.jobs[final_queue] != '0 || abort.flush[final_queue]
      || fault_pending[final_queue] || drop_sticky[final_queue]
      || abort.fence[final_queue][final_slot]);
  assign final_dispatch = final_valid && !final_drop && final_code == FAULT_NONE;
  assign final_fault = final_valid && !final_drop && final_code != FAULT_NONE;

  // Register the outcome, because the drop decision reads the abort inputs. The
  // entry is freed at the decision but is not written again before the next edge,
  // so the job fields are still read from it
  logic out_dispatch;
  logic out_fault;
  logic [ENTRY_W-1:0] out_entry;
  qindex_t out_queue;
  logic [JSLOT_W-1:0] out_slot;
  fault_e out_code;
  window_t out_window;
  logic [SLICE_W-1:0] out_last_slice;
  logic [BEATS_W-1:0] out_max_beats;
  logic [ACC_CLASS_W-1:0] out_acc_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_dispatch <= 1'b0;
      out_fault <= 1'b0;
    end else begin
      out_dispatch <= final_dispatch;
      out_fault <= final_fault;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid) begin
      out_entry <= final_entry;
      out_queue <= final_queue;
      out_slot <= final_slot;
      out_code <= final_code;
      out_window <= check_window;
      out_last_slice <= check_last_slice;
      out_max_beats <= check_max_beats;
      out_acc_class <= check_acc_class;
    end
  end

  // Broadcast the job or report the fault. A descriptor that could not be read has no
  // job tag, so its record carries 0
  logic [31:0] out_control;

  assign out_control = entry_control[out_entry];
  assign job.valid = out_dispatch;
  assign job.bad_valid = out_fault;
  assign job.qid = QUEUE_W'(out_queue);
  assign job.slot = out_slot;
  assign job.fields = '{
          desc_index: entry_index[out_entry],
          job_tag: entry_error[out_entry] ? '0 : out_control[CTRL_TAG_LSB+:JOB_TAG_W],
          mode: mode_e'(out_control[CTRL_MODE_LSB+:2]),
          weighted: out_control[CTRL_WEIGHTED],
          out_fmt: out_fmt_e'(out_control[CTRL_OUT_BF16]),
          window_index: out_control[CTRL_WINDOW_LSB+:WINDOW_W],
          window: out_window,
          rows: entry_rows[out_entry],
          rowptr_addr: entry_rowptr[out_entry],
          col_addr: entry_col[out_entry],
          val_addr: entry_val[out_entry],
          out_addr: entry_out[out_entry],
          out_stride: entry_out_stride[out_entry],
          last_slice: out_last_slice,
          max_beats: out_max_beats,
          max_acc_class: out_acc_class
      };

  assign fault.valid[FSRC_DESC] = out_fault;
  assign fault.info[FSRC_DESC] = '{
          qid: QUEUE_W'(out_queue),
          job: out_slot,
          code: out_code,
          row: '0,
          nnz: '0
      };

  // Update ring indices, job slots and reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head[q] <= '0;
        fetch_index[q] <= '0;
        slot_used[q] <= '0;
        in_flight[q] <= '0;
      end
      drop_sticky   <= '0;
      fault_pending <= '0;
      was_faulted   <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic picked;
        logic finished;
        logic dropped;
        logic flushed;
        logic resumed;
        logic [IN_FLIGHT_W-1:0] flight_next;
        logic [JOB_SLOTS-1:0] slots_next;

        picked   = pick_fire && pick_choice == qindex_t'(q);
        finished = final_valid && final_queue == qindex_t'(q);
        dropped  = final_drop && final_queue == qindex_t'(q);
        flushed  = abort.release_q[q] && abort.flush[q];
        resumed  = was_faulted[q] && abort.state[q] == QSTATE_ACTIVE;

        // Move the fetch index
        if (flushed) begin
          fetch_index[q] <= '0;
        end else if (resumed) begin
          fetch_index[q] <= head[q];
        end else begin
          fetch_index[q] <= fetch_index[q] + DESC_IDX_W'(picked) - DESC_IDX_W'(dropped);
        end

        // Advance head
        if (flushed) begin
          head[q] <= '0;
        end else if (record.done_valid && record.done_queue == QUEUE_W'(q)) begin
          head[q] <= head[q] + 1'b1;
        end

        // Free slots before taking one, so a pick of a freed slot wins
        slots_next = slot_used[q];
        if (record.done_valid && record.done_queue == QUEUE_W'(q)) begin
          slots_next[record.done_job] = 1'b0;
        end
        if (abort.release_q[q]) begin
          slots_next = slots_next & ~abort.jobs[q];
        end
        if (flushed) begin
          slots_next = '0;
        end
        if (dropped) begin
          slots_next[final_slot] = 1'b0;
        end
        if (picked) begin
          slots_next[free_slot] = 1'b1;
        end
        slot_used[q] <= slots_next;

        flight_next = in_flight[q] + IN_FLIGHT_W'(picked) - IN_FLIGHT_W'(finished);
        in_flight[q]   <= flight_next;
        drop_sticky[q] <= (drop_sticky[q] || dropped) && flight_next != '0;

        // Hold a descriptor fault until the fault manager leaves ACTIVE or DISABLED
        if (final_fault && final_queue == qindex_t'(q)) begin
          fault_pending[q] <= 1'b1;
        end else if (queue_stopped[q]) begin
          fault_pending[q] <= 1'b0;
        end
        was_faulted[q] <= abort.state[q] == QSTATE_FAULTED;
      end
    end
  end

  // Report quiesced once no queue holds a job slot. The flag trails a clear of
  // QUIESCE by a cycle, and the register block masks it with its own QUIESCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesced <= 1'b0;
    end else begin
      quiesced <= cfg.quiesce && !pick_fire;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (slot_used[q] != '0) begin
          quiesced <= 1'b0;
        end
      end
    end
  end

  // Register the drain report. A descriptor is held from its pick until its
  // outcome has left the output register
  logic [NUM_QUEUES-1:0] drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= '1;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        drained[q] <= in_flight[q] == '0
            && !((out_dispatch || out_fault) && out_queue == qindex_t'(q));
      end
    end
  end

  // Drive status and drain
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_status
    assign status.head[q] = head[q];
    assign status.fetch[q] = fetch_index[q];
    assign status.busy[q] = slot_used[q] != '0;
    assign abort.drained[DRAIN_DESC][q] = drained[q];
  end
  assign status.quiesced = quiesced;

endmodule
