// Offer register queue of one stream

module hgm_arb_offer
  import hgm_pkg::*;
#(
    parameter int DEPTH  = OFFER_DEPTH,
    parameter int COST_W = WRITE_BEATS_W
) (
    input logic clk,
    input logic rst_n,

    input logic   push,
    input offer_t push_offer,

    // Jobs of the queue under abort or reset, as registered by the arbiter
    input logic [JOB_SLOTS-1:0] kill,

    input logic pop,

    output logic                head_valid,
    output logic                head_dead,
    output offer_t              head_offer,
    output logic   [COST_W-1:0] head_cost,

    // Entries not yet killed, per job slot
    output logic [JOB_SLOTS-1:0] live_jobs,

    output logic overflow
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  offer_t entry[DEPTH];
  logic [COST_W-1:0] cost[DEPTH];
  logic [DEPTH-1:0] dead;
  logic [DEPTH-1:0] occupied;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic popped;

  // Charge of a request in beats, at least one
  function automatic logic [COST_W-1:0] charge(input logic empty,
                                               input logic [WRITE_BEATS_W-1:0] write_beats,
                                               input logic [BEATS_W-1:0] beats);
    logic [COST_W-1:0] result;
    result = empty ? COST_W'(write_beats) : COST_W'(beats);
    return (result == '0) ? COST_W'(1) : result;
  endfunction

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Entries stay in place and the pointers move, so a pop loads only the read pointer
  assign head_valid = occupied[read_ptr];
  assign head_offer = entry[read_ptr];
  assign head_cost = cost[read_ptr];
  assign head_dead = dead[read_ptr] || kill[entry[read_ptr].job];
  assign popped = pop && head_valid;
  assign overflow = push && occupied[write_ptr] && !(popped && write_ptr == read_ptr);

  always_comb begin
    live_jobs = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (occupied[i] && !dead[i]) begin
        live_jobs[entry[i].job] = 1'b1;
      end
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      occupied  <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && write_ptr == PTR_W'(i)) begin
          occupied[i] <= 1'b1;
        end else if (popped && read_ptr == PTR_W'(i)) begin
          occupied[i] <= 1'b0;
        end
      end
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (popped) begin
        read_ptr <= next_ptr(read_ptr);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && write_ptr == PTR_W'(i)) begin
        entry[i] <= push_offer;
        cost[i]  <= charge(push_offer.empty, push_offer.write_beats, push_offer.beats);
      end
    end
  end

  // Kill marks stay with an entry after the abort is released
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!rst_n) begin
        dead[i] <= 1'b0;
      end else if (push && write_ptr == PTR_W'(i)) begin
        dead[i] <= kill[push_offer.job];
      end else begin
        dead[i] <= dead[i] || kill[entry[i].job];
      end
    end
  end

endmodule
