// Port sharing assertions of the line data RAM.
module kok_lbuf_data_check (
    input logic clk,
    input logic rst,
    input logic read_valid,
    input logic fetch_valid,
    input logic merge_valid,
    input logic fill_take
);

  // The macro has one read and one write port.
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) !(read_valid && fetch_valid));

  a_one_write :
  assert property (@(posedge clk) disable iff (rst) !(merge_valid && fill_take));

endmodule

bind kok_lbuf_data kok_lbuf_data_check u_data_check (
    .clk        (clk),
    .rst        (rst),
    .read_valid (read_valid),
    .fetch_valid(fetch_valid),
    .merge_valid(merge_valid),
    .fill_take  (fill_take)
);
