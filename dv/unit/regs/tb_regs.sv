// Register block testbench

module tb_regs;
  import hgm_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_QUEUES = 16;
  localparam int RB_SLOTS = 512;
  localparam int NUM_TAGS = 128;
  localparam int ACC_VECTORS = 256;
  localparam int CSR_CHUNKS = 64;
  localparam logic [2:0] INSTANCE = 3'd5;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int RANDOM_STEPS = 6000;
  localparam int REG_PATTERNS = 3;

  import "DPI-C" function int unsigned hgm_const(input string name);
  import "DPI-C" function int unsigned hgm_queue_reg(
    input int queue_index,
    input int unsigned reg_offset
  );
  import "DPI-C" function int unsigned hgm_window_reg(
    input int window,
    input int unsigned reg_offset
  );

  // Clock, reset and the AXI4-Lite master
  logic clk;
  logic rst_n;
  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;
  bit backpressure;

  hgm_cfg_if #(.NUM_QUEUES(NUM_QUEUES)) cfg ();
  hgm_status_if #(.NUM_QUEUES(NUM_QUEUES)) status ();
  hgm_abort_if #(.NUM_QUEUES(NUM_QUEUES)) abort ();

  hgm_regs #(
      .NUM_QUEUES (NUM_QUEUES),
      .RB_SLOTS   (RB_SLOTS),
      .NUM_TAGS   (NUM_TAGS),
      .ACC_VECTORS(ACC_VECTORS),
      .CSR_CHUNKS (CSR_CHUNKS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .instance_id   (INSTANCE),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .cfg           (cfg.regs),
      .status        (status.regs),
      .abort         (abort.watch),
      .irq           (irq)
  );

  // Reduced build on its own bus, checked with a few directed accesses
  localparam int SMALL_QUEUES = 4;

  logic small_awvalid;
  logic small_awready;
  logic [AXIL_ADDR_W-1:0] small_awaddr;
  logic small_wvalid;
  logic small_wready;
  logic [31:0] small_wdata;
  logic small_bvalid;
  logic [1:0] small_bresp;
  logic small_arvalid;
  logic small_arready;
  logic [AXIL_ADDR_W-1:0] small_araddr;
  logic small_rvalid;
  logic [31:0] small_rdata;
  logic [1:0] small_rresp;
  logic small_irq;

  hgm_cfg_if #(.NUM_QUEUES(SMALL_QUEUES)) small_cfg ();
  hgm_status_if #(.NUM_QUEUES(SMALL_QUEUES)) small_status ();
  hgm_abort_if #(.NUM_QUEUES(SMALL_QUEUES)) small_abort ();

  hgm_regs #(
      .NUM_QUEUES (SMALL_QUEUES),
      .RB_SLOTS   (64),
      .NUM_TAGS   (16),
      .ACC_VECTORS(64),
      .CSR_CHUNKS (16)
  ) dut_small (
      .clk           (clk),
      .rst_n         (rst_n),
      .instance_id   (3'd2),
      .s_axil_awvalid(small_awvalid),
      .s_axil_awready(small_awready),
      .s_axil_awaddr (small_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (small_wvalid),
      .s_axil_wready (small_wready),
      .s_axil_wdata  (small_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (small_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (small_bresp),
      .s_axil_arvalid(small_arvalid),
      .s_axil_arready(small_arready),
      .s_axil_araddr (small_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (small_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (small_rdata),
      .s_axil_rresp  (small_rresp),
      .cfg           (small_cfg.regs),
      .status        (small_status.regs),
      .abort         (small_abort.watch),
      .irq           (small_irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Register map from the header
  int unsigned A_ID;
  int unsigned A_BUILD;
  int unsigned A_CTRL;
  int unsigned A_STATUS;
  int unsigned A_ERR_STATUS;
  int unsigned A_IRQ_SUMMARY;
  int unsigned O_RING_BASE_LO;
  int unsigned O_RING_BASE_HI;
  int unsigned O_RING_SIZE;
  int unsigned O_CPL_BASE_LO;
  int unsigned O_CPL_BASE_HI;
  int unsigned O_DOORBELL;
  int unsigned O_HEAD;
  int unsigned O_FETCH;
  int unsigned O_CTRL;
  int unsigned O_STATE;
  int unsigned O_WEIGHT;
  int unsigned O_QUANTUM;
  int unsigned O_CAP_BEATS;
  int unsigned O_CAP_SLOTS;
  int unsigned O_CAP_ACC;
  int unsigned O_CAP_CHUNKS;
  int unsigned O_INT_STATUS;
  int unsigned O_INT_ENABLE;
  int unsigned O_FAULT_CODE;
  int unsigned O_FAULT_ROW;
  int unsigned O_FAULT_NNZ;
  int unsigned O_CNT_JOBS;
  int unsigned O_CNT_BEATS;
  int unsigned O_CNT_FAULTS;
  int unsigned W_BASE_LO;
  int unsigned W_BASE_HI;
  int unsigned W_ROWS;
  int unsigned W_STRIDE;
  int unsigned W_FORMAT;
  int unsigned INT_COMPLETE;
  int unsigned INT_FAULT;
  int unsigned INT_DOORBELL;
  int unsigned INT_RESET_DONE;
  int unsigned QS_DISABLED;
  int unsigned QS_ACTIVE;
  int unsigned QS_ABORTING;
  int unsigned QS_FAULTED;
  int unsigned QS_RESETTING;
  int unsigned queue_offsets[$];
  int unsigned window_offsets[$];

  // Reference model of the register state
  logic [63:0] m_ring_base[NUM_QUEUES];
  logic [3:0] m_ring_log[NUM_QUEUES];
  logic [63:0] m_cpl_base[NUM_QUEUES];
  logic [15:0] m_tail[NUM_QUEUES];
  bit m_enable[NUM_QUEUES];
  bit m_reset_wait[NUM_QUEUES];
  logic [7:0] m_weight[NUM_QUEUES];
  logic [7:0] m_quantum[NUM_QUEUES];
  logic [15:0] m_cap[NUM_QUEUES][4];
  logic [3:0] m_int_status[NUM_QUEUES];
  logic [3:0] m_int_enable[NUM_QUEUES];
  logic [31:0] m_count[NUM_QUEUES][3];
  logic [63:0] m_window_base[NUM_QUEUES][WINDOWS];
  logic [31:0] m_window_rows[NUM_QUEUES][WINDOWS];
  logic [23:0] m_window_stride[NUM_QUEUES][WINDOWS];
  logic [10:0] m_window_dim[NUM_QUEUES][WINDOWS];
  logic [1:0] m_window_fmt[NUM_QUEUES][WINDOWS];
  bit m_window_valid[NUM_QUEUES][WINDOWS];
  bit m_quiesce;
  logic [1:0] m_err;
  int expected_resume[NUM_QUEUES];
  int expected_reset[NUM_QUEUES];
  int seen_resume[NUM_QUEUES];
  int seen_reset[NUM_QUEUES];

  // Inputs the testbench drives into the block
  logic [15:0] in_head[NUM_QUEUES];
  logic [15:0] in_fetch[NUM_QUEUES];
  bit in_busy[NUM_QUEUES];
  int unsigned in_state[NUM_QUEUES];
  logic [7:0] in_fault_code[NUM_QUEUES];
  logic [31:0] in_fault_row[NUM_QUEUES];
  logic [31:0] in_fault_nnz[NUM_QUEUES];
  logic [15:0] in_fault_index[NUM_QUEUES];
  bit in_quiesced;

  int checks;
  longint cycle;

  task automatic fail(input string reason);
    $display("FAIL: regs %s", reason);
    $fatal(1);
  endtask

  // Watchdog and cycle count
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
      end
    end
  end

  // Move the lookup selects at random every cycle, except while a sweep sets them
  bit lookup_sweep;

  always @(negedge clk) begin
    if (!lookup_sweep) begin
      cfg.ring_queue = 4'($urandom());
      cfg.format_queue = 4'($urandom());
      cfg.format_window = 2'($urandom());
      cfg.cap_queue = 4'($urandom());
      cfg.dispatch_queue = 4'($urandom());
      cfg.dispatch_window = 2'($urandom());
    end
  end

  // Count control pulses
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cfg.resume[q]) seen_resume[q]++;
        if (cfg.queue_reset[q]) seen_reset[q]++;
      end
    end
  end

  function automatic void drive_inputs();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      status.head[q] = in_head[q];
      status.fetch[q] = in_fetch[q];
      status.busy[q] = in_busy[q];
      abort.state[q] = qstate_e'(in_state[q]);
      status.fault_record[q] = '{
          qid: QUEUE_W'(q),
          job: '0,
          code: fault_e'(in_fault_code[q]),
          row: in_fault_row[q],
          nnz: in_fault_nnz[q]
      };
      status.fault_desc_index[q] = in_fault_index[q];
    end
    status.quiesced = in_quiesced;
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_ring_base[q] = '0;
      m_ring_log[q] = '0;
      m_cpl_base[q] = '0;
      m_tail[q] = '0;
      m_enable[q] = 1'b0;
      m_reset_wait[q] = 1'b0;
      m_weight[q] = 8'(hgm_const("HGM_DEFAULT_WEIGHT"));
      m_quantum[q] = 8'(hgm_const("HGM_DEFAULT_QUANTUM"));
      for (int c = 0; c < 4; c++) m_cap[q][c] = 16'hFFFF;
      m_int_status[q] = '0;
      m_int_enable[q] = '0;
      for (int c = 0; c < 3; c++) m_count[q][c] = '0;
      for (int w = 0; w < WINDOWS; w++) begin
        m_window_base[q][w] = '0;
        m_window_rows[q][w] = '0;
        m_window_stride[q][w] = '0;
        m_window_dim[q][w] = '0;
        m_window_fmt[q][w] = '0;
        m_window_valid[q][w] = 1'b0;
      end
      expected_resume[q] = 0;
      expected_reset[q] = 0;
      seen_resume[q] = 0;
      seen_reset[q] = 0;
    end
    m_quiesce = 1'b0;
    m_err = '0;
  endfunction

  function automatic void small_inputs_reset();
    small_awvalid = 1'b0;
    small_wvalid  = 1'b0;
    small_arvalid = 1'b0;
    small_awaddr  = '0;
    small_wdata   = '0;
    small_araddr  = '0;
    for (int q = 0; q < SMALL_QUEUES; q++) begin
      small_status.head[q] = '0;
      small_status.fetch[q] = '0;
      small_status.fault_record[q] = '0;
      small_status.fault_desc_index[q] = '0;
      small_abort.state[q] = QSTATE_DISABLED;
      small_abort.jobs[q] = '0;
    end
    small_status.busy = '0;
    small_status.quiesced = 1'b0;
    small_status.fault_event = '0;
    small_status.complete_event = '0;
    small_status.beat_event = 1'b0;
    small_status.beat_queue = '0;
    small_status.gather_id_error = 1'b0;
    small_status.mem_id_error = 1'b0;
    small_abort.flush = '0;
    small_abort.release_q = '0;
    small_cfg.ring_queue = '0;
    small_cfg.format_queue = '0;
    small_cfg.format_window = '0;
    small_cfg.cap_queue = '0;
    small_cfg.dispatch_queue = '0;
    small_cfg.dispatch_window = '0;
  endfunction

  function automatic void inputs_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      in_head[q] = '0;
      in_fetch[q] = '0;
      in_busy[q] = 1'b0;
      in_state[q] = QS_DISABLED;
      in_fault_code[q] = '0;
      in_fault_row[q] = '0;
      in_fault_nnz[q] = '0;
      in_fault_index[q] = '0;
    end
    in_quiesced = 1'b0;
    drive_inputs();
    status.complete_event = '0;
    status.fault_event = '0;
    status.beat_event = 1'b0;
    status.beat_queue = '0;
    status.gather_id_error = 1'b0;
    status.mem_id_error = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) abort.jobs[q] = '0;
    abort.flush = '0;
    abort.release_q = '0;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strobe);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = strobe[i] ? data[8*i+:8] : old_value[8*i+:8];
    end
    return result;
  endfunction

  // Expected read value of any address
  // A queue in ABORTING still owes its fault record, so it is never idle
  function automatic bit queue_idle(int q);
    return !in_busy[q] && in_state[q] != QS_ABORTING;
  endfunction

  function automatic logic [31:0] model_read(int unsigned addr);
    int unsigned q;
    int unsigned offset;
    logic [31:0] value;
    logic [31:0] pending;

    pending = '0;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      if ((m_int_status[i] & m_int_enable[i]) != 0) pending[i] = 1'b1;
    end
    addr = addr & ~32'h3;
    if (addr == A_ID) begin
      return (hgm_const("HGM_ID_MAGIC") << hgm_const("HGM_ID_MAGIC_SHIFT")) |
          (hgm_const("HGM_ID_VERSION") << hgm_const("HGM_ID_VERSION_SHIFT")) | 32'(INSTANCE);
    end
    if (addr == A_BUILD) begin
      return NUM_QUEUES | ($clog2(RB_SLOTS) << hgm_const("HGM_BUILD_SLOTS_LOG_SHIFT")) |
          ($clog2(NUM_TAGS) << hgm_const("HGM_BUILD_TAGS_LOG_SHIFT")) |
          ($clog2(ACC_VECTORS) << hgm_const("HGM_BUILD_ACC_LOG_SHIFT")) |
          ($clog2(CSR_CHUNKS) << hgm_const("HGM_BUILD_CHUNKS_LOG_SHIFT"));
    end
    if (addr == A_CTRL) return m_quiesce ? hgm_const("HGM_CTRL_QUIESCE") : 0;
    if (addr == A_STATUS) begin
      value = (in_quiesced && m_quiesce) ? hgm_const("HGM_STATUS_QUIESCED") : 0;
      value |= hgm_const("HGM_STATUS_IDLE");
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (!queue_idle(i)) value &= ~hgm_const("HGM_STATUS_IDLE");
        if (in_state[i] == QS_ABORTING) value &= ~hgm_const("HGM_STATUS_QUIESCED");
      end
      return value;
    end
    if (addr == A_ERR_STATUS) begin
      return (m_err[0] ? hgm_const("HGM_ERR_GATHER_ID") : 0) |
          (m_err[1] ? hgm_const("HGM_ERR_MEM_ID") : 0);
    end
    if (addr == A_IRQ_SUMMARY) return pending;
    if (addr < hgm_queue_reg(0, 0) || addr >= hgm_queue_reg(NUM_QUEUES, 0)) return 0;

    q = (addr - hgm_queue_reg(0, 0)) / hgm_const("HGM_QUEUE_STRIDE");
    offset = addr - hgm_queue_reg(q, 0);
    for (int w = 0; w < WINDOWS; w++) begin
      if (offset == hgm_window_reg(w, W_BASE_LO)) return m_window_base[q][w][31:0];
      if (offset == hgm_window_reg(w, W_BASE_HI)) return m_window_base[q][w][63:32];
      if (offset == hgm_window_reg(w, W_ROWS)) return m_window_rows[q][w];
      if (offset == hgm_window_reg(w, W_STRIDE)) return 32'(m_window_stride[q][w]);
      if (offset == hgm_window_reg(w, W_FORMAT)) begin
        return 32'(m_window_dim[q][w]) |
            (32'(m_window_fmt[q][w]) << hgm_const("HGM_W_FORMAT_FMT_SHIFT")) |
            (m_window_valid[q][w] ? hgm_const("HGM_W_FORMAT_VALID") : 0);
      end
    end
    if (offset == O_RING_BASE_LO) return m_ring_base[q][31:0];
    if (offset == O_RING_BASE_HI) return m_ring_base[q][63:32];
    if (offset == O_RING_SIZE) return 32'(m_ring_log[q]);
    if (offset == O_CPL_BASE_LO) return m_cpl_base[q][31:0];
    if (offset == O_CPL_BASE_HI) return m_cpl_base[q][63:32];
    if (offset == O_DOORBELL) return 32'(m_tail[q]);
    if (offset == O_HEAD) return 32'(in_head[q]);
    if (offset == O_FETCH) return 32'(in_fetch[q]);
    if (offset == O_CTRL) return m_enable[q] ? hgm_const("HGM_Q_CTRL_ENABLE") : 0;
    if (offset == O_STATE) begin
      value = in_state[q] & hgm_const("HGM_Q_STATE_MASK");
      if (queue_idle(q)) value |= hgm_const("HGM_Q_STATE_IDLE");
      if ((m_int_status[q] & INT_DOORBELL) != 0) value |= hgm_const("HGM_Q_STATE_DB_DROPPED");
      return value;
    end
    if (offset == O_WEIGHT) return 32'(m_weight[q]);
    if (offset == O_QUANTUM) return 32'(m_quantum[q]);
    if (offset == O_CAP_BEATS) return 32'(m_cap[q][0]);
    if (offset == O_CAP_SLOTS) return 32'(m_cap[q][1]);
    if (offset == O_CAP_ACC) return 32'(m_cap[q][2]);
    if (offset == O_CAP_CHUNKS) return 32'(m_cap[q][3]);
    if (offset == O_INT_STATUS) return 32'(m_int_status[q]);
    if (offset == O_INT_ENABLE) return 32'(m_int_enable[q]);
    if (offset == O_FAULT_CODE) return 32'(in_fault_code[q]) | (32'(in_fault_index[q]) << 16);
    if (offset == O_FAULT_ROW) return in_fault_row[q];
    if (offset == O_FAULT_NNZ) return in_fault_nnz[q];
    if (offset == O_CNT_JOBS) return m_count[q][0];
    if (offset == O_CNT_BEATS) return m_count[q][1];
    if (offset == O_CNT_FAULTS) return m_count[q][2];
    return 0;
  endfunction

  // Apply a write to the model and return the expected response
  function automatic logic [1:0] model_write(int unsigned addr, logic [31:0] data,
                                             logic [3:0] strobe);
    int unsigned q;
    int unsigned offset;
    bit open;
    bit resetting;
    logic [31:0] merged;
    logic [15:0] distance;

    addr = addr & ~32'h3;
    if (addr == A_CTRL) begin
      if (strobe[0]) m_quiesce = (data & hgm_const("HGM_CTRL_QUIESCE")) != 0;
      return RESP_OKAY;
    end
    if (addr == A_ERR_STATUS) begin
      if (strobe[0]) begin
        if ((data & hgm_const("HGM_ERR_GATHER_ID")) != 0) m_err[0] = 1'b0;
        if ((data & hgm_const("HGM_ERR_MEM_ID")) != 0) m_err[1] = 1'b0;
      end
      return RESP_OKAY;
    end
    if (addr < hgm_queue_reg(0, 0) || addr >= hgm_queue_reg(NUM_QUEUES, 0)) return RESP_OKAY;

    q = (addr - hgm_queue_reg(0, 0)) / hgm_const("HGM_QUEUE_STRIDE");
    offset = addr - hgm_queue_reg(q, 0);
    open = !m_enable[q] && in_state[q] == QS_DISABLED && !in_busy[q];

    // A queue is resetting from its RESET write until the reset ends
    resetting = m_reset_wait[q] || in_state[q] == QS_RESETTING;
    for (int w = 0; w < WINDOWS; w++) begin
      if (offset == hgm_window_reg(w, W_BASE_LO)) begin
        if (!open) return RESP_SLVERR;
        m_window_base[q][w][31:0] = merge(m_window_base[q][w][31:0], data, strobe) & ~32'h3;
        return RESP_OKAY;
      end
      if (offset == hgm_window_reg(w, W_BASE_HI)) begin
        if (!open) return RESP_SLVERR;
        m_window_base[q][w][63:32] = merge(m_window_base[q][w][63:32], data, strobe);
        return RESP_OKAY;
      end
      if (offset == hgm_window_reg(w, W_ROWS)) begin
        if (!open) return RESP_SLVERR;
        m_window_rows[q][w] = merge(m_window_rows[q][w], data, strobe);
        return RESP_OKAY;
      end
      if (offset == hgm_window_reg(w, W_STRIDE)) begin
        if (!open) return RESP_SLVERR;
        m_window_stride[q][w] = 24'(merge(32'(m_window_stride[q][w]), data, strobe)) & ~24'h3;
        return RESP_OKAY;
      end
      if (offset == hgm_window_reg(w, W_FORMAT)) begin
        if (!open) return RESP_SLVERR;
        merged = merge(model_read(addr), data, strobe);
        m_window_dim[q][w] = 11'(merged & hgm_const("HGM_W_FORMAT_DIM_MASK"));
        m_window_fmt[q][w] = 2'(merged >> hgm_const("HGM_W_FORMAT_FMT_SHIFT"));
        m_window_valid[q][w] = (merged & hgm_const("HGM_W_FORMAT_VALID")) != 0;
        return RESP_OKAY;
      end
    end
    if (offset == O_RING_BASE_LO) begin
      if (!open) return RESP_SLVERR;
      m_ring_base[q][31:0] = merge(m_ring_base[q][31:0], data, strobe) & ~32'h3F;
    end else if (offset == O_RING_BASE_HI) begin
      if (!open) return RESP_SLVERR;
      m_ring_base[q][63:32] = merge(m_ring_base[q][63:32], data, strobe);
    end else if (offset == O_RING_SIZE) begin
      if (!open) return RESP_SLVERR;
      m_ring_log[q] = 4'(merge(32'(m_ring_log[q]), data, strobe));
    end else if (offset == O_CPL_BASE_LO) begin
      if (!open) return RESP_SLVERR;
      m_cpl_base[q][31:0] = merge(m_cpl_base[q][31:0], data, strobe) & ~32'hF;
    end else if (offset == O_CPL_BASE_HI) begin
      if (!open) return RESP_SLVERR;
      m_cpl_base[q][63:32] = merge(m_cpl_base[q][63:32], data, strobe);
    end else if (offset == O_DOORBELL) begin
      if (resetting) return RESP_OKAY;
      merged   = merge(32'(m_tail[q]), data, strobe);
      distance = 16'(merged) - in_head[q];
      if (32'(distance) > (32'd1 << m_ring_log[q])) begin
        m_int_status[q] |= 4'(INT_DOORBELL);
      end else begin
        m_tail[q] = 16'(merged);
      end
    end else if (offset == O_CTRL) begin
      if (strobe[0]) begin
        if (!resetting) m_enable[q] = (data & hgm_const("HGM_Q_CTRL_ENABLE")) != 0;
        if ((data & hgm_const("HGM_Q_CTRL_RESUME")) != 0) expected_resume[q]++;
        if ((data & hgm_const("HGM_Q_CTRL_RESET")) != 0) begin
          expected_reset[q]++;
          m_enable[q] = 1'b0;
          m_tail[q] = '0;
          m_reset_wait[q] = in_state[q] != QS_RESETTING;
        end
      end
    end else if (offset == O_WEIGHT) begin
      if (strobe[0]) m_weight[q] = (data[7:0] == 8'h0) ? 8'h1 : data[7:0];
    end else if (offset == O_QUANTUM) begin
      if (strobe[0]) m_quantum[q] = (data[7:0] == 8'h0) ? 8'h1 : data[7:0];
    end else if (offset == O_CAP_BEATS) begin
      m_cap[q][0] = 16'(merge(32'(m_cap[q][0]), data, strobe));
    end else if (offset == O_CAP_SLOTS) begin
      m_cap[q][1] = 16'(merge(32'(m_cap[q][1]), data, strobe));
    end else if (offset == O_CAP_ACC) begin
      m_cap[q][2] = 16'(merge(32'(m_cap[q][2]), data, strobe));
    end else if (offset == O_CAP_CHUNKS) begin
      m_cap[q][3] = 16'(merge(32'(m_cap[q][3]), data, strobe));
    end else if (offset == O_INT_STATUS) begin
      if (strobe[0]) m_int_status[q] &= ~4'(data);
    end else if (offset == O_INT_ENABLE) begin
      if (strobe[0]) m_int_enable[q] = 4'(data);
    end
    return RESP_OKAY;
  endfunction

  // AXI4-Lite transfers, driven on the falling edge
  task automatic axil_write(input int unsigned addr, input logic [31:0] data,
                            input logic [3:0] strobe, input int order, output logic [1:0] resp);
    int aw_delay;
    int w_delay;

    unique case (order)
      0: begin
        aw_delay = 0;
        w_delay  = 0;
      end
      1: begin
        aw_delay = 0;
        w_delay  = $urandom_range(1, 4);
      end
      2: begin
        aw_delay = $urandom_range(1, 4);
        w_delay  = 0;
      end
      default: begin
        aw_delay = $urandom_range(0, 3);
        w_delay  = $urandom_range(0, 3);
      end
    endcase
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = AXIL_ADDR_W'(addr);
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strobe;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    forever begin
      bready = !backpressure || $urandom_range(0, 2) == 0;
      if (bvalid && bready) break;
      @(negedge clk);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input int unsigned addr, output logic [31:0] data,
                           output logic [1:0] resp);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    arvalid = 1'b1;
    araddr  = AXIL_ADDR_W'(addr);
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      rready = !backpressure || $urandom_range(0, 2) == 0;
      if (rvalid && rready) break;
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic exec_write(input int unsigned addr, input logic [31:0] data,
                            input logic [3:0] strobe);
    logic [1:0] expected;
    logic [1:0] resp;

    expected = model_write(addr, data, strobe);
    axil_write(addr, data, strobe, $urandom_range(0, 3), resp);
    checks++;
    if (resp !== expected) begin
      fail($sformatf(
           "write 0x%04x data 0x%08x: response %0d, expected %0d", addr, data, resp, expected));
    end
  endtask

  task automatic exec_read(input int unsigned addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] expected;

    axil_read(addr, data, resp);
    expected = model_read(addr);
    checks++;
    if (resp !== RESP_OKAY || data !== expected) begin
      fail($sformatf("read 0x%04x: 0x%08x resp %0d, expected 0x%08x", addr, data, resp, expected));
    end
  endtask

  // Configuration outputs follow the model
  task automatic exec_check_cfg();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (cfg.qcfg[q].enable !== m_enable[q] || cfg.qcfg[q].ring_base !== m_ring_base[q]
          || cfg.qcfg[q].ring_log !== m_ring_log[q] || cfg.qcfg[q].cpl_base !== m_cpl_base[q]
          || cfg.qcfg[q].tail !== m_tail[q] || cfg.qcfg[q].weight !== m_weight[q]
          || cfg.qcfg[q].quantum !== m_quantum[q] || cfg.qcfg[q].cap_beats !== m_cap[q][0]
          || cfg.qcfg[q].cap_slots !== m_cap[q][1] || cfg.qcfg[q].cap_acc !== m_cap[q][2]
          || cfg.qcfg[q].cap_chunks !== m_cap[q][3]) begin
        fail($sformatf("queue %0d configuration output differs from the model", q));
      end
      if (cfg.enable[q] !== m_enable[q] || cfg.tail[q] !== m_tail[q]) begin
        fail($sformatf("queue %0d fetch view differs from the model", q));
      end
      if (seen_resume[q] != expected_resume[q] || seen_reset[q] != expected_reset[q]) begin
        fail($sformatf(
             "queue %0d pulses: resume %0d/%0d reset %0d/%0d",
             q,
             seen_resume[q],
             expected_resume[q],
             seen_reset[q],
             expected_reset[q]
             ));
      end
    end
    if (cfg.quiesce !== m_quiesce) fail("quiesce output differs from the model");
    checks++;
    check_lookups();
  endtask

  // Select every queue and window in turn and check each lookup a cycle later
  task automatic check_lookups();
    lookup_sweep = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int w = 0; w < WINDOWS; w++) begin
        cfg.ring_queue = 4'(q);
        cfg.format_queue = 4'(q);
        cfg.format_window = 2'(w);
        cfg.cap_queue = 4'(q);
        cfg.dispatch_queue = 4'(q);
        cfg.dispatch_window = 2'(w);
        @(negedge clk);
        if (cfg.ring_base !== m_ring_base[q][63:6] || cfg.ring_log !== m_ring_log[q]) begin
          fail($sformatf("queue %0d ring lookup differs from the model", q));
        end
        if (cfg.cap_beats !== m_cap[q][0] || cfg.cap_slots !== m_cap[q][1]
            || cfg.cap_acc !== m_cap[q][2] || cfg.cap_chunks !== m_cap[q][3]) begin
          fail($sformatf("queue %0d cap lookup differs from the model", q));
        end
        if (cfg.format_dim !== m_window_dim[q][w]
            || cfg.format_fmt !== elem_fmt_e'(m_window_fmt[q][w])
            || cfg.format_valid !== m_window_valid[q][w]) begin
          fail($sformatf("queue %0d window %0d format lookup differs from the model", q, w));
        end
        if (cfg.dispatch_setting.base !== m_window_base[q][w]
            || cfg.dispatch_setting.rows !== m_window_rows[q][w]
            || cfg.dispatch_setting.stride !== m_window_stride[q][w]
            || cfg.dispatch_setting.dim !== m_window_dim[q][w]
            || cfg.dispatch_setting.fmt !== elem_fmt_e'(m_window_fmt[q][w])
            || cfg.dispatch_setting.valid !== m_window_valid[q][w]) begin
          fail($sformatf("queue %0d window %0d lookup differs from the model", q, w));
        end
        checks++;
      end
    end
    lookup_sweep = 1'b0;
  endtask

  task automatic exec_check_irq();
    bit expected;

    expected = 1'b0;
    repeat (2) @(negedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if ((m_int_status[q] & m_int_enable[q]) != 0) expected = 1'b1;
    end
    checks++;
    if (irq !== expected) fail($sformatf("irq %0b, expected %0b", irq, expected));
  endtask

  // One-cycle event pulses into the block, mirrored in the model
  task automatic exec_events(input logic [NUM_QUEUES-1:0] complete,
                             input logic [NUM_QUEUES-1:0] faulted, input bit beat,
                             input int beat_queue, input bit gather_error, input bit mem_error);
    status.complete_event = complete;
    status.fault_event = faulted;
    status.beat_event = beat;
    status.beat_queue = QUEUE_W'(beat_queue);
    status.gather_id_error = gather_error;
    status.mem_id_error = mem_error;
    @(negedge clk);
    status.complete_event = '0;
    status.fault_event = '0;
    status.beat_event = 1'b0;
    status.gather_id_error = 1'b0;
    status.mem_id_error = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (complete[q]) begin
        m_count[q][0]++;
        m_int_status[q] |= 4'(INT_COMPLETE);
      end
      if (faulted[q]) begin
        m_count[q][2]++;
        m_int_status[q] |= 4'(INT_FAULT);
      end
    end
    if (beat) m_count[beat_queue][1]++;
    if (gather_error) m_err[0] = 1'b1;
    if (mem_error) m_err[1] = 1'b1;
  endtask

  task automatic exec_state(input int q, input int unsigned state);
    if (in_state[q] == QS_RESETTING && state != QS_RESETTING) begin
      m_int_status[q] |= 4'(INT_RESET_DONE);
      m_tail[q] = '0;
    end
    if (state == QS_RESETTING) m_reset_wait[q] = 1'b0;
    in_state[q] = state;
    drive_inputs();
    repeat (2) @(negedge clk);
  endtask

  // Every bus access and event goes through one executor, so the model and the
  // transfer tasks are elaborated once
  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_CHECK_CFG,
    OP_CHECK_IRQ,
    OP_EVENTS,
    OP_STATE
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    int unsigned addr;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [NUM_QUEUES-1:0] complete;
    logic [NUM_QUEUES-1:0] faulted;
    bit beat;
    int queue_index;
    bit gather_error;
    bit mem_error;
    int unsigned state;
  } op_t;

  op_t ops[$];
  bit executing;

  function automatic op_t new_op(op_kind_e kind);
    op_t op;

    op = '{
        kind: kind,
        addr: 0,
        data: '0,
        strobe: 4'hF,
        complete: '0,
        faulted: '0,
        beat: 1'b0,
        queue_index: 0,
        gather_error: 1'b0,
        mem_error: 1'b0,
        state: 0
    };
    return op;
  endfunction

  function automatic void write_check(input int unsigned addr, input logic [31:0] data,
                                      input logic [3:0] strobe = 4'hF);
    op_t op;

    op = new_op(OP_WRITE);
    op.addr = addr;
    op.data = data;
    op.strobe = strobe;
    ops.push_back(op);
  endfunction

  function automatic void read_check(input int unsigned addr);
    op_t op;

    op = new_op(OP_READ);
    op.addr = addr;
    ops.push_back(op);
  endfunction

  function automatic void check_cfg();
    ops.push_back(new_op(OP_CHECK_CFG));
  endfunction

  function automatic void check_irq();
    ops.push_back(new_op(OP_CHECK_IRQ));
  endfunction

  function automatic void pulse_events(
      input logic [NUM_QUEUES-1:0] complete, input logic [NUM_QUEUES-1:0] faulted, input bit beat,
      input int beat_queue, input bit gather_error, input bit mem_error);
    op_t op;

    op = new_op(OP_EVENTS);
    op.complete = complete;
    op.faulted = faulted;
    op.beat = beat;
    op.queue_index = beat_queue;
    op.gather_error = gather_error;
    op.mem_error = mem_error;
    ops.push_back(op);
  endfunction

  function automatic void set_state(input int q, input int unsigned state);
    op_t op;

    op = new_op(OP_STATE);
    op.queue_index = q;
    op.state = state;
    ops.push_back(op);
  endfunction

  // Wait until every queued operation has run
  task automatic sync();
    while (ops.size() != 0 || executing) @(negedge clk);
  endtask

  initial begin : executor
    op_t op;

    executing = 1'b0;
    forever begin
      while (ops.size() == 0) @(negedge clk);
      executing = 1'b1;
      op = ops.pop_front();
      unique case (op.kind)
        OP_WRITE: exec_write(op.addr, op.data, op.strobe);
        OP_READ: exec_read(op.addr);
        OP_CHECK_CFG: exec_check_cfg();
        OP_CHECK_IRQ: exec_check_irq();
        OP_EVENTS: begin
          exec_events(op.complete, op.faulted, op.beat, op.queue_index, op.gather_error,
                      op.mem_error);
        end
        default: exec_state(op.queue_index, op.state);
      endcase
      executing = 1'b0;
    end
  end

  function automatic int unsigned random_address();
    int unsigned pick;
    int q;

    pick = $urandom_range(0, 99);
    q = $urandom_range(0, NUM_QUEUES - 1);
    if (pick < 6) return A_ID + 4 * $urandom_range(0, 5);
    if (pick < 9) return $urandom_range(0, 16'hFFFF) & ~32'h3;
    if (pick < 55)
      return hgm_queue_reg(q, queue_offsets[$urandom_range(0, queue_offsets.size()-1)]);
    return hgm_queue_reg(q, window_offsets[$urandom_range(0, window_offsets.size()-1)]);
  endfunction

  task automatic check_all_registers();
    for (int i = 0; i < 6; i++) read_check(A_ID + 4 * i);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      foreach (queue_offsets[i]) read_check(hgm_queue_reg(q, queue_offsets[i]));
      foreach (window_offsets[i]) read_check(hgm_queue_reg(q, window_offsets[i]));
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    inputs_reset();
    small_inputs_reset();
    model_reset();
    repeat (cycles) begin
      @(negedge clk);
      if (awready || wready || arready) fail("ready asserted in reset");
      if (irq !== 1'b0) fail("irq not low in reset");
    end
  endtask

  task automatic load_map();
    A_ID = hgm_const("HGM_ID");
    A_BUILD = hgm_const("HGM_BUILD");
    A_CTRL = hgm_const("HGM_CTRL");
    A_STATUS = hgm_const("HGM_STATUS");
    A_ERR_STATUS = hgm_const("HGM_ERR_STATUS");
    A_IRQ_SUMMARY = hgm_const("HGM_IRQ_SUMMARY");
    O_RING_BASE_LO = hgm_const("HGM_Q_RING_BASE_LO");
    O_RING_BASE_HI = hgm_const("HGM_Q_RING_BASE_HI");
    O_RING_SIZE = hgm_const("HGM_Q_RING_SIZE");
    O_CPL_BASE_LO = hgm_const("HGM_Q_CPL_BASE_LO");
    O_CPL_BASE_HI = hgm_const("HGM_Q_CPL_BASE_HI");
    O_DOORBELL = hgm_const("HGM_Q_DOORBELL");
    O_HEAD = hgm_const("HGM_Q_HEAD");
    O_FETCH = hgm_const("HGM_Q_FETCH");
    O_CTRL = hgm_const("HGM_Q_CTRL");
    O_STATE = hgm_const("HGM_Q_STATE");
    O_WEIGHT = hgm_const("HGM_Q_WEIGHT");
    O_QUANTUM = hgm_const("HGM_Q_QUANTUM");
    O_CAP_BEATS = hgm_const("HGM_Q_CAP_BEATS");
    O_CAP_SLOTS = hgm_const("HGM_Q_CAP_SLOTS");
    O_CAP_ACC = hgm_const("HGM_Q_CAP_ACC");
    O_CAP_CHUNKS = hgm_const("HGM_Q_CAP_CHUNKS");
    O_INT_STATUS = hgm_const("HGM_Q_INT_STATUS");
    O_INT_ENABLE = hgm_const("HGM_Q_INT_ENABLE");
    O_FAULT_CODE = hgm_const("HGM_Q_FAULT_CODE");
    O_FAULT_ROW = hgm_const("HGM_Q_FAULT_ROW");
    O_FAULT_NNZ = hgm_const("HGM_Q_FAULT_NNZ");
    O_CNT_JOBS = hgm_const("HGM_Q_CNT_JOBS");
    O_CNT_BEATS = hgm_const("HGM_Q_CNT_BEATS");
    O_CNT_FAULTS = hgm_const("HGM_Q_CNT_FAULTS");
    W_BASE_LO = hgm_const("HGM_W_BASE_LO");
    W_BASE_HI = hgm_const("HGM_W_BASE_HI");
    W_ROWS = hgm_const("HGM_W_ROWS");
    W_STRIDE = hgm_const("HGM_W_STRIDE");
    W_FORMAT = hgm_const("HGM_W_FORMAT");
    INT_COMPLETE = hgm_const("HGM_INT_COMPLETE");
    INT_FAULT = hgm_const("HGM_INT_FAULT");
    INT_DOORBELL = hgm_const("HGM_INT_DOORBELL");
    INT_RESET_DONE = hgm_const("HGM_INT_RESET_DONE");
    QS_DISABLED = hgm_const("HGM_QSTATE_DISABLED");
    QS_ACTIVE = hgm_const("HGM_QSTATE_ACTIVE");
    QS_ABORTING = hgm_const("HGM_QSTATE_ABORTING");
    QS_FAULTED = hgm_const("HGM_QSTATE_FAULTED");
    QS_RESETTING = hgm_const("HGM_QSTATE_RESETTING");
    queue_offsets = '{
        O_RING_BASE_LO,
        O_RING_BASE_HI,
        O_RING_SIZE,
        O_CPL_BASE_LO,
        O_CPL_BASE_HI,
        O_DOORBELL,
        O_HEAD,
        O_FETCH,
        O_CTRL,
        O_STATE,
        O_WEIGHT,
        O_QUANTUM,
        O_CAP_BEATS,
        O_CAP_SLOTS,
        O_CAP_ACC,
        O_CAP_CHUNKS,
        O_INT_STATUS,
        O_INT_ENABLE,
        O_FAULT_CODE,
        O_FAULT_ROW,
        O_FAULT_NNZ,
        O_CNT_JOBS,
        O_CNT_BEATS,
        O_CNT_FAULTS,
        32'h60,
        32'h7C
    };
    for (int w = 0; w < WINDOWS; w++) begin
      window_offsets.push_back(hgm_window_reg(w, W_BASE_LO));
      window_offsets.push_back(hgm_window_reg(w, W_BASE_HI));
      window_offsets.push_back(hgm_window_reg(w, W_ROWS));
      window_offsets.push_back(hgm_window_reg(w, W_STRIDE));
      window_offsets.push_back(hgm_window_reg(w, W_FORMAT));
      window_offsets.push_back(hgm_window_reg(w, W_FORMAT) + 4);
    end
  endtask

  // Every writable register takes ones, zeros and a random pattern
  task automatic test_access_types();
    logic [31:0] patterns[REG_PATTERNS];

    for (int q = 0; q < NUM_QUEUES; q++) begin
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, $urandom()};
      foreach (patterns[p]) begin
        foreach (queue_offsets[i]) begin
          if (queue_offsets[i] == O_CTRL) continue;
          write_check(hgm_queue_reg(q, queue_offsets[i]), patterns[p]);
          read_check(hgm_queue_reg(q, queue_offsets[i]));
        end
        foreach (window_offsets[i]) begin
          write_check(hgm_queue_reg(q, window_offsets[i]), patterns[p]);
          read_check(hgm_queue_reg(q, window_offsets[i]));
        end
      end
      check_cfg();
    end
    for (int i = 0; i < 6; i++) begin
      write_check(A_ID + 4 * i, 32'hFFFF_FFFF);
      read_check(A_ID + 4 * i);
      write_check(A_ID + 4 * i, 32'h0);
      read_check(A_ID + 4 * i);
    end
  endtask

  // Byte strobes touch only their own bytes
  task automatic test_strobes();
    int q;

    q = 3;
    write_check(hgm_queue_reg(q, O_CAP_BEATS), 32'h1234_5678, 4'b0001);
    read_check(hgm_queue_reg(q, O_CAP_BEATS));
    write_check(hgm_queue_reg(q, O_CAP_BEATS), 32'hAAAA_BBBB, 4'b0010);
    read_check(hgm_queue_reg(q, O_CAP_BEATS));
    write_check(hgm_queue_reg(q, hgm_window_reg(2, W_BASE_LO)), 32'hDEAD_BEEF, 4'b0101);
    read_check(hgm_queue_reg(q, hgm_window_reg(2, W_BASE_LO)));
    write_check(hgm_queue_reg(q, hgm_window_reg(2, W_FORMAT)), 32'h8003_0400, 4'b1100);
    read_check(hgm_queue_reg(q, hgm_window_reg(2, W_FORMAT)));
    write_check(hgm_queue_reg(q, O_CTRL), 32'h7, 4'b0000);
    read_check(hgm_queue_reg(q, O_CTRL));
    check_cfg();
  endtask

  // Protected writes are refused while the queue is enabled, not disabled, or busy
  task automatic test_protection();
    int q;
    int unsigned targets[$];

    q = 6;
    targets = '{O_RING_BASE_LO, O_RING_BASE_HI, O_RING_SIZE, O_CPL_BASE_LO, O_CPL_BASE_HI};
    foreach (window_offsets[i]) begin
      if ((window_offsets[i] & 32'h1F) <= W_FORMAT) targets.push_back(window_offsets[i]);
    end
    for (int condition = 0; condition < 4; condition++) begin
      unique case (condition)
        0: write_check(hgm_queue_reg(q, O_CTRL), hgm_const("HGM_Q_CTRL_ENABLE"));
        1: begin
          write_check(hgm_queue_reg(q, O_CTRL), 0);
          set_state(q, QS_ACTIVE);
        end
        2: begin
          set_state(q, QS_FAULTED);
        end
        default: begin
          set_state(q, QS_DISABLED);
          sync();
          in_busy[q] = 1'b1;
          drive_inputs();
        end
      endcase
      foreach (targets[i]) begin
        write_check(hgm_queue_reg(q, targets[i]), $urandom());
        read_check(hgm_queue_reg(q, targets[i]));
      end
    end
    sync();
    in_busy[q] = 1'b0;
    drive_inputs();
    foreach (targets[i]) begin
      write_check(hgm_queue_reg(q, targets[i]), $urandom());
      read_check(hgm_queue_reg(q, targets[i]));
    end

    // Other registers stay writable while the queue runs
    set_state(q, QS_ACTIVE);
    write_check(hgm_queue_reg(q, O_CTRL), hgm_const("HGM_Q_CTRL_ENABLE"));
    write_check(hgm_queue_reg(q, O_WEIGHT), 32'h5);
    write_check(hgm_queue_reg(q, O_CAP_SLOTS), 32'h40);
    read_check(hgm_queue_reg(q, O_WEIGHT));
    read_check(hgm_queue_reg(q, O_CAP_SLOTS));
    write_check(hgm_queue_reg(q, O_CTRL), 0);
    set_state(q, QS_DISABLED);
    check_cfg();
  endtask

  // IDLE and QUIESCED stay low while a queue is ABORTING with no slot held
  task automatic test_idle_aborting();
    int q;
    int unsigned qstates[$];

    q = 3;
    qstates = '{QS_ACTIVE, QS_ABORTING, QS_FAULTED, QS_RESETTING, QS_DISABLED};
    write_check(A_CTRL, hgm_const("HGM_CTRL_QUIESCE"));
    sync();
    in_quiesced = 1'b1;
    drive_inputs();
    foreach (qstates[i]) begin
      set_state(q, qstates[i]);
      read_check(hgm_queue_reg(q, O_STATE));
      read_check(A_STATUS);
    end
    set_state(q, QS_DISABLED);
    sync();
    in_quiesced = 1'b0;
    drive_inputs();
    write_check(A_CTRL, 0);
  endtask

  // Doorbell limit against head, with head wrapping through 16 bits
  task automatic test_doorbell();
    int q;
    logic [15:0] heads[3];

    q = 9;
    heads = '{16'h0000, 16'h1234, 16'hFFFC};
    write_check(hgm_queue_reg(q, O_RING_SIZE), 3);
    foreach (heads[h]) begin
      sync();
      in_head[q] = heads[h];
      drive_inputs();
      write_check(hgm_queue_reg(q, O_DOORBELL), 32'(heads[h] + 16'd8));
      read_check(hgm_queue_reg(q, O_DOORBELL));
      read_check(hgm_queue_reg(q, O_INT_STATUS));
      write_check(hgm_queue_reg(q, O_DOORBELL), 32'(heads[h] + 16'd8));
      read_check(hgm_queue_reg(q, O_INT_STATUS));
      write_check(hgm_queue_reg(q, O_DOORBELL), 32'(heads[h] + 16'd9));
      read_check(hgm_queue_reg(q, O_DOORBELL));
      read_check(hgm_queue_reg(q, O_INT_STATUS));
      read_check(hgm_queue_reg(q, O_STATE));
      write_check(hgm_queue_reg(q, O_DOORBELL), 32'(heads[h] - 16'd1));
      read_check(hgm_queue_reg(q, O_DOORBELL));
      write_check(hgm_queue_reg(q, O_INT_STATUS), INT_DOORBELL);
      read_check(hgm_queue_reg(q, O_STATE));
      write_check(hgm_queue_reg(q, O_DOORBELL), 32'(heads[h] + 16'd3));
      read_check(hgm_queue_reg(q, O_DOORBELL));
      read_check(hgm_queue_reg(q, O_INT_STATUS));
    end

    // The largest ring accepts exactly 2^15 entries
    write_check(hgm_queue_reg(q, O_RING_SIZE), 15);
    write_check(hgm_queue_reg(q, O_DOORBELL), 32'(in_head[q] + 16'h8000));
    write_check(hgm_queue_reg(q, O_DOORBELL), 32'(in_head[q] + 16'h8001));
    read_check(hgm_queue_reg(q, O_DOORBELL));
    read_check(hgm_queue_reg(q, O_INT_STATUS));

    // A queue reset clears the tail and the enable
    write_check(hgm_queue_reg(q, O_CTRL), hgm_const("HGM_Q_CTRL_ENABLE"));
    write_check(hgm_queue_reg(q, O_CTRL), hgm_const("HGM_Q_CTRL_ENABLE") | hgm_const(
                "HGM_Q_CTRL_RESET"));
    set_state(q, QS_RESETTING);
    set_state(q, QS_DISABLED);
    read_check(hgm_queue_reg(q, O_CTRL));
    read_check(hgm_queue_reg(q, O_DOORBELL));
    write_check(hgm_queue_reg(q, O_CTRL), hgm_const("HGM_Q_CTRL_RESUME"));
    write_check(hgm_queue_reg(q, O_INT_STATUS), 32'hF);
    check_cfg();
  endtask

  // Doorbell and ENABLE writes are ignored from a RESET write to the end of the reset,
  // also while the fault manager still shows ABORTING, and a later ENABLE is taken
  task automatic test_reset_writes();
    int q;
    int unsigned enable_bit;

    q = 11;
    enable_bit = hgm_const("HGM_Q_CTRL_ENABLE");
    sync();
    in_head[q] = 16'd5;
    drive_inputs();
    write_check(hgm_queue_reg(q, O_RING_SIZE), 2);
    write_check(hgm_queue_reg(q, O_CTRL), enable_bit);
    set_state(q, QS_ACTIVE);
    write_check(hgm_queue_reg(q, O_DOORBELL), 32'd7);
    read_check(hgm_queue_reg(q, O_DOORBELL));

    // Reset written while the queue is ABORTING
    set_state(q, QS_ABORTING);
    write_check(hgm_queue_reg(q, O_CTRL), hgm_const("HGM_Q_CTRL_RESET"));
    write_check(hgm_queue_reg(q, O_CTRL), enable_bit);
    write_check(hgm_queue_reg(q, O_DOORBELL), 32'd1);
    read_check(hgm_queue_reg(q, O_CTRL));
    read_check(hgm_queue_reg(q, O_DOORBELL));
    read_check(hgm_queue_reg(q, O_INT_STATUS));
    read_check(hgm_queue_reg(q, O_STATE));
    check_cfg();

    // Writes while RESETTING, one doorbell outside the ring and one inside it
    set_state(q, QS_RESETTING);
    write_check(hgm_queue_reg(q, O_CTRL), enable_bit);
    write_check(hgm_queue_reg(q, O_DOORBELL), 32'd2);
    write_check(hgm_queue_reg(q, O_DOORBELL), 32'd6);
    read_check(hgm_queue_reg(q, O_CTRL));
    read_check(hgm_queue_reg(q, O_DOORBELL));
    read_check(hgm_queue_reg(q, O_INT_STATUS));
    read_check(hgm_queue_reg(q, O_STATE));
    check_cfg();
    sync();
    if (cfg.enable[q] !== 1'b0) fail("ENABLE stored while RESETTING");

    // Reset done, then ENABLE is taken
    in_head[q] = '0;
    drive_inputs();
    set_state(q, QS_DISABLED);
    read_check(hgm_queue_reg(q, O_CTRL));
    read_check(hgm_queue_reg(q, O_DOORBELL));
    read_check(hgm_queue_reg(q, O_INT_STATUS));
    read_check(hgm_queue_reg(q, O_STATE));
    write_check(hgm_queue_reg(q, O_INT_STATUS), 32'hF);
    write_check(hgm_queue_reg(q, O_CTRL), enable_bit);
    read_check(hgm_queue_reg(q, O_CTRL));
    check_cfg();
    sync();
    if (cfg.enable[q] !== 1'b1) fail("ENABLE not taken after the reset");
    write_check(hgm_queue_reg(q, O_CTRL), 0);
    check_cfg();
  endtask

  // Interrupt causes, enables, summary, counters and error status
  task automatic test_interrupts();
    logic [NUM_QUEUES-1:0] none;

    none = '0;
    pulse_events(16'h0011, none, 1'b1, 4, 1'b0, 1'b0);
    pulse_events(none, 16'h0010, 1'b1, 4, 1'b1, 1'b0);
    pulse_events(none, none, 1'b0, 0, 1'b0, 1'b1);
    read_check(hgm_queue_reg(0, O_INT_STATUS));
    read_check(hgm_queue_reg(4, O_INT_STATUS));
    read_check(hgm_queue_reg(4, O_CNT_JOBS));
    read_check(hgm_queue_reg(4, O_CNT_BEATS));
    read_check(hgm_queue_reg(4, O_CNT_FAULTS));
    read_check(A_ERR_STATUS);
    read_check(A_IRQ_SUMMARY);
    check_irq();
    write_check(hgm_queue_reg(4, O_INT_ENABLE), INT_FAULT);
    read_check(A_IRQ_SUMMARY);
    check_irq();
    write_check(hgm_queue_reg(4, O_INT_STATUS), INT_COMPLETE);
    check_irq();
    read_check(hgm_queue_reg(4, O_INT_STATUS));
    write_check(hgm_queue_reg(4, O_INT_STATUS), INT_FAULT);
    read_check(A_IRQ_SUMMARY);
    check_irq();
    write_check(A_ERR_STATUS, hgm_const("HGM_ERR_MEM_ID"));
    read_check(A_ERR_STATUS);
    write_check(A_ERR_STATUS, 32'h3);
    read_check(A_ERR_STATUS);

    // Reset done when the state leaves RESETTING
    write_check(hgm_queue_reg(2, O_INT_ENABLE), INT_RESET_DONE);
    set_state(2, QS_RESETTING);
    write_check(hgm_queue_reg(2, O_DOORBELL), 32'h1);
    read_check(hgm_queue_reg(2, O_DOORBELL));
    read_check(hgm_queue_reg(2, O_INT_STATUS));
    check_irq();
    set_state(2, QS_DISABLED);
    read_check(hgm_queue_reg(2, O_DOORBELL));
    read_check(hgm_queue_reg(2, O_INT_STATUS));
    read_check(hgm_queue_reg(2, O_STATE));
    check_irq();
    write_check(hgm_queue_reg(2, O_INT_STATUS), INT_RESET_DONE);
    check_irq();
  endtask

  // A cause raised in the cycle of its own clear stays pending
  task automatic test_clear_collision();
    int q;

    q = 7;
    sync();
    m_int_status[q] |= 4'(INT_COMPLETE);
    status.complete_event[q] = 1'b1;
    @(negedge clk);
    status.complete_event[q] = 1'b0;
    m_count[q][0]++;
    @(negedge clk);

    // AW and W together land in the next edge and write in the cycle after it
    awvalid = 1'b1;
    awaddr  = AXIL_ADDR_W'(hgm_queue_reg(q, O_INT_STATUS));
    wvalid  = 1'b1;
    wdata   = INT_COMPLETE;
    wstrb   = 4'hF;
    if (!awready || !wready) fail("write channels not ready for the collision test");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    status.complete_event[q] = 1'b1;
    @(negedge clk);
    status.complete_event[q] = 1'b0;
    m_count[q][0]++;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    read_check(hgm_queue_reg(q, O_INT_STATUS));
    read_check(hgm_queue_reg(q, O_CNT_JOBS));
    write_check(hgm_queue_reg(q, O_INT_STATUS), INT_COMPLETE);
    read_check(hgm_queue_reg(q, O_INT_STATUS));
  endtask

  // Writes of 0 to WEIGHT and QUANTUM store 1, other values as written
  task automatic test_weight_floor();
    logic [31:0] written [7];
    logic [ 7:0] expected[7];

    written  = '{32'h0, 32'h2, 32'h0000_0100, 32'h1, 32'hFFFF_FF00, 32'h0, 32'hFF};
    expected = '{8'h1, 8'h2, 8'h1, 8'h1, 8'h1, 8'h1, 8'hFF};
    for (int q = 0; q < NUM_QUEUES; q++) begin
      foreach (written[v]) begin
        write_check(hgm_queue_reg(q, O_WEIGHT), written[v]);
        read_check(hgm_queue_reg(q, O_WEIGHT));
        write_check(hgm_queue_reg(q, O_QUANTUM), written[v]);
        read_check(hgm_queue_reg(q, O_QUANTUM));
        sync();
        if (cfg.qcfg[q].weight !== expected[v] || cfg.qcfg[q].quantum !== expected[v]) begin
          fail($sformatf(
               "queue %0d weight 0x%02x quantum 0x%02x after writing 0x%08x",
               q,
               cfg.qcfg[q].weight,
               cfg.qcfg[q].quantum,
               written[v]
               ));
        end
        checks++;
      end

      // Keep the stored value when byte 0 is not written
      write_check(hgm_queue_reg(q, O_WEIGHT), 32'h0, 4'b1110);
      write_check(hgm_queue_reg(q, O_QUANTUM), 32'h0, 4'b1110);
      read_check(hgm_queue_reg(q, O_WEIGHT));
      read_check(hgm_queue_reg(q, O_QUANTUM));
    end
    check_cfg();
  endtask

  // Reset in the middle of transfers, then an access in the first cycle after it
  task automatic test_reset_mid_transfer();
    logic [1:0] resp;

    write_check(hgm_queue_reg(1, O_WEIGHT), 32'h33);
    sync();

    // Address accepted, data never sent, response never taken
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = AXIL_ADDR_W'(hgm_queue_reg(1, O_WEIGHT));
    arvalid = 1'b1;
    araddr  = AXIL_ADDR_W'(A_ID);
    @(negedge clk);
    awvalid = 1'b0;
    arvalid = 1'b0;
    apply_reset(4);

    // Release reset with a full write already offered
    awvalid = 1'b1;
    awaddr  = AXIL_ADDR_W'(hgm_queue_reg(1, O_QUANTUM));
    wvalid  = 1'b1;
    wdata   = 32'h21;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = AXIL_ADDR_W'(hgm_queue_reg(1, O_WEIGHT));
    rst_n   = 1'b1;
    #0.1;
    if (!awready || !wready || !arready) fail("not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    void'(model_write(hgm_queue_reg(1, O_QUANTUM), 32'h21, 4'hF));
    bready = 1'b1;
    rready = 1'b1;
    fork
      begin
        while (!bvalid) @(negedge clk);
        if (bresp !== RESP_OKAY) fail("first write after reset not OKAY");
      end
      begin
        while (!rvalid) @(negedge clk);
        if (rdata !== 32'(hgm_const("HGM_DEFAULT_WEIGHT"))) begin
          fail($sformatf("first read after reset returned 0x%08x", rdata));
        end
      end
    join
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    read_check(hgm_queue_reg(1, O_QUANTUM));
    check_all_registers();
    check_cfg();
    sync();
  endtask

  task automatic small_write(input int unsigned addr, input logic [31:0] data);
    small_awvalid = 1'b1;
    small_awaddr  = AXIL_ADDR_W'(addr);
    small_wvalid  = 1'b1;
    small_wdata   = data;
    @(negedge clk);
    small_awvalid = 1'b0;
    small_wvalid  = 1'b0;
    while (!small_bvalid) @(negedge clk);
    if (small_bresp !== RESP_OKAY) fail($sformatf("reduced build write 0x%04x not OKAY", addr));
    @(negedge clk);
  endtask

  task automatic small_read(input int unsigned addr, input logic [31:0] expected);
    small_arvalid = 1'b1;
    small_araddr  = AXIL_ADDR_W'(addr);
    @(negedge clk);
    small_arvalid = 1'b0;
    while (!small_rvalid) @(negedge clk);
    if (small_rdata !== expected) begin
      fail($sformatf(
           "reduced build read 0x%04x: 0x%08x, expected 0x%08x", addr, small_rdata, expected));
    end
    checks++;
    @(negedge clk);
  endtask

  // Pages of queues at or above NUM_QUEUES are unmapped in the reduced build
  task automatic test_small();
    logic [31:0] build_value;

    build_value = SMALL_QUEUES | ($clog2(64) << hgm_const("HGM_BUILD_SLOTS_LOG_SHIFT")) |
        ($clog2(16) << hgm_const("HGM_BUILD_TAGS_LOG_SHIFT")) |
        ($clog2(64) << hgm_const("HGM_BUILD_ACC_LOG_SHIFT")) |
        ($clog2(16) << hgm_const("HGM_BUILD_CHUNKS_LOG_SHIFT"));
    small_read(A_BUILD, build_value);
    small_read(hgm_queue_reg(3, O_WEIGHT), hgm_const("HGM_DEFAULT_WEIGHT"));
    small_read(hgm_queue_reg(4, O_WEIGHT), 0);
    small_write(hgm_queue_reg(3, O_WEIGHT), 32'h7);
    small_write(hgm_queue_reg(4, O_WEIGHT), 32'h9);
    small_write(hgm_queue_reg(15, O_CAP_ACC), 32'h9);
    small_read(hgm_queue_reg(3, O_WEIGHT), 32'h7);
    small_read(hgm_queue_reg(4, O_WEIGHT), 0);
    small_read(hgm_queue_reg(15, O_CAP_ACC), 0);
    small_write(hgm_queue_reg(2, O_QUANTUM), 32'h0);
    small_read(hgm_queue_reg(2, O_QUANTUM), 32'h1);
    small_read(hgm_queue_reg(0, O_CAP_ACC), 32'hFFFF);
    if (small_cfg.qcfg[3].weight !== 8'h7 || small_cfg.qcfg[0].weight !== 8'h1) begin
      fail("reduced build configuration output wrong");
    end

    // Look up the caps of the last queue and the first
    small_write(hgm_queue_reg(3, O_CAP_SLOTS), 32'h23);
    small_cfg.cap_queue = 2'd3;
    @(negedge clk);
    if (small_cfg.cap_slots !== 16'h23) fail("reduced build cap lookup of queue 3 wrong");
    small_cfg.cap_queue = 2'd0;
    @(negedge clk);
    if (small_cfg.cap_slots !== 16'hFFFF) fail("reduced build cap lookup of queue 0 wrong");
    checks += 2;
  endtask

  // Random traffic against the model
  task automatic test_random();
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      int unsigned action;
      int q;

      action = $urandom_range(0, 99);
      q = $urandom_range(0, NUM_QUEUES - 1);
      if (step % 50 == 0) begin
        sync();
        backpressure = $urandom_range(0, 1);
      end
      if (action < 35) begin
        write_check(random_address(), ($urandom_range(0, 7) == 0) ? 32'h0 : $urandom(),
                    ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF);
      end else if (action < 75) begin
        read_check(random_address());
      end else if (action < 82) begin
        pulse_events(NUM_QUEUES'($urandom()) & NUM_QUEUES'($urandom()),
                     NUM_QUEUES'($urandom()) & NUM_QUEUES'($urandom()) & NUM_QUEUES'($urandom()),
                     1'($urandom()), $urandom_range(0, NUM_QUEUES - 1), $urandom_range(0, 9) == 0,
                     $urandom_range(0, 9) == 0);
      end else if (action < 88) begin
        set_state(q, $urandom_range(0, 4));
      end else if (action < 93) begin
        sync();
        in_busy[q]  = $urandom_range(0, 1);
        in_head[q]  = 16'($urandom());
        in_fetch[q] = 16'($urandom());
        in_quiesced = $urandom_range(0, 1);
        drive_inputs();
      end else if (action < 96) begin
        sync();
        in_fault_code[q]  = 8'($urandom());
        in_fault_row[q]   = $urandom();
        in_fault_nnz[q]   = $urandom();
        in_fault_index[q] = 16'($urandom());
        drive_inputs();
      end else begin
        logic [31:0] control;

        control = $urandom_range(0, 7);
        write_check(hgm_queue_reg(q, O_CTRL), control);
        if ((control & hgm_const("HGM_Q_CTRL_RESET")) != 0 && $urandom_range(0, 3) != 0) begin
          set_state(q, QS_RESETTING);
        end
      end
      if (step % 500 == 499) begin
        check_cfg();
        check_irq();
        sync();
        $display("regs: random step %0d, %0d checks", step + 1, checks);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    checks = 0;
    backpressure = 1'b0;
    load_map();
    awaddr = '0;
    wdata  = '0;
    wstrb  = '0;
    araddr = '0;
    apply_reset(5);
    rst_n = 1'b1;
    @(negedge clk);

    $display("regs: reset values");
    check_all_registers();
    check_cfg();
    check_irq();
    sync();

    $display("regs: access types");
    test_access_types();
    sync();

    $display("regs: byte strobes");
    test_strobes();
    sync();

    $display("regs: protected writes");
    test_protection();
    sync();

    $display("regs: idle and quiesced in every queue state");
    test_idle_aborting();
    sync();

    $display("regs: doorbell limit");
    test_doorbell();
    sync();

    $display("regs: doorbell and ENABLE during a queue reset");
    test_reset_writes();
    sync();

    $display("regs: interrupts, counters and errors");
    test_interrupts();
    test_clear_collision();
    sync();

    $display("regs: weight and quantum floor");
    test_weight_floor();
    sync();

    $display("regs: reset in mid-transfer");
    test_reset_mid_transfer();

    $display("regs: reduced build");
    test_small();

    $display("regs: random traffic with backpressure");
    test_random();
    check_all_registers();
    check_cfg();
    sync();

    $display("regs: %0d checks in %0d cycles", checks, cycle);
    $display("PASS: regs");
    $finish;
  end

endmodule
