// Gather ID table and landing lookup

module hgm_ret_ids
  import hgm_pkg::*;
#(
    parameter int NUM_TAGS = 128,
    parameter int RB_SLOTS = 512,
    parameter int JOB_BITS = QUEUE_W + JSLOT_W,
    localparam int TAG_BITS = $clog2(NUM_TAGS),
    localparam int SLOT_BITS = $clog2(RB_SLOTS),
    localparam int QUEUE_BITS = JOB_BITS - JSLOT_W,
    localparam int JOBS = 1 << JOB_BITS
) (
    input logic clk,
    input logic rst_n,

    input logic                     write_valid,
    input logic [     TAG_BITS-1:0] write_tag,
    input logic [    SLOT_BITS-1:0] write_slot,
    input logic [BURST_BEATS_W-1:0] write_beats,
    input logic [     JOB_BITS-1:0] write_owner,
    input logic [        ROW_W-1:0] write_row,

    input logic                   ar_fire,
    input logic [GATHER_ID_W-1:0] ar_id,

    input logic                     r_valid,
    input logic [  GATHER_ID_W-1:0] r_id,
    input logic [GATHER_DATA_W-1:0] r_data,
    input logic [              1:0] r_resp,
    input logic                     r_last,

    input logic [JOBS-1:0] abort_mask,

    output logic                     land_valid,
    output logic [    SLOT_BITS-1:0] land_slot,
    output logic                     land_error,
    output logic [GATHER_DATA_W-1:0] land_data,
    output logic [      QUEUE_W-1:0] land_queue,

    output logic                  tag_free,
    output logic   [TAG_BITS-1:0] free_tag,
    output logic                  id_error,
    output logic                  error_fault,
    output fault_t                fault_info,

    output logic [JOBS-1:0] job_live
);

  localparam int LIVE_BITS = TAG_BITS + 1;

  typedef logic [TAG_BITS-1:0] tag_index_t;
  typedef logic [SLOT_BITS-1:0] slot_index_t;
  typedef logic [JOB_BITS-1:0] job_index_t;

  // Hold the ID table
  logic [NUM_TAGS-1:0] live;
  logic [NUM_TAGS-1:0] armed;
  logic [NUM_TAGS-1:0] dead;
  slot_index_t next_slot[NUM_TAGS];
  logic [BURST_BEATS_W-1:0] beats_left[NUM_TAGS];
  job_index_t owner[NUM_TAGS];

  // Register the R beat
  // Sample the armed flag as the beat arrives, because an AR accepted in the
  // same cycle does not make its ID outstanding for that beat.
  logic in_valid;
  logic in_known;
  tag_index_t in_tag;
  logic [1:0] in_resp;
  logic in_last;
  logic [GATHER_DATA_W-1:0] in_data;
  tag_index_t r_tag;

  assign r_tag = tag_index_t'(r_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_known <= {1'b0, r_id} < (GATHER_ID_W + 1)'(NUM_TAGS) && armed[r_tag];
    in_tag   <= r_tag;
    in_resp  <= r_resp;
    in_last  <= r_last;
    in_data  <= r_data;
  end

  // Look the ID up
  logic land;
  logic look_last;
  logic look_dead;
  slot_index_t look_slot;
  job_index_t look_owner;

  assign look_slot = next_slot[in_tag];
  assign look_owner = owner[in_tag];
  assign look_last = beats_left[in_tag] == BURST_BEATS_W'(1);
  assign look_dead = dead[in_tag] || abort_mask[look_owner];
  assign land = in_valid && in_known && live[in_tag];

  // Update the table
  tag_index_t ar_tag;
  logic ar_known;

  assign ar_tag   = tag_index_t'(ar_id);
  assign ar_known = {1'b0, ar_id} < (GATHER_ID_W + 1)'(NUM_TAGS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live  <= '0;
      armed <= '0;
      dead  <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (live[t] && abort_mask[owner[t]]) begin
          dead[t] <= 1'b1;
        end
      end
      if (ar_fire && ar_known && live[ar_tag]) begin
        armed[ar_tag] <= 1'b1;
      end
      if (land && look_last) begin
        live[in_tag]  <= 1'b0;
        armed[in_tag] <= 1'b0;
      end
      if (write_valid) begin
        live[write_tag]  <= 1'b1;
        armed[write_tag] <= 1'b0;
        dead[write_tag]  <= abort_mask[write_owner];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land) begin
      next_slot[in_tag]  <= look_slot + 1'b1;
      beats_left[in_tag] <= beats_left[in_tag] - 1'b1;
    end
    if (write_valid) begin
      next_slot[write_tag]  <= write_slot;
      beats_left[write_tag] <= write_beats;
      owner[write_tag]      <= write_owner;
    end
  end

  // Count outstanding IDs per job slot
  logic [LIVE_BITS-1:0] live_count[JOBS];

  for (genvar k = 0; k < JOBS; k++) begin : g_live
    logic count_up;
    logic count_down;

    assign count_up   = write_valid && write_owner == job_index_t'(k);
    assign count_down = land && look_last && look_owner == job_index_t'(k);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live_count[k] <= '0;
      end else begin
        live_count[k] <= live_count[k] + LIVE_BITS'(count_up) - LIVE_BITS'(count_down);
      end
    end

    assign job_live[k] = live_count[k] != '0;
  end

  // Keep each burst's row for faults
  logic [ROW_W-1:0] fault_row;

  hgm_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_TAGS)
  ) u_row_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_tag),
      .wr_data(write_row),
      .rd_en  (land),
      .rd_addr(in_tag),
      .rd_data(fault_row)
  );

  // Register the landing
  logic [JSLOT_W-1:0] land_job;
  fault_e land_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid  <= 1'b0;
      tag_free    <= 1'b0;
      id_error    <= 1'b0;
      error_fault <= 1'b0;
    end else begin
      land_valid  <= land;
      tag_free    <= land && look_last;
      id_error    <= in_valid && (!land || in_last != look_last);
      error_fault <= land && in_resp[1] && !look_dead;
    end
  end

  always_ff @(posedge clk) begin
    land_slot  <= look_slot;
    land_error <= in_resp[1];
    land_data  <= in_data;
    land_queue <= QUEUE_W'(look_owner[JOB_BITS-1-:QUEUE_BITS]);
    land_job   <= look_owner[JSLOT_W-1:0];
    land_code  <= (in_resp == RESP_DECERR) ? FAULT_GATHER_DECERR : FAULT_GATHER_SLVERR;
    free_tag   <= in_tag;
  end

  assign fault_info = '{
          qid: land_queue,
          job: land_job,
          code: land_code,
          row: fault_row,
          nnz: '0
      };

endmodule
