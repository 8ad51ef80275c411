// Banked line data RAM of the line buffer with the read-modify-write path of store updates.
module kok_lbuf_data
  import kok_pkg::*;
#(
    parameter int unsigned LINE_BANKS = 2,
    localparam int unsigned IDX_W = $clog2(BUFFER_LINES),
    localparam int unsigned BANK_W = $clog2(LINE_BANKS),
    localparam int unsigned BANK_LINES = BUFFER_LINES / LINE_BANKS
) (
    input logic clk,
    input logic rst,

    // HIT READ
    input  logic                 read_valid,
    input  logic [    IDX_W-1:0] read_idx,
    output logic [LINE_BITS-1:0] read_data,   // in the cycle after read_valid

    // STORE UPDATE
    input  logic                  store_take,
    input  logic [     IDX_W-1:0] store_idx,
    input  logic [ LINE_BITS-1:0] store_data,
    input  logic [LINE_BYTES-1:0] store_strb,
    output logic                  fetch_valid,  // store reads its line
    output logic [     IDX_W-1:0] fetch_idx,
    output logic                  merge_valid,  // store writes the merged line
    output logic [     IDX_W-1:0] merge_idx,

    // FILL
    input logic                 fill_take,
    input logic [    IDX_W-1:0] fill_idx,
    input logic [LINE_BITS-1:0] fill_data
);

  // FETCH AND MERGE STAGES
  logic [ LINE_BITS-1:0] fetch_data;
  logic [LINE_BYTES-1:0] fetch_strb;
  logic [ LINE_BITS-1:0] merge_data;
  logic [LINE_BYTES-1:0] merge_strb;

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_valid <= 1'b0;
      merge_valid <= 1'b0;
    end else begin
      fetch_valid <= store_take;
      merge_valid <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (store_take) begin
      fetch_idx  <= store_idx;
      fetch_data <= store_data;
      fetch_strb <= store_strb;
    end
    if (fetch_valid) begin
      merge_idx  <= fetch_idx;
      merge_data <= fetch_data;
      merge_strb <= fetch_strb;
    end
  end

  // MERGE
  // A store that fetched its line in the cycle the previous store wrote it
  // read the old word, so it merges onto that store's line instead.
  logic                 written_valid;
  logic [    IDX_W-1:0] written_idx;
  logic [LINE_BITS-1:0] written_data;
  logic [LINE_BITS-1:0] ram_data;
  logic [LINE_BITS-1:0] base;
  logic [LINE_BITS-1:0] merged;

  assign base = (written_valid && written_idx == merge_idx) ? written_data : ram_data;

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      merged[8*b+:8] = merge_strb[b] ? merge_data[8*b+:8] : base[8*b+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) written_valid <= 1'b0;
    else written_valid <= merge_valid;
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      written_idx  <= merge_idx;
      written_data <= merged;
    end
  end

  // LINE BANKS
  // Lines are split over two banks by the low index bit. Each bank has one
  // read and one write port and no byte enables. A hit read and a store
  // fetch share a bank's read port, and merged stores and fills share its
  // write port, each pair arbitrated by the caller.
  logic [LINE_BANKS-1:0][LINE_BITS-1:0] bank_data;
  logic [BANK_W-1:0] read_bank;  // bank of the hit read
  logic [BANK_W-1:0] read_bank_q;  // no reset, used only under the response valid

  assign read_bank = read_idx[BANK_W-1:0];

  always_ff @(posedge clk) begin
    if (read_valid) read_bank_q <= read_bank;
  end

  for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
    logic fetch_here;
    logic read_here;
    logic merge_here;
    logic fill_here;

    assign fetch_here = fetch_valid && fetch_idx[BANK_W-1:0] == BANK_W'(b);
    assign read_here  = read_valid && read_bank == BANK_W'(b);
    assign merge_here = merge_valid && merge_idx[BANK_W-1:0] == BANK_W'(b);
    assign fill_here  = fill_take && fill_idx[BANK_W-1:0] == BANK_W'(b);

    kok_ram_1r1w #(
        .WIDTH(LINE_BITS),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .clk    (clk),
        .rd_en  (read_here || fetch_here),
        .rd_addr(fetch_here ? fetch_idx[IDX_W-1:BANK_W] : read_idx[IDX_W-1:BANK_W]),
        .rd_data(bank_data[b]),
        .wr_en  (merge_here || fill_here),
        .wr_addr(merge_here ? merge_idx[IDX_W-1:BANK_W] : fill_idx[IDX_W-1:BANK_W]),
        .wr_data(merge_here ? merged : fill_data)
    );
  end

  assign read_data = bank_data[read_bank_q];
  assign ram_data  = bank_data[merge_idx[BANK_W-1:0]];

endmodule
