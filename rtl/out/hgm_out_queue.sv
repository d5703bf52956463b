// RAM queue with a prefetched head

module hgm_out_queue #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    localparam int ADDR_BITS = $clog2(DEPTH),
    localparam int HEAD_DEPTH = 3,
    localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1)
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

  logic [   ADDR_BITS-1:0] write_index;
  logic [   ADDR_BITS-1:0] read_index;
  logic [     ADDR_BITS:0] stored;
  logic                    push;
  logic                    read;
  logic                    read_pending;
  logic [       WIDTH-1:0] read_data;
  logic [HEAD_COUNT_W-1:0] head_count;
  // The read-ahead condition leaves room for every read in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    head_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_ready = (stored != (ADDR_BITS + 1)'(DEPTH));
  assign push = in_valid && in_ready;

  // Read ahead while the head buffer can take the data
  assign read = (stored != '0) && (head_count + HEAD_COUNT_W'(read_pending) < HEAD_COUNT_W'(HEAD_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (read) begin
        read_index <= read_index + 1'b1;
      end
      stored <= stored + (ADDR_BITS + 1)'(push) - (ADDR_BITS + 1)'(read);
      read_pending <= read;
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
      .rd_data(read_data)
  );

  hgm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (head_in_ready),
      .in_data  (read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (head_count)
  );

endmodule
