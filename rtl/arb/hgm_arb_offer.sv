// Offer register queue of one stream

module hgm_arb_offer
  import hgm_pkg::*;
#(
    parameter int DEPTH  = OFFER_DEPTH,
    parameter int COST_W = WRITE_BEATS_W
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input req_t push_req,

    // Jobs of the queue under abort or reset, as registered by the arbiter
    input logic [JOB_SLOTS-1:0] kill,

    input logic pop,

    output logic              head_valid,
    output logic              head_dead,
    output req_t              head_req,
    output logic [COST_W-1:0] head_cost,

    // Entries not yet killed, per job slot
    output logic [JOB_SLOTS-1:0] live_jobs,

    output logic overflow
);

  localparam int FILL_W = $clog2(DEPTH + 1);

  req_t entry[DEPTH];
  logic [COST_W-1:0] cost[DEPTH];
  logic [DEPTH-1:0] dead;
  logic [FILL_W-1:0] count;

  // Charge of a request in beats, at least one
  function automatic logic [COST_W-1:0] charge(input logic empty,
                                               input logic [WRITE_BEATS_W-1:0] write_beats,
                                               input logic [BEATS_W-1:0] beats);
    logic [COST_W-1:0] result;
    result = empty ? COST_W'(write_beats) : COST_W'(beats);
    return (result == '0) ? COST_W'(1) : result;
  endfunction

  assign head_valid = count != '0;
  assign head_req   = entry[0];
  assign head_cost  = cost[0];
  assign head_dead  = dead[0] || kill[entry[0].job];
  assign overflow   = push && !pop && count == FILL_W'(DEPTH);

  always_comb begin
    live_jobs = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (FILL_W'(i) < count && !dead[i]) begin
        live_jobs[entry[i].job] = 1'b1;
      end
    end
  end

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + FILL_W'(push) - FILL_W'(pop && head_valid);
    end
  end

  // Shift on pop, write behind the last entry kept
  always_ff @(posedge clk) begin
    logic [FILL_W-1:0] kept;
    kept = count - FILL_W'(pop && head_valid);
    for (int i = 0; i < DEPTH; i++) begin
      logic shift;
      shift = pop && i + 1 < DEPTH;
      if (push && FILL_W'(i) == kept) begin
        entry[i] <= push_req;
        cost[i]  <= charge(push_req.empty, push_req.write_beats, push_req.beats);
      end else if (shift) begin
        entry[i] <= entry[(i+1)%DEPTH];
        cost[i]  <= cost[(i+1)%DEPTH];
      end
    end
  end

  // Kill marks stay with an entry after the abort is released
  always_ff @(posedge clk) begin
    logic [FILL_W-1:0] kept;
    kept = count - FILL_W'(pop && head_valid);
    for (int i = 0; i < DEPTH; i++) begin
      logic shift;
      shift = pop && i + 1 < DEPTH;
      if (!rst_n) begin
        dead[i] <= 1'b0;
      end else if (push && FILL_W'(i) == kept) begin
        dead[i] <= kill[push_req.job];
      end else if (shift) begin
        dead[i] <= dead[(i+1)%DEPTH] || kill[entry[(i+1)%DEPTH].job];
      end else begin
        dead[i] <= dead[i] || kill[entry[i].job];
      end
    end
  end

endmodule
