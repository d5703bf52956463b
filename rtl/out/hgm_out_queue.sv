// RAM queue with the read register as head

module hgm_out_queue #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    localparam int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic [ADDR_BITS-1:0] write_index;
  logic [ADDR_BITS-1:0] read_index;
  logic [  ADDR_BITS:0] stored;
  logic                 push;
  logic                 read;
  logic                 head_valid;

  assign in_ready = (stored != (ADDR_BITS + 1)'(DEPTH));
  assign push = in_valid && in_ready;

  // Refill the head in the cycle it is taken. The RAM holds its read data
  // between reads, so the head needs no register of its own.
  assign read = (stored != '0) && (!head_valid || out_ready);

  assign out_valid = head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      stored <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (read) begin
        read_index <= read_index + 1'b1;
      end
      stored <= stored + (ADDR_BITS + 1)'(push) - (ADDR_BITS + 1)'(read);
      head_valid <= read || (head_valid && !out_ready);
    end
  end

  hgm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_index),
      .wr_data(in_data),
      .rd_en  (read),
      .rd_addr(read_index),
      .rd_data(out_data)
  );

endmodule
