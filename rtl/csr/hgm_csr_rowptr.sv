// Row-pointer reader

module hgm_csr_rowptr
  import hgm_pkg::*;
  import hgm_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job start, ahead of the walker
    input  logic               start,
    input  logic [JSLOT_W-1:0] start_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte bits below the word are zero by descriptor validation
    input  logic [ ADDR_W-1:0] start_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  ROW_W-1:0] start_rows,
    output logic               busy,

    // Job slots and aborts
    input logic [  WORD_W-1:0] slot_offset[JOB_SLOTS],
    input logic [   ROW_W-1:0] slot_rows  [JOB_SLOTS],
    input logic [JOB_SLOTS-1:0] drop_jobs,

    // Read requests
    output logic                   ar_req,
    output logic [BEAT_ADDR_W-1:0] ar_beat,
    output logic [    JSLOT_W-1:0] ar_job,
    input  logic                   ar_grant,

    // Landing beats
    input logic                  r_valid,
    input logic [MEM_DATA_W-1:0] r_data,
    input logic                  r_err,

    // Pointer words in order
    output logic               word_valid,
    output logic [       31:0] word,
    output logic [JSLOT_W-1:0] word_job,
    input  logic               word_take,

    // Last pointer of each job slot
    output logic [31:0] slot_end[JOB_SLOTS],

    output logic                 read_error,
    output logic [  JSLOT_W-1:0] error_job,
    output logic                 reads_outstanding,
    output logic [JOB_SLOTS-1:0] holds_jobs
);

  localparam int LEVEL_W = $clog2(ROWPTR_BEATS + 1);
  localparam int INDEX_W = $clog2(ROWPTR_BEATS);

  typedef enum logic [1:0] {
    END_NONE,
    END_LOW,
    END_HIGH,
    END_ISSUE
  } end_step_e;

  typedef struct packed {
    logic [JSLOT_W-1:0] job;
    logic first;
    logic [MEM_DATA_W-1:0] data;
  } beat_t;

  // Issue side
  logic issuing;
  logic [JSLOT_W-1:0] issue_job;
  logic issue_first;
  logic [BEAT_ADDR_W-1:0] next_beat;
  logic [ROW_W-1:0] beats_left;
  logic issue;
  logic [JOB_SLOTS-1:0] failed;
  end_step_e end_step;
  logic [32:0] end_low;
  logic [BEAT_ADDR_W-1:0] end_beat;
  logic issue_end_only;
  logic issue_has_end;

  // Reads in flight, in issue order
  logic [JSLOT_W-1:0] flight_job[ROWPTR_BEATS];
  logic [ROWPTR_BEATS-1:0] flight_first;
  logic [ROWPTR_BEATS-1:0] flight_end_only;
  logic [ROWPTR_BEATS-1:0] flight_has_end;
  logic [INDEX_W-1:0] flight_head;
  logic [INDEX_W-1:0] flight_tail;
  logic [LEVEL_W-1:0] outstanding;
  logic [JSLOT_W-1:0] land_job;
  logic land_keep;
  logic land_end_only;
  logic [WORD_W-1:0] end_index;

  // Landed beats
  beat_t buffer_in;
  beat_t front;
  logic front_valid;
  logic buffer_pop;
  logic [LEVEL_W-1:0] buffered;
  logic [JOB_SLOTS-1:0] buffer_holds;
  logic [JSLOT_W-1:0] front_job;

  // Read side
  logic reading;
  logic [JSLOT_W-1:0] read_job;
  logic [WORD_W-1:0] word_index;
  logic [ROW_W-1:0] words_left;
  logic consume;
  logic last_word;

  assign busy = issuing;
  assign ar_req = issuing && !drop_jobs[issue_job] && !failed[issue_job]
      && (end_step == END_NONE || end_step == END_ISSUE)
      && (outstanding + buffered < LEVEL_W'(ROWPTR_BEATS));
  assign ar_beat = (end_step == END_ISSUE) ? end_beat : next_beat;
  assign ar_job = issue_job;
  assign issue = ar_req && ar_grant;
  assign reads_outstanding = (outstanding != '0);

  // Landing beats of dropped or failed jobs are thrown away
  assign land_job = flight_job[flight_head];
  assign land_keep = r_valid && !r_err && !drop_jobs[land_job] && !failed[land_job];
  assign read_error = r_valid && r_err && !drop_jobs[land_job] && !failed[land_job];
  assign error_job = land_job;

  // Issue the beats of one job after another. A job of several beats reads its
  // last beat once ahead of the others, so the walker knows where the column
  // array ends before it stages the first chunk.
  assign issue_end_only = (end_step == END_ISSUE);
  assign issue_has_end = issue_end_only || beats_left == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing  <= 1'b0;
      end_step <= END_NONE;
      failed   <= '0;
    end else begin
      if (start) begin
        logic [ROW_W-1:0] start_beats;
        start_beats = ROW_W'((33'(start_rows) + 33'(start_addr[4:2])) >> 3);
        issuing <= 1'b1;
        issue_job <= start_job;
        issue_first <= 1'b1;
        next_beat <= start_addr[ADDR_W-1:5];
        beats_left <= start_beats;
        end_step <= (start_beats != '0) ? END_LOW : END_NONE;
      end else if (issuing && drop_jobs[issue_job]) begin
        issuing  <= 1'b0;
        end_step <= END_NONE;
      end else if (end_step == END_LOW) begin
        end_low  <= {1'b0, next_beat[31:0]} + {1'b0, beats_left};
        end_step <= END_HIGH;
      end else if (end_step == END_HIGH) begin
        end_beat <= {next_beat[BEAT_ADDR_W-1:32] + (BEAT_ADDR_W - 32)'(end_low[32]), end_low[31:0]};
        end_step <= END_ISSUE;
      end else if (issue && issue_end_only) begin
        end_step <= END_NONE;
      end else if (issue) begin
        issue_first <= 1'b0;
        next_beat <= next_beat + 1'b1;
        beats_left <= beats_left - 1'b1;
        issuing <= (beats_left != '0);
      end

      // A read error stops the job until it is aborted
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (drop_jobs[j] || (start && start_job == JSLOT_W'(j))) begin
          failed[j] <= 1'b0;
        end else if (read_error && land_job == JSLOT_W'(j)) begin
          failed[j] <= 1'b1;
        end
      end
    end
  end

  // Track reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_head <= '0;
      flight_tail <= '0;
      outstanding <= '0;
    end else begin
      if (issue) begin
        flight_tail <= flight_tail + 1'b1;
      end
      if (r_valid) begin
        flight_head <= flight_head + 1'b1;
      end
      outstanding <= outstanding + LEVEL_W'(issue) - LEVEL_W'(r_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      flight_job[flight_tail] <= issue_job;
      flight_first[flight_tail] <= issue_first && !issue_end_only;
      flight_end_only[flight_tail] <= issue_end_only;
      flight_has_end[flight_tail] <= issue_has_end;
    end
  end

  // Keep the last pointer of the job
  assign land_end_only = flight_end_only[flight_head];
  assign end_index = slot_offset[land_job] + WORD_W'(slot_rows[land_job]);

  always_ff @(posedge clk) begin
    if (land_keep && flight_has_end[flight_head]) begin
      slot_end[land_job] <= r_data[32*end_index+:32];
    end
  end

  // Store landed beats
  assign buffer_in = '{job: land_job, first: flight_first[flight_head], data: r_data};
  assign front_job = front.job;

  hgm_csr_fifo #(
      .WIDTH       ($bits(beat_t)),
      .DEPTH       (ROWPTR_BEATS),
      .JOBS        (JOB_SLOTS),
      .PUSH_IN_DROP(1'b1)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (land_keep && !land_end_only),
      .push_data(buffer_in),
      .push_job (land_job),
      .pop      (buffer_pop),
      .drop_jobs(drop_jobs),
      .out_valid(front_valid),
      .out_data (front),
      /* verilator lint_off PINCONNECTEMPTY */
      // Landing space is reserved at issue
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .level    (buffered),
      .holds_job(buffer_holds)
  );

  assign holds_jobs = buffer_holds | (issuing ? (JOB_SLOTS'(1) << issue_job) : '0);

  // Hand out words, releasing each beat after its last used word
  assign word_valid = reading && front_valid && front_job == read_job && !drop_jobs[read_job];
  assign word = front.data[32*word_index+:32];
  assign word_job = read_job;
  assign consume = word_valid && word_take;
  assign last_word = (words_left == '0);
  assign buffer_pop = consume && (last_word || word_index == WORD_W'(CHUNK_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
    end else if (reading && drop_jobs[read_job]) begin
      reading <= 1'b0;
    end else if (!reading) begin
      reading <= front_valid && front.first && !drop_jobs[front_job];
    end else if (consume && last_word) begin
      reading <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!reading) begin
      read_job   <= front_job;
      word_index <= slot_offset[front_job];
      words_left <= slot_rows[front_job];
    end else if (consume) begin
      word_index <= word_index + 1'b1;
      words_left <= words_left - 1'b1;
    end
  end

endmodule
