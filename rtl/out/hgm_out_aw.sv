// Write address channel

module hgm_out_aw
  import hgm_pkg::*;
  import hgm_out_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cmd_valid,
    output logic                    cmd_ready,
    input  aw_cmd_t                 cmd,
    output logic                    aw_valid,
    input  logic                    aw_ready,
    output logic    [   ADDR_W-1:0] aw_addr,
    output logic    [          7:0] aw_len,
    output logic    [MEM_TAG_W-1:0] aw_tag
);

  localparam logic [ADDR_W-1:0] BEAT_ALIGN = ~ADDR_W'(MEM_BEAT_BYTES - 1);

  logic                 second_valid;
  logic [   ADDR_W-1:0] second_addr;
  logic [          7:0] second_len;
  logic [MEM_TAG_W-1:0] second_tag;
  logic                 output_free;

  assign output_free = !aw_valid || aw_ready;
  assign cmd_ready   = output_free && !second_valid;

  // First burst from the command, second burst from the next 4 KB page
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      second_valid <= 1'b0;
    end else if (output_free) begin
      if (second_valid) begin
        aw_valid <= 1'b1;
        second_valid <= 1'b0;
      end else begin
        aw_valid <= cmd_valid;
        second_valid <= cmd_valid && cmd.split;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (output_free) begin
      if (second_valid) begin
        aw_addr <= second_addr;
        aw_len  <= second_len;
        aw_tag  <= second_tag;
      end else if (cmd_valid) begin
        aw_addr <= cmd.addr & BEAT_ALIGN;
        aw_len <= 8'(cmd.split ? cmd.first_beats : cmd.beats) - 8'd1;
        aw_tag <= cmd.tag;
        second_addr <= {cmd.addr[ADDR_W-1:12] + 1'b1, 12'd0};
        second_len <= 8'(cmd.beats - cmd.first_beats) - 8'd1;
        second_tag <= cmd.second_tag;
      end
    end
  end

endmodule
