// Job-ordered FIFO checker

module hgm_csr_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int JOBS = 2,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int JOB_BITS = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  do_push,
    input logic                  do_pop,
    input logic [      JOBS-1:0] drop_q,
    input logic [  JOB_BITS-1:0] front_job,
    input logic [COUNT_BITS-1:0] count
);

  // The entry popped during a drop is always kept, which the write slot relies on
  a_pop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) do_pop && drop_q != '0 |-> !drop_q[front_job]);

  // Occupancy stays in range
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_BITS'(DEPTH));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) do_push |-> count < COUNT_BITS'(DEPTH));

endmodule

bind hgm_csr_fifo hgm_csr_fifo_chk #(
    .DEPTH(DEPTH),
    .JOBS (JOBS)
) u_csr_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .do_push  (do_push),
    .do_pop   (do_pop),
    .drop_q   (drop_q),
    .front_job(entry_job[read_index]),
    .count    (count)
);
