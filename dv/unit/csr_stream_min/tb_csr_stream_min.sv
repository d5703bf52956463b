// CSR streamer testbench, smallest buffers

module tb_csr_stream_min #(
    parameter int NQ = 16,
    parameter int NC = 32,
    parameter int ROW_DEPTH = 1,
    parameter int SEGMENT_DEPTH = 1,
    parameter int OFFERS = 1
);

  // Progress is what this build checks, so the offer rate is reported only
  tb_csr_stream #(
      .NQ           (NQ),
      .NC           (NC),
      .NAME         ("csr_stream_min"),
      .RATE_MIN     (0),
      .ROW_DEPTH    (ROW_DEPTH),
      .SEGMENT_DEPTH(SEGMENT_DEPTH),
      .OFFERS       (OFFERS)
  ) u_tb ();

endmodule
