// Accumulator block allocator

module hgm_arb_acc_alloc
  import hgm_pkg::*;
#(
    parameter int NUM_QUEUES = 16,
    parameter int ACC_VECTORS = 256,
    localparam int QUEUE_BITS = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int ACC_BITS = $clog2(ACC_VECTORS),
    localparam int SHARED_VECTORS = ACC_VECTORS - NUM_QUEUES * ACC_RESERVED_PER_QUEUE,
    localparam int SWEEP_W = ACC_BITS + 1
) (
    input logic clk,
    input logic rst_n,

    // Own reservation of every queue, per class
    output logic [ACC_CLASSES-1:0] own_fit [NUM_QUEUES],
    output logic [   ACC_BITS-1:0] own_base[NUM_QUEUES][ACC_CLASSES],

    // Shared candidates, one per class
    output logic [ACC_CLASSES-1:0] cand_ok,
    output logic [ACC_CLASSES-1:0] cand_pending,
    output logic [   ACC_BITS-1:0] cand_base   [ACC_CLASSES],

    // Block taken by a grant
    input logic                   take_valid,
    input logic [   ACC_BITS-1:0] take_base,
    input logic [ACC_CLASS_W-1:0] take_class,
    input logic [ QUEUE_BITS-1:0] take_queue,
    input logic [    JSLOT_W-1:0] take_job,

    // Region claimed by the first waiter, kept out of the candidates
    input  logic [SHARED_VECTORS-1:0] claim_mask,
    input  logic                      claim_starting,
    output logic [SHARED_VECTORS-1:0] shared_used,

    // Block returned by the output writer
    input logic                   free_valid,
    input logic [   ACC_BITS-1:0] free_base,
    input logic [ACC_CLASS_W-1:0] free_class,

    // Sweep of the blocks of aborted jobs
    input  logic [NUM_QUEUES-1:0] sweep_start,
    input  logic [ JOB_SLOTS-1:0] sweep_jobs [NUM_QUEUES],
    output logic [ JOB_SLOTS-1:0] sweep_busy [NUM_QUEUES],

    // Vectors handed back, for the per-queue counts
    output logic                   freed_valid,
    output logic [   ACC_BITS-1:0] freed_base,
    output logic [ QUEUE_BITS-1:0] freed_queue,
    output logic [ACC_CLASS_W-1:0] freed_class,
    output logic                   swept_valid,
    output logic [   ACC_BITS-1:0] swept_base,
    output logic [ QUEUE_BITS-1:0] swept_queue,
    output logic [ACC_CLASS_W-1:0] swept_class
);

  localparam int SMALL_CLASSES = 2;
  localparam int OWNER_W = QUEUE_BITS + JSLOT_W + ACC_CLASS_W;

  logic [ACC_VECTORS-1:0] free_map;
  logic [ACC_VECTORS-1:0] free_now;

  // Owner of every allocated block, at its base vector. Writer returns read the queue from
  // one RAM and the sweep reads the whole owner from another.
  logic [ACC_VECTORS-1:0] owner_valid;
  logic [OWNER_W-1:0] owner_write;
  logic [QUEUE_BITS-1:0] writer_owner;
  logic [OWNER_W-1:0] sweep_owner;

  logic taken_valid;
  logic [ACC_BITS-1:0] taken_base;
  logic [ACC_CLASS_W-1:0] taken_class;
  logic [QUEUE_BITS-1:0] taken_queue;
  logic [JSLOT_W-1:0] taken_job;

  logic writer_valid;
  logic [ACC_BITS-1:0] writer_base;
  logic [ACC_CLASS_W-1:0] writer_class;

  logic [ACC_BITS-1:0] sweep_pointer;
  logic [SWEEP_W-1:0] sweep_left[NUM_QUEUES];
  logic [JOB_SLOTS-1:0] sweep_mask[NUM_QUEUES];
  logic sweep_active;
  logic sweep_hit;
  logic sweep_read_valid;
  logic [ACC_BITS-1:0] sweep_read_base;
  logic [JOB_SLOTS-1:0] sweep_read_busy[NUM_QUEUES];
  logic [JSLOT_W-1:0] swept_job;

  logic [ACC_CLASSES-1:0] search_found;
  logic [ACC_BITS-1:0] search_base[ACC_CLASSES];
  logic [ACC_CLASSES-1:0] cand_valid;
  logic [ACC_CLASSES-1:0] cand_discarded;

  initial begin
    if (SHARED_VECTORS < ACC_RESERVED_PER_QUEUE || (ACC_VECTORS & (ACC_VECTORS - 1)) != 0) begin
      $error(
          "ACC_VECTORS must be a power of two with room for the reservations and one shared block");
    end
  end

  // Aligned blocks overlap when they agree above the larger size
  function automatic logic overlaps(
      input logic [ACC_BITS-1:0] base_a, input logic [ACC_CLASS_W-1:0] class_a,
      input logic [ACC_BITS-1:0] base_b, input logic [ACC_CLASS_W-1:0] class_b);
    logic [ACC_CLASS_W-1:0] larger;
    logic [ACC_BITS-1:0] mask;
    larger = (class_a > class_b) ? class_a : class_b;
    mask   = ~((ACC_BITS'(1) << larger) - 1'b1);
    return ((base_a ^ base_b) & mask) == '0;
  endfunction

  function automatic logic covers(input logic [ACC_BITS-1:0] vector,
                                  input logic [ACC_BITS-1:0] base,
                                  input logic [ACC_CLASS_W-1:0] acc_class);
    return overlaps(vector, '0, base, acc_class);
  endfunction

  // Free map with the block granted in the cycle before taken out
  always_comb begin
    for (int v = 0; v < ACC_VECTORS; v++) begin
      free_now[v] = free_map[v] && !(taken_valid && covers(ACC_BITS'(v), taken_base, taken_class));
    end
  end

  // Best fit inside each queue's own eight vectors, for every class
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [ACC_RESERVED_PER_QUEUE-1:0] bits;
      bits = free_now[SHARED_VECTORS+q*ACC_RESERVED_PER_QUEUE+:ACC_RESERVED_PER_QUEUE];
      for (int c = 0; c < ACC_CLASSES; c++) begin
        logic fit;
        int   best;
        int   size;
        size = 1 << c;
        fit  = 1'b0;
        best = 0;
        for (int i = 0; i < (ACC_RESERVED_PER_QUEUE >> c); i++) begin
          int   block;
          logic all_free;
          block = (c < SMALL_CLASSES) ? i : (ACC_RESERVED_PER_QUEUE >> c) - 1 - i;
          all_free = 1'b1;
          for (int k = 0; k < size; k++) begin
            if (!bits[block*size+k]) begin
              all_free = 1'b0;
            end
          end
          if (all_free) begin
            fit  = 1'b1;
            best = block;
          end
        end
        own_fit[q][c]  = fit;
        own_base[q][c] = ACC_BITS'(SHARED_VECTORS + q * ACC_RESERVED_PER_QUEUE + best * size);
      end
    end
  end

  // Pipelined search of the shared space, small blocks from the top
  for (genvar c = 0; c < ACC_CLASSES; c++) begin : g_class
    localparam int Blocks = SHARED_VECTORS >> c;
    localparam int BlockBits = (Blocks > 1) ? $clog2(Blocks) : 1;
    logic [Blocks-1:0] block_free;
    logic [BlockBits-1:0] block_index;

    always_comb begin
      for (int b = 0; b < Blocks; b++) begin
        block_free[b] = &(free_now[b*(1<<c)+:(1<<c)] & ~claim_mask[b*(1<<c)+:(1<<c)]);
      end
    end

    hgm_arb_block_search #(
        .NUM_BLOCKS(Blocks),
        .FROM_TOP  (c < SMALL_CLASSES)
    ) u_search (
        .clk       (clk),
        .rst_n     (rst_n),
        .block_free(block_free),
        .found     (search_found[c]),
        .index     (block_index)
    );

    assign search_base[c] = ACC_BITS'(block_index) << c;
  end

  // Candidates, dropped when they meet a block granted during the search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= '0;
      cand_discarded <= '0;
      taken_valid <= 1'b0;
    end else begin
      for (int c = 0; c < ACC_CLASSES; c++) begin
        logic hit;
        hit = (taken_valid && overlaps(search_base[c], ACC_CLASS_W'(c), taken_base, taken_class)) ||
            claim_starting;
        cand_valid[c] <= search_found[c] && !hit;
        cand_discarded[c] <= search_found[c] && hit;
      end
      taken_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    cand_base   <= search_base;
    taken_base  <= take_base;
    taken_class <= take_class;
    taken_queue <= take_queue;
    taken_job   <= take_job;
  end

  always_comb begin
    for (int c = 0; c < ACC_CLASSES; c++) begin
      logic hit;
      hit = taken_valid && overlaps(cand_base[c], ACC_CLASS_W'(c), taken_base, taken_class);
      cand_ok[c] = cand_valid[c] && !hit;
      cand_pending[c] = cand_discarded[c] || (cand_valid[c] && hit);
    end
  end

  assign shared_used = ~free_now[SHARED_VECTORS-1:0];

  // Register writer returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_valid <= 1'b0;
    end else begin
      writer_valid <= free_valid;
    end
    writer_base  <= free_base;
    writer_class <= free_class;
  end

  // Owner RAMs, written one cycle after the grant
  assign owner_write = {taken_queue, taken_job, taken_class};

  hgm_ram_1r1w #(
      .WIDTH  (QUEUE_BITS),
      .DEPTH  (ACC_VECTORS),
      .REGFILE(1'b1)
  ) u_writer_owner (
      .clk    (clk),
      .wr_en  (taken_valid),
      .wr_addr(taken_base),
      .wr_data(taken_queue),
      .rd_en  (free_valid),
      .rd_addr(free_base),
      .rd_data(writer_owner)
  );

  hgm_ram_1r1w #(
      .WIDTH  (OWNER_W),
      .DEPTH  (ACC_VECTORS),
      .REGFILE(1'b1)
  ) u_sweep_owner (
      .clk    (clk),
      .wr_en  (taken_valid),
      .wr_addr(taken_base),
      .wr_data(owner_write),
      .rd_en  (sweep_active),
      .rd_addr(sweep_pointer),
      .rd_data(sweep_owner)
  );

  assign freed_valid = writer_valid;
  assign freed_base  = writer_base;
  assign freed_queue = writer_owner;
  assign freed_class = writer_class;

  // Sweep one owner entry per cycle after a release
  always_comb begin
    sweep_active = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sweep_busy[q] = (sweep_left[q] != '0) ? sweep_mask[q] : '0;
      if (sweep_left[q] != '0) begin
        sweep_active = 1'b1;
      end
    end
  end

  // Read the owner in one cycle and act on it in the next. A block valid at the read cannot
  // be claimed again before the next cycle, so only a writer return in between must be
  // excluded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_read_valid <= 1'b0;
    end else begin
      sweep_read_valid <= sweep_active && owner_valid[sweep_pointer]
          && !(writer_valid && writer_base == sweep_pointer);
    end
    sweep_read_base <= sweep_pointer;
    sweep_read_busy <= sweep_busy;
  end

  always_comb begin
    {swept_queue, swept_job, swept_class} = sweep_owner;
    sweep_hit = sweep_read_valid && sweep_read_busy[swept_queue][swept_job]
        && !(writer_valid && writer_base == sweep_read_base);
    swept_valid = sweep_hit;
    swept_base = sweep_read_base;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_pointer <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sweep_left[q] <= '0;
        sweep_mask[q] <= '0;
      end
    end else begin
      if (sweep_active) begin
        sweep_pointer <= sweep_pointer + 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (sweep_start[q]) begin
          sweep_left[q] <= SWEEP_W'(ACC_VECTORS);
          sweep_mask[q] <= sweep_busy[q] | sweep_jobs[q];
        end else if (sweep_left[q] != '0) begin
          sweep_left[q] <= sweep_left[q] - 1'b1;
        end
      end
    end
  end

  // Free map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map <= '1;
    end else begin
      for (int v = 0; v < ACC_VECTORS; v++) begin
        if (taken_valid && covers(ACC_BITS'(v), taken_base, taken_class)) begin
          free_map[v] <= 1'b0;
        end else if ((writer_valid && covers(
                ACC_BITS'(v), writer_base, writer_class
            )) || (sweep_hit && covers(
                ACC_BITS'(v), sweep_read_base, swept_class
            ))) begin
          free_map[v] <= 1'b1;
        end
      end
    end
  end

  // Owner table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid <= '0;
    end else begin
      for (int v = 0; v < ACC_VECTORS; v++) begin
        if (taken_valid && taken_base == ACC_BITS'(v)) begin
          owner_valid[v] <= 1'b1;
        end else if ((writer_valid && writer_base == ACC_BITS'(v))
            || (sweep_hit && sweep_read_base == ACC_BITS'(v))) begin
          owner_valid[v] <= 1'b0;
        end
      end
    end
  end

endmodule
