// Gather return buffer

module hgm_return_buf
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int RB_SLOTS   = 512,
    parameter int NUM_TAGS   = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                   m_gather_arvalid,
    input logic                   m_gather_arready,
    input logic [GATHER_ID_W-1:0] m_gather_arid,

    input  logic                     m_gather_rvalid,
    output logic                     m_gather_rready,
    input  logic [  GATHER_ID_W-1:0] m_gather_rid,
    input  logic [GATHER_DATA_W-1:0] m_gather_rdata,
    input  logic [              1:0] m_gather_rresp,
    input  logic                     m_gather_rlast,

    hgm_burst_if.ret         burst,
    hgm_beat_if.src          beat,
    hgm_free_if.ret          free,
    hgm_fault_if.src         fault,
    hgm_abort_if.ret         abort,
    hgm_status_if.return_src status
);

  localparam int SLOT_BITS = $clog2(RB_SLOTS);
  localparam int TAG_BITS = $clog2(NUM_TAGS);
  localparam int QUEUE_BITS = $clog2(NUM_QUEUES);
  localparam int JOB_BITS = QUEUE_BITS + JSLOT_W;
  localparam int JOBS = 1 << JOB_BITS;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam int PATH_BITS = $clog2(OUT_DEPTH + 2);
  localparam int RING_BITS = SLOT_BITS + 1;
  localparam int OUT_BITS = GATHER_DATA_W + $bits(beat_info_t);

  typedef logic [SLOT_BITS-1:0] slot_index_t;
  typedef logic [JOB_BITS-1:0] job_index_t;

  // Keep each burst's record at its first slot
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic first_burst;
    meta_t meta;
  } burst_record_t;

  // Collect aborts per job slot
  logic [JOBS-1:0] abort_mask;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_abort_mask
    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_job
      assign abort_mask[q*JOB_SLOTS+j] = abort.jobs[q][j] || abort.flush[q];
    end
  end

  // Decode the burst entry
  job_index_t  write_owner;
  slot_index_t write_slot;

  assign write_owner = {burst.entry.meta.qid[QUEUE_BITS-1:0], burst.entry.meta.job};
  assign write_slot  = slot_index_t'(burst.entry.slot);

  // Leave out the last-burst flag, since the first-slot flags mark every burst
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_last_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_last_burst = burst.entry.last_burst;

  // Land beats through the ID table
  logic land_valid;
  slot_index_t land_slot;
  logic land_error;
  logic [GATHER_DATA_W-1:0] land_data;
  logic [QUEUE_W-1:0] land_queue;
  logic tag_free;
  logic [TAG_BITS-1:0] free_tag;
  logic id_error;
  logic error_fault;
  fault_t fault_info;
  logic [JOBS-1:0] job_live;

  assign m_gather_rready = rst_n;

  hgm_ret_ids #(
      .NUM_TAGS(NUM_TAGS),
      .RB_SLOTS(RB_SLOTS),
      .JOB_BITS(JOB_BITS)
  ) u_ids (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(burst.valid),
      .write_tag  (TAG_BITS'(burst.tag)),
      .write_slot (write_slot),
      .write_beats(burst.entry.beats),
      .write_owner(write_owner),
      .write_row  (burst.entry.meta.row),
      .ar_fire    (m_gather_arvalid && m_gather_arready),
      .ar_id      (m_gather_arid),
      .r_valid    (m_gather_rvalid),
      .r_id       (m_gather_rid),
      .r_data     (m_gather_rdata),
      .r_resp     (m_gather_rresp),
      .r_last     (m_gather_rlast),
      .abort_mask (abort_mask),
      .land_valid (land_valid),
      .land_slot  (land_slot),
      .land_error (land_error),
      .land_data  (land_data),
      .land_queue (land_queue),
      .tag_free   (tag_free),
      .free_tag   (free_tag),
      .id_error   (id_error),
      .error_fault(error_fault),
      .fault_info (fault_info),
      .job_live   (job_live)
  );

  // Advance generations on abort
  // An abort that meets only stale records of its job slot keeps the
  // generation. Advancing it would make a one-bit generation match those
  // records again, for example on a queue reset right after a fault.
  logic [GEN_W-1:0] generation[JOBS];
  logic [GEN_W-1:0] generation_next[JOBS];
  logic [JOBS-1:0] abort_seen;
  logic [JOBS-1:0] stale_held;
  logic [RING_BITS-1:0] ring_count[JOBS];

  for (genvar k = 0; k < JOBS; k++) begin : g_generation
    logic stale;
    logic advance;

    assign stale = stale_held[k] && ring_count[k] != '0;
    assign advance = abort_mask[k] && !abort_seen[k] && !stale;
    assign generation_next[k] = generation[k] + GEN_W'(advance);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        generation[k] <= '0;
        abort_seen[k] <= 1'b0;
        stale_held[k] <= 1'b0;
      end else begin
        generation[k] <= generation_next[k];
        abort_seen[k] <= abort_mask[k];
        stale_held[k] <= abort_mask[k] || stale;
      end
    end
  end

  // Stamp the record, stale when written under abort
  burst_record_t write_record;
  logic [GEN_W-1:0] write_generation;

  assign write_generation = generation_next[write_owner];
  assign write_record = '{
          gen: abort_mask[write_owner] ? ~write_generation : write_generation,
          first_burst: burst.entry.first_burst,
          meta: burst.entry.meta
      };

  // Track slot flags
  logic [RB_SLOTS-1:0] slot_first;
  logic [RB_SLOTS-1:0] slot_filled;
  logic [RB_SLOTS-1:0] slot_error;
  slot_index_t head_slot;
  logic head_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_first  <= '0;
      slot_filled <= '0;
    end else begin
      if (head_go) begin
        slot_first[head_slot]  <= 1'b0;
        slot_filled[head_slot] <= 1'b0;
      end
      if (burst.valid) begin
        slot_first[write_slot] <= 1'b1;
      end
      if (land_valid) begin
        slot_filled[land_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid) begin
      slot_error[land_slot] <= land_error;
    end
  end

  // Store beat data
  logic [GATHER_DATA_W-1:0] read_data;

  hgm_ram_1r1w #(
      .WIDTH(GATHER_DATA_W),
      .DEPTH(RB_SLOTS)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (land_valid),
      .wr_addr(land_slot),
      .wr_data(land_data),
      .rd_en  (head_go),
      .rd_addr(head_slot),
      .rd_data(read_data)
  );

  // Store burst records
  burst_record_t read_record;

  hgm_ram_1r1w #(
      .WIDTH($bits(burst_record_t)),
      .DEPTH(RB_SLOTS)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (burst.valid),
      .wr_addr(write_slot),
      .wr_data(write_record),
      .rd_en  (head_go),
      .rd_addr(head_slot),
      .rd_data(read_record)
  );

  // Advance the head
  // The credit counts the slot in the decision stage even when it is dropped,
  // so the decision stays off the path to the RAM read.
  logic decide_valid;
  logic decide_first;
  logic decide_error;
  logic [OUT_COUNT_BITS-1:0] out_count;

  assign head_go = slot_filled[head_slot]
      && (out_count + OUT_COUNT_BITS'(decide_valid)) < OUT_COUNT_BITS'(OUT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot <= '0;
      decide_valid <= 1'b0;
    end else begin
      head_slot <= head_slot + SLOT_BITS'(head_go);
      decide_valid <= head_go;
    end
  end

  always_ff @(posedge clk) begin
    decide_first <= slot_first[head_slot];
    decide_error <= slot_error[head_slot];
  end

  // Decide release or drop
  burst_record_t decide_record;
  burst_record_t held_record;
  job_index_t decide_owner;
  logic decide_drop;
  logic decide_push;
  logic [BEATS_W-1:0] decide_index;
  logic [BEATS_W-1:0] last_index;

  assign decide_record = decide_first ? read_record : held_record;
  assign decide_owner = {decide_record.meta.qid[QUEUE_BITS-1:0], decide_record.meta.job};
  assign decide_drop = decide_error || abort_mask[decide_owner]
      || decide_record.gen != generation[decide_owner];
  assign decide_push = decide_valid && !decide_drop;
  assign decide_index = (decide_first && decide_record.first_burst) ? '0 : last_index + 1'b1;

  always_ff @(posedge clk) begin
    if (decide_valid) begin
      held_record <= decide_record;
      last_index  <= decide_index;
    end
  end

  // Return the slot
  logic slot_free;
  logic [QUEUE_W-1:0] slot_free_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= 1'b0;
    end else begin
      slot_free <= decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_free_queue <= decide_record.meta.qid;
  end

  // Queue released beats
  beat_info_t decide_info;
  beat_info_t out_info;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker, since the credit keeps room for every push
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_valid;
  logic out_take;
  logic [OUT_BITS-1:0] out_data;

  assign decide_info = '{meta: decide_record.meta, index: decide_index, err: 1'b0};
  assign out_take = out_valid && beat.ready;

  hgm_fifo #(
      .WIDTH(OUT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decide_push),
      .in_ready (out_in_ready),
      .in_data  ({decide_info, read_data}),
      .out_valid(out_valid),
      .out_ready(beat.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  // Gate the beat port with a registered copy of rst_n. The reset buffer
  // tree then stays off the port path, and the extra cycle is harmless
  // because every unit resets on the same edge.
  logic ports_live;

  always_ff @(posedge clk) begin
    ports_live <= rst_n;
  end

  assign beat.valid = out_valid && ports_live;
  assign {out_info, beat.data} = out_data;
  assign beat.info = out_info;

  // Count ring slots and released beats
  job_index_t out_owner;
  logic [PATH_BITS-1:0] in_path[JOBS];
  logic [RING_BITS-1:0] ring_next[JOBS];
  logic [JOBS-1:0] ring_held;

  assign out_owner = {out_info.meta.qid[QUEUE_BITS-1:0], out_info.meta.job};

  for (genvar k = 0; k < JOBS; k++) begin : g_job_count
    logic ring_up;
    logic ring_down;
    logic path_up;
    logic path_down;

    assign ring_up = burst.valid && write_owner == job_index_t'(k);
    assign ring_down = decide_valid && decide_owner == job_index_t'(k);
    assign path_up = decide_push && decide_owner == job_index_t'(k);
    assign path_down = out_take && out_owner == job_index_t'(k);

    assign ring_next[k] = ring_count[k] + (ring_up ? RING_BITS'(burst.entry.beats) : '0)
        - RING_BITS'(ring_down);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_count[k] <= '0;
        in_path[k] <= '0;
        ring_held[k] <= 1'b0;
      end else begin
        ring_count[k] <= ring_next[k];
        in_path[k] <= in_path[k] + PATH_BITS'(path_up) - PATH_BITS'(path_down);
        ring_held[k] <= ring_next[k] != '0;
      end
    end
  end

  // Report fence and drain
  // The fence flop holds exactly ring_count != 0, with no lag. The drain
  // report is registered from this cycle's condition, reset to nothing held.
  logic [NUM_QUEUES-1:0] drained;
  logic [NUM_QUEUES-1:0] drained_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [JOB_SLOTS-1:0] job_clear;

    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_job
      localparam int K = q * JOB_SLOTS + j;

      assign abort.fence[q][j] = ring_held[K];
      assign job_clear[j] = !abort_mask[K] || (!job_live[K] && in_path[K] == '0);
    end

    assign drained[q] = &job_clear;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q <= '1;
    end else begin
      drained_q <= drained;
    end
  end

  assign abort.drained[DRAIN_RETURN] = drained_q;

  // Drive free pulses and faults
  assign free.beat_valid = land_valid;
  assign free.beat_queue = land_queue;
  assign free.slot_valid = slot_free;
  assign free.slot_queue = slot_free_queue;
  assign free.tag_valid = tag_free;
  assign free.tag = TAG_W'(free_tag);

  assign status.beat_event = land_valid;
  assign status.beat_queue = land_queue;
  assign status.gather_id_error = id_error;

  assign fault.valid[FSRC_RETURN] = error_fault;
  assign fault.info[FSRC_RETURN] = fault_info;

endmodule
