// Hingham-SpMM top level

module hgm_top
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES  = 16,
    parameter int RB_SLOTS    = 512,
    parameter int NUM_TAGS    = 128,
    parameter int ACC_VECTORS = 256,
    parameter int CSR_CHUNKS  = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] instance_id,

    // AXI4-Lite register port
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    // AXI4 gather port, reads only
    output logic                     m_gather_arvalid,
    input  logic                     m_gather_arready,
    output logic [  GATHER_ID_W-1:0] m_gather_arid,
    output logic [       ADDR_W-1:0] m_gather_araddr,
    output logic [              7:0] m_gather_arlen,
    output logic [              2:0] m_gather_arsize,
    output logic [              1:0] m_gather_arburst,
    output logic                     m_gather_arlock,
    output logic [              3:0] m_gather_arcache,
    output logic [              2:0] m_gather_arprot,
    input  logic                     m_gather_rvalid,
    output logic                     m_gather_rready,
    input  logic [  GATHER_ID_W-1:0] m_gather_rid,
    input  logic [GATHER_DATA_W-1:0] m_gather_rdata,
    input  logic [              1:0] m_gather_rresp,
    input  logic                     m_gather_rlast,

    // AXI4 memory port
    output logic                  m_mem_awvalid,
    input  logic                  m_mem_awready,
    output logic [  MEM_ID_W-1:0] m_mem_awid,
    output logic [    ADDR_W-1:0] m_mem_awaddr,
    output logic [           7:0] m_mem_awlen,
    output logic [           2:0] m_mem_awsize,
    output logic [           1:0] m_mem_awburst,
    output logic                  m_mem_awlock,
    output logic [           3:0] m_mem_awcache,
    output logic [           2:0] m_mem_awprot,
    output logic                  m_mem_wvalid,
    input  logic                  m_mem_wready,
    output logic [MEM_DATA_W-1:0] m_mem_wdata,
    output logic [MEM_STRB_W-1:0] m_mem_wstrb,
    output logic                  m_mem_wlast,
    input  logic                  m_mem_bvalid,
    output logic                  m_mem_bready,
    input  logic [  MEM_ID_W-1:0] m_mem_bid,
    input  logic [           1:0] m_mem_bresp,
    output logic                  m_mem_arvalid,
    input  logic                  m_mem_arready,
    output logic [  MEM_ID_W-1:0] m_mem_arid,
    output logic [    ADDR_W-1:0] m_mem_araddr,
    output logic [           7:0] m_mem_arlen,
    output logic [           2:0] m_mem_arsize,
    output logic [           1:0] m_mem_arburst,
    output logic                  m_mem_arlock,
    output logic [           3:0] m_mem_arcache,
    output logic [           2:0] m_mem_arprot,
    input  logic                  m_mem_rvalid,
    output logic                  m_mem_rready,
    input  logic [  MEM_ID_W-1:0] m_mem_rid,
    input  logic [MEM_DATA_W-1:0] m_mem_rdata,
    input  logic [           1:0] m_mem_rresp,
    input  logic                  m_mem_rlast,

    output logic irq
);

  // Unit connections
  hgm_cfg_if #(.NUM_QUEUES(NUM_QUEUES)) cfg ();
  hgm_status_if #(.NUM_QUEUES(NUM_QUEUES)) status ();
  hgm_job_if job ();
  hgm_req_if #(.NUM_QUEUES(NUM_QUEUES)) req ();
  hgm_grant_if grant ();
  hgm_burst_if burst ();
  hgm_free_if free ();
  hgm_beat_if beat ();
  hgm_vec_if vec ();
  hgm_vec_if final_vec ();
  hgm_empty_if empty ();
  hgm_fault_if fault ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();
  hgm_record_if record ();
  hgm_mem_rd_if desc_rd ();
  hgm_mem_rd_if csr_rd ();
  hgm_mem_wr_if out_wr ();

  assign cfg.instance_id = instance_id;

  // Registers
  hgm_regs #(
      .NUM_QUEUES (NUM_QUEUES),
      .RB_SLOTS   (RB_SLOTS),
      .NUM_TAGS   (NUM_TAGS),
      .ACC_VECTORS(ACC_VECTORS),
      .CSR_CHUNKS (CSR_CHUNKS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .instance_id   (instance_id),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cfg           (cfg.regs),
      .status        (status.regs),
      .abort         (abort.watch),
      .irq           (irq)
  );

  // Descriptor fetch
  hgm_desc_fetch #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_desc_fetch (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.fetch),
      .status(status.fetch_src),
      .mem_rd(desc_rd.client),
      .job   (job.src),
      .fault (fault.src),
      .abort (abort.fetch),
      .record(record.watch)
  );

  // CSR streams
  hgm_csr_stream #(
      .NUM_QUEUES(NUM_QUEUES),
      .CSR_CHUNKS(CSR_CHUNKS)
  ) u_csr_stream (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .job   (job.dst),
      .mem_rd(csr_rd.client),
      .req   (req.stream),
      .fault (fault.src),
      .abort (abort.unit)
  );

  // Fair arbiter and resource allocation
  hgm_fair_arb #(
      .NUM_QUEUES (NUM_QUEUES),
      .RB_SLOTS   (RB_SLOTS),
      .NUM_TAGS   (NUM_TAGS),
      .ACC_VECTORS(ACC_VECTORS)
  ) u_fair_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .job  (job.dst),
      .req  (req.arb),
      .grant(grant.arb),
      .free (free.arb),
      .abort(abort.arb)
  );

  // Gather address and AR channel
  hgm_gather_issue #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_TAGS  (NUM_TAGS)
  ) u_gather_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job.dst),
      .grant           (grant.issue),
      .burst           (burst.issue),
      .free            (free.pool),
      .empty           (empty.src),
      .fault           (fault.src),
      .abort           (abort.unit),
      .m_gather_arvalid(m_gather_arvalid),
      .m_gather_arready(m_gather_arready),
      .m_gather_arid   (m_gather_arid),
      .m_gather_araddr (m_gather_araddr),
      .m_gather_arlen  (m_gather_arlen),
      .m_gather_arsize (m_gather_arsize),
      .m_gather_arburst(m_gather_arburst),
      .m_gather_arlock (m_gather_arlock),
      .m_gather_arcache(m_gather_arcache),
      .m_gather_arprot (m_gather_arprot)
  );

  // Return buffer
  hgm_return_buf #(
      .NUM_QUEUES(NUM_QUEUES),
      .RB_SLOTS  (RB_SLOTS),
      .NUM_TAGS  (NUM_TAGS)
  ) u_return_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_gather_arvalid(m_gather_arvalid),
      .m_gather_arready(m_gather_arready),
      .m_gather_arid   (m_gather_arid),
      .m_gather_rvalid (m_gather_rvalid),
      .m_gather_rready (m_gather_rready),
      .m_gather_rid    (m_gather_rid),
      .m_gather_rdata  (m_gather_rdata),
      .m_gather_rresp  (m_gather_rresp),
      .m_gather_rlast  (m_gather_rlast),
      .burst           (burst.ret),
      .beat            (beat.src),
      .free            (free.ret),
      .fault           (fault.src),
      .abort           (abort.ret),
      .status          (status.return_src)
  );

  // Aligner and converter
  hgm_align_conv u_align_conv (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat.dst),
      .vec  (vec.src),
      .abort(abort.unit)
  );

  // FMA lanes and accumulator
  hgm_reduce #(
      .ACC_VECTORS(ACC_VECTORS)
  ) u_reduce (
      .clk      (clk),
      .rst_n    (rst_n),
      .vec      (vec.dst),
      .final_vec(final_vec.src),
      .abort    (abort.unit)
  );

  // Output writer
  hgm_out_writer #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_out_writer (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.unit),
      .job      (job.dst),
      .final_vec(final_vec.dst),
      .empty    (empty.dst),
      .mem_wr   (out_wr.client),
      .free     (free.out),
      .record   (record.out),
      .fault    (fault.src),
      .abort    (abort.unit),
      .status   (status.out_src)
  );

  // Fault and isolation manager
  hgm_fault_mgr #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_fault_mgr (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .job   (job.dst),
      .fault (fault.mgr),
      .abort (abort.mgr),
      .record(record.mgr),
      .status(status.fault_src)
  );

  // Memory port
  hgm_mem_port u_mem_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_rd      (desc_rd.port),
      .csr_rd       (csr_rd.port),
      .out_wr       (out_wr.port),
      .status       (status.mem_src),
      .m_mem_awvalid(m_mem_awvalid),
      .m_mem_awready(m_mem_awready),
      .m_mem_awid   (m_mem_awid),
      .m_mem_awaddr (m_mem_awaddr),
      .m_mem_awlen  (m_mem_awlen),
      .m_mem_awsize (m_mem_awsize),
      .m_mem_awburst(m_mem_awburst),
      .m_mem_awlock (m_mem_awlock),
      .m_mem_awcache(m_mem_awcache),
      .m_mem_awprot (m_mem_awprot),
      .m_mem_wvalid (m_mem_wvalid),
      .m_mem_wready (m_mem_wready),
      .m_mem_wdata  (m_mem_wdata),
      .m_mem_wstrb  (m_mem_wstrb),
      .m_mem_wlast  (m_mem_wlast),
      .m_mem_bvalid (m_mem_bvalid),
      .m_mem_bready (m_mem_bready),
      .m_mem_bid    (m_mem_bid),
      .m_mem_bresp  (m_mem_bresp),
      .m_mem_arvalid(m_mem_arvalid),
      .m_mem_arready(m_mem_arready),
      .m_mem_arid   (m_mem_arid),
      .m_mem_araddr (m_mem_araddr),
      .m_mem_arlen  (m_mem_arlen),
      .m_mem_arsize (m_mem_arsize),
      .m_mem_arburst(m_mem_arburst),
      .m_mem_arlock (m_mem_arlock),
      .m_mem_arcache(m_mem_arcache),
      .m_mem_arprot (m_mem_arprot),
      .m_mem_rvalid (m_mem_rvalid),
      .m_mem_rready (m_mem_rready),
      .m_mem_rid    (m_mem_rid),
      .m_mem_rdata  (m_mem_rdata),
      .m_mem_rresp  (m_mem_rresp),
      .m_mem_rlast  (m_mem_rlast)
  );

endmodule
