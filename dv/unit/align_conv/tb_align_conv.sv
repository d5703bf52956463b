// Aligner and converter unit testbench

module tb_align_conv;
  import hgm_pkg::*;

  localparam int NUM_QUEUES = 4;
  localparam int ABORT_QID = 2;
  localparam int ABORT_JOB = 1;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int PROGRESS_STEP = 1000;
  localparam int REQUEST_FIELDS = 9;

  logic clk;
  logic rst_n;

  hgm_beat_if beat ();
  hgm_vec_if vec ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();

  hgm_align_conv u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat.dst),
      .vec  (vec.src),
      .abort(abort.unit)
  );

  typedef struct {
    beat_info_t info;
    logic [GATHER_DATA_W-1:0] data;
  } beat_item_t;

  typedef struct {
    vec_info_t info;
    vec_t data;
  } vec_item_t;

  beat_item_t beats[$];
  vec_item_t expected[$];
  meta_t request_meta[int];
  logic in_fire;
  int sent;
  int received;
  int skipped;
  int abort_total;
  int abort_sent;
  int abort_state;
  bit cut_pending;
  bit cut_ready;
  int idle_cycles;
  int vector_cycles;
  logic [159:0] noise;
  string build_dir;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Beat transfers, sampled at the edge where they happen
  always_ff @(posedge clk) begin
    in_fire <= beat.valid && beat.ready;
  end

  task automatic fail(string reason);
    $display("FAIL: align_conv %s", reason);
    $fatal(1);
  endtask

  function automatic bit is_abort_job(meta_t meta);
    return meta.qid == QUEUE_W'(ABORT_QID) && meta.job == JSLOT_W'(ABORT_JOB);
  endfunction

  // Read one phase: requests with their beats, and the expected vectors
  task automatic load_phase(string phase);
    int fd;
    string kind;
    logic [31:0] field[REQUEST_FIELDS];
    logic [GATHER_DATA_W-1:0] data;
    logic [31:0] word;
    meta_t meta;
    beat_item_t item;
    vec_item_t vector;
    int index;
    beats.delete();
    expected.delete();
    request_meta.delete();
    fd = $fopen({build_dir, "/align_in_", phase, ".hex"}, "r");
    if (fd == 0) fail({"cannot open input file of phase ", phase});
    forever begin
      void'($fscanf(fd, "%s", kind));
      if (kind == "E") break;
      if (kind == "R") begin
        for (int i = 0; i < REQUEST_FIELDS; i++) void'($fscanf(fd, "%h", field[i]));
        // Fields the unit only passes along get random values
        noise = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        meta = noise[$bits(meta_t)-1:0];
        meta.qid = QUEUE_W'(field[0]);
        meta.job = JSLOT_W'(field[1]);
        meta.row = field[2];
        meta.mode = mode_e'(noise[1:0] % 3);
        meta.fmt = elem_fmt_e'(field[3][1:0]);
        meta.elems = SLICE_ELEMS_W'(field[4]);
        meta.hdr_off = 6'(field[5]);
        meta.hdr_beats = 2'(field[6]);
        meta.elem_off = 6'(field[7]);
        meta.beats = BEATS_W'(field[8]);
        request_meta[field[2]] = meta;
        index = 0;
      end else begin
        void'($fscanf(fd, "%h", data));
        item.info.meta = meta;
        item.info.index = BEATS_W'(index);
        item.info.err = 1'b0;
        item.data = data;
        beats.push_back(item);
        index++;
      end
    end
    $fclose(fd);

    fd = $fopen({build_dir, "/align_out_", phase, ".hex"}, "r");
    if (fd == 0) fail({"cannot open output file of phase ", phase});
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", field[0]) != 1) break;
      for (int i = 1; i < 5; i++) void'($fscanf(fd, "%h", field[i]));
      vector.info.meta = request_meta[field[2]];
      vector.info.vec_index = VEC_IN_SLICE_W'(field[3]);
      vector.info.last_vec = field[4][0];
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, "%h", word));
        vector.data[lane] = word;
      end
      if (!is_abort_job(vector.info.meta)) expected.push_back(vector);
    end
    $fclose(fd);

    abort_total = 0;
    foreach (beats[i]) if (is_abort_job(beats[i].info.meta)) abort_total++;
    abort_sent  = 0;
    abort_state = 0;
    cut_pending = 0;
    cut_ready   = 0;
    $display("align_conv: phase %s, %0d beats, %0d vectors expected, %0d beats of the aborted job",
             phase, beats.size(), expected.size(), abort_total);
  endtask

  // Compare one vector against the model
  task automatic check_vector();
    vec_item_t want;
    if (is_abort_job(vec.info.meta)) begin
      if (abort_state == 3) fail("vector of the aborted job after release");
      if (!vec.info.last_vec) cut_pending = 1;
      skipped++;
      return;
    end
    if (expected.size() == 0) fail("vector with nothing expected");
    want = expected.pop_front();
    if (vec.info !== want.info) begin
      $display("got row %0d vector %0d last %0d, expected row %0d vector %0d last %0d",
               vec.info.meta.row, vec.info.vec_index, vec.info.last_vec, want.info.meta.row,
               want.info.vec_index, want.info.last_vec);
      fail("vector info mismatch");
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (vec.data[lane] !== want.data[lane]) begin
        $display(
            "row %0d format %0d elems %0d elem_off %0d vector %0d lane %0d: got %08h expected %08h",
            want.info.meta.row, want.info.meta.fmt, want.info.meta.elems, want.info.meta.elem_off,
            want.info.vec_index, lane, vec.data[lane], want.data[lane]);
        fail("vector value mismatch");
      end
    end
    received++;
    if (received % PROGRESS_STEP == 0) $display("align_conv: %0d vectors checked", received);
  endtask

  // Abort the job half way through its beats, in the cycle after one of its
  // vectors left in mid-request with no vector behind it in the skid, so that the
  // rest of that request is cut after it. Release it once the unit reports
  // drained and every beat has been offered.
  task automatic abort_control();
    unique case (abort_state)
      0:
      if (abort_total > 0 && abort_sent * 2 >= abort_total && cut_ready && !vec.valid) begin
        abort.jobs[ABORT_QID][ABORT_JOB] = 1'b1;
        abort_state = 1;
        $display("align_conv: abort asserted after %0d of %0d beats", abort_sent, abort_total);
      end
      1: if (abort_sent == abort_total) abort_state = 2;
      2:
      if (abort.drained[DRAIN_ALIGN][ABORT_QID]) begin
        abort.jobs[ABORT_QID][ABORT_JOB] = 1'b0;
        abort_state = 3;
        $display("align_conv: abort released");
      end
      default: ;
    endcase
    cut_ready   = cut_pending;
    cut_pending = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q != ABORT_QID && !abort.drained[DRAIN_ALIGN][q]) fail("queue without abort not drained");
    end
  endtask

  // Drive the beat side for the coming edge
  task automatic drive_beat(int bubble_percent);
    if (in_fire) begin
      if (is_abort_job(beats[0].info.meta)) abort_sent++;
      void'(beats.pop_front());
      sent++;
    end
    if (beats.size() > 0 && (beat.valid && !in_fire || $urandom_range(
            0, 99
        ) >= bubble_percent)) begin
      beat.valid = 1'b1;
      beat.info  = beats[0].info;
      beat.data  = beats[0].data;
    end else begin
      beat.valid = 1'b0;
      noise = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      beat.info = noise[$bits(beat_info_t)-1:0];
    end
  endtask

  // Run one phase, optionally cut short by a reset after some beats
  task automatic run_phase(int reset_after, int bubble_percent, int ready_percent);
    idle_cycles   = 0;
    vector_cycles = 0;
    while (beats.size() > 0 || expected.size() > 0) begin
      @(negedge clk);
      vec.ready = ($urandom_range(0, 99) < ready_percent);
      if (vec.valid && vec.ready) begin
        check_vector();
        idle_cycles = 0;
      end
      drive_beat(bubble_percent);
      abort_control();
      vector_cycles++;
      if (in_fire) idle_cycles = 0;
      if (++idle_cycles > WATCHDOG_CYCLES) fail("watchdog: no progress");
      if (reset_after > 0 && sent >= reset_after) begin
        $display("align_conv: reset after %0d beats, %0d vectors checked", sent, received);
        rst_n = 1'b0;
        beat.valid = 1'b0;
        repeat (3) @(negedge clk);
        return;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = "build/unit/align_conv";
    rst_n = 1'b0;
    beat.valid = 1'b0;
    beat.info = '0;
    beat.data = '0;
    vec.ready = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) abort.jobs[q] = '0;
    abort.flush = '0;
    abort.release_q = '0;
    for (int q = 0; q < NUM_QUEUES; q++) abort.state[q] = QSTATE_ACTIVE;
    repeat (4) @(negedge clk);

    // Phase a runs with no bubbles or backpressure until a reset
    load_phase("a");
    rst_n = 1'b1;
    run_phase(beats.size() * 3 / 5, 0, 100);
    $display("align_conv: %0d vectors in %0d cycles before the reset", received, vector_cycles);

    // Phase b starts in the first cycle after the reset, with bubbles,
    // backpressure and an abort
    load_phase("b");
    received = 0;
    rst_n = 1'b1;
    beat.valid = 1'b1;
    beat.info = beats[0].info;
    beat.data = beats[0].data;
    run_phase(0, 30, 70);
    repeat (30) @(negedge clk);
    if (vec.valid) fail("extra vector");
    if (abort_state != 3) fail("abort never released");
    $display("align_conv: %0d vectors checked, %0d of the aborted job skipped", received, skipped);
    $display("PASS: align_conv");
    $finish;
  end

endmodule
