// Gather issuer unit testbench

module tb_gather_issue;
  import hgm_pkg::*;

  localparam int NQ = 4;
  localparam int TAGS = 16;
  localparam int SLOTS = 64;
  localparam int GRANTS = 6000;
  localparam int WATCHDOG = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  hgm_job_if job ();
  hgm_grant_if grant ();
  hgm_burst_if burst ();
  hgm_free_if free ();
  hgm_empty_if empty ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NQ)) abort ();

  logic arvalid;
  logic arready;
  logic [GATHER_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;

  hgm_gather_issue #(
      .NUM_QUEUES(NQ),
      .NUM_TAGS  (TAGS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job.dst),
      .grant           (grant.issue),
      .burst           (burst.issue),
      .free            (free.pool),
      .empty           (empty.src),
      .fault           (fault.src),
      .abort           (abort.unit),
      .m_gather_arvalid(arvalid),
      .m_gather_arready(arready),
      .m_gather_arid   (arid),
      .m_gather_araddr (araddr),
      .m_gather_arlen  (arlen),
      .m_gather_arsize (arsize),
      .m_gather_arburst(arburst),
      .m_gather_arlock (arlock),
      .m_gather_arcache(arcache),
      .m_gather_arprot (arprot)
  );

  // Expected bursts in issue order
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int beats;
    int slot;
    bit first;
    bit last;
    meta_t meta;
    int owner;
  } exp_burst_t;

  job_t jobs[NQ][JOB_SLOTS];
  exp_burst_t exp_writes[$];
  exp_burst_t exp_ars[$];
  meta_t exp_empties[$];
  fault_t exp_faults[$];
  int write_cycle[TAGS];
  int held[NQ][JOB_SLOTS];
  bit busy_prev[NQ];
  int held_prev[NQ];

  // Return buffer side of the ID pool: IDs in use, their free times, and the
  // order the pool must hand them out again
  int issued_tags[$];
  bit in_use[TAGS];
  bit free_armed[TAGS];
  int free_due[TAGS];
  int ar_cycle[TAGS];
  int fresh_next;
  int freed_order[$];
  int free_delay_max;
  int ids_free;
  int in_flight;
  int most_in_flight;
  int reused;
  int quick_frees;
  int pool_waits;

  // Grant source
  grant_t pending[$];
  int slot_tail;
  int ready_percent;
  int empty_percent;
  bit hold_traffic;

  int cycle;
  int last_progress;
  int bursts_seen;
  int grants_sent;
  int empties_seen;
  int faults_seen;
  int crossings;
  int page_bursts[2];
  int ar_cycles;
  int resets;

  task automatic fail(string reason);
    $display("FAIL: gather_issue %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // Reference split of one request, from the row start address
  task automatic plan(input grant_t g, input job_t jf, input logic [ADDR_W-1:0] row,
                      output logic [11:0] addr_low, output int beats, output int bursts,
                      output meta_t meta, output exp_burst_t list[$]);
    int esize;
    int elems;
    logic [ADDR_W-1:0] starts[2];
    int lengths[2];
    int ranges;
    int offset;
    elem_fmt_e fmt;
    fmt   = jf.window.fmt;
    esize = (fmt == ELEM_FP32) ? 4 : (fmt == ELEM_INT8) ? 1 : 2;
    elems = int'(jf.window.dim) - 256 * int'(g.req.slice);
    if (elems > 256) elems = 256;
    if (fmt != ELEM_INT8) begin
      ranges = 1;
      starts[0] = row + ADDR_W'(256 * int'(g.req.slice) * esize);
      lengths[0] = elems * esize;
    end else if (g.req.slice == 0) begin
      ranges = 1;
      starts[0] = row;
      lengths[0] = 8 + elems;
    end else begin
      ranges = 2;
      starts[0] = row;
      lengths[0] = 8;
      starts[1] = row + ADDR_W'(8 + 256 * int'(g.req.slice));
      lengths[1] = elems;
    end
    addr_low = starts[0][11:0];
    list.delete();
    beats  = 0;
    offset = 0;
    for (int r = 0; r < ranges; r++) begin
      logic [ADDR_W-1:0] addr;
      int left;
      addr = starts[r];
      left = lengths[r];
      while (left > 0) begin
        exp_burst_t b;
        int piece;
        piece = 4096 - int'(addr[11:0]);
        if (piece > left) piece = left;
        b.addr  = addr;
        b.beats = (int'(addr[5:0]) + piece + 63) / 64;
        b.slot  = offset;
        offset += b.beats;
        list.push_back(b);
        addr += ADDR_W'(piece);
        left -= piece;
      end
    end
    beats = offset;
    bursts = list.size();
    meta = '0;
    meta.qid = g.qid;
    meta.job = g.req.job;
    meta.row = g.req.row;
    meta.slice = g.req.slice;
    meta.row_nnz = g.req.row_nnz;
    meta.first = g.req.first;
    meta.last = g.req.last;
    meta.weight = g.req.weight;
    meta.acc_base = g.acc_base;
    meta.acc_class = g.req.acc_class;
    meta.mode = jf.mode;
    meta.fmt = fmt;
    meta.out_fmt = jf.out_fmt;
    meta.elems = SLICE_ELEMS_W'(elems);
    meta.hdr_off = (fmt == ELEM_INT8) ? row[5:0] : 6'd0;
    meta.hdr_beats = (fmt == ELEM_INT8 && g.req.slice != 0) ? 2'((int'(row[5:0]) + 8 + 63) / 64)
                                                              : 2'd0;
    meta.elem_off = (fmt == ELEM_INT8) ? starts[ranges-1][5:0] + ((ranges == 1) ? 6'd8 : 6'd0)
                                       : starts[0][5:0];
    meta.beats = BEATS_W'(beats);
  endtask

  // Dispatch one job
  task automatic send_job(int q, int j, job_t f);
    jobs[q][j] = f;
    @(negedge clk);
    job.valid = 1'b1;
    job.qid = QUEUE_W'(q);
    job.slot = JSLOT_W'(j);
    job.fields = f;
    @(negedge clk);
    job.valid = 1'b0;
  endtask

  // Dispatch one job with a random window
  task automatic dispatch(int q, int j, int kind);
    job_t f;
    f = job_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    f.window.base = {$urandom, $urandom} & ~64'h3;
    f.window.stride = STRIDE_W'($urandom_range(1, 1 << 20) * 4);
    f.window.dim = DIM_W'($urandom_range(MIN_DIM, MAX_DIM));
    f.window.fmt = elem_fmt_e'($urandom_range(0, 3));
    f.mode = mode_e'($urandom_range(0, 2));
    f.out_fmt = out_fmt_e'($urandom_range(0, 1));
    case (kind)
      1: f.window.base[11:0] = 12'(4096 - 4 * $urandom_range(1, 3));
      2: f.window.base[5:0] = 6'd60;
      3: f.window.stride = STRIDE_W'(4096 * $urandom_range(1, 4) + 4 * $urandom_range(0, 3));
      default: ;
    endcase
    send_job(q, j, f);
  endtask

  // Build one grant and its expected bursts, for a random slice unless one is given
  task automatic make_grant(int q, int j, bit force_empty, bit bad_low, bit column_zero,
                            int slice = -1);
    grant_t g;
    job_t jf;
    logic [ADDR_W-1:0] row;
    logic [11:0] addr_low;
    int beats;
    int bursts;
    meta_t meta;
    exp_burst_t list[$];
    jf = jobs[q][j];
    g = grant_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    g.qid = QUEUE_W'(q);
    g.req.job = JSLOT_W'(j);
    g.req.slice =
        SLICE_W'((slice >= 0) ? slice : $urandom_range(0, (int'(jf.window.dim) - 1) / 256));
    g.req.stream = STREAM_W'(g.req.row);
    g.req.column = column_zero ? '0 : $urandom;
    g.req.empty = force_empty;
    row = jf.window.base + ADDR_W'(g.req.column) * ADDR_W'(jf.window.stride);
    plan(g, jf, row, addr_low, beats, bursts, meta, list);
    if (force_empty) begin
      g.req.beats = '0;
      g.req.bursts = '0;
      g.req.write_beats = WRITE_BEATS_W'($urandom_range(1, 64));
      meta.beats = '0;
      g.req.addr_low = addr_low;
      exp_empties.push_back(meta);
    end else begin
      if (bad_low) begin
        logic [11:0] wrong;
        wrong = addr_low ^ 12'(4 * $urandom_range(1, 1023));
        // The slots were sized from the wrong low bits, so expect the split they imply
        row[11:0] = row[11:0] + (wrong - addr_low);
        plan(g, jf, row, addr_low, beats, bursts, meta, list);
        exp_faults.push_back('{qid: g.qid, job: g.req.job, code: FAULT_ADDR_CHECK,
                             row: g.req.row, nnz: '0});
      end
      g.req.addr_low = addr_low;
      g.req.beats = BEATS_W'(beats);
      g.req.bursts = BURSTS_W'(bursts);
      g.slot = SLOT_W'(slot_tail);
      if (bursts > 1) crossings++;
      for (int i = 0; i < bursts; i++) begin
        exp_burst_t b;
        int page;
        b = list[i];
        page = int'(b.addr[ADDR_W-1:12] - row[ADDR_W-1:12]);
        if (page > 1) fail($sformatf("request needs page %0d of its row", page));
        b.slot  = (slot_tail + b.slot) % (1 << SLOT_W);
        b.first = (i == 0);
        b.last  = (i == bursts - 1);
        b.meta  = meta;
        b.owner = q * JOB_SLOTS + j;
        page_bursts[page]++;
        exp_writes.push_back(b);
        exp_ars.push_back(b);
      end
      slot_tail = (slot_tail + beats) % (1 << SLOT_W);
    end
    pending.push_back(g);
  endtask

  // Per-cycle checks and stimulus
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      grant.valid <= 1'b0;
      free.tag_valid <= 1'b0;
      last_progress = cycle;
      for (int q = 0; q < NQ; q++) busy_prev[q] = 0;
    end else begin
      // Freed IDs go back to the arbiter count and to the end of the pool order
      if (free.tag_valid) begin
        int t;
        t = int'(free.tag);
        in_use[t] = 0;
        freed_order.push_back(t);
        ids_free++;
        in_flight--;
      end

      // Drain report follows what the issuer held a cycle earlier
      for (int q = 0; q < NQ; q++) begin
        bit busy;
        busy = 0;
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (abort.jobs[q][j] && held[q][j] != 0) busy = 1;
        end
        if (abort.drained[DRAIN_GATHER][q] == busy_prev[q]) begin
          fail($sformatf(
               "queue %0d drained %b with %0d held a cycle earlier",
               q,
               abort.drained[DRAIN_GATHER][q],
               held_prev[q]
               ));
        end
        busy_prev[q] = busy;
        held_prev[q] = held[q][0] + held[q][1];
      end

      // Burst-table writes take the next ID of the pool, fresh ones first
      if (burst.valid) begin
        exp_burst_t b;
        int expected_tag;
        if (exp_writes.size() == 0) fail("unexpected burst-table write");
        b = exp_writes.pop_front();
        if (fresh_next < TAGS) begin
          expected_tag = fresh_next++;
        end else begin
          if (freed_order.size() == 0) fail("burst issued with no free ID");
          expected_tag = freed_order.pop_front();
          reused++;
        end
        if (int'(burst.tag) != expected_tag)
          fail($sformatf("write tag %0d, expected %0d", burst.tag, expected_tag));
        if (in_use[expected_tag]) fail($sformatf("ID %0d issued while in use", expected_tag));
        in_use[expected_tag] = 1;
        in_flight++;
        if (in_flight > most_in_flight) most_in_flight = in_flight;
        issued_tags.push_back(expected_tag);
        if (int'(burst.entry.slot) != b.slot || int'(burst.entry.beats) != b.beats
            || burst.entry.first_burst != b.first || burst.entry.last_burst != b.last) begin
          fail($sformatf(
               "burst entry slot %0d beats %0d, expected slot %0d beats %0d",
               burst.entry.slot,
               burst.entry.beats,
               b.slot,
               b.beats
               ));
        end
        if (burst.entry.meta != b.meta) begin
          $display("gather_issue: metadata %p", burst.entry.meta);
          $display("gather_issue: expected %p", b.meta);
          fail("burst metadata");
        end
        write_cycle[expected_tag] = cycle;
      end

      // AR handshakes
      if (arvalid) ar_cycles++;
      if (arvalid && arready) begin
        exp_burst_t b;
        int tag;
        if (exp_ars.size() == 0) fail("unexpected AR");
        b   = exp_ars.pop_front();
        tag = issued_tags.pop_front();
        if (int'(arid) != tag || araddr != b.addr || int'(arlen) != b.beats - 1) begin
          fail($sformatf(
               "AR id %0d addr %h len %0d, expected id %0d addr %h len %0d",
               arid,
               araddr,
               arlen,
               tag,
               b.addr,
               b.beats - 1
               ));
        end
        if (arsize != 3'd6 || arburst != 2'b01 || arcache != 4'b0010 || arprot != 3'b000
            || arlock != 1'b0) begin
          fail("AR attributes");
        end
        if (write_cycle[tag] >= cycle) fail("AR in the cycle of its table write");
        free_armed[tag] = 1;
        ar_cycle[tag]   = cycle;
        free_due[tag]   = cycle + $urandom_range(0, free_delay_max);
        if (b.last) held[b.owner/JOB_SLOTS][b.owner%JOB_SLOTS]--;
        bursts_seen++;
        last_progress = cycle;
      end

      // Empty slices
      if (empty.valid && empty.ready) begin
        meta_t m;
        if (exp_empties.size() == 0) fail("unexpected empty slice");
        m = exp_empties.pop_front();
        if (empty.meta != m) fail("empty slice metadata");
        held[m.qid][m.job]--;
        empties_seen++;
        last_progress = cycle;
      end

      // Address check faults
      if (fault.valid[FSRC_GATHER]) begin
        if (exp_faults.size() == 0) fail("unexpected address fault");
        if (fault.info[FSRC_GATHER] != exp_faults.pop_front()) fail("address fault contents");
        faults_seen++;
      end

      // Free one due ID, chosen at random, as early as the cycle after its AR
      begin
        int due[$];
        due = {};
        for (int t = 0; t < TAGS; t++) begin
          if (free_armed[t] && free_due[t] <= cycle) due.push_back(t);
        end
        free.tag_valid <= 1'b0;
        if (due.size() != 0) begin
          int t;
          t = due[$urandom_range(0, due.size()-1)];
          free_armed[t] = 0;
          if (ar_cycle[t] == cycle) quick_frees++;
          free.tag_valid <= 1'b1;
          free.tag <= TAG_W'(t);
        end
      end

      // Grant handshake. Like the arbiter, grant only with an ID free for every burst
      if (grant.valid && grant.ready) begin
        grant_t g;
        g = pending.pop_front();
        held[g.qid][g.req.job]++;
        ids_free -= int'(g.req.bursts);
        grants_sent++;
      end
      if (pending.size() != 0 && !hold_traffic
          && (grant.valid && !grant.ready || int'(pending[0].req.bursts) <= ids_free)) begin
        grant.valid <= 1'b1;
        grant.info  <= pending[0];
      end else begin
        if (pending.size() != 0 && !hold_traffic) pool_waits++;
        grant.valid <= 1'b0;
      end

      arready <= $urandom_range(0, 99) < ready_percent;
      empty.ready <= $urandom_range(0, 99) < ready_percent;
      if (cycle - last_progress > WATCHDOG && (exp_ars.size() != 0 || exp_empties.size() != 0))
        fail("watchdog, no progress");
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle();
    int start;
    start = cycle;
    while (pending.size() != 0 || exp_ars.size() != 0 || exp_empties.size() != 0
           || exp_faults.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 50 * WATCHDOG) fail("did not drain");
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(3);
    pending.delete();
    exp_writes.delete();
    exp_ars.delete();
    exp_empties.delete();
    exp_faults.delete();
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) held[q][j] = 0;
    end
    slot_tail = 0;
    issued_tags.delete();
    freed_order.delete();
    for (int t = 0; t < TAGS; t++) begin
      in_use[t] = 0;
      free_armed[t] = 0;
    end
    fresh_next = 0;
    ids_free = TAGS;
    in_flight = 0;
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic random_grants(int count);
    for (int i = 0; i < count; i++) begin
      int q;
      int j;
      q = $urandom_range(0, NQ - 1);
      j = $urandom_range(0, JOB_SLOTS - 1);
      make_grant(q, j, $urandom_range(0, 99) < empty_percent, $urandom_range(0, 99) < 3,
                 $urandom_range(0, 99) < 5);
      while (pending.size() > 6) @(negedge clk);
    end
  endtask

  initial begin
    void'($urandom(32'd7_310_544));
    job.valid = 1'b0;
    job.qid = '0;
    job.slot = '0;
    job.fields = '0;
    grant.valid = 1'b0;
    grant.info = '0;
    free.tag_valid = 1'b0;
    free.tag = '0;
    free_delay_max = 8;
    arready = 1'b0;
    empty.ready = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      abort.flush[q] = 1'b0;
      for (int j = 0; j < JOB_SLOTS; j++) abort.jobs[q][j] = 1'b0;
    end
    ready_percent = 100;
    empty_percent = 10;
    hold_traffic  = 0;
    do_reset();

    // Grant in the first cycle after reset
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) dispatch(q, j, (q * JOB_SLOTS + j) % 4);
    end
    do_reset();
    make_grant(0, 0, 0, 0, 0);
    wait_idle();
    $display("gather_issue: first cycle after reset done");

    // Headers and rows at the page edge
    $display("gather_issue: directed rows at 4 KB and 64-byte edges");
    for (int i = 0; i < 40; i++) make_grant(i % NQ, (i / NQ) % 2, 0, 0, 1);
    wait_idle();

    // Place the largest rows of every format 4 bytes after a page start and
    // 4 bytes before a page end, and issue every slice
    begin
      int count;
      $display("gather_issue: largest rows at both page edges");
      count = page_bursts[1];
      for (int edge_index = 0; edge_index < 2; edge_index++) begin
        for (int q = 0; q < NQ; q++) begin
          job_t f;
          f = jobs[q][1];
          f.window.fmt = elem_fmt_e'(q % 4);
          f.window.dim = DIM_W'(MAX_DIM);
          f.window.base[11:0] = (edge_index == 0) ? 12'd4 : 12'd4092;
          f.window.stride = STRIDE_W'(4096 * $urandom_range(1, 8));
          send_job(q, 1, f);
        end
        for (int q = 0; q < NQ; q++) begin
          for (int s = 0; s < MAX_DIM / 256; s++) make_grant(q, 1, 0, 0, 0, s);
        end
        wait_idle();
      end
      $display("gather_issue: %0d bursts of the largest rows on the page after the row start",
               page_bursts[1] - count);
      if (page_bursts[1] == count) fail("largest rows never reached the next page");
    end

    // Full-rate single bursts with AR always ready
    begin
      int start;
      int count;
      $display("gather_issue: back-to-back bursts");
      ready_percent = 100;
      hold_traffic = 1;
      free_delay_max = 0;
      count = bursts_seen;
      for (int q = 0; q < NQ; q++) begin
        jobs[q][0].window.fmt = ELEM_BF16;
        jobs[q][0].window.dim = 11'd32;
        jobs[q][0].window.base[5:0] = '0;
        jobs[q][0].window.stride = 24'd64;
      end
      for (int q = 0; q < NQ; q++) begin
        job.fields = jobs[q][0];
        job.qid = QUEUE_W'(q);
        job.slot = '0;
        job.valid = 1'b1;
        @(negedge clk);
      end
      job.valid = 1'b0;
      for (int i = 0; i < 200; i++) make_grant(i % NQ, 0, 0, 0, 0);
      hold_traffic = 0;
      start = cycle;
      wait_idle();
      $display("gather_issue: %0d single-beat bursts in %0d cycles", bursts_seen - count,
               cycle - start);
      if (cycle - start > 200 + 30) fail("issue rate below one burst per cycle");
    end

    // Hold every ID a long time, so grants wait for the pool
    begin
      int count;
      $display("gather_issue: IDs held up to 300 cycles");
      free_delay_max = 300;
      count = pool_waits;
      for (int i = 0; i < 120; i++) make_grant(i % NQ, 0, 0, 0, 0);
      wait_idle();
      $display("gather_issue: %0d cycles with a grant waiting for free IDs", pool_waits - count);
      if (pool_waits == count) fail("grants never waited for a free ID");
    end

    // Random traffic with backpressure, aborts and a reset
    for (int phase = 0; phase < 12; phase++) begin
      ready_percent  = (phase % 3 == 0) ? 100 : (phase % 3 == 1) ? 50 : 10;
      free_delay_max = (phase % 4 == 0) ? 0 : (phase % 4 == 1) ? 4 : (phase % 4 == 2) ? 30 : 120;

      // A job slot is dispatched again only once its earlier job has left
      wait_idle();
      for (int q = 0; q < NQ; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if ($urandom_range(0, 1) == 1) dispatch(q, j, $urandom_range(0, 3));
        end
      end
      if (phase % 4 == 2) begin
        int q;
        int j;
        q = $urandom_range(0, NQ - 1);
        j = $urandom_range(0, 1);
        abort.jobs[q][j] = 1'b1;
        random_grants(GRANTS / 12);
        while (!abort.drained[DRAIN_GATHER][q]) @(negedge clk);
        abort.jobs[q][j] = 1'b0;
      end else if (phase == 7) begin
        random_grants(GRANTS / 24);
        $display("gather_issue: reset in mid-traffic at cycle %0d", cycle);
        do_reset();
        random_grants(GRANTS / 24);
      end else begin
        random_grants(GRANTS / 12);
      end
      $display("gather_issue: phase %0d, %0d grants, %0d bursts, %0d empty, %0d faults", phase,
               grants_sent, bursts_seen, empties_seen, faults_seen);
    end
    wait_idle();
    $display("gather_issue: %0d bursts, %0d requests crossing 4 KB or split, %0d resets",
             bursts_seen, crossings, resets);
    $display("gather_issue: bursts on the row's first and second page: %0d, %0d", page_bursts[0],
             page_bursts[1]);
    $display(
        "gather_issue: %0d IDs reused from the pool, %0d freed in the cycle after their AR, at most %0d in use",
        reused, quick_frees, most_in_flight);
    if (faults_seen == 0 || empties_seen == 0 || crossings == 0) fail("a stimulus class never ran");
    if (reused == 0 || quick_frees == 0 || most_in_flight != TAGS)
      fail("an ID pool case never ran");
    if (page_bursts[1] == 0) fail("no burst on the page after the row start");
    $display("PASS: gather_issue");
    $finish;
  end

endmodule
