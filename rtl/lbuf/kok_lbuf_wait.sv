// Wait buffer that holds load requests stepping aside from the lookup stage.
module kok_lbuf_wait
  import kok_pkg::*;
#(
    parameter  int unsigned ENTRIES   = 4,
    parameter  int unsigned REQUEST_W = 8,
    localparam int unsigned SLOT_W    = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst,

    // PARK FROM THE LOOKUP STAGE
    output logic                   room,
    input  logic                   park_valid,
    input  logic                   park_replay,   // the request came from this buffer
    input  logic [     SLOT_W-1:0] park_slot,     // its slot, when replayed
    input  logic                   park_write,    // waits for a write, else for an MSHR
    input  logic                   park_woken,    // its write completes in this cycle
    input  logic [LINE_ADDR_W-1:0] park_line,
    input  logic [  REQUEST_W-1:0] park_request,
    input  logic                   done_valid,    // a replayed request left the lookup stage
    input  logic [     SLOT_W-1:0] done_slot,

    // WAKE CONDITIONS
    input logic                   ack_last,   // last write of ack_line got its B
    input logic [LINE_ADDR_W-1:0] ack_line,
    input logic                   mshr_ready,

    // REPLAY
    output logic                 replay_valid,
    output logic [   SLOT_W-1:0] replay_slot,
    output logic [REQUEST_W-1:0] replay_request,
    input  logic                 replay_take,
    output logic                 mshr_waiting,

    // ORDERING
    input  logic [LINE_ADDR_W-1:0] store_line,
    output logic                   store_blocked
);

  typedef logic [ENTRIES-1:0] mask_t;

  mask_t valid;
  mask_t in_flight;  // replayed and now in the lookup stage
  mask_t write;
  mask_t woken;
  logic [LINE_ADDR_W-1:0] line[ENTRIES];
  logic [REQUEST_W-1:0] request[ENTRIES];

  // lowest set bit, with an OR tree per bit rather than a borrow chain
  function automatic mask_t lowest(mask_t mask);
    mask_t first;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      first[i] = mask[i] && ((mask & ((mask_t'(1) << i) - 1'b1)) == '0);
    end
    return first;
  endfunction

  function automatic logic [SLOT_W-1:0] encode(mask_t onehot);
    logic [SLOT_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) idx = idx | SLOT_W'(i);
    end
    return idx;
  endfunction

  // MATCHES
  mask_t wake_match;
  mask_t store_match;
  mask_t ready;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      wake_match[i]  = valid[i] && write[i] && ack_last && (line[i] == ack_line);
      store_match[i] = valid[i] && (line[i] == store_line);
      ready[i]       = valid[i] && !in_flight[i] && (write[i] ? woken[i] : mshr_ready);
    end
  end

  assign store_blocked = |store_match;
  assign mshr_waiting  = |(valid & ~write);

  // FREE SLOT
  mask_t free_onehot;
  logic [SLOT_W-1:0] free_slot;
  logic park_new;

  assign free_onehot = lowest(~valid);
  assign free_slot = encode(free_onehot);
  assign room = ~&valid;
  assign park_new = park_valid && !park_replay;

  // REPLAY CHOICE
  // The oldest ready request goes first, so a request that keeps losing its
  // MSHR to younger ones cannot starve.
  logic [0:0][ENTRIES-1:0] pick_mask;
  logic [0:0][ENTRIES-1:0] pick_onehot;

  assign pick_mask[0] = ready;
  assign replay_valid = |ready;
  assign replay_slot = encode(pick_onehot[0]);
  assign replay_request = request[replay_slot];

  kok_lbuf_lru #(
      .ENTRIES(ENTRIES),
      .TOUCHES(1),
      .PICKS  (1)
  ) u_age (
      .clk        (clk),
      .rst        (rst),
      .touch_valid(park_new),
      .touch_idx  (free_slot),
      .pick_mask  (pick_mask),
      .pick_onehot(pick_onehot)
  );

  // UPDATE
  logic [SLOT_W-1:0] park_target;

  assign park_target = park_replay ? park_slot : free_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid     <= '0;
      in_flight <= '0;
      write     <= '0;
      woken     <= '0;
    end else begin
      woken <= woken | wake_match;
      if (replay_take) in_flight[replay_slot] <= 1'b1;
      if (done_valid) begin
        valid[done_slot]     <= 1'b0;
        in_flight[done_slot] <= 1'b0;
      end
      if (park_valid) begin
        valid[park_target]     <= 1'b1;
        in_flight[park_target] <= 1'b0;
        write[park_target]     <= park_write;
        woken[park_target]     <= park_woken;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_valid) begin
      line[park_target]    <= park_line;
      request[park_target] <= park_request;
    end
  end

endmodule
