// Port sharing assertions of the banked line data RAM.
module kok_lbuf_data_check #(
    parameter int unsigned IDX_W  = 3,
    parameter int unsigned BANK_W = 1
) (
    input logic             clk,
    input logic             rst,
    input logic             read_valid,
    input logic [IDX_W-1:0] read_idx,
    input logic             fetch_valid,
    input logic [IDX_W-1:0] fetch_idx,
    input logic             merge_valid,
    input logic             fill_take,
    input logic [IDX_W-1:0] fill_idx
);

  // Every bank has one read port.
  a_one_read :
  assert property (@(posedge clk) disable iff (rst)
      read_valid && fetch_valid |-> read_idx[BANK_W-1:0] != fetch_idx[BANK_W-1:0]);

  // Fills wait for a merge in either bank, so the banks take one write
  // between them in a cycle.
  a_one_write :
  assert property (@(posedge clk) disable iff (rst) !(merge_valid && fill_take));

  // A fill never overwrites a line that is being read.
  a_fill_not_read :
  assert property (@(posedge clk) disable iff (rst)
      fill_take |-> !(read_valid && read_idx == fill_idx) && !(fetch_valid && fetch_idx == fill_idx));

endmodule

bind kok_lbuf_data kok_lbuf_data_check #(
    .IDX_W (IDX_W),
    .BANK_W(BANK_W)
) u_data_check (
    .clk        (clk),
    .rst        (rst),
    .read_valid (read_valid),
    .read_idx   (read_idx),
    .fetch_valid(fetch_valid),
    .fetch_idx  (fetch_idx),
    .merge_valid(merge_valid),
    .fill_take  (fill_take),
    .fill_idx   (fill_idx)
);
