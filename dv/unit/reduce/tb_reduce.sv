// Reduction unit testbench

module tb_reduce;
  import hgm_pkg::*;

  localparam int NUM_QUEUES = 4;
  localparam int ACC_VECTORS = 64;
  localparam int ABORT_QID = 2;
  localparam int ABORT_JOB = 1;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int PROGRESS_STEP = 500;
  localparam int INFO_FIELDS = 11;

  logic clk;
  logic rst_n;

  hgm_vec_if vec ();
  hgm_vec_if final_vec ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();

  hgm_reduce #(
      .ACC_VECTORS(ACC_VECTORS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .vec      (vec.dst),
      .final_vec(final_vec.src),
      .abort    (abort.unit)
  );

  typedef struct {
    vec_info_t info;
    vec_t data;
  } item_t;

  item_t inputs[$];
  item_t expected[$];
  int sent;
  int received;
  int skipped;
  int abort_total;
  int abort_sent;
  int abort_state;
  int drain_busy_cycles;
  int idle_cycles;
  logic in_fire;
  logic [159:0] noise;
  string build_dir;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int hazard_stalls;
  int forward_now;
  int forward_late;

  // Input transfers, sampled at the edge where they happen
  always_ff @(posedge clk) begin
    in_fire <= vec.valid && vec.ready;
  end

  // Count interlock stalls and forwarding, which the stimulus must reach
  always_ff @(posedge clk) begin
    if (rst_n && u_dut.advance) begin
      if (u_dut.in_valid && !u_dut.in_aborted && u_dut.hazard) hazard_stalls++;
      if (u_dut.stage_reads[3] && u_dut.fwd_now_q) forward_now++;
      if (u_dut.stage_reads[3] && u_dut.fwd_late_q) forward_late++;
    end
  end

  task automatic fail(string reason);
    $display("FAIL: reduce %s", reason);
    $fatal(1);
  endtask

  function automatic bit is_abort_job(vec_info_t info);
    return info.meta.qid == QUEUE_W'(ABORT_QID) && info.meta.job == JSLOT_W'(ABORT_JOB);
  endfunction

  // Read one phase: input vectors and the expected final vectors
  task automatic load_phase(string phase);
    int fd;
    logic [31:0] field[INFO_FIELDS];
    logic [31:0] word;
    item_t item;
    inputs.delete();
    expected.delete();
    fd = $fopen({build_dir, "/reduce_in_", phase, ".hex"}, "r");
    if (fd == 0) fail({"cannot open input file of phase ", phase});
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", field[0]) != 1) break;
      for (int i = 1; i < INFO_FIELDS; i++) void'($fscanf(fd, "%h", field[i]));
      item.info = '0;
      item.info.meta.qid = QUEUE_W'(field[0]);
      item.info.meta.job = JSLOT_W'(field[1]);
      item.info.meta.row = field[2];
      item.info.meta.first = field[3][0];
      item.info.meta.last = field[4][0];
      item.info.meta.mode = mode_e'(field[5][1:0]);
      item.info.meta.weight = field[6];
      item.info.meta.acc_base = ACC_W'(field[7]);
      item.info.meta.acc_class = ACC_CLASS_W'(field[8]);
      item.info.meta.fmt = ELEM_FP32;
      item.info.meta.elems = SLICE_ELEMS_W'(32 << field[8]);
      item.info.vec_index = VEC_IN_SLICE_W'(field[9]);
      item.info.last_vec = field[10][0];
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, "%h", word));
        item.data[lane] = word;
      end
      inputs.push_back(item);
    end
    $fclose(fd);

    fd = $fopen({build_dir, "/reduce_out_", phase, ".hex"}, "r");
    if (fd == 0) fail({"cannot open output file of phase ", phase});
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", field[0]) != 1) break;
      for (int i = 1; i < 4; i++) void'($fscanf(fd, "%h", field[i]));
      item.info = '0;
      item.info.meta.qid = QUEUE_W'(field[0]);
      item.info.meta.job = JSLOT_W'(field[1]);
      item.info.meta.row = field[2];
      item.info.vec_index = VEC_IN_SLICE_W'(field[3]);
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, "%h", word));
        item.data[lane] = word;
      end
      if (!is_abort_job(item.info)) expected.push_back(item);
    end
    $fclose(fd);

    abort_total = 0;
    foreach (inputs[i]) if (is_abort_job(inputs[i].info)) abort_total++;
    abort_sent = 0;
    abort_state = 0;
    drain_busy_cycles = 0;
    $display("reduce: phase %s, %0d vectors in, %0d final expected, %0d of the aborted job", phase,
             inputs.size(), expected.size(), abort_total);
  endtask

  // Compare one final vector against the model
  task automatic check_final();
    item_t want;
    if (is_abort_job(final_vec.info)) begin
      if (abort_state == 3) fail("final vector of the aborted job after release");
      skipped++;
      return;
    end
    if (expected.size() == 0) fail("final vector with nothing expected");
    want = expected.pop_front();
    if (final_vec.info.meta.row != want.info.meta.row ||
        final_vec.info.vec_index != want.info.vec_index) begin
      $display("got row %0d vector %0d, expected row %0d vector %0d", final_vec.info.meta.row,
               final_vec.info.vec_index, want.info.meta.row, want.info.vec_index);
      fail("final vectors out of order");
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (final_vec.data[lane] !== want.data[lane]) begin
        $display("row %0d vector %0d lane %0d: got %08h expected %08h", want.info.meta.row,
                 want.info.vec_index, lane, final_vec.data[lane], want.data[lane]);
        fail("final value mismatch");
      end
    end
    received++;
    if (received % PROGRESS_STEP == 0) $display("reduce: %0d final vectors checked", received);
  endtask

  // Abort the job half way through its vectors, release it once the unit
  // reports drained and every vector of it has been offered. The report
  // lags the unit by one cycle, so it is read one cycle after the last offer
  // at the earliest.
  task automatic abort_control();
    if (abort_state inside {[1 : 2]} && !abort.drained[DRAIN_REDUCE][ABORT_QID]) begin
      drain_busy_cycles++;
    end
    unique case (abort_state)
      0:
      if (abort_total > 0 && abort_sent * 2 >= abort_total) begin
        abort.jobs[ABORT_QID][ABORT_JOB] = 1'b1;
        abort_state = 1;
        $display("reduce: abort asserted after %0d of %0d vectors", abort_sent, abort_total);
      end
      1: if (abort_sent == abort_total) abort_state = 2;
      2:
      if (abort.drained[DRAIN_REDUCE][ABORT_QID]) begin
        abort.jobs[ABORT_QID][ABORT_JOB] = 1'b0;
        abort_state = 3;
        $display("reduce: abort released");
      end
      default: ;
    endcase
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q != ABORT_QID && !abort.drained[DRAIN_REDUCE][q])
        fail("queue without abort not drained");
    end
  endtask

  // Drive the input side for the coming edge
  task automatic drive_input();
    if (in_fire) begin
      if (is_abort_job(inputs[0].info)) abort_sent++;
      void'(inputs.pop_front());
      sent++;
    end
    if (inputs.size() > 0 && (vec.valid && !in_fire || $urandom_range(0, 99) < 70)) begin
      vec.valid = 1'b1;
      vec.info  = inputs[0].info;
      vec.data  = inputs[0].data;
    end else begin
      vec.valid = 1'b0;
      noise = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      vec.info = noise[$bits(vec_info_t)-1:0];
    end
  endtask

  // Run one phase, optionally cut short by a reset after some vectors
  task automatic run_phase(int reset_after);
    idle_cycles = 0;
    while (inputs.size() > 0 || expected.size() > 0) begin
      @(negedge clk);
      final_vec.ready = ($urandom_range(0, 99) < 60);
      if (final_vec.valid && final_vec.ready) begin
        check_final();
        idle_cycles = 0;
      end
      drive_input();
      abort_control();
      if (in_fire) idle_cycles = 0;
      if (++idle_cycles > WATCHDOG_CYCLES) fail("watchdog: no progress");
      if (reset_after > 0 && sent >= reset_after) begin
        $display("reduce: reset after %0d vectors, %0d final vectors checked", sent, received);
        rst_n = 1'b0;
        vec.valid = 1'b0;
        repeat (3) @(negedge clk);
        return;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = "build/unit/reduce";
    rst_n = 1'b0;
    vec.valid = 1'b0;
    vec.info = '0;
    vec.data = '0;
    final_vec.ready = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) abort.jobs[q] = '0;
    abort.flush = '0;
    abort.release_q = '0;
    for (int q = 0; q < NUM_QUEUES; q++) abort.state[q] = QSTATE_ACTIVE;
    repeat (4) @(negedge clk);

    // Phase a runs until a reset in mid-traffic
    load_phase("a");
    rst_n = 1'b1;
    run_phase(inputs.size() * 3 / 5);

    // Phase b starts in the first cycle after the reset and runs to the end
    load_phase("b");
    received = 0;
    rst_n = 1'b1;
    drive_input_first();
    run_phase(0);
    repeat (20) @(negedge clk);
    if (final_vec.valid) fail("extra final vector");
    if (abort_state != 3) fail("abort never released");
    if (drain_busy_cycles == 0) fail("drain report never showed the vectors of the aborted job");
    $display("reduce: drain report low for %0d cycles of the abort", drain_busy_cycles);
    $display(
        "reduce: %0d interlock stalls, %0d forwards from the lanes, %0d from the late register",
        hazard_stalls, forward_now, forward_late);
    if (hazard_stalls == 0 || forward_now == 0 || forward_late == 0) begin
      fail("stimulus missed the interlock or a forwarding path");
    end
    $display("reduce: %0d final vectors checked, %0d of the aborted job skipped", received,
             skipped);
    $display("PASS: reduce");
    $finish;
  end

  // The first vector after reset is offered at once
  task automatic drive_input_first();
    vec.valid = 1'b1;
    vec.info  = inputs[0].info;
    vec.data  = inputs[0].data;
  endtask

endmodule
