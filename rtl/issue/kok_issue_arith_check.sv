// Occupancy and select assertions of the arithmetic queue.
module kok_issue_arith_check #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned STARVE_W = 3
) (
    input logic                clk,
    input logic                rst,
    input logic                push,
    input logic                push_ready,
    input logic [   DEPTH-1:0] valid,
    input logic [   DEPTH-1:0] pick,
    input logic [   DEPTH-1:0] candidate,
    input logic                squash,
    input logic [   DEPTH-1:0] committed,
    input logic [   DEPTH-1:0] oldest,
    input logic [   DEPTH-1:0] sources_met,
    input logic                select_enable,
    input logic [STARVE_W-1:0] starve_count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) $countones(valid) <= DEPTH);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready);

  a_one_pick :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pick));

  a_pick_valid :
  assert property (@(posedge clk) disable iff (rst) (pick & ~valid) == '0);

  a_progress :
  assert property (@(posedge clk) disable iff (rst) candidate != '0 |-> pick != '0);

  // The oldest micro-op with its sources ready leaves within a bound that
  // covers the guard's four cycles, a wait of the same length while the
  // multiply head starves, the drain of the ten-offset slot table and the
  // pipe phase.
  a_oldest_leaves :
  assert property (@(posedge clk) disable iff (rst || squash)
      (oldest & sources_met) != '0 |-> ##[0:24] ((oldest & pick) != '0 || squash));

  // The guard counts only cycles in which the oldest ready micro-op was passed over.
  a_starve_counts_passed_oldest :
  assert property (@(posedge clk) disable iff (rst) starve_count != '0 && starve_count != $past(
      starve_count
  ) |-> $past(
      select_enable && (oldest & sources_met) != '0 && (oldest & candidate) == '0
  ));

  // A cycle with select disabled neither advances nor clears the guard.
  a_starve_holds_without_select :
  assert property (@(posedge clk) disable iff (rst)
      !select_enable && (oldest & sources_met) != '0
      |=> starve_count == $past(starve_count));

  a_squash_drops_uncommitted :
  assert property (@(posedge clk) disable iff (rst) squash |=> (valid & ~committed) == '0);

endmodule

bind kok_issue_arith_queue kok_issue_arith_check #(
    .DEPTH   (DEPTH),
    .STARVE_W(STARVE_W)
) u_arith_check (
    .clk          (clk),
    .rst          (rst),
    .push         (push),
    .push_ready   (push_ready),
    .valid        (valid),
    .pick         (pick),
    .candidate    (candidate),
    .squash       (squash),
    .committed    (committed),
    .oldest       (oldest),
    .sources_met  (sources_met),
    .select_enable(select_enable),
    .starve_count (starve_count)
);
