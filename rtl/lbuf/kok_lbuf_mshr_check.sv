// Allocation and completion assertions of the miss status registers.
module kok_lbuf_mshr_check
  import kok_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic [READ_IDS-1:0] valid,
    input logic [READ_IDS-1:0] open,
    input logic [READ_IDS-1:0] fill,
    input logic [LINE_ADDR_W-1:0] line[READ_IDS],
    input logic                alloc_valid,
    input logic                free_valid,
    input logic                request_ready,
    input logic                join_valid,
    input logic                join_hit,
    input logic                r_q,
    input logic                r_last,
    input logic                done_push_ready,
    input logic                done_pop,
    input logic                done_valid
);

  a_alloc_has_room :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> free_valid && request_ready);

  a_join_has_entry :
  assert property (@(posedge clk) disable iff (rst) join_valid |-> join_hit && !alloc_valid);

  a_done_never_full :
  assert property (@(posedge clk) disable iff (rst) r_q && r_last |-> done_push_ready);

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (rst) done_pop |-> done_valid);

  a_open_only_valid :
  assert property (@(posedge clk) disable iff (rst) (open & ~valid) == '0);

  // Two entries open for joins never hold the same line, so a request
  // joins exactly one read.
  logic open_duplicate;

  always_comb begin
    open_duplicate = 1'b0;
    for (int i = 0; i < READ_IDS; i++) begin
      for (int j = i + 1; j < READ_IDS; j++) begin
        if (valid[i] && open[i] && valid[j] && open[j] && line[i] == line[j]) begin
          open_duplicate = 1'b1;
        end
      end
    end
  end

  a_open_lines_distinct :
  assert property (@(posedge clk) disable iff (rst) !open_duplicate);

  // Reset leaves no entry in use, open for joins or marked to allocate.
  a_reset_clears :
  assert property (@(posedge clk) ##1 $past(rst) |-> valid == '0 && open == '0 && fill == '0);

endmodule

bind kok_lbuf_mshr kok_lbuf_mshr_check u_mshr_check (
    .clk            (clk),
    .rst            (rst),
    .valid          (valid),
    .open           (open),
    .fill           (fill),
    .line           (line),
    .alloc_valid    (alloc_valid),
    .free_valid     (free_valid),
    .request_ready  (request_ready),
    .join_valid     (join_valid),
    .join_hit       (join_hit),
    .r_q            (r_q),
    .r_last         (r_last),
    .done_push_ready(done_push_ready),
    .done_pop       (done_pop),
    .done_valid     (done_valid)
);
