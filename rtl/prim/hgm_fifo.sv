// Synchronous FIFO

module hgm_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [COUNT_BITS-1:0] count
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [INDEX_BITS-1:0] write_index;
  logic [INDEX_BITS-1:0] read_index;
  logic push;
  logic pop;

  assign in_ready = (count != COUNT_BITS'(DEPTH));
  assign out_valid = (count != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_index] <= in_data;
    end
  end

  // Read the head entry. At a depth that is not a power of two the unused
  // index codes read the last entry, so that no code selects a missing one.
  if (DEPTH == (1 << INDEX_BITS)) begin : g_read_full
    assign out_data = entries[read_index];
  end else begin : g_read_last
    always_comb begin
      out_data = entries[DEPTH-1];
      for (int e = 0; e < DEPTH - 1; e++) begin
        if (read_index == INDEX_BITS'(e)) begin
          out_data = entries[e];
        end
      end
    end
  end

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_index <= (write_index == INDEX_BITS'(DEPTH - 1)) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == INDEX_BITS'(DEPTH - 1)) ? '0 : read_index + 1'b1;
      end
      count <= count + COUNT_BITS'(push) - COUNT_BITS'(pop);
    end
  end

endmodule
