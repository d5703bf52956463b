// CSR streamer checker

module hgm_csr_stream_chk
  import hgm_pkg::*;
  import hgm_csr_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int CSR_CHUNKS = 64,
    localparam int HELD_W = $clog2(CSR_CHUNKS) + 1
) (
    input logic clk,
    input logic rst_n,

    // Offers
    input logic [NUM_QUEUES-1:0] valid,
    input req_t                  offer    [NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] take,
    input logic [NUM_QUEUES-1:0] no_block,
    input logic [ JOB_SLOTS-1:0] drop_jobs[NUM_QUEUES],

    // Pool counts and operations
    input logic [    HELD_W-1:0] used            [NUM_QUEUES],
    input logic [    HELD_W-1:0] used_marked     [NUM_QUEUES],
    input logic [     CAP_W-1:0] cap_eff         [NUM_QUEUES],
    input logic [    HELD_W-1:0] free_count,
    input logic [NUM_QUEUES-1:0] needs_reserve,
    input logic [NUM_QUEUES-1:0] established,
    input logic                  do_alloc,
    input logic                  do_mark,
    input logic                  op_owner_granted,
    input logic [NUM_QUEUES-1:0] op_grant
);

  localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  logic [QUEUE_BITS-1:0] granted_queue;
  logic [HELD_W:0] reserve_count;
  logic [CAP_W-1:0] cap_prev[NUM_QUEUES];
  logic [CAP_W-1:0] granted_cap;

  // Caps as the pool rules saw them one cycle earlier
  always_ff @(posedge clk) begin
    cap_prev <= cap_eff;
  end

  always_comb begin
    granted_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (op_grant[q]) begin
        granted_queue = QUEUE_BITS'(q);
      end
    end
    reserve_count = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      reserve_count = reserve_count + (HELD_W + 1)'(needs_reserve[q] && established[q]);
    end
    granted_cap = cap_prev[granted_queue];
  end

  // At most one chunk operation per cycle
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_grant));

  // Every established queue without an unmarked chunk keeps one chunk in the pool
  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (HELD_W + 1)'(free_count) >= reserve_count);

  // Chunk cap at each allocation, one below the cap for rows without a block
  a_cap_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_alloc && op_owner_granted |-> CAP_W'(used[granted_queue]) < granted_cap);
  a_cap_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_alloc && !op_owner_granted
      |-> CAP_W'(used[granted_queue]) + 1'b1 < granted_cap);
  a_mark_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_mark |-> CAP_W'(used_marked[granted_queue]) + 1'b1 < granted_cap);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [ROW_W-1:0] next_row[STREAMS];
    logic [SLICE_W-1:0] next_slice[STREAMS];
    logic [NNZ_W-1:0] taken[STREAMS];
    logic [STREAMS-1:0] open;
    logic [JSLOT_W-1:0] open_job[STREAMS];
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ordering fields of a taken offer are tracked
    req_t current;
    /* verilator lint_on UNUSEDSIGNAL */
    req_t held_offer;
    logic must_hold;

    assign current = offer[q];

    // Offer holds until taken, passed for lack of a block or withdrawn by abort
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        must_hold <= 1'b0;
      end else begin
        must_hold <= valid[q] && !take[q] && !no_block[q];
      end
      held_offer <= offer[q];
    end

    a_offer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        must_hold && !drop_jobs[q][held_offer.job] |-> valid[q] && offer[q] == held_offer);

    a_no_take_without_offer :
    assert property (@(posedge clk) disable iff (!rst_n) take[q] |-> valid[q]);

    a_offer_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[q] && !offer[q].empty |-> offer[q].stream == offer[q].row[STREAM_W-1:0]);

    // Taken requests of each stream run first to last in nonzero count, within
    // one row slice at a time
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open <= '0;
      end else begin
        for (int s = 0; s < STREAMS; s++) begin
          if (open[s] && drop_jobs[q][open_job[s]]) begin
            open[s] <= 1'b0;
          end
        end
        if (valid[q] && take[q]) begin
          if (current.first) begin
            open[current.stream] <= !current.last;
            open_job[current.stream] <= current.job;
            next_row[current.stream] <= current.row;
            next_slice[current.stream] <= current.slice;
            taken[current.stream] <= 1;
          end else begin
            taken[current.stream] <= taken[current.stream] + 1'b1;
            if (current.last) begin
              open[current.stream] <= 1'b0;
            end
          end
        end
      end
    end

    a_first_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[q] && take[q] && !open[offer[q].stream] |-> offer[q].first);
    a_no_first_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[q] && take[q] && open[offer[q].stream]
        |-> !offer[q].first && offer[q].row == next_row[offer[q].stream]
            && offer[q].slice == next_slice[offer[q].stream]
            && offer[q].job == open_job[offer[q].stream]);
    a_count_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[q] && take[q] && open[offer[q].stream]
        |-> (taken[offer[q].stream] + 1'b1 == offer[q].row_nnz) == offer[q].last);
    a_empty_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[q] && offer[q].empty |-> offer[q].first && offer[q].last && offer[q].beats == '0
            && offer[q].bursts == '0);
    a_bursts_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[q] && !offer[q].empty |-> offer[q].bursts >= BURSTS_W'(1) && offer[q].bursts <= BURSTS_W'(MAX_BURSTS)
            && offer[q].beats >= BEATS_W'(offer[q].bursts));
  end

endmodule

bind hgm_csr_stream hgm_csr_stream_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .CSR_CHUNKS(CSR_CHUNKS)
) u_csr_stream_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid           (req.valid),
    .offer           (req.offer),
    .take            (req.take),
    .no_block        (req.no_block),
    .drop_jobs       (drop_jobs),
    .used            (u_pool.used),
    .used_marked     (u_pool.used_marked),
    .cap_eff         (u_pool.cap_eff),
    .free_count      (u_pool.free_count),
    .needs_reserve   (u_pool.needs_reserve),
    .established     (u_pool.established),
    .do_alloc        (u_pool.do_alloc),
    .do_mark         (u_pool.do_mark),
    .op_owner_granted(u_pool.op_owner[u_pool.op_queue]),
    .op_grant        (u_pool.op_grant)
);
