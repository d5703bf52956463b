// Stream store checker

module hgm_csr_store_chk #(
    parameter int WIDTH = 16,
    parameter int SIDE_W = 1,
    parameter int DEPTH = 16,
    parameter int STREAMS = 4,
    parameter int JOBS = 2,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int JOB_BITS = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   STREAMS-1:0] push,
    input logic [     WIDTH-1:0] push_data,
    input logic [    SIDE_W-1:0] push_side,
    input logic [  JOB_BITS-1:0] push_job,
    input logic [   STREAMS-1:0] full,
    input logic [   STREAMS-1:0] read_req,
    input logic [   STREAMS-1:0] read_grant,
    input logic [   STREAMS-1:0] read_valid,
    input logic [     WIDTH-1:0] read_data,
    input logic [    SIDE_W-1:0] read_side,
    input logic [  JOB_BITS-1:0] read_job,
    input logic [      JOBS-1:0] drop_jobs,
    input logic [COUNT_BITS-1:0] count     [STREAMS],
    input logic [COUNT_BITS-1:0] held      [STREAMS][JOBS]
);

  // Shadow queues: every stream keeps its entries in push order, and a drop
  // keeps the entries in front of the first one of a dropped job
  logic [WIDTH-1:0] shadow_data[STREAMS][DEPTH];
  logic [SIDE_W-1:0] shadow_side[STREAMS][DEPTH];
  logic [JOB_BITS-1:0] shadow_job[STREAMS][DEPTH];
  logic [COUNT_BITS-1:0] shadow_count[STREAMS];
  logic [WIDTH-1:0] expect_data;
  logic [SIDE_W-1:0] expect_side;
  logic [JOB_BITS-1:0] expect_job;
  logic [JOBS-1:0] drop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        shadow_count[s] <= '0;
      end
    end else begin
      drop_q <= drop_jobs;
      for (int s = 0; s < STREAMS; s++) begin
        logic [COUNT_BITS-1:0] level;
        level = shadow_count[s];

        // Take the front entry on a grant, or the push itself when empty
        if (read_grant[s] && level == '0) begin
          expect_data <= push_data;
          expect_side <= push_side;
          expect_job  <= push_job;
        end else if (read_grant[s]) begin
          expect_data <= shadow_data[s][0];
          expect_side <= shadow_side[s][0];
          expect_job  <= shadow_job[s][0];
          for (int i = 0; i < DEPTH - 1; i++) begin
            shadow_data[s][i] <= shadow_data[s][i+1];
            shadow_side[s][i] <= shadow_side[s][i+1];
            shadow_job[s][i]  <= shadow_job[s][i+1];
          end
          level = level - 1'b1;
        end

        // Append a push
        if (push[s] && !(read_grant[s] && shadow_count[s] == '0)) begin
          shadow_data[s][INDEX_BITS'(level)] <= push_data;
          shadow_side[s][INDEX_BITS'(level)] <= push_side;
          shadow_job[s][INDEX_BITS'(level)]  <= push_job;
          level = level + 1'b1;
        end

        // Cut the tail at the first dropped entry
        if (drop_q != '0) begin
          for (int i = DEPTH - 1; i >= 0; i--) begin
            if (COUNT_BITS'(i) < shadow_count[s] && drop_q[shadow_job[s][i]]) begin
              level = COUNT_BITS'(i);
            end
          end
        end
        shadow_count[s] <= level;
      end
    end
  end

  // One push and one read a cycle, and never into a full stream
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push));
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (read_grant & ~read_req) == '0);
  a_no_drop_meets_read :
  assert property (@(posedge clk) disable iff (!rst_n) drop_q != '0 |-> read_grant == '0);

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [COUNT_BITS-1:0] held_sum;

    always_comb begin
      held_sum = '0;
      for (int j = 0; j < JOBS; j++) begin
        held_sum = held_sum + held[s][j];
      end
    end

    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n) push[s] |-> !full[s]);
    a_read_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_grant[s] |-> shadow_count[s] != '0 || push[s]);

    // Counts agree with the shadow queue, and per job they add up
    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) count[s] == shadow_count[s]);
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n) held_sum == count[s]);

    // Entries come out in push order
    a_read_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[s] |-> read_data == expect_data && read_side == expect_side
            && read_job == expect_job);
  end

endmodule

bind hgm_csr_store hgm_csr_store_chk #(
    .WIDTH  (WIDTH),
    .SIDE_W (SIDE_W),
    .DEPTH  (DEPTH),
    .STREAMS(STREAMS),
    .JOBS   (JOBS)
) u_csr_store_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .push_side (push_side),
    .push_job  (push_job),
    .full      (full),
    .read_req  (read_req),
    .read_grant(read_grant),
    .read_valid(read_valid),
    .read_data (read_data),
    .read_side (read_side),
    .read_job  (read_job),
    .drop_jobs (drop_jobs),
    .count     (count),
    .held      (held)
);
