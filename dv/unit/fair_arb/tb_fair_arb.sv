// Fair arbiter unit testbench

module tb_fair_arb;

  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic reduced_done;
  logic full_done;
  int reduced_errors;
  int full_errors;
  longint cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tb_fair_arb_env #(
      .NAME       ("reduced"),
      .NUM_QUEUES (4),
      .RB_SLOTS   (64),
      .NUM_TAGS   (16),
      .ACC_VECTORS(64)
  ) u_reduced (
      .clk   (clk),
      .start (1'b1),
      .done  (reduced_done),
      .errors(reduced_errors)
  );

  tb_fair_arb_env #(
      .NAME       ("full"),
      .NUM_QUEUES (16),
      .RB_SLOTS   (512),
      .NUM_TAGS   (128),
      .ACC_VECTORS(256)
  ) u_full (
      .clk   (clk),
      .start (reduced_done),
      .done  (full_done),
      .errors(full_errors)
  );

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: fair_arb watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  initial begin
    cycles = 0;
    repeat (2) @(posedge clk);
    wait (full_done === 1'b1);
    if (reduced_errors + full_errors == 0) begin
      $display("PASS: fair_arb");
      $finish;
    end else begin
      $display("FAIL: fair_arb %0d errors", reduced_errors + full_errors);
      $fatal(1);
    end
  end

endmodule
