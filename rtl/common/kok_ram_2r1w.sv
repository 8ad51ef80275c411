// Two-read one-write RAM with byte write enables, behind which the register file banks sit.
module kok_ram_2r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned BYTES  = WIDTH / 8
) (
    input  logic              clk,
    input  logic              rd0_en,
    input  logic [ADDR_W-1:0] rd0_addr,
    output logic [ WIDTH-1:0] rd0_data,
    input  logic              rd1_en,
    input  logic [ADDR_W-1:0] rd1_addr,
    output logic [ WIDTH-1:0] rd1_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ BYTES-1:0] wr_strb
);

  // SIMULATION MODEL
  // Reads are registered and return the old word on a same-cycle write. The
  // banks stay in flops on every build, because the PDK has no macro with
  // two read ports, so the old word is what the hardware returns.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (rd0_en) rd0_data <= mem[rd0_addr];
    if (rd1_en) rd1_data <= mem[rd1_addr];
    if (wr_en) begin
      for (int unsigned b = 0; b < BYTES; b++) begin
        if (wr_strb[b]) mem[wr_addr][8*b+:8] <= wr_data[8*b+:8];
      end
    end
  end

endmodule
