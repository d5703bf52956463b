// Output writer testbench

module tb_out_writer;
  import hgm_pkg::*;
  import hgm_out_pkg::FMUL_LANES;

  localparam int NQ = 4;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam logic [2:0] INSTANCE = 3'd5;
  localparam int PRIORITY_AW_LIMIT = 6;
  localparam int FAIL_BRESP = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL: out_writer watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL: out_writer too many errors");
      $fatal(1);
    end
  endfunction

  // Device under test

  hgm_cfg_if #(.NUM_QUEUES(NQ)) cfg ();
  hgm_status_if #(.NUM_QUEUES(NQ)) status ();
  hgm_job_if job ();
  hgm_vec_if final_vec ();
  hgm_empty_if empty ();
  hgm_mem_wr_if mem_wr ();
  hgm_free_if free ();
  hgm_record_if record ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NQ)) abort ();

  hgm_out_writer #(
      .NUM_QUEUES(NQ)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.unit),
      .job      (job.dst),
      .final_vec(final_vec.dst),
      .empty    (empty.dst),
      .mem_wr   (mem_wr.client),
      .free     (free.out),
      .record   (record.out),
      .fault    (fault.src),
      .abort    (abort.unit),
      .status   (status.out_src)
  );

  for (genvar i = 0; i < FAULT_SRCS; i++) begin : g_fault_tie
    if (i != FSRC_OUT) begin : g_tie
      assign fault.valid[i] = 1'b0;
      assign fault.info[i]  = '0;
    end
  end

  for (genvar u = 0; u < DRAIN_UNITS; u++) begin : g_drain_tie
    if (u != DRAIN_OUT) begin : g_tie
      assign abort.drained[u] = '1;
    end
  end

  // Stimulus data

  class Slice;
    int unsigned row;
    int unsigned index;
    bit empty;
    int unsigned nnz;
    int unsigned elems;
    int unsigned data[$];
    int unsigned expected[$];
  endclass

  class Job;
    int unsigned queue;
    int unsigned desc_index;
    int unsigned job_tag;
    int unsigned rows;
    int unsigned last_slice;
    int unsigned out_fmt;
    int unsigned mode;
    longint unsigned out_addr;
    int unsigned stride;
    int unsigned fail;
    int slot;
    bit dispatched;
    bit aborted;
    bit faulted;
    bit finished;
    bit skip_feed;
    Slice vec_slices[$];
    Slice empty_slices[$];
    Slice all[$];
  endclass

  longint unsigned cpl_base[NQ];
  int unsigned ring_log[NQ];

  Job set_jobs[$];
  Job pending[NQ][$];
  Job live[NQ][2];
  int live_order[NQ][$];
  bit queue_blocked[NQ];
  int jobs_finished;
  bit stop_traffic;
  bit stall_w;
  bit stall_b;
  int vec_requests_sent = 0;

  function automatic Job copy_job(Job source);
    Job copy = new();
    copy.queue = source.queue;
    copy.desc_index = source.desc_index;
    copy.job_tag = source.job_tag;
    copy.rows = source.rows;
    copy.last_slice = source.last_slice;
    copy.out_fmt = source.out_fmt;
    copy.mode = source.mode;
    copy.out_addr = source.out_addr;
    copy.stride = source.stride;
    copy.fail = 0;
    copy.all = source.all;
    foreach (source.all[i]) begin
      if (source.all[i].empty) copy.empty_slices.push_back(source.all[i]);
      else copy.vec_slices.push_back(source.all[i]);
    end
    return copy;
  endfunction

  task automatic load_set(string name);
    int fd;
    int count;
    int nslices;
    int code;
    string path;
    string build_dir;
    if (!$value$plusargs("build_dir=%s", build_dir)) begin
      $display("FAIL: out_writer no +build_dir");
      $fatal(1);
    end
    path = {build_dir, "/", name};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: out_writer cannot open %s", path);
      $fatal(1);
    end
    set_jobs.delete();
    code = $fscanf(fd, "%h", count);
    for (int j = 0; j < count; j++) begin
      Job item = new();
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h",
          item.queue,
          item.desc_index,
          item.job_tag,
          item.rows,
          item.last_slice,
          item.out_fmt,
          item.mode,
          item.out_addr,
          item.stride,
          item.fail,
          nslices
      );
      for (int s = 0; s < nslices; s++) begin
        Slice slice = new();
        int unsigned word;
        int unsigned empty_flag;
        code = $fscanf(fd, "%h %h %h %h %h", slice.row, slice.index, empty_flag, slice.nnz,
                       slice.elems);
        slice.empty = empty_flag[0];
        if (!slice.empty) begin
          for (int w = 0; w < (slice.elems + 31) / 32 * 32; w++) begin
            code = $fscanf(fd, "%h", word);
            slice.data.push_back(word);
          end
        end
        for (int e = 0; e < int'(slice.elems); e++) begin
          code = $fscanf(fd, "%h", word);
          slice.expected.push_back(word);
        end
        item.all.push_back(slice);
        if (slice.empty) item.empty_slices.push_back(slice);
        else item.vec_slices.push_back(slice);
      end
      set_jobs.push_back(item);
    end
    $fclose(fd);
    $display("tb: loaded %s, %0d jobs", name, count);
  endtask

  task automatic load_queues();
    int fd;
    int code;
    string build_dir;
    void'($value$plusargs("build_dir=%s", build_dir));
    fd = $fopen({build_dir, "/queues.txt"}, "r");
    for (int q = 0; q < NQ; q++) begin
      code = $fscanf(fd, "%h %h", cpl_base[q], ring_log[q]);
    end
    $fclose(fd);
  endtask

  // Configuration

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      cfg.qcfg[q] = '0;
      cfg.qcfg[q].enable = 1'b1;
      cfg.qcfg[q].cpl_base = cpl_base[q];
      cfg.qcfg[q].ring_log = RING_LOG_W'(ring_log[q]);
    end
    cfg.quiesce = 1'b0;
    cfg.resume = '0;
    cfg.queue_reset = '0;
    cfg.instance_id = INSTANCE;
  end

  // Memory model

  typedef struct {
    longint unsigned addr;
    int len;
    int tag;
  } aw_t;

  typedef struct {
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic last;
  } w_t;

  typedef struct {
    int tag;
    longint unsigned due;
    logic [1:0] resp;
  } b_t;

  logic [7:0] memory[longint unsigned];
  aw_t aw_queue[$];
  w_t w_queue[$];
  b_t b_queue[$];
  int beat_in_burst;
  int tags_outstanding[int];
  bit fail_injected[Job];

  // Priority probe: row AWs seen after the fault record was accepted
  bit probe_armed = 0;
  bit hold_feed = 0;
  int probe_rows_before = 0;
  int probe_rows_after = 0;
  bit probe_record_seen = 0;

  function automatic bit inside_window(longint unsigned addr);
    for (int q = 0; q < NQ; q++) begin
      if (addr >= cpl_base[q] && addr < cpl_base[q] + (longint'(16) << ring_log[q])) return 1;
      for (int s = 0; s < 2; s++) begin
        if (live[q][s] != null) begin
          if (addr >= live[q][s].out_addr
              && addr < live[q][s].out_addr + longint'(live[q][s].rows) * live[q][s].stride) begin
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  function automatic Job owner(longint unsigned addr);
    for (int q = 0; q < NQ; q++) begin
      for (int s = 0; s < 2; s++) begin
        if (live[q][s] != null) begin
          if (addr >= live[q][s].out_addr
              && addr < live[q][s].out_addr + longint'(live[q][s].rows) * live[q][s].stride) begin
            return live[q][s];
          end
        end
      end
    end
    return null;
  endfunction

  function automatic bit is_record_addr(longint unsigned addr);
    for (int q = 0; q < NQ; q++) begin
      if (addr >= cpl_base[q] && addr < cpl_base[q] + (longint'(16) << ring_log[q])) return 1;
    end
    return 0;
  endfunction

  // Apply W beats to their AW in order
  task automatic apply_writes();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      aw_t aw = aw_queue[0];
      w_t w = w_queue.pop_front();
      longint unsigned beat_addr = (aw.addr & ~longint'(31)) + 32 * beat_in_burst;
      for (int b = 0; b < MEM_STRB_W; b++) begin
        if (w.strb[b]) begin
          if (!inside_window(beat_addr + b)) begin
            fail($sformatf("write outside every window at %h", beat_addr + b));
          end
          memory[beat_addr+b] = w.data[8*b+:8];
        end
      end
      if (w.last != (beat_in_burst == aw.len)) begin
        fail($sformatf("WLAST at beat %0d of a %0d-beat burst", beat_in_burst, aw.len + 1));
      end
      if (beat_in_burst == aw.len) begin
        b_t response;
        Job target = owner(aw.addr | 32'h0);
        void'(aw_queue.pop_front());
        beat_in_burst = 0;
        response.tag  = aw.tag;
        response.due  = cycle + 4 + $urandom_range(0, 250);
        response.resp = RESP_OKAY;
        if (target == null) target = owner((aw.addr & ~longint'(31)) + 31);
        if (target != null && target.fail == FAIL_BRESP && !fail_injected.exists(target)) begin
          fail_injected[target] = 1;
          response.resp = RESP_SLVERR;
          $display("tb: SLVERR on a write of queue %0d descriptor %0d", target.queue,
                   target.desc_index);
        end
        b_queue.push_back(response);
      end else begin
        beat_in_burst++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      beat_in_burst = 0;
      tags_outstanding.delete();
    end else begin
      if (mem_wr.aw_valid && mem_wr.aw_ready) begin
        aw_t aw;
        aw.addr = mem_wr.aw_addr;
        aw.len  = int'(mem_wr.aw_len);
        aw.tag  = int'(mem_wr.aw_tag);
        if (tags_outstanding.exists(aw.tag))
          fail($sformatf("AW tag %0d reused while outstanding", aw.tag));
        tags_outstanding[aw.tag] = 1;
        if ((aw.addr & 31) != 0) fail("AW address not aligned to the beat");
        if (((aw.addr & 4095) + 32 * (aw.len + 1)) > 4096) fail("burst crosses 4 KB");
        aw_queue.push_back(aw);
        if (probe_armed) begin
          if (is_record_addr(aw.addr)) probe_record_seen = 1;
          else if (!probe_record_seen) probe_rows_before++;
          else probe_rows_after++;
        end
      end
      if (mem_wr.w_valid && mem_wr.w_ready) begin
        w_t w;
        w.data = mem_wr.w_data;
        w.strb = mem_wr.w_strb;
        w.last = mem_wr.w_last;
        w_queue.push_back(w);
      end
      apply_writes();
    end
  end

  // Ready and B drive
  always @(negedge clk) begin
    mem_wr.aw_ready <= rst_n && ($urandom_range(0, 99) < 75);
    mem_wr.w_ready  <= rst_n && !stall_w && ($urandom_range(0, 99) < 80);
    mem_wr.b_valid  <= 1'b0;
    if (rst_n && !stall_b && b_queue.size() != 0) begin
      automatic int pick = $urandom_range(0, b_queue.size() - 1);
      if (b_queue[pick].due <= cycle) begin
        mem_wr.b_valid <= 1'b1;
        mem_wr.b_tag   <= MEM_TAG_W'(b_queue[pick].tag);
        mem_wr.b_resp  <= b_queue[pick].resp;
        tags_outstanding.delete(b_queue[pick].tag);
        b_queue.delete(pick);
      end
    end
  end

  // Job dispatch

  initial begin
    job.valid = 1'b0;
    job.bad_valid = 1'b0;
    job.qid = '0;
    job.slot = '0;
    job.fields = '0;
  end

  task automatic dispatch(Job item, int slot);
    job_t fields;
    int unsigned dim;

    // Recover the table dimension from the last slice, for the checker's output window
    dim = 0;
    foreach (item.all[i]) begin
      if (item.all[i].index == item.last_slice) begin
        dim = 256 * item.last_slice + item.all[i].elems;
      end
    end

    fields = '0;
    fields.desc_index = DESC_IDX_W'(item.desc_index);
    fields.job_tag = JOB_TAG_W'(item.job_tag);
    fields.mode = mode_e'(item.mode);
    fields.out_fmt = out_fmt_e'(item.out_fmt);
    fields.rows = ROW_W'(item.rows);
    fields.out_addr = item.out_addr;
    fields.out_stride = item.stride;
    fields.window.dim = DIM_W'(dim);
    fields.last_slice = SLICE_W'(item.last_slice);
    job.valid = 1'b1;
    job.qid = QUEUE_W'(item.queue);
    job.slot = JSLOT_W'(slot);
    job.fields = fields;
    item.slot = slot;
    item.dispatched = 1;
    live[item.queue][slot] = item;
    live_order[item.queue].push_back(slot);
  endtask

  task automatic dispatcher();
    while (!stop_traffic) begin
      @(negedge clk);
      job.valid = 1'b0;
      if (!rst_n || $urandom_range(0, 3) != 0) continue;
      for (int q = 0; q < NQ; q++) begin
        if (!queue_blocked[q] && pending[q].size() != 0) begin
          int slot = (live[q][0] == null) ? 0 : ((live[q][1] == null) ? 1 : -1);
          if (slot >= 0) begin
            dispatch(pending[q].pop_front(), slot);
            break;
          end
        end
      end
    end
    @(negedge clk);
    job.valid = 1'b0;
  endtask

  // Final vectors and empty slices

  typedef struct {
    logic [ACC_W-1:0] base;
    logic [ACC_CLASS_W-1:0] acc_class;
  } acc_t;
  acc_t acc_expected[$];

  function automatic meta_t make_meta(Job item, Slice slice);
    meta_t meta;
    meta = '0;
    meta.qid = QUEUE_W'(item.queue);
    meta.job = JSLOT_W'(item.slot);
    meta.row = ROW_W'(slice.row);
    meta.slice = SLICE_W'(slice.index);
    meta.row_nnz = NNZ_W'(slice.nnz);
    meta.first = 1'b1;
    meta.last = 1'b1;
    meta.weight = FP32_ONE;
    meta.acc_base = ACC_W'($urandom);
    meta.acc_class = ACC_CLASS_W'($urandom_range(0, 3));
    meta.mode = mode_e'(item.mode);
    meta.out_fmt = out_fmt_e'(item.out_fmt);
    meta.elems = SLICE_ELEMS_W'(slice.elems);
    return meta;
  endfunction

  function automatic Job pick_job(bit want_empty);
    Job choices[$];
    for (int q = 0; q < NQ; q++) begin
      for (int s = 0; s < 2; s++) begin
        automatic Job item = live[q][s];
        if (item != null && !item.aborted && !item.skip_feed
            && (want_empty ? item.empty_slices.size() : item.vec_slices.size()) != 0) begin
          choices.push_back(item);
        end
      end
    end
    if (choices.size() == 0) return null;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  initial begin
    final_vec.valid = 1'b0;
    empty.valid = 1'b0;
  end

  task automatic vec_feeder();
    while (!stop_traffic) begin
      Job item;
      Slice slice;
      meta_t meta;
      @(negedge clk);
      final_vec.valid = 1'b0;
      if (!rst_n || $urandom_range(0, 3) == 0) continue;
      if (hold_feed) continue;
      item = pick_job(0);
      if (item == null) continue;
      slice = item.vec_slices.pop_front();
      meta  = make_meta(item, slice);
      for (int v = 0; v < (int'(slice.elems) + 31) / 32; v++) begin
        vec_info_t info;
        vec_t data;
        // Stop feeding an aborted request, as the reduction does
        if (item.aborted || stop_traffic) break;
        info.meta = meta;
        info.vec_index = VEC_IN_SLICE_W'(v);
        info.last_vec = (v == (int'(slice.elems) + 31) / 32 - 1);
        for (int lane = 0; lane < LANES; lane++) data[lane] = slice.data[32*v+lane];
        final_vec.valid = 1'b1;
        final_vec.data  = data;
        final_vec.info  = info;
        do @(posedge clk); while (!(final_vec.ready && final_vec.valid) && !stop_traffic);
        if (info.last_vec && !stop_traffic) begin
          acc_t acc;
          acc.base = meta.acc_base;
          acc.acc_class = meta.acc_class;
          acc_expected.push_back(acc);
          vec_requests_sent++;
        end
        @(negedge clk);
        final_vec.valid = 1'b0;
        if ($urandom_range(0, 4) == 0) @(negedge clk);
      end
    end
    @(negedge clk);
    final_vec.valid = 1'b0;
  endtask

  task automatic empty_feeder();
    while (!stop_traffic) begin
      Job   item;
      Slice slice;
      @(negedge clk);
      empty.valid = 1'b0;
      if (!rst_n || $urandom_range(0, 5) != 0) continue;
      if (hold_feed) continue;
      item = pick_job(1);
      if (item == null) continue;
      slice = item.empty_slices.pop_front();
      empty.valid = 1'b1;
      empty.meta = make_meta(item, slice);
      do @(posedge clk); while (!(empty.ready && empty.valid) && !stop_traffic);
    end
    @(negedge clk);
    empty.valid = 1'b0;
  endtask

  // Accumulator blocks are freed in the order their last vectors were taken
  always @(posedge clk) begin
    if (rst_n && free.acc_valid) begin
      if (acc_expected.size() == 0) begin
        fail("accumulator free without a finished request");
      end else begin
        automatic acc_t acc = acc_expected.pop_front();
        if (acc.base != free.acc_base || acc.acc_class != free.acc_class) begin
          fail($sformatf(
               "freed block %0d class %0d, expected %0d class %0d",
               free.acc_base,
               free.acc_class,
               acc.base,
               acc.acc_class
               ));
        end
      end
    end
  end

  // Result checks

  function automatic int unsigned read32(longint unsigned addr);
    int unsigned value = 0;
    for (int b = 0; b < 4; b++) begin
      if (!memory.exists(addr + b)) return 32'hdead_beef;
      value |= int'(memory[addr+b]) << (8 * b);
    end
    return value;
  endfunction

  function automatic int unsigned read16(longint unsigned addr);
    if (!memory.exists(addr) || !memory.exists(addr + 1)) return 32'hdead_beef;
    return int'(memory[addr]) | (int'(memory[addr+1]) << 8);
  endfunction

  function automatic void check_rows(Job item);
    int mismatches = 0;
    int osize = item.out_fmt ? 2 : 4;
    foreach (item.all[i]) begin
      Slice slice = item.all[i];
      longint unsigned base = item.out_addr + longint'(slice.row) * item.stride
                            + 256 * slice.index * osize;
      for (int e = 0; e < int'(slice.elems); e++) begin
        int unsigned got = (osize == 2) ? read16(base + e * osize) : read32(base + e * osize);
        if (got != slice.expected[e]) begin
          if (mismatches < 4) begin
            fail($sformatf(
                 "queue %0d desc %0d row %0d slice %0d element %0d: got %h expected %h (nnz %0d mode %0d fmt %0d)",
                 item.queue,
                 item.desc_index,
                 slice.row,
                 slice.index,
                 e,
                 got,
                 slice.expected[e],
                 slice.nnz,
                 item.mode,
                 item.out_fmt
                 ));
          end
          mismatches++;
        end
      end
    end
  endfunction

  function automatic void check_record(Job item, int code, int unsigned row, int unsigned nnz);
    longint unsigned addr = cpl_base[item.queue]
                          + 16 * (item.desc_index & ((1 << ring_log[item.queue]) - 1));
    int unsigned expected_value[4];
    expected_value[0] = item.job_tag | (code << 16) | (int'(INSTANCE) << 24) | 32'h8000_0000;
    expected_value[1] = item.desc_index | (item.queue << 16);
    expected_value[2] = row;
    expected_value[3] = nnz;
    for (int w = 0; w < 4; w++) begin
      if (read32(addr + 4 * w) != expected_value[w]) begin
        fail($sformatf(
             "record word %0d of queue %0d desc %0d: got %h expected %h",
             w,
             item.queue,
             item.desc_index,
             read32(
                 addr + 4 * w
             ),
             expected_value[w]
             ));
      end
    end
  endfunction

  // Fault record requests the testbench has made, by queue
  Job fault_owed[NQ];
  int unsigned fault_owed_code[NQ];
  int unsigned fault_owed_row[NQ];
  int unsigned fault_owed_nnz[NQ];
  int complete_events = 0;
  int completions = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        if (status.complete_event[q]) complete_events++;
      end
    end
    if (rst_n && record.done_valid) begin
      automatic int q = int'(record.done_queue);
      automatic int s = int'(record.done_job);
      automatic Job item = live[q][s];
      if (item == null) begin
        fail($sformatf("done for queue %0d slot %0d with no job", q, s));
      end else if (record.done_fault) begin
        if (fault_owed[q] != item) begin
          fail($sformatf("fault done for queue %0d slot %0d that owes no fault record", q, s));
        end else begin
          check_record(item, fault_owed_code[q], fault_owed_row[q], fault_owed_nnz[q]);
          $display("tb: fault record of queue %0d descriptor %0d written", q, item.desc_index);
        end
        fault_owed[q] = null;
        item.finished = 1;
        live[q][s] = null;
        foreach (live_order[q][i]) if (live_order[q][i] == s) live_order[q].delete(i);
        jobs_finished++;
      end else begin
        if (live_order[q].size() == 0 || live_order[q][0] != s) begin
          fail($sformatf("queue %0d completed slot %0d out of descriptor order", q, s));
        end
        if (item.fail != 0 || item.aborted) begin
          fail($sformatf("queue %0d descriptor %0d completed after a fault", q, item.desc_index));
        end
        check_rows(item);
        check_record(item, 0, 0, 0);
        completions++;
        item.finished = 1;
        live[q][s] = null;
        void'(live_order[q].pop_front());
        jobs_finished++;
      end
    end
  end

  // Fault manager role

  initial begin
    record.fault_valid = 1'b0;
    record.fault_record = '0;
    abort.flush = '0;
    abort.release_q = '0;
    for (int q = 0; q < NQ; q++) begin
      abort.jobs[q]  = '0;
      abort.state[q] = QSTATE_ACTIVE;
    end
  end

  task automatic wait_drained(int q);
    repeat (3) @(posedge clk);
    while (!abort.drained[DRAIN_OUT][q]) @(posedge clk);
  endtask

  task automatic abort_and_record(int q, int slot, int code, int unsigned row, int unsigned nnz);
    Job target = live[q][slot];
    logic [1:0] mask = 2'b01 << slot;
    int other = 1 - slot;
    bit younger = (live[q][other] != null) && (live_order[q][0] == slot);
    queue_blocked[q] = 1;
    if (younger) mask[other] = 1'b1;
    @(negedge clk);
    abort.jobs[q]  = mask;
    abort.state[q] = QSTATE_ABORTING;
    target.aborted = 1;
    if (younger) live[q][other].aborted = 1;
    wait_drained(q);
    @(negedge clk);
    abort.release_q[q] = 1'b1;
    @(negedge clk);
    abort.release_q[q] = 1'b0;
    abort.jobs[q] = '0;
    // The younger job is fetched again after resume
    if (younger) begin
      Job again = copy_job(live[q][other]);
      live[q][other] = null;
      foreach (live_order[q][i]) if (live_order[q][i] == other) live_order[q].delete(i);
      pending[q].push_front(again);
    end
    // An older job completes first
    while (live[q][other] != null && !younger) @(posedge clk);
    fault_owed[q] = target;
    fault_owed_code[q] = code;
    fault_owed_row[q] = row;
    fault_owed_nnz[q] = nnz;
    @(negedge clk);
    record.fault_valid = 1'b1;
    record.fault_record = '{
        qid: QUEUE_W'(q),
        job: JSLOT_W'(slot),
        code: fault_e'(code),
        row: ROW_W'(row),
        nnz: NNZ_W'(nnz)
    };
    do @(posedge clk); while (!record.fault_ready);
    if (probe_armed) probe_rows_before = 0;
    @(negedge clk);
    record.fault_valid = 1'b0;
    while (fault_owed[q] != null) @(posedge clk);
    abort.state[q]   = QSTATE_ACTIVE;
    queue_blocked[q] = 0;
  endtask

  // Write-response faults raise an abort
  task automatic fault_watcher();
    while (!stop_traffic) begin
      @(posedge clk);
      if (rst_n && fault.valid[FSRC_OUT]) begin
        automatic int q = int'(fault.info[FSRC_OUT].qid);
        automatic int s = int'(fault.info[FSRC_OUT].job);
        if (fault.info[FSRC_OUT].code != FAULT_WRITE_RESP) fail("write fault with a wrong code");
        if (live[q][s] == null || live[q][s].fail != FAIL_BRESP) begin
          fail($sformatf("write fault for queue %0d slot %0d that had no error", q, s));
        end else if (!live[q][s].aborted) begin
          $display("tb: write fault on queue %0d descriptor %0d row %0d", q, live[q][s].desc_index,
                   fault.info[FSRC_OUT].row);
          fork
            abort_and_record(q, s, FAULT_WRITE_RESP, fault.info[FSRC_OUT].row, 0);
          join_none
        end
      end
    end
  endtask

  // Reciprocal sweep on a second instance

  logic recip_in_valid;
  logic [31:0] recip_in_count;
  logic recip_out_valid;
  logic [31:0] recip_out;
  logic [31:0] recip_out_count;
  int unsigned recip_expected[$];
  int unsigned recip_counts[$];
  int recip_checked = 0;
  int recip_errors = 0;
  bit recip_done = 0;

  hgm_out_recip #(
      .PAYLOAD_W(32)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (recip_in_valid),
      .in_count    (recip_in_count),
      .in_payload  (recip_in_count),
      .next_valid  (),
      .next_payload(),
      .out_valid   (recip_out_valid),
      .out_recip   (recip_out),
      .out_payload (recip_out_count)
  );

  always @(posedge clk) begin
    if (rst_n && recip_out_valid) begin
      automatic int unsigned expected_value = recip_expected.pop_front();
      automatic int unsigned count = recip_counts.pop_front();
      if (recip_out != expected_value || recip_out_count != count) begin
        recip_errors++;
        if (recip_errors < 5)
          fail($sformatf("reciprocal of %0d: got %h expected %h", count, recip_out, expected_value
               ));
      end
      recip_checked++;
    end
  end

  task automatic recip_sweep();
    int fd;
    int code;
    int count;
    string build_dir;
    int unsigned values[$];
    int unsigned expects[$];
    void'($value$plusargs("build_dir=%s", build_dir));
    fd   = $fopen({build_dir, "/recip.txt"}, "r");
    code = $fscanf(fd, "%h", count);
    for (int i = 0; i < count; i++) begin
      int unsigned value;
      int unsigned expected_value;
      code = $fscanf(fd, "%h %h", value, expected_value);
      values.push_back(value);
      expects.push_back(expected_value);
    end
    $fclose(fd);
    $display("tb: reciprocal sweep of %0d counts", count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      recip_in_valid = 1'b1;
      recip_in_count = values[i];
      recip_counts.push_back(values[i]);
      recip_expected.push_back(expects[i]);
    end
    @(negedge clk);
    recip_in_valid = 1'b0;
    while (recip_expected.size() != 0) @(posedge clk);
    $display("tb: reciprocal sweep checked %0d counts, %0d wrong", recip_checked, recip_errors);
    recip_done = 1;
  endtask

  // Multiplier sweep on a second format pipeline

  logic                            mul_in_valid;
  logic     [FMUL_LANES-1:0][31:0] mul_in_lanes;
  logic                            mul_in_high;
  logic     [          31:0]       mul_in_scale;
  out_fmt_e                        mul_in_fmt;
  logic                            mul_out_valid;
  logic     [MEM_DATA_W-1:0]       mul_out_word;
  logic     [MEM_DATA_W-1:0]       mul_expected    [$];
  int                              mul_checked = 0;
  int                              mul_errors = 0;
  bit                              mul_done = 0;

  hgm_out_format u_mul_format (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .in_valid (mul_in_valid),
      .in_lanes (mul_in_lanes),
      .in_high  (mul_in_high),
      .in_zero  (1'b0),
      .in_scale (mul_in_scale),
      .in_fmt   (mul_in_fmt),
      .out_valid(mul_out_valid),
      .out_word (mul_out_word)
  );

  always @(posedge clk) begin
    if (rst_n && mul_out_valid) begin
      automatic logic [MEM_DATA_W-1:0] expected_word = mul_expected.pop_front();
      if (mul_out_word !== expected_word) begin
        mul_errors++;
        if (mul_errors < 5)
          fail($sformatf("multiplier word: got %h expected %h", mul_out_word, expected_word));
      end
      mul_checked++;
    end
  end

  task automatic mul_sweep();
    int fd;
    int code;
    int count;
    int fmt;
    string build_dir;
    void'($value$plusargs("build_dir=%s", build_dir));
    fd   = $fopen({build_dir, "/fmul.txt"}, "r");
    code = $fscanf(fd, "%h", count);
    $display("tb: multiplier sweep of %0d words", count);
    // Drive a BF16 word as two groups of the multipliers, low half first
    for (int i = 0; i < count; i++) begin
      logic [MEM_DATA_W-1:0] expected_word;
      logic [2*FMUL_LANES-1:0][31:0] word_lanes;
      logic [31:0] word_scale;
      code = $fscanf(fd, "%d %h", fmt, word_scale);
      for (int lane = 0; lane < 2 * FMUL_LANES; lane++) code = $fscanf(fd, "%h", word_lanes[lane]);
      code = $fscanf(fd, "%h", expected_word);
      mul_expected.push_back(expected_word);
      for (int half = 0; half < (out_fmt_e'(fmt) == OUT_BF16 ? 2 : 1); half++) begin
        @(negedge clk);
        mul_in_fmt = out_fmt_e'(fmt);
        mul_in_scale = word_scale;
        mul_in_high = (half == 1);
        mul_in_lanes = word_lanes[half*FMUL_LANES+:FMUL_LANES];
        mul_in_valid = 1'b1;
      end
    end
    $fclose(fd);
    @(negedge clk);
    mul_in_valid = 1'b0;
    while (mul_expected.size() != 0) @(posedge clk);
    $display("tb: multiplier sweep checked %0d words, %0d wrong", mul_checked, mul_errors);
    mul_done = 1;
  endtask

  // Phases

  task automatic start_set();
    foreach (set_jobs[i]) pending[set_jobs[i].queue].push_back(set_jobs[i]);
    jobs_finished = 0;
  endtask

  task automatic run_traffic();
    stop_traffic = 0;
    fork
      dispatcher();
      vec_feeder();
      empty_feeder();
      fault_watcher();
    join_none
  endtask

  task automatic stop_and_wait();
    stop_traffic = 1;
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_all_finished(string name, longint unsigned limit);
    longint unsigned start = cycle;
    while (jobs_finished != set_jobs.size()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display("FAIL: out_writer %s stalled with %0d of %0d jobs finished", name, jobs_finished,
                 set_jobs.size());
        $fatal(1);
      end
    end
    $display("tb: %s finished, %0d jobs, %0d completions so far", name, set_jobs.size(),
             completions);
  endtask

  task automatic clear_state();
    for (int q = 0; q < NQ; q++) begin
      pending[q].delete();
      live_order[q].delete();
      live[q][0] = null;
      live[q][1] = null;
      queue_blocked[q] = 0;
      fault_owed[q] = null;
      abort.jobs[q] = '0;
    end
    acc_expected.delete();
    memory.delete();
  endtask

  initial begin
    recip_in_valid = 1'b0;
    recip_in_count = '0;
    mul_in_valid = 1'b0;
    mul_in_high = 1'b0;
    stall_w = 0;
    stall_b = 0;
    load_queues();

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      recip_sweep();
      mul_sweep();
    join_none

    // Main traffic with write-response faults
    $display("tb: phase main");
    load_set("set_main.txt");
    start_set();
    run_traffic();
    wait_all_finished("phase main", 400000);
    stop_and_wait();
    if (complete_events != completions) fail("complete_event count differs from completions");

    // Reset in mid-traffic, then a dispatch in the first cycle after it
    while (!recip_done || !mul_done) @(posedge clk);
    if (mul_checked == 0) fail("multiplier sweep checked nothing");
    $display("tb: phase reset");
    load_set("set_reset.txt");
    start_set();
    run_traffic();
    repeat (1500) @(posedge clk);
    stop_traffic = 1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    clear_state();
    load_set("set_after.txt");
    start_set();
    rst_n = 1'b1;
    for (int q = 0; q < NQ; q++) begin
      if (pending[q].size() != 0) begin
        dispatch(pending[q].pop_front(), 0);
        break;
      end
    end
    run_traffic();
    wait_all_finished("phase after reset", 400000);
    stop_and_wait();

    // Fault record ahead of queued rows of other queues
    $display("tb: phase record priority");
    clear_state();
    load_set("set_priority.txt");
    set_jobs[0].skip_feed = 1;
    start_set();
    stall_w = 1;
    run_traffic();
    while (live[0][0] == null && live[0][1] == null) @(posedge clk);
    repeat (600) @(posedge clk);

    // Hold new slices back, so that every row burst after the record was queued before it
    hold_feed   = 1;
    probe_armed = 1;
    fork
      begin
        repeat (80) @(posedge clk);
        stall_w = 0;
      end
    join_none
    abort_and_record(0, live[0][0] != null ? 0 : 1, FAULT_INDEX_RANGE, 2, 5);
    repeat (300) @(posedge clk);
    probe_armed = 0;
    hold_feed   = 0;
    $display("tb: row bursts between fault record request and record: %0d, after it: %0d",
             probe_rows_before, probe_rows_after);
    if (!probe_record_seen) fail("fault record was never written");
    if (probe_rows_before > PRIORITY_AW_LIMIT) fail("fault record waited behind queued rows");
    if (probe_rows_after < 8) fail("too few queued rows to show record priority");
    wait_all_finished("phase record priority", 400000);
    stop_and_wait();

    // Abort of an open request while the item queue is full. The closing marker must wait
    // for room, or the scheduler pairs later slices with the wrong items.
    $display("tb: phase abort with a full item queue");
    clear_state();
    load_set("set_full.txt");
    start_set();
    run_traffic();
    for (int attempt = 0; attempt < 20 && !(dut.in_open && !dut.item_in_ready); attempt++) begin
      stall_w = 0;
      repeat ($urandom_range(1, 40)) @(posedge clk);
      stall_w = 1;
      for (int wait_cycles = 0; wait_cycles < 3000; wait_cycles++) begin
        @(posedge clk);
        if (dut.in_open && !dut.item_in_ready) break;
      end
    end
    if (!(dut.in_open && !dut.item_in_ready)) begin
      fail("the item queue never filled while a request was open");
      stall_w = 0;
    end else begin
      automatic int q = int'(dut.in_qid);
      automatic int s = int'(dut.in_job);
      $display("tb: item queue full with queue %0d slot %0d open, aborting it", q, s);
      fork
        begin
          repeat (200) @(posedge clk);
          stall_w = 0;
        end
      join_none
      abort_and_record(q, s, FAULT_INDEX_RANGE, 1, 3);
    end
    wait_all_finished("phase full item queue", 400000);
    stop_and_wait();

    while (!recip_done || !mul_done) @(posedge clk);
    if (mul_checked == 0) fail("multiplier sweep checked nothing");
    if (vec_requests_sent == 0) fail("no final vectors were sent");
    if (errors != 0) begin
      $display("FAIL: out_writer %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: out_writer");
    $finish;
  end

endmodule
