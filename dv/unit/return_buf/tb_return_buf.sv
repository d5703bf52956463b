// Return buffer unit testbench

module tb_return_buf;
  import hgm_pkg::*;

  localparam int NQ = 4;
  localparam int SLOTS = 64;
  localparam int TAGS = 16;
  localparam int SERIALS = 1024;
  localparam int MAX_REQ_BEATS = 17;
  localparam int RANDOM_CYCLES = 60000;
  localparam int WATCHDOG = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT connections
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
      .abort           (abort.unit),
      .status          (status.return_src)
  );

  // Reference state per beat serial, in grant order
  meta_t exp_meta[SERIALS];
  logic [BEATS_W-1:0] exp_index[SERIALS];
  logic [QUEUE_W-1:0] exp_queue[SERIALS];
  logic [JSLOT_W-1:0] exp_job[SERIALS];
  logic [GATHER_DATA_W-1:0] exp_data[SERIALS];
  bit exp_err[SERIALS];
  bit exp_decerr[SERIALS];
  bit exp_dead[SERIALS];
  bit exp_must_drop[SERIALS];
  bit exp_sent[SERIALS];
  int exp_send_cycle[SERIALS];

  // Reference burst table per tag
  int tag_first_serial[TAGS];
  int tag_beats[TAGS];
  int tag_sent[TAGS];
  int tag_queue[TAGS];
  int tag_job[TAGS];
  bit tag_written[TAGS];
  int tag_write_cycle[TAGS];
  bit tag_ar_done[TAGS];
  int tag_ar_cycle[TAGS];
  int tag_ready_cycle[TAGS];
  bit tag_first[TAGS];
  bit tag_last[TAGS];
  int tag_slot[TAGS];

  // Rings as the arbiter sees them
  int tag_tail;
  int tag_head;
  int tags_used;
  int slot_tail;
  int slots_used;
  int next_serial;
  int free_serial;
  int match_serial;
  int write_queue[$];
  int ar_queue[$];

  // Expected events
  int exp_beat_queue[$];
  int exp_id_errors;
  fault_t exp_faults[$];
  int error_checks[$];

  // Aborts
  bit abort_held[NQ][JOB_SLOTS];
  bit flush_held[NQ];
  int abort_hold_cycles[NQ];
  int late_grants[NQ][JOB_SLOTS];

  // Script controls
  bit random_grants;
  bit random_returns;
  bit auto_release;
  bit fault_abort;
  int ready_mode;
  int ready_percent;
  int cmd_r_tag[$];
  int cmd_r_resp[$];
  int cmd_unknown;
  int cmd_unknown_on_write;
  int cmd_unknown_before_ar;
  bit ar_hold;
  int ar_percent;
  int written_now;

  // Counters
  int cycle;
  int quiet_cycles;
  int last_progress;
  int delivered;
  int dropped_err;
  int dropped_dead;
  int faults_seen;
  int id_errors_seen;
  int strays_before_ar;
  int aborts;
  int resets;
  int errors;

  function automatic logic [GATHER_DATA_W-1:0] make_data(int serial);
    logic [GATHER_DATA_W-1:0] data;
    data[31:0] = 32'(serial);
    for (int w = 1; w < GATHER_DATA_W / 32; w++) begin
      data[w*32+:32] = 32'(serial) * 32'h9e37_79b9 + 32'(w) * 32'h85eb_ca6b;
    end
    return data;
  endfunction

  // Abort state for the next cycle, as the testbench is about to drive it
  function automatic bit aborted(int q, int j);
    return abort_held[q][j] || flush_held[q];
  endfunction

  // Abort state the DUT saw in the cycle that just ended
  function automatic bit applied(int q, int j);
    return abort.jobs[q][j] || abort.flush[q];
  endfunction

  function automatic bit any_abort();
    for (int q = 0; q < NQ; q++) begin
      if (flush_held[q] || abort_held[q][0] || abort_held[q][1]) return 1;
    end
    return 0;
  endfunction

  task automatic fail(string reason);
    $display("FAIL: return_buf %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // Clear the reference after a reset
  task automatic clear_reference();
    tag_tail = 0;
    tag_head = 0;
    tags_used = 0;
    slot_tail = 0;
    slots_used = 0;
    free_serial = next_serial;
    match_serial = next_serial;
    write_queue.delete();
    ar_queue.delete();
    exp_beat_queue.delete();
    exp_faults.delete();
    error_checks.delete();
    exp_id_errors = 0;
    cmd_r_tag.delete();
    cmd_r_resp.delete();
    for (int t = 0; t < TAGS; t++) begin
      tag_written[t] = 0;
      tag_ar_done[t] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      flush_held[q] = 0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        abort_held[q][j] = 0;
      end
    end
  endtask

  // Grant one request of the given beats in the given bursts
  function automatic bit grant(int q, int j, int beats, int bursts);
    meta_t meta;
    int left;
    int serial;
    if (tags_used + bursts > TAGS || slots_used + beats > SLOTS || next_serial - match_serial
        + beats >= SERIALS - 64) begin
      return 0;
    end
    meta = meta_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    meta.qid = QUEUE_W'(q);
    meta.job = JSLOT_W'(j);
    meta.beats = BEATS_W'(beats);
    left = beats;
    serial = next_serial;
    for (int b = 0; b < bursts; b++) begin
      int size;
      int t;
      size = (b == bursts - 1) ? left : 1 + $urandom_range(0, left - (bursts - b));
      t = tag_tail;
      tag_first_serial[t] = serial;
      tag_beats[t] = size;
      tag_sent[t] = 0;
      tag_queue[t] = q;
      tag_job[t] = j;
      tag_written[t] = 0;
      tag_ar_done[t] = 0;
      tag_first[t] = (b == 0);
      tag_last[t] = (b == bursts - 1);
      tag_slot[t] = slot_tail;
      for (int k = 0; k < size; k++) begin
        int s;
        s = (serial + k) % SERIALS;
        exp_meta[s] = meta;
        exp_index[s] = BEATS_W'(beats - left + k);
        exp_queue[s] = QUEUE_W'(q);
        exp_job[s] = JSLOT_W'(j);
        exp_err[s] = 0;
        exp_dead[s] = aborted(q, j);
        exp_must_drop[s] = aborted(q, j);
        exp_sent[s] = 0;
      end
      write_queue.push_back(t);
      serial += size;
      left -= size;
      slot_tail = (slot_tail + size) % SLOTS;
      tag_tail  = (tag_tail + 1) % TAGS;
    end
    next_serial = serial;
    tags_used += bursts;
    slots_used += beats;
    return 1;
  endfunction

  function automatic int random_beats();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return $urandom_range(1, 4);
    if (pick < 90) return $urandom_range(5, 9);
    return $urandom_range(10, MAX_REQ_BEATS);
  endfunction

  // Step over freed beats that can no longer be released
  task automatic skip_dropped(bit include_dead);
    while (match_serial < free_serial) begin
      int s;
      s = match_serial % SERIALS;
      if (exp_err[s] || exp_must_drop[s]) begin
        if (exp_err[s]) dropped_err++;
        else dropped_dead++;
      end else if (include_dead && exp_dead[s]) begin
        dropped_dead++;
      end else begin
        break;
      end
      match_serial++;
    end
  endtask

  // Check the DUT outputs of the cycle that just ended
  task automatic check_outputs();
    // Released beats
    if (beat.valid && beat.ready) begin
      int serial;
      int s;
      serial = int'(beat.data[31:0]);
      if (serial < match_serial || serial >= free_serial) begin
        fail($sformatf("beat with serial %0d outside [%0d,%0d)", serial, match_serial, free_serial
             ));
      end
      while (match_serial < serial) begin
        s = match_serial % SERIALS;
        if (!exp_err[s] && !exp_dead[s]) begin
          fail($sformatf("beat %0d missing, %0d released", match_serial, serial));
        end
        if (exp_err[s]) dropped_err++;
        else dropped_dead++;
        match_serial++;
      end
      s = serial % SERIALS;
      if (exp_err[s] || exp_must_drop[s]) begin
        fail($sformatf("beat %0d released although dropped", serial));
      end
      if (exp_dead[s] && !applied(exp_queue[s], exp_job[s])) begin
        fail($sformatf("beat %0d of an aborted job released after the abort", serial));
      end
      if (beat.data != exp_data[s]) fail($sformatf("beat %0d data", serial));
      if (beat.info.meta != exp_meta[s]) fail($sformatf("beat %0d metadata", serial));
      if (beat.info.index != exp_index[s]) begin
        fail($sformatf("beat %0d index %0d, expected %0d", serial, beat.info.index, exp_index[s]));
      end
      if (beat.info.err) fail("released beat flagged as error");
      match_serial++;
      delivered++;
      last_progress = cycle;
    end
    skip_dropped(0);
    if (beat.valid || !beat.ready) begin
      quiet_cycles = 0;
    end else if (quiet_cycles < 8) begin
      quiet_cycles++;
    end else begin
      skip_dropped(1);
    end

    // Slot and tag frees follow the ring
    if (free.slot_valid) begin
      int s;
      s = free_serial % SERIALS;
      if (free_serial >= next_serial) fail("slot freed that was never granted");
      if (!exp_sent[s]) fail($sformatf("slot of beat %0d freed before it returned", free_serial));
      if (free.slot_queue != exp_queue[s]) fail("slot freed with the wrong queue");
      free_serial++;
      slots_used--;
      last_progress = cycle;
    end
    if (free.tag_valid) begin
      if (tags_used == 0) fail("tag freed with none in use");
      if (tag_first_serial[tag_head] + tag_beats[tag_head] != free_serial) begin
        fail($sformatf("tag %0d freed before or after its last slot", tag_head));
      end
      tag_written[tag_head] = 0;
      tag_ar_done[tag_head] = 0;
      tag_head = (tag_head + 1) % TAGS;
      tags_used--;
    end

    // Landed beats
    if (free.beat_valid != status.beat_event || free.beat_queue != status.beat_queue) begin
      fail("free and status beat events differ");
    end
    if (free.beat_valid) begin
      if (exp_beat_queue.size() == 0) fail("beat event without a returned beat");
      if (free.beat_queue != QUEUE_W'(exp_beat_queue.pop_front())) fail("beat event queue");
    end

    if (status.gather_id_error) begin
      id_errors_seen++;
      if (exp_id_errors == 0) fail("unexpected ID error");
      exp_id_errors--;
    end

    // Error faults
    if (fault.valid[FSRC_RETURN]) begin
      fault_t expected;
      faults_seen++;
      if (exp_faults.size() == 0) fail("unexpected fault");
      expected = exp_faults.pop_front();
      if (fault.info[FSRC_RETURN] != expected) begin
        fail($sformatf("fault %p, expected %p", fault.info[FSRC_RETURN], expected));
      end
      if (fault_abort && !aborted(expected.qid, expected.job)) begin
        abort_held[expected.qid][expected.job] = 1;
        abort_hold_cycles[expected.qid] = 0;
        late_grants[expected.qid][expected.job] = 0;
        aborts++;
      end
    end

    if (!rready) fail("rready low out of reset");
  endtask

  // Dead marks of the cycle that just ended and drain checks
  task automatic check_aborts();
    for (int i = 0; i < tags_used; i++) begin
      int t;
      t = (tag_head + i) % TAGS;
      if (applied(tag_queue[t], tag_job[t])) begin
        for (int k = 0; k < tag_beats[t]; k++) begin
          exp_dead[(tag_first_serial[t]+k)%SERIALS] = 1;
        end
      end
    end

    for (int q = 0; q < NQ; q++) begin
      bit held;
      held = applied(q, 0) || applied(q, 1);
      if (held && abort.drained[DRAIN_RETURN][q]) begin
        for (int i = 0; i < tags_used; i++) begin
          int t;
          t = (tag_head + i) % TAGS;
          if (tag_queue[t] == q && applied(
                  q, tag_job[t]
              ) && tag_written[t] && tag_write_cycle[t] < cycle - 1) begin
            if (tag_sent[t] != tag_beats[t]) fail("drained with beats outstanding");
            if (exp_send_cycle[(tag_first_serial[t]+tag_beats[t]-1)%SERIALS] > cycle - 3) begin
              fail("drained before the last beat landed");
            end
          end
        end
      end
      if (!held && !abort.drained[DRAIN_RETURN][q]) fail("not drained without an abort");
    end
  endtask

  // Release aborts once drained
  task automatic release_aborts();
    for (int q = 0; q < NQ; q++) begin
      bit held;
      bit issuing;
      held = flush_held[q] || abort_held[q][0] || abort_held[q][1];
      if (!held) continue;
      abort_hold_cycles[q]++;
      issuing = 0;
      foreach (write_queue[i]) begin
        if (tag_queue[write_queue[i]] == q && aborted(q, tag_job[write_queue[i]])) issuing = 1;
      end

      // The issuer holds a written burst until its AR handshake
      for (int i = 0; i < tags_used; i++) begin
        int t;
        t = (tag_head + i) % TAGS;
        if (tag_queue[t] == q && tag_written[t] && (cycle - tag_write_cycle[t] <= 2
            || !tag_ar_done[t])) begin
          issuing = 1;
        end
      end
      if (auto_release && abort.drained[DRAIN_RETURN][q] && !issuing
          && (late_grants[q][0] == 0 && late_grants[q][1] == 0 || abort_hold_cycles[q] > 40)
          && abort_hold_cycles[q] > 3) begin
        flush_held[q] = 0;
        abort_held[q][0] = 0;
        abort_held[q][1] = 0;
        late_grants[q][0] = 0;
        late_grants[q][1] = 0;
      end
    end
  endtask

  // Pick the next R beat
  task automatic drive_return();
    int t;
    int resp;
    t = -1;
    resp = 0;
    rvalid <= 1'b0;
    if (cmd_unknown_on_write > 0 && written_now >= 0) begin
      cmd_unknown_on_write--;
      rvalid <= 1'b1;
      rid <= GATHER_ID_W'(written_now);
      rdata <= '1;
      rresp <= RESP_OKAY;
      rlast <= 1'b1;
      exp_id_errors++;
      return;
    end
    if (cmd_unknown_before_ar > 0) begin
      int waiting[$];
      foreach (ar_queue[i]) begin
        if (tag_write_cycle[ar_queue[i]] < cycle) waiting.push_back(ar_queue[i]);
      end
      if (waiting.size() != 0) begin
        cmd_unknown_before_ar--;
        strays_before_ar++;
        rvalid <= 1'b1;
        rid <= GATHER_ID_W'(waiting[$urandom_range(0, waiting.size()-1)]);
        rdata <= '1;
        rresp <= RESP_OKAY;
        rlast <= 1'b0;
        exp_id_errors++;
        return;
      end
    end
    if (cmd_unknown > 0) begin
      int id;
      cmd_unknown--;
      id = TAGS + $urandom_range(0, (1 << GATHER_ID_W) - TAGS - 1);
      if (tags_used < TAGS && $urandom_range(0, 1) == 1) id = tag_tail;
      rvalid <= 1'b1;
      rid <= GATHER_ID_W'(id);
      rdata <= '1;
      rresp <= RESP_OKAY;
      rlast <= 1'b1;
      exp_id_errors++;
      return;
    end
    if (cmd_r_tag.size() != 0) begin
      t = cmd_r_tag[0];
      if (!tag_ar_done[t] || tag_ar_cycle[t] >= cycle || tag_sent[t] == tag_beats[t]) return;
      void'(cmd_r_tag.pop_front());
      resp = cmd_r_resp.pop_front();
    end else if (random_returns && $urandom_range(0, 99) < 75 && tags_used != 0) begin
      int start;
      start = $urandom_range(0, tags_used - 1);
      for (int i = 0; i < tags_used; i++) begin
        int c;
        c = (tag_head + (start + i) % tags_used) % TAGS;
        if (tag_ar_done[c] && tag_ar_cycle[c] < cycle && tag_ready_cycle[c] <= cycle
            && tag_sent[c] != tag_beats[c]) begin
          t = c;
          break;
        end
      end
      if (t < 0) return;
      if ($urandom_range(0, 99) < 2) resp = $urandom_range(0, 1) ? RESP_SLVERR : RESP_DECERR;
    end else begin
      return;
    end

    begin
      int serial;
      int s;
      serial = tag_first_serial[t] + tag_sent[t];
      s = serial % SERIALS;
      exp_data[s] = make_data(serial);
      exp_err[s] = resp != 0;
      exp_decerr[s] = resp == RESP_DECERR;
      exp_sent[s] = 1;
      exp_send_cycle[s] = cycle;
      rvalid <= 1'b1;
      rid <= GATHER_ID_W'(t);
      rdata <= exp_data[s];
      rresp <= 2'(resp);
      tag_sent[t]++;
      rlast <= tag_sent[t] == tag_beats[t];
      exp_beat_queue.push_back(tag_queue[t]);
      error_checks.push_back(serial);
    end
  endtask

  // Decide faults and drops of the beats sent last cycle, now that this cycle's abort is known
  task automatic settle_landing();
    while (error_checks.size() != 0) begin
      int serial;
      int s;
      serial = error_checks.pop_front();
      s = serial % SERIALS;
      if (exp_dead[s] || aborted(exp_queue[s], exp_job[s])) begin
        exp_must_drop[s] = 1;
        exp_dead[s] = 1;
      end else if (exp_err[s]) begin
        exp_faults.push_back('{qid: exp_queue[s], job: exp_job[s],
                             code: exp_decerr[s] ? FAULT_GATHER_DECERR : FAULT_GATHER_SLVERR,
                             row: exp_meta[s].row, nnz: '0});
      end
    end
  endtask

  // Drive the burst-table write
  task automatic drive_write();
    burst.valid <= 1'b0;
    written_now = -1;
    if (write_queue.size() != 0 && $urandom_range(0, 99) < 85) begin
      int t;
      burst_t entry;
      t = write_queue.pop_front();
      entry.slot = SLOT_W'(tag_slot[t]);
      entry.beats = BURST_BEATS_W'(tag_beats[t]);
      entry.first_burst = tag_first[t];
      entry.last_burst = tag_last[t];
      entry.meta = exp_meta[tag_first_serial[t]%SERIALS];
      burst.valid <= 1'b1;
      burst.tag   <= TAG_W'(t);
      burst.entry <= entry;
      tag_written[t] = 1;
      tag_write_cycle[t] = cycle;
      tag_ar_done[t] = 0;
      ar_queue.push_back(t);
      written_now = t;
      tag_ready_cycle[t] = cycle + 2 +
          (($urandom_range(0, 9) == 0) ? $urandom_range(50, 400) : $urandom_range(0, 40));
    end
  endtask

  // Drive the AR handshake of the oldest written burst, at least a cycle after its write
  task automatic drive_ar();
    bit ready;
    ready = !ar_hold && $urandom_range(0, 99) < ar_percent;
    arready <= ready;
    arvalid <= 1'b0;
    if (ar_queue.size() != 0 && tag_write_cycle[ar_queue[0]] < cycle) begin
      int t;
      t = ar_queue[0];
      arvalid <= 1'b1;
      arid <= GATHER_ID_W'(t);
      if (ready) begin
        void'(ar_queue.pop_front());
        tag_ar_done[t]  = 1;
        tag_ar_cycle[t] = cycle;
      end
    end
  endtask

  task automatic drive_grant();
    int q;
    int j;
    int beats;
    if (!random_grants || $urandom_range(0, 99) >= 30) return;
    q = $urandom_range(0, NQ - 1);
    j = $urandom_range(0, JOB_SLOTS - 1);
    if (aborted(q, j)) begin
      if (late_grants[q][j] == 0) return;
      late_grants[q][j]--;
    end
    beats = random_beats();
    void'(grant(q, j, beats, $urandom_range(1, beats < 4 ? beats : 4)));
  endtask

  task automatic drive_aborts();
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
        late_grants[q][j] = $urandom_range(0, 2);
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

  // One clock edge of the testbench
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      check_outputs();
      check_aborts();
      release_aborts();
      drive_aborts();
      settle_landing();
      drive_grant();
      drive_ar();
      drive_write();
      drive_return();
      drive_ready();
      if (cycle - last_progress > WATCHDOG) fail("watchdog, no progress");
    end else begin
      if (beat.valid) fail("beat valid in reset");
      if (rready) fail("rready high in reset");
      burst.valid <= 1'b0;
      arvalid <= 1'b0;
      rvalid <= 1'b0;
      last_progress = cycle;
    end
  end

  // Script helpers
  // The script acts on the falling edge, clear of the testbench's rising-edge work
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle();
    int start;
    start = cycle;
    while (tags_used != 0 || write_queue.size() != 0 || cmd_r_tag.size() != 0
           || match_serial != next_serial || exp_faults.size() != 0 || exp_id_errors != 0
           || beat.valid || any_abort()) begin
      @(negedge clk);
      if (cycle - start > 20 * WATCHDOG) fail("did not drain");
    end
  endtask

  task automatic do_reset(int n);
    rst_n = 1'b0;
    wait_cycles(n);
    clear_reference();
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic send(int t, int resp);
    cmd_r_tag.push_back(t);
    cmd_r_resp.push_back(resp);
  endtask

  task automatic expect_grant(int q, int j, int beats, int bursts);
    if (!grant(q, j, beats, bursts)) fail("directed grant refused");
  endtask

  // Error on one beat of a two-beat burst while the earlier beat waits unreleased
  task automatic case_error_after_landing();
    int t0;
    $display("return_buf: directed case, error beat behind a landed beat");
    ready_mode = 0;
    fault_abort = 1;
    t0 = tag_tail;
    for (int i = 0; i < 3; i++) expect_grant(1, 0, 1, 1);
    expect_grant(0, 0, 2, 1);
    wait_cycles(2);
    for (int t = 0; t < 3; t++) send((t0 + t) % TAGS, RESP_OKAY);
    send((t0 + 3) % TAGS, RESP_OKAY);
    send((t0 + 3) % TAGS, RESP_SLVERR);
    for (int i = 0; i < 100 && !abort_held[0][0]; i++) wait_cycles(1);
    if (!abort_held[0][0]) fail("fault did not abort queue 0");
    while (abort_held[0][0]) @(negedge clk);
    wait_cycles(5);
    ready_mode = 1;
    wait_idle();
    fault_abort = 0;
  endtask

  // A request granted while its job's abort is held is issued and dropped
  task automatic case_late_grant();
    int t0;
    $display("return_buf: directed case, grant during a held abort");
    ready_mode = 1;
    t0 = tag_tail;
    abort_held[2][1] = 1;
    abort_hold_cycles[2] = 0;
    late_grants[2][1] = 1;
    wait_cycles(2);
    expect_grant(2, 1, 2, 1);
    expect_grant(3, 0, 2, 2);
    late_grants[2][1] = 0;
    wait_cycles(6);
    if (!abort.drained[DRAIN_RETURN][2]) begin
      send(t0, RESP_OKAY);
      send((t0 + 1) % TAGS, RESP_OKAY);
      send((t0 + 2) % TAGS, RESP_OKAY);
      send(t0, RESP_OKAY);
    end else begin
      fail("drained before the late grant returned");
    end
    wait_idle();
  endtask

  // Abort rises just as the job's landed beats reach the head
  task automatic case_abort_at_head(int offset);
    int t0;
    $display("return_buf: directed case, abort %0d cycles after the head unblocks", offset);
    ready_mode = 1;
    t0 = tag_tail;
    expect_grant(1, 0, 1, 1);
    expect_grant(0, 1, 4, 1);
    wait_cycles(3);
    for (int i = 0; i < 4; i++) send((t0 + 1) % TAGS, RESP_OKAY);
    wait_cycles(8);
    send(t0, RESP_OKAY);
    while (cmd_r_tag.size() != 0) @(negedge clk);
    wait_cycles(offset);
    abort_held[0][1] = 1;
    abort_hold_cycles[0] = 0;
    wait_idle();
  endtask

  // Abort while the job's released beats wait in the output FIFO
  task automatic case_abort_in_fifo();
    int t0;
    $display("return_buf: directed case, abort with released beats held downstream");
    ready_mode = 0;
    t0 = tag_tail;
    expect_grant(3, 1, 3, 1);
    wait_cycles(3);
    for (int i = 0; i < 3; i++) send(t0, RESP_OKAY);
    wait_cycles(10);
    abort_held[3][1] = 1;
    abort_hold_cycles[3] = 0;
    for (int i = 0; i < 50; i++) begin
      @(negedge clk);
      if (abort.drained[DRAIN_RETURN][3]) fail("drained while released beats are held");
    end
    ready_mode = 1;
    wait_idle();
  endtask

  // Error responses on the first, middle and last beat of a burst
  task automatic case_error_positions();
    int t0;
    $display("return_buf: directed case, error on first, middle and last beat");
    ready_mode = 2;
    ready_percent = 50;
    t0 = tag_tail;
    for (int k = 0; k < 3; k++) expect_grant(k, 0, 3, 1);
    wait_cycles(3);
    for (int k = 0; k < 3; k++) begin
      for (int b = 0; b < 3; b++) begin
        send((t0 + k) % TAGS, b == k ? (k == 1 ? RESP_DECERR : RESP_SLVERR) : RESP_OKAY);
      end
    end
    wait_idle();
  endtask

  // Stray beat on the ID whose burst-table entry is written in the same cycle
  task automatic case_stray_on_write();
    int t0;
    $display("return_buf: directed case, stray beat in the cycle its tag is written");
    ready_mode = 1;
    for (int k = 0; k < 2 * TAGS; k++) begin
      t0 = tag_tail;
      cmd_unknown_on_write = 1;
      expect_grant(k % NQ, 0, 2, 1);
      while (cmd_unknown_on_write != 0) @(negedge clk);
      send(t0, RESP_OKAY);
      send(t0, RESP_OKAY);
      wait_idle();
    end
  endtask

  // Stray beats on a tag whose AR waits for ARREADY, then the real beats
  task automatic case_stray_before_ar();
    int t0;
    $display("return_buf: directed case, stray beats while the AR waits");
    ready_mode = 1;
    for (int k = 0; k < 4; k++) begin
      t0 = tag_tail;
      ar_hold = 1;
      expect_grant((k + 1) % NQ, k % JOB_SLOTS, 3, 1);
      while (ar_queue.size() == 0 || !arvalid) @(negedge clk);
      cmd_unknown_before_ar = 1 + k;
      while (cmd_unknown_before_ar != 0) @(negedge clk);
      wait_cycles(k);
      ar_hold = 0;
      for (int b = 0; b < 3; b++) send(t0, RESP_OKAY);
      wait_idle();
    end
  endtask

  initial begin
    void'($urandom(32'd20_240_611));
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
    cmd_unknown_on_write = 0;
    cmd_unknown_before_ar = 0;
    ar_hold = 0;
    ar_percent = 100;
    written_now = -1;
    random_grants = 0;
    random_returns = 0;
    auto_release = 1;
    fault_abort = 0;
    ready_mode = 1;
    ready_percent = 100;
    clear_reference();

    do_reset(5);

    // Access in the first cycle after reset
    cmd_unknown = 1;
    expect_grant(0, 0, 1, 1);
    wait_cycles(2);
    send(0, RESP_OKAY);
    wait_idle();
    $display("return_buf: first cycle after reset done");

    case_error_after_landing();
    case_late_grant();
    for (int offset = 0; offset < 6; offset++) case_abort_at_head(offset);
    case_abort_in_fifo();
    case_error_positions();
    case_stray_on_write();
    case_stray_before_ar();
    $display("return_buf: directed cases done, %0d beats released", delivered);

    // Random traffic with throttled release, aborts and resets
    random_grants = 1;
    random_returns = 1;
    ready_mode = 2;
    for (int phase = 0; phase < RANDOM_CYCLES / 2000; phase++) begin
      ready_percent = (phase % 3 == 0) ? 100 : (phase % 3 == 1) ? 60 : 15;
      fault_abort   = phase % 2 == 1;
      if (phase % 8 == 7) cmd_unknown = $urandom_range(1, 3);
      if (phase % 8 == 3) cmd_unknown_on_write = $urandom_range(1, 3);
      if (phase % 4 == 1) cmd_unknown_before_ar = $urandom_range(1, 3);
      ar_percent = (phase % 4 == 2) ? 30 : 80;
      if (phase == 10 || phase == 20) begin
        $display("return_buf: reset in mid-traffic at cycle %0d", cycle);
        wait_cycles($urandom_range(0, 500));
        do_reset(4);
        cmd_unknown = 1;
      end
      wait_cycles(2000);
      $display("return_buf: cycle %0d, %0d beats released, %0d faults, %0d aborts", cycle,
               delivered, faults_seen, aborts);
    end

    // Drain
    random_grants = 0;
    cmd_unknown_before_ar = 0;
    ar_percent = 100;
    ready_mode = 1;
    wait_idle();
    if (slots_used != 0) fail("slots still in use");
    $display("return_buf: released %0d, dropped %0d error and %0d dead, %0d faults,", delivered,
             dropped_err, dropped_dead, faults_seen);
    $display("return_buf: %0d unknown IDs, %0d of them before their AR, %0d aborts, %0d resets",
             id_errors_seen, strays_before_ar, aborts, resets);
    if (dropped_err == 0 || dropped_dead == 0 || faults_seen == 0 || id_errors_seen == 0
        || strays_before_ar < 20) begin
      fail("a stimulus class never happened");
    end
    $display("PASS: return_buf");
    $finish;
  end

endmodule
