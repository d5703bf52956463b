// CSR streamer testbench, full build

module tb_csr_stream_full #(
    parameter int NQ = 16,
    parameter int NC = 64
);

  tb_csr_stream #(
      .NQ      (NQ),
      .NC      (NC),
      .NAME    ("csr_stream_full"),
      .RATE_MIN(250),
      .SHAPE   (1'b1)
  ) u_tb ();

endmodule
