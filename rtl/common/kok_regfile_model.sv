// Behaviour of the ASAP7 one-read one-write register file macros for simulation.
module kok_regfile_model #(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned BITS   = 46,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORDS];
  logic [BITS-1:0] written;
  logic collision;

  // READ
  // The output is registered and holds between reads. The liberty views do
  // not say what a read of the word written in the same cycle returns, so
  // the model returns a word unlike both the old and the new one, and a
  // user that depends on either fails its tests.
  assign written   = (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  assign collision = ren_in && wen_in && raddr_in == waddr_in;

  always_ff @(posedge rclk) begin
    if (collision) rdata_out <= ~written ^ BITS'(mem[raddr_in] == ~written);
    else if (ren_in) rdata_out <= mem[raddr_in];
  end

  // WRITE
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= written;
  end

endmodule
