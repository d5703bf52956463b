// Register-file macro model, 128x64

module fakeregfile_128x64 (
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out
);

  localparam integer DEPTH = 128;

  reg [63:0] mem[0:DEPTH-1];
  integer row;

  // Write masked bits. An unknown enable or address spoils the whole array,
  // because the macro gives no guarantee about which row it hit.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= {64{1'bx}};
      end
    end
  end

  // Read the old row on a same-address write
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
