// Wait buffer behind a model of the line buffer's lookup stage, for SymbiYosys.
module kok_lbuf_wait_formal
  import kok_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    parameter  int unsigned BOUND   = 5,
    localparam int unsigned SLOT_W  = $clog2(ENTRIES)
) (
    input logic                   clk,
    input logic                   free_rst,
    input logic                   new_valid,
    input logic                   new_write,
    input logic [LINE_ADDR_W-1:0] new_line,
    input logic                   look_choice,
    input logic                   ack_last,
    input logic [LINE_ADDR_W-1:0] ack_line,
    input logic                   mshr_ready,
    input logic [LINE_ADDR_W-1:0] store_line,
    input logic [     SLOT_W-1:0] free_watched
);

  logic started;
  logic rst;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst = free_rst || !started;

  // LOOKUP STAGE MODEL
  // The stage holds one request. A new request finishes, steps aside when
  // there is room, or holds the stage while it must wait and there is none.
  // A replayed request finishes unless it needs an MSHR and none is ready in
  // that cycle, and then returns to its own slot.
  logic look_valid;
  logic look_replay;
  logic [SLOT_W-1:0] look_slot;
  logic look_write;
  logic [LINE_ADDR_W-1:0] look_line;
  logic look_go;
  logic look_park;
  logic look_advance;
  logic room;
  logic replay_valid;
  logic [SLOT_W-1:0] replay_slot;
  logic replay_take;
  logic mshr_waiting;
  logic store_blocked;
  logic [1:0] replay_request;

  always_comb begin
    look_go   = 1'b0;
    look_park = 1'b0;
    if (look_valid && look_replay) begin
      look_park = !mshr_ready && look_choice;
      look_go   = !look_park;
    end else if (look_valid) begin
      look_go   = look_choice;
      look_park = !look_choice && room;
    end
  end

  assign look_advance = !look_valid || look_go || look_park;
  assign replay_take  = look_advance && replay_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      look_valid  <= 1'b0;
      look_replay <= 1'b0;
    end else if (replay_take) begin
      look_valid  <= 1'b1;
      look_replay <= 1'b1;
      look_slot   <= replay_slot;
      look_write  <= 1'b0;
    end else if (look_advance) begin
      look_valid  <= new_valid;
      look_replay <= 1'b0;
      look_write  <= new_write;
      look_line   <= new_line;
    end
  end

  // DESIGN
  kok_lbuf_wait #(
      .ENTRIES  (ENTRIES),
      .REQUEST_W(2)
  ) u_wait (
      .clk           (clk),
      .rst           (rst),
      .room          (room),
      .park_valid    (look_park),
      .park_replay   (look_replay),
      .park_slot     (look_slot),
      .park_write    (look_write && !look_replay),
      .park_woken    (look_write && !look_replay && ack_last && ack_line == look_line),
      .park_line     (look_line),
      .park_request  (2'b00),
      .done_valid    (look_go && look_replay),
      .done_slot     (look_slot),
      .ack_last      (ack_last),
      .ack_line      (ack_line),
      .mshr_ready    (mshr_ready),
      .replay_valid  (replay_valid),
      .replay_slot   (replay_slot),
      .replay_request(replay_request),
      .replay_take   (replay_take),
      .mshr_waiting  (mshr_waiting),
      .store_line    (store_line),
      .store_blocked (store_blocked)
  );

  // BOUND
  // While the watched entry can be replayed, at most BOUND replays of other
  // entries go ahead of it. The count starts again whenever its wake
  // condition drops, because an entry waiting for an MSHR is not ready then.
  logic [SLOT_W-1:0] watched;
  logic watched_ready;
  logic [2:0] passed;

  always_ff @(posedge clk) begin
    if (rst) watched <= free_watched;
  end

  assign watched_ready = u_wait.ready[watched];

  always_ff @(posedge clk) begin
    if (rst || !watched_ready) begin
      passed <= '0;
    end else if (replay_take && replay_slot != watched && passed != '1) begin
      passed <= passed + 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_replay_bound : assert (passed <= 3'(BOUND));
      a_take_ready : assert (!replay_take || u_wait.ready[replay_slot]);
    end
  end

  // REACHED STATES
  always_comb begin
    if (started && !rst) begin
      c_bound_reached : cover (passed == 3'(BOUND) && replay_take && replay_slot == watched);
      c_full_replay : cover (!room && replay_take && look_valid && look_park);
    end
  end

endmodule
