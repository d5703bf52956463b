// Descriptor fetch testbench

module tb_desc_fetch;
  timeunit 1ns; timeprecision 1ps;

  import hgm_pkg::*;

  localparam int NUM_QUEUES = 4;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int PHASE_TIMEOUT = 40_000;
  localparam int MIN_LATENCY = 4;
  localparam int MAX_LATENCY = 60;

  import "DPI-C" function int unsigned hgm_const(input string name);
  import "DPI-C" function int unsigned hgm_desc_word(
    input int unsigned control,
    input int unsigned rows,
    input longint unsigned rowptr_addr,
    input longint unsigned col_addr,
    input longint unsigned val_addr,
    input longint unsigned out_addr,
    input int unsigned out_stride,
    input int unsigned reserved_index,
    input int unsigned reserved_value,
    input int word
  );

  logic clk;
  logic rst_n;

  hgm_cfg_if #(.NUM_QUEUES(NUM_QUEUES)) cfg ();
  hgm_status_if #(.NUM_QUEUES(NUM_QUEUES)) status ();
  hgm_mem_rd_if mem_rd ();
  hgm_job_if job ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();
  hgm_record_if record ();

  hgm_desc_fetch #(
      .NUM_QUEUES(NUM_QUEUES)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.fetch),
      .status(status.fetch_src),
      .mem_rd(mem_rd.client),
      .job   (job.src),
      .fault (fault.src),
      .abort (abort.fetch),
      .record(record.watch)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Header constants
  int unsigned MODE_MASK;
  int unsigned WEIGHTED;
  int unsigned OUT_BF16;
  int unsigned WINDOW_SHIFT;
  int unsigned WINDOW_MASK;
  int unsigned TAG_SHIFT;
  int unsigned FAULT_MODE;
  int unsigned FAULT_WINDOW;
  int unsigned FAULT_ALIGN;
  int unsigned FAULT_RANGE;
  int unsigned FAULT_CAP;
  int unsigned FAULT_READ;
  int unsigned ST_DISABLED;
  int unsigned ST_ACTIVE;
  int unsigned ST_ABORTING;
  int unsigned ST_FAULTED;
  int unsigned ST_RESETTING;

  typedef struct {
    logic [31:0] control;
    logic [31:0] rows;
    logic [63:0] rowptr;
    logic [63:0] col;
    logic [63:0] val;
    logic [63:0] out;
    logic [31:0] stride;
    int unsigned reserved_index;
    logic [31:0] reserved_value;
    int error_beat;
  } desc_s;

  typedef struct {
    int unsigned index;
    int slot;
    bit bad;
    bit aborted;
  } live_s;

  typedef struct {
    logic [63:0] addr;
    int tag;
    int queue_index;
    longint due;
    int beat;
  } read_s;

  // Software side: rings, windows and caps
  logic [63:0] ring_base[NUM_QUEUES];
  logic [3:0] ring_log[NUM_QUEUES];
  logic [15:0] tail[NUM_QUEUES];
  bit enable[NUM_QUEUES];
  logic [15:0] cap[NUM_QUEUES][4];
  window_t win[NUM_QUEUES][WINDOWS];
  bit quiesce;
  desc_s posted[NUM_QUEUES][int];

  // Memory model
  logic [255:0] mem_beat[logic [63:0]];
  int mem_error_beat[logic [63:0]];
  read_s reads[$];
  int ar_ready_percent;
  int r_gap_percent;
  int quiesce_age;
  bit quiesce_seen;
  int disable_age[NUM_QUEUES];

  // Fault manager and output writer model
  int unsigned qstate[NUM_QUEUES];
  live_s live[NUM_QUEUES][$];
  logic [15:0] model_head[NUM_QUEUES];
  logic [15:0] head_expect[NUM_QUEUES];
  int unsigned expected_next[NUM_QUEUES];
  int abort_phase[NUM_QUEUES];
  int abort_wait[NUM_QUEUES];
  int abort_request[NUM_QUEUES];
  longint abort_cycle[NUM_QUEUES];
  int late_dispatches;
  int outcome_abort_percent;
  int abort_latency[NUM_QUEUES];
  bit reset_request[NUM_QUEUES];
  bit release_pending[NUM_QUEUES];
  int complete_percent;
  bit auto_resume;
  bit auto_post;
  int bad_percent;
  int error_percent;
  int post_budget[NUM_QUEUES];
  int dispatched[NUM_QUEUES];
  int faulted_count[NUM_QUEUES];
  bit desc_fault_wait[NUM_QUEUES];
  int refetch_checks;

  // Return buffer fences: cycles each job slot stays fenced, random holds on
  // free slots, holds left by aborted jobs, and what the fetcher did about them
  int fence_hold[NUM_QUEUES][JOB_SLOTS];
  int fence_percent;
  int fence_max;
  int abort_fence_min;
  int abort_fence_max;
  int fence_wait_cycles;
  int fence_refetches;
  int fenced_dispatches;
  int fence_fell[NUM_QUEUES][JOB_SLOTS];

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_DRAIN = 1;
  localparam int PHASE_RECORD = 2;
  localparam int PHASE_RESET_DRAIN = 3;

  longint cycle;
  int checks;

  function automatic void fail(input string reason);
    $display("FAIL: desc_fetch %s", reason);
    $fatal(1);
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    end
  end

  function automatic void load_constants();
    MODE_MASK = hgm_const("HGM_DESC_MODE_MASK");
    WEIGHTED = hgm_const("HGM_DESC_WEIGHTED");
    OUT_BF16 = hgm_const("HGM_DESC_OUT_BF16");
    WINDOW_SHIFT = hgm_const("HGM_DESC_WINDOW_SHIFT");
    WINDOW_MASK = hgm_const("HGM_DESC_WINDOW_MASK");
    TAG_SHIFT = hgm_const("HGM_DESC_TAG_SHIFT");
    FAULT_MODE = hgm_const("HGM_FAULT_DESC_MODE");
    FAULT_WINDOW = hgm_const("HGM_FAULT_DESC_WINDOW");
    FAULT_ALIGN = hgm_const("HGM_FAULT_DESC_ALIGN");
    FAULT_RANGE = hgm_const("HGM_FAULT_DESC_RANGE");
    FAULT_CAP = hgm_const("HGM_FAULT_DESC_CAP");
    FAULT_READ = hgm_const("HGM_FAULT_DESC_READ");
    ST_DISABLED = hgm_const("HGM_QSTATE_DISABLED");
    ST_ACTIVE = hgm_const("HGM_QSTATE_ACTIVE");
    ST_ABORTING = hgm_const("HGM_QSTATE_ABORTING");
    ST_FAULTED = hgm_const("HGM_QSTATE_FAULTED");
    ST_RESETTING = hgm_const("HGM_QSTATE_RESETTING");
  endfunction

  // Drive configuration and fault-manager outputs
  function automatic void drive_cfg();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cfg.enable[q] = enable[q];
      cfg.tail[q] = tail[q];
      abort.state[q] = qstate_e'(qstate[q]);
    end
    cfg.quiesce = quiesce;
  endfunction

  // Answer every lookup from a register, as the register block does
  always_ff @(posedge clk) begin
    cfg.ring_base <= ring_base[cfg.ring_queue][ADDR_W-1:6];
    cfg.ring_log <= ring_log[cfg.ring_queue];
    cfg.format_dim <= win[cfg.format_queue][cfg.format_window].dim;
    cfg.format_fmt <= win[cfg.format_queue][cfg.format_window].fmt;
    cfg.format_valid <= win[cfg.format_queue][cfg.format_window].valid;
    cfg.cap_beats <= cap[cfg.cap_queue][0];
    cfg.cap_slots <= cap[cfg.cap_queue][1];
    cfg.cap_acc <= cap[cfg.cap_queue][2];
    cfg.cap_chunks <= cap[cfg.cap_queue][3];
    cfg.dispatch_setting <= win[cfg.dispatch_queue][cfg.dispatch_window];
  end

  // Largest request of a window as the interface defines it
  function automatic int spec_max_beats(int dim, int fmt);
    int esize;
    int elems;

    esize = (fmt == 0) ? 4 : (fmt == 3) ? 1 : 2;
    elems = (dim > 256) ? 256 : dim;
    if (fmt == 3 && dim > 256) return 7;
    if (fmt == 3) return (68 + dim + 63) / 64;
    return (60 + elems * esize + 63) / 64;
  endfunction

  // Exact worst case by enumeration, which the spec value must cover
  function automatic int exact_max_beats(int dim, int fmt);
    int esize;
    int best;

    esize = (fmt == 0) ? 4 : (fmt == 3) ? 1 : 2;
    best  = 0;
    for (int offset = 0; offset < 64; offset += 4) begin
      for (int s = 0; s * 256 < dim; s++) begin
        int elems;
        int beats;

        elems = (dim - 256 * s > 256) ? 256 : dim - 256 * s;
        if (fmt == 3 && s == 0) beats = (offset + 8 + elems + 63) / 64;
        else if (fmt == 3) beats = (offset + 8 + 63) / 64 + ((offset + 8) % 64 + elems + 63) / 64;
        else beats = (offset + elems * esize + 63) / 64;
        if (beats > best) best = beats;
      end
    end
    return best;
  endfunction

  function automatic int acc_class(int dim);
    int elems;

    elems = (dim > 256) ? 256 : dim;
    for (int c = 0; c < 4; c++) begin
      if ((32 << c) >= elems) return c;
    end
    return 3;
  endfunction

  // Every fault code that applies to a descriptor
  function automatic void expected_codes(input desc_s d, input int q, output int codes[$]);
    window_t w;
    int dim;
    int osize;
    logic [127:0] rowptr_end;
    logic [127:0] out_end;
    logic [31:0] reserved_bits;
    int beats;

    codes = {};
    if (d.error_beat >= 0) begin
      codes.push_back(FAULT_READ);
      return;
    end
    reserved_bits = ~(MODE_MASK | WEIGHTED | OUT_BF16 | (WINDOW_MASK << WINDOW_SHIFT)
                      | (32'hFFFF << TAG_SHIFT));
    if ((d.control & MODE_MASK) > 2 || (d.control & reserved_bits) != 0
        || (d.reserved_index < 5 && d.reserved_value != 0)) begin
      codes.push_back(FAULT_MODE);
    end
    w   = win[q][(d.control>>WINDOW_SHIFT)&WINDOW_MASK];
    dim = int'(w.dim);
    if (!w.valid || dim < 4 || dim > 1024) codes.push_back(FAULT_WINDOW);
    if (d.rowptr[1:0] != 0 || d.col[1:0] != 0 || d.val[1:0] != 0 || d.out[1:0] != 0
        || d.stride[1:0] != 0) begin
      codes.push_back(FAULT_ALIGN);
    end
    osize = ((d.control & OUT_BF16) != 0) ? 2 : 4;
    rowptr_end = 128'(d.rowptr) + (128'(d.rows) + 1) * 4;
    out_end = 128'(d.out) + 128'(d.rows - 1) * 128'(d.stride) + 128'(dim * osize);
    if ((d.rows > 1 && d.stride < 32'(dim * osize)) || rowptr_end > (128'd1 << 64)
        || (d.rows != 0 && out_end > (128'd1 << 64))) begin
      codes.push_back(FAULT_RANGE);
    end
    beats = spec_max_beats(dim, int'(w.fmt));
    if (beats > int'(cap[q][0]) || beats > int'(cap[q][1]) || (1 << acc_class(
            dim
        )) > int'(cap[q][2]) || cap[q][3] < 2) begin
      codes.push_back(FAULT_CAP);
    end
  endfunction

  // Store a descriptor in the ring and ring the doorbell
  function automatic void post(input int q, input desc_s d);
    logic [ 63:0] addr;
    logic [255:0] beats[2];

    addr = ring_base[q] + 64'((tail[q] & ((16'd1 << ring_log[q]) - 1)) * 64);
    for (int b = 0; b < 2; b++) begin
      for (int word = 0; word < 8; word++) begin
        beats[b][32*word+:32] = hgm_desc_word(
            d.control,
            d.rows,
            d.rowptr,
            d.col,
            d.val,
            d.out,
            d.stride,
            d.reserved_index,
            d.reserved_value,
            8 * b + word
        );
      end
      mem_beat[(addr>>5)+64'(b)] = beats[b];
    end
    mem_error_beat[addr>>6]  = d.error_beat;
    posted[q][int'(tail[q])] = d;
    tail[q]++;
    drive_cfg();
  endfunction

  // A valid descriptor with random fields and a job tag tied to its index
  function automatic desc_s good_desc(input int q);
    desc_s d;
    int w;
    int dim;
    int osize;
    int index;

    index = int'(tail[q]);
    w = $urandom_range(0, 2);
    dim = int'(win[q][w].dim);
    d.control = $urandom_range(0, 2) | ($urandom_range(0, 1) ? WEIGHTED : 0) |
        ($urandom_range(0, 1) ? OUT_BF16 : 0) | (w << WINDOW_SHIFT) | (index << TAG_SHIFT);
    osize = ((d.control & OUT_BF16) != 0) ? 2 : 4;
    d.rows = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, 5000);
    d.rowptr = {$urandom(), $urandom()} & 64'h0000_FFFF_FFFF_FFFC;
    d.col = {$urandom(), $urandom()} & ~64'h3;
    d.val = {$urandom(), $urandom()} & ~64'h3;
    d.out = {16'h0, $urandom_range(0, 16'hFFFF), $urandom()} & ~64'h3;
    d.stride = 32'((dim * osize + 3) / 4 * 4 + 4 * $urandom_range(0, 64));
    d.reserved_index = 5;
    d.reserved_value = 0;
    d.error_beat = -1;
    return d;
  endfunction

  // A descriptor with one defect of the requested kind
  function automatic desc_s bad_desc(input int q, input int kind);
    desc_s d;
    int dim;

    d   = good_desc(q);
    dim = int'(win[q][(d.control>>WINDOW_SHIFT)&WINDOW_MASK].dim);
    unique case (kind)
      0: d.control = (d.control & ~MODE_MASK) | 3;
      1: d.control |= 32'h1 << $urandom_range(6, 15);
      2: begin
        d.reserved_index = $urandom_range(0, 4);
        d.reserved_value = 32'h1 << $urandom_range(0, 31);
      end
      3: d.control = (d.control & ~(WINDOW_MASK << WINDOW_SHIFT)) | (3 << WINDOW_SHIFT);
      4: d.rowptr |= 64'($urandom_range(1, 3));
      5: d.col |= 64'($urandom_range(1, 3));
      6: d.val |= 64'($urandom_range(1, 3));
      7: d.out |= 64'($urandom_range(1, 3));
      8: d.stride |= 32'($urandom_range(1, 3));
      9: begin
        d.rows   = $urandom_range(2, 100);
        d.stride = 32'(dim * (((d.control & OUT_BF16) != 0) ? 2 : 4) / 4 * 4 - 4);
      end
      // Start the output within 8 bytes of the top, so that any stride and
      // dimension runs past 2^64
      10: begin
        d.rows = $urandom_range(2, 100);
        d.out  = 64'h0 - 64'(4 * $urandom_range(1, 2));
      end
      11: begin
        d.rows = 32'hFFFF_FFFF;
        d.rowptr = 64'hFFFF_FFFF_0000_0000;
        d.stride = 32'(dim * 4);
        d.out = 64'h1000;
      end
      default: d.error_beat = $urandom_range(0, 1);
    endcase
    return d;
  endfunction

  // Memory model: accept reads, answer out of order with interleaved beats
  always @(negedge clk) begin
    if (rst_n && mem_rd.ar_valid && mem_rd.ar_ready) begin
      read_s request;
      int q;
      logic [63:0] span;

      q = int'(mem_rd.ar_queue);
      span = 64'd64 << ring_log[q];
      if (mem_rd.ar_len != 8'd1 || mem_rd.ar_addr[5:0] != 0
          || mem_rd.ar_addr - ring_base[q] >= span) begin
        fail($sformatf(
             "queue %0d read 0x%016x len %0d is not a descriptor of its ring",
             q,
             mem_rd.ar_addr,
             mem_rd.ar_len
             ));
      end
      foreach (reads[i]) begin
        if (reads[i].tag == int'(mem_rd.ar_tag)) fail("read tag reused while outstanding");
      end
      if (quiesce && quiesce_age > 64) fail("descriptor read issued while quiescing");
      if (!enable[q] && disable_age[q] > 64) fail("descriptor read issued on a disabled queue");
      request.addr = mem_rd.ar_addr;
      request.tag = int'(mem_rd.ar_tag);
      request.queue_index = q;
      request.due = cycle + longint'($urandom_range(MIN_LATENCY, MAX_LATENCY));
      request.beat = 0;
      reads.push_back(request);
      checks++;
    end
  end

  always @(posedge clk) begin
    #0.1;
    mem_rd.ar_ready = $urandom_range(1, 100) <= ar_ready_percent;
    mem_rd.r_valid = 1'b0;
    quiesce_age = quiesce ? quiesce_age + 1 : 0;
    for (int q = 0; q < NUM_QUEUES; q++) disable_age[q] = enable[q] ? 0 : disable_age[q] + 1;
    if (!rst_n) begin
      reads = {};
    end else if ($urandom_range(1, 100) > r_gap_percent) begin
      int ready[$];

      ready = {};
      foreach (reads[i]) begin
        if (reads[i].due <= cycle) ready.push_back(i);
      end
      if (ready.size() != 0) begin
        int pick;
        logic [63:0] addr;
        int error_beat;

        pick = ready[$urandom_range(0, ready.size()-1)];
        addr = reads[pick].addr + 64'(32 * reads[pick].beat);
        error_beat = mem_error_beat.exists(reads[pick].addr >> 6) ?
            mem_error_beat[reads[pick].addr>>6] : -1;
        mem_rd.r_valid = 1'b1;
        mem_rd.r_tag = MEM_TAG_W'(reads[pick].tag);
        mem_rd.r_data = mem_beat.exists(addr >> 5) ? mem_beat[addr>>5] : {8{$urandom()}};
        mem_rd.r_last = reads[pick].beat == 1;
        mem_rd.r_resp = (error_beat == reads[pick].beat) ? RESP_SLVERR : RESP_OKAY;
        if (reads[pick].beat == 1) reads.delete(pick);
        else reads[pick].beat = 1;
      end
    end
  end

  // Check one dispatched job against the descriptor software posted
  function automatic void check_dispatch(input int q, input int slot, input job_t fields,
                                         input bit late);
    desc_s d;
    int codes[$];
    window_t w;
    int dim;

    if (!late && qstate[q] != ST_ACTIVE && qstate[q] != ST_DISABLED)
      fail($sformatf("queue %0d dispatched while stopped", q));
    if (desc_fault_wait[q]) fail($sformatf("queue %0d dispatched behind a faulted descriptor", q));
    if (int'(fields.desc_index) != int'(expected_next[q] & 16'hFFFF)) begin
      fail($sformatf(
           "queue %0d dispatched index %0d, expected %0d",
           q,
           fields.desc_index,
           expected_next[q] & 16'hFFFF
           ));
    end
    if (!posted[q].exists(int'(fields.desc_index))) fail("dispatched an index never posted");
    if (live[q].size() >= JOB_SLOTS) fail($sformatf("queue %0d has more than two jobs", q));
    foreach (live[q][i]) begin
      if (live[q][i].slot == slot) fail($sformatf("queue %0d slot %0d used twice", q, slot));
    end
    d = posted[q][int'(fields.desc_index)];
    expected_codes(d, q, codes);
    if (codes.size() != 0) begin
      fail($sformatf(
           "queue %0d index %0d dispatched although code 0x%02x applies",
           q,
           fields.desc_index,
           codes[0]
           ));
    end
    w   = win[q][(d.control>>WINDOW_SHIFT)&WINDOW_MASK];
    dim = int'(w.dim);
    if (fields.job_tag !== 16'(d.control >> TAG_SHIFT) || fields.mode !== mode_e'(d.control & MODE_MASK)
        || fields.weighted !== ((d.control & WEIGHTED) != 0)
        || fields.out_fmt !== out_fmt_e'((d.control & OUT_BF16) != 0)
        || fields.window_index !== WINDOW_W'((d.control >> WINDOW_SHIFT) & WINDOW_MASK)
        || fields.window !== w || fields.rows !== d.rows || fields.rowptr_addr !== d.rowptr
        || fields.col_addr !== d.col || fields.val_addr !== d.val || fields.out_addr !== d.out
        || fields.out_stride !== d.stride) begin
      fail($sformatf(
           "queue %0d index %0d job fields differ from the descriptor", q, fields.desc_index));
    end
    if (int'(fields.last_slice) != (dim - 1) / 256 || int'(fields.max_beats) != spec_max_beats(
            dim, int'(w.fmt)
        ) || int'(fields.max_acc_class) != acc_class(
            dim
        )) begin
      fail($sformatf(
           "queue %0d index %0d sizes: slice %0d beats %0d class %0d",
           q,
           fields.desc_index,
           fields.last_slice,
           fields.max_beats,
           fields.max_acc_class
           ));
    end
    if (spec_max_beats(dim, int'(w.fmt)) < exact_max_beats(dim, int'(w.fmt))) begin
      fail("spec beat bound below the exact worst case");
    end
    checks++;
  endfunction

  function automatic void check_bad(input int q, input int slot, input int index, input int code,
                                    input bit late);
    int codes [$];
    bit found;

    if (!late && qstate[q] != ST_ACTIVE && qstate[q] != ST_DISABLED)
      fail($sformatf("queue %0d faulted a descriptor while stopped", q));
    if (desc_fault_wait[q])
      fail($sformatf("queue %0d faulted a descriptor behind a faulted descriptor", q));
    if (index != int'(expected_next[q] & 16'hFFFF)) begin
      fail($sformatf("queue %0d faulted index %0d, expected %0d", q, index, expected_next[q]));
    end
    if (live[q].size() >= JOB_SLOTS) fail($sformatf("queue %0d has more than two jobs", q));
    foreach (live[q][i]) begin
      if (live[q][i].slot == slot) fail($sformatf("queue %0d slot %0d used twice", q, slot));
    end
    expected_codes(posted[q][index], q, codes);
    found = 1'b0;
    foreach (codes[i]) if (codes[i] == code) found = 1'b1;
    if (!found) begin
      fail($sformatf(
           "queue %0d index %0d fault code 0x%02x, expected one of %p", q, index, code, codes));
    end
    checks++;
  endfunction

  // Monitor: sample in mid-cycle what the next edge will take
  always @(negedge clk) begin
    if (rst_n) begin
      if (job.valid && job.bad_valid) fail("dispatch and bad descriptor in one cycle");
      if ((job.valid || job.bad_valid) && abort.fence[job.qid][job.slot]) begin
        fail($sformatf("queue %0d dispatched into fenced slot %0d", job.qid, job.slot));
      end
      if ((job.valid || job.bad_valid) && fence_fell[job.qid][job.slot] >= 0
          && cycle - fence_fell[job.qid][job.slot] < 40) begin
        fenced_dispatches++;
      end
      if ((dut.entry_used & dut.entry_landed & ~dut.entry_started & dut.entry_fenced) != '0) begin
        fence_wait_cycles++;
      end
      if (dut.final_valid && abort.fence[dut.final_queue][dut.final_slot]) fence_refetches++;
      if (fault.valid[FSRC_DESC] !== job.bad_valid) fail("fault report without bad_valid");

      // The outcome is registered, so a descriptor decided in the cycle before an
      // abort of its queue still leaves in the abort's first cycle. The fault manager
      // aborts it as well and records no fault for it
      if (job.valid || job.bad_valid) begin
        int q;
        bit late;

        q = int'(job.qid);
        late = (qstate[q] == ST_ABORTING || qstate[q] == ST_RESETTING) && abort_cycle[q] == cycle;
        if (job.valid) begin
          check_dispatch(q, int'(job.slot), job.fields, late);
          dispatched[q]++;
        end else begin
          if (fault.info[FSRC_DESC].qid !== job.qid || fault.info[FSRC_DESC].job !== job.slot
              || fault.info[FSRC_DESC].row !== '0 || fault.info[FSRC_DESC].nnz !== '0) begin
            fail("fault report fields differ from the slot");
          end
          check_bad(q, int'(job.slot), int'(job.fields.desc_index),
                    int'(fault.info[FSRC_DESC].code), late);
          faulted_count[q]++;
        end
        live[q].push_back('{index: job.fields.desc_index, slot: int'(job.slot),
                          bad: job.bad_valid, aborted: late});
        expected_next[q]++;
        if (late) begin
          abort.jobs[q][job.slot] = 1'b1;
          late_dispatches++;
        end else if (job.bad_valid) begin
          abort_request[q]   = int'(job.fields.desc_index);
          desc_fault_wait[q] = 1'b1;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [15:0] outstanding;

        if (status.head[q] !== head_expect[q]) begin
          fail($sformatf("queue %0d head %0d, expected %0d", q, status.head[q], head_expect[q]));
        end
        if (16'(status.fetch[q] - status.head[q]) > 16'(tail[q] - status.head[q])
            && qstate[q] != ST_RESETTING) begin
          fail($sformatf("queue %0d fetch %0d passed tail %0d", q, status.fetch[q], tail[q]));
        end
        outstanding = 0;
        foreach (reads[i]) if (reads[i].queue_index == q) outstanding++;
        if (abort.drained[DRAIN_DESC][q] && outstanding != 0) begin
          fail($sformatf(
               "queue %0d drained with %0d reads outstanding (in flight %0d, ar %0b)",
               q,
               outstanding,
               dut.in_flight[q],
               mem_rd.ar_valid
               ));
        end
        if (record.done_valid && int'(record.done_queue) == q) head_expect[q]++;
        if (abort.release_q[q] && abort.flush[q]) head_expect[q] = '0;
      end
      if (status.quiesced && ((!quiesce && !quiesce_seen) || reads.size() != 0)) begin
        fail("quiesced without quiesce or with reads in flight");
      end
      quiesce_seen = quiesce;
      if (status.quiesced) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (live[q].size() != 0) fail("quiesced with a dispatched job");
        end
      end
    end
  end

  // Start an abort of one job and every younger one
  function automatic void start_abort(input int q, input int index);
    logic [JOB_SLOTS-1:0] mask;
    bit younger;

    mask = '0;
    younger = 1'b0;
    foreach (live[q][i]) begin
      if (int'(live[q][i].index) == index) younger = 1'b1;
      if (younger) begin
        live[q][i].aborted = 1'b1;
        mask[live[q][i].slot] = 1'b1;
      end
    end
    if (!younger) return;
    abort.jobs[q] = mask;
    abort_cycle[q] = cycle;
    qstate[q] = ST_ABORTING;
    desc_fault_wait[q] = 1'b0;
    abort_phase[q] = PHASE_DRAIN;
    abort_wait[q] = $urandom_range(0, 20);
  endfunction

  // Fault manager, output writer and software, acting just after each edge
  always @(posedge clk) begin
    #0.2;
    record.done_valid = 1'b0;
    record.done_fault = 1'b0;
    abort.release_q   = '0;
    if (rst_n) begin
      bit record_used;

      record_used = 1'b0;

      // Abort the older job of a queue in the cycle an outcome of the queue leaves,
      // as a fault from another unit would
      if ((dut.out_dispatch || dut.out_fault) && $urandom_range(
              1, 100
          ) <= outcome_abort_percent) begin
        int q;

        q = int'(dut.out_queue);
        if (abort_phase[q] == PHASE_IDLE && abort_request[q] < 0 && !release_pending[q]
            && (qstate[q] == ST_ACTIVE || qstate[q] == ST_DISABLED) && live[q].size() != 0
            && !live[q][0].bad) begin
          start_abort(q, int'(live[q][0].index));
        end
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (release_pending[q]) begin
          release_pending[q] = 1'b0;
          abort.jobs[q] = '0;
          if (abort.flush[q]) begin
            abort.flush[q] = 1'b0;
            live[q] = {};
            model_head[q] = '0;
            expected_next[q] = 0;
            tail[q] = '0;
            enable[q] = 1'b0;
            qstate[q] = ST_DISABLED;
            abort_phase[q] = PHASE_IDLE;
          end
        end
        // A real fault manager reacts a few cycles late
        if (abort_request[q] >= 0 && abort_phase[q] == PHASE_IDLE
            && (qstate[q] == ST_ACTIVE || qstate[q] == ST_DISABLED)) begin
          if (abort_latency[q] > 0) begin
            abort_latency[q]--;
          end else begin
            start_abort(q, abort_request[q]);
            abort_request[q] = -1;
            abort_latency[q] = $urandom_range(0, 3);
          end
        end
        if (reset_request[q] && abort_phase[q] == PHASE_IDLE) begin
          reset_request[q] = 1'b0;
          foreach (live[q][i]) live[q][i].aborted = 1'b1;
          abort.jobs[q] = '1;
          abort.flush[q] = 1'b1;
          abort_cycle[q] = cycle;
          qstate[q] = ST_RESETTING;
          abort_phase[q] = PHASE_RESET_DRAIN;
          abort_wait[q] = $urandom_range(0, 20);
        end
        if ((abort_phase[q] == PHASE_DRAIN || abort_phase[q] == PHASE_RESET_DRAIN)
            && abort.drained[DRAIN_DESC][q]) begin
          if (abort_wait[q] > 0) begin
            abort_wait[q]--;
          end else begin
            abort.release_q[q] = 1'b1;
            release_pending[q] = 1'b1;

            // Records of the aborted jobs may stay in the ring after the drain
            for (int j = 0; j < JOB_SLOTS; j++) begin
              if (abort.jobs[q][j] && abort_fence_max > 0) begin
                fence_hold[q][j] = $urandom_range(abort_fence_min, abort_fence_max);
              end
            end
            abort_phase[q] = (abort_phase[q] == PHASE_DRAIN) ? PHASE_RECORD : PHASE_IDLE;
          end
        end
        if (abort_phase[q] == PHASE_RECORD && !record_used && live[q].size() != 0
            && live[q][0].aborted) begin
          record.done_valid = 1'b1;
          record.done_queue = QUEUE_W'(q);
          record.done_job = JSLOT_W'(live[q][0].slot);
          record.done_fault = 1'b1;
          record_used = 1'b1;
          live[q] = {};
          model_head[q]++;
          qstate[q] = ST_FAULTED;
          abort_phase[q] = PHASE_IDLE;
        end else if (qstate[q] == ST_FAULTED && auto_resume && $urandom_range(0, 30) == 0) begin
          qstate[q] = ST_ACTIVE;
          expected_next[q] = int'(model_head[q]);
          refetch_checks++;
        end
      end

      // Fence the free slots of a random queue, the ones the fetcher uses next
      if ($urandom_range(1, 1000) <= fence_percent) begin
        int q;

        q = $urandom_range(0, NUM_QUEUES - 1);
        for (int j = 0; j < JOB_SLOTS; j++) begin
          bit used;

          used = (dut.out_dispatch || dut.out_fault) && int'(dut.out_queue) == q
              && int'(dut.out_slot) == j;
          foreach (live[q][i]) if (live[q][i].slot == j) used = 1'b1;
          if (!used && $urandom_range(0, 2) != 0) fence_hold[q][j] = $urandom_range(1, fence_max);
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (abort.fence[q][j] && fence_hold[q][j] == 0) fence_fell[q][j] = int'(cycle);
          abort.fence[q][j] = fence_hold[q][j] > 0;
          if (fence_hold[q][j] > 0) fence_hold[q][j]--;
        end
      end

      // Complete the oldest job of one queue, starting the search anywhere
      if (!record_used && $urandom_range(1, 100) <= complete_percent) begin
        int start;

        start = $urandom_range(0, NUM_QUEUES - 1);
        for (int offset = 0; offset < NUM_QUEUES; offset++) begin
          int q;

          q = (start + offset) % NUM_QUEUES;
          if (!record_used && live[q].size() != 0 && !live[q][0].aborted && !live[q][0].bad) begin
            record.done_valid = 1'b1;
            record.done_queue = QUEUE_W'(q);
            record.done_job = JSLOT_W'(live[q][0].slot);
            record.done_fault = 1'b0;
            record_used = 1'b1;
            void'(live[q].pop_front());
            model_head[q]++;
          end
        end
      end

      // Software posts more work
      if (auto_post) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (post_budget[q] > 0 && enable[q] && qstate[q] != ST_RESETTING
              && 32'(16'(tail[q] - model_head[q])) < (32'd1 << ring_log[q])
              && $urandom_range(
                  0, 3
              ) == 0) begin
            int roll;

            roll = $urandom_range(1, 100);
            if (roll <= bad_percent) post(q, bad_desc(q, $urandom_range(0, 11)));
            else if (roll <= bad_percent + error_percent) post(q, bad_desc(q, 12));
            else post(q, good_desc(q));
            post_budget[q]--;
          end
        end
      end
    end
    drive_cfg();
  end

  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.3;
  endtask

  // Wait until every queue has used up its budget and finished its jobs
  task automatic wait_settled(input string phase);
    int waited;

    waited = 0;
    forever begin
      bit busy;

      busy = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if ((auto_post && post_budget[q] != 0) || live[q].size() != 0 || abort_phase[q] != PHASE_IDLE
            || (enable[q] && qstate[q] == ST_ACTIVE && 16'(tail[q] - model_head[q]) != 0)
            || qstate[q] == ST_FAULTED || abort_request[q] >= 0 || reset_request[q]) begin
          busy = 1'b1;
        end
      end
      if (!busy && reads.size() == 0) break;
      step(1);
      waited++;
      if (waited > PHASE_TIMEOUT) fail($sformatf("%s did not settle", phase));
    end
    step(12);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (status.busy[q]) fail($sformatf("%s: queue %0d still busy", phase, q));
      if (qstate[q] == ST_ACTIVE && status.fetch[q] !== model_head[q]) begin
        fail($sformatf("%s: queue %0d fetch %0d, head %0d", phase, q, status.fetch[q], model_head[q]
             ));
      end
    end
  endtask

  function automatic void setup_queue(input int q, input logic [63:0] base, input int log_size);
    ring_base[q] = base;
    ring_log[q] = 4'(log_size);
    tail[q] = model_head[q];
    enable[q] = 1'b1;
    dispatched[q] = 0;
    faulted_count[q] = 0;
    qstate[q] = ST_ACTIVE;
    for (int c = 0; c < 4; c++) cap[q][c] = 16'hFFFF;
    win[q][0] = '{
        base: 64'h1000_0000,
        rows: 32'd1000,
        stride: 24'd4096,
        dim: 11'($urandom_range(4, 1024)),
        fmt: elem_fmt_e'($urandom_range(0, 3)),
        valid: 1'b1
    };
    win[q][1] = '{
        base: 64'h2000_0000,
        rows: 32'd50,
        stride: 24'd4096,
        dim: 11'd1024,
        fmt: ELEM_FP32,
        valid: 1'b1
    };
    win[q][2] = '{
        base: 64'h3000_0000,
        rows: 32'd7,
        stride: 24'd1024,
        dim: 11'($urandom_range(0, 1) ? $urandom_range(4, 256) : $urandom_range(257, 1024)),
        fmt: ELEM_INT8,
        valid: 1'b1
    };
    win[q][3] = '{
        base: 64'h4000_0000,
        rows: 32'd7,
        stride: 24'd1024,
        dim: 11'd600,
        fmt: ELEM_INT8,
        valid: 1'b0
    };
    drive_cfg();
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      live[q] = {};
      model_head[q] = '0;
      head_expect[q] = '0;
      expected_next[q] = 0;
      abort_phase[q] = PHASE_IDLE;
      abort_request[q] = -1;
      abort_latency[q] = 0;
      desc_fault_wait[q] = 1'b0;
      disable_age[q] = 0;
      reset_request[q] = 1'b0;
      release_pending[q] = 1'b0;
      qstate[q] = ST_DISABLED;
      enable[q] = 1'b0;
      tail[q] = '0;
      post_budget[q] = 0;
      abort.jobs[q] = '0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        fence_hold[q][j]  = 0;
        fence_fell[q][j]  = -1;
        abort.fence[q][j] = 1'b0;
      end
    end
    abort.flush = '0;
    abort.release_q = '0;
    record.done_valid = 1'b0;
    reads = {};
    quiesce = 1'b0;
    drive_cfg();
  endfunction

  // Ring wrap on one queue with a four-entry ring
  task automatic test_ring_wrap();
    setup_queue(0, 64'h0000_0000_8000_0000, 2);
    complete_percent = 40;
    for (int i = 0; i < 40; i++) begin
      while (16'(tail[0] - model_head[0]) >= 16'd4) step(1);
      post(0, good_desc(0));
      step($urandom_range(0, 6));
    end
    wait_settled("ring wrap");
    if (dispatched[0] != 40) fail($sformatf("ring wrap dispatched %0d of 40", dispatched[0]));
  endtask

  // Every validation fault, each followed by resume and a good descriptor
  task automatic test_validation();
    int previous;

    setup_queue(1, 64'h0000_0001_0000_0040, 4);
    cap[1][3] = 16'd2;
    auto_resume = 1'b1;
    complete_percent = 60;
    for (int kind = 0; kind <= 12; kind++) begin
      previous = faulted_count[1];
      post(1, bad_desc(1, kind));
      post(1, good_desc(1));
      wait_settled($sformatf("validation kind %0d", kind));
      if (faulted_count[1] != previous + 1) fail($sformatf("defect kind %0d not faulted", kind));
    end

    // Limits that are still valid
    previous = faulted_count[1];
    for (int kind = 0; kind < 5; kind++) begin
      desc_s d;
      int row_bytes;

      d = good_desc(1);
      d.control = (d.control & ~(WINDOW_MASK << WINDOW_SHIFT)) | (1 << WINDOW_SHIFT);
      row_bytes = ((d.control & OUT_BF16) != 0) ? 2048 : 4096;
      d.stride = 32'(row_bytes);
      unique case (kind)
        0: begin
          d.rows   = 2;
          d.stride = 32'(row_bytes);
        end
        1: begin
          d.rows   = 1;
          d.stride = 0;
        end
        2: begin
          d.rows = 0;
          d.out  = 64'hFFFF_FFFF_FFFF_FFFC;
        end
        3: begin
          d.rows = 1;
          d.out  = 64'h0 - 64'(row_bytes);
        end
        default: begin
          d.rows   = 32'hFFFF_FFFE;
          d.rowptr = 64'hFFFF_FFFC_0000_0000;
        end
      endcase
      post(1, d);
    end
    wait_settled("validation limits");
    if (faulted_count[1] != previous) fail("a descriptor at a valid limit was faulted");

    // Each cap alone
    for (int c = 0; c < 4; c++) begin
      desc_s d;

      d = good_desc(1);
      d.control = (d.control & ~(WINDOW_MASK << WINDOW_SHIFT)) | (1 << WINDOW_SHIFT);
      d.stride = 32'd4096;
      previous = faulted_count[1];
      cap[1][c] = (c == 3) ? 16'd1 : (c == 2) ? 16'd7 : 16'd16;
      post(1, d);
      wait_settled($sformatf("cap %0d", c));
      if (faulted_count[1] != previous + 1) fail($sformatf("cap %0d not enforced", c));
      cap[1][c] = (c == 2) ? 16'd8 : (c == 3) ? 16'd2 : 16'd17;
      post(1, good_desc(1));
      post(1, d);
      wait_settled($sformatf("cap %0d at its limit", c));
      if (faulted_count[1] != previous + 1)
        fail($sformatf("cap %0d refused a job at the limit", c));
      cap[1][c] = 16'hFFFF;
    end
  endtask

  // Two jobs per queue, and a fault of the younger job while the older runs
  task automatic test_two_jobs();
    setup_queue(2, 64'h0000_0002_0000_0000, 3);
    complete_percent = 0;
    auto_resume = 1'b0;
    for (int i = 0; i < 4; i++) post(2, good_desc(2));
    step(400);
    if (live[2].size() != 2 || dispatched[2] != 2) fail("queue did not hold exactly two jobs");
    complete_percent = 100;
    wait_settled("two jobs");

    complete_percent = 0;
    post(2, good_desc(2));
    post(2, bad_desc(2, 0));
    post(2, good_desc(2));
    step(400);
    if (qstate[2] != ST_ABORTING || live[2].size() != 2) fail("younger fault did not abort alone");
    complete_percent = 100;
    step(200);
    if (qstate[2] != ST_FAULTED) fail("queue did not reach FAULTED");
    auto_resume = 1'b1;
    wait_settled("younger fault");
  endtask

  // An abort of a running job drops the descriptor in flight behind it
  task automatic test_abort_in_flight();
    int previous;

    setup_queue(3, 64'h0000_0003_0000_0000, 3);
    complete_percent = 0;
    auto_resume = 1'b0;
    post(3, good_desc(3));
    step(300);
    r_gap_percent = 100;
    post(3, good_desc(3));
    step(20);
    if (reads.size() != 1) fail("second descriptor read not in flight");
    abort_request[3] = int'(live[3][0].index);
    step(50);
    if (abort.drained[DRAIN_DESC][3]) fail("drained while a read is in flight");
    r_gap_percent = 30;
    step(300);
    if (qstate[3] != ST_FAULTED) fail("abort did not finish");
    previous = dispatched[3];
    auto_resume = 1'b1;
    complete_percent = 100;
    wait_settled("abort in flight");
    if (dispatched[3] != previous + 1) fail("dropped descriptor not fetched again once");
  endtask

  // Aborting the older of two dispatched jobs takes the younger with it; resume
  // fetches the younger again from head
  task automatic test_abort_two_jobs();
    int previous;

    setup_queue(2, 64'h0000_0004_0000_0000, 3);
    complete_percent = 0;
    auto_resume = 1'b0;
    post(2, good_desc(2));
    post(2, good_desc(2));
    step(300);
    if (live[2].size() != 2) fail("two jobs not dispatched before the abort");
    abort_request[2] = int'(live[2][0].index);
    step(200);
    if (qstate[2] != ST_FAULTED) fail("abort of two jobs did not finish");
    if (status.busy[2]) fail("aborted jobs still hold their slots");
    if (status.fetch[2] === model_head[2]) fail("fetch already at head before resume");
    previous = dispatched[2];
    auto_resume = 1'b1;
    complete_percent = 100;
    wait_settled("abort of two jobs");
    if (dispatched[2] != previous + 1) fail("younger aborted job not fetched again once");
  endtask

  // Queue reset under traffic clears head and fetch
  task automatic test_queue_reset();
    setup_queue(0, 64'h0000_0000_9000_0000, 5);
    complete_percent = 5;
    for (int i = 0; i < 10; i++) post(0, good_desc(0));
    step(150);
    reset_request[0] = 1'b1;
    step(400);
    if (qstate[0] != ST_DISABLED || status.head[0] !== 0 || status.fetch[0] !== 0) begin
      fail("queue reset did not clear the ring indices");
    end
    if (status.busy[0]) fail("queue busy after reset");
    enable[0] = 1'b1;
    qstate[0] = ST_ACTIVE;
    drive_cfg();
    complete_percent = 50;
    for (int i = 0; i < 6; i++) post(0, good_desc(0));
    wait_settled("queue reset");
  endtask

  // Quiesce stops new fetches, then reports quiesced once every job is done
  task automatic test_quiesce();
    int waited;

    for (int q = 0; q < NUM_QUEUES; q++)
      setup_queue(q, 64'h0000_0010_0000_0000 + 64'(q) * 64'h10000, 4);
    complete_percent = 10;
    for (int i = 0; i < 12; i++) begin
      for (int q = 0; q < NUM_QUEUES; q++) post(q, good_desc(q));
    end
    step(100);
    quiesce = 1'b1;
    drive_cfg();
    waited = 0;
    while (!status.quiesced) begin
      step(1);
      if (++waited > PHASE_TIMEOUT) fail("quiesced never reported");
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (live[q].size() != 0 || status.busy[q]) fail("quiesced while a queue is busy");
      if (status.fetch[q] !== status.head[q]) begin
        fail($sformatf(
             "queue %0d quiesced with fetch %0d, head %0d", q, status.fetch[q], status.head[q]));
      end
    end
    step(200);
    if (!status.quiesced) fail("quiesced dropped while quiesce held");
    quiesce = 1'b0;
    drive_cfg();
    complete_percent = 40;
    wait_settled("quiesce");
  endtask

  // Clearing enable while a descriptor read is in flight lets that job run to its
  // record, and a bad descriptor in flight faults the disabled queue
  task automatic test_disable();
    int previous;
    int faults;
    int waited;
    logic [15:0] head_before;

    setup_queue(1, 64'h0000_0020_0000_0000, 3);
    complete_percent = 100;
    auto_resume = 1'b0;
    r_gap_percent = 100;
    post(1, good_desc(1));
    step(20);
    if (reads.size() != 1) fail("descriptor read not in flight before the disable");
    previous = dispatched[1];
    head_before = model_head[1];
    enable[1] = 1'b0;
    qstate[1] = ST_DISABLED;
    post(1, good_desc(1));
    r_gap_percent = 30;
    step(300);
    if (dispatched[1] != previous + 1) fail("disabled queue dropped the descriptor it had counted");
    if (status.busy[1] || model_head[1] != head_before + 16'd1
        || status.fetch[1] !== model_head[1] || reads.size() != 0) begin
      fail($sformatf(
           "disabled queue: head %0d, fetch %0d, busy %0b, %0d reads",
           model_head[1],
           status.fetch[1],
           status.busy[1],
           reads.size()
           ));
    end

    // Enable again, then disable with a bad and a good descriptor in flight
    enable[1] = 1'b1;
    qstate[1] = ST_ACTIVE;
    drive_cfg();
    wait_settled("disable with a job in flight");
    if (dispatched[1] != previous + 2) fail("descriptor not fetched once after enable");
    complete_percent = 0;
    r_gap_percent = 100;
    faults = faulted_count[1];
    post(1, bad_desc(1, 0));
    post(1, good_desc(1));
    step(40);
    if (reads.size() != 2) fail("two descriptor reads not in flight before the disable");
    previous  = dispatched[1];
    enable[1] = 1'b0;
    qstate[1] = ST_DISABLED;
    drive_cfg();
    step(2);

    // A slow abort leaves the younger descriptor to land while the fault waits
    abort_latency[1] = 30;
    foreach (reads[i]) begin
      if (reads[i].addr != reads[0].addr) reads[i].due = cycle + 12;
    end
    r_gap_percent = 0;
    waited = 0;
    while (qstate[1] != ST_FAULTED) begin
      step(1);
      if (++waited > 2000) fail("bad descriptor of a disabled queue did not fault it");
    end
    if (faulted_count[1] != faults + 1 || dispatched[1] != previous) begin
      fail("disabled queue: the bad descriptor did not fault alone");
    end

    // Resume into ACTIVE, which fetches the younger descriptor again
    r_gap_percent = 30;
    complete_percent = 100;
    enable[1] = 1'b1;
    drive_cfg();
    auto_resume = 1'b1;
    wait_settled("disable with a bad descriptor in flight");
    if (dispatched[1] != previous + 1) fail("younger descriptor not fetched again once");
  endtask

  // A descriptor waits while its job slot is fenced, the next one of its queue
  // waits behind it, and a free slot without a fence is taken first
  task automatic test_fence();
    int previous;
    int refetches;
    int waited;

    setup_queue(0, 64'h0000_0070_0000_0000, 3);
    complete_percent = 0;
    auto_resume = 1'b0;
    fence_hold[0][0] = PHASE_TIMEOUT;
    fence_hold[0][1] = PHASE_TIMEOUT;
    step(2);
    previous  = fence_wait_cycles;
    refetches = fence_refetches;
    post(0, good_desc(0));
    post(0, good_desc(0));
    step(300);
    if (dispatched[0] != 0) fail("dispatched while both slots were fenced");
    if (fence_wait_cycles == previous) fail("no descriptor waited at its fence");
    if (fence_refetches != refetches) fail("a descriptor was fetched again instead of waiting");
    fence_hold[0][1] = 0;
    step(200);
    if (dispatched[0] != 0) fail("younger descriptor passed the fenced older one");
    fence_hold[0][0] = 0;
    step(60);
    if (dispatched[0] != 2) fail("descriptors not dispatched once the fence fell");
    complete_percent = 100;
    wait_settled("both slots fenced");

    // One slot fenced
    complete_percent = 0;
    fence_hold[0][0] = PHASE_TIMEOUT;
    step(2);
    previous = dispatched[0];
    post(0, good_desc(0));
    step(300);
    if (dispatched[0] != previous + 1 || live[0].size() != 1 || live[0][0].slot != 1) begin
      fail("the free slot without a fence was not used");
    end
    fence_hold[0][0] = 0;
    complete_percent = 100;
    wait_settled("one slot fenced");

    // Abort two jobs and keep their slots fenced across the resume
    complete_percent = 0;
    post(0, good_desc(0));
    post(0, good_desc(0));
    step(300);
    if (live[0].size() != 2) fail("two jobs not dispatched before the abort");
    abort_fence_min = 1500;
    abort_fence_max = 1500;
    abort_request[0] = int'(live[0][0].index);
    waited = 0;
    while (qstate[0] != ST_FAULTED) begin
      step(1);
      if (++waited > PHASE_TIMEOUT) fail("abort before the fenced resume did not finish");
    end
    abort_fence_min = 1;
    abort_fence_max = 0;
    previous = dispatched[0];
    auto_resume = 1'b1;
    while (qstate[0] != ST_ACTIVE) step(1);
    step(400);
    if (fence_hold[0][0] == 0 || fence_hold[0][1] == 0) fail("fence fell before the check");
    if (dispatched[0] != previous) fail("resumed queue dispatched into a fenced slot");
    complete_percent = 100;
    wait_settled("fence across a resume");
    if (dispatched[0] != previous + 1) fail("younger aborted job not fetched again once");
  endtask

  // Round robin across backlogged queues: when the first queue finishes its
  // sixty jobs, every other queue is close behind
  task automatic test_fairness();
    int lowest;
    int waited;

    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 64'h0000_0030_0000_0000 + 64'(q) * 64'h10000, 6);
      enable[q] = 1'b0;
      qstate[q] = ST_DISABLED;
      for (int i = 0; i < 60; i++) post(q, good_desc(q));
    end
    ar_ready_percent = 100;
    complete_percent = 100;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      enable[q] = 1'b1;
      qstate[q] = ST_ACTIVE;
    end
    drive_cfg();
    waited = 0;
    forever begin
      bit done;

      done = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) if (dispatched[q] == 60) done = 1'b1;
      if (done) break;
      step(1);
      if (++waited > PHASE_TIMEOUT) fail("fairness run stalled");
    end
    lowest = 60;
    for (int q = 0; q < NUM_QUEUES; q++) if (dispatched[q] < lowest) lowest = dispatched[q];
    if (lowest < 52) fail($sformatf("round robin: lowest queue at %0d when one finished", lowest));
    wait_settled("fairness");
  endtask

  // Random traffic with faults, resumes, resets and backpressure
  task automatic test_random();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 64'h0000_0040_0000_0000 + 64'(q) * 64'h100000, $urandom_range(0, 4));
      post_budget[q] = 150;
    end

    // Refuse the widest window on two queues only, so that neighbouring checks
    // of different queues need different caps
    cap[1][0] = 16'd16;
    cap[3][2] = 16'd7;
    auto_post = 1'b1;
    auto_resume = 1'b1;
    bad_percent = 8;
    error_percent = 4;
    fence_percent = 20;
    fence_max = 200;
    abort_fence_min = 1;
    abort_fence_max = 400;
    outcome_abort_percent = 10;
    for (int round = 0; round < 30; round++) begin
      ar_ready_percent = $urandom_range(20, 100);
      r_gap_percent = $urandom_range(0, 70);
      complete_percent = $urandom_range(10, 90);
      step(400);
      if (round % 7 == 3) begin
        int q;

        q = $urandom_range(0, NUM_QUEUES - 1);
        if (qstate[q] == ST_ACTIVE && abort_phase[q] == PHASE_IDLE) begin
          reset_request[q] = 1'b1;
          step(300);
          if (qstate[q] == ST_DISABLED) begin
            enable[q] = 1'b1;
            qstate[q] = ST_ACTIVE;
          end
        end
      end
      if (round % 5 == 1) begin
        int q;

        q = $urandom_range(0, NUM_QUEUES - 1);
        if (live[q].size() != 0 && !live[q][0].bad && abort_phase[q] == PHASE_IDLE) begin
          abort_request[q] = int'(live[q][0].index);
        end
      end
      $display("desc_fetch: random round %0d, %0d checks", round + 1, checks);
    end
    ar_ready_percent = 80;
    r_gap_percent = 20;
    complete_percent = 60;
    outcome_abort_percent = 0;
    wait_settled("random traffic");
    if (late_dispatches == 0) fail("no outcome left in the first cycle of an abort");
    auto_post = 1'b0;
    fence_percent = 0;
    abort_fence_max = 0;
  endtask

  // Reset in mid-traffic, then work offered in the first cycle after reset
  task automatic test_reset_mid_traffic();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 64'h0000_0050_0000_0000 + 64'(q) * 64'h10000, 3);
      post_budget[q] = 40;
    end
    auto_post = 1'b1;
    complete_percent = 30;
    step(300);
    @(negedge clk);
    rst_n = 1'b0;
    auto_post = 1'b0;
    step(3);
    model_reset();
    mem_beat.delete();
    mem_error_beat.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      posted[q].delete();
      dispatched[q] = 0;
    end
    step(3);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 64'h0000_0060_0000_0000 + 64'(q) * 64'h10000, 3);
      for (int i = 0; i < 5; i++) post(q, good_desc(q));
    end
    @(negedge clk);
    rst_n = 1'b1;
    step(2);
    if (!dut.pick_valid && !mem_rd.ar_valid) fail("no fetch in the first cycles after reset");
    complete_percent = 70;
    wait_settled("reset mid-traffic");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (dispatched[q] != 5)
        fail($sformatf("queue %0d dispatched %0d of 5 after reset", q, dispatched[q]));
    end
  endtask

  initial begin
    load_constants();
    checks = 0;
    refetch_checks = 0;
    ar_ready_percent = 80;
    r_gap_percent = 20;
    complete_percent = 50;
    auto_resume = 1'b1;
    auto_post = 1'b0;
    bad_percent = 0;
    error_percent = 0;
    quiesce_age = 0;
    fence_percent = 0;
    fence_max = 1;
    abort_fence_min = 1;
    abort_fence_max = 0;
    fence_wait_cycles = 0;
    fence_refetches = 0;
    fenced_dispatches = 0;
    late_dispatches = 0;
    outcome_abort_percent = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_cycle[q] = -1;
      dispatched[q] = 0;
      faulted_count[q] = 0;
      for (int w = 0; w < WINDOWS; w++) win[q][w] = '0;
      ring_base[q] = '0;
      ring_log[q]  = '0;
      for (int c = 0; c < 4; c++) cap[q][c] = 16'hFFFF;
    end
    mem_rd.r_valid = 1'b0;
    mem_rd.ar_ready = 1'b0;
    rst_n = 1'b0;
    model_reset();
    step(5);
    rst_n = 1'b1;
    step(2);

    $display("desc_fetch: ring wrap");
    test_ring_wrap();
    $display("desc_fetch: validation faults");
    test_validation();
    $display("desc_fetch: two jobs per queue");
    test_two_jobs();
    $display("desc_fetch: abort with a read in flight");
    test_abort_in_flight();
    $display("desc_fetch: abort of two dispatched jobs");
    test_abort_two_jobs();
    $display("desc_fetch: queue reset");
    test_queue_reset();
    $display("desc_fetch: quiesce");
    test_quiesce();
    $display("desc_fetch: disable with a read in flight");
    test_disable();
    $display("desc_fetch: fenced job slots");
    test_fence();
    $display("desc_fetch: round robin");
    test_fairness();
    $display("desc_fetch: random traffic");
    test_random();
    $display("desc_fetch: reset in mid-traffic");
    test_reset_mid_traffic();

    $display("desc_fetch: %0d checks, %0d resumes, %0d cycles", checks, refetch_checks, cycle);
    $display(
        "desc_fetch: %0d cycles waiting at a fence, %0d dispatches just after one fell, %0d fetched again",
        fence_wait_cycles, fenced_dispatches, fence_refetches);
    $display("desc_fetch: %0d outcomes left in the first cycle of an abort", late_dispatches);
    if (fenced_dispatches == 0) fail("no dispatch followed a fence");
    $display("PASS: desc_fetch");
    $finish;
  end

endmodule
