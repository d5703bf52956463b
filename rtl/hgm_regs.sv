// Hingham-SpMM register block

module hgm_regs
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

    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The map is word addressed and ignores the protection bits
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The map is word addressed and ignores the protection bits
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

           hgm_cfg_if.regs    cfg,
           hgm_status_if.regs status,
           hgm_abort_if.watch abort,
    output logic              irq
);

  // Global map
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_BUILD = 8'h04;
  localparam logic [7:0] REG_CTRL = 8'h08;
  localparam logic [7:0] REG_STATUS = 8'h0C;
  localparam logic [7:0] REG_ERR_STATUS = 8'h10;
  localparam logic [7:0] REG_IRQ_SUMMARY = 8'h14;

  localparam logic [15:0] ID_MAGIC = 16'h4847;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // Per-queue map
  localparam logic [3:0] BLOCK_GLOBAL = 4'h0;
  localparam logic [3:0] BLOCK_QUEUE = 4'h1;

  localparam logic [7:0] Q_RING_BASE_LO = 8'h00;
  localparam logic [7:0] Q_RING_BASE_HI = 8'h04;
  localparam logic [7:0] Q_RING_SIZE = 8'h08;
  localparam logic [7:0] Q_CPL_BASE_LO = 8'h0C;
  localparam logic [7:0] Q_CPL_BASE_HI = 8'h10;
  localparam logic [7:0] Q_DOORBELL = 8'h14;
  localparam logic [7:0] Q_HEAD = 8'h18;
  localparam logic [7:0] Q_FETCH = 8'h1C;
  localparam logic [7:0] Q_CTRL = 8'h20;
  localparam logic [7:0] Q_STATE = 8'h24;
  localparam logic [7:0] Q_WEIGHT = 8'h28;
  localparam logic [7:0] Q_QUANTUM = 8'h2C;
  localparam logic [7:0] Q_CAP_BEATS = 8'h30;
  localparam logic [7:0] Q_CAP_SLOTS = 8'h34;
  localparam logic [7:0] Q_CAP_ACC = 8'h38;
  localparam logic [7:0] Q_CAP_CHUNKS = 8'h3C;
  localparam logic [7:0] Q_INT_STATUS = 8'h40;
  localparam logic [7:0] Q_INT_ENABLE = 8'h44;
  localparam logic [7:0] Q_FAULT_CODE = 8'h48;
  localparam logic [7:0] Q_FAULT_ROW = 8'h4C;
  localparam logic [7:0] Q_FAULT_NNZ = 8'h50;
  localparam logic [7:0] Q_CNT_JOBS = 8'h54;
  localparam logic [7:0] Q_CNT_BEATS = 8'h58;
  localparam logic [7:0] Q_CNT_FAULTS = 8'h5C;

  // Window registers, at 0x80 + w * 0x20
  localparam logic [4:0] W_BASE_LO = 5'h00;
  localparam logic [4:0] W_BASE_HI = 5'h04;
  localparam logic [4:0] W_ROWS = 5'h08;
  localparam logic [4:0] W_STRIDE = 5'h0C;
  localparam logic [4:0] W_FORMAT = 5'h10;

  localparam int FORMAT_FMT_BIT = 16;
  localparam int FORMAT_VALID_BIT = 31;

  // Interrupt causes
  localparam int INT_CAUSES = 4;
  localparam int INT_COMPLETE = 0;
  localparam int INT_FAULT = 1;
  localparam int INT_DOORBELL = 2;
  localparam int INT_RESET_DONE = 3;

  localparam logic [WEIGHT_W-1:0] RESET_WEIGHT = WEIGHT_W'(1);
  localparam logic [QUANTUM_W-1:0] RESET_QUANTUM = QUANTUM_W'(DEFAULT_QUANTUM);

  localparam int QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  localparam int RING_ALIGN_BITS = 6;
  localparam int CPL_ALIGN_BITS = 4;
  localparam int WINDOW_ALIGN_BITS = 2;

  localparam logic [31:0] BUILD_VALUE = {
    8'h00,
    4'($clog2(CSR_CHUNKS)),
    4'($clog2(ACC_VECTORS)),
    4'($clog2(NUM_TAGS)),
    4'($clog2(RB_SLOTS)),
    3'b000,
    5'(NUM_QUEUES)
  };

  function automatic logic [31:0] apply_strobe(logic [31:0] old_value, logic [31:0] data,
                                               logic [3:0] strobe);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strobe[i] ? data[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

  // Register storage
  queue_cfg_t qcfg_reg[NUM_QUEUES];
  // Keep the window bank in flops, because the read mux is small and the flow
  // would otherwise infer an 8,320-bit memory
  window_t [NUM_QUEUES-1:0][WINDOWS-1:0] window_reg;
  logic quiesce_reg;
  logic [1:0] err_status;
  logic [NUM_QUEUES-1:0] resume_pulse;
  logic [NUM_QUEUES-1:0] reset_pulse;
  logic [INT_CAUSES-1:0] int_status[NUM_QUEUES];
  logic [INT_CAUSES-1:0] int_enable[NUM_QUEUES];
  logic [COUNT_W-1:0] count_jobs[NUM_QUEUES];
  logic [COUNT_W-1:0] count_beats[NUM_QUEUES];
  logic [COUNT_W-1:0] count_faults[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] was_resetting;
  logic [NUM_QUEUES-1:0] reset_requested;
  logic [NUM_QUEUES-1:0] resetting;
  logic [NUM_QUEUES-1:0] pending;

  // Write channel state
  logic aw_full;
  logic w_full;
  logic [AXIL_ADDR_W-1:2] aw_addr;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [AXIL_DATA_W/8-1:0] w_strb;
  logic write_fire;

  // Read channel state
  logic ar_full;
  logic [AXIL_ADDR_W-1:2] ar_addr;

  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready = rst_n && !w_full;
  assign s_axil_arready = rst_n && !ar_full && !s_axil_rvalid;
  assign write_fire = aw_full && w_full && !s_axil_bvalid;

  // Capture address and data in either order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
      end else if (write_fire) begin
        aw_full <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full <= 1'b1;
      end else if (write_fire) begin
        w_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Decode the write
  logic write_global;
  logic write_queue_block;
  logic [QUEUE_INDEX_W-1:0] write_queue;
  logic [7:0] write_offset;
  logic write_window_reg;
  logic [WINDOW_W-1:0] write_window;
  logic [4:0] write_window_offset;
  logic write_protected;
  logic [NUM_QUEUES-1:0] config_open;
  logic [NUM_QUEUES-1:0] queue_write;
  logic write_refused;

  assign write_global = write_fire && aw_addr[15:12] == BLOCK_GLOBAL && aw_addr[11:8] == 4'h0;
  assign write_queue_block = aw_addr[15:12] == BLOCK_QUEUE && 32'(aw_addr[11:8]) < NUM_QUEUES;
  assign write_queue = aw_addr[8+:QUEUE_INDEX_W];
  assign write_offset = {aw_addr[7:2], 2'b00};
  assign write_window_reg = write_offset[7];
  assign write_window = write_offset[6:5];
  assign write_window_offset = write_offset[4:0];

  always_comb begin
    write_protected = 1'b0;
    if (write_window_reg) begin
      write_protected = write_window_offset inside {W_BASE_LO, W_BASE_HI, W_ROWS, W_STRIDE,
                                                    W_FORMAT};
    end else begin
      write_protected = write_offset inside {Q_RING_BASE_LO, Q_RING_BASE_HI, Q_RING_SIZE,
                                             Q_CPL_BASE_LO, Q_CPL_BASE_HI};
    end
  end

  // Keep a queue busy while it is ABORTING. The drain release frees the faulting
  // job's slot before its record is written, and the slot counts until the record.
  logic [NUM_QUEUES-1:0] queue_idle;
  logic any_aborting;

  always_comb begin
    any_aborting = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_idle[q] = !status.busy[q] && abort.state[q] != QSTATE_ABORTING;
      if (abort.state[q] == QSTATE_ABORTING) begin
        any_aborting = 1'b1;
      end
    end
  end

  // Mask the fetch's quiesced flag with QUIESCE, because the flag is registered
  // and trails a clear of QUIESCE by a cycle
  logic quiesced_read;

  assign quiesced_read = status.quiesced && quiesce_reg && !any_aborting;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_open
    assign config_open[q] = !qcfg_reg[q].enable && abort.state[q] == QSTATE_DISABLED
        && !status.busy[q];
    assign queue_write[q] = write_fire && write_queue_block && write_queue == QUEUE_INDEX_W'(q)
        && !(write_protected && !config_open[q]);
  end

  assign write_refused = write_queue_block && write_protected && !config_open[write_queue];

  // Treat a queue as resetting from its RESET write, because the fault manager can
  // enter RESETTING many cycles later while it offers a fault record. ENABLE and
  // doorbell writes in that time are ignored
  logic [NUM_QUEUES-1:0] reset_write;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_resetting
    assign reset_write[q] = queue_write[q] && !write_window_reg && write_offset == Q_CTRL
        && w_strb[0] && w_data[2];
    assign resetting[q] = reset_requested[q] || abort.state[q] == QSTATE_RESETTING;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_requested <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (reset_write[q]) begin
          reset_requested[q] <= 1'b1;
        end else if (abort.state[q] == QSTATE_RESETTING) begin
          reset_requested[q] <= 1'b0;
        end
      end
    end
  end

  // Check each doorbell against its own head
  logic [NUM_QUEUES-1:0] doorbell_ok;
  logic [DESC_IDX_W-1:0] doorbell_tail[NUM_QUEUES];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_doorbell
    logic [DESC_IDX_W-1:0] distance;

    assign doorbell_tail[q] = DESC_IDX_W'(apply_strobe(32'(qcfg_reg[q].tail), w_data, w_strb));
    assign distance = doorbell_tail[q] - status.head[q];
    assign doorbell_ok[q] = {1'b0, distance} <= (17'd1 << qcfg_reg[q].ring_log);
  end

  // Update the global registers
  logic [1:0] err_clear;

  assign err_clear = (write_global && write_offset == REG_ERR_STATUS && w_strb[0]) ?
      w_data[1:0] : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesce_reg <= 1'b0;
      err_status  <= '0;
    end else begin
      if (write_global && write_offset == REG_CTRL && w_strb[0]) begin
        quiesce_reg <= w_data[0];
      end
      err_status <= (err_status & ~err_clear) | {status.mem_id_error, status.gather_id_error};
    end
  end

  // Store 1 for a weight or quantum of 0. A queue at 0 would gain no credit,
  // and its rows would keep their chunks and blocks from every other queue.
  logic [ WEIGHT_W-1:0] write_weight;
  logic [QUANTUM_W-1:0] write_quantum;

  assign write_weight  = (w_data[WEIGHT_W-1:0] == '0) ? WEIGHT_W'(1) : w_data[WEIGHT_W-1:0];
  assign write_quantum = (w_data[QUANTUM_W-1:0] == '0) ? QUANTUM_W'(1) : w_data[QUANTUM_W-1:0];

  // Write the queue configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        qcfg_reg[q] <= '{
            enable: 1'b0,
            ring_base: '0,
            ring_log: '0,
            cpl_base: '0,
            tail: '0,
            weight: RESET_WEIGHT,
            quantum: RESET_QUANTUM,
            cap_beats: '1,
            cap_slots: '1,
            cap_acc: '1,
            cap_chunks: '1
        };
        int_enable[q] <= '0;
      end
      resume_pulse <= '0;
      reset_pulse  <= '0;
    end else begin
      resume_pulse <= '0;
      reset_pulse  <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_write[q] && !write_window_reg) begin
          unique case (write_offset)
            Q_RING_BASE_LO: begin
              qcfg_reg[q].ring_base[31:0] <= apply_strobe(
                  qcfg_reg[q].ring_base[31:0], w_data, w_strb) & ~32'((1 << RING_ALIGN_BITS) - 1);
            end
            Q_RING_BASE_HI: begin
              qcfg_reg[q].ring_base[63:32] <=
                  apply_strobe(qcfg_reg[q].ring_base[63:32], w_data, w_strb);
            end
            Q_RING_SIZE: begin
              if (w_strb[0]) begin
                qcfg_reg[q].ring_log <= w_data[RING_LOG_W-1:0];
              end
            end
            Q_CPL_BASE_LO: begin
              qcfg_reg[q].cpl_base[31:0] <= apply_strobe(qcfg_reg[q].cpl_base[31:0], w_data,
                                                         w_strb) & ~32'((1 << CPL_ALIGN_BITS) - 1);
            end
            Q_CPL_BASE_HI: begin
              qcfg_reg[q].cpl_base[63:32] <=
                  apply_strobe(qcfg_reg[q].cpl_base[63:32], w_data, w_strb);
            end
            Q_DOORBELL: begin
              if (doorbell_ok[q] && !resetting[q]) begin
                qcfg_reg[q].tail <= doorbell_tail[q];
              end
            end
            Q_CTRL: begin
              if (w_strb[0]) begin
                if (!resetting[q]) begin
                  qcfg_reg[q].enable <= w_data[0];
                end
                resume_pulse[q] <= w_data[1];
                reset_pulse[q]  <= w_data[2];

                // Queue reset also drops the tail and the enable
                if (w_data[2]) begin
                  qcfg_reg[q].enable <= 1'b0;
                  qcfg_reg[q].tail   <= '0;
                end
              end
            end
            Q_WEIGHT: begin
              if (w_strb[0]) begin
                qcfg_reg[q].weight <= write_weight;
              end
            end
            Q_QUANTUM: begin
              if (w_strb[0]) begin
                qcfg_reg[q].quantum <= write_quantum;
              end
            end
            Q_CAP_BEATS: begin
              qcfg_reg[q].cap_beats <=
                  CAP_W'(apply_strobe(32'(qcfg_reg[q].cap_beats), w_data, w_strb));
            end
            Q_CAP_SLOTS: begin
              qcfg_reg[q].cap_slots <=
                  CAP_W'(apply_strobe(32'(qcfg_reg[q].cap_slots), w_data, w_strb));
            end
            Q_CAP_ACC: begin
              qcfg_reg[q].cap_acc <= CAP_W'(apply_strobe(32'(qcfg_reg[q].cap_acc), w_data, w_strb));
            end
            Q_CAP_CHUNKS: begin
              qcfg_reg[q].cap_chunks <=
                  CAP_W'(apply_strobe(32'(qcfg_reg[q].cap_chunks), w_data, w_strb));
            end
            Q_INT_ENABLE: begin
              if (w_strb[0]) begin
                int_enable[q] <= w_data[INT_CAUSES-1:0];
              end
            end
            default: ;
          endcase
        end

        // Drop a doorbell written as the reset ends
        if (was_resetting[q] && abort.state[q] != QSTATE_RESETTING) begin
          qcfg_reg[q].tail <= '0;
        end
      end
    end
  end

  // Write the table windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          window_reg[q][w] <= '{
              base: '0,
              rows: '0,
              stride: '0,
              dim: '0,
              fmt: ELEM_FP32,
              valid: 1'b0
          };
        end
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          if (queue_write[q] && write_window_reg && write_window == WINDOW_W'(w)) begin
            unique case (write_window_offset)
              W_BASE_LO: begin
                window_reg[q][w].base[31:0] <=
                    apply_strobe(window_reg[q][w].base[31:0], w_data,
                                 w_strb) & ~32'((1 << WINDOW_ALIGN_BITS) - 1);
              end
              W_BASE_HI: begin
                window_reg[q][w].base[63:32] <=
                    apply_strobe(window_reg[q][w].base[63:32], w_data, w_strb);
              end
              W_ROWS: begin
                window_reg[q][w].rows <= apply_strobe(window_reg[q][w].rows, w_data, w_strb);
              end
              W_STRIDE: begin
                window_reg[q][w].stride <=
                    STRIDE_W'(apply_strobe(32'(window_reg[q][w].stride), w_data, w_strb))
                    & ~STRIDE_W'((1 << WINDOW_ALIGN_BITS) - 1);
              end
              W_FORMAT: begin
                if (w_strb[0]) begin
                  window_reg[q][w].dim[7:0] <= w_data[7:0];
                end
                if (w_strb[1]) begin
                  window_reg[q][w].dim[DIM_W-1:8] <= w_data[DIM_W-1:8];
                end
                if (w_strb[2]) begin
                  window_reg[q][w].fmt <= elem_fmt_e'(w_data[FORMAT_FMT_BIT+:2]);
                end
                if (w_strb[3]) begin
                  window_reg[q][w].valid <= w_data[FORMAT_VALID_BIT];
                end
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  // Track interrupt causes, counters and reset done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int_status[q]   <= '0;
        count_jobs[q]   <= '0;
        count_beats[q]  <= '0;
        count_faults[q] <= '0;
      end
      was_resetting <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [INT_CAUSES-1:0] cause_set;
        logic [INT_CAUSES-1:0] cause_clear;

        cause_set = '0;
        cause_set[INT_COMPLETE] = status.complete_event[q];
        cause_set[INT_FAULT] = status.fault_event[q];
        cause_set[INT_DOORBELL] = queue_write[q] && !write_window_reg
            && write_offset == Q_DOORBELL && !doorbell_ok[q] && !resetting[q];
        cause_set[INT_RESET_DONE] = was_resetting[q] && abort.state[q] != QSTATE_RESETTING;
        cause_clear = '0;
        if (queue_write[q] && !write_window_reg && write_offset == Q_INT_STATUS && w_strb[0]) begin
          cause_clear = w_data[INT_CAUSES-1:0];
        end

        // A cause raised in the cycle of its clear stays pending
        int_status[q] <= (int_status[q] & ~cause_clear) | cause_set;

        was_resetting[q] <= abort.state[q] == QSTATE_RESETTING;
        if (status.complete_event[q]) begin
          count_jobs[q] <= count_jobs[q] + 1'b1;
        end
        if (status.beat_event && status.beat_queue == QUEUE_W'(q)) begin
          count_beats[q] <= count_beats[q] + 1'b1;
        end
        if (status.fault_event[q]) begin
          count_faults[q] <= count_faults[q] + 1'b1;
        end
      end
    end
  end

  // Answer the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_refused ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Drive the configuration
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cfg
    assign cfg.qcfg[q] = qcfg_reg[q];
    assign pending[q]  = |(int_status[q] & int_enable[q]);
  end
  assign cfg.quiesce = quiesce_reg;
  assign cfg.resume = resume_pulse;
  assign cfg.queue_reset = reset_pulse;

  // Drive the fetch view
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fetch_view
    assign cfg.enable[q] = qcfg_reg[q].enable;
    assign cfg.tail[q]   = qcfg_reg[q].tail;
  end

  // Answer each lookup at the next edge
  always_ff @(posedge clk) begin
    cfg.ring_base <= qcfg_reg[cfg.ring_queue].ring_base[ADDR_W-1:RING_ALIGN_BITS];
    cfg.ring_log <= qcfg_reg[cfg.ring_queue].ring_log;
    cfg.format_dim <= window_reg[cfg.format_queue][cfg.format_window].dim;
    cfg.format_fmt <= window_reg[cfg.format_queue][cfg.format_window].fmt;
    cfg.format_valid <= window_reg[cfg.format_queue][cfg.format_window].valid;
    cfg.cap_beats <= qcfg_reg[cfg.cap_queue].cap_beats;
    cfg.cap_slots <= qcfg_reg[cfg.cap_queue].cap_slots;
    cfg.cap_acc <= qcfg_reg[cfg.cap_queue].cap_acc;
    cfg.cap_chunks <= qcfg_reg[cfg.cap_queue].cap_chunks;
    cfg.dispatch_setting <= window_reg[cfg.dispatch_queue][cfg.dispatch_window];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |pending;
    end
  end

  // Register the read address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_full <= 1'b1;
    end else begin
      ar_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  logic [7:0] read_offset;
  logic [4:0] read_window_offset;
  logic [31:0] queue_rdata[NUM_QUEUES];
  logic [31:0] global_rdata;
  logic [31:0] read_value;

  assign read_offset = {ar_addr[7:2], 2'b00};
  assign read_window_offset = read_offset[4:0];

  // Select each queue's register at the common offset
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_read
    window_t window_sel;

    assign window_sel = window_reg[q][read_offset[6:5]];

    always_comb begin
      queue_rdata[q] = '0;
      if (read_offset[7]) begin
        unique case (read_window_offset)
          W_BASE_LO: queue_rdata[q] = window_sel.base[31:0];
          W_BASE_HI: queue_rdata[q] = window_sel.base[63:32];
          W_ROWS: queue_rdata[q] = window_sel.rows;
          W_STRIDE: queue_rdata[q] = 32'(window_sel.stride);
          W_FORMAT: begin
            queue_rdata[q][DIM_W-1:0] = window_sel.dim;
            queue_rdata[q][FORMAT_FMT_BIT+:2] = window_sel.fmt;
            queue_rdata[q][FORMAT_VALID_BIT] = window_sel.valid;
          end
          default: ;
        endcase
      end else begin
        unique case (read_offset)
          Q_RING_BASE_LO: queue_rdata[q] = qcfg_reg[q].ring_base[31:0];
          Q_RING_BASE_HI: queue_rdata[q] = qcfg_reg[q].ring_base[63:32];
          Q_RING_SIZE: queue_rdata[q] = 32'(qcfg_reg[q].ring_log);
          Q_CPL_BASE_LO: queue_rdata[q] = qcfg_reg[q].cpl_base[31:0];
          Q_CPL_BASE_HI: queue_rdata[q] = qcfg_reg[q].cpl_base[63:32];
          Q_DOORBELL: queue_rdata[q] = 32'(qcfg_reg[q].tail);
          Q_HEAD: queue_rdata[q] = 32'(status.head[q]);
          Q_FETCH: queue_rdata[q] = 32'(status.fetch[q]);
          Q_CTRL: queue_rdata[q] = 32'(qcfg_reg[q].enable);
          Q_STATE: begin
            queue_rdata[q][2:0] = abort.state[q];
            queue_rdata[q][8]   = queue_idle[q];
            queue_rdata[q][9]   = int_status[q][INT_DOORBELL];
          end
          Q_WEIGHT: queue_rdata[q] = 32'(qcfg_reg[q].weight);
          Q_QUANTUM: queue_rdata[q] = 32'(qcfg_reg[q].quantum);
          Q_CAP_BEATS: queue_rdata[q] = 32'(qcfg_reg[q].cap_beats);
          Q_CAP_SLOTS: queue_rdata[q] = 32'(qcfg_reg[q].cap_slots);
          Q_CAP_ACC: queue_rdata[q] = 32'(qcfg_reg[q].cap_acc);
          Q_CAP_CHUNKS: queue_rdata[q] = 32'(qcfg_reg[q].cap_chunks);
          Q_INT_STATUS: queue_rdata[q] = 32'(int_status[q]);
          Q_INT_ENABLE: queue_rdata[q] = 32'(int_enable[q]);
          Q_FAULT_CODE: begin
            queue_rdata[q][7:0]   = status.fault_record[q].code;
            queue_rdata[q][31:16] = status.fault_desc_index[q];
          end
          Q_FAULT_ROW: queue_rdata[q] = status.fault_record[q].row;
          Q_FAULT_NNZ: queue_rdata[q] = status.fault_record[q].nnz;
          Q_CNT_JOBS: queue_rdata[q] = count_jobs[q];
          Q_CNT_BEATS: queue_rdata[q] = count_beats[q];
          Q_CNT_FAULTS: queue_rdata[q] = count_faults[q];
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    global_rdata = '0;
    unique case (read_offset)
      REG_ID: global_rdata = {ID_MAGIC, ID_VERSION, 5'b00000, instance_id};
      REG_BUILD: global_rdata = BUILD_VALUE;
      REG_CTRL: global_rdata = 32'(quiesce_reg);
      REG_STATUS: global_rdata = {30'b0, &queue_idle, quiesced_read};
      REG_ERR_STATUS: global_rdata = 32'(err_status);
      REG_IRQ_SUMMARY: global_rdata = 32'(pending);
      default: ;
    endcase
  end

  always_comb begin
    read_value = '0;
    if (ar_addr[15:12] == BLOCK_GLOBAL && ar_addr[11:8] == 4'h0) begin
      read_value = global_rdata;
    end else if (ar_addr[15:12] == BLOCK_QUEUE && 32'(ar_addr[11:8]) < NUM_QUEUES) begin
      read_value = queue_rdata[ar_addr[8+:QUEUE_INDEX_W]];
    end
  end

  // Answer the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
    end else if (ar_full) begin
      s_axil_rvalid <= 1'b1;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_full) begin
      s_axil_rdata <= read_value;
    end
  end

  assign s_axil_rresp = RESP_OKAY;

endmodule
