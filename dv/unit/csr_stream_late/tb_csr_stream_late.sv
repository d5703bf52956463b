// CSR streamer testbench, takes and drops a cycle late

module tb_csr_stream_late #(
    parameter int NQ = 16,
    parameter int NC = 64
);

  // The arbiter may register its takes and drops. The offer rates must then
  // stay within the limits of the full build.
  tb_csr_stream #(
      .NQ      (NQ),
      .NC      (NC),
      .NAME    ("csr_stream_late"),
      .RATE_MIN(250),
      .SHAPE   (1'b1),
      .TAKE_LAG(1)
  ) u_tb ();

endmodule
