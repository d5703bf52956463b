// Register block checker

module hgm_regs_chk
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    localparam int QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic [   NUM_QUEUES-1:0] resume,
    input logic [   NUM_QUEUES-1:0] queue_reset,

    // Setting lookups of the fetch
    input queue_cfg_t                     qcfg            [NUM_QUEUES],
    input window_t [NUM_QUEUES-1:0][WINDOWS-1:0] window,
    input logic       [QUEUE_INDEX_W-1:0] ring_queue,
    input logic       [       ADDR_W-1:6] ring_base,
    input logic       [   RING_LOG_W-1:0] ring_log,
    input logic       [QUEUE_INDEX_W-1:0] format_queue,
    input logic       [     WINDOW_W-1:0] format_window,
    input logic       [        DIM_W-1:0] format_dim,
    input elem_fmt_e                      format_fmt,
    input logic                           format_valid,
    input logic       [QUEUE_INDEX_W-1:0] cap_queue,
    input logic       [        CAP_W-1:0] cap_beats,
    input logic       [        CAP_W-1:0] cap_slots,
    input logic       [        CAP_W-1:0] cap_acc,
    input logic       [        CAP_W-1:0] cap_chunks,
    input logic       [QUEUE_INDEX_W-1:0] dispatch_queue,
    input logic       [     WINDOW_W-1:0] dispatch_window,
    input window_t                        dispatch_setting
);

  // Count accepted requests that still wait for their response
  logic [1:0] aw_pending;
  logic [1:0] w_pending;
  logic [1:0] ar_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= '0;
      w_pending  <= '0;
      ar_pending <= '0;
    end else begin
      aw_pending <= aw_pending + 2'(s_axil_awvalid && s_axil_awready)
          - 2'(s_axil_bvalid && s_axil_bready);
      w_pending <= w_pending + 2'(s_axil_wvalid && s_axil_wready)
          - 2'(s_axil_bvalid && s_axil_bready);
      ar_pending <= ar_pending + 2'(s_axil_arvalid && s_axil_arready)
          - 2'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Nothing is accepted or answered in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_no_response_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);

  // Responses hold until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // A response follows its own request, one at a time per channel
  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_pending != '0 && w_pending != '0);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_pending != '0);
  // A second write can wait in the holding registers behind an unanswered B, and no third is taken
  a_write_depth :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pending <= 2'd2 && w_pending <= 2'd2);
  a_aw_full :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pending == 2'd2 |-> !s_axil_awready);
  a_w_full :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending == 2'd2 |-> !s_axil_wready);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_pending <= 2'd1);
  a_read_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == RESP_OKAY);
  a_write_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  // Master side follows the AXI4-Lite rules
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Settings at the current selects
  logic [ADDR_W-1:6] ring_base_selected;
  logic [RING_LOG_W-1:0] ring_log_selected;
  logic [DIM_W+2:0] format_selected;
  logic [4*CAP_W-1:0] caps_selected;
  window_t dispatch_selected;

  assign ring_base_selected = qcfg[ring_queue].ring_base[ADDR_W-1:6];
  assign ring_log_selected = qcfg[ring_queue].ring_log;
  assign format_selected = {
    window[format_queue][format_window].dim,
    window[format_queue][format_window].fmt,
    window[format_queue][format_window].valid
  };
  assign caps_selected = {
    qcfg[cap_queue].cap_beats,
    qcfg[cap_queue].cap_slots,
    qcfg[cap_queue].cap_acc,
    qcfg[cap_queue].cap_chunks
  };
  assign dispatch_selected = window[dispatch_queue][dispatch_window];

  // Each lookup answers with the setting it selected in the cycle before
  a_ring_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) {ring_base, ring_log} == $past(
      {ring_base_selected, ring_log_selected}
  ));
  a_format_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      {format_dim, format_fmt, format_valid} == $past(
      format_selected
  ));
  a_cap_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      {cap_beats, cap_slots, cap_acc, cap_chunks} == $past(
      caps_selected
  ));
  a_dispatch_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_setting == $past(
      dispatch_selected
  ));

  // Weight and quantum never hold 0
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_floor
    a_weight_floor :
    assert property (@(posedge clk) disable iff (!rst_n) qcfg[q].weight != '0);
    a_quantum_floor :
    assert property (@(posedge clk) disable iff (!rst_n) qcfg[q].quantum != '0);
  end

  // Control pulses last one cycle
  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) resume != '0 |=> resume == '0);
  a_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) queue_reset != '0 |=> queue_reset == '0);

endmodule

bind hgm_regs hgm_regs_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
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
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .resume          (resume_pulse),
    .queue_reset     (reset_pulse),
    .qcfg            (cfg.qcfg),
    .window          (window_reg),
    .ring_queue      (cfg.ring_queue),
    .ring_base       (cfg.ring_base),
    .ring_log        (cfg.ring_log),
    .format_queue    (cfg.format_queue),
    .format_window   (cfg.format_window),
    .format_dim      (cfg.format_dim),
    .format_fmt      (cfg.format_fmt),
    .format_valid    (cfg.format_valid),
    .cap_queue       (cfg.cap_queue),
    .cap_beats       (cfg.cap_beats),
    .cap_slots       (cfg.cap_slots),
    .cap_acc         (cfg.cap_acc),
    .cap_chunks      (cfg.cap_chunks),
    .dispatch_queue  (cfg.dispatch_queue),
    .dispatch_window (cfg.dispatch_window),
    .dispatch_setting(cfg.dispatch_setting)
);
