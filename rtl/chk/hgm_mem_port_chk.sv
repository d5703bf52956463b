// Memory port checker

module hgm_mem_port_chk
  import hgm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_mem_awvalid,
    input logic                      m_mem_awready,
    input logic [      MEM_ID_W-1:0] m_mem_awid,
    input logic [        ADDR_W-1:0] m_mem_awaddr,
    input logic [               7:0] m_mem_awlen,
    input logic                      m_mem_wvalid,
    input logic                      m_mem_wready,
    input logic [    MEM_DATA_W-1:0] m_mem_wdata,
    input logic [    MEM_STRB_W-1:0] m_mem_wstrb,
    input logic                      m_mem_wlast,
    input logic                      m_mem_bready,
    input logic                      m_mem_arvalid,
    input logic                      m_mem_arready,
    input logic [      MEM_ID_W-1:0] m_mem_arid,
    input logic [        ADDR_W-1:0] m_mem_araddr,
    input logic [               7:0] m_mem_arlen,
    input logic                      m_mem_rready,
    input logic                      desc_ar_ready,
    input logic                      csr_ar_ready,
    input logic                      desc_r_valid,
    input logic                      csr_r_valid,
    input logic                      out_aw_ready,
    input logic                      out_w_ready,
    input logic [ (1<<MEM_ID_W)-1:0] read_full,
    input logic [(1<<MEM_TAG_W)-1:0] write_full
);

  // Master channels hold until taken
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_arvalid && !m_mem_arready |=> m_mem_arvalid && $stable(
      m_mem_arid
  ) && $stable(
      m_mem_araddr
  ) && $stable(
      m_mem_arlen
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_awvalid && !m_mem_awready |=> m_mem_awvalid && $stable(
      m_mem_awid
  ) && $stable(
      m_mem_awaddr
  ) && $stable(
      m_mem_awlen
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_wvalid && !m_mem_wready |=> m_mem_wvalid && $stable(
      m_mem_wdata
  ) && $stable(
      m_mem_wstrb
  ) && $stable(
      m_mem_wlast
  ));

  // Nothing is offered or accepted in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !desc_ar_ready && !csr_ar_ready && !out_aw_ready
      && !out_w_ready);
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_mem_arvalid && !m_mem_awvalid && !m_mem_wvalid
      && !m_mem_rready && !m_mem_bready);

  // Responses are never back-pressured once out of reset
  a_response_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_mem_rready && m_mem_bready);

  // One read client at a time gets R
  a_one_r_client :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_r_valid && csr_r_valid));

  // Per-ID burst counts never overflow
  a_read_id_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_arvalid && m_mem_arready |-> !read_full[m_mem_arid]);
  a_write_id_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_awvalid && m_mem_awready |-> m_mem_awid[MEM_ID_W-1] == 1'b0
      && !write_full[m_mem_awid[MEM_TAG_W-1:0]]);

endmodule

bind hgm_mem_port hgm_mem_port_chk u_mem_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_mem_awvalid(m_mem_awvalid),
    .m_mem_awready(m_mem_awready),
    .m_mem_awid   (m_mem_awid),
    .m_mem_awaddr (m_mem_awaddr),
    .m_mem_awlen  (m_mem_awlen),
    .m_mem_wvalid (m_mem_wvalid),
    .m_mem_wready (m_mem_wready),
    .m_mem_wdata  (m_mem_wdata),
    .m_mem_wstrb  (m_mem_wstrb),
    .m_mem_wlast  (m_mem_wlast),
    .m_mem_bready (m_mem_bready),
    .m_mem_arvalid(m_mem_arvalid),
    .m_mem_arready(m_mem_arready),
    .m_mem_arid   (m_mem_arid),
    .m_mem_araddr (m_mem_araddr),
    .m_mem_arlen  (m_mem_arlen),
    .m_mem_rready (m_mem_rready),
    .desc_ar_ready(desc_rd.ar_ready),
    .csr_ar_ready (csr_rd.ar_ready),
    .desc_r_valid (desc_rd.r_valid),
    .csr_r_valid  (csr_rd.r_valid),
    .out_aw_ready (out_wr.aw_ready),
    .out_w_ready  (out_wr.w_ready),
    .read_full    (read_full),
    .write_full   (write_full)
);
