// Slot and wake assertions of the line buffer's wait buffer.
module kok_lbuf_wait_check #(
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned SLOT_W  = $clog2(ENTRIES)
) (
    input logic               clk,
    input logic               rst,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] in_flight,
    input logic [ENTRIES-1:0] write,
    input logic               room,
    input logic               park_valid,
    input logic               park_replay,
    input logic [ SLOT_W-1:0] park_slot,
    input logic               park_write,
    input logic               done_valid,
    input logic [ SLOT_W-1:0] done_slot,
    input logic               replay_valid,
    input logic [ SLOT_W-1:0] replay_slot,
    input logic               replay_take
);

  // SLOTS
  a_park_has_room :
  assert property (@(posedge clk) disable iff (rst) park_valid && !park_replay |-> room);

  a_in_flight_valid :
  assert property (@(posedge clk) disable iff (rst) (in_flight & ~valid) == '0);

  // The lookup stage holds one request, so at most one replay is in flight.
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (rst) $onehot0(in_flight));

  a_repark_own_slot :
  assert property (@(posedge clk) disable iff (rst)
      park_valid && park_replay |-> valid[park_slot] && in_flight[park_slot]);

  a_done_own_slot :
  assert property (@(posedge clk) disable iff (rst)
      done_valid |-> valid[done_slot] && in_flight[done_slot] && !park_valid);

  a_replay_waiting :
  assert property (@(posedge clk) disable iff (rst)
      replay_valid |-> valid[replay_slot] && !in_flight[replay_slot]);

  a_replay_taken_once :
  assert property (@(posedge clk) disable iff (rst) replay_take |-> replay_valid);

  // A request is woken only by the last write of its line, so its replay
  // never finds another write of the line.
  a_wake_exact :
  assert property (@(posedge clk) disable iff (rst)
      park_valid && park_replay && write[park_slot] |-> !park_write);

endmodule

bind kok_lbuf_wait kok_lbuf_wait_check #(
    .ENTRIES(ENTRIES)
) u_wait_check (
    .clk         (clk),
    .rst         (rst),
    .valid       (valid),
    .in_flight   (in_flight),
    .write       (write),
    .room        (room),
    .park_valid  (park_valid),
    .park_replay (park_replay),
    .park_slot   (park_slot),
    .park_write  (park_write),
    .done_valid  (done_valid),
    .done_slot   (done_slot),
    .replay_valid(replay_valid),
    .replay_slot (replay_slot),
    .replay_take (replay_take)
);
