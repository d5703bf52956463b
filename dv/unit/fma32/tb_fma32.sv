// FMA lane unit testbench

module tb_fma32;
  import hgm_dp_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000;
  localparam int PROGRESS_STEP = 200000;
  localparam int RESET_AT = 400000;
  localparam int VECTOR_CAPACITY = 1200000;
  localparam int WORD_W = 132;

  logic clk;
  logic rst_n;
  logic advance;
  logic in_valid;
  logic op_max;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] addend;
  logic out_valid;
  logic [31:0] result;

  hgm_fma32 u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .in_valid (in_valid),
      .op_max   (op_max),
      .a        (a),
      .b        (b),
      .addend   (addend),
      .out_valid(out_valid),
      .result   (result)
  );

  typedef struct {
    int unsigned index;
    logic [3:0]  op;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] expected;
  } vector_t;

  vector_t pending[$];
  logic [31:0] in_addend;
  logic [31:0] addend_pipe[FMA_ADDEND_STAGE];
  logic [WORD_W-1:0] vector_mem[VECTOR_CAPACITY];
  int fd;
  int total;
  int issued;
  int checked;
  int lost_to_reset;
  int idle_cycles;
  bit reset_done;
  bit input_taken;
  string build_dir;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Hold each addend until its operation reaches the addend stage
  always_ff @(posedge clk) begin
    if (advance) begin
      addend_pipe[0] <= in_addend;
      for (int stage = 1; stage < FMA_ADDEND_STAGE; stage++) begin
        addend_pipe[stage] <= addend_pipe[stage-1];
      end
    end
  end

  assign addend = addend_pipe[FMA_ADDEND_STAGE-1];

  task automatic fail(string reason);
    $display("FAIL: fma32 %s", reason);
    $fatal(1);
  endtask

  function automatic vector_t read_vector();
    vector_t vector;
    {vector.op, vector.a, vector.b, vector.c, vector.expected} = vector_mem[issued];
    vector.index = issued;
    return vector;
  endfunction

  // Put one vector or a random bubble on the input
  task automatic drive_input(bit issue);
    vector_t vector;
    in_valid = issue;
    if (issue) begin
      vector = read_vector();
      issued++;
      op_max = vector.op[0];
      a = vector.a;
      b = vector.b;
      in_addend = vector.c;
      pending.push_back(vector);
    end else begin
      op_max = 1'($urandom());
      a = $urandom();
      b = $urandom();
      in_addend = $urandom();
    end
  endtask

  // Check the result that leaves the lane at the coming edge
  task automatic check_output();
    vector_t vector;
    if (!(out_valid && advance)) begin
      return;
    end
    if (pending.size() == 0) begin
      fail("result with nothing pending");
    end
    vector = pending.pop_front();
    if (result !== vector.expected) begin
      $display("vector %0d op %0d a %08h b %08h c %08h: got %08h expected %08h", vector.index,
               vector.op, vector.a, vector.b, vector.c, result, vector.expected);
      fail("result mismatch");
    end
    checked++;
    if (checked % PROGRESS_STEP == 0) begin
      $display("fma32: %0d results checked", checked);
    end
  endtask

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) begin
      build_dir = "build/unit/fma32";
    end
    fd = $fopen({build_dir, "/fma32_count.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d", total) != 1) begin
      fail("cannot read the vector count");
    end
    $fclose(fd);
    if (total > VECTOR_CAPACITY) begin
      fail("more vectors than the testbench holds");
    end
    $readmemh({build_dir, "/fma32_vectors.hex"}, vector_mem, 0, total - 1);
    $display("fma32: %0d vectors", total);

    rst_n   = 1'b0;
    advance = 1'b0;
    drive_input(1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Stream every vector with random bubbles and stalls, and reset once
    // in mid-traffic with an operation in the first cycle after it
    while (checked + lost_to_reset < total) begin
      @(negedge clk);
      if (!reset_done && issued >= RESET_AT) begin
        reset_done = 1'b1;
        rst_n = 1'b0;
        advance = 1'b1;
        drive_input(1'b0);
        lost_to_reset = pending.size();
        pending.delete();
        $display("fma32: reset with %0d operations in flight", lost_to_reset);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        drive_input(1'b1);
        continue;
      end
      input_taken = advance || !in_valid;
      advance = ($urandom_range(0, 7) != 0);
      check_output();
      if (input_taken) begin
        drive_input((issued < total) && ($urandom_range(0, 3) != 0));
      end
      idle_cycles = (out_valid && advance) ? 0 : idle_cycles + 1;
      if (idle_cycles > WATCHDOG_CYCLES) begin
        fail("watchdog: no result");
      end
    end
    if (pending.size() != 0) begin
      fail("results left over");
    end
    $display("fma32: %0d results checked, %0d dropped by the reset", checked, lost_to_reset);
    $display("PASS: fma32");
    $finish;
  end

endmodule
