// One-read one-write RAM for queues and line data, on register file macros when large.
module kok_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // Arrays of up to 4,096 bits stay in flops. Larger ones are tiled onto
  // the smallest fakeregfile that holds DEPTH words, or onto 128-word ones
  // stacked in depth.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;
  localparam int unsigned MACRO_WORDS = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_BITS = (MACRO_WORDS == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_BITS = COLUMNS * MACRO_BITS;

  if (!USE_MACRO) begin : g_flops
    // Reads are registered. Flops return the old word on a same-cycle write,
    // but simulation returns a word unlike both the old and the new one, as
    // the macro models do, so that no user comes to depend on either.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
      if (wr_en) mem[wr_addr] <= wr_data;
`ifndef SYNTHESIS
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        rd_data <= ~wr_data ^ WIDTH'(mem[rd_addr] == ~wr_data);
      end
`endif
    end

  end else begin : g_macro
    logic [MACRO_ADDR_W+ROW_W-1:0] rd_full;
    logic [MACRO_ADDR_W+ROW_W-1:0] wr_full;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [TILED_BITS-1:0] wr_tiled;
    // Bits above WIDTH in the last column are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TILED_BITS-1:0] rd_tiled[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    assign rd_full  = (MACRO_ADDR_W + ROW_W)'(rd_addr);
    assign wr_full  = (MACRO_ADDR_W + ROW_W)'(wr_addr);
    assign rd_row   = rd_full[MACRO_ADDR_W+:ROW_W];
    assign wr_row   = wr_full[MACRO_ADDR_W+:ROW_W];
    assign rd_word  = rd_full[MACRO_ADDR_W-1:0];
    assign wr_word  = wr_full[MACRO_ADDR_W-1:0];
    assign wr_tiled = TILED_BITS'(wr_data);

    // TILES
    // The macros' write masks are tied high, so every write is a whole word.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && rd_row == ROW_W'(r);
      assign row_wr_en = wr_en && wr_row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_WORDS == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(rd_tiled[r][c*MACRO_BITS+:MACRO_BITS]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (wr_tiled[c*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ('1)
          );
        end else if (MACRO_WORDS == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(rd_tiled[r][c*MACRO_BITS+:MACRO_BITS]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (wr_tiled[c*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(rd_tiled[r][c*MACRO_BITS+:MACRO_BITS]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (wr_tiled[c*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ('1)
          );
        end
      end
    end

    // READ ROW
    // The row of the last read selects the output, so the data holds
    // between reads as the macros' outputs do.
    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= rd_row;
    end

    assign rd_data = rd_tiled[rd_row_q][WIDTH-1:0];
  end

endmodule
