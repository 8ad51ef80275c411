// Least recently used picks over several candidate masks.
module kok_lbuf_lru #(
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned TOUCHES = 1,
    parameter  int unsigned PICKS   = 1,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic [TOUCHES-1:0]              touch_valid,  // higher index is the later use
    input  logic [TOUCHES-1:0][  IDX_W-1:0] touch_idx,
    input  logic [  PICKS-1:0][ENTRIES-1:0] pick_mask,
    output logic [  PICKS-1:0][ENTRIES-1:0] pick_onehot
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  kok_lbuf_age #(
      .ENTRIES(ENTRIES),
      .TOUCHES(TOUCHES)
  ) u_age (
      .clk        (clk),
      .rst        (rst),
      .touch_valid(touch_valid),
      .touch_idx  (touch_idx),
      .older      (older)
  );

  // PICKS
  always_comb begin
    for (int unsigned p = 0; p < PICKS; p++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        pick_onehot[p][i] = pick_mask[p][i];
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          if (j != i && pick_mask[p][j] && !older[i][j]) pick_onehot[p][i] = 1'b0;
        end
      end
    end
  end

endmodule
