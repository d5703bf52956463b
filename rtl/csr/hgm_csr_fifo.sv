// Job-ordered flop FIFO with drop

module hgm_csr_fifo #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int JOBS = 2,
    // Accept pushes while a drop is held, at a cost in timing
    parameter bit PUSH_IN_DROP = 1'b0,
    localparam int INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int JOB_BITS = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     WIDTH-1:0] push_data,
    input  logic [  JOB_BITS-1:0] push_job,
    input  logic                  pop,
    input  logic [      JOBS-1:0] drop_jobs,
    output logic                  out_valid,
    output logic [     WIDTH-1:0] out_data,
    output logic                  full,
    output logic [COUNT_BITS-1:0] level,
    output logic [      JOBS-1:0] holds_job,

    // Entry positions, for data kept in a RAM beside the queue
    output logic [INDEX_BITS-1:0] write_slot,
    output logic [INDEX_BITS-1:0] read_slot
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [JOB_BITS-1:0] entry_job[DEPTH];
  logic [INDEX_BITS-1:0] read_index;
  logic [INDEX_BITS-1:0] write_index;
  logic [COUNT_BITS-1:0] count;
  logic [COUNT_BITS-1:0] kept;
  logic [COUNT_BITS-1:0] survivors;
  logic do_push;
  logic do_pop;
  logic [INDEX_BITS-1:0] next_read;
  logic [INDEX_BITS-1:0] push_index;
  logic [JOBS-1:0] drop_q;

  assign out_valid = (count != '0);
  assign out_data = entries[read_index];
  assign full = (count == COUNT_BITS'(DEPTH)) || (drop_jobs != '0) || (drop_q != '0);
  assign level = count;
  assign do_push = push && (PUSH_IN_DROP ? count != COUNT_BITS'(DEPTH) : !full);
  assign do_pop = pop && out_valid;
  assign next_read = read_index + INDEX_BITS'(do_pop);

  initial begin
    if ((DEPTH & (DEPTH - 1)) != 0) begin
      $error("hgm_csr_fifo: DEPTH must be a power of two");
    end
  end

  // Drop entries one cycle after the abort arrives, to keep the abort inputs
  // off the count and index paths. Pops are gated by the live abort meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop_jobs;
    end
  end

  // Count entries that survive a drop, with and without the popped one
  always_comb begin
    survivors = '0;
    holds_job = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [INDEX_BITS-1:0] distance;
      distance = INDEX_BITS'(i) - read_index;
      if (COUNT_BITS'(distance) < count) begin
        holds_job[entry_job[i]] = 1'b1;
        if (!drop_q[entry_job[i]]) begin
          survivors = survivors + 1'b1;
        end
      end
    end
    kept = survivors - COUNT_BITS'(do_pop);
  end

  // Store entries. A push during a drop lands right after the kept entries.
  // The popped entry is never one under drop, so the slot does not depend on
  // the pop, which keeps the pop off the write address path.
  assign push_index = (PUSH_IN_DROP && drop_q != '0) ? read_index + INDEX_BITS'(survivors)
      : write_index;

  assign write_slot = push_index;
  assign read_slot = read_index;

  always_ff @(posedge clk) begin
    if (do_push) begin
      entries[push_index]   <= push_data;
      entry_job[push_index] <= push_job;
    end
  end

  // Advance pointers. Entries arrive in job order and a drop covers the younger
  // job, so dropped entries always form the tail.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else if (drop_q != '0) begin
      read_index <= next_read;
      write_index <= next_read + INDEX_BITS'(kept) + INDEX_BITS'(do_push);
      count <= kept + COUNT_BITS'(do_push);
    end else begin
      read_index <= next_read;
      if (do_push) begin
        write_index <= write_index + 1'b1;
      end
      count <= count + COUNT_BITS'(do_push) - COUNT_BITS'(do_pop);
    end
  end

endmodule
