// Age matrix that orders entries by their last use.
module kok_lbuf_age #(
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned TOUCHES = 1,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic [TOUCHES-1:0]              touch_valid,  // higher index is the later use
    input  logic [TOUCHES-1:0][  IDX_W-1:0] touch_idx,
    output logic [ENTRIES-1:0][ENTRIES-1:0] older         // older[i][j]: i used before j
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // UPDATE
  always_comb begin
    older_next = older;
    for (int unsigned t = 0; t < TOUCHES; t++) begin
      if (touch_valid[t]) begin
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          older_next[touch_idx[t]][j] = 1'b0;
          older_next[j][touch_idx[t]] = 1'b1;
        end
      end
    end
    for (int unsigned i = 0; i < ENTRIES; i++) older_next[i][i] = 1'b0;
  end

  // Reset gives a total order so that every pick has exactly one winner.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        for (int unsigned j = 0; j < ENTRIES; j++) older[i][j] <= (i < j);
      end
    end else begin
      older <= older_next;
    end
  end

endmodule
