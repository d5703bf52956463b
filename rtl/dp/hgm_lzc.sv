// Leading-zero count

module hgm_lzc #(
    parameter  int WIDTH   = 24,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  localparam int LEVELS = $clog2(WIDTH + 1);
  localparam int PADDED = 1 << LEVELS;
  localparam int NODE_W = LEVELS + 1;

  logic [PADDED-1:0] padded;
  logic [NODE_W-1:0] nodes  [PADDED];

  // Pad with a one so that an all-zero input counts WIDTH
  assign padded = {bits, 1'b1, {(PADDED - WIDTH - 1) {1'b0}}};

  // Reduce pairs of nodes, most significant first, one level at a time
  always_comb begin
    for (int i = 0; i < PADDED; i++) begin
      nodes[i] = NODE_W'(!padded[PADDED-1-i]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < (PADDED >> (level + 1)); i++) begin
        nodes[i] = nodes[2*i][level] ? NODE_W'(1 << level) + nodes[2*i+1] : nodes[2*i];
      end
    end
  end

  assign count = COUNT_W'(nodes[0]);

endmodule
