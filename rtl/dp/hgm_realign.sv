// Realignment slice of the aligner

module hgm_realign #(
    parameter int BEAT_WORDS = 16,
    parameter int LANES = 32,
    parameter int SLICE_BITS = 8,
    parameter int WORD_SHIFT_W = 6
) (
    input  logic                             clk,
    input  logic                             load,
    input  logic                             shift,
    input  logic                             extract,
    input  logic [         WORD_SHIFT_W-1:0] start_word,
    input  logic [BEAT_WORDS*SLICE_BITS-1:0] beat_data,
    output logic [BEAT_WORDS*SLICE_BITS-1:0] in_data,
    output logic [     LANES*SLICE_BITS-1:0] raw_x
);

  localparam int BEAT_BITS = BEAT_WORDS * SLICE_BITS;
  localparam int WINDOW_BEATS = 3;
  localparam int BIT_SHIFT_W = $clog2(SLICE_BITS);

  logic [BEAT_BITS-1:0] prev_beat_q;
  logic [BEAT_BITS-1:0] older_beat_q;
  logic [WINDOW_BEATS*BEAT_BITS-1:0] window;
  logic [LANES*SLICE_BITS-1:0] extracted;

  // Input register
  always_ff @(posedge clk) begin
    if (load) begin
      in_data <= beat_data;
    end
  end

  // Two older beats of the request
  always_ff @(posedge clk) begin
    if (shift) begin
      prev_beat_q  <= in_data;
      older_beat_q <= prev_beat_q;
    end
  end

  // Word shift of this slice's bits
  assign window = {in_data, prev_beat_q, older_beat_q};
  assign extracted = (LANES * SLICE_BITS)'(window >> {start_word, BIT_SHIFT_W'(0)});

  always_ff @(posedge clk) begin
    if (extract) begin
      raw_x <= extracted;
    end
  end

endmodule
