// Age matrix with least recently used picks over several candidate masks.
module kok_lbuf_lru #(
    parameter  int unsigned           ENTRIES     = 32,
    parameter  int unsigned           TOUCHES     = 1,
    parameter  int unsigned           PICKS       = 1,
    parameter  logic        [PICKS-1:0] PICK_SECOND = '0,  // pick the second oldest instead
    localparam int unsigned           IDX_W       = $clog2(ENTRIES)
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic [TOUCHES-1:0]              touch_valid,  // higher index is the later use
    input  logic [TOUCHES-1:0][  IDX_W-1:0] touch_idx,
    input  logic [  PICKS-1:0][ENTRIES-1:0] pick_mask,
    output logic [  PICKS-1:0][ENTRIES-1:0] pick_onehot
);

  typedef logic [ENTRIES-1:0] mask_t;

  // older[i][j] is set when entry i was used before entry j
  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // Whether any and whether more than one bit is set, through a tree of
  // pairs so that the depth grows with the log of the width.
  function automatic logic [1:0] many_any(mask_t bits);
    mask_t any;
    mask_t many;
    any  = bits;
    many = '0;
    for (int unsigned step = 1; step < ENTRIES; step = step * 2) begin
      for (int unsigned k = 0; k + step < ENTRIES; k = k + 2 * step) begin
        many[k] = many[k] | many[k+step] | (any[k] & any[k+step]);
        any[k]  = any[k] | any[k+step];
      end
    end
    return {many[0], any[0]};
  endfunction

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

  // PICKS
  // An entry is the oldest of its mask when no other member is older, and
  // the second oldest when exactly one is.
  mask_t earlier;
  logic [1:0] count;

  always_comb begin
    earlier = '0;
    count   = '0;
    for (int unsigned p = 0; p < PICKS; p++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          earlier[j] = (j != i) && pick_mask[p][j] && older[j][i];
        end
        count = many_any(earlier);
        if (PICK_SECOND[p]) pick_onehot[p][i] = pick_mask[p][i] && count == 2'b01;
        else pick_onehot[p][i] = pick_mask[p][i] && count == 2'b00;
      end
    end
  end

endmodule
