// Offer register queue of one stream

module hgm_arb_offer
  import hgm_pkg::*;
#(
    parameter int DEPTH = OFFER_DEPTH + 1
) (
    input logic clk,
    input logic rst_n,

    input logic   push,
    input offer_t push_offer,

    // Jobs of the queue under abort or reset, as registered by the arbiter
    input logic [JOB_SLOTS-1:0] kill,

    input logic pop,

    output logic   head_valid,
    output logic   head_dead,
    output offer_t head_offer,

    // Entries not yet killed, per job slot
    output logic [JOB_SLOTS-1:0] live_jobs,

    output logic overflow
);

  // Entry 0 is always the oldest, so arbitration reads flops without a select
  offer_t entry[DEPTH];
  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0] marked;
  logic [DEPTH-1:0] dead;
  logic popped;

  assign popped = pop && valid[0];
  assign head_valid = valid[0];
  assign head_dead = dead[0];
  assign head_offer = entry[0];
  assign overflow = push && valid[DEPTH-1] && !popped;

  // Kill marks
  always_comb begin
    live_jobs = '0;
    for (int i = 0; i < DEPTH; i++) begin
      dead[i] = marked[i] || kill[entry[i].job];
      if (valid[i] && !marked[i]) begin
        live_jobs[entry[i].job] = 1'b1;
      end
    end
  end

  // Shift on a pop, and place a push behind the entries that stay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid  <= '0;
      marked <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        logic keep;
        logic next_valid;
        keep = popped ? (i + 1 < DEPTH && valid[(i+1)%DEPTH]) : valid[i];
        next_valid = i > 0 ? valid[i-1] : 1'b1;
        if (keep) begin
          valid[i]  <= 1'b1;
          marked[i] <= popped ? dead[(i+1)%DEPTH] : dead[i];
        end else begin
          valid[i]  <= push && (popped ? valid[i] : next_valid);
          marked[i] <= kill[push_offer.job];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      logic keep;
      logic next_valid;
      keep = popped ? (i + 1 < DEPTH && valid[(i+1)%DEPTH]) : valid[i];
      next_valid = i > 0 ? valid[i-1] : 1'b1;
      if (keep) begin
        if (popped) begin
          entry[i] <= entry[(i+1)%DEPTH];
        end
      end else if (push && (popped ? valid[i] : next_valid)) begin
        entry[i] <= push_offer;
      end
    end
  end

endmodule
