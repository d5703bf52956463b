// Row-pointer reader

module hgm_csr_rowptr
  import hgm_pkg::*;
  import hgm_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job start and stop
    input logic              start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte bits below the word are zero by descriptor validation
    input logic [ADDR_W-1:0] start_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ ROW_W-1:0] start_rows,
    input logic              stop,

    // Read requests
    output logic                   ar_req,
    output logic [BEAT_ADDR_W-1:0] ar_beat,
    input  logic                   ar_grant,

    // Landing beats
    input logic                  r_valid,
    input logic [MEM_DATA_W-1:0] r_data,
    input logic                  r_err,

    // Pointer words in order
    output logic        word_valid,
    output logic [31:0] word,
    input  logic        word_take,

    output logic read_error,
    output logic reads_outstanding
);

  localparam int BUFFER_COUNT_W = $clog2(ROWPTR_BEATS + 1);
  localparam int SLOT_BITS = $clog2(ROWPTR_BEATS);

  logic active;
  logic all_issued;
  logic [BEAT_ADDR_W-1:0] next_beat;
  logic [ROW_W-1:0] beats_left;
  logic [ROW_W-1:0] words_left;
  logic words_done;
  logic [WORD_W-1:0] word_index;
  logic [MEM_DATA_W-1:0] buffer[ROWPTR_BEATS];
  logic [ROWPTR_BEATS-1:0] buffer_full;
  logic [SLOT_BITS-1:0] read_slot;
  logic [SLOT_BITS-1:0] write_slot;
  logic [BUFFER_COUNT_W-1:0] outstanding;
  logic [BUFFER_COUNT_W-1:0] to_drop;
  logic [BUFFER_COUNT_W-1:0] buffered;
  logic landing;
  logic dropping;
  logic issue;
  logic consume;
  logic last_word;
  logic [BUFFER_COUNT_W-1:0] outstanding_next;

  // Count buffered beats
  always_comb begin
    buffered = '0;
    for (int i = 0; i < ROWPTR_BEATS; i++) begin
      buffered = buffered + BUFFER_COUNT_W'(buffer_full[i]);
    end
  end

  assign ar_req = active && !all_issued && !stop
      && (outstanding + buffered < BUFFER_COUNT_W'(ROWPTR_BEATS));
  assign ar_beat = next_beat;
  assign issue = ar_req && ar_grant;

  assign dropping = r_valid && (to_drop != '0);
  assign landing = r_valid && (to_drop == '0);
  assign read_error = landing && r_err && active;
  assign reads_outstanding = (outstanding != '0);

  assign word_valid = active && !words_done && buffer_full[read_slot];
  assign word = buffer[read_slot][32*word_index+:32];
  assign consume = word_valid && word_take;
  assign last_word = (words_left == '0);
  assign outstanding_next = outstanding + BUFFER_COUNT_W'(issue) - BUFFER_COUNT_W'(r_valid);

  // Store landing beats
  always_ff @(posedge clk) begin
    if (landing) begin
      buffer[write_slot] <= r_data;
    end
  end

  // Walk the pointer array
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      all_issued <= 1'b0;
      next_beat <= '0;
      beats_left <= '0;
      words_left <= '0;
      words_done <= 1'b0;
      word_index <= '0;
      buffer_full <= '0;
      read_slot <= '0;
      write_slot <= '0;
      outstanding <= '0;
      to_drop <= '0;
    end else begin
      outstanding <= outstanding_next;

      // Drop beats of a stopped job as they return
      if (dropping) begin
        to_drop <= to_drop - 1'b1;
      end

      if (stop) begin
        active <= 1'b0;
        buffer_full <= '0;
        read_slot <= '0;
        write_slot <= '0;
        to_drop <= outstanding_next;
      end else if (start) begin
        active <= 1'b1;
        all_issued <= 1'b0;
        next_beat <= start_addr[ADDR_W-1:5];
        beats_left <= ROW_W'((33'(start_rows) + 33'(start_addr[4:2])) >> 3);
        words_left <= start_rows;
        words_done <= 1'b0;
        word_index <= start_addr[4:2];
        buffer_full <= '0;
        read_slot <= '0;
        write_slot <= '0;
      end else begin
        // Issue the next beat
        if (issue) begin
          next_beat  <= next_beat + 1'b1;
          beats_left <= beats_left - 1'b1;
          all_issued <= (beats_left == '0);
        end

        // Land a beat
        if (landing) begin
          buffer_full[write_slot] <= 1'b1;
          write_slot <= write_slot + 1'b1;
        end

        // Hand out a word, releasing the beat after its last used word
        if (consume) begin
          word_index <= word_index + 1'b1;
          words_left <= words_left - 1'b1;
          words_done <= last_word;
          if (last_word || word_index == WORD_W'(CHUNK_WORDS - 1)) begin
            buffer_full[read_slot] <= 1'b0;
            read_slot <= read_slot + 1'b1;
          end
        end

        // Go idle once the last word has been taken
        if (words_done) begin
          active <= 1'b0;
        end
      end
    end
  end

endmodule
