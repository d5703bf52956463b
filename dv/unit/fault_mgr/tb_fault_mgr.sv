// Fault manager testbench

module tb_fault_mgr;
  import hgm_pkg::*;

  localparam int NQ = 4;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL: fault_mgr watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  // Device under test

  hgm_cfg_if #(.NUM_QUEUES(NQ)) cfg ();
  hgm_status_if #(.NUM_QUEUES(NQ)) status ();
  hgm_job_if job ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NQ)) abort ();
  hgm_record_if record ();

  hgm_fault_mgr #(
      .NUM_QUEUES(NQ)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .job   (job.dst),
      .fault (fault.mgr),
      .abort (abort.mgr),
      .record(record.mgr),
      .status(status.fault_src)
  );

  // Configuration and dispatch

  logic [NQ-1:0] enable;
  logic [NQ-1:0] resume;
  logic [NQ-1:0] queue_reset;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      cfg.qcfg[q] = '0;
      cfg.qcfg[q].enable = enable[q];
    end
    cfg.quiesce = 1'b0;
    cfg.resume = resume;
    cfg.queue_reset = queue_reset;
    cfg.instance_id = 3'd0;
  end

  task automatic dispatch(int q, int slot, int desc_index, bit bad = 0);
    job_t fields;
    fields = '0;
    fields.desc_index = DESC_IDX_W'(desc_index);
    @(negedge clk);
    job.valid = !bad;
    job.bad_valid = bad;
    job.qid = QUEUE_W'(q);
    job.slot = JSLOT_W'(slot);
    job.fields = fields;
    @(negedge clk);
    job.valid = 1'b0;
    job.bad_valid = 1'b0;
  endtask

  // Raise several reports in one cycle
  task automatic raise(int source, int q, int slot, fault_e code, int row, int nnz);
    fault.valid[source] = 1'b1;
    fault.info[source] = '{
        qid: QUEUE_W'(q),
        job: JSLOT_W'(slot),
        code: code,
        row: ROW_W'(row),
        nnz: NNZ_W'(nnz)
    };
  endtask

  task automatic pulse_faults();
    @(negedge clk);
    for (int i = 0; i < FAULT_SRCS; i++) fault.valid[i] = 1'b0;
  endtask

  task automatic fault_now(int source, int q, int slot, fault_e code, int row, int nnz);
    @(negedge clk);
    raise(source, q, slot, code, row, nnz);
    pulse_faults();
  endtask

  // Drain reporters: each unit reports drained some cycles after the mask changes

  int drain_delay[DRAIN_UNITS][NQ];
  int drain_count[DRAIN_UNITS][NQ];
  bit drain_stuck[NQ];
  logic [JOB_SLOTS-1:0] last_jobs[NQ];
  logic [NQ-1:0] last_flush;

  always @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      automatic bit changed = (abort.jobs[q] != last_jobs[q]) || (abort.flush[q] != last_flush[q]);
      last_jobs[q]  <= abort.jobs[q];
      last_flush[q] <= abort.flush[q];
      for (int u = 0; u < DRAIN_UNITS; u++) begin
        if (changed) begin
          drain_count[u][q] <= $urandom_range(0, drain_delay[u][q]);
        end else if (drain_count[u][q] != 0) begin
          drain_count[u][q] <= drain_count[u][q] - 1;
        end
      end
    end
  end

  always_comb begin
    for (int u = 0; u < DRAIN_UNITS; u++) begin
      for (int q = 0; q < NQ; q++) begin
        // A unit that still holds work drops drained as soon as the mask changes
        abort.drained[u][q] = (abort.jobs[q] == '0 && !abort.flush[q])
                            || (drain_count[u][q] == 0 && last_jobs[q] == abort.jobs[q]
                                && !(drain_stuck[q] && u == DRAIN_RETURN));
      end
    end
  end

  // Arbiter role: holds a queue from its release pulse through a sweep of random length, and
  // while slots are left in the ring

  int sweep_length[NQ];
  int sweep_left[NQ];
  bit slots_left[NQ];
  int released_at[NQ];
  int holding_low_at[NQ];
  int reset_end_at[NQ];
  logic [NQ-1:0] holding_before;
  qstate_e state_before[NQ];

  always @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (!rst_n) begin
        sweep_left[q] <= 0;
        abort.holding[q] <= 1'b0;
      end else begin
        sweep_left[q] <= abort.release_q[q] ? sweep_length[q]
            : (sweep_left[q] != 0) ? sweep_left[q] - 1 : 0;
        abort.holding[q] <= abort.release_q[q] || sweep_left[q] != 0 || slots_left[q];
      end
      if (abort.release_q[q]) released_at[q] <= cycle;
      if (holding_before[q] && !abort.holding[q]) holding_low_at[q] <= cycle;
      if (state_before[q] == QSTATE_RESETTING && abort.state[q] != QSTATE_RESETTING) begin
        reset_end_at[q] <= cycle;
      end
      holding_before[q] <= abort.holding[q];
      state_before[q] <= abort.state[q];
    end
  end

  // Output writer role: takes records and answers with done

  record_t records_seen[NQ][$];
  int releases[NQ] = '{default: 0};
  int fault_events[NQ] = '{default: 0};
  int fault_dones[NQ] = '{default: 0};

  initial begin
    record.fault_ready = 1'b0;
    record.done_valid = 1'b0;
    record.done_queue = '0;
    record.done_job = '0;
    record.done_fault = 1'b0;
  end

  // One driver for done pulses, fed by the scenarios and the record writer
  typedef struct {
    int q;
    int slot;
    bit fault_flag;
  } done_t;
  done_t done_requests[$];

  task automatic done(int q, int slot, bit fault_flag);
    done_t request;
    request.q = q;
    request.slot = slot;
    request.fault_flag = fault_flag;
    done_requests.push_back(request);
    while (done_requests.size() != 0) @(posedge clk);
  endtask

  task automatic done_driver();
    forever begin
      @(negedge clk);
      record.done_valid = 1'b0;
      if (done_requests.size() != 0) begin
        done_t request = done_requests.pop_front();
        record.done_valid = 1'b1;
        record.done_queue = QUEUE_W'(request.q);
        record.done_job   = JSLOT_W'(request.slot);
        record.done_fault = request.fault_flag;
      end
    end
  endtask

  task automatic record_writer();
    forever begin
      @(negedge clk);
      record.fault_ready = rst_n && ($urandom_range(0, 2) == 0);
      @(posedge clk);
      if (record.fault_valid && record.fault_ready) begin
        automatic record_t taken = record.fault_record;
        records_seen[taken.qid].push_back(taken);
        $display("tb: record request queue %0d slot %0d code %h", taken.qid, taken.job, taken.code);
        fork
          begin
            done_t request;
            repeat ($urandom_range(5, 40)) @(posedge clk);
            request.q = int'(taken.qid);
            request.slot = int'(taken.job);
            request.fault_flag = 1'b1;
            done_requests.push_back(request);
          end
        join_none
      end
    end
  endtask

  always @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (rst_n && abort.release_q[q]) releases[q]++;
      if (rst_n && status.fault_event[q]) fault_events[q]++;
    end
    if (rst_n && record.done_valid && record.done_fault) fault_dones[record.done_queue]++;
  end

  // Checks

  task automatic expect_state(int q, qstate_e value, string what);
    if (abort.state[q] != value) begin
      fail($sformatf(
           "%s: queue %0d state %s, expected %s", what, q, abort.state[q].name(), value.name()));
    end
  endtask

  task automatic wait_state(int q, qstate_e value, int limit, string what);
    int start = cycle;
    while (abort.state[q] != value) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: queue %0d never reached %s (state %s)",
             what,
             q,
             value.name(),
             abort.state[q].name()
             ));
        return;
      end
    end
  endtask

  task automatic expect_jobs(int q, logic [1:0] mask, string what);
    if (abort.jobs[q] !== mask) begin
      fail($sformatf("%s: queue %0d aborted jobs %b, expected %b", what, q, abort.jobs[q], mask));
    end
  endtask

  task automatic expect_record(int q, int slot, fault_e code, int row, int nnz, int desc_index,
                               string what);
    record_t seen;
    if (records_seen[q].size() != 1) begin
      fail($sformatf(
           "%s: queue %0d saw %0d record requests, expected one", what, q, records_seen[q].size()));
      return;
    end
    seen = records_seen[q].pop_front();
    if (seen.job != JSLOT_W'(slot) || seen.code != code || seen.row != ROW_W'(row)
        || seen.nnz != NNZ_W'(nnz)) begin
      fail($sformatf(
           "%s: record slot %0d code %h row %0d nnz %0d, expected slot %0d code %h row %0d nnz %0d",
           what,
           seen.job,
           seen.code,
           seen.row,
           seen.nnz,
           slot,
           code,
           row,
           nnz
           ));
    end
    if (status.fault_record[q].code != code || status.fault_record[q].row != ROW_W'(row)
        || status.fault_record[q].job != JSLOT_W'(slot)) begin
      fail($sformatf("%s: status fault record %p", what, status.fault_record[q]));
    end
    if (status.fault_desc_index[q] != DESC_IDX_W'(desc_index)) begin
      fail($sformatf(
           "%s: fault descriptor index %0d, expected %0d",
           what,
           status.fault_desc_index[q],
           desc_index
           ));
    end
  endtask

  task automatic resume_queue(int q);
    @(negedge clk);
    resume[q] = 1'b1;
    @(negedge clk);
    resume[q] = 1'b0;
    repeat (2) @(posedge clk);
    expect_state(q, QSTATE_ACTIVE, "resume");
  endtask

  // Scenarios

  // Job n runs on while job n+1 aborts, and completes first
  task automatic fault_in_younger(int q);
    string what = "fault in job n+1 while job n drains";
    int events = fault_events[q];
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 10);
    dispatch(q, 1, 11);
    fault_now(FSRC_CSR, q, 1, FAULT_INDEX_RANGE, 3, 7);
    repeat (3) @(posedge clk);
    expect_state(q, QSTATE_ABORTING, what);
    expect_jobs(q, 2'b10, what);
    wait (releases[q] != 0);
    repeat (60) @(posedge clk);
    if (records_seen[q].size() != 0)
      fail({what, ": record requested release_count the older job completed"});
    done(q, 0, 1'b0);
    wait_state(q, QSTATE_FAULTED, 500, what);
    repeat (2) @(posedge clk);
    expect_record(q, 1, FAULT_INDEX_RANGE, 3, 7, 11, what);
    if (fault_events[q] != events + 1) fail({what, ": no fault event"});
    resume_queue(q);
  endtask

  // Job n faults while job n+1 issues, and both abort
  task automatic fault_in_older(int q);
    string what = "fault in job n while n+1 issues";
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 1, 20);
    dispatch(q, 0, 21);
    fault_now(FSRC_GATHER, q, 1, FAULT_ADDR_CHECK, 9, 0);
    repeat (3) @(posedge clk);
    expect_jobs(q, 2'b11, what);
    wait_state(q, QSTATE_FAULTED, 2000, what);
    expect_jobs(q, 2'b00, what);
    expect_record(q, 1, FAULT_ADDR_CHECK, 9, 0, 20, what);
    resume_queue(q);
  endtask

  // Several faults: first wins, an older job takes the record over
  task automatic several_faults(int q);
    string what = "several faults";
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 30);
    dispatch(q, 1, 31);
    drain_stuck[q] = 1;
    @(negedge clk);
    raise(FSRC_OUT, q, 1, FAULT_WRITE_RESP, 100, 0);
    raise(FSRC_RETURN, q, 1, FAULT_GATHER_SLVERR, 4, 0);
    raise(FSRC_CSR, 3, 0, FAULT_INDEX_RANGE, 1, 1);
    pulse_faults();
    repeat (10) @(posedge clk);
    expect_jobs(q, 2'b10, what);
    expect_state(3, QSTATE_ACTIVE, {what, " (fault of a job that is not live)"});
    fault_now(FSRC_DESC, q, 1, FAULT_DESC_MODE, 0, 0);
    fault_now(FSRC_CSR, q, 0, FAULT_ROWPTR_ORDER, 6, 2);
    repeat (3) @(posedge clk);
    expect_jobs(q, 2'b11, what);
    repeat (100) @(posedge clk);
    if (releases[q] != 0) fail({what, ": released while a unit still held work"});
    expect_jobs(q, 2'b11, what);
    drain_stuck[q] = 0;
    wait_state(q, QSTATE_FAULTED, 2000, what);
    expect_record(q, 0, FAULT_ROWPTR_ORDER, 6, 2, 30, what);
    resume_queue(q);
  endtask

  // The younger job has been released when the older one faults too
  task automatic older_fault_after_release(int q);
    string what = "older job faults after the younger was released";
    int release_count = releases[q];
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 40);
    dispatch(q, 1, 41);
    fault_now(FSRC_RETURN, q, 1, FAULT_GATHER_DECERR, 2, 0);
    wait (releases[q] == release_count + 1);
    repeat (20) @(posedge clk);
    expect_state(q, QSTATE_ABORTING, what);
    fault_now(FSRC_CSR, q, 0, FAULT_INDEX_RANGE, 5, 3);
    repeat (3) @(posedge clk);
    expect_jobs(q, 2'b11, what);
    wait_state(q, QSTATE_FAULTED, 2000, what);
    expect_record(q, 0, FAULT_INDEX_RANGE, 5, 3, 40, what);
    resume_queue(q);
  endtask

  // A bad descriptor takes a slot without a dispatch
  task automatic bad_descriptor(int q);
    string what = "bad descriptor";
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 50);
    dispatch(q, 1, 51, 1);
    fault_now(FSRC_DESC, q, 1, FAULT_DESC_WINDOW, 0, 0);
    repeat (3) @(posedge clk);
    expect_jobs(q, 2'b10, what);
    repeat (50) @(posedge clk);
    done(q, 0, 1'b0);
    wait_state(q, QSTATE_FAULTED, 2000, what);
    expect_record(q, 1, FAULT_DESC_WINDOW, 0, 0, 51, what);
    resume_queue(q);
  endtask

  // Queue reset with jobs running, and during an abort
  task automatic reset_queue(int q, bit during_abort);
    string what = during_abort ? "queue reset during an abort" : "queue reset";
    int release_count = releases[q];
    int events = fault_events[q];
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 60);
    dispatch(q, 1, 61);
    if (during_abort) begin
      drain_stuck[q] = 1;
      fault_now(FSRC_CSR, q, 0, FAULT_INDEX_RANGE, 1, 1);
      repeat (10) @(posedge clk);
    end
    pulse_reset(q);
    repeat (2) @(posedge clk);
    expect_state(q, QSTATE_RESETTING, what);
    expect_jobs(q, 2'b11, what);
    if (!abort.flush[q]) fail({what, ": flush not asserted"});
    drain_stuck[q] = 0;
    wait (releases[q] == release_count + 1);
    finish_reset(q, what);
    if (abort.flush[q]) fail({what, ": flush still asserted"});
    if (records_seen[q].size() != 0) fail({what, ": a record was requested"});
    if (fault_events[q] != events) fail({what, ": fault event"});
    rearm_queue(q, what);
  endtask

  // The reset ends in the second cycle after the arbiter lets go of the queue, never before
  task automatic finish_reset(int q, string what);
    int start = cycle;
    while (abort.state[q] == QSTATE_RESETTING || abort.holding[q]) begin
      @(posedge clk);
      if (cycle - start > 2000) begin
        fail($sformatf("%s: queue %0d still RESETTING", what, q));
        return;
      end
    end
    repeat (3) @(posedge clk);
    expect_state(q, QSTATE_DISABLED, what);
    if (reset_end_at[q] - released_at[q] <= sweep_length[q]) begin
      fail($sformatf("%s: reset ended %0d cycles after the release, within the sweep of %0d", what,
                     reset_end_at[q] - released_at[q], sweep_length[q]));
    end
    if (reset_end_at[q] - holding_low_at[q] > 1) begin
      fail($sformatf("%s: reset ended %0d cycles after the arbiter let go", what,
                     reset_end_at[q] - holding_low_at[q]));
    end
    $display("tb: %s ended %0d cycles after the release, sweep %0d", what,
             reset_end_at[q] - released_at[q], sweep_length[q]);
    sweep_length[q] = $urandom_range(0, 300);
  endtask

  // A reset waits for slots that are still in the ring after its sweep
  task automatic reset_with_slots(int q);
    string what = "queue reset with slots left in the ring";
    int release_count = releases[q];
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 95);
    slots_left[q] = 1;
    pulse_reset(q);
    wait (releases[q] == release_count + 1);
    repeat (sweep_length[q] + 100) @(posedge clk);
    expect_state(q, QSTATE_RESETTING, what);
    @(negedge clk);
    slots_left[q] = 0;
    finish_reset(q, what);
    rearm_queue(q, what);
  endtask

  task automatic rearm_queue(int q, string what);
    repeat (5) @(posedge clk);
    expect_state(q, QSTATE_DISABLED, {what, " (enable still set)"});
    @(negedge clk);
    enable[q] = 1'b0;
    repeat (2) @(negedge clk);
    enable[q] = 1'b1;
    repeat (3) @(posedge clk);
    expect_state(q, QSTATE_ACTIVE, {what, " (re-enabled)"});
  endtask

  task automatic pulse_reset(int q);
    @(negedge clk);
    queue_reset[q] = 1'b1;
    @(negedge clk);
    queue_reset[q] = 1'b0;
  endtask

  // Queue reset after the record has gone to the output writer. The record is written, so it
  // counts once and loads the fault registers, also when a job dispatched during the abort
  // still holds the queue in ABORTING after the record's write
  task automatic reset_after_record(int q, bit deferred);
    string what = deferred ? "queue reset after the record, with a later job draining"
                           : "queue reset with the record in flight";
    int release_count;
    int events = fault_events[q];
    int dones = fault_dones[q];
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 80);
    fault_now(FSRC_CSR, q, 0, FAULT_INDEX_RANGE, 4, 2);
    wait (records_seen[q].size() != 0);
    drain_stuck[q] = 1;
    if (deferred) begin
      dispatch(q, 1, 81);
      wait (fault_dones[q] == dones + 1);
      repeat (5) @(posedge clk);
      expect_state(q, QSTATE_ABORTING, what);
      expect_jobs(q, 2'b10, what);
      if (fault_events[q] != events) fail({what, ": fault event before the later job drained"});
    end
    release_count = releases[q];
    pulse_reset(q);
    repeat (2) @(posedge clk);
    expect_state(q, QSTATE_RESETTING, what);
    wait (fault_dones[q] == dones + 1);
    drain_stuck[q] = 0;
    wait (releases[q] == release_count + 1);
    finish_reset(q, what);
    if (fault_events[q] != events + 1) begin
      fail($sformatf("%s: %0d fault events for one record", what, fault_events[q] - events));
    end
    expect_record(q, 0, FAULT_INDEX_RANGE, 4, 2, 80, what);
    rearm_queue(q, what);
  endtask

  // Queue reset in the first cycle of the record request, with no other record offered
  task automatic reset_at_request(int q);
    string what = "queue reset as the record is requested";
    int release_count;
    int events = fault_events[q];
    $display("tb: %s, queue %0d", what, q);
    dispatch(q, 0, 90);
    fault_now(FSRC_RETURN, q, 0, FAULT_GATHER_SLVERR, 1, 0);
    do @(negedge clk); while (!(dut.want_record[q] && !dut.offer_valid));
    release_count = releases[q];
    queue_reset[q] = 1'b1;
    @(negedge clk);
    queue_reset[q] = 1'b0;
    wait (releases[q] == release_count + 1);
    finish_reset(q, what);
    if (records_seen[q].size() != 0) fail({what, ": a record was requested"});
    if (fault_events[q] != events) fail({what, ": fault event"});
    rearm_queue(q, what);
  endtask

  // Chip reset in mid-abort, then a fault in the first cycles after it
  task automatic reset_mid_abort(int cycles);
    $display("tb: reset of %0d cycles in mid-abort", cycles);
    dispatch(1, 0, 70);
    fault_now(FSRC_CSR, 1, 0, FAULT_INDEX_RANGE, 1, 1);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    for (int q = 0; q < NQ; q++) records_seen[q].delete();
    rst_n = 1'b1;
    @(posedge clk);
    for (int q = 0; q < NQ; q++) begin
      expect_state(q, QSTATE_DISABLED, "after reset");
      expect_jobs(q, 2'b00, "after reset");
    end
    repeat (2) @(posedge clk);
    fault_in_younger(3);
  endtask

  initial begin
    job.valid = 1'b0;
    job.bad_valid = 1'b0;
    job.qid = '0;
    job.slot = '0;
    job.fields = '0;
    for (int i = 0; i < FAULT_SRCS; i++) begin
      fault.valid[i] = 1'b0;
      fault.info[i]  = '0;
    end
    enable = '0;
    resume = '0;
    queue_reset = '0;
    for (int q = 0; q < NQ; q++) begin
      drain_stuck[q] = 0;
      slots_left[q] = 0;
      sweep_length[q] = (q == 2) ? 0 : 1 + 40 * q;
      for (int u = 0; u < DRAIN_UNITS; u++) drain_delay[u][q] = 5 + 7 * u;
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      record_writer();
      done_driver();
    join_none

    // Enable in the first cycle after reset
    enable = '1;
    repeat (2) @(posedge clk);
    for (int q = 0; q < NQ; q++) expect_state(q, QSTATE_ACTIVE, "enable");
    @(negedge clk);
    enable[2] = 1'b0;
    repeat (2) @(posedge clk);
    expect_state(2, QSTATE_DISABLED, "disable");
    @(negedge clk);
    enable[2] = 1'b1;

    // Two queues abort at once
    fork
      fault_in_younger(0);
      begin
        repeat (12) @(posedge clk);
        fault_in_older(1);
      end
    join
    several_faults(2);
    older_fault_after_release(0);
    bad_descriptor(1);
    reset_queue(2, 0);
    reset_queue(0, 1);
    reset_after_record(1, 0);
    reset_after_record(2, 1);
    reset_at_request(0);
    reset_with_slots(3);

    reset_mid_abort(3);
    reset_mid_abort(1);

    repeat (50) @(posedge clk);
    if (errors != 0) begin
      $display("FAIL: fault_mgr %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: fault_mgr");
    $finish;
  end

endmodule
