// Dequant lane unit testbench

module tb_dequant;
  import hgm_dp_pkg::*;

  localparam int LANES = 32;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int PROGRESS_STEP = 4000;
  localparam int RESET_AT = 7000;
  localparam int ROW_CAPACITY = 24000;
  localparam int ROW_W = 4 + 64 + 2 * LANES * 32;

  logic clk;
  logic rst_n;
  logic advance;
  logic in_valid;
  logic pass;
  logic [31:0] scale;
  logic [31:0] bias;
  logic [LANES-1:0][31:0] lane_in;
  logic [LANES-1:0] out_valid;
  logic [LANES-1:0][31:0] result;
  dq_scale_t scale_op;
  logic [DQ_MANT_W+1:0] scale_triple;
  dq_addend_t addend_op;
  dq_norm_t norm_op;

  hgm_dequant_prep u_prep (
      .clk         (clk),
      .advance     (advance),
      .scale       (scale),
      .bias        (bias),
      .scale_op    (scale_op),
      .scale_triple(scale_triple),
      .addend_op   (addend_op),
      .norm_op     (norm_op)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hgm_dequant u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .advance     (advance),
        .in_valid    (in_valid),
        .pass        (pass),
        .pass_value  (lane_in[lane]),
        .q           (lane_in[lane][7:0]),
        .scale_op    (scale_op),
        .scale_triple(scale_triple),
        .addend_op   (addend_op),
        .norm_op     (norm_op),
        .out_valid   (out_valid[lane]),
        .result      (result[lane])
    );
  end

  typedef struct {
    int unsigned index;
    logic pass;
    logic [31:0] scale;
    logic [31:0] bias;
    logic [LANES-1:0][31:0] lane_in;
    logic [LANES-1:0][31:0] expected;
  } row_t;

  logic [ROW_W-1:0] row_mem[ROW_CAPACITY];
  row_t pending[$];
  int fd;
  int total;
  int issued;
  int checked;
  int checked_pass;
  int lost_to_reset;
  int idle_cycles;
  bit reset_done;
  bit input_taken;
  string build_dir;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(string reason);
    $display("FAIL: dequant %s", reason);
    $fatal(1);
  endtask

  function automatic row_t read_row();
    row_t row;
    logic [3:0] kind;
    {kind, row.scale, row.bias, row.lane_in, row.expected} = row_mem[issued];
    row.pass = kind[0];
    row.index = issued;
    return row;
  endfunction

  // Put one row or a random bubble on the input
  task automatic drive_input(bit issue);
    row_t row;
    in_valid = issue;
    if (issue) begin
      row = read_row();
      issued++;
      pass = row.pass;
      scale = row.scale;
      bias = row.bias;
      lane_in = row.lane_in;
      pending.push_back(row);
    end else begin
      pass  = 1'($urandom());
      scale = $urandom();
      bias  = $urandom();
      for (int lane = 0; lane < LANES; lane++) lane_in[lane] = $urandom();
    end
  endtask

  // Check the results that leave the lanes at the coming edge
  task automatic check_output();
    row_t row;
    if (!(out_valid[0] && advance)) begin
      return;
    end
    if (out_valid != '1) fail("lanes out of step");
    if (pending.size() == 0) fail("result with nothing pending");
    row = pending.pop_front();
    for (int lane = 0; lane < LANES; lane++) begin
      if (result[lane] !== row.expected[lane]) begin
        $display(
            "row %0d pass %0d scale %08h bias %08h lane %0d input %08h: got %08h expected %08h",
            row.index, row.pass, row.scale, row.bias, lane, row.lane_in[lane], result[lane],
            row.expected[lane]);
        fail("result mismatch");
      end
    end
    checked++;
    if (row.pass) checked_pass++;
    if (checked % PROGRESS_STEP == 0) $display("dequant: %0d rows checked", checked);
  endtask

  initial begin
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = "build/unit/dequant";
    fd = $fopen({build_dir, "/dequant_count.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d", total) != 1) fail("cannot read the row count");
    $fclose(fd);
    if (total > ROW_CAPACITY) fail("more rows than the testbench holds");
    $readmemh({build_dir, "/dequant_vectors.hex"}, row_mem, 0, total - 1);
    $display("dequant: %0d rows of %0d lanes", total, LANES);

    rst_n   = 1'b0;
    advance = 1'b0;
    drive_input(1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Stream every row with random bubbles and stalls, and reset once in
    // mid-traffic with a row in the first cycle after it
    while (checked + lost_to_reset < total) begin
      @(negedge clk);
      if (!reset_done && issued >= RESET_AT) begin
        reset_done = 1'b1;
        rst_n = 1'b0;
        advance = 1'b1;
        drive_input(1'b0);
        lost_to_reset = pending.size();
        pending.delete();
        $display("dequant: reset with %0d rows in flight", lost_to_reset);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        drive_input(1'b1);
        continue;
      end
      input_taken = advance || !in_valid;
      advance = ($urandom_range(0, 7) != 0);
      check_output();
      if (input_taken) drive_input((issued < total) && ($urandom_range(0, 3) != 0));
      idle_cycles = (out_valid[0] && advance) ? 0 : idle_cycles + 1;
      if (idle_cycles > WATCHDOG_CYCLES) fail("watchdog: no result");
    end
    if (pending.size() != 0) fail("results left over");
    $display("dequant: %0d rows checked (%0d pass-through), %0d dropped by the reset", checked,
             checked_pass, lost_to_reset);
    $display("PASS: dequant");
    $finish;
  end

endmodule
