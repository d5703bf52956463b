// Write beat builder

module hgm_out_beats
  import hgm_pkg::*;
  import hgm_out_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    order_valid,
    output logic                    order_ready,
    input  order_t                  order,
    input  logic                    word_valid,
    output logic                    word_ready,
    input  logic   [MEM_DATA_W-1:0] word,
    input  logic   [MEM_DATA_W-1:0] record_data,
    input  logic   [MEM_STRB_W-1:0] record_strb,
    output logic                    record_sent,
    output logic                    w_valid,
    input  logic                    w_ready,
    output logic   [MEM_DATA_W-1:0] w_data,
    output logic   [MEM_STRB_W-1:0] w_strb,
    output logic                    w_last
);

  localparam logic [MEM_STRB_W-1:0] ALL_BYTES = '1;

  order_t                         current;
  logic                           current_valid;
  logic   [WRITE_BEATS_OUT_W-1:0] beat;
  logic   [       MEM_DATA_W-1:0] previous;
  logic                           need_word;
  logic                           emit;
  logic                           final_beat;
  logic   [     2*MEM_DATA_W-1:0] joined;
  logic   [       MEM_DATA_W-1:0] rotated;
  logic   [       MEM_STRB_W-1:0] first_mask;
  logic   [       MEM_STRB_W-1:0] last_mask;
  logic   [       MEM_STRB_W-1:0] strobes;

  assign need_word = !current.record && (WORDS_W'(beat) < current.words);
  assign emit = current_valid && (!w_valid || w_ready) && (!need_word || word_valid);
  assign final_beat = (beat == current.beats - 1'b1);
  assign word_ready = emit && need_word;
  assign order_ready = !current_valid || (emit && final_beat);
  assign record_sent = emit && current.record;

  // Shift the element stream to the start offset of the slice
  assign joined = {need_word ? word : '0, previous};
  assign rotated = joined[32*(8-int'(current.rotate))+:MEM_DATA_W];

  // Byte strobes of the partial first and last beats
  assign first_mask = ALL_BYTES << current.start_offset;
  assign last_mask = (current.end_offset == '0) ? ALL_BYTES : ~(ALL_BYTES << current.end_offset);
  assign strobes = ((beat == '0) ? first_mask : ALL_BYTES) & (final_beat ? last_mask : ALL_BYTES);

  // Current order entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      beat <= '0;
    end else begin
      if (order_ready) begin
        current_valid <= order_valid;
        beat <= '0;
      end else if (emit) begin
        beat <= beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_ready && order_valid) begin
      current <= order;
    end
    if (word_ready) begin
      previous <= word;
    end
  end

  // W output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (emit) begin
      w_valid <= 1'b1;
    end else if (w_ready) begin
      w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      w_data <= current.record ? record_data : rotated;
      w_strb <= current.record ? record_strb : strobes;
      w_last <= final_beat || (beat == current.first_last);
    end
  end

endmodule
