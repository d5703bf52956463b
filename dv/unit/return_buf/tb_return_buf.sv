// Return buffer unit testbench

module tb_return_buf;
  import hgm_pkg::*;

  localparam int NQ = 4;
  localparam int SLOTS = 64;
  localparam int TAGS = 16;
  localparam int NJOBS = NQ * JOB_SLOTS;
  localparam int SERIALS = 1024;
  localparam int BURSTS = 512;
  localparam int MAX_REQ_BEATS = 17;
  localparam int RANDOM_CYCLES = 60000;
  localparam int WATCHDOG = 4000;
  localparam int EVENT_LATE = 6;
  localparam int OFFERED_AFTER_ABORT = 3;
  localparam int HISTORY = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Connect the DUT
  logic arvalid;
  logic arready;
  logic [GATHER_ID_W-1:0] arid;
  logic rvalid;
  logic rready;
  logic [GATHER_ID_W-1:0] rid;
  logic [GATHER_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  hgm_burst_if burst ();
  hgm_beat_if beat ();
  hgm_free_if free ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NQ)) abort ();
  hgm_status_if #(.NUM_QUEUES(NQ)) status ();

  hgm_return_buf #(
      .NUM_QUEUES(NQ),
      .RB_SLOTS  (SLOTS),
      .NUM_TAGS  (TAGS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_gather_arvalid(arvalid),
      .m_gather_arready(arready),
      .m_gather_arid   (arid),
      .m_gather_rvalid (rvalid),
      .m_gather_rready (rready),
      .m_gather_rid    (rid),
      .m_gather_rdata  (rdata),
      .m_gather_rresp  (rresp),
      .m_gather_rlast  (rlast),
      .burst           (burst.ret),
      .beat            (beat.src),
      .free            (free.ret),
      .fault           (fault.src),
      .abort           (abort.ret),
      .status          (status.return_src)
  );

  // Model each ring slot by its serial in grant order
  int ser_burst[SERIALS];
  logic [BEATS_W-1:0] ser_index[SERIALS];
  bit ser_landed[SERIALS];
  int ser_land_cycle[SERIALS];
  bit ser_err[SERIALS];
  bit ser_decerr[SERIALS];
  int ser_free_cycle[SERIALS];
  logic [GATHER_DATA_W-1:0] ser_data[SERIALS];

  // Model each burst by its number in grant order
  int bu_first_serial[BURSTS];
  int bu_beats[BURSTS];
  int bu_queue[BURSTS];
  int bu_job[BURSTS];
  bit bu_first[BURSTS];
  bit bu_last[BURSTS];
  meta_t bu_meta[BURSTS];
  int bu_write_cycle[BURSTS];
  int bu_id[BURSTS];
  bit bu_stale[BURSTS];
  int bu_abort[BURSTS];
  bit bu_ar_done[BURSTS];
  int bu_ar_cycle[BURSTS];
  int bu_ready_cycle[BURSTS];
  int bu_mem_sent[BURSTS];
  int bu_error_beat[BURSTS];
  bit bu_scripted[BURSTS];

  // Model the ID table
  bit id_live[TAGS];
  int id_burst[TAGS];
  int id_left[TAGS];
  int id_next[TAGS];
  int id_armed_cycle[TAGS];
  bit id_dead[TAGS];
  int id_write_cycle[TAGS];
  int id_done_cycle[TAGS];
  int id_free_seen[TAGS];

  // Model the ID pool and arbiter counts
  int fresh_next;
  int pool[$];
  int tags_free;
  int next_serial;
  int free_serial;
  int match_serial;
  int burst_tail;
  int burst_head;
  int write_queue[$];
  int ar_queue[$];

  // Expect events by a deadline
  int exp_beat_queue[$];
  int exp_beat_due[$];
  int exp_tag[$];
  int exp_tag_due[$];
  int exp_id_error_due[$];
  fault_t exp_fault[$];
  int exp_fault_due[$];

  // Hold landed beats until the next abort is known
  int settle_serial[$];
  bit settle_dead[$];

  // Track aborts and fences per job slot
  bit abort_held[NQ][JOB_SLOTS];
  bit flush_held[NQ];
  bit abort_was[NJOBS];
  int abort_hold_cycles[NQ];
  int late_grants[NJOBS];
  int offered_after[NJOBS];
  bit drained_seen[NQ];
  bit applied_prev[NQ][JOB_SLOTS];
  bit issuing_prev[NQ];
  bit blocked[NJOBS];
  int sched_abort_cycle;
  int sched_abort_job;
  int ring_written[NJOBS];
  int ring_freed[NJOBS];
  int written_history[NJOBS][HISTORY];
  int freed_history[NJOBS][HISTORY];
  bit fence_low_history[NJOBS][HISTORY];

  // Steer the stimulus
  bit random_grants;
  bit random_returns;
  bit auto_release;
  bit fault_abort;
  bit flush_after_fault;
  int ready_mode;
  int ready_percent;
  int write_percent;
  int error_percent;
  int latency_max;
  bit ar_hold;
  int ar_percent;
  int cmd_burst[$];
  int cmd_cycle[$];
  int stray_unknown;
  int stray_on_write;
  int stray_before_ar;
  int stray_rearmed;
  int bad_last;
  int want_queue[$];
  int want_job[$];
  int want_beats[$];
  int want_bursts[$];
  int want_error[$];
  int written_now;
  int ar_now;
  bit hold_reset;
  bit in_reset;
  bit reset_sampled;

  // Count events
  int cycle;
  int quiet_cycles;
  int last_progress;
  int delivered;
  int dropped;
  int faults_seen;
  int id_errors_seen;
  int strays_landed;
  int last_mismatches;
  int aborts;
  int resets;
  int fence_waits;
  int reuses_at_once;
  int landed_count;

  function automatic logic [GATHER_DATA_W-1:0] make_data(int serial, int salt);
    logic [GATHER_DATA_W-1:0] data;
    data[31:0] = 32'(serial);
    for (int w = 1; w < GATHER_DATA_W / 32; w++) begin
      data[w*32+:32] = 32'(serial) * 32'h9e37_79b9 + 32'(w) * 32'h85eb_ca6b + 32'(salt);
    end
    return data;
  endfunction

  function automatic int job_of(int q, int j);
    return q * JOB_SLOTS + j;
  endfunction

  // Read the abort being driven
  function automatic bit aborted(int q, int j);
    return abort_held[q][j] || flush_held[q];
  endfunction

  // Read the abort the DUT saw last cycle
  function automatic bit applied(int q, int j);
    return abort.jobs[q][j] || abort.flush[q];
  endfunction

  function automatic bit any_abort();
    for (int q = 0; q < NQ; q++) begin
      if (flush_held[q] || abort_held[q][0] || abort_held[q][1]) return 1;
    end
    return 0;
  endfunction

  // Judge a slot's release
  // A beat must be dropped when its slot holds an error or its record went
  // stale before the beat could reach the head.
  function automatic bit must_drop(int serial);
    int s;
    int b;
    s = serial % SERIALS;
    b = ser_burst[s] % BURSTS;
    return ser_err[s] || bu_stale[b] || (bu_abort[b] >= 0 && bu_abort[b] <= ser_land_cycle[s] + 1);
  endfunction

  function automatic bit may_drop(int serial, int when);
    int s;
    int b;
    s = serial % SERIALS;
    b = ser_burst[s] % BURSTS;
    return ser_err[s] || bu_stale[b] || (bu_abort[b] >= 0 && bu_abort[b] < when);
  endfunction

  function automatic void fail(string reason);
    $display("FAIL: return_buf %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endfunction

  // Clear the model on reset
  // The ring restarts at slot 0, so the next serial is rounded up to a ring.
  task automatic clear_reference();
    fresh_next = 0;
    pool.delete();
    tags_free = TAGS;
    next_serial = (next_serial + SLOTS - 1) / SLOTS * SLOTS;
    free_serial = next_serial;
    match_serial = next_serial;
    burst_head = burst_tail;
    write_queue.delete();
    ar_queue.delete();
    exp_beat_queue.delete();
    exp_beat_due.delete();
    exp_tag.delete();
    exp_tag_due.delete();
    exp_id_error_due.delete();
    exp_fault.delete();
    exp_fault_due.delete();
    settle_serial.delete();
    settle_dead.delete();
    cmd_burst.delete();
    cmd_cycle.delete();
    want_queue.delete();
    want_job.delete();
    want_beats.delete();
    want_bursts.delete();
    want_error.delete();
    sched_abort_cycle = -1;
    for (int t = 0; t < TAGS; t++) begin
      id_live[t] = 0;
      id_armed_cycle[t] = -1;
      id_write_cycle[t] = -1;
      id_done_cycle[t] = -1;
      id_free_seen[t] = -1;
    end
    for (int q = 0; q < NQ; q++) begin
      flush_held[q]   = 0;
      drained_seen[q] = 0;
      for (int j = 0; j < JOB_SLOTS; j++) abort_held[q][j] = 0;
    end
    for (int k = 0; k < NJOBS; k++) begin
      abort_was[k] = 0;
      blocked[k] = 0;
      late_grants[k] = 0;
      offered_after[k] = 0;
      ring_written[k] = 0;
      ring_freed[k] = 0;
      for (int h = 0; h < HISTORY; h++) begin
        written_history[k][h] = 0;
        freed_history[k][h] = 0;
        fence_low_history[k][h] = 0;
      end
    end
  endtask

  // Grant and split a request
  function automatic int grant(int q, int j, int beats, int bursts, int error_beat);
    meta_t meta;
    int left;
    int first_burst;
    if (tags_free < bursts || next_serial - free_serial + beats > SLOTS
        || next_serial - match_serial + beats >= SERIALS - 64
        || burst_tail - burst_head + bursts >= BURSTS - 16) begin
      return -1;
    end
    meta = meta_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    meta.qid = QUEUE_W'(q);
    meta.job = JSLOT_W'(j);
    meta.beats = BEATS_W'(beats);
    left = beats;
    first_burst = burst_tail;
    for (int i = 0; i < bursts; i++) begin
      int size;
      int b;
      size = (i == bursts - 1) ? left : 1 + $urandom_range(0, left - (bursts - i));
      b = burst_tail % BURSTS;
      bu_first_serial[b] = next_serial;
      bu_beats[b] = size;
      bu_queue[b] = q;
      bu_job[b] = j;
      bu_first[b] = (i == 0);
      bu_last[b] = (i == bursts - 1);
      bu_meta[b] = meta;
      bu_write_cycle[b] = -1;
      bu_id[b] = -1;
      bu_stale[b] = 0;
      bu_abort[b] = -1;
      bu_ar_done[b] = 0;
      bu_mem_sent[b] = 0;
      bu_error_beat[b] = -1;
      bu_scripted[b] = 0;
      if (error_beat >= 0 && error_beat >= beats - left && error_beat < beats - left + size) begin
        bu_error_beat[b] = error_beat - (beats - left);
      end
      for (int k = 0; k < size; k++) begin
        int s;
        s = (next_serial + k) % SERIALS;
        ser_burst[s] = burst_tail;
        ser_index[s] = BEATS_W'(beats - left + k);
        ser_landed[s] = 0;
        ser_err[s] = 0;
        ser_free_cycle[s] = -1;
      end
      write_queue.push_back(burst_tail);
      next_serial += size;
      left -= size;
      burst_tail++;
    end
    tags_free -= bursts;
    return first_burst;
  endfunction

  function automatic int random_beats();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 45) return $urandom_range(1, 2);
    if (pick < 65) return $urandom_range(3, 4);
    if (pick < 90) return $urandom_range(5, 9);
    return $urandom_range(10, MAX_REQ_BEATS);
  endfunction

  // Check a released beat
  task automatic check_beat(int seen);
    int serial;
    int s;
    int b;
    int k;
    serial = int'(beat.data[31:0]);
    if (serial < match_serial || serial >= next_serial) begin
      fail($sformatf("beat with serial %0d outside [%0d,%0d)", serial, match_serial, next_serial));
    end
    while (match_serial < serial) begin
      if (!may_drop(match_serial, seen)) begin
        s = match_serial % SERIALS;
        b = ser_burst[s] % BURSTS;
        $display("return_buf: beat %0d of burst %0d, queue %0d job %0d, landed at %0d",
                 match_serial, ser_burst[s], bu_queue[b], bu_job[b], ser_land_cycle[s]);
        fail($sformatf("beat %0d missing, %0d released", match_serial, serial));
      end
      dropped++;
      match_serial++;
    end
    s = serial % SERIALS;
    b = ser_burst[s] % BURSTS;
    k = job_of(bu_queue[b], bu_job[b]);
    if (!ser_landed[s]) fail($sformatf("beat %0d released before it landed", serial));
    if (must_drop(serial)) fail($sformatf("beat %0d released although it must be dropped", serial));
    if (bu_abort[b] >= 0) begin
      if (ser_free_cycle[s] >= 0 && ser_free_cycle[s] - 1 >= bu_abort[b]) begin
        fail($sformatf("beat %0d released after its job's abort began", serial));
      end
      if (!applied(bu_queue[b], bu_job[b])) begin
        fail($sformatf("beat %0d of an aborted job released after the abort", serial));
      end
      if (drained_seen[bu_queue[b]]) fail($sformatf("beat %0d released after drained", serial));
      offered_after[k]++;
      if (offered_after[k] > OFFERED_AFTER_ABORT) begin
        fail($sformatf("%0d beats of an aborted job offered after the abort", offered_after[k]));
      end
    end
    if (beat.data != ser_data[s]) fail($sformatf("beat %0d data", serial));
    if (beat.info.meta != bu_meta[b]) fail($sformatf("beat %0d record", serial));
    if (beat.info.index != ser_index[s]) begin
      fail($sformatf("beat %0d index %0d, expected %0d", serial, beat.info.index, ser_index[s]));
    end
    if (beat.info.err) fail("released beat flagged as error");
    match_serial++;
    delivered++;
    last_progress = cycle;
  endtask

  // Skip freed slots that were dropped
  task automatic skip_dropped(int seen, bit quiet);
    while (match_serial < free_serial) begin
      if (must_drop(match_serial)) begin
        dropped++;
      end else if (quiet) begin
        if (!may_drop(match_serial, seen)) begin
          fail($sformatf("beat %0d freed and never released", match_serial));
        end
        dropped++;
      end else begin
        break;
      end
      match_serial++;
    end
  endtask

  task automatic check_slot_free(int seen);
    int s;
    int b;
    int k;
    s = free_serial % SERIALS;
    b = ser_burst[s] % BURSTS;
    k = job_of(bu_queue[b], bu_job[b]);
    if (free_serial >= next_serial) fail("slot freed that was never granted");
    if (!ser_landed[s] || ser_land_cycle[s] > seen - 3) begin
      fail($sformatf("slot of beat %0d freed before it landed", free_serial));
    end
    if (free.slot_queue != QUEUE_W'(bu_queue[b])) fail("slot freed with the wrong queue");
    ser_free_cycle[s] = seen;
    free_serial++;
    ring_freed[k]++;
    if (free_serial == bu_first_serial[burst_head%BURSTS] + bu_beats[burst_head%BURSTS]) begin
      burst_head++;
    end
    last_progress = cycle;
  endtask

  task automatic check_events(int seen);
    if (free.beat_valid != status.beat_event || free.beat_queue != status.beat_queue) begin
      fail("free and status beat events differ");
    end
    if (free.beat_valid) begin
      if (exp_beat_queue.size() == 0) fail("beat event without a landed beat");
      if (free.beat_queue != QUEUE_W'(exp_beat_queue[0])) fail("beat event queue");
      void'(exp_beat_queue.pop_front());
      void'(exp_beat_due.pop_front());
    end
    if (exp_beat_due.size() != 0 && exp_beat_due[0] < seen) fail("beat event missing");

    if (free.tag_valid) begin
      if (exp_tag.size() == 0) fail($sformatf("ID %0d freed unexpectedly", free.tag));
      if (free.tag != TAG_W'(exp_tag[0])) begin
        fail($sformatf("ID %0d freed, expected %0d", free.tag, exp_tag[0]));
      end
      void'(exp_tag.pop_front());
      void'(exp_tag_due.pop_front());
      pool.push_back(int'(free.tag));
      id_free_seen[free.tag] = seen;
      tags_free++;
    end
    if (exp_tag_due.size() != 0 && exp_tag_due[0] < seen) fail("ID free missing");

    if (status.gather_id_error) begin
      id_errors_seen++;
      if (exp_id_error_due.size() == 0) fail("unexpected ID error");
      void'(exp_id_error_due.pop_front());
    end
    if (exp_id_error_due.size() != 0 && exp_id_error_due[0] < seen) fail("ID error missing");

    if (fault.valid[FSRC_RETURN]) begin
      fault_t expected;
      faults_seen++;
      if (exp_fault.size() == 0) fail($sformatf("unexpected fault %p", fault.info[FSRC_RETURN]));
      expected = exp_fault.pop_front();
      void'(exp_fault_due.pop_front());
      if (fault.info[FSRC_RETURN] != expected) begin
        fail($sformatf("fault %p, expected %p", fault.info[FSRC_RETURN], expected));
      end
      if (fault_abort && !aborted(expected.qid, expected.job)) begin
        if (flush_after_fault) flush_held[expected.qid] = 1;
        else abort_held[expected.qid][expected.job] = 1;
        abort_hold_cycles[expected.qid] = 0;
        aborts++;
      end
    end
    if (exp_fault_due.size() != 0 && exp_fault_due[0] < seen) fail("fault missing");
  endtask

  // Check the drain report, which the buffer registers, against the abort
  // and the IDs of the cycle before
  task automatic check_drain(int seen);
    for (int q = 0; q < NQ; q++) begin
      bit held;
      held = applied_prev[q][0] || applied_prev[q][1];
      if (!held) begin
        if (!abort.drained[DRAIN_RETURN][q])
          fail($sformatf("queue %0d not drained without abort", q));
        continue;
      end
      if (!abort.drained[DRAIN_RETURN][q]) continue;
      for (int t = 0; t < TAGS; t++) begin
        int b;
        if (id_write_cycle[t] < 0 || id_write_cycle[t] > seen - 2) continue;
        b = id_burst[t] % BURSTS;
        if (bu_queue[b] != q || !applied_prev[q][bu_job[b]]) continue;
        if (id_live[t] || id_done_cycle[t] > seen - 3) begin
          fail($sformatf("queue %0d drained with ID %0d outstanding", q, t));
        end
      end
      drained_seen[q] = 1;
    end
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) applied_prev[q][j] = applied(q, j);
    end
  endtask

  // Check the fence against the ring
  task automatic check_fence(int seen);
    int now_slot;
    int old_slot;
    int low_slot;
    now_slot = seen % HISTORY;
    old_slot = (seen - 1) % HISTORY;
    low_slot = (seen - 2) % HISTORY;
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        int k;
        k = job_of(q, j);
        freed_history[k][now_slot] = ring_freed[k];
        fence_low_history[k][now_slot] = !abort.fence[q][j];
        if (abort.fence[q][j] && written_history[k][old_slot] <= freed_history[k][old_slot]) begin
          fail($sformatf("fence of queue %0d job %0d high with no slot in the ring", q, j));
        end
        if (seen >= 3 && fence_low_history[k][low_slot]
            && written_history[k][(seen-3)%HISTORY] != freed_history[k][now_slot]) begin
          fail($sformatf("fence of queue %0d job %0d low with slots in the ring", q, j));
        end
        if (blocked[k] && !abort.fence[q][j]) blocked[k] = 0;
      end
    end
  endtask

  task automatic check_outputs();
    int seen;
    seen = cycle - 1;
    if (free.slot_valid) check_slot_free(seen);
    if (beat.valid && beat.ready) check_beat(seen);
    skip_dropped(seen, 0);
    if (beat.valid || !beat.ready) begin
      quiet_cycles = 0;
    end else if (quiet_cycles < 8) begin
      quiet_cycles++;
    end else begin
      skip_dropped(seen, 1);
    end
    check_events(seen);
    check_drain(seen);
    check_fence(seen);
    if (!rready) fail("rready low out of reset");
  endtask

  // Settle faults of landed beats
  task automatic settle_landing();
    while (settle_serial.size() != 0) begin
      int s;
      int b;
      bit dead;
      s = settle_serial.pop_front() % SERIALS;
      dead = settle_dead.pop_front();
      b = ser_burst[s] % BURSTS;
      if (ser_err[s] && !dead && !aborted(bu_queue[b], bu_job[b])) begin
        exp_fault.push_back('{qid: QUEUE_W'(bu_queue[b]), job: JSLOT_W'(bu_job[b]),
                            code: ser_decerr[s] ? FAULT_GATHER_DECERR : FAULT_GATHER_SLVERR,
                            row: bu_meta[b].row, nnz: '0});
        exp_fault_due.push_back(cycle + EVENT_LATE);
      end
    end
  endtask

  // Mark stale records and dead IDs
  task automatic mark_aborts();
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        int k;
        k = job_of(q, j);
        if (aborted(q, j) && !abort_was[k]) begin
          offered_after[k] = 0;
          drained_seen[q]  = 0;
          for (int n = burst_head; n < burst_tail; n++) begin
            int b;
            b = n % BURSTS;
            if (bu_queue[b] == q && bu_job[b] == j && bu_write_cycle[b] >= 0 && bu_abort[b] < 0) begin
              bu_abort[b] = cycle;
            end
          end
        end
        abort_was[k] = aborted(q, j);
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      int b;
      b = id_burst[t] % BURSTS;
      if (id_live[t] && aborted(bu_queue[b], bu_job[b])) id_dead[t] = 1;
    end
  endtask

  // Release drained aborts
  // The job slot then takes no grant until its fence falls. The drain report
  // is registered, so it is read together with the issuer's state of the
  // cycle before, as the fault manager reads every unit's report.
  task automatic release_aborts();
    for (int q = 0; q < NQ; q++) begin
      bit issuing;
      bit issuing_before;
      issuing_before  = issuing_prev[q];
      issuing_prev[q] = 0;
      if (!(flush_held[q] || abort_held[q][0] || abort_held[q][1])) continue;
      abort_hold_cycles[q]++;
      issuing = 0;
      foreach (write_queue[i]) begin
        int b;
        b = write_queue[i] % BURSTS;
        if (bu_queue[b] == q && aborted(q, bu_job[b])) issuing = 1;
      end
      foreach (ar_queue[i]) begin
        int b;
        b = ar_queue[i] % BURSTS;
        if (bu_queue[b] == q && aborted(q, bu_job[b])) issuing = 1;
      end
      issuing_prev[q] = issuing;
      if (auto_release && abort.drained[DRAIN_RETURN][q] && !issuing && !issuing_before
          && late_grants[job_of(
              q, 0
          )] == 0 && late_grants[job_of(
              q, 1
          )] == 0 && abort_hold_cycles[q] > 3) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (aborted(q, j)) blocked[job_of(q, j)] = 1;
        end
        flush_held[q] = 0;
        abort_held[q][0] = 0;
        abort_held[q][1] = 0;
      end
    end
  endtask

  // Drive and land one R beat
  task automatic send_beat(int id, bit error, bit decerr, bit last, int salt);
    int serial;
    bit lands;
    lands = id < TAGS && id_live[id] && id_armed_cycle[id] >= 0 && id_armed_cycle[id] < cycle
        && id_left[id] > 0;
    rvalid <= 1'b1;
    rid <= GATHER_ID_W'(id);
    rresp <= error ? (decerr ? RESP_DECERR : RESP_SLVERR) : RESP_OKAY;
    rlast <= last;
    if (!lands) begin
      rdata <= '1;
      exp_id_error_due.push_back(cycle + EVENT_LATE);
      return;
    end
    serial = id_next[id];
    begin
      int s;
      int b;
      s = serial % SERIALS;
      b = id_burst[id] % BURSTS;
      ser_data[s] = make_data(serial, salt);
      ser_landed[s] = 1;
      ser_land_cycle[s] = cycle;
      ser_err[s] = error;
      ser_decerr[s] = decerr;
      rdata <= ser_data[s];
      exp_beat_queue.push_back(bu_queue[b]);
      exp_beat_due.push_back(cycle + EVENT_LATE);
      settle_serial.push_back(serial);
      settle_dead.push_back(id_dead[id]);
      landed_count++;
    end
    id_next[id]++;
    id_left[id]--;
    if (last != (id_left[id] == 0)) begin
      exp_id_error_due.push_back(cycle + EVENT_LATE);
      last_mismatches++;
    end
    if (id_left[id] == 0) begin
      id_live[id] = 0;
      id_armed_cycle[id] = -1;
      id_done_cycle[id] = cycle;
      exp_tag.push_back(id);
      exp_tag_due.push_back(cycle + EVENT_LATE);
    end
  endtask

  // Send a burst's next beat
  task automatic send_burst_beat(int n, int salt);
    int b;
    bit error;
    b = n % BURSTS;
    error = bu_mem_sent[b] == bu_error_beat[b];
    bu_mem_sent[b]++;
    send_beat(bu_id[b], error, error && bu_meta[b].row[0], bu_mem_sent[b] == bu_beats[b], salt);
  endtask

  function automatic bit can_send(int n);
    int b;
    b = n % BURSTS;
    return bu_ar_done[b] && bu_ar_cycle[b] < cycle && bu_mem_sent[b] < bu_beats[b];
  endfunction

  // Pick the next R beat
  task automatic drive_return();
    rvalid <= 1'b0;
    rlast  <= 1'b0;

    // Hit the ID being written
    if (stray_on_write > 0 && written_now >= 0) begin
      stray_on_write--;
      send_beat(written_now, 0, 0, 1, 0);
      return;
    end

    // Hit an ID not yet armed
    if (stray_before_ar > 0 && (ar_now >= 0 || ar_queue.size() != 0)) begin
      int b;
      b = (ar_now >= 0 ? ar_now : ar_queue[0]) % BURSTS;
      if (bu_write_cycle[b] < cycle) begin
        stray_before_ar--;
        send_beat(bu_id[b], 0, 0, 0, 0);
        return;
      end
    end

    // Hit an unknown ID
    if (stray_unknown > 0) begin
      int id;
      stray_unknown--;
      id = TAGS + $urandom_range(0, (1 << GATHER_ID_W) - TAGS - 1);
      if ($urandom_range(0, 1) == 1) begin
        for (int t = 0; t < TAGS; t++) begin
          if (!id_live[t]) id = t;
        end
      end
      send_beat(id, 0, 0, 1, 0);
      return;
    end

    // Add a beat to an armed ID
    if (stray_rearmed > 0) begin
      for (int n = burst_head; n < burst_tail; n++) begin
        int b;
        b = n % BURSTS;
        if (can_send(n) && bu_mem_sent[b] == 0 && id_burst[bu_id[b]] == n) begin
          stray_rearmed--;
          strays_landed++;
          send_beat(bu_id[b], 0, 0, bu_beats[b] == 1, 7);
          return;
        end
      end
    end

    // Send scripted beats
    if (cmd_burst.size() != 0 && cmd_cycle[0] <= cycle) begin
      if (!can_send(cmd_burst[0])) begin
        if (cmd_cycle[0] >= 0) fail("scripted beat not ready at its cycle");
        return;
      end
      send_burst_beat(cmd_burst.pop_front(), 0);
      void'(cmd_cycle.pop_front());
      return;
    end

    // Return beats across IDs
    if (random_returns && $urandom_range(0, 99) < 80 && burst_tail != burst_head) begin
      int span;
      int start;
      span  = burst_tail - burst_head;
      start = $urandom_range(0, span - 1);
      for (int i = 0; i < span; i++) begin
        int n;
        int b;
        n = burst_head + (start + i) % span;
        b = n % BURSTS;
        if (!bu_scripted[b] && can_send(n) && bu_ready_cycle[b] <= cycle) begin
          if (bad_last > 0 && $urandom_range(0, 3) == 0) begin
            bad_last--;
            bu_mem_sent[b]++;
            send_beat(bu_id[b], 0, 0, bu_mem_sent[b] != bu_beats[b], 0);
          end else begin
            send_burst_beat(n, 0);
          end
          return;
        end
      end
    end
  endtask

  // Write a burst entry
  task automatic drive_write();
    burst.valid <= 1'b0;
    written_now = -1;
    if (write_queue.size() != 0 && $urandom_range(0, 99) < write_percent) begin
      int n;
      int b;
      int id;
      int k;
      burst_t entry;
      n = write_queue.pop_front();
      b = n % BURSTS;
      if (fresh_next < TAGS) begin
        id = fresh_next;
        fresh_next++;
      end else begin
        if (pool.size() == 0) fail("ID pool empty at a burst write");
        id = pool.pop_front();
        if (id_free_seen[id] == cycle - 1) reuses_at_once++;
      end
      if (id_live[id]) fail($sformatf("pool handed out ID %0d while outstanding", id));
      entry.slot = SLOT_W'(bu_first_serial[b] % SLOTS);
      entry.beats = BURST_BEATS_W'(bu_beats[b]);
      entry.first_burst = bu_first[b];
      entry.last_burst = bu_last[b];
      entry.meta = bu_meta[b];
      burst.valid <= 1'b1;
      burst.tag   <= TAG_W'(id);
      burst.entry <= entry;
      bu_write_cycle[b] = cycle;
      bu_id[b] = id;
      bu_stale[b] = aborted(bu_queue[b], bu_job[b]);
      id_live[id] = 1;
      id_burst[id] = n;
      id_left[id] = bu_beats[b];
      id_next[id] = bu_first_serial[b];
      id_armed_cycle[id] = -1;
      id_dead[id] = aborted(bu_queue[b], bu_job[b]);
      id_write_cycle[id] = cycle;
      k = job_of(bu_queue[b], bu_job[b]);
      ring_written[k] += bu_beats[b];
      ar_queue.push_back(n);
      written_now = id;
    end
    for (int k = 0; k < NJOBS; k++) written_history[k][cycle%HISTORY] = ring_written[k];
  endtask

  // Drive the oldest AR
  task automatic drive_ar();
    bit ready;
    ready = !ar_hold && $urandom_range(0, 99) < ar_percent;
    arready <= ready;
    arvalid <= 1'b0;
    ar_now = -1;
    if (ar_queue.size() != 0 && bu_write_cycle[ar_queue[0]%BURSTS] < cycle) begin
      int b;
      b = ar_queue[0] % BURSTS;
      arvalid <= 1'b1;
      arid <= GATHER_ID_W'(bu_id[b]);
      if (ready) begin
        ar_now = ar_queue.pop_front();
        bu_ar_done[b] = 1;
        bu_ar_cycle[b] = cycle;
        bu_ready_cycle[b] = cycle + 1 + (($urandom_range(0, 9) == 0) ? $urandom_range(
                                         0, 8 * latency_max) : $urandom_range(0, latency_max));
        id_armed_cycle[bu_id[b]] = cycle;
      end
    end
  endtask

  function automatic bit may_grant(int q, int j);
    int k;
    k = job_of(q, j);
    if (blocked[k]) return 0;
    if (aborted(q, j)) return late_grants[k] > 0;
    return 1;
  endfunction

  // Grant directed, then random requests
  task automatic drive_grant();
    if (want_queue.size() != 0) begin
      int n;
      if (!may_grant(want_queue[0], want_job[0])) begin
        fence_waits++;
        return;
      end
      n = grant(want_queue[0], want_job[0], want_beats[0], want_bursts[0], want_error[0]);
      if (n < 0) return;
      if (aborted(want_queue[0], want_job[0])) late_grants[job_of(want_queue[0], want_job[0])]--;
      void'(want_queue.pop_front());
      void'(want_job.pop_front());
      void'(want_beats.pop_front());
      void'(want_bursts.pop_front());
      void'(want_error.pop_front());
      return;
    end
    if (random_grants && $urandom_range(0, 99) < 35) begin
      int q;
      int j;
      int beats;
      int error_beat;
      q = $urandom_range(0, NQ - 1);
      j = $urandom_range(0, JOB_SLOTS - 1);
      if (!may_grant(q, j)) return;
      beats = random_beats();
      error_beat = ($urandom_range(0, 99) < error_percent) ? $urandom_range(0, beats - 1) : -1;
      if (grant(q, j, beats, $urandom_range(1, beats < 4 ? beats : 4), error_beat) >= 0) begin
        if (aborted(q, j)) late_grants[job_of(q, j)]--;
      end
    end
  endtask

  task automatic drive_aborts();
    if (sched_abort_cycle == cycle) begin
      abort_held[sched_abort_job/JOB_SLOTS][sched_abort_job%JOB_SLOTS] = 1;
      abort_hold_cycles[sched_abort_job/JOB_SLOTS] = 0;
      aborts++;
    end
    if (random_grants && $urandom_range(0, 999) < 2) begin
      int q;
      int j;
      q = $urandom_range(0, NQ - 1);
      j = $urandom_range(0, JOB_SLOTS - 1);
      if (!aborted(q, j)) begin
        if ($urandom_range(0, 3) == 0) begin
          flush_held[q] = 1;
        end else begin
          abort_held[q][j] = 1;
        end
        abort_hold_cycles[q] = 0;
        late_grants[job_of(q, j)] = $urandom_range(0, 2);
        aborts++;
      end
    end
    for (int q = 0; q < NQ; q++) begin
      abort.flush[q] <= flush_held[q];
      for (int j = 0; j < JOB_SLOTS; j++) begin
        abort.jobs[q][j] <= abort_held[q][j];
      end
    end
  endtask

  task automatic drive_ready();
    case (ready_mode)
      0: beat.ready <= 1'b0;
      1: beat.ready <= 1'b1;
      default: beat.ready <= $urandom_range(0, 99) < ready_percent;
    endcase
  endtask

  // Check and drive each cycle
  // The testbench drives the reset itself, so that the first cycle out of
  // reset can carry a transfer.
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      check_outputs();
    end else begin
      if (rready) fail("rready high in reset");
      for (int q = 0; q < NQ; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) applied_prev[q][j] = 0;
      end
    end
    // The beat port is gated by a registered copy of rst_n, so it is checked
    // from the edge after rst_n is sampled low
    if (reset_sampled && beat.valid) fail("beat valid in reset");
    reset_sampled = !rst_n;
    if (hold_reset) begin
      if (!in_reset) clear_reference();
      in_reset = 1;
      rst_n <= 1'b0;
      burst.valid <= 1'b0;
      arvalid <= 1'b0;
      rvalid <= 1'b0;
      for (int q = 0; q < NQ; q++) begin
        abort.flush[q] <= 1'b0;
        for (int j = 0; j < JOB_SLOTS; j++) abort.jobs[q][j] <= 1'b0;
      end
      last_progress = cycle;
    end else begin
      in_reset = 0;
      rst_n <= 1'b1;
      release_aborts();
      drive_aborts();
      mark_aborts();
      settle_landing();
      drive_grant();
      drive_write();
      drive_ar();
      drive_return();
      drive_ready();
      if (cycle - last_progress > WATCHDOG) begin
        $display("return_buf: serials matched %0d, freed %0d, granted %0d, %0d bursts waiting",
                 match_serial, free_serial, next_serial, write_queue.size() + ar_queue.size());
        $display("return_buf: flush %b, drained %b, scripted beats %0d, directed grants %0d",
                 abort.flush, abort.drained[DRAIN_RETURN], cmd_burst.size(), want_queue.size());
        fail("watchdog, no progress");
      end
    end
  end

  // Wait on falling edges
  // The script acts on the falling edge, clear of the rising-edge work.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle();
    int start;
    start = cycle;
    while (burst_tail != burst_head || write_queue.size() != 0 || want_queue.size() != 0
           || cmd_burst.size() != 0 || match_serial != next_serial || exp_fault.size() != 0
           || exp_id_error_due.size() != 0 || exp_tag.size() != 0 || exp_beat_queue.size() != 0
           || beat.valid || any_abort()) begin
      @(negedge clk);
      if (cycle - start > 20 * WATCHDOG) fail("did not drain");
    end
  endtask

  // Reset, then access at once
  task automatic do_reset(int n);
    hold_reset = 1;
    wait_cycles(n);
    stray_unknown = 1;
    if (grant(0, 0, 1, 1, -1) < 0) fail("grant refused after reset");
    bu_scripted[(burst_tail-1)%BURSTS] = random_returns ? 1'b0 : 1'b1;
    hold_reset = 0;
    resets++;
  endtask

  task automatic want(int q, int j, int beats, int bursts, int error_beat);
    want_queue.push_back(q);
    want_job.push_back(j);
    want_beats.push_back(beats);
    want_bursts.push_back(bursts);
    want_error.push_back(error_beat);
  endtask

  // Grant a scripted request
  function automatic int expect_grant(int q, int j, int beats, int bursts, int error_beat);
    int n;
    n = grant(q, j, beats, bursts, error_beat);
    if (n < 0) fail("directed grant refused");
    for (int m = n; m < burst_tail; m++) bu_scripted[m%BURSTS] = 1;
    return n;
  endfunction

  task automatic send(int n, int at);
    cmd_burst.push_back(n);
    cmd_cycle.push_back(at);
  endtask

  task automatic send_all(int n);
    for (int i = 0; i < bu_beats[n%BURSTS]; i++) send(n, -1);
  endtask

  task automatic wait_ar(int n);
    int start;
    start = cycle;
    while (!bu_ar_done[n%BURSTS]) begin
      @(negedge clk);
      if (cycle - start > 100) fail("AR never accepted");
    end
  endtask

  // Fault behind a landed beat
  task automatic case_error_after_landing();
    int n0;
    int n1;
    $display("return_buf: directed case, error beat behind a landed beat");
    ready_mode = 0;
    fault_abort = 1;
    n0 = expect_grant(1, 0, 1, 1, -1);
    void'(expect_grant(1, 0, 1, 1, -1));
    void'(expect_grant(1, 0, 1, 1, -1));
    n1 = expect_grant(0, 0, 2, 1, 1);
    wait_ar(n1);
    for (int m = n0; m < n0 + 3; m++) send(m, -1);
    send(n1, -1);
    send(n1, -1);
    for (int i = 0; i < 100 && !abort_held[0][0]; i++) wait_cycles(1);
    if (!abort_held[0][0]) fail("fault did not abort queue 0");
    while (abort_held[0][0]) @(negedge clk);
    wait_cycles(5);
    ready_mode = 1;
    wait_idle();
    fault_abort = 0;
  endtask

  // Grant during a held abort
  task automatic case_late_grant();
    int n0;
    int n1;
    $display("return_buf: directed case, grant during a held abort");
    ready_mode = 1;
    abort_held[2][1] = 1;
    abort_hold_cycles[2] = 0;
    late_grants[job_of(2, 1)] = 1;
    wait_cycles(2);
    n0 = expect_grant(2, 1, 2, 1, -1);
    late_grants[job_of(2, 1)] = 0;
    n1 = expect_grant(3, 0, 2, 2, -1);
    wait_cycles(6);
    if (abort.drained[DRAIN_RETURN][2]) fail("drained before the late grant returned");
    send(n0, -1);
    send_all(n1);
    send_all(n1 + 1);
    send(n0, -1);
    wait_idle();
  endtask

  // Abort as the head unblocks
  task automatic case_abort_at_head(int offset);
    int n0;
    int n1;
    $display("return_buf: directed case, abort %0d cycles after the head unblocks", offset);
    ready_mode = 1;
    n0 = expect_grant(1, 0, 1, 1, -1);
    n1 = expect_grant(0, 1, 4, 1, -1);
    wait_ar(n1);
    for (int i = 0; i < 4; i++) send(n1, -1);
    wait_cycles(8);
    send(n0, -1);
    while (cmd_burst.size() != 0) @(negedge clk);
    wait_cycles(offset);
    abort_held[0][1] = 1;
    abort_hold_cycles[0] = 0;
    wait_idle();
  endtask

  // Abort with beats held downstream
  task automatic case_abort_in_fifo();
    int n0;
    $display("return_buf: directed case, abort with released beats held downstream");
    ready_mode = 0;
    n0 = expect_grant(3, 1, 3, 1, -1);
    wait_ar(n0);
    for (int i = 0; i < 3; i++) send(n0, -1);
    wait_cycles(10);
    abort_held[3][1] = 1;
    abort_hold_cycles[3] = 0;
    @(negedge clk);
    for (int i = 0; i < 50; i++) begin
      @(negedge clk);
      if (abort.drained[DRAIN_RETURN][3]) fail("drained while released beats are held");
    end
    ready_mode = 1;
    wait_idle();
  endtask

  // Time an abort against a landing
  task automatic case_abort_timing(int beats, int target, int offset, bit head_blocked);
    int n0;
    int n1;
    int at;
    $display("return_buf: directed case, %0d-beat burst, abort %0d cycles from beat %0d, head %s",
             beats, offset, target, head_blocked ? "blocked" : "free");
    ready_mode = 1;
    n0 = expect_grant(3, 0, 1, 1, -1);
    n1 = expect_grant(2, 1, beats, 1, -1);
    wait_ar(n1);
    wait_ar(n0);
    if (!head_blocked) send(n0, -1);
    at = cycle + 4;
    for (int i = 0; i < beats; i++) send(n1, i < target ? -1 : at + i - target);
    sched_abort_job   = job_of(2, 1);
    sched_abort_cycle = at + offset;
    while (cmd_burst.size() != 0 || cycle <= sched_abort_cycle) @(negedge clk);
    if (head_blocked) begin
      wait_cycles(4);
      send(n0, -1);
    end
    wait_idle();
  endtask

  // Abort before the AR
  task automatic case_abort_before_ar(int beats);
    int n0;
    $display("return_buf: directed case, abort between burst entry and AR, %0d beats", beats);
    ready_mode = 1;
    ar_hold = 1;
    n0 = expect_grant(1, 1, beats, 1, -1);
    while (write_queue.size() != 0 || !arvalid) @(negedge clk);
    abort_held[1][1] = 1;
    abort_hold_cycles[1] = 0;
    wait_cycles(6);
    if (abort.drained[DRAIN_RETURN][1]) fail("drained before the AR was accepted");
    ar_hold = 0;
    wait_ar(n0);
    for (int i = 0; i < beats; i++) send(n0, -1);
    wait_idle();
  endtask

  // Place errors and reuse IDs
  task automatic case_error_positions();
    $display("return_buf: directed case, error on first, middle and last beat, IDs reused at once");
    ready_mode = 2;
    ready_percent = 50;
    random_returns = 1;
    latency_max = 3;
    for (int i = 0; i < 3 * TAGS; i++)
      want(i % NQ, (i / NQ) % JOB_SLOTS, 3, 1, i % 4 == 3 ? -1 : i % 4);
    wait_idle();
    random_returns = 0;
  endtask

  // Hit an ID as it is written
  task automatic case_stray_on_write();
    int n0;
    $display("return_buf: directed case, stray beat in the cycle its ID is written");
    ready_mode = 1;
    for (int k = 0; k < 2 * TAGS; k++) begin
      stray_on_write = 1;
      n0 = expect_grant(k % NQ, 0, 2, 1, -1);
      while (stray_on_write != 0) @(negedge clk);
      wait_ar(n0);
      send(n0, -1);
      send(n0, -1);
      wait_idle();
    end
  endtask

  // Hit an ID before its AR
  task automatic case_stray_before_ar();
    int n0;
    $display("return_buf: directed case, stray beats while the AR waits");
    ready_mode = 1;
    for (int k = 0; k < 6; k++) begin
      ar_hold = 1;
      n0 = expect_grant((k + 1) % NQ, k % JOB_SLOTS, 3, 1, -1);
      while (ar_queue.size() == 0 || !arvalid) @(negedge clk);
      stray_before_ar = 1 + k % 3;
      while (stray_before_ar > 1) @(negedge clk);
      ar_hold = 0;
      while (stray_before_ar != 0) @(negedge clk);
      wait_ar(n0);
      for (int b = 0; b < 3; b++) send(n0, -1);
      wait_idle();
    end
  endtask

  // Hit a re-armed ID
  task automatic case_stray_rearmed();
    int n0;
    int n1;
    $display("return_buf: directed case, stray beat on a re-armed ID");
    ready_mode = 1;
    for (int k = 0; k < 4; k++) begin
      n0 = expect_grant(0, 0, 1, 1, -1);
      n1 = expect_grant(1, 1, 1 + k, 1, -1);
      wait_ar(n1);
      stray_rearmed = 1;
      while (stray_rearmed != 0) @(negedge clk);
      for (int i = 0; i < 1 + k; i++) send(n1, -1);
      wait_ar(n0);
      send(n0, -1);
      wait_idle();
    end
  endtask

  // Reset a queue after a fault
  // The faulted records wait behind another queue's beat and must still be
  // dropped after the reset.
  task automatic case_reset_after_fault();
    int n0;
    int n1;
    int n2;
    $display("return_buf: directed case, queue reset after a fault with records in the ring");
    ready_mode = 1;
    fault_abort = 1;
    n0 = expect_grant(0, 0, 2, 1, -1);
    n1 = expect_grant(1, 0, 1, 1, 0);
    n2 = expect_grant(1, 0, 3, 2, -1);
    wait_ar(n2 + 1);
    send(n1, -1);
    send_all(n2);
    send_all(n2 + 1);
    while (!abort_held[1][0]) @(negedge clk);
    while (abort_held[1][0]) @(negedge clk);
    wait_cycles(2);
    flush_held[1] = 1;
    abort_hold_cycles[1] = 0;
    fault_abort = 0;
    while (flush_held[1]) @(negedge clk);
    want(1, 0, 1, 1, -1);
    wait_cycles(20);
    if (want_queue.size() == 0) fail("dispatch did not wait for the fence");
    send(n0, -1);
    send(n0, -1);
    random_returns = 1;
    wait_idle();
    random_returns = 0;
  endtask

  // End a queue's aborts once drained
  // Cases that time both ends of an abort clear auto_release and end it here,
  // with the same drain and hold rules as release_aborts.
  task automatic end_aborts(int q);
    int start;
    start = cycle;
    while (!abort.drained[DRAIN_RETURN][q] || abort_hold_cycles[q] <= 3) begin
      @(negedge clk);
      if (cycle - start > 200) fail($sformatf("queue %0d never drained", q));
    end
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (aborted(q, j)) blocked[job_of(q, j)] = 1;
    end
    flush_held[q] = 0;
    abort_held[q][0] = 0;
    abort_held[q][1] = 0;
  endtask

  // Wait for every landed beat's event
  task automatic wait_landed();
    int start;
    start = cycle;
    while (cmd_burst.size() != 0 || exp_beat_queue.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 100) fail("scripted beats never landed");
    end
  endtask

  // Check that a stale burst was dropped
  task automatic expect_stale_dropped(int n, int released_from, int released);
    int b;
    b = n % BURSTS;
    if (!bu_stale[b]) fail($sformatf("burst %0d not written under abort", n));
    for (int i = 0; i < bu_beats[b]; i++) begin
      if (ser_free_cycle[(bu_first_serial[b]+i)%SERIALS] < 0) begin
        fail($sformatf("slot of stale beat %0d never returned", bu_first_serial[b] + i));
      end
    end
    if (delivered - released_from != released) begin
      fail($sformatf("%0d beats released, expected %0d", delivered - released_from, released));
    end
    $display("return_buf: stale burst dropped and its slots returned");
  endtask

  // Queue reset during a held abort
  // The flush rises while the fault abort of the same job is still held, with
  // a stale record landed behind another queue's empty slot.
  task automatic case_flush_in_fault_abort();
    int n0;
    int n1;
    int n2;
    int start;
    $display("return_buf: directed case, queue reset during a held abort, stale record landed");
    ready_mode = 1;
    auto_release = 0;
    fault_abort = 1;
    start = delivered;

    // Block the head and grant the faulting burst
    n0 = expect_grant(2, 0, 1, 1, -1);
    n1 = expect_grant(0, 1, 1, 1, 0);
    wait_ar(n1);

    // Hold the next burst entry until the job faults
    write_percent = 0;
    n2 = expect_grant(0, 1, 1, 1, -1);
    send(n1, -1);
    for (int i = 0; i < 100 && !abort_held[0][1]; i++) wait_cycles(1);
    if (!abort_held[0][1]) fail("fault did not abort queue 0 job 1");
    fault_abort = 0;
    wait_cycles(2);
    write_percent = 100;
    wait_ar(n2);

    // Land the stale beat, then reset the queue
    send(n2, -1);
    wait_landed();
    flush_held[0] = 1;
    wait_cycles(2);
    if (!abort.flush[0] || !abort.jobs[0][1]) fail("flush and job abort not held together");
    end_aborts(0);

    // Unblock the head
    wait_cycles(4);
    if (!abort.fence[0][1]) fail("fence low with the stale record in the ring");
    send(n0, -1);
    wait_idle();
    expect_stale_dropped(n2, start, 1);
    auto_release = 1;
  endtask

  // Reset a queue twice over stale records
  // The first abort is a queue reset, or a job abort as a fault would raise.
  // It begins before the job's burst entry, and the second reset begins after
  // it has ended, while the stale record still waits behind a slow beat.
  task automatic case_second_reset(bit after_fault);
    int n0;
    int n1;
    int start;
    string first;
    first = after_fault ? "job abort" : "queue reset";
    $display("return_buf: directed case, queue reset after a %s, stale records in the ring", first);
    ready_mode = 1;
    auto_release = 0;
    start = delivered;

    // Block the head with a slow burst
    n0 = expect_grant(3, 0, 2, 1, -1);
    wait_ar(n0);

    // Abort the job before its burst entry
    write_percent = 0;
    n1 = expect_grant(1, 0, 2, 1, -1);
    if (after_fault) abort_held[1][0] = 1;
    else flush_held[1] = 1;
    abort_hold_cycles[1] = 0;
    aborts++;
    wait_cycles(3);
    write_percent = 100;
    wait_ar(n1);

    // Land the stale beats and end the abort
    send_all(n1);
    wait_landed();
    end_aborts(1);
    wait_cycles(3);
    if (!abort.fence[1][0]) fail("fence low with the stale records in the ring");

    // Reset the queue again
    flush_held[1] = 1;
    abort_hold_cycles[1] = 0;
    aborts++;
    wait_cycles(2);
    end_aborts(1);
    wait_cycles(4);
    if (!abort.fence[1][0]) fail("fence low with the stale records in the ring");

    // Unblock the head
    send_all(n0);
    wait_idle();
    expect_stale_dropped(n1, start, 2);
    auto_release = 1;
  endtask

  // Write a burst entry in the first cycle of an abort
  task automatic case_entry_at_abort();
    int n0;
    int n1;
    int start;
    $display("return_buf: directed case, burst entry in the first cycle of an abort");
    ready_mode = 1;
    auto_release = 0;
    start = delivered;

    // Block the head
    n0 = expect_grant(2, 1, 1, 1, -1);
    wait_ar(n0);

    // Raise the abort and the entry together
    write_percent = 0;
    n1 = expect_grant(3, 1, 1, 1, -1);
    wait_cycles(2);
    if (abort.jobs[3][1] || burst.valid) fail("abort or burst entry early");
    abort_held[3][1] = 1;
    abort_hold_cycles[3] = 0;
    aborts++;
    write_percent = 100;
    wait_cycles(1);
    if (!abort.jobs[3][1] || !burst.valid || burst.tag != TAG_W'(bu_id[n1%BURSTS])) begin
      fail("burst entry not in the first cycle of the abort");
    end

    // Land the beat, drain and end the abort
    wait_ar(n1);
    send(n1, -1);
    wait_landed();
    end_aborts(3);

    // Unblock the head
    wait_cycles(4);
    if (!abort.fence[3][1]) fail("fence low with the stale record in the ring");
    send(n0, -1);
    wait_idle();
    expect_stale_dropped(n1, start, 1);
    auto_release = 1;
  endtask

  // Send wrong RLAST values
  task automatic case_bad_last();
    $display("return_buf: directed case, RLAST against the beat count");
    ready_mode = 1;
    random_returns = 1;
    latency_max = 4;
    bad_last = 6;
    for (int i = 0; i < 24; i++) want(i % NQ, 0, 1 + i % 5, 1, -1);
    wait_idle();
    if (bad_last != 0) fail("RLAST mismatches not all sent");
    random_returns = 0;
  endtask

  // Measure the release rate
  task automatic case_full_rate();
    int n0;
    int first;
    int start;
    int total;
    $display("return_buf: directed case, release rate behind a late head beat");
    ready_mode = 1;
    n0 = expect_grant(2, 0, 1, 1, -1);
    first = burst_tail;
    total = 0;
    while (total < SLOTS - 12) begin
      int beats;
      beats = 3 + total % 2;
      void'(expect_grant(total % NQ, total % JOB_SLOTS, beats, 1, -1));
      total += beats;
    end
    for (int n = first; n < burst_tail; n++) begin
      wait_ar(n);
      send_all(n);
    end
    while (cmd_burst.size() != 0) @(negedge clk);
    wait_cycles(4);
    start = delivered;
    send(n0, -1);
    while (delivered == start) @(negedge clk);
    first = cycle;
    while (delivered < start + total + 1) begin
      @(negedge clk);
      if (cycle - first > total + 1) fail("release slower than one slot per cycle");
    end
    wait_idle();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 20_240_611;
    void'($urandom(seed));
    $display("return_buf: seed %0d", seed);
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    arvalid = 1'b0;
    arready = 1'b0;
    arid = '0;
    burst.valid = 1'b0;
    burst.tag = '0;
    burst.entry = '0;
    beat.ready = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      abort.flush[q] = 1'b0;
      for (int j = 0; j < JOB_SLOTS; j++) abort.jobs[q][j] = 1'b0;
    end
    next_serial = 0;
    burst_tail = 0;
    stray_unknown = 0;
    stray_on_write = 0;
    stray_before_ar = 0;
    stray_rearmed = 0;
    bad_last = 0;
    ar_hold = 0;
    ar_percent = 100;
    write_percent = 100;
    error_percent = 0;
    latency_max = 40;
    written_now = -1;
    random_grants = 0;
    random_returns = 0;
    auto_release = 1;
    fault_abort = 0;
    flush_after_fault = 0;
    ready_mode = 1;
    ready_percent = 100;
    ar_now = -1;
    hold_reset = 1;
    in_reset = 0;

    // Access right after reset
    do_reset(5);
    if (burst_tail != 1) fail("first burst after reset not granted");
    wait_ar(0);
    send(0, -1);
    wait_idle();
    $display("return_buf: first cycle after reset done");

    case_error_after_landing();
    case_late_grant();
    for (int offset = 0; offset < 6; offset++) case_abort_at_head(offset);
    case_abort_in_fifo();
    for (int beats = 1; beats <= 3; beats += 2) begin
      for (int target = 0; target < beats; target += beats - 1 + (beats == 1)) begin
        for (int offset = -2; offset <= 4; offset++) begin
          case_abort_timing(beats, target, offset, 0);
          case_abort_timing(beats, target, offset, 1);
        end
      end
    end
    case_abort_before_ar(1);
    case_abort_before_ar(3);
    case_error_positions();
    case_stray_on_write();
    case_stray_before_ar();
    case_stray_rearmed();
    case_reset_after_fault();
    case_flush_in_fault_abort();
    case_second_reset(0);
    case_second_reset(1);
    case_entry_at_abort();
    case_bad_last();
    case_full_rate();
    $display("return_buf: directed cases done, %0d beats released, %0d IDs reused at once",
             delivered, reuses_at_once);

    // Run random traffic
    random_grants = 1;
    random_returns = 1;
    ready_mode = 2;
    error_percent = 6;
    for (int phase = 0; phase < RANDOM_CYCLES / 2000; phase++) begin
      ready_percent = (phase % 3 == 0) ? 100 : (phase % 3 == 1) ? 60 : 15;
      fault_abort = phase % 2 == 1;
      flush_after_fault = phase % 6 == 5;
      latency_max = (phase % 5 == 4) ? 4 : 40;
      write_percent = (phase % 4 == 3) ? 100 : 85;
      if (phase % 8 == 7) stray_unknown = $urandom_range(1, 3);
      if (phase % 8 == 3) stray_on_write = $urandom_range(1, 3);
      if (phase % 4 == 1) stray_before_ar = $urandom_range(1, 3);
      if (phase % 8 == 5) bad_last = $urandom_range(1, 3);
      ar_percent = (phase % 4 == 2) ? 30 : 80;
      if (phase == 10 || phase == 20) begin
        $display("return_buf: reset in mid-traffic at cycle %0d", cycle);
        wait_cycles($urandom_range(0, 500));
        do_reset(4);
      end
      wait_cycles(2000);
      $display("return_buf: cycle %0d, %0d beats released, %0d faults, %0d aborts", cycle,
               delivered, faults_seen, aborts);
    end

    // Drain and sum up
    random_grants = 0;
    for (int k = 0; k < NJOBS; k++) late_grants[k] = 0;
    stray_before_ar = 0;
    stray_on_write = 0;
    ar_percent = 100;
    ready_mode = 1;
    wait_idle();
    if (free_serial != next_serial) fail("slots still in use");
    if (tags_free != TAGS) fail("IDs still in use");
    $display("return_buf: released %0d, dropped %0d, %0d landed, %0d faults, %0d aborts",
             delivered, dropped, landed_count, faults_seen, aborts);
    $display("return_buf: %0d ID errors, %0d RLAST mismatches, %0d re-armed strays, %0d resets",
             id_errors_seen, last_mismatches, strays_landed, resets);
    $display("return_buf: %0d IDs reused in the cycle after their free, %0d fence waits",
             reuses_at_once, fence_waits);
    if (dropped == 0 || faults_seen == 0 || id_errors_seen == 0 || last_mismatches == 0
        || strays_landed == 0 || reuses_at_once == 0 || fence_waits == 0) begin
      fail("a stimulus class never happened");
    end
    $display("PASS: return_buf");
    $finish;
  end

endmodule
