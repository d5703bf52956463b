// Offer register pair of one stream

module hgm_arb_offer
  import hgm_pkg::*;
(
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

  // The head is always the older entry, so arbitration reads flops without a select
  offer_t tail_offer;
  logic   tail_valid;
  logic   head_marked;
  logic   tail_marked;
  logic   popped;
  logic   head_load;

  assign popped = pop && head_valid;
  assign head_dead = head_marked || kill[head_offer.job];
  assign overflow = push && head_valid && tail_valid && !popped;

  // Route a push to the head when the head is free after this cycle
  assign head_load = popped || !head_valid;

  always_comb begin
    live_jobs = '0;
    if (head_valid && !head_marked) begin
      live_jobs[head_offer.job] = 1'b1;
    end
    if (tail_valid && !tail_marked) begin
      live_jobs[tail_offer.job] = 1'b1;
    end
  end

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      tail_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= tail_valid || push;
      tail_valid <= tail_valid && push;
    end else begin
      tail_valid <= tail_valid || push;
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_offer <= tail_valid ? tail_offer : push_offer;
    end
    if (push) begin
      tail_offer <= push_offer;
    end
  end

  // Kill marks stay with an entry after the abort is released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_marked <= 1'b0;
      tail_marked <= 1'b0;
    end else begin
      if (head_load) begin
        head_marked <= tail_valid ? tail_marked || kill[tail_offer.job] : kill[push_offer.job];
      end else begin
        head_marked <= head_dead;
      end
      tail_marked <= push ? kill[push_offer.job] : tail_marked || kill[tail_offer.job];
    end
  end

endmodule
