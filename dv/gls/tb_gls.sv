// Gate-level reset check

`timescale 1ns / 1ps

module tb_gls;

  localparam int RESET_CYCLES = 64;
  localparam int IDLE_CYCLES = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Drive every input to an idle value
  logic [2:0] instance_id = 3'd5;
  logic s_axil_awvalid = 1'b0;
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bready = 1'b1;
  logic s_axil_arvalid = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rready = 1'b1;
  logic m_gather_arready = 1'b1;
  logic m_gather_rvalid = 1'b0;
  logic [6:0] m_gather_rid = '0;
  logic [511:0] m_gather_rdata = '0;
  logic [1:0] m_gather_rresp = '0;
  logic m_gather_rlast = 1'b0;
  logic m_mem_awready = 1'b1;
  logic m_mem_wready = 1'b1;
  logic m_mem_bvalid = 1'b0;
  logic [7:0] m_mem_bid = '0;
  logic [1:0] m_mem_bresp = '0;
  logic m_mem_arready = 1'b1;
  logic m_mem_rvalid = 1'b0;
  logic [7:0] m_mem_rid = '0;
  logic [255:0] m_mem_rdata = '0;
  logic [1:0] m_mem_rresp = '0;
  logic m_mem_rlast = 1'b0;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_gather_arvalid;
  wire [6:0] m_gather_arid;
  wire [63:0] m_gather_araddr;
  wire [7:0] m_gather_arlen;
  wire [2:0] m_gather_arsize;
  wire [1:0] m_gather_arburst;
  wire m_gather_arlock;
  wire [3:0] m_gather_arcache;
  wire [2:0] m_gather_arprot;
  wire m_gather_rready;
  wire m_mem_awvalid;
  wire [7:0] m_mem_awid;
  wire [63:0] m_mem_awaddr;
  wire [7:0] m_mem_awlen;
  wire [2:0] m_mem_awsize;
  wire [1:0] m_mem_awburst;
  wire m_mem_awlock;
  wire [3:0] m_mem_awcache;
  wire [2:0] m_mem_awprot;
  wire m_mem_wvalid;
  wire [255:0] m_mem_wdata;
  wire [31:0] m_mem_wstrb;
  wire m_mem_wlast;
  wire m_mem_bready;
  wire m_mem_arvalid;
  wire [7:0] m_mem_arid;
  wire [63:0] m_mem_araddr;
  wire [7:0] m_mem_arlen;
  wire [2:0] m_mem_arsize;
  wire [1:0] m_mem_arburst;
  wire m_mem_arlock;
  wire [3:0] m_mem_arcache;
  wire [2:0] m_mem_arprot;
  wire m_mem_rready;
  wire irq;

  hgm_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .instance_id     (instance_id),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .m_gather_arvalid(m_gather_arvalid),
      .m_gather_arready(m_gather_arready),
      .m_gather_arid   (m_gather_arid),
      .m_gather_araddr (m_gather_araddr),
      .m_gather_arlen  (m_gather_arlen),
      .m_gather_arsize (m_gather_arsize),
      .m_gather_arburst(m_gather_arburst),
      .m_gather_arlock (m_gather_arlock),
      .m_gather_arcache(m_gather_arcache),
      .m_gather_arprot (m_gather_arprot),
      .m_gather_rvalid (m_gather_rvalid),
      .m_gather_rready (m_gather_rready),
      .m_gather_rid    (m_gather_rid),
      .m_gather_rdata  (m_gather_rdata),
      .m_gather_rresp  (m_gather_rresp),
      .m_gather_rlast  (m_gather_rlast),
      .m_mem_awvalid   (m_mem_awvalid),
      .m_mem_awready   (m_mem_awready),
      .m_mem_awid      (m_mem_awid),
      .m_mem_awaddr    (m_mem_awaddr),
      .m_mem_awlen     (m_mem_awlen),
      .m_mem_awsize    (m_mem_awsize),
      .m_mem_awburst   (m_mem_awburst),
      .m_mem_awlock    (m_mem_awlock),
      .m_mem_awcache   (m_mem_awcache),
      .m_mem_awprot    (m_mem_awprot),
      .m_mem_wvalid    (m_mem_wvalid),
      .m_mem_wready    (m_mem_wready),
      .m_mem_wdata     (m_mem_wdata),
      .m_mem_wstrb     (m_mem_wstrb),
      .m_mem_wlast     (m_mem_wlast),
      .m_mem_bvalid    (m_mem_bvalid),
      .m_mem_bready    (m_mem_bready),
      .m_mem_bid       (m_mem_bid),
      .m_mem_bresp     (m_mem_bresp),
      .m_mem_arvalid   (m_mem_arvalid),
      .m_mem_arready   (m_mem_arready),
      .m_mem_arid      (m_mem_arid),
      .m_mem_araddr    (m_mem_araddr),
      .m_mem_arlen     (m_mem_arlen),
      .m_mem_arsize    (m_mem_arsize),
      .m_mem_arburst   (m_mem_arburst),
      .m_mem_arlock    (m_mem_arlock),
      .m_mem_arcache   (m_mem_arcache),
      .m_mem_arprot    (m_mem_arprot),
      .m_mem_rvalid    (m_mem_rvalid),
      .m_mem_rready    (m_mem_rready),
      .m_mem_rid       (m_mem_rid),
      .m_mem_rdata     (m_mem_rdata),
      .m_mem_rresp     (m_mem_rresp),
      .m_mem_rlast     (m_mem_rlast),
      .irq             (irq)
  );

  always #1.0415 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  // Report one unknown control output
  task automatic expect_known(input string name, input logic [63:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) begin
        $display("tb_gls: cycle %0d: %s is unknown (%b)", cycle, name, value);
      end
    end
  endtask

  // Report a handshake output or irq that is not low in reset
  task automatic expect_low(input string name, input logic value);
    if (value !== 1'b0) begin
      errors++;
      if (errors <= 20) begin
        $display("tb_gls: cycle %0d: %s is %b in reset", cycle, name, value);
      end
    end
  endtask

  // Check the handshake outputs, and the ID, length and response fields of
  // every channel whose valid is high
  task automatic check_controls();
    logic [12:0] handshakes;
    string names[13] = '{
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid",
        "m_gather_arvalid",
        "m_gather_rready",
        "m_mem_awvalid",
        "m_mem_wvalid",
        "m_mem_bready",
        "m_mem_arvalid",
        "m_mem_rready",
        "irq"
    };

    handshakes = {
      s_axil_awready,
      s_axil_wready,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rvalid,
      m_gather_arvalid,
      m_gather_rready,
      m_mem_awvalid,
      m_mem_wvalid,
      m_mem_bready,
      m_mem_arvalid,
      m_mem_rready,
      irq
    };
    for (int i = 0; i < 13; i++) begin
      if (rst_n === 1'b0) begin
        expect_low(names[i], handshakes[12-i]);
      end else begin
        expect_known(names[i], 64'(handshakes[12-i]));
      end
    end
    if (s_axil_bvalid === 1'b1) begin
      expect_known("s_axil_bresp", 64'(s_axil_bresp));
    end
    if (s_axil_rvalid === 1'b1) begin
      expect_known("s_axil_rresp", 64'(s_axil_rresp));
    end
    if (m_gather_arvalid === 1'b1) begin
      expect_known("m_gather_arid", 64'(m_gather_arid));
      expect_known("m_gather_arlen", 64'(m_gather_arlen));
      expect_known("m_gather_araddr", m_gather_araddr);
    end
    if (m_mem_awvalid === 1'b1) begin
      expect_known("m_mem_awid", 64'(m_mem_awid));
      expect_known("m_mem_awlen", 64'(m_mem_awlen));
      expect_known("m_mem_awaddr", m_mem_awaddr);
    end
    if (m_mem_wvalid === 1'b1) begin
      expect_known("m_mem_wlast", 64'(m_mem_wlast));
    end
    if (m_mem_arvalid === 1'b1) begin
      expect_known("m_mem_arid", 64'(m_mem_arid));
      expect_known("m_mem_arlen", 64'(m_mem_arlen));
      expect_known("m_mem_araddr", m_mem_araddr);
    end
  endtask

  // Sample just before each rising edge, from the second half of reset on
  always @(negedge clk) begin
    cycle++;
    if (cycle > RESET_CYCLES / 2) begin
      check_controls();
    end
  end

  // Read one register over AXI4-Lite. Outputs are sampled at the falling edge
  // to stay clear of the flops that switch at the rising edge.
  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               output logic [1:0] resp);
    int wait_cycles;

    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address;
    wait_cycles = 0;
    @(negedge clk);
    while (s_axil_arready !== 1'b1 && wait_cycles < 16) begin
      @(negedge clk);
      wait_cycles++;
    end
    @(posedge clk);
    s_axil_arvalid <= 1'b0;
    @(negedge clk);
    while (s_axil_rvalid !== 1'b1 && wait_cycles < 32) begin
      @(negedge clk);
      wait_cycles++;
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
  endtask

  // Hold reset from an unknown state, read the ID register at once, then idle
  localparam logic [31:0] ID_VALUE = 32'h4847_0100;

  initial begin
    logic [31:0] id_data;
    logic [ 1:0] id_resp;

    $display("tb_gls: holding reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_gls: reset released, reading ID in the first cycle");
    read_register(16'h0000, id_data, id_resp);
    if (id_data !== (ID_VALUE | 32'(instance_id)) || id_resp !== 2'b00) begin
      errors++;
      $display("tb_gls: ID read %h response %b, expected %h OKAY", id_data, id_resp,
               ID_VALUE | 32'(instance_id));
    end
    $display("tb_gls: idling for %0d cycles", IDLE_CYCLES);
    repeat (IDLE_CYCLES) @(posedge clk);
    if (errors == 0) begin
      $display("tb_gls: every control output known for %0d cycles", RESET_CYCLES / 2 + IDLE_CYCLES);
      $display("PASS: gls_reset");
      $finish(0);
    end else begin
      $display("FAIL: gls_reset %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
