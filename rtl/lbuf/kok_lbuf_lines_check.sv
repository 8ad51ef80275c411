// Line state invariants of the line buffer.
module kok_lbuf_lines_check
  import kok_pkg::*;
#(
    localparam int unsigned IDX_W = $clog2(BUFFER_LINES)
) (
    input logic                    clk,
    input logic                    rst,
    input logic [BUFFER_LINES-1:0] valid,
    input logic [BUFFER_LINES-1:0] doomed,
    input logic                    drop_valid,
    input logic                    drop_pending,
    input logic [ LINE_ADDR_W-1:0] tag        [BUFFER_LINES],
    input logic [             1:0] pin        [BUFFER_LINES],
    input logic                    fetch_valid,
    input logic [       IDX_W-1:0] fetch_idx,
    input logic                    read_done,
    input logic [       IDX_W-1:0] read_idx,
    input logic                    update_done,
    input logic [       IDX_W-1:0] update_idx,
    input logic                    fill_take,
    input logic [       IDX_W-1:0] victim_idx,
    input logic [BUFFER_LINES-1:0] first_q,
    input logic [BUFFER_LINES-1:0] second_q
);

  // A property that samples the previous cycle is off in the first cycle
  // after a reset, because that sample was taken before the reset edge
  // cleared anything.
  logic reset_before;

  always_ff @(posedge clk) reset_before <= rst;

  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      for (int unsigned j = i + 1; j < BUFFER_LINES; j++) begin
        if (valid[i] && valid[j] && tag[i] == tag[j]) duplicate = 1'b1;
      end
    end
  end

  a_line_held_once :
  assert property (@(posedge clk) disable iff (rst) !duplicate);

  a_read_pinned :
  assert property (@(posedge clk) disable iff (rst) read_done |-> pin[read_idx] != '0);

  a_fetch_pinned :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |-> pin[fetch_idx] != '0);

  a_update_pinned :
  assert property (@(posedge clk) disable iff (rst) update_done |-> pin[update_idx] != '0);

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (rst) fill_take |-> pin[victim_idx] == '0);

  a_victims_distinct :
  assert property (@(posedge clk) disable iff (rst) (first_q & second_q) == '0);

  a_victim_not_last_fill :
  assert property (@(posedge clk) disable iff (rst || reset_before) fill_take && $past(
      fill_take
  ) |-> victim_idx != $past(
      victim_idx
  ));

  // A read pins its line for one cycle and a store update for two, and a
  // load hit and a store hit never take one line in the same cycle.
  for (genvar i = 0; i < BUFFER_LINES; i++) begin : g_pin
    a_pin_at_most_two :
    assert property (@(posedge clk) disable iff (rst) pin[i] != 2'd3);
  end

  // DROPS PENDING
  a_drop_flagged :
  assert property (@(posedge clk) disable iff (rst) drop_valid |-> drop_pending);

  a_doomed_flagged :
  assert property (@(posedge clk) disable iff (rst) (valid & doomed) != '0 |=> drop_pending);

  a_pin_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      read_done && update_done && read_idx == update_idx |-> pin[read_idx] == 2'd2);

endmodule

bind kok_lbuf_lines kok_lbuf_lines_check u_lines_check (
    .clk         (clk),
    .rst         (rst),
    .valid       (valid),
    .doomed      (doomed),
    .drop_valid  (drop_valid),
    .drop_pending(drop_pending),
    .tag         (tag),
    .pin         (pin),
    .fetch_valid (fetch_valid),
    .fetch_idx   (fetch_idx),
    .read_done   (read_done),
    .read_idx    (read_idx),
    .update_done (update_done),
    .update_idx  (update_idx),
    .fill_take   (fill_take),
    .victim_idx  (victim_idx),
    .first_q     (first_q),
    .second_q    (second_q)
);
