// Row-pointer beat RAM checker

module hgm_csr_beats_chk #(
    parameter int NUM_QUEUES = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_QUEUES-1:0] land_write,
    input logic [NUM_QUEUES-1:0] fetch_req,
    input logic [NUM_QUEUES-1:0] fetch_grant,
    input logic [NUM_QUEUES-1:0] fetch_valid
);

  // One landing and one fetch a cycle
  a_one_land :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(land_write));
  a_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_grant));

  // Grants of the last cycle. A grant in a reset cycle comes from the state
  // before the reset and returns no data, so the copy is cleared in reset.
  logic [NUM_QUEUES-1:0] grant_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_last <= '0;
    end else begin
      grant_last <= fetch_grant;
    end
  end

  // Every request is granted within one round of the queues
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [$clog2(NUM_QUEUES+1)-1:0] waited;

    always_ff @(posedge clk) begin
      if (!rst_n || !fetch_req[q] || fetch_grant[q]) begin
        waited <= '0;
      end else begin
        waited <= waited + 1'b1;
      end
    end

    a_granted_only_on_request :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_grant[q] |-> fetch_req[q]);
    a_data_follows_grant :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_valid[q] == grant_last[q]);
    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) waited < ($clog2(
        NUM_QUEUES + 1
    ))'(NUM_QUEUES));
  end

endmodule

bind hgm_csr_beats hgm_csr_beats_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_csr_beats_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .land_write (land_write),
    .fetch_req  (fetch_req),
    .fetch_grant(fetch_grant),
    .fetch_valid(fetch_valid)
);
