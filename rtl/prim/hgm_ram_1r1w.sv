// One-read one-write RAM wrapper

module hgm_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 128,
    // Map to register-file macros at any size, for arrays read one entry a cycle.
    // Simulation builds have no macros and leave it unread.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit REGFILE = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [ADDR_BITS-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [ADDR_BITS-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data
);

`ifdef HGM_ASAP7_MACROS
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_DEPTH = (DEPTH >= 128) ? 128 : 64;
  localparam int MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam bit USE_MACROS = REGFILE || ((WIDTH * DEPTH > 4096) && (DEPTH >= 64));

  if (USE_MACROS) begin : g_macro
    logic [COLUMNS*MACRO_WIDTH-1:0] wr_data_padded;
    logic [COLUMNS*MACRO_WIDTH-1:0] rd_data_row[ROWS];
    logic [ROW_BITS-1:0] rd_row_q;
    logic [MACRO_ADDR_BITS-1:0] wr_macro_addr;
    logic [MACRO_ADDR_BITS-1:0] rd_macro_addr;

    // Pad or cut the address to the macro, since a small array leaves upper rows unused
    assign wr_macro_addr  = MACRO_ADDR_BITS'(wr_addr);
    assign rd_macro_addr  = MACRO_ADDR_BITS'(rd_addr);
    assign wr_data_padded = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};

    // Remember the row of the read for the output mux
    if (ROWS > 1) begin : g_rows
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= ROW_BITS'(rd_addr >> MACRO_ADDR_BITS);
        end
      end
    end else begin : g_one_row
      assign rd_row_q = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr;
      logic row_rd;

      assign row_wr = wr_en && (ROWS == 1 || (wr_addr >> MACRO_ADDR_BITS) == row);
      assign row_rd = rd_en && (ROWS == 1 || (rd_addr >> MACRO_ADDR_BITS) == row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign rd_data = rd_data_row[(ROWS==1)?0 : rd_row_q][WIDTH-1:0];
  end else begin : g_flops
    hgm_ram_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_flops (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end
`else
  hgm_ram_flops #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_flops (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );
`endif

endmodule
