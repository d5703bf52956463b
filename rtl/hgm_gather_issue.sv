// Gather address and AR issue

module hgm_gather_issue
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int NUM_TAGS   = 128
) (
    input logic clk,
    input logic rst_n,

    hgm_job_if.dst     job,
    hgm_grant_if.issue grant,
    hgm_burst_if.issue burst,
    hgm_free_if.pool   free,
    hgm_empty_if.src   empty,
    hgm_fault_if.src   fault,
    hgm_abort_if.unit  abort,

    output logic                   m_gather_arvalid,
    input  logic                   m_gather_arready,
    output logic [GATHER_ID_W-1:0] m_gather_arid,
    output logic [     ADDR_W-1:0] m_gather_araddr,
    output logic [            7:0] m_gather_arlen,
    output logic [            2:0] m_gather_arsize,
    output logic [            1:0] m_gather_arburst,
    output logic                   m_gather_arlock,
    output logic [            3:0] m_gather_arcache,
    output logic [            2:0] m_gather_arprot
);

  localparam int QUEUE_BITS = $clog2(NUM_QUEUES);
  localparam int TAG_BITS = $clog2(NUM_TAGS);
  localparam int JOB_BITS = QUEUE_BITS + JSLOT_W;
  localparam int JOBS = 1 << JOB_BITS;
  localparam int HELD_BITS = 5;
  localparam int PAGE_W = ADDR_W - 12;

  typedef logic [JOB_BITS-1:0] job_index_t;

  // Job fields the issuer keeps per queue and job slot
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [STRIDE_W-1:0] stride;
    logic [DIM_W-1:0] dim;
    elem_fmt_e fmt;
    mode_e mode;
    out_fmt_e out_fmt;
  } job_fields_t;

  // One byte range of a request, low 12 bits plus a page carry
  typedef struct packed {
    logic valid;
    logic [12:0] start;
    logic [10:0] length;
  } range_t;

  // One burst: start within its page, page of the row start or the next, beats
  typedef struct packed {
    logic [11:0] start;
    logic page;
    logic [BURST_BEATS_W-1:0] beats;
  } piece_t;

  typedef struct packed {
    logic [11:0] start;
    logic page;
    logic [BURST_BEATS_W-1:0] beats;
    logic [BEATS_W-1:0] offset;
  } burst_plan_t;

  // Request fields that ride the pipeline unchanged
  typedef struct packed {
    meta_t meta;
    logic [SLOT_W-1:0] slot;
    logic [BURSTS_W-1:0] bursts;
  } request_t;

  // AR channel payload
  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic [ADDR_W-1:0] addr;
    logic [BURST_BEATS_W-1:0] beats;
    logic last;
    job_index_t owner;
  } ar_t;

  // Record the dispatched job fields
  job_fields_t job_table[JOBS];

  always_ff @(posedge clk) begin
    if (job.valid) begin
      job_table[{
        job.qid[QUEUE_BITS-1:0], job.slot
      }] <=
      '{
          base: job.fields.window.base,
          stride: job.fields.window.stride,
          dim: job.fields.window.dim,
          fmt: job.fields.window.fmt,
          mode: job.fields.mode,
          out_fmt: job.fields.out_fmt
      };
    end
  end

  // Gate the internal ports with a registered copy of rst_n. The reset
  // buffer tree then stays off the port paths, and the extra cycle is harmless
  // because every unit resets on the same edge.
  logic ports_live;

  always_ff @(posedge clk) begin
    ports_live <= rst_n;
  end

  // Pipeline moves as one, and stalls only while the last stage still has bursts to send
  logic advance;
  logic final_take;
  logic [8:1] stage_valid;

  assign advance = !stage_valid[8] || final_take;
  assign grant.ready = advance && ports_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[7:1], grant.valid && ports_live};
    end
  end

  // Stage 1: capture the grant and its job
  grant_t grant_1;
  job_fields_t job_1;

  always_ff @(posedge clk) begin
    if (advance) begin
      grant_1 <= grant.info;
      job_1   <= job_table[{grant.info.qid[QUEUE_BITS-1:0], grant.info.req.job}];
    end
  end

  // Stage 2: partial products and byte ranges
  request_t request_2;
  logic [31:0] product_ll_2;
  logic [31:0] product_hl_2;
  logic [23:0] product_lh_2;
  logic [23:0] product_hh_2;
  logic [ADDR_W-1:0] base_2;
  range_t range_a_2;
  range_t range_b_2;
  logic empty_2;
  logic [11:0] row_low_2;

  logic [DIM_W-1:0] slice_start_1;
  logic [DIM_W-1:0] elems_left_1;
  logic [SLICE_ELEMS_W-1:0] elems_1;
  logic [1:0] size_log_1;
  logic int8_1;
  logic [11:0] slice_offset_1;
  logic [12:0] int8_elem_start_1;
  logic [5:0] header_end_1;

  assign slice_start_1 = DIM_W'({grant_1.req.slice, 8'd0});
  assign elems_left_1 = job_1.dim - slice_start_1;
  assign elems_1 = (elems_left_1 > DIM_W'(SLICE_ELEMS)) ? SLICE_ELEMS_W'(SLICE_ELEMS)
                                                          : SLICE_ELEMS_W'(elems_left_1);
  assign size_log_1 = (job_1.fmt == ELEM_FP32) ? 2'd2 : (job_1.fmt == ELEM_INT8) ? 2'd0 : 2'd1;
  assign int8_1 = job_1.fmt == ELEM_INT8;
  assign slice_offset_1 = 12'({grant_1.req.slice, 8'd0}) << size_log_1;
  assign int8_elem_start_1 = {1'b0, grant_1.req.addr_low} + 13'(INT8_HDR_BYTES)
      + 13'({grant_1.req.slice, 8'd0});
  assign header_end_1 = grant_1.req.addr_low[5:0] + 6'(INT8_HDR_BYTES);

  always_ff @(posedge clk) begin
    if (advance) begin
      product_ll_2 <= grant_1.req.column[15:0] * job_1.stride[15:0];
      product_hl_2 <= grant_1.req.column[31:16] * job_1.stride[15:0];
      product_lh_2 <= grant_1.req.column[15:0] * job_1.stride[23:16];
      product_hh_2 <= grant_1.req.column[31:16] * job_1.stride[23:16];
      base_2 <= job_1.base;
      empty_2 <= grant_1.req.empty;
      request_2.slot <= grant_1.slot;
      request_2.bursts <= grant_1.req.bursts;

      // The first range starts at addr_low. For 32 and 16-bit tables it starts past the slice
      // offset, which moves it to the next page when addr_low is below that offset
      range_a_2.valid <= 1'b1;
      if (int8_1) begin
        range_a_2.start <= {1'b0, grant_1.req.addr_low};
        range_a_2.length <= (grant_1.req.slice == '0) ? 11'(INT8_HDR_BYTES) + 11'(elems_1)
                                                      : 11'(INT8_HDR_BYTES);
        row_low_2 <= grant_1.req.addr_low;
      end else begin
        range_a_2.start <= {grant_1.req.addr_low < slice_offset_1, grant_1.req.addr_low};
        range_a_2.length <= 11'(elems_1) << size_log_1;
        row_low_2 <= grant_1.req.addr_low - slice_offset_1;
      end

      // INT8 slices past the first read their elements as a second range
      range_b_2.valid <= int8_1 && grant_1.req.slice != '0;
      range_b_2.start <= int8_elem_start_1;
      range_b_2.length <= 11'(elems_1);

      request_2.meta <= '{
          qid: grant_1.qid,
          job: grant_1.req.job,
          row: grant_1.req.row,
          slice: grant_1.req.slice,
          row_nnz: grant_1.req.row_nnz,
          first: grant_1.req.first,
          last: grant_1.req.last,
          weight: grant_1.req.weight,
          acc_base: grant_1.acc_base,
          acc_class: grant_1.req.acc_class,
          mode: job_1.mode,
          fmt: job_1.fmt,
          out_fmt: job_1.out_fmt,
          elems: elems_1,
          hdr_off: int8_1 ? grant_1.req.addr_low[5:0] : 6'd0,
          hdr_beats:
          (
          int8_1 && grant_1.req.slice != '0
          ) ?
          ((grant_1.req.addr_low[5:0] > 6'(64 - INT8_HDR_BYTES)) ? 2'd2 : 2'd1)
          : 2'd0,
          elem_off:
          int8_1
          ?
          ((grant_1.req.slice == '0) ? header_end_1 : int8_elem_start_1[5:0])
          :
          grant_1.req.addr_low[5:0],
          beats: grant_1.req.beats
      };
    end
  end

  // Stage 3: split each range at 4 KB
  request_t request_3;
  logic [32:0] product_mid_3;
  logic [31:0] product_ll_3;
  logic [23:0] product_hh_3;
  logic [ADDR_W-1:0] base_3;
  piece_t [3:0] piece_3;
  logic [3:0] piece_valid_3;
  logic empty_3;
  logic [11:0] row_low_3;

  function automatic piece_t first_piece(logic [12:0] start, logic [10:0] length);
    logic [12:0] room;
    logic [12:0] size;
    room = 13'd4096 - {1'b0, start[11:0]};
    size = ({2'b0, length} > room) ? room : {2'b0, length};
    return
    '{
        start: start[11:0],
        page: start[12],
        beats: BURST_BEATS_W'((13'(start[5:0]) + size + 13'd63) >> 6)
    }
    ;
  endfunction

  // A row is at most 4 KB, so it ends in the page after its start. Only a range
  // that starts in the row's own page can cross, which the checker asserts.
  function automatic piece_t second_piece(logic [11:0] start, logic [10:0] length);
    logic [11:0] stop;
    stop = start + 12'(length);
    return '{start: 12'd0, page: 1'b1, beats: BURST_BEATS_W'(({1'b0, stop} + 13'd63) >> 6)};
  endfunction

  function automatic logic crosses(range_t range);
    logic [12:0] stop;
    stop = {1'b0, range.start[11:0]} + {2'b0, range.length};
    return range.valid && stop > 13'd4096;
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      product_mid_3 <= {1'b0, product_hl_2} + 33'(product_lh_2);
      product_ll_3 <= product_ll_2;
      product_hh_3 <= product_hh_2;
      base_3 <= base_2;
      request_3 <= request_2;
      empty_3 <= empty_2;
      row_low_3 <= row_low_2;
      piece_3[0] <= first_piece(range_a_2.start, range_a_2.length);
      piece_3[1] <= second_piece(range_a_2.start[11:0], range_a_2.length);
      piece_3[2] <= first_piece(range_b_2.start, range_b_2.length);
      piece_3[3] <= second_piece(range_b_2.start[11:0], range_b_2.length);
      piece_valid_3 <= {crosses(range_b_2), range_b_2.valid, crosses(range_a_2), 1'b1};
    end
  end

  // Stage 4: pack the pieces into bursts and place them in the slot run
  request_t request_4;
  logic [32:0] product_low_4;
  logic [16:0] product_mid_4;
  logic [23:0] product_hh_4;
  logic [ADDR_W-1:0] base_4;
  burst_plan_t [MAX_BURSTS-1:0] plan_4;
  logic empty_4;
  logic [11:0] row_low_4;

  piece_t [MAX_BURSTS-1:0] packed_3;

  always_comb begin
    packed_3[0] = piece_3[0];
    packed_3[1] = piece_valid_3[1] ? piece_3[1] : piece_3[2];
    packed_3[2] = piece_valid_3[1] ? piece_3[2] : piece_3[3];
    packed_3[3] = piece_3[3];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      product_low_4 <= {1'b0, product_ll_3} + {1'b0, product_mid_3[15:0], 16'd0};
      product_mid_4 <= product_mid_3[32:16];
      product_hh_4 <= product_hh_3;
      base_4 <= base_3;
      request_4 <= request_3;
      empty_4 <= empty_3;
      row_low_4 <= row_low_3;
      for (int i = 0; i < MAX_BURSTS; i++) begin
        plan_4[i].start <= packed_3[i].start;
        plan_4[i].page  <= packed_3[i].page;
        plan_4[i].beats <= packed_3[i].beats;
      end
      plan_4[0].offset <= '0;
      plan_4[1].offset <= BEATS_W'(packed_3[0].beats);
      plan_4[2].offset <= BEATS_W'(packed_3[0].beats) + BEATS_W'(packed_3[1].beats);
      plan_4[3].offset <= BEATS_W'(packed_3[0].beats) + BEATS_W'(packed_3[1].beats)
          + BEATS_W'(packed_3[2].beats);
    end
  end

  // Stage 5: finish the product
  request_t request_5;
  logic [55:0] product_5;
  logic [ADDR_W-1:0] base_5;
  burst_plan_t [MAX_BURSTS-1:0] plan_5;
  logic empty_5;
  logic [11:0] row_low_5;

  always_ff @(posedge clk) begin
    if (advance) begin
      product_5[31:0] <= product_low_4[31:0];
      product_5[55:32] <= product_hh_4 + 24'(product_mid_4) + 24'(product_low_4[32]);
      base_5 <= base_4;
      request_5 <= request_4;
      plan_5 <= plan_4;
      empty_5 <= empty_4;
      row_low_5 <= row_low_4;
    end
  end

  // Stage 6: low half of the row address
  request_t request_6;
  logic [32:0] addr_low_sum_6;
  logic [31:0] base_high_6;
  logic [23:0] product_high_6;
  burst_plan_t [MAX_BURSTS-1:0] plan_6;
  logic empty_6;
  logic [11:0] row_low_6;

  always_ff @(posedge clk) begin
    if (advance) begin
      addr_low_sum_6 <= {1'b0, base_5[31:0]} + {1'b0, product_5[31:0]};
      base_high_6 <= base_5[63:32];
      product_high_6 <= product_5[55:32];
      request_6 <= request_5;
      plan_6 <= plan_5;
      empty_6 <= empty_5;
      row_low_6 <= row_low_5;
    end
  end

  // Stage 7: high half, the address check and the low page increment
  request_t request_7;
  logic [31:0] addr_high_7;
  logic [19:0] page_low_7;
  logic [20:0] page_low_plus_1_7;
  burst_plan_t [MAX_BURSTS-1:0] plan_7;
  logic empty_7;
  logic addr_mismatch_7;

  always_ff @(posedge clk) begin
    if (advance) begin
      addr_high_7 <= base_high_6 + 32'(product_high_6) + 32'(addr_low_sum_6[32]);
      page_low_7 <= addr_low_sum_6[31:12];
      page_low_plus_1_7 <= {1'b0, addr_low_sum_6[31:12]} + 21'd1;
      addr_mismatch_7 <= !empty_6 && addr_low_sum_6[11:0] != row_low_6;
      request_7 <= request_6;
      plan_7 <= plan_6;
      empty_7 <= empty_6;
    end
  end

  // Stage 8: the row's page and the next, and the first slot of each burst
  // Add the slot offsets here, so that burst.entry is only a select of
  // registers on burst_index and meets the output budget.
  meta_t meta_8;
  logic [BURSTS_W-1:0] bursts_8;
  logic [PAGE_W-1:0] page_8[2];
  piece_t [MAX_BURSTS-1:0] plan_8;
  logic [SLOT_W-1:0] slot_8[MAX_BURSTS];
  logic empty_8;

  always_ff @(posedge clk) begin
    if (advance) begin
      page_8[0] <= {addr_high_7, page_low_7};
      page_8[1] <= {addr_high_7 + 32'(page_low_plus_1_7[20]), page_low_plus_1_7[19:0]};
      meta_8 <= request_7.meta;
      bursts_8 <= request_7.bursts;
      for (int i = 0; i < MAX_BURSTS; i++) begin
        plan_8[i].start <= plan_7[i].start;
        plan_8[i].page <= plan_7[i].page;
        plan_8[i].beats <= plan_7[i].beats;
        slot_8[i] <= request_7.slot + SLOT_W'(plan_7[i].offset);
      end
      empty_8 <= empty_7;
    end
  end

  // Address check fault, one pulse per request
  logic   addr_fault;
  fault_t addr_fault_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_fault <= 1'b0;
    end else begin
      addr_fault <= advance && stage_valid[7] && addr_mismatch_7;
    end
  end

  always_ff @(posedge clk) begin
    addr_fault_info <= '{
        qid: request_7.meta.qid,
        job: request_7.meta.job,
        code: FAULT_ADDR_CHECK,
        row: request_7.meta.row,
        nnz: '0
    };
  end

  assign fault.valid[FSRC_GATHER] = addr_fault;
  assign fault.info[FSRC_GATHER]  = addr_fault_info;

  // Burst emission from the last stage
  logic [BURSTS_W-1:0] burst_index;
  logic last_burst;
  logic emit;
  logic ar_in_ready;
  logic empty_in_ready;
  piece_t current;
  logic [TAG_BITS-1:0] current_tag;
  logic pool_valid;
  ar_t ar_in;

  // Take one free ID per burst as it leaves. The arbiter reserved an ID for
  // every burst of the grant, so the pool is never empty here
  hgm_id_pool #(
      .NUM_TAGS(NUM_TAGS)
  ) u_id_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .id_valid  (pool_valid),
      .id        (current_tag),
      .take      (emit),
      .free_valid(free.tag_valid),
      .free_id   (TAG_BITS'(free.tag))
  );

  assign current = plan_8[burst_index[1:0]];
  assign last_burst = burst_index == bursts_8 - 1'b1;
  assign emit = stage_valid[8] && !empty_8 && ar_in_ready;
  assign final_take = stage_valid[8] && (empty_8 ? empty_in_ready : ar_in_ready && last_burst);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_index <= '0;
    end else if (emit) begin
      burst_index <= last_burst ? '0 : burst_index + 1'b1;
    end
  end

  // Table entry goes out with the burst, a cycle ahead of its AR
  assign burst.valid = emit;
  assign burst.tag = TAG_W'(current_tag);
  assign burst.entry = '{
          slot: slot_8[burst_index[1:0]],
          beats: current.beats,
          first_burst: burst_index == '0,
          last_burst: last_burst,
          meta: meta_8
      };

  assign ar_in = '{
          tag: current_tag,
          addr: {page_8[current.page], current.start},
          beats: current.beats,
          last: last_burst,
          owner: {meta_8.qid[QUEUE_BITS-1:0], meta_8.job}
      };

  // AR channel
  logic ar_valid;
  ar_t  ar_out;

  hgm_skid #(
      .WIDTH($bits(ar_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_valid),
      .out_ready(m_gather_arready),
      .out_data (ar_out)
  );

  assign m_gather_arvalid = ar_valid && rst_n;
  assign m_gather_arid = GATHER_ID_W'(ar_out.tag);
  assign m_gather_araddr = ar_out.addr;
  assign m_gather_arlen = 8'(ar_out.beats - 1'b1);
  assign m_gather_arsize = 3'd6;
  assign m_gather_arburst = 2'b01;
  assign m_gather_arlock = 1'b0;
  assign m_gather_arcache = 4'b0010;
  assign m_gather_arprot = 3'b000;

  // Empty slices to the output writer, in grant order
  logic empty_valid;

  hgm_skid #(
      .WIDTH($bits(meta_t))
  ) u_empty_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[8] && empty_8),
      .in_ready (empty_in_ready),
      .in_data  (meta_8),
      .out_valid(empty_valid),
      .out_ready(empty.ready),
      .out_data (empty.meta)
  );

  assign empty.valid = empty_valid && ports_live;

  // Requests held per job, from grant to the last AR or empty handshake
  logic [HELD_BITS-1:0] held[JOBS];
  job_index_t grant_owner;
  job_index_t empty_owner;
  logic ar_done;
  logic empty_done;

  assign grant_owner = {grant.info.qid[QUEUE_BITS-1:0], grant.info.req.job};
  assign empty_owner = {empty.meta.qid[QUEUE_BITS-1:0], empty.meta.job};
  assign ar_done = m_gather_arvalid && m_gather_arready && ar_out.last;
  assign empty_done = empty.valid && empty.ready;

  for (genvar k = 0; k < JOBS; k++) begin : g_held
    logic up;
    logic down_ar;
    logic down_empty;

    assign up = grant.valid && grant.ready && grant_owner == job_index_t'(k);
    assign down_ar = ar_done && ar_out.owner == job_index_t'(k);
    assign down_empty = empty_done && empty_owner == job_index_t'(k);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[k] <= '0;
      end else begin
        held[k] <= held[k] + HELD_BITS'(up) - HELD_BITS'(down_ar) - HELD_BITS'(down_empty);
      end
    end
  end

  logic [NUM_QUEUES-1:0] drained;

  always_comb begin
    drained = '1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if ((abort.jobs[q][j] || abort.flush[q]) && held[q*JOB_SLOTS+j] != '0) begin
          drained[q] = 1'b0;
        end
      end
    end
  end

  // Register the report with no other lag, after reset reporting nothing held
  logic [NUM_QUEUES-1:0] drained_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q <= '1;
    end else begin
      drained_q <= drained;
    end
  end

  assign abort.drained[DRAIN_GATHER] = drained_q;

endmodule
