// CSR streamer unit testbench

module tb_csr_stream #(
    parameter int NQ = 4,
    parameter int NC = 16,
    parameter string NAME = "csr_stream",
    // Lowest accepted offer rate of the rate phase, in requests per 1000 cycles
    parameter int RATE_MIN = 250,
    // Run the measurement with the shape of target 2 (sixteen queues)
    parameter bit SHAPE = 1'b0,
    // Lowest accepted supply of the shape phase, in requests per 1000 cycles
    parameter int SHAPE_RATE_MIN = 473,
    // Lowest accepted supply of each queue of two-nonzero bags, in requests per
    // 1000 cycles. An equal beat share at the 128-ID bound of one-beat rows is
    // 0.43 / 15.125 = 0.0284 beats per cycle.
    parameter int BAG_RATE_MIN = 29,
    // Longest accepted gap from a take to the queue's next offer, in cycles
    parameter int GAP_MAX = 416,
    // Cycles from the model arbiter's grant or drop to req.take or req.drop
    parameter int TAKE_LAG = 0,
    // Buffer depths of the streamer
    parameter int ROW_DEPTH = hgm_csr_pkg::ROW_FIFO_DEPTH,
    parameter int SEGMENT_DEPTH = hgm_csr_pkg::SEG_FIFO_DEPTH,
    parameter int OFFERS = hgm_csr_pkg::OFFER_ENTRIES
);
  import hgm_pkg::*;

  localparam int WATCHDOG = 20000;
  // Cycles the fault manager waits after every change of an abort before it
  // reads the drain reports
  localparam int MIN_HOLD = 4;
  localparam int LONG_ROWS = 300;

  typedef enum int {
    KIND_NORMAL,
    KIND_INDEX,
    KIND_ROWPTR,
    KIND_READ
  } kind_e;

  typedef enum int {
    MODEL_RANDOM,
    MODEL_GREEDY,
    MODEL_DRR
  } model_e;

  typedef struct {
    longint unsigned due;
    int tag;
    longint unsigned addr;
    int qid;
    int job;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  hgm_cfg_if #(.NUM_QUEUES(NQ)) cfg ();
  hgm_job_if job ();
  hgm_mem_rd_if mem ();
  hgm_req_if #(.NUM_QUEUES(NQ)) req ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NQ)) abort ();

  hgm_csr_stream #(
      .NUM_QUEUES         (NQ),
      .CSR_CHUNKS         (NC),
      .ROW_QUEUE_DEPTH    (ROW_DEPTH),
      .SEGMENT_QUEUE_DEPTH(SEGMENT_DEPTH),
      .OFFER_QUEUE_DEPTH  (OFFERS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .job   (job.dst),
      .mem_rd(mem.client),
      .req   (req.stream),
      .fault (fault.src),
      .abort (abort.unit)
  );

  always #5 clk = !clk;

  // Memory contents and injected errors
  logic [31:0] mem_word[longint unsigned];
  bit err_beat[longint unsigned];
  read_t reads[$];
  longint unsigned tag_last_due[128];
  int lat_min = 10;
  int lat_max = 200;
  int ar_ready_pct = 75;

  // Job slots as the testbench sees them
  bit slot_busy[NQ][JOB_SLOTS];
  job_t slot_fields[NQ][JOB_SLOTS];
  kind_e slot_kind[NQ][JOB_SLOTS];
  fault_t slot_fault[NQ][JOB_SLOTS];
  bit slot_faulted[NQ][JOB_SLOTS];
  bit slot_aborted[NQ][JOB_SLOTS];
  longint unsigned slot_order[NQ][JOB_SLOTS];
  req_t expect_q[NQ][JOB_SLOTS][STREAMS][$];

  // Byte ranges that CSR reads of each job may touch
  longint unsigned rowptr_lo[NQ][JOB_SLOTS];
  longint unsigned rowptr_hi[NQ][JOB_SLOTS];
  longint unsigned col_lo[NQ][JOB_SLOTS];
  longint unsigned col_hi[NQ][JOB_SLOTS];
  longint unsigned value_lo[NQ][JOB_SLOTS];
  longint unsigned value_hi[NQ][JOB_SLOTS];
  int reads_checked = 0;
  longint unsigned dispatch_count = 0;

  // Arbiter model: accumulator blocks per queue
  int block_limit[NQ];
  int blocks_free[NQ];
  bit lane_owns[NQ][STREAMS];
  int lane_owner_job[NQ][STREAMS];
  longint unsigned block_release[$];
  int block_release_queue[$];
  int take_pct = 70;
  int drop_pct = 20;

  // Arbiter model: offer register queue of every stream, and the abort view the
  // streamer had in the previous cycle
  req_t offers[NQ][STREAMS][$];
  // Kill marks, which stay with an entry after its abort is released
  bit offer_dead[NQ][STREAMS][$];
  payload_t payloads[NQ*STREAMS][PAYLOAD_SLOTS];
  bit payload_fresh[NQ*STREAMS][PAYLOAD_SLOTS];
  logic [JOB_SLOTS-1:0] drop_seen[NQ];
  // Takes and drops of the model, on their way to the streamer
  logic [NQ*STREAMS-1:0] take_line[TAKE_LAG+1];
  logic [NQ*STREAMS-1:0] drop_line[TAKE_LAG+1];
  model_e model = MODEL_RANDOM;
  int model_queue = 0;
  int model_stream[NQ];

  // Deficit round robin in beats over a port that moves one beat per cycle
  localparam int QUANTUM = 8;
  localparam int PORT_LIMIT = 8;
  int deficit[NQ];
  bit drr_fresh = 1'b0;
  int port_debt = 0;
  longint unsigned queue_beats[NQ];
  int queue_takes[NQ];

  // Gap from a take to the queue's next offer while it is backlogged
  bit measuring = 1'b0;
  bit gap_open[NQ];
  longint unsigned gap_start[NQ];
  longint unsigned gap_max = 0;
  int gap_queue = -1;
  longint unsigned gaps = 0;
  longint unsigned gap_total = 0;

  // Abort manager model
  bit abort_active[NQ];
  logic [JOB_SLOTS-1:0] abort_mask[NQ];
  bit abort_flush[NQ];
  int abort_rate = 0;
  int flush_rate = 0;
  longint unsigned release_after[NQ];
  longint unsigned abort_changed[NQ];

  // Faults abort their job and the younger one after a random delay, as the
  // fault manager does
  int fault_delay_max = 16;
  longint unsigned fault_abort_at[NQ];
  logic [JOB_SLOTS-1:0] fault_abort_mask[NQ];

  // Generation controls
  int fault_pct = 0;
  int wide_pct = 30;
  int rows_max = 16;
  int nnz_max = 80;
  int jobs_left = 0;
  int cap_value = 16'hffff;
  // Per-queue cap cuts. The cap of a busy queue drops to 0, 1 or 2 at a random
  // cycle and is lifted again when a job of the queue finishes.
  bit cap_cut = 1'b0;
  int cap_queue[NQ];
  longint unsigned cut_at[NQ];
  int cap_cuts = 0;
  int big_rows = 0;
  bit paired_rows = 1'b0;
  bit simple_jobs = 1'b0;
  bit edge_jobs = 1'b0;
  int edge_counter = 0;
  int queue_limit = NQ;
  bit shape_jobs = 1'b0;
  bit bag_jobs = 1'b0;
  bit keep_fed = 1'b0;
  int feed_queue = 0;

  // Fault pairs on queue 0: an older job whose last nonzero faults and a younger
  // job that faults at its first row, dispatched back to back. Every read has a
  // fixed latency, the older job's column beat that holds its fault a longer
  // one, and the younger job's reads that lead to its fault a shifted one.
  typedef enum int {
    PAIR_INDEX_INDEX,
    PAIR_INDEX_ROWPTR,
    PAIR_READ_ROWPTR
  } pair_e;

  localparam int PAIR_LATENCY = 40;
  localparam int PAIR_COLUMN_DELAY = 80;
  localparam int PAIR_CASES = 3;
  localparam int PAIR_TIMEOUT = 8000;
  pair_e pair_case = PAIR_INDEX_INDEX;
  int pair_left = 0;
  int pair_older = -1;
  int pair_younger = -1;
  int pair_shift = 0;
  int pair_late = 0;
  longint unsigned pair_late_beat = 0;
  bit pair_timing = 1'b0;
  bit pair_older_reported = 1'b0;

  // First fault source of each job slot since its dispatch, as the streamer
  // raises it
  bit source_seen[NQ][JOB_SLOTS];
  longint unsigned source_at[NQ][JOB_SLOTS];

  // Progress and results
  int errors = 0;
  longint unsigned last_progress = 0;
  int takes = 0;
  int faults_seen = 0;
  int aborts_done = 0;
  int jobs_done = 0;
  longint unsigned region_counter = 0;
  int takes_empty = 0;
  int takes_at_abort = 0;
  int takes_slice = 0;
  int takes_two_ranges = 0;
  int high_row_owners = 0;
  int takes_split = 0;
  int block_waits = 0;
  int drops = 0;
  int fault_codes[int];
  bit fixed_format = 1'b0;
  elem_fmt_e fixed_fmt = ELEM_BF16;
  int fixed_dim = 128;
  bit stream_cut[STREAMS];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 10) begin
      $display("FAIL: %s %s", NAME, msg);
      $fatal(1);
    end
  endfunction

  function automatic longint unsigned rand64();
    return {32'($urandom), 32'($urandom)};
  endfunction

  function automatic int rand_range(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  // Job contents come from their own generator, so that they do not depend on
  // the timing of the design under test
  int unsigned job_state = 32'h2545_f491;

  function automatic int unsigned job_word();
    job_state ^= job_state << 13;
    job_state ^= job_state >> 17;
    job_state ^= job_state << 5;
    return job_state;
  endfunction

  function automatic int job_range(int lo, int hi);
    int unsigned span;
    span = 32'(hi - lo) + 1;
    return lo + int'(job_word() % span);
  endfunction

  function automatic void write_word(longint unsigned addr, logic [31:0] value);
    mem_word[addr>>2] = value;
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    if (mem_word.exists(addr >> 2)) begin
      return mem_word[addr>>2];
    end
    return 32'hdead_beef;
  endfunction

  // Expected request, formed from full addresses
  function automatic req_t model_req(job_t f, int slot, int row, int slice, int nnz, int pos,
                                     logic [31:0] column, logic [31:0] value);
    req_t r;
    int esize;
    int elems;
    int vectors;
    int acc_class;
    longint unsigned row_addr;
    longint unsigned range_start[2];
    int range_len[2];
    int ranges;
    r = '0;
    esize = (f.window.fmt == ELEM_FP32) ? 4 : (f.window.fmt == ELEM_INT8) ? 1 : 2;
    elems = int'(f.window.dim) - 256 * slice;
    if (elems > 256) elems = 256;
    vectors   = (elems + 31) / 32;
    acc_class = 0;
    while ((1 << acc_class) < vectors) acc_class++;
    r.job = JSLOT_W'(slot);
    r.stream = STREAM_W'(row % STREAMS);
    r.row = ROW_W'(row);
    r.slice = SLICE_W'(slice);
    r.row_nnz = NNZ_W'(nnz);
    r.acc_class = ACC_CLASS_W'(acc_class);
    if (nnz == 0) begin
      r.empty = 1'b1;
      r.first = 1'b1;
      r.last = 1'b1;
      r.weight = FP32_ONE;
      r.write_beats = WRITE_BEATS_W'((28 + elems * ((f.out_fmt == OUT_FP32) ? 4 : 2) + 31) / 32);
      return r;
    end
    r.first  = (pos == 0);
    r.last   = (pos == nnz - 1);
    r.column = column;
    r.weight = (f.weighted && f.mode != MODE_MAX) ? value : FP32_ONE;
    row_addr = f.window.base + longint'(column) * longint'(f.window.stride);
    if (f.window.fmt != ELEM_INT8) begin
      ranges = 1;
      range_start[0] = row_addr + longint'(256 * slice * esize);
      range_len[0] = elems * esize;
    end else if (slice == 0) begin
      ranges = 1;
      range_start[0] = row_addr;
      range_len[0] = 8 + elems;
    end else begin
      ranges = 2;
      range_start[0] = row_addr;
      range_len[0] = 8;
      range_start[1] = row_addr + 8 + longint'(256 * slice);
      range_len[1] = elems;
    end
    r.addr_low = range_start[0][11:0];
    for (int i = 0; i < ranges; i++) begin
      longint unsigned start;
      int left;
      start = range_start[i];
      left  = range_len[i];
      while (left > 0) begin
        int piece;
        piece = 4096 - int'(start % 4096);
        if (piece > left) piece = left;
        r.beats  = r.beats + BEATS_W'((int'(start % 64) + piece + 63) / 64);
        r.bursts = r.bursts + 1'b1;
        start += longint'(piece);
        left -= piece;
      end
    end
    return r;
  endfunction

  // Beats that every chunk holding nonzero k reads. The chunk may read one more
  // value beat, so a nonzero that is offered past a failed beat of that kind is
  // not caught here, but the job must still fault.
  function automatic bit chunk_failed(job_t f, longint unsigned k);
    bit bad;
    bad = err_beat.exists((f.col_addr + 4 * k) >> 5);
    if (f.weighted && f.mode != MODE_MAX) begin
      bad = bad || err_beat.exists((f.val_addr + 4 * k) >> 5);
    end
    return bad;
  endfunction

  function automatic bit overlaps(longint unsigned addr, longint unsigned lo, longint unsigned hi);
    return lo < hi && addr < hi && addr + 32 > lo;
  endfunction

  // Fail any CSR read that holds no byte of the arrays its job uses
  function automatic void check_read_range(int tag, longint unsigned addr, int q, int j);
    bit ok;
    reads_checked++;
    if (q >= NQ || !slot_busy[q][j]) begin
      fail($sformatf("CSR read %0h for q%0d job %0d that is not running", addr, q, j));
      return;
    end
    if (tag[MEM_TAG_W-1]) begin
      ok = overlaps(addr, rowptr_lo[q][j], rowptr_hi[q][j]);
    end else begin
      ok = overlaps(addr, col_lo[q][j], col_hi[q][j]) ||
          overlaps(addr, value_lo[q][j], value_hi[q][j]);
    end
    if (!ok) begin
      fail($sformatf(
           {
             "q%0d job %0d kind %0d: CSR read %0h..%0h outside ",
             "rowptr %0h..%0h col %0h..%0h val %0h..%0h"
           },
           q,
           j,
           slot_kind[q][j],
           addr,
           addr + 32,
           rowptr_lo[q][j],
           rowptr_hi[q][j],
           col_lo[q][j],
           col_hi[q][j],
           value_lo[q][j],
           value_hi[q][j]
           ));
    end
  endfunction

  // Build one random job with its arrays in memory and its expected requests
  task automatic make_job(int q, int slot);
    job_t f;
    int rows;
    int dim;
    longint unsigned region;
    int unsigned rowptr[];
    int nnz_total;
    kind_e kind;
    int cut_row;
    int bad_row;
    int bad_pos;
    longint unsigned bad_k;
    int roll;

    f = '0;
    region_counter++;
    region = (region_counter << 40) + (longint'(job_range(0, 255)) << 32) +
        ((job_range(0, 3) == 0) ? 64'hffff_f000 : longint'(job_range(0, 1 << 20)) & ~64'd3);
    rows = (big_rows != 0) ? big_rows : ((job_range(0, 19) == 0) ? 0 : job_range(1, rows_max));
    roll = job_range(0, 99);
    dim = (roll < wide_pct) ?
        job_range(257, 1024) : (roll < 65) ? job_range(4, 64) : job_range(65, 256);
    f.desc_index = DESC_IDX_W'(dispatch_count);
    f.mode = mode_e'(job_range(0, 2));
    f.weighted = job_range(0, 1) == 1;
    f.out_fmt = out_fmt_e'(job_range(0, 1));
    f.window.base = {job_word(), job_word()} & ~64'd3;
    f.window.rows = ROW_W'(job_range(1, 1 << 20));
    f.window.stride = STRIDE_W'(4 * job_range(1, (1 << 22) - 1));
    f.window.dim = DIM_W'(dim);
    f.window.fmt = elem_fmt_e'(job_range(0, 3));
    f.window.valid = 1'b1;
    f.rows = ROW_W'(rows);
    f.rowptr_addr = region + 4 * longint'(job_range(0, 64));
    f.col_addr = region + 64'h1000_0000 + 4 * longint'(job_range(0, 64));
    f.val_addr = region + 64'h2000_0000 - 64'h0400_0000 * longint'(job_range(0, 1)) +
        4 * longint'(job_range(0, 64));
    if (fixed_format) begin
      dim = fixed_dim;
      f.window.dim = DIM_W'(dim);
      f.window.fmt = fixed_fmt;
      f.window.base = f.window.base & ~64'd63;
      f.window.stride = STRIDE_W'(64 * job_range(1, 1 << 16));
    end
    if (edge_jobs) begin
      region = region & ~64'd31;
      f.rowptr_addr = region + 4 * longint'(edge_counter % 8);
      f.col_addr = region + 64'h1000_0000 + 32 * longint'(job_range(0, 3)) +
          4 * longint'((edge_counter / 8) % 8);
      f.val_addr = region + 64'h2000_0000 + 32 * longint'(job_range(0, 3)) +
          4 * longint'((edge_counter / 64) % 8);
      f.weighted = 1'b1;
      if (f.mode == MODE_MAX) f.mode = MODE_SUM;
      edge_counter++;
    end
    if (paired_rows) begin
      f.col_addr = (region & ~64'd31) + 64'h1000_0000 + 32 * longint'(job_range(0, 3));
      f.val_addr = (region & ~64'd31) + 64'h2000_0000 + 32 * longint'(job_range(0, 3));
    end
    if (simple_jobs) begin
      dim = job_range(4, 256);
      f.window.dim = DIM_W'(dim);
      f.window.fmt = ELEM_FP32;
      f.mode = MODE_SUM;
      f.weighted = 1'b1;
    end
    if (shape_jobs) begin
      rows = (q == 0) ? 2 : 16;
      f.rows = ROW_W'(rows);
      dim = (q == 0) ? 1024 : 32;
      f.window.dim = DIM_W'(dim);
      f.window.fmt = ELEM_FP32;
      f.window.base = f.window.base & ~64'd63;
      f.window.stride = STRIDE_W'(((q == 0) ? 4096 : 128) * job_range(1, 16));
      f.mode = MODE_SUM;
      f.weighted = 1'b1;
    end
    if (bag_jobs) begin
      rows = (q == 0) ? 2 : 64;
      f.rows = ROW_W'(rows);
      dim = (q == 0) ? 1024 : 32;
      f.window.dim = DIM_W'(dim);
      f.window.fmt = ELEM_BF16;
      f.window.base = f.window.base & ~64'd63;
      f.window.stride = STRIDE_W'(((q == 0) ? 2048 : 64) * job_range(1, 16));
      f.mode = MODE_SUM;
      f.weighted = 1'b1;
    end
    f.last_slice = SLICE_W'((dim + 255) / 256 - 1);

    // Row pointers with empty, short, long and wide rows
    rowptr = new[rows + 1];
    rowptr[0] = job_range(1, 1000);
    if (edge_jobs && rowptr[0] % 8 == 0) rowptr[0] += job_range(1, 7);
    if (paired_rows) rowptr[0] = 8 * job_range(1, 125);
    for (int r = 0; r < rows; r++) begin
      int nnz;
      roll = job_range(0, 99);
      if (shape_jobs) nnz = (q == 0) ? 8 : 16;
      else if (bag_jobs) nnz = (q == 0) ? 80 : 2;
      else if (edge_jobs) nnz = (roll < 30) ? 0 : job_range(1, 5);
      else if (cap_cut) nnz = (roll < 60) ? job_range(9, 40) : job_range(100, 200);
      else if (paired_rows) nnz = (r % 2 == 0) ? 6 : 10;
      else if (big_rows != 0)
        nnz = (job_range(0, 1) == 0) ? job_range(1, 3) : job_range(nnz_max / 2, nnz_max);
      else if (roll < 12) nnz = 0;
      else if (roll < 40) nnz = job_range(1, 3);
      else if (roll < 55) nnz = job_range(8, 30);
      else nnz = job_range(1, nnz_max);
      rowptr[r+1] = rowptr[r] + nnz;
    end
    nnz_total = int'(rowptr[rows] - rowptr[0]);

    // Columns and values
    for (int k = int'(rowptr[0]); k < int'(rowptr[rows]); k++) begin
      write_word(f.col_addr + 4 * longint'(k), 32'(job_range(0, int'(f.window.rows) - 1)));
      write_word(f.val_addr + 4 * longint'(k), job_word());
    end

    // Pick an injected fault
    kind = KIND_NORMAL;
    roll = job_range(0, 99);
    if (rows > 0 && roll < fault_pct) begin
      kind = (nnz_total > 0) ? kind_e'(job_range(1, 3)) : KIND_ROWPTR;
    end
    slot_fault[q][slot] = '{
        qid: QUEUE_W'(q),
        job: JSLOT_W'(slot),
        code: FAULT_NONE,
        row: '0,
        nnz: '0
    };
    cut_row = rows;
    bad_row = -1;
    bad_pos = -1;
    if (kind == KIND_ROWPTR) begin
      int r;
      r = job_range(0, rows - 1);
      rowptr[r+1] = job_range(0, int'(rowptr[r]) - 1);
      slot_fault[q][slot].code = FAULT_ROWPTR_ORDER;
      slot_fault[q][slot].row = ROW_W'(r);
      cut_row = r;
    end else if (kind == KIND_INDEX) begin
      do begin
        bad_row = job_range(0, rows - 1);
      end while (rowptr[bad_row+1] == rowptr[bad_row]);
      bad_pos = job_range(0, int'(rowptr[bad_row+1] - rowptr[bad_row]) - 1);
      bad_k   = longint'(rowptr[bad_row]) + longint'(bad_pos);
      write_word(f.col_addr + 4 * bad_k, f.window.rows + 32'(job_range(0, 2)));
      slot_fault[q][slot].code = FAULT_INDEX_RANGE;
      slot_fault[q][slot].row  = ROW_W'(bad_row);
      slot_fault[q][slot].nnz  = NNZ_W'(bad_k);
    end else if (kind == KIND_READ) begin
      slot_fault[q][slot].code = FAULT_CSR_READ;
      roll = job_range(0, 3);
      bad_k = longint'(rowptr[0]) + longint'(job_range(0, nnz_total - 1));
      if (roll == 0) begin
        int m;
        m = job_range(0, rows);
        err_beat[(f.rowptr_addr+4*longint'(m))>>5] = 1'b1;
        for (int i = 0; i <= rows; i++) begin
          if (err_beat.exists((f.rowptr_addr + 4 * longint'(i)) >> 5)) begin
            cut_row = (i == 0) ? 0 : i - 1;
            break;
          end
        end
      end else if (roll == 1 && f.weighted && f.mode != MODE_MAX) begin
        err_beat[(f.val_addr+4*bad_k)>>5] = 1'b1;
      end else begin
        err_beat[(f.col_addr+4*bad_k)>>5] = 1'b1;
      end
    end
    finish_job(q, slot, f, rowptr, kind, cut_row, bad_row, bad_pos);
  endtask

  // Write a job's row pointers, set its read ranges and list its expected
  // requests per stream, cut where its fault stops the stream
  task automatic finish_job(int q, int slot, job_t f, int unsigned rowptr[], kind_e kind,
                            int cut_row, int bad_row, int bad_pos);
    int rows;
    rows = int'(f.rows);

    // Pointers into memory
    for (int i = 0; i <= rows; i++) begin
      write_word(f.rowptr_addr + 4 * longint'(i), rowptr[i]);
    end

    // Allowed read ranges. A job with a decreasing pointer walks up to the
    // pointer of its faulting row, which can lie past the last one.
    rowptr_lo[q][slot] = f.rowptr_addr;
    rowptr_hi[q][slot] = f.rowptr_addr + 4 * longint'(rows + 1);
    begin
      longint unsigned used_end;
      used_end = longint'(rowptr[rows]);
      if (kind == KIND_ROWPTR && longint'(rowptr[cut_row]) > used_end) begin
        used_end = longint'(rowptr[cut_row]);
      end
      col_lo[q][slot] = f.col_addr + 4 * longint'(rowptr[0]);
      col_hi[q][slot] = f.col_addr + 4 * used_end;
      value_lo[q][slot] = f.val_addr + 4 * longint'(rowptr[0]);
      value_hi[q][slot] = (f.weighted && f.mode != MODE_MAX) ? f.val_addr + 4 * used_end
          : value_lo[q][slot];
    end

    // Expected requests per stream, cut where a fault stops the stream
    for (int s = 0; s < STREAMS; s++) begin
      expect_q[q][slot][s].delete();
      stream_cut[s] = 1'b0;
    end
    for (int r = 0; r < cut_row; r++) begin
      int s;
      int nnz;
      s   = r % STREAMS;
      nnz = int'(rowptr[r+1] - rowptr[r]);
      for (int slice = 0; slice <= int'(f.last_slice) && !stream_cut[s]; slice++) begin
        if (nnz == 0) begin
          expect_q[q][slot][s].push_back(model_req(f, slot, r, slice, 0, 0, '0, '0));
        end
        for (int i = 0; i < nnz && !stream_cut[s]; i++) begin
          longint unsigned k;
          k = longint'(rowptr[r]) + longint'(i);
          if ((r == bad_row && i == bad_pos) || (kind == KIND_READ && chunk_failed(f, k))) begin
            stream_cut[s] = 1'b1;
          end else begin
            expect_q[q][slot][s].push_back(model_req(
                                           f,
                                           slot,
                                           r,
                                           slice,
                                           nnz,
                                           i,
                                           read_word(
                                               f.col_addr + 4 * k
                                           ),
                                           read_word(
                                               f.val_addr + 4 * k)
                                           ));
          end
        end
      end
    end
    slot_fields[q][slot] = f;
    slot_kind[q][slot]   = kind;
  endtask

  // Build one job of a fault pair with its arrays in memory. The window has N
  // rows of BF16 dimension 128, and a bad index is exactly N.
  task automatic make_pair_job(int q, int slot, bit older);
    job_t f;
    int rows;
    int unsigned rowptr[];
    kind_e kind;
    int cut_row;
    int bad_row;
    int bad_pos;
    longint unsigned region;

    f = '0;
    region_counter++;
    region = (region_counter << 40) + (longint'(job_range(0, 255)) << 16);
    f.desc_index = DESC_IDX_W'(dispatch_count);
    f.mode = MODE_SUM;
    f.out_fmt = OUT_FP32;
    f.window.base = {job_word(), job_word()} & ~64'd63;
    f.window.rows = ROW_W'(job_range(64, 1 << 20));
    f.window.stride = STRIDE_W'(256 * job_range(1, 1024));
    f.window.dim = DIM_W'(128);
    f.window.fmt = ELEM_BF16;
    f.window.valid = 1'b1;
    f.last_slice = '0;
    f.rowptr_addr = region;
    f.col_addr = region + 64'h1000_0000;
    f.val_addr = region + 64'h2000_0000;
    slot_fault[q][slot] = '{
        qid: QUEUE_W'(q),
        job: JSLOT_W'(slot),
        code: FAULT_NONE,
        row: '0,
        nnz: '0
    };
    bad_row = -1;
    bad_pos = -1;

    // Row pointers: the older job ends on a bad index or reads a failed column
    // beat, and the younger one faults on its first row
    if (older && pair_case == PAIR_READ_ROWPTR) begin
      rows   = 4;
      rowptr = '{29, 32, 36, 38, 40};
      kind   = KIND_READ;
    end else if (older) begin
      rows = job_range(3, 5);
      rowptr = new[rows + 1];
      rowptr[0] = job_range(0, 20);
      for (int r = 0; r < rows; r++) rowptr[r+1] = rowptr[r] + job_range(1, 4);
      kind = KIND_INDEX;
      bad_row = rows - 1;
      bad_pos = int'(rowptr[rows] - rowptr[rows-1]) - 1;
    end else if (pair_case == PAIR_INDEX_INDEX) begin
      rows = 1;
      rowptr = '{job_range(0, 20), 0};
      rowptr[1] = rowptr[0] + job_range(1, 4);
      kind = KIND_INDEX;
      bad_row = 0;
      bad_pos = 0;
    end else begin
      rows = 1;
      rowptr = '{job_range(8, 40), 0};
      rowptr[1] = rowptr[0] - job_range(1, 7);
      kind = KIND_ROWPTR;
    end
    f.rows  = ROW_W'(rows);
    cut_row = (kind == KIND_ROWPTR) ? 0 : rows;

    // Columns, with the bad one where the job faults
    for (int k = int'(rowptr[0]); k < int'(rowptr[rows]); k++) begin
      write_word(f.col_addr + 4 * longint'(k), 32'(job_range(0, int'(f.window.rows) - 1)));
      write_word(f.val_addr + 4 * longint'(k), job_word());
    end
    if (kind == KIND_INDEX) begin
      longint unsigned bad_k;
      bad_k = longint'(rowptr[bad_row]) + longint'(bad_pos);
      write_word(f.col_addr + 4 * bad_k, f.window.rows);
      if (older) pair_late_beat = (f.col_addr + 4 * bad_k) & ~64'd31;
      slot_fault[q][slot].code = FAULT_INDEX_RANGE;
      slot_fault[q][slot].row  = ROW_W'(bad_row);
      slot_fault[q][slot].nnz  = NNZ_W'(bad_k);
    end else if (kind == KIND_READ) begin
      pair_late_beat = (f.col_addr + 4 * longint'(rowptr[rows] - 1)) & ~64'd31;
      err_beat[pair_late_beat>>5] = 1'b1;
      slot_fault[q][slot].code = FAULT_CSR_READ;
    end else begin
      slot_fault[q][slot].code = FAULT_ROWPTR_ORDER;
    end

    if (older) pair_older = slot;
    else pair_younger = slot;
    finish_job(q, slot, f, rowptr, kind, cut_row, bad_row, bad_pos);
  endtask

  // Per-queue progress for the hang watchdog
  longint unsigned queue_progress[NQ];
  longint unsigned slot_free_at[NQ][JOB_SLOTS];
  bit release_pending[NQ];
  bit tb_run = 1'b0;

  function automatic void retire(int q, int slot);
    slot_busy[q][slot] = 1'b0;
    slot_aborted[q][slot] = 1'b0;
    slot_faulted[q][slot] = 1'b0;
    slot_free_at[q][slot] = cycle + 8;
    for (int s = 0; s < STREAMS; s++) begin
      expect_q[q][slot][s].delete();
      if (lane_owns[q][s] && lane_owner_job[q][s] == slot) begin
        lane_owns[q][s] = 1'b0;
        blocks_free[q]++;
      end
    end
    queue_progress[q] = cycle;
    if (cap_cut) begin
      cap_queue[q] = 16'hffff;
      cut_at[q] = 0;
    end
  endfunction

  function automatic void start_abort(int q, logic [JOB_SLOTS-1:0] mask, bit flush);
    if ((abort_mask[q] | mask) != abort_mask[q] || (abort_flush[q] | flush) != abort_flush[q]
        || !abort_active[q]) begin
      abort_changed[q] = cycle;
    end
    abort_active[q] = 1'b1;
    abort_mask[q]   = abort_mask[q] | mask;
    abort_flush[q]  = abort_flush[q] | flush;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (mask[j]) slot_aborted[q][j] = 1'b1;
    end
    abort.jobs[q]  = abort_mask[q];
    abort.flush[q] = abort_flush[q];
  endfunction

  // Job and everything dispatched after it in the same queue
  function automatic logic [JOB_SLOTS-1:0] job_and_younger(int q, int slot);
    logic [JOB_SLOTS-1:0] mask;
    mask = '0;
    mask[slot] = 1'b1;
    for (int j = 0; j < JOB_SLOTS; j++) begin
      if (slot_busy[q][j] && slot_order[q][j] > slot_order[q][slot]) mask[j] = 1'b1;
    end
    return mask;
  endfunction

  function automatic void clear_state();
    reads.delete();
    for (int t = 0; t < 128; t++) tag_last_due[t] = 0;
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        slot_busy[q][j] = 1'b0;
        slot_aborted[q][j] = 1'b0;
        slot_faulted[q][j] = 1'b0;
        slot_free_at[q][j] = 0;
        for (int s = 0; s < STREAMS; s++) expect_q[q][j][s].delete();
      end
      for (int s = 0; s < STREAMS; s++) begin
        lane_owns[q][s] = 1'b0;
        offers[q][s].delete();
        offer_dead[q][s].delete();
      end
      drop_seen[q] = '0;
      blocks_free[q] = block_limit[q];
      abort_active[q] = 1'b0;
      abort_mask[q] = '0;
      abort_flush[q] = 1'b0;
      release_pending[q] = 1'b0;
      release_after[q] = 0;
      abort_changed[q] = 0;
      fault_abort_mask[q] = '0;
      abort.jobs[q] = '0;
      queue_progress[q] = cycle;
    end
    abort.flush = '0;
    abort.release_q = '0;
    for (int i = 0; i <= TAKE_LAG; i++) begin
      take_line[i] = '0;
      drop_line[i] = '0;
    end
    block_release.delete();
    block_release_queue.delete();
  endfunction

  function automatic bit all_idle();
    for (int q = 0; q < NQ; q++) begin
      if (abort_active[q]) return 1'b0;
      for (int j = 0; j < JOB_SLOTS; j++) if (slot_busy[q][j]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check a taken request against the expected stream order
  function automatic void check_take(int q, req_t r);
    int j;
    j = int'(r.job);
    takes++;
    if (r.empty) takes_empty++;
    if (r.slice != '0) takes_slice++;
    if (r.bursts > 2) takes_two_ranges++;
    if (r.first && !r.last && r.row >= ROW_W'(128)) high_row_owners++;
    if (r.bursts == 2 && !(slot_fields[q][j].window.fmt == ELEM_INT8 && r.slice != '0)) begin
      takes_split++;
    end
    queue_progress[q] = cycle;
    if (!slot_busy[q][j] || (slot_aborted[q][j] && drop_seen[q][j])) begin
      fail($sformatf("q%0d take of job %0d that is not running", q, j));
      return;
    end
    if (slot_aborted[q][j]) takes_at_abort++;
    if (expect_q[q][j][r.stream].size() == 0) begin
      fail($sformatf(
           "q%0d job %0d stream %0d: unexpected request row %0d slice %0d",
           q,
           j,
           r.stream,
           r.row,
           r.slice
           ));
      return;
    end
    if (r != expect_q[q][j][r.stream][0]) begin
      req_t e;
      e = expect_q[q][j][r.stream][0];
      fail($sformatf(
           {
             "q%0d job %0d stream %0d mismatch: got row %0d slice %0d col %0h w %0h ",
             "first %0d last %0d beats %0d bursts %0d low %0h class %0d wb %0d empty %0d",
             " / want row %0d slice %0d col %0h w %0h first %0d last %0d beats %0d ",
             "bursts %0d low %0h class %0d wb %0d empty %0d"
           },
           q,
           j,
           r.stream,
           r.row,
           r.slice,
           r.column,
           r.weight,
           r.first,
           r.last,
           r.beats,
           r.bursts,
           r.addr_low,
           r.acc_class,
           r.write_beats,
           r.empty,
           e.row,
           e.slice,
           e.column,
           e.weight,
           e.first,
           e.last,
           e.beats,
           e.bursts,
           e.addr_low,
           e.acc_class,
           e.write_beats,
           e.empty
           ));
    end
    void'(expect_q[q][j][r.stream].pop_front());
  endfunction

  // Count chunks taken at or above the cap, which only the kept-back chunk allows
  int over_cap_grants = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pool.do_alloc
        && CAP_W'(u_dut.u_pool.used[u_dut.u_pool.op_queue])
        >= u_dut.u_pool.cap_eff[u_dut.u_pool.op_queue]) begin
      over_cap_grants++;
    end
  end

  // Count the chunk operations of block owners from row 128 on that a row
  // slice without a block could not have made. In these the walker relies on
  // the top bit of the row tag.
  int high_owner_ops = 0;

  for (genvar q = 0; q < NQ; q++) begin : g_owner_ops
    always @(posedge clk) begin
      if (rst_n && u_dut.g_queue[q].u_walker.owner
          && u_dut.g_queue[q].u_walker.row[hgm_csr_pkg::ROW_TAG_W-1]) begin
        if (u_dut.g_queue[q].u_walker.op_req && u_dut.g_queue[q].u_walker.op_grant
            && u_dut.g_queue[q].u_walker.op_type == hgm_csr_pkg::OP_ALLOC
            && !u_dut.u_pool.alloc_other_ok[q]) begin
          high_owner_ops++;
        end
        if (u_dut.g_queue[q].u_walker.seg_fire && !u_dut.g_queue[q].u_walker.open_marked
            && !u_dut.u_pool.mark_ok[q]) begin
          high_owner_ops++;
        end
      end
    end
  end

  // Note the cycle of each job's first fault source, once the cycle's inputs
  // have settled
  function automatic bit source_now(int q, int j);
    return (u_dut.walker_fault[q] && int'(u_dut.walker_job[q]) == j)
        || (u_dut.rowptr_error[q] && int'(u_dut.rowptr_error_job[q]) == j)
        || (u_dut.read_fault && int'(u_dut.read_fault_queue) == q && int'(u_dut.read_fault_job) == j)
        || (u_dut.index_fault && int'(u_dut.index_fault_queue) == q
            && int'(u_dut.index_fault_job) == j);
  endfunction

  always begin
    @(posedge clk);
    #4;
    if (rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (!source_seen[q][j] && slot_busy[q][j] && !job_dropped(
                  q, JSLOT_W'(j)
              ) && source_now(
                  q, j
              )) begin
            source_seen[q][j] = 1'b1;
            source_at[q][j]   = cycle;
          end
        end
      end
    end
  end

  // Cycle driver: changes after each edge, decisions for the next edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    job.valid = 1'b0;
    job.bad_valid = 1'b0;
    job.qid = '0;
    job.slot = '0;
    job.fields = '0;
    mem.ar_ready = 1'b0;
    mem.r_valid = 1'b0;
    mem.r_data = '0;
    mem.r_last = 1'b1;
    mem.r_resp = RESP_OKAY;
    mem.r_tag = '0;
    req.take = '0;
    req.drop = '0;
    abort.flush = '0;
    abort.release_q = '0;
    for (int q = 0; q < NQ; q++) begin
      abort.jobs[q] = '0;
      abort.state[q] = QSTATE_ACTIVE;
      cfg.qcfg[q] = '0;
      cfg.qcfg[q].cap_chunks = 16'hffff;
    end
    cfg.quiesce = 1'b0;
    cfg.resume = '0;
    cfg.queue_reset = '0;
    cfg.instance_id = '0;
    forever begin
      @(posedge clk);
      #1;
      if (tb_run) drive_cycle();
    end
  end

  function automatic void start_job(int q, int j);
    slot_busy[q][j] = 1'b1;
    slot_order[q][j] = ++dispatch_count;
    source_seen[q][j] = 1'b0;
    job.valid = 1'b1;
    job.qid = QUEUE_W'(q);
    job.slot = JSLOT_W'(j);
    job.fields = slot_fields[q][j];
    queue_progress[q] = cycle;
    // A job dispatched while a fault waits for its abort is younger than the
    // faulting job, so the fault manager aborts it as well
    if (fault_abort_mask[q] != '0) begin
      fault_abort_mask[q][j] = 1'b1;
    end
  endfunction

  function automatic bit job_dropped(int q, logic [JSLOT_W-1:0] j);
    return abort.jobs[q][j] || abort.flush[q];
  endfunction

  // The arbiter registers its kill marks, so an entry can still be granted in
  // the first cycle of its abort and is dropped only from the next one
  function automatic bit front_dead(int q, int s);
    return offer_dead[q][s][0] || drop_seen[q][offers[q][s][0].job];
  endfunction

  // Oldest entry of a stream that the arbiter may grant now. A first request
  // needs a free accumulator block, so it waits while other streams go on.
  function automatic bit takeable(int q, int s);
    req_t r;
    if (offers[q][s].size() == 0) return 1'b0;
    r = offers[q][s][0];
    if (front_dead(q, s)) return 1'b0;
    return !(r.first && !r.empty && blocks_free[q] == 0);
  endfunction

  function automatic int cost_of(req_t r);
    return r.empty ? 1 : int'(r.beats);
  endfunction

  // First takeable stream of a queue, in rotation
  function automatic int pick_stream(int q, int budget);
    for (int i = 0; i < STREAMS; i++) begin
      int s;
      s = (model_stream[q] + i) % STREAMS;
      if (takeable(q, s) && cost_of(offers[q][s][0]) <= budget) return s;
    end
    return -1;
  endfunction

  function automatic bit has_offer(int q);
    for (int s = 0; s < STREAMS; s++) begin
      if (offers[q][s].size() != 0 && !front_dead(q, s)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void take_entry(int q, int s);
    req_t r;
    r = offers[q][s].pop_front();
    void'(offer_dead[q][s].pop_front());
    take_line[0][q*STREAMS+s] = 1'b1;
    model_stream[q] = (s + 1) % STREAMS;
    check_take(q, r);
    queue_beats[q] += longint'(r.beats);
    queue_takes[q]++;
    port_debt += cost_of(r);
    if (measuring) begin
      gap_open[q]  = 1'b1;
      gap_start[q] = cycle;
    end
    if (r.first && !r.empty) begin
      blocks_free[q]--;
      if (!r.last) begin
        lane_owns[q][r.stream] = 1'b1;
        lane_owner_job[q][r.stream] = int'(r.job);
      end else begin
        block_release.push_back(cycle + longint'(rand_range(0, 40)));
        block_release_queue.push_back(q);
      end
    end else if (r.last && lane_owns[q][r.stream]) begin
      lane_owns[q][r.stream] = 1'b0;
      block_release.push_back(cycle + longint'(rand_range(0, 40)));
      block_release_queue.push_back(q);
    end
  endfunction

  // One grant per cycle from the offer register queues, drops of aborted
  // entries, then this cycle's pushes
  function automatic void arbiter_model();
    int lanes[$];

    // Move the takes and drops of earlier cycles along to the streamer
    for (int i = TAKE_LAG; i > 0; i--) begin
      take_line[i] = take_line[i-1];
      drop_line[i] = drop_line[i-1];
    end
    take_line[0] = '0;
    drop_line[0] = '0;

    // Gaps end at the first cycle the queue has an offer again
    for (int q = 0; q < NQ; q++) begin
      if (gap_open[q] && has_offer(q)) begin
        longint unsigned gap;
        gap = cycle - gap_start[q];
        gaps++;
        gap_total += gap;
        if (gap > gap_max) begin
          gap_max   = gap;
          gap_queue = q;
        end
        gap_open[q] = 1'b0;
      end else if (gap_open[q] && !req.backlog[q]) begin
        gap_open[q] = 1'b0;
      end
    end

    // Mark the entries of aborted jobs, and drop dead entries from the front at
    // random times
    for (int q = 0; q < NQ; q++) begin
      for (int s = 0; s < STREAMS; s++) begin
        foreach (offers[q][s][i]) begin
          if (drop_seen[q][offers[q][s][i].job]) offer_dead[q][s][i] = 1'b1;
        end
        if (offers[q][s].size() != 0 && front_dead(q, s) && rand_range(0, 99) < drop_pct) begin
          void'(offers[q][s].pop_front());
          void'(offer_dead[q][s].pop_front());
          drop_line[0][q*STREAMS+s] = 1'b1;
          drops++;
        end
      end
    end

    // Grant
    if (port_debt > 0) port_debt--;
    unique case (model)
      MODEL_RANDOM: begin
        for (int q = 0; q < NQ; q++) begin
          bit waiting;
          bit other;
          waiting = 1'b0;
          other   = 1'b0;
          for (int s = 0; s < STREAMS; s++) begin
            if (takeable(q, s)) begin
              other = 1'b1;
              if (rand_range(0, 99) < take_pct) lanes.push_back(q * STREAMS + s);
            end else if (offers[q][s].size() != 0 && !front_dead(q, s)) begin
              waiting = 1'b1;
            end
          end
          if (waiting && other) block_waits++;
        end
        if (lanes.size() > 0) begin
          int lane;
          lane = lanes[rand_range(0, lanes.size()-1)];
          take_entry(lane / STREAMS, lane % STREAMS);
        end
      end
      MODEL_GREEDY: begin
        for (int i = 0; i < NQ; i++) begin
          int q;
          int s;
          q = (model_queue + i) % NQ;
          s = pick_stream(q, 1 << 30);
          if (s >= 0) begin
            take_entry(q, s);
            model_queue = (q + 1) % NQ;
            break;
          end
        end
      end
      default: begin
        if (port_debt < PORT_LIMIT) begin
          for (int step = 0; step <= NQ; step++) begin
            int q;
            int s;
            q = model_queue;
            if (!drr_fresh) begin
              deficit[q] += QUANTUM;
              if (deficit[q] > QUANTUM + 64) deficit[q] = QUANTUM + 64;
              drr_fresh = 1'b1;
            end
            s = pick_stream(q, deficit[q]);
            if (s >= 0) begin
              deficit[q] -= cost_of(offers[q][s][0]);
              take_entry(q, s);
              break;
            end
            if (!has_offer(q) && !req.backlog[q]) deficit[q] = 0;
            model_queue = (q + 1) % NQ;
            drr_fresh   = 1'b0;
          end
        end
      end
    endcase
    req.take = take_line[TAKE_LAG];
    req.drop = drop_line[TAKE_LAG];

    // Payloads go to the arbiter's RAM and join their offers at the push
    if (req.payload_valid) begin
      payloads[req.payload_index][req.payload_slot] = req.payload;
      payload_fresh[req.payload_index][req.payload_slot] = 1'b1;
    end

    // Pushes land behind the entries left after this cycle's take and drops
    for (int q = 0; q < NQ; q++) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (req.push[q*STREAMS+s]) begin
          req_t   r;
          offer_t pushed;
          pushed = req.offer[q*STREAMS+s];
          r = join_request(pushed, payloads[q*STREAMS+s][pushed.slot], STREAM_W'(s));
          if (!payload_fresh[q*STREAMS+s][pushed.slot]) begin
            fail($sformatf(
                 "q%0d stream %0d pushes slot %0d without a new payload", q, s, pushed.slot));
          end
          payload_fresh[q*STREAMS+s][pushed.slot] = 1'b0;
          if (drop_seen[q][r.job]) begin
            fail($sformatf("q%0d stream %0d pushes job %0d a cycle into its abort", q, s, r.job));
          end
          offers[q][s].push_back(r);
          offer_dead[q][s].push_back(drop_seen[q][r.job]);
          if (offers[q][s].size() > OFFERS) begin
            fail($sformatf(
                 "q%0d stream %0d holds %0d offers, over the depth of %0d",
                 q,
                 s,
                 offers[q][s].size(),
                 OFFERS
                 ));
          end
        end
      end
      drop_seen[q] = abort.jobs[q] | {JOB_SLOTS{abort.flush[q]}};
    end
  endfunction

  task automatic drive_cycle();
    int take_queue;
    int candidates [$];

    job.valid = 1'b0;
    abort.release_q = '0;
    req.take = '0;
    req.drop = '0;
    mem.r_valid = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      cfg.qcfg[q].cap_chunks = CAP_W'(cap_cut ? cap_queue[q] : cap_value);
    end

    // Finish aborts: release once drained, then drop the jobs
    for (int q = 0; q < NQ; q++) begin
      if (release_pending[q]) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (abort_mask[q][j]) retire(q, j);
        end
        release_pending[q] = 1'b0;
        abort_active[q] = 1'b0;
        abort_mask[q] = '0;
        abort_flush[q] = 1'b0;
        abort.jobs[q] = '0;
        abort.flush[q] = 1'b0;
        aborts_done++;
      end else if (abort_active[q] && abort.drained[DRAIN_CSR][q]
          && cycle >= release_after[q] && cycle >= abort_changed[q] + MIN_HOLD) begin
        foreach (reads[i]) begin
          if (reads[i].qid == q && abort_mask[q][reads[i].job]) begin
            fail($sformatf("q%0d drained with a read of job %0d outstanding", q, reads[i].job));
          end
        end
        // Entries behind a live one stay in the arbiter with their kill mark
        for (int s = 0; s < STREAMS; s++) begin
          foreach (offers[q][s][i]) begin
            if (!job_dropped(q, offers[q][s][i].job)) break;
            fail($sformatf(
                 "q%0d drained with a request of job %0d at the front of the arbiter",
                 q,
                 offers[q][s][i].job
                 ));
          end
        end
        abort.release_q[q] = 1'b1;
        release_pending[q] = 1'b1;
      end
    end

    // Random aborts and queue resets of running jobs
    for (int q = 0; q < NQ; q++) begin
      if (!abort_active[q] && rand_range(0, 999999) < abort_rate) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (slot_busy[q][j] && slot_kind[q][j] == KIND_NORMAL && !abort_active[q]) begin
            start_abort(q, job_and_younger(q, j), 1'b0);
          end
        end
      end
      if (!abort_active[q] && rand_range(0, 999999) < flush_rate) begin
        logic [JOB_SLOTS-1:0] mask;
        mask = '0;
        for (int j = 0; j < JOB_SLOTS; j++) mask[j] = slot_busy[q][j];
        start_abort(q, mask, 1'b1);
      end
    end

    // Dispatch the jobs of a fault pair back to back, or a new job now and then
    if (pair_left > 0) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (!slot_busy[0][j] && cycle >= slot_free_at[0][j] && !job.valid) begin
          make_pair_job(0, j, pair_left == 2);
          start_job(0, j);
          pair_left--;
        end
      end
    end else if (jobs_left > 0 && (keep_fed || rand_range(0, 3) == 0)) begin
      int q;
      q = rand_range(0, queue_limit - 1);
      if (keep_fed) begin
        q = feed_queue;
        feed_queue = (feed_queue + 1) % queue_limit;
      end
      if (!abort_active[q]) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (!slot_busy[q][j] && cycle >= slot_free_at[q][j] && !job.valid) begin
            make_job(q, j);
            start_job(q, j);
            jobs_left--;
          end
        end
      end
    end

    #1;

    // Fault reports
    if (fault.valid[FSRC_CSR]) begin
      fault_t info;
      int q;
      int j;
      info = fault.info[FSRC_CSR];
      q = int'(info.qid);
      j = int'(info.job);
      faults_seen++;
      fault_codes[int'(info.code)]++;
      if (q >= NQ || !slot_busy[q][j]) begin
        fail($sformatf("fault for q%0d job %0d that is not running", q, j));
      end else if (!slot_faulted[q][j] && !slot_aborted[q][j]) begin
        if (slot_kind[q][j] == KIND_NORMAL) begin
          fail($sformatf(
               "q%0d job %0d: unexpected fault code %0h row %0d nnz %0d",
               q,
               j,
               info.code,
               info.row,
               info.nnz
               ));
        end else if (info.code != slot_fault[q][j].code
            || (info.code != FAULT_CSR_READ
                && (info.row != slot_fault[q][j].row || info.nnz != slot_fault[q][j].nnz))) begin
          fail($sformatf(
               "q%0d job %0d: fault code %0h row %0d nnz %0d, want %0h row %0d nnz %0d",
               q,
               j,
               info.code,
               info.row,
               info.nnz,
               slot_fault[q][j].code,
               slot_fault[q][j].row,
               slot_fault[q][j].nnz
               ));
        end
        slot_faulted[q][j] = 1'b1;
        queue_progress[q]  = cycle;
        if (pair_timing && q == 0 && j == pair_older) pair_older_reported = 1'b1;
        if (fault_abort_mask[q] == '0) begin
          fault_abort_at[q] = cycle + longint'(rand_range(0, fault_delay_max));
        end
        fault_abort_mask[q] = fault_abort_mask[q] | job_and_younger(q, j);
      end
    end

    // Start the aborts of faulted jobs that are due. The fault manager holds its
    // mask in the cycle of a release, so an abort due then starts a cycle later,
    // over the jobs that the release left running.
    for (int q = 0; q < NQ; q++) begin
      if (fault_abort_mask[q] != '0 && cycle >= fault_abort_at[q] && !release_pending[q]) begin
        logic [JOB_SLOTS-1:0] running;
        for (int j = 0; j < JOB_SLOTS; j++) running[j] = slot_busy[q][j];
        start_abort(q, fault_abort_mask[q] & running, 1'b0);
        fault_abort_mask[q] = '0;
      end
    end

    // Let aborts raised by a fault settle before the offers are sampled
    #1;

    // Arbiter model: one take per cycle
    arbiter_model();

    for (int i = block_release.size() - 1; i >= 0; i--) begin
      if (block_release[i] <= cycle) begin
        blocks_free[block_release_queue[i]]++;
        block_release.delete(i);
        block_release_queue.delete(i);
      end
    end

    // Memory address channel
    mem.ar_ready = rand_range(0, 99) < ar_ready_pct;
    if (mem.ar_valid && mem.ar_ready) begin
      read_t rd;
      if (mem.ar_len != 8'd0 || mem.ar_addr[4:0] != 5'd0) begin
        fail($sformatf("bad CSR read len %0d addr %0h", mem.ar_len, mem.ar_addr));
      end
      rd.tag  = int'(mem.ar_tag);
      rd.addr = mem.ar_addr;
      rd.qid  = int'(mem.ar_queue);
      rd.job  = int'(mem.ar_job);
      check_read_range(rd.tag, rd.addr, rd.qid, rd.job);
      rd.due = cycle + longint'(rand_range(lat_min, lat_max));
      if (pair_timing) begin
        int latency;
        latency = PAIR_LATENCY;
        if (rd.qid == 0 && rd.job == pair_older && rd.addr == pair_late_beat) begin
          latency += PAIR_COLUMN_DELAY + pair_late;
        end
        if (rd.qid == 0 && rd.job == pair_younger
            && (pair_case != PAIR_INDEX_INDEX || !rd.tag[MEM_TAG_W-1])) begin
          latency += pair_shift;
        end
        rd.due = cycle + longint'((latency < 1) ? 1 : latency);
      end
      if (rd.due <= tag_last_due[rd.tag]) rd.due = tag_last_due[rd.tag] + 1;
      tag_last_due[rd.tag] = rd.due;
      reads.push_back(rd);
    end

    // Memory read data, reordered across tags, in order within a tag
    begin
      int ready_index[$];
      bit tag_seen[128];
      foreach (reads[i]) begin
        if (!tag_seen[reads[i].tag]) begin
          tag_seen[reads[i].tag] = 1'b1;
          if (reads[i].due <= cycle) ready_index.push_back(i);
        end
      end
      if (ready_index.size() > 0) begin
        int pick;
        read_t rd;
        pick = ready_index[rand_range(0, ready_index.size()-1)];
        rd   = reads[pick];
        reads.delete(pick);
        mem.r_valid = 1'b1;
        mem.r_tag   = MEM_TAG_W'(rd.tag);
        mem.r_last  = 1'b1;
        mem.r_resp  = err_beat.exists(rd.addr >> 5) ? RESP_SLVERR : RESP_OKAY;
        for (int w = 0; w < 8; w++) begin
          mem.r_data[32*w+:32] = read_word(rd.addr + 4 * longint'(w));
        end
      end
    end

    // Jobs whose every request has been taken
    for (int q = 0; q < NQ; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (slot_busy[q][j] && !slot_aborted[q][j] && slot_kind[q][j] == KIND_NORMAL) begin
          bit left;
          left = 1'b0;
          for (int s = 0; s < STREAMS; s++) if (expect_q[q][j][s].size() != 0) left = 1'b1;
          if (!left) begin
            retire(q, j);
            jobs_done++;
          end
        end
      end
    end

    // Cut the chunk cap of a busy queue at a random cycle
    if (cap_cut) begin
      for (int q = 0; q < NQ; q++) begin
        bit busy;
        busy = 1'b0;
        for (int j = 0; j < JOB_SLOTS; j++) busy = busy || slot_busy[q][j];
        if (!busy) begin
          cut_at[q] = 0;
        end else if (cut_at[q] == 0) begin
          cut_at[q] = cycle + longint'(rand_range(20, 1500));
        end else if (cycle == cut_at[q]) begin
          cap_queue[q] = rand_range(0, 2);
          cap_cuts++;
        end
      end
    end

    // Hang watchdog per queue
    for (int q = 0; q < NQ; q++) begin
      bit busy;
      busy = abort_active[q];
      for (int j = 0; j < JOB_SLOTS; j++) busy = busy || slot_busy[q][j];
      if (!busy) queue_progress[q] = cycle;
      if (cycle - queue_progress[q] > WATCHDOG) begin
        fail($sformatf("q%0d made no progress for %0d cycles", q, WATCHDOG));
        $display("FAIL: %s hang in queue %0d", NAME, q);
        $fatal(1);
      end
    end
  endtask

  task automatic wait_idle(string phase);
    longint unsigned start;
    start = cycle;
    while (jobs_left > 0 || !all_idle()) begin
      @(posedge clk);
      if (cycle - start > 2000000) begin
        $display("FAIL: %s phase %s did not finish", NAME, phase);
        $fatal(1);
      end
    end
    $display("%s: %s done at cycle %0d (takes %0d, jobs %0d, faults %0d, aborts %0d)", NAME, phase,
             cycle, takes, jobs_done, faults_seen, aborts_done);
  endtask

  task automatic apply_reset(int cycles);
    tb_run = 1'b0;
    rst_n  = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    clear_state();
    job.valid = 1'b0;
    mem.r_valid = 1'b0;
    req.take = '0;
    req.drop = '0;
    rst_n = 1'b1;
    tb_run = 1'b1;
  endtask

  // Stop faults and aborts, lift the chunk caps and set the blocks of every queue
  function automatic void calm_traffic(int blocks);
    fault_pct  = 0;
    flush_rate = 0;
    abort_rate = 0;
    cap_value  = 16'hffff;
    for (int q = 0; q < NQ; q++) begin
      block_limit[q] = blocks;
      blocks_free[q] = blocks;
      cap_queue[q] = 16'hffff;
      cut_at[q] = 0;
    end
  endfunction

  // Target 2 jobs on every queue, all kept backlogged: queue 0 with FP32
  // dimension-1,024 rows, the others with FP32 dimension-32 rows
  task automatic shape_phase();
    localparam int WARM = 5000;
    localparam int WINDOW = 30000;
    int first_takes;
    int rate;
    longint unsigned first_cycle;
    longint unsigned total_beats;
    int worst_error;
    int unsigned latency_seed;

    // Reseed the latency draws, so that the figures of this phase do not move
    // with the timing of the phases before it. +shape_seed=N gives other draws.
    if (!$value$plusargs("shape_seed=%d", latency_seed)) latency_seed = 32'h51a9_0c3e;
    void'($urandom(latency_seed));

    $display("%s: phase shape, target 2 jobs on %0d queues, 600 ns memory, seed %0d", NAME, NQ,
             latency_seed);
    calm_traffic(64);
    for (int q = 0; q < NQ; q++) deficit[q] = 0;
    queue_limit = NQ;
    fixed_format = 1'b0;
    shape_jobs = 1'b1;
    keep_fed = 1'b1;
    ar_ready_pct = 100;
    lat_min = 192;
    lat_max = 384;
    job_state = 32'h3d1f_77a2;
    jobs_left = 1 << 30;

    // Supply: the arbiter takes an offer every cycle it has one
    model = MODEL_GREEDY;
    repeat (WARM) @(posedge clk);
    first_takes = takes;
    first_cycle = cycle;
    repeat (WINDOW) @(posedge clk);
    rate = 1000 * (takes - first_takes) / int'(cycle - first_cycle);
    $display("%s: shape supply %0d requests in %0d cycles, %0d per 1000 cycles (minimum %0d)",
             NAME, takes - first_takes, cycle - first_cycle, rate, SHAPE_RATE_MIN);
    if (rate < SHAPE_RATE_MIN) begin
      $display("FAIL: %s shape supply %0d per 1000 cycles is below %0d", NAME, rate,
               SHAPE_RATE_MIN);
      $fatal(1);
    end

    // Gaps: deficit round robin in beats over a port of one beat per cycle
    model = MODEL_DRR;
    port_debt = 0;
    repeat (WARM) @(posedge clk);
    for (int q = 0; q < NQ; q++) begin
      queue_beats[q] = 0;
      gap_open[q] = 1'b0;
    end
    measuring = 1'b1;
    repeat (WINDOW) @(posedge clk);
    measuring   = 1'b0;
    total_beats = 0;
    for (int q = 0; q < NQ; q++) total_beats += queue_beats[q];
    worst_error = 0;
    for (int q = 0; q < NQ; q++) begin
      int error;
      error = int'(10000 * NQ * queue_beats[q] / (total_beats == 0 ? 1 : total_beats)) - 10000;
      if (error < 0) error = -error;
      if (error > worst_error) worst_error = error;
    end
    $display(
        "%s: shape beat shares under the model arbiter, worst error %0d.%02d%% of the weight share",
        NAME, worst_error / 100, worst_error % 100);
    $display("%s: shape port %0d beats in %0d cycles, %0d take-to-offer gaps, mean %0d.%02d cycles",
             NAME, total_beats, WINDOW, gaps, gap_total / (gaps == 0 ? 1 : gaps),
             100 * gap_total / (gaps == 0 ? 1 : gaps) % 100);
    $display(
        "%s: shape longest gap from a take to the next offer %0d cycles (queue %0d, maximum %0d)",
        NAME, gap_max, gap_queue, GAP_MAX);
    if (gaps == 0 || gap_max > longint'(GAP_MAX)) begin
      $display("FAIL: %s longest gap from a take to the next offer is %0d cycles, over %0d", NAME,
               gap_max, GAP_MAX);
      $fatal(1);
    end
    if (worst_error > 500) begin
      $display("FAIL: %s beat share error %0d.%02d%% is over 5%%", NAME, worst_error / 100,
               worst_error % 100);
      $fatal(1);
    end

    // Let the dispatched jobs finish
    jobs_left = 0;
    model = MODEL_GREEDY;
    wait_idle("shape");
    shape_jobs = 1'b0;
    keep_fed = 1'b0;
    model = MODEL_RANDOM;
  endtask

  // Target 2 with two-nonzero bags: queue 0 with two BF16 dimension-1,024 rows
  // of 80 nonzeros per job, the others with 64 BF16 dimension-32 rows of two
  // nonzeros (one-beat requests). The arbiter takes an offer every cycle it has
  // one, so each queue's takes are the supply of its streams and chunks.
  task automatic bag_phase();
    localparam int WARM = 5000;
    localparam int WINDOW = 30000;
    int low;
    int high;
    int low_queue;
    int unsigned latency_seed;

    if (!$value$plusargs("bag_seed=%d", latency_seed)) latency_seed = 32'h2b6e_91d4;
    void'($urandom(latency_seed));

    $display("%s: phase bags, two-nonzero rows on %0d queues, 600 ns memory, seed %0d", NAME,
             NQ - 1, latency_seed);
    calm_traffic(64);
    queue_limit = NQ;
    fixed_format = 1'b0;
    bag_jobs = 1'b1;
    keep_fed = 1'b1;
    ar_ready_pct = 100;
    lat_min = 192;
    lat_max = 384;
    job_state = 32'h6c03_a5e1;
    jobs_left = 1 << 30;
    model = MODEL_GREEDY;

    // Count each queue's takes over the window
    repeat (WARM) @(posedge clk);
    for (int q = 0; q < NQ; q++) queue_takes[q] = 0;
    repeat (WINDOW) @(posedge clk);
    low = WINDOW;
    high = 0;
    low_queue = 1;
    for (int q = 1; q < NQ; q++) begin
      if (queue_takes[q] < low) begin
        low = queue_takes[q];
        low_queue = q;
      end
      if (queue_takes[q] > high) high = queue_takes[q];
    end
    low  = 1000 * low / WINDOW;
    high = 1000 * high / WINDOW;
    $display(
        "%s: bag supply per 1000 cycles, queues 1 to %0d from %0d (queue %0d) to %0d, queue 0 %0d (minimum %0d)",
        NAME, NQ - 1, low, low_queue, high, 1000 * queue_takes[0] / WINDOW, BAG_RATE_MIN);
    if (low < BAG_RATE_MIN) begin
      $display("FAIL: %s bag supply of queue %0d is %0d per 1000 cycles, below %0d", NAME,
               low_queue, low, BAG_RATE_MIN);
      $fatal(1);
    end

    // Let the dispatched jobs finish
    jobs_left = 0;
    wait_idle("bags");
    bag_jobs = 1'b0;
    keep_fed = 1'b0;
    model = MODEL_RANDOM;
  endtask

  // Reset for one cycle while queue 0 runs an older job after the abort of a
  // younger slot that, like a bad descriptor, never reached the streamer. The
  // reset cycle grants a row-pointer fetch of queue 0.
  task automatic short_reset_phase();
    int tries;
    bit reached;
    longint unsigned abort_start;

    $display("%s: phase short reset, one-cycle reset after a younger job's abort", NAME);
    calm_traffic(2);
    queue_limit = NQ;
    fixed_format = 1'b0;
    big_rows = 24;
    take_pct = 60;
    ar_ready_pct = 75;
    lat_min = 10;
    lat_max = 200;
    reached = 1'b0;
    for (tries = 0; tries < 20 && !reached; tries++) begin
      int older;
      longint unsigned start;
      jobs_left = 3 * NQ;

      // Wait for a new job on an idle queue 0, then abort the free slot
      start = cycle;
      while (!(slot_busy[0][0] ^ slot_busy[0][1]) || abort_active[0]
          || slot_order[0][slot_busy[0][0] ? 0 : 1] != dispatch_count) begin
        @(posedge clk);
        if (cycle - start > 100000) begin
          $display("FAIL: %s queue 0 never ran a single job", NAME);
          $fatal(1);
        end
      end
      older = slot_busy[0][0] ? 0 : 1;
      release_after[0] = cycle + longint'(rand_range(0, 150));
      start_abort(0, JOB_SLOTS'(1) << (1 - older), 1'b0);
      abort_start = cycle;

      // Reset in a cycle that grants a row-pointer fetch of queue 0
      start = cycle;
      while (slot_busy[0][older] && cycle - start < 4000 && !reached) begin
        @(posedge clk);
        #4;
        reached = u_dut.u_beats.fetch_grant[0];
      end
      if (!reached) begin
        wait_idle("short reset try");
      end
    end
    if (!reached) begin
      $display("FAIL: %s no row-pointer fetch of queue 0 after an abort in %0d tries", NAME, tries);
      $fatal(1);
    end
    begin
      int busy_slots;
      busy_slots = 0;
      foreach (slot_busy[q, j]) busy_slots += int'(slot_busy[q][j]);
      $display("%s: one-cycle reset at cycle %0d, %0d cycles after the abort, %0d jobs running",
               NAME, cycle, cycle - abort_start, busy_slots);
      $display("%s: abort still held %0b, %0d reads out, attempt %0d", NAME, abort_active[0],
               reads.size(), tries);
    end
    jobs_left = 0;
    apply_reset(1);

    // Check that nothing of the old jobs comes out while no job is dispatched
    #3;
    repeat (64) begin
      if (mem.ar_valid || req.push != '0 || req.payload_valid || req.backlog != '0
          || fault.valid[FSRC_CSR] || abort.drained[DRAIN_CSR] != '1) begin
        fail($sformatf(
             "after the one-cycle reset: ar %0b push %0h payload %0b backlog %0h fault %0b drained %0h",
             mem.ar_valid,
             req.push,
             req.payload_valid,
             req.backlog,
             fault.valid[FSRC_CSR],
             abort.drained[DRAIN_CSR]
             ));
      end
      @(posedge clk);
      #4;
    end

    // Run new jobs on every queue
    jobs_left = 4 * NQ;
    wait_idle("short reset");
    big_rows = 0;
  endtask

  // Fault pairs on queue 0 at a range of shifts of the younger job's reads.
  // Each pair must end with both jobs aborted and the older job's own fault
  // reported. The shifts must bring the older job's fault in the same cycle as
  // the younger job's and one and two cycles after it.
  task automatic fault_pair_phase();
    // Shifts around the collisions of each case, and steps of one cycle in the
    // older job's late beat where the younger job's fault moves by several
    localparam int SHIFT_FIRST[PAIR_CASES] = '{25, 115, 115};
    localparam int SHIFT_LAST[PAIR_CASES] = '{80, 150, 150};
    localparam int LATE_STEPS[PAIR_CASES] = '{1, 3, 3};
    int offsets[PAIR_CASES][int];
    int pairs;

    $display("%s: phase fault pairs, older and younger job of queue 0 faulting together", NAME);
    calm_traffic(2);
    queue_limit = 1;
    fixed_format = 1'b0;
    jobs_left = 0;
    take_pct = 80;
    ar_ready_pct = 100;
    pair_timing = 1'b1;
    pairs = 0;
    for (int c = 0; c < PAIR_CASES; c++) begin
      pair_case = pair_e'(c);
      for (int step = 0; step < LATE_STEPS[c] * (SHIFT_LAST[c] - SHIFT_FIRST[c] + 1); step++) begin
        int shift;
        longint unsigned start;
        start = cycle;
        while (!all_idle()) begin
          @(posedge clk);
          if (cycle - start > PAIR_TIMEOUT) begin
            $display("FAIL: %s queue 0 not idle before a fault pair", NAME);
            $fatal(1);
          end
        end
        pair_older = -1;
        pair_younger = -1;
        shift = SHIFT_FIRST[c] + step / LATE_STEPS[c];
        pair_late = step % LATE_STEPS[c];
        pair_shift = shift;
        job_state = 32'h6b2f_0d35;
        pair_older_reported = 1'b0;
        pair_left = 2;
        start = cycle;
        while (pair_left > 0 || !all_idle()) begin
          @(posedge clk);
          if (cycle - start > PAIR_TIMEOUT && pair_older < 0) begin
            $display("FAIL: %s pair %s shift %0d not dispatched", NAME, pair_case.name(), shift);
            $fatal(1);
          end else if (cycle - start > PAIR_TIMEOUT) begin
            fail($sformatf(
                 "pair %s shift %0d late %0d: older job %0d still %s after %0d cycles (faulted %0b)",
                 pair_case.name(),
                 shift,
                 pair_late,
                 pair_older,
                 slot_aborted[0][pair_older] ? string'("aborting") : string'("running"),
                 PAIR_TIMEOUT,
                 slot_faulted[0][pair_older]
                 ));
            $display("FAIL: %s fault pair hangs", NAME);
            $fatal(1);
          end
        end
        pairs++;
        if (!pair_older_reported) begin
          fail($sformatf(
               "pair %s shift %0d late %0d: the older job's fault was never reported",
               pair_case.name(),
               shift,
               pair_late
               ));
        end else if (source_seen[0][pair_younger]) begin
          int offset;
          offset = int'(source_at[0][pair_older]) - int'(source_at[0][pair_younger]);
          if (!offsets[c].exists(offset)) offsets[c][offset] = 0;
          offsets[c][offset]++;
        end
      end
    end
    pair_timing = 1'b0;
    queue_limit = NQ;

    // Report how often the older job's fault came at each cycle from the younger one's
    $display("%s: %0d fault pairs", NAME, pairs);
    for (int c = 0; c < PAIR_CASES; c++) begin
      string line;
      pair_e kind;
      kind = pair_e'(c);
      line = "";
      for (int offset = -2; offset <= 2; offset++) begin
        line = {
          line, $sformatf(" %0d:%0d", offset, offsets[c].exists(offset) ? offsets[c][offset] : 0)
        };
      end
      $display("%s: pair %s, pairs per cycle offset of the older fault%s", NAME, kind.name(), line);
    end
    if (!offsets[PAIR_INDEX_INDEX].exists(
            1
        ) || !offsets[PAIR_INDEX_INDEX].exists(
            2
        ) || !offsets[PAIR_INDEX_ROWPTR].exists(
            0
        ) || !offsets[PAIR_READ_ROWPTR].exists(
            0
        )) begin
      $display("FAIL: %s fault pairs missed a collision", NAME);
      $fatal(1);
    end
  endtask

  initial begin
    void'($urandom(32'h5eed_c5a1));
    for (int q = 0; q < NQ; q++) block_limit[q] = 2;
    clear_state();
    repeat (3) @(posedge clk);
    apply_reset(1);

    // Main path: one queue, FP32 weighted sum
    $display("%s: phase smoke, one queue FP32 sum", NAME);
    simple_jobs = 1'b1;
    queue_limit = 1;
    jobs_left = 8;
    rows_max = 12;
    wait_idle("smoke");

    // Random jobs on every queue, faults and aborts
    $display("%s: phase random, all queues, formats, faults and aborts", NAME);
    simple_jobs = 1'b0;
    queue_limit = NQ;
    fault_pct = 20;
    abort_rate = 20;
    take_pct = 60;
    lat_min = 5;
    lat_max = 300;
    jobs_left = 120;
    wait_idle("random");

    // Minimum chunk cap, one block per queue, long rows on every stream
    $display("%s: phase min cap, cap 2 and one block, long and short rows", NAME);
    fault_pct  = 0;
    abort_rate = 0;
    cap_value  = 0;
    for (int q = 0; q < NQ; q++) begin
      block_limit[q] = 1;
      blocks_free[q] = 1;
    end
    big_rows  = 12;
    nnz_max   = 80;
    take_pct  = 80;
    jobs_left = 16;
    wait_idle("min cap");

    // Short weighted jobs at every array alignment, starting mid-beat
    $display("%s: phase edges, short jobs at every column and value alignment", NAME);
    cap_value = 16'hffff;
    big_rows  = 0;
    for (int q = 0; q < NQ; q++) begin
      block_limit[q] = 2;
      blocks_free[q] = 2;
    end
    edge_jobs = 1'b1;
    rows_max  = 4;
    fault_pct = 10;
    jobs_left = 512;
    wait_idle("edges");
    edge_jobs = 1'b0;
    rows_max  = 12;

    // Queue resets and a block reset in mid-traffic
    $display("%s: phase resets, queue resets and reset under traffic", NAME);
    cap_value = 6;
    big_rows  = 0;
    for (int q = 0; q < NQ; q++) begin
      block_limit[q] = 2;
      blocks_free[q] = 2;
    end
    fault_pct  = 15;
    flush_rate = 100;
    abort_rate = 100;
    jobs_left  = 40;
    repeat (3000) @(posedge clk);
    begin
      int busy_slots;
      busy_slots = 0;
      foreach (slot_busy[q, j]) busy_slots += int'(slot_busy[q][j]);
      $display("%s: reset under traffic at cycle %0d with %0d jobs running, %0d reads out", NAME,
               cycle, busy_slots, reads.size());
    end
    apply_reset(4);
    jobs_left = 40;
    // Dispatch in the first cycle after reset
    wait_idle("resets");

    // Offer rate of one queue with BF16 dimension-128 rows, every offer taken
    $display("%s: phase rate, one queue BF16 dim 128, 600 ns memory", NAME);
    calm_traffic(64);
    queue_limit = 1;
    fixed_format = 1'b1;
    rows_max = 64;
    take_pct = 100;
    ar_ready_pct = 100;
    lat_min = 192;
    lat_max = 384;
    job_state = 32'h7a3c_19e5;
    jobs_left = 16;
    begin
      int first_takes;
      int rate;
      longint unsigned first_cycle;
      first_takes = takes;
      first_cycle = cycle;
      wait_idle("rate");
      rate = 1000 * (takes - first_takes) / int'(cycle - first_cycle);
      $display("%s: rate %0d requests in %0d cycles, %0d per 1000 cycles (minimum %0d)", NAME,
               takes - first_takes, cycle - first_cycle, rate, RATE_MIN);
      if (rate < RATE_MIN) begin
        $display("FAIL: %s offer rate %0d per 1000 cycles is below %0d", NAME, rate, RATE_MIN);
        $fatal(1);
      end
    end

    if (SHAPE) begin
      shape_phase();
      bag_phase();
    end

    short_reset_phase();

    // Jobs past 256 rows at the minimum chunk cap, one block per queue
    $display("%s: phase long jobs, %0d rows at cap 2 and one block", NAME, LONG_ROWS);
    calm_traffic(1);
    cap_value = 0;
    queue_limit = NQ;
    big_rows = LONG_ROWS;
    nnz_max = 16;
    wide_pct = 0;
    take_pct = 80;
    jobs_left = 4;
    wait_idle("long jobs");
    big_rows = 0;
    wide_pct = 30;

    // Rows past 128 in pairs that share a beat of the column array, 6 nonzeros
    // from the start of the beat and 10 that run into the next beat. Both first
    // requests land together, and when the second row takes the one block, its
    // walk goes on only with the chunk kept back for block owners.
    $display("%s: phase long pairs, %0d rows of 6 and 10 nonzeros at cap 2 and one block", NAME,
             LONG_ROWS);
    calm_traffic(1);
    cap_value = 0;
    queue_limit = NQ;
    big_rows = LONG_ROWS;
    paired_rows = 1'b1;
    wide_pct = 0;
    take_pct = 80;
    jobs_left = 4;
    wait_idle("long pairs");
    paired_rows = 1'b0;
    big_rows = 0;
    wide_pct = 30;

    // Chunk cap cut below the chunks held, while staged rows wait for the one block
    $display("%s: phase cap cut, cap written to 0, 1 or 2 under one block per queue", NAME);
    calm_traffic(1);
    cap_cut = 1'b1;
    wide_pct = 0;
    rows_max = 24;
    take_pct = 80;
    queue_limit = 1;
    jobs_left = 16;
    wait_idle("cap cut, one queue");
    queue_limit = NQ;
    jobs_left   = 6 * NQ;
    wait_idle("cap cut");
    $display("%s: %0d cap cuts, %0d chunks taken at or above the cap", NAME, cap_cuts,
             over_cap_grants);
    cap_cut  = 1'b0;
    wide_pct = 30;
    rows_max = 12;

    fault_pair_phase();

    $display("%s: %0d CSR reads checked against the job arrays", NAME, reads_checked);
    $display("%s: coverage empty %0d, slice>0 %0d, split %0d, int8 header ranges %0d", NAME,
             takes_empty, takes_slice, takes_split, takes_two_ranges);
    $display("%s: coverage first requests waiting for a block %0d, drops %0d", NAME, block_waits,
             drops);
    $display("%s: coverage takes in the first cycle of an abort %0d", NAME, takes_at_abort);
    $display("%s: coverage rows from 128 on that take a block %0d", NAME, high_row_owners);
    $display("%s: coverage chunk operations only a block owner may make, from row 128 on %0d",
             NAME, high_owner_ops);
    foreach (fault_codes[c]) $display("%s: fault code %0h seen %0d times", NAME, c, fault_codes[c]);
    if (takes_empty == 0 || takes_slice == 0 || takes_split == 0 || takes_two_ranges == 0
        || block_waits == 0 || drops == 0 || fault_codes.size() < 3 || high_row_owners == 0
        || cap_cuts == 0 || over_cap_grants == 0 || high_owner_ops == 0) begin
      $display("FAIL: %s stimulus missed a case", NAME);
      $fatal(1);
    end

    if (errors != 0) begin
      $display("FAIL: %s %0d errors", NAME, errors);
      $fatal(1);
    end
    $display("PASS: %s", NAME);
    $finish;
  end

endmodule
