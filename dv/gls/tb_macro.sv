// Register-file model check

`timescale 1ns / 1ps

module tb_macro;

  localparam int OPERATIONS = 20000;

  logic clk = 1'b0;
  logic wen;
  logic [6:0] waddr;
  logic [63:0] wdata;
  logic [63:0] wmask;
  logic ren;
  logic [6:0] raddr;
  wire [63:0] rdata_128;
  wire [63:0] rdata_64;

  fakeregfile_128x64 u_128 (
      .wclk     (clk),
      .wen_in   (wen),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in (wmask),
      .rclk     (clk),
      .ren_in   (ren),
      .raddr_in (raddr),
      .rdata_out(rdata_128)
  );

  fakeregfile_64x64 u_64 (
      .wclk     (clk),
      .wen_in   (wen && !waddr[6]),
      .waddr_in (waddr[5:0]),
      .wdata_in (wdata),
      .wmask_in (wmask),
      .rclk     (clk),
      .ren_in   (ren && !raddr[6]),
      .raddr_in (raddr[5:0]),
      .rdata_out(rdata_64)
  );

  always #1 clk = ~clk;

  logic [63:0] expected_mem[128];
  logic [63:0] expected_128;
  logic [63:0] expected_64;
  int errors = 0;
  int reads = 0;
  int seed = 7;

  initial begin
    $display("tb_macro: %0d random operations on both models", OPERATIONS);
    wen = 1'b0;
    ren = 1'b0;

    // Fill every row so that reads compare known data
    for (int row = 0; row < 128; row++) begin
      @(negedge clk);
      wen = 1'b1;
      waddr = 7'(row);
      wdata = {$random(seed), $random(seed)};
      wmask = '1;
      expected_mem[row] = wdata;
    end

    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      wen   = ($random(seed) & 1) == 1;
      ren   = ($random(seed) & 1) == 1;
      waddr = 7'($random(seed));
      raddr = (($random(seed) & 3) == 0) ? waddr : 7'($random(seed));
      wdata = {$random(seed), $random(seed)};
      wmask = (($random(seed) & 1) == 1) ? '1 : {$random(seed), $random(seed)};

      // Reads return the row as it was before this edge
      if (ren) begin
        expected_128 = expected_mem[raddr];
        expected_64  = expected_mem[{1'b0, raddr[5:0]}];
      end
      if (wen) begin
        expected_mem[waddr] = (expected_mem[waddr] & ~wmask) | (wdata & wmask);
      end

      @(posedge clk);
      #0.1;
      if (ren) begin
        reads++;
        if (rdata_128 !== expected_128) begin
          errors++;
          $display("tb_macro: 128x64 row %0d read %h, expected %h", raddr, rdata_128, expected_128);
        end
        if (!raddr[6] && rdata_64 !== expected_64) begin
          errors++;
          $display("tb_macro: 64x64 row %0d read %h, expected %h", raddr, rdata_64, expected_64);
        end
      end
    end

    $display("tb_macro: %0d reads compared", reads);
    if (errors == 0 && reads > OPERATIONS / 4) begin
      $display("PASS: gls_macro");
      $finish(0);
    end
    $display("FAIL: gls_macro %0d mismatches", errors);
    $fatal(1);
  end

endmodule
