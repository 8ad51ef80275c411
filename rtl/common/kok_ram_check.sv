// Port use assertions for the RAM wrappers, bound to every instance.
module kok_ram_check #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned ADDR_W = 5,
    parameter int unsigned READ_PORTS = 1
) (
    input logic                  clk,
    input logic [READ_PORTS-1:0] rd_en,
    input logic [    ADDR_W-1:0] rd_addr[READ_PORTS],
    input logic                  wr_en,
    input logic [    ADDR_W-1:0] wr_addr
);

  // ADDRESS RANGE
  // A macro holds more words than DEPTH when DEPTH is not a power of two,
  // so an address past DEPTH would not be caught by the macro itself. The
  // check starts with the second cycle, because the wrapper has no reset and
  // the enables come from flops that the first clock edge resets.
  if (DEPTH < 2 ** ADDR_W) begin : g_range
    for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
      a_read_in_range :
      assert property (@(posedge clk) 1'b1 |=> (rd_en[p] |-> rd_addr[p] < ADDR_W'(DEPTH)));
    end

    a_write_in_range :
    assert property (@(posedge clk) 1'b1 |=> (wr_en |-> wr_addr < ADDR_W'(DEPTH)));
  end

  // READ AND WRITE OF ONE WORD
  // The read data of such a cycle is undefined in kok_ram_1r1w, so every
  // hit there must be a read whose data the user drops or replaces with the
  // written word.
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_collision
    c_read_write_collision :
    cover property (@(posedge clk) rd_en[p] && wr_en && rd_addr[p] == wr_addr);
  end

endmodule

bind kok_ram_1r1w kok_ram_check #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_check (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr('{rd_addr}),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind kok_ram_2r1w kok_ram_check #(
    .DEPTH     (DEPTH),
    .ADDR_W    (ADDR_W),
    .READ_PORTS(2)
) u_ram_check (
    .clk    (clk),
    .rd_en  ({rd1_en, rd0_en}),
    .rd_addr('{rd0_addr, rd1_addr}),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
