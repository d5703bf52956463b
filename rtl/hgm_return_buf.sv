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
    hgm_abort_if.unit        abort,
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
  localparam int PENDING_BITS = SLOT_BITS + 1;
  localparam int META_BITS = $bits(meta_t);
  localparam int OUT_BITS = GATHER_DATA_W + $bits(beat_info_t);

  typedef logic [SLOT_BITS-1:0] slot_index_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;
  typedef logic [JOB_BITS-1:0] job_index_t;

  // Tag table, written by the issuer before each AR
  logic [NUM_TAGS-1:0] tag_live;
  logic [NUM_TAGS-1:0] tag_sent;
  logic [NUM_TAGS-1:0] tag_dead;
  logic [NUM_TAGS-1:0] tag_first;
  slot_index_t tag_slot[NUM_TAGS];
  slot_index_t tag_next[NUM_TAGS];
  logic [BURST_BEATS_W-1:0] tag_beats[NUM_TAGS];
  logic [BURST_BEATS_W-1:0] tag_count[NUM_TAGS];
  job_index_t tag_owner[NUM_TAGS];

  // Slot flags
  logic [RB_SLOTS-1:0] slot_filled;
  logic [RB_SLOTS-1:0] slot_err;

  // Beats per job still to return, and beats per job between release and handoff
  logic [PENDING_BITS-1:0] pending[JOBS];
  logic [PATH_BITS-1:0] in_path[JOBS];

  // Jobs under abort, indexed by {queue, job slot}
  logic [JOBS-1:0] abort_mask;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_abort_mask
    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_job
      assign abort_mask[q*JOB_SLOTS+j] = abort.jobs[q][j] || abort.flush[q];
    end
  end

  // Burst table write
  tag_index_t write_tag;
  job_index_t write_owner;
  logic write_dead;

  assign write_tag   = tag_index_t'(burst.tag);
  assign write_owner = {burst.entry.meta.qid[QUEUE_BITS-1:0], burst.entry.meta.job};
  assign write_dead  = abort_mask[write_owner];

  // R input register
  logic in_valid;
  logic in_known;
  tag_index_t in_tag;
  logic [1:0] in_resp;
  logic [GATHER_DATA_W-1:0] in_data;

  assign m_gather_rready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= m_gather_rvalid;
    end
  end

  // Sample the tag as the beat arrives. A beat on a tag whose AR has not been
  // accepted before this cycle is a stray and must not land later.
  always_ff @(posedge clk) begin
    in_known <= {1'b0, m_gather_rid} < (GATHER_ID_W + 1)'(NUM_TAGS)
        && tag_live[tag_index_t'(m_gather_rid)] && tag_sent[tag_index_t'(m_gather_rid)];
    in_tag <= tag_index_t'(m_gather_rid);
    in_resp <= m_gather_rresp;
    in_data <= m_gather_rdata;
  end

  // Landing slot of the beat
  logic land;
  logic land_error;
  slot_index_t land_slot;
  job_index_t land_owner;

  assign land = in_valid && in_known && tag_count[in_tag] != tag_beats[in_tag];
  assign land_error = in_resp[1];
  assign land_slot = tag_next[in_tag];
  assign land_owner = tag_owner[in_tag];

  // Release decision at the ring head
  slot_index_t head_slot;
  tag_index_t head_tag;
  logic [BURST_BEATS_W-1:0] head_beat;
  logic [BEATS_W-1:0] last_index;
  job_index_t head_owner;
  logic head_drop;
  logic out_space;
  logic release_go;
  logic release_read;
  logic burst_end;
  logic [BEATS_W-1:0] head_index;

  logic read_valid;
  logic [OUT_COUNT_BITS-1:0] out_count;
  logic [GATHER_DATA_W-1:0] read_data;
  meta_t read_meta;

  assign head_owner = tag_owner[head_tag];
  assign head_drop = slot_err[head_slot] || tag_dead[head_tag] || abort_mask[head_owner];
  assign out_space = (out_count + OUT_COUNT_BITS'(read_valid)) < OUT_COUNT_BITS'(OUT_DEPTH);
  assign release_go = slot_filled[head_slot] && (head_drop || out_space);
  assign release_read = release_go && !head_drop;
  assign burst_end = head_beat == tag_beats[head_tag] - 1'b1;
  assign head_index = (head_beat == '0 && tag_first[head_tag]) ? '0 : last_index + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot  <= '0;
      head_tag   <= '0;
      head_beat  <= '0;
      last_index <= '0;
    end else if (release_go) begin
      head_slot  <= head_slot + 1'b1;
      last_index <= head_index;
      if (burst_end) begin
        head_tag  <= head_tag + 1'b1;
        head_beat <= '0;
      end else begin
        head_beat <= head_beat + 1'b1;
      end
    end
  end

  // Beat data
  hgm_ram_1r1w #(
      .WIDTH(GATHER_DATA_W),
      .DEPTH(RB_SLOTS)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (land),
      .wr_addr(land_slot),
      .wr_data(in_data),
      .rd_en  (release_read),
      .rd_addr(head_slot),
      .rd_data(read_data)
  );

  // Tag flags and received counts
  logic ar_fire;

  assign ar_fire = m_gather_arvalid && m_gather_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_live <= '0;
      tag_dead <= '0;
      tag_sent <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_live[t] && abort_mask[tag_owner[t]]) begin
          tag_dead[t] <= 1'b1;
        end
      end
      if (release_go && burst_end) begin
        tag_live[head_tag] <= 1'b0;
      end
      if (ar_fire) begin
        tag_sent[tag_index_t'(m_gather_arid)] <= 1'b1;
      end
      if (burst.valid) begin
        tag_live[write_tag] <= 1'b1;
        tag_dead[write_tag] <= write_dead;
        tag_sent[write_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    // Keep each tag's next landing slot in its own register, so that no adder
    // sits between the tag lookup and the slot decode
    if (land) begin
      tag_count[in_tag] <= tag_count[in_tag] + 1'b1;
      tag_next[in_tag]  <= land_slot + 1'b1;
    end
    if (burst.valid) begin
      tag_count[write_tag] <= '0;
      tag_slot[write_tag]  <= slot_index_t'(burst.entry.slot);
      tag_next[write_tag]  <= slot_index_t'(burst.entry.slot);
      tag_beats[write_tag] <= burst.entry.beats;
      tag_first[write_tag] <= burst.entry.first_burst;
      tag_owner[write_tag] <= write_owner;
    end
  end

  // Slot flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_filled <= '0;
    end else begin
      if (release_go) begin
        slot_filled[head_slot] <= 1'b0;
      end
      if (land) begin
        slot_filled[land_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land) begin
      slot_err[land_slot] <= land_error;
    end
  end

  // Burst metadata, read at release
  hgm_ram_1r1w #(
      .WIDTH(META_BITS),
      .DEPTH(NUM_TAGS)
  ) u_meta_ram (
      .clk    (clk),
      .wr_en  (burst.valid),
      .wr_addr(write_tag),
      .wr_data(burst.entry.meta),
      .rd_en  (release_read),
      .rd_addr(head_tag),
      .rd_data(read_meta)
  );

  // Row of each burst, read when an error beat lands
  logic [ROW_W-1:0] fault_row;

  hgm_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_TAGS)
  ) u_row_ram (
      .clk    (clk),
      .wr_en  (burst.valid),
      .wr_addr(write_tag),
      .wr_data(burst.entry.meta.row),
      .rd_en  (land),
      .rd_addr(in_tag),
      .rd_data(fault_row)
  );

  // RAM read stage
  logic [BEATS_W-1:0] read_index;
  logic slot_free;
  logic [QUEUE_W-1:0] slot_free_queue;
  logic tag_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      slot_free  <= 1'b0;
      tag_free   <= 1'b0;
    end else begin
      read_valid <= release_read;
      slot_free  <= release_go;
      tag_free   <= release_go && burst_end;
    end
  end

  always_ff @(posedge clk) begin
    read_index <= head_index;
    slot_free_queue <= QUEUE_W'(head_owner[JOB_BITS-1-:QUEUE_BITS]);
  end

  // Output FIFO
  // The release credit keeps a free entry for every beat in the read stage, so
  // the FIFO always takes it. The checker asserts that it is ready.
  beat_info_t read_info;
  beat_info_t out_info;
  logic out_in_ready;
  logic out_valid;
  logic out_take;
  logic [OUT_BITS-1:0] out_data;

  assign read_info = '{meta: read_meta, index: read_index, err: 1'b0};
  assign out_take  = out_valid && beat.ready;

  hgm_fifo #(
      .WIDTH(OUT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (out_in_ready),
      .in_data  ({read_info, read_data}),
      .out_valid(out_valid),
      .out_ready(beat.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign beat.valid = out_valid && rst_n;
  assign {out_info, beat.data} = out_data;
  assign beat.info = out_info;

  // Drain accounting per job
  job_index_t out_owner;

  assign out_owner = {out_info.meta.qid[QUEUE_BITS-1:0], out_info.meta.job};

  for (genvar k = 0; k < JOBS; k++) begin : g_job_count
    logic pending_up;
    logic pending_down;
    logic path_up;
    logic path_down;

    assign pending_up = burst.valid && write_owner == job_index_t'(k);
    assign pending_down = land && land_owner == job_index_t'(k);
    assign path_up = release_read && head_owner == job_index_t'(k);
    assign path_down = out_take && out_owner == job_index_t'(k);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[k] <= '0;
        in_path[k] <= '0;
      end else begin
        pending[k] <= pending[k] + (pending_up ? PENDING_BITS'(burst.entry.beats) : '0)
            - PENDING_BITS'(pending_down);
        in_path[k] <= in_path[k] + PATH_BITS'(path_up) - PATH_BITS'(path_down);
      end
    end
  end

  logic [NUM_QUEUES-1:0] drained;

  always_comb begin
    drained = '1;
    for (int k = 0; k < JOBS; k++) begin
      if (abort_mask[k] && (pending[k] != '0 || in_path[k] != '0)) begin
        drained[k/JOB_SLOTS] = 1'b0;
      end
    end
  end

  assign abort.drained[DRAIN_RETURN] = drained;

  // Landing events and error faults
  logic land_event;
  logic [QUEUE_W-1:0] land_queue;
  logic id_error;
  logic error_fault;
  logic [JSLOT_W-1:0] error_job;
  fault_e error_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_event <= 1'b0;
      id_error <= 1'b0;
      error_fault <= 1'b0;
    end else begin
      land_event <= land;
      id_error <= in_valid && !land;
      error_fault <= land && land_error && !tag_dead[in_tag] && !abort_mask[land_owner];
    end
  end

  always_ff @(posedge clk) begin
    land_queue <= QUEUE_W'(land_owner[JOB_BITS-1-:QUEUE_BITS]);
    error_job  <= land_owner[JSLOT_W-1:0];
    error_code <= (in_resp == RESP_DECERR) ? FAULT_GATHER_DECERR : FAULT_GATHER_SLVERR;
  end

  assign free.beat_valid = land_event;
  assign free.beat_queue = land_queue;
  assign free.slot_valid = slot_free;
  assign free.slot_queue = slot_free_queue;
  assign free.tag_valid = tag_free;

  assign status.beat_event = land_event;
  assign status.beat_queue = land_queue;
  assign status.gather_id_error = id_error;

  assign fault.valid[FSRC_RETURN] = error_fault;
  assign fault.info[FSRC_RETURN] = '{
          qid: land_queue,
          job: error_job,
          code: error_code,
          row: fault_row,
          nnz: '0
      };

  // RLAST carries nothing the received count does not already know
  logic unused_rlast;
  assign unused_rlast = m_gather_rlast;

endmodule
