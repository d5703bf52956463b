// Aligner and converter

module hgm_align_conv
  import hgm_pkg::*;
  import hgm_dp_pkg::DQ_LATENCY;
  import hgm_dp_pkg::dq_scale_t;
  import hgm_dp_pkg::dq_addend_t;
  import hgm_dp_pkg::dq_norm_t;
  import hgm_dp_pkg::widen_fp16;
  import hgm_dp_pkg::canonical_nan;
(
    input logic             clk,
    input logic             rst_n,
          hgm_beat_if.dst   beat,
          hgm_vec_if.src    vec,
          hgm_abort_if.unit abort
);

  localparam int NUM_QUEUES = abort.NUM_QUEUES;
  localparam int WORD_BITS = 32;
  localparam int BEAT_WORDS = GATHER_DATA_W / WORD_BITS;
  localparam int WORD_SHIFT_W = 6;
  localparam int SLICES = 4;
  localparam int SLICE_BITS = WORD_BITS / SLICES;
  localparam int BYTE_POS_W = 12;
  localparam int VEC_COUNT_W = VEC_IN_SLICE_W + 1;
  localparam int LANE_COUNT_W = 6;
  localparam int EXTRACT_STAGE = 1;
  localparam int LAST_STAGE = EXTRACT_STAGE + DQ_LATENCY;
  localparam int HDR_SPLIT_OFF = 60;
  localparam int HDR_LATE_OFF = 56;

  typedef struct packed {
    logic valid;
    vec_info_t info;
    logic [LANES-1:0] lane_mask;
  } ctrl_t;

  // Stall copies: one per lane, one for the extract stage and the scale
  // preparation
  localparam int LANE_COPY = 0;
  localparam int EXTRACT_COPY = LANES;
  localparam int STALL_COPIES = LANES + 1;

  ctrl_t ctrl[1:LAST_STAGE];
  logic [LAST_STAGE:1] stage_valid;
  logic [31:0] scale_x;
  logic [31:0] bias_x;
  logic [STALL_COPIES-1:0] advance_copy;
  logic advance;
  logic extract_advance;

  assign extract_advance = advance_copy[EXTRACT_COPY];

  // Jobs under abort, as a packed table
  logic [NUM_QUEUES-1:0][JOB_SLOTS-1:0] abort_jobs;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_jobs[q] = abort.jobs[q];
    end
  end

  function automatic logic job_aborted(logic [QUEUE_W-1:0] qid, logic [JSLOT_W-1:0] job);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (qid == QUEUE_W'(q)) begin
        hit = abort_jobs[q][job];
      end
    end
    return hit;
  endfunction

  // Input register, so that the due logic and the realignment start from
  // flops and beat.ready does not depend on beat.info

  logic in_full;
  meta_t in_meta;
  logic [BEATS_W-1:0] in_index;
  logic [GATHER_DATA_W-1:0] in_data;
  logic consume;
  logic ports_live;

  // Gate the ports with a registered copy of rst_n. The reset buffer tree
  // then stays off the port paths, and the extra cycle is harmless because
  // every unit resets on the same edge.
  always_ff @(posedge clk) begin
    ports_live <= rst_n;
  end

  // Skid entry in front of the input register. beat.ready is the empty
  // spare flop alone, so neither the due logic nor abort.jobs reaches the
  // port. A beat of an aborted job is taken like any other and dropped from
  // the input register.
  logic spare_full;
  meta_t spare_meta;
  logic [BEATS_W-1:0] spare_index;
  logic [GATHER_DATA_W-1:0] spare_data;
  logic take;
  logic in_free;
  logic in_load;
  meta_t load_meta;
  logic [BEATS_W-1:0] load_index;
  logic [GATHER_DATA_W-1:0] load_data;

  assign beat.ready = ports_live && !spare_full;
  assign take = beat.valid && beat.ready;
  assign in_free = !in_full || consume;
  assign in_load = in_free && (spare_full || take);
  assign load_meta = spare_full ? spare_meta : beat.info.meta;
  assign load_index = spare_full ? spare_index : beat.info.index;
  assign load_data = spare_full ? spare_data : beat.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_full <= 1'b0;
    end else if (spare_full) begin
      spare_full <= !in_free;
    end else begin
      spare_full <= take && !in_free;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !spare_full) begin
      spare_meta  <= beat.info.meta;
      spare_index <= beat.info.index;
      spare_data  <= beat.data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_full <= 1'b0;
    end else if (in_free) begin
      in_full <= spare_full || take;
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      in_meta  <= load_meta;
      in_index <= load_index;
    end
  end

  // Vectors that end in this beat

  meta_t meta;
  logic [2:0] vec_bytes_log;
  logic [1:0] elem_beat0;
  logic header_beat;
  logic last_beat;
  logic [BEATS_W-1:0] elem_beat;
  logic [BYTE_POS_W-1:0] beat_end;
  logic [VEC_COUNT_W-1:0] vec_count;
  logic [VEC_COUNT_W-1:0] next_vec_q;
  logic [VEC_COUNT_W-1:0] next_vec;
  logic holding_q;
  logic [BYTE_POS_W-1:0] vec_end;
  logic [BYTE_POS_W-1:0] vec_after_end;
  logic due;
  logic more_due;
  logic beat_aborted;
  logic emit;

  assign meta = in_meta;
  assign last_beat = in_index == meta.beats - BEATS_W'(1);

  // Vector size in bytes is 128, 64 or 32
  always_comb begin
    unique case (meta.fmt)
      ELEM_FP32: vec_bytes_log = 3'd7;
      ELEM_BF16, ELEM_FP16: vec_bytes_log = 3'd6;
      default: vec_bytes_log = 3'd5;
    endcase
  end

  // INT8 elements follow the header, in the same beat or a later one
  always_comb begin
    elem_beat0 = 2'd0;
    if (meta.fmt == ELEM_INT8) begin
      if (meta.hdr_beats != 2'd0) begin
        elem_beat0 = meta.hdr_beats;
      end else if (meta.hdr_off >= 6'(HDR_LATE_OFF)) begin
        elem_beat0 = 2'd1;
      end
    end
  end

  assign header_beat = in_index < BEATS_W'(elem_beat0);
  assign elem_beat = in_index - BEATS_W'(elem_beat0);
  assign beat_end = BYTE_POS_W'(elem_beat + BEATS_W'(1)) << 6;
  assign vec_count = VEC_COUNT_W'((meta.elems + SLICE_ELEMS_W'(LANES - 1)) >> 5);

  // A new request restarts the vector count even if an earlier one
  // lost beats to a gather error
  assign next_vec = (!holding_q && in_index == '0) ? '0 : next_vec_q;

  assign vec_end = BYTE_POS_W'(meta.elem_off) + (BYTE_POS_W'(next_vec + 1'b1) << vec_bytes_log);
  assign vec_after_end = BYTE_POS_W'(meta.elem_off) +
      (BYTE_POS_W'(next_vec + 2'd2) << vec_bytes_log);
  assign due = !header_beat && next_vec < vec_count && (last_beat || vec_end <= beat_end);
  assign more_due = next_vec + 1'b1 < vec_count && (last_beat || vec_after_end <= beat_end);

  assign beat_aborted = job_aborted(meta.qid, meta.job);
  assign emit = in_full && !beat_aborted && due && advance;
  assign consume = in_full && (beat_aborted || !due || (advance && !more_due));

  // Request progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_vec_q <= '0;
      holding_q  <= 1'b0;
    end else if (consume) begin
      next_vec_q <= last_beat ? '0 : next_vec + VEC_COUNT_W'(emit);
      holding_q  <= 1'b0;
    end else if (emit) begin
      next_vec_q <= next_vec + 1'b1;
      holding_q  <= 1'b1;
    end
  end

  // Realign over three beats

  logic [WORD_SHIFT_W-1:0] start_word;
  logic [LANES*WORD_BITS-1:0] raw_x;
  logic [SLICE_ELEMS_W-1:0] lanes_left;
  logic [LANE_COUNT_W-1:0] lane_count;

  // The window starts two beats before this one
  assign start_word = WORD_SHIFT_W'(meta.elem_off >> 2) +
      (WORD_SHIFT_W'(next_vec) << (vec_bytes_log - 3'd2)) -
      (WORD_SHIFT_W'(elem_beat) << 4) + WORD_SHIFT_W'(2 * BEAT_WORDS);

  // Realignment slices, one byte of every word each. The shift moves whole
  // words, so the bytes of a word never mix and each slice holds its own part
  // of the input register, the two older beats and the extract register.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [BEAT_WORDS*SLICE_BITS-1:0] beat_bits;
    logic [BEAT_WORDS*SLICE_BITS-1:0] in_bits;
    logic [LANES*SLICE_BITS-1:0] raw_bits;

    for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_word
      assign beat_bits[word*SLICE_BITS+:SLICE_BITS] =
          load_data[word*WORD_BITS+slice*SLICE_BITS+:SLICE_BITS];
      assign in_data[word*WORD_BITS+slice*SLICE_BITS+:SLICE_BITS] =
          in_bits[word*SLICE_BITS+:SLICE_BITS];
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign raw_x[lane*WORD_BITS+slice*SLICE_BITS+:SLICE_BITS] =
          raw_bits[lane*SLICE_BITS+:SLICE_BITS];
    end

    hgm_realign #(
        .BEAT_WORDS  (BEAT_WORDS),
        .LANES       (LANES),
        .SLICE_BITS  (SLICE_BITS),
        .WORD_SHIFT_W(WORD_SHIFT_W)
    ) u_realign (
        .clk       (clk),
        .load      (in_load),
        .shift     (consume),
        .extract   (extract_advance),
        .start_word(start_word),
        .beat_data (beat_bits),
        .in_data   (in_bits),
        .raw_x     (raw_bits)
    );
  end

  assign lanes_left = meta.elems - (SLICE_ELEMS_W'(next_vec) << 5);
  assign lane_count = (lanes_left >= SLICE_ELEMS_W'(LANES)) ? LANE_COUNT_W'(LANES) :
      LANE_COUNT_W'(lanes_left);

  // INT8 header

  logic [31:0] scale_q;
  logic [31:0] bias_q_hdr;
  logic [31:0] scale_now;
  logic [31:0] bias_now;
  logic [ 3:0] hdr_word;
  logic [ 3:0] bias_word;

  assign hdr_word  = meta.hdr_off[5:2];
  assign bias_word = hdr_word + 4'd1;

  always_comb begin
    scale_now = scale_q;
    bias_now  = bias_q_hdr;
    if (in_index == '0) begin
      scale_now = in_data[hdr_word*WORD_BITS+:WORD_BITS];
      if (meta.hdr_off != 6'(HDR_SPLIT_OFF)) begin
        bias_now = in_data[bias_word*WORD_BITS+:WORD_BITS];
      end
    end else if (in_index == BEATS_W'(1) && meta.hdr_off == 6'(HDR_SPLIT_OFF)) begin
      bias_now = in_data[WORD_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      scale_q <= scale_now;
      bias_q_hdr <= bias_now;
    end
  end

  // Extract stage

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl[EXTRACT_STAGE].valid <= 1'b0;
    end else if (advance) begin
      ctrl[EXTRACT_STAGE].valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ctrl[EXTRACT_STAGE].info.meta <= meta;
      ctrl[EXTRACT_STAGE].info.vec_index <= VEC_IN_SLICE_W'(next_vec);
      ctrl[EXTRACT_STAGE].info.last_vec <= next_vec + 1'b1 == vec_count;
      ctrl[EXTRACT_STAGE].lane_mask <= (lane_count == LANE_COUNT_W'(LANES)) ? '1 :
          (LANES'(1) << lane_count) - LANES'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (extract_advance) begin
      scale_x <= scale_now;
      bias_x  <= bias_now;
    end
  end

  // Widen 16-bit and pass FP32 elements

  logic pass;
  logic [LANES-1:0][31:0] element;

  assign pass = ctrl[EXTRACT_STAGE].info.meta.fmt != ELEM_INT8;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (ctrl[EXTRACT_STAGE].info.meta.fmt)
        ELEM_BF16: element[lane] = canonical_nan({raw_x[lane*16+:16], 16'd0});
        ELEM_FP16: element[lane] = widen_fp16(raw_x[lane*16+:16]);
        default:   element[lane] = canonical_nan(raw_x[lane*32+:32]);
      endcase
    end
  end

  always_comb begin
    for (int stage = 1; stage <= LAST_STAGE; stage++) begin
      stage_valid[stage] = ctrl[stage].valid;
    end
  end

  // Control follows the data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = EXTRACT_STAGE + 1; stage <= LAST_STAGE; stage++) begin
        ctrl[stage].valid <= 1'b0;
      end
    end else if (advance) begin
      for (int stage = EXTRACT_STAGE + 1; stage <= LAST_STAGE; stage++) begin
        ctrl[stage].valid <= ctrl[stage-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int stage = EXTRACT_STAGE + 1; stage <= LAST_STAGE; stage++) begin
        ctrl[stage].info <= ctrl[stage-1].info;
        ctrl[stage].lane_mask <= ctrl[stage-1].lane_mask;
      end
    end
  end

  // Dequant lanes, which every format passes at the same latency

  dq_scale_t scale_op;
  logic [hgm_dp_pkg::DQ_MANT_W+1:0] scale_triple;
  dq_addend_t addend_op;
  dq_norm_t norm_op;
  logic [LANES-1:0][31:0] lane_result;

  hgm_dequant_prep u_prep (
      .clk         (clk),
      .advance     (extract_advance),
      .scale       (scale_x),
      .bias        (bias_x),
      .scale_op    (scale_op),
      .scale_triple(scale_triple),
      .addend_op   (addend_op),
      .norm_op     (norm_op)
  );

  // The lane valid copies repeat ctrl valid and are compared by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hgm_dequant u_dequant (
        .clk         (clk),
        .rst_n       (rst_n),
        .advance     (advance_copy[LANE_COPY+lane]),
        .in_valid    (ctrl[EXTRACT_STAGE].valid),
        .pass        (pass),
        .pass_value  (element[lane]),
        .q           (raw_x[lane*8+:8]),
        .scale_op    (scale_op),
        .scale_triple(scale_triple),
        .addend_op   (addend_op),
        .norm_op     (norm_op),
        .out_valid   (lane_valid[lane]),
        .result      (lane_result[lane])
    );
  end

  // Output skid

  logic out_push;
  vec_t out_data;
  logic skid_valid;
  logic skid_spare_valid;
  logic [$bits(vec_t)+$bits(vec_info_t)-1:0] skid_data;
  vec_info_t skid_info;
  // Drain looks only at the queue and job of a spare entry
  /* verilator lint_off UNUSEDSIGNAL */
  vec_info_t skid_spare_info;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_data[lane] = ctrl[LAST_STAGE].lane_mask[lane] ? lane_result[lane] : '0;
    end
  end

  assign out_push = ctrl[LAST_STAGE].valid && !job_aborted(
      ctrl[LAST_STAGE].info.meta.qid, ctrl[LAST_STAGE].info.meta.job
  );

  // The whole pipeline advances only while the skid has its spare entry
  // free, so the stall is a register and not a path from vec.ready
  hgm_dp_skid #(
      .WIDTH       ($bits(vec_t) + $bits(vec_info_t)),
      .SPARE_VIEW_W($bits(vec_info_t)),
      .READY_COPIES(STALL_COPIES + 1)
  ) u_out_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_push && advance),
      .in_ready   ({advance_copy, advance}),
      .in_data    ({out_data, ctrl[LAST_STAGE].info}),
      .out_valid  (skid_valid),
      .out_ready  (vec.ready),
      .out_data   (skid_data),
      .spare_valid(skid_spare_valid),
      .spare_view (skid_spare_info)
  );

  assign skid_info = skid_data[$bits(vec_info_t)-1:0];
  assign vec.valid = ports_live && skid_valid;
  assign vec.data  = skid_data[$bits(vec_info_t)+:$bits(vec_t)];
  assign vec.info  = skid_info;

  // Drain report

  logic [NUM_QUEUES-1:0] holds_aborted;

  always_comb begin
    holds_aborted = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (beat.valid && beat.info.meta.qid == QUEUE_W'(q) &&
          abort_jobs[q][beat.info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      if (spare_full && spare_meta.qid == QUEUE_W'(q) && abort_jobs[q][spare_meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      if (in_full && meta.qid == QUEUE_W'(q) && abort_jobs[q][meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      for (int stage = 1; stage <= LAST_STAGE; stage++) begin
        if (ctrl[stage].valid && ctrl[stage].info.meta.qid == QUEUE_W'(q) &&
            abort_jobs[q][ctrl[stage].info.meta.job]) begin
          holds_aborted[q] = 1'b1;
        end
      end
      if (skid_valid && skid_info.meta.qid == QUEUE_W'(q) && abort_jobs[q][skid_info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
      if (skid_spare_valid && skid_spare_info.meta.qid == QUEUE_W'(q) &&
          abort_jobs[q][skid_spare_info.meta.job]) begin
        holds_aborted[q] = 1'b1;
      end
    end
  end

  // Register the report with no other lag, after reset reporting nothing held
  logic [NUM_QUEUES-1:0] drained_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q <= '1;
    end else begin
      drained_q <= ~holds_aborted;
    end
  end

  assign abort.drained[DRAIN_ALIGN] = drained_q;

endmodule
