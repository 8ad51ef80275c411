// Write-through path to AXI with in-order write responses.
module kok_lbuf_write
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    // STORE LINES
    output logic                   push_ready,
    input  logic                   push_valid,
    input  logic [LINE_ADDR_W-1:0] push_line,
    input  logic [  LINE_BITS-1:0] push_data,
    input  logic [ LINE_BYTES-1:0] push_strb,

    // ORDERING
    input  logic [LINE_ADDR_W-1:0] load_line,
    output logic                   load_blocked, // a write of the line awaits B

    // ACKNOWLEDGE
    output logic                   ack_valid,
    output logic                   ack_error,
    output logic [LINE_ADDR_W-1:0] ack_line,
    output logic                   ack_last,   // no other write of ack_line remains

    // AXI WRITE
    output logic                   axi_awvalid,
    input  logic                   axi_awready,
    output logic [LINE_ADDR_W-1:0] axi_awline,
    output logic                   axi_wvalid,
    input  logic                   axi_wready,
    output logic [ AXI_DATA_W-1:0] axi_wdata,
    output logic [ AXI_STRB_W-1:0] axi_wstrb,
    output logic                   axi_wlast,
    input  logic                   axi_bvalid,
    output logic                   axi_bready,
    input  logic                   axi_berror
);

  localparam int unsigned LINE_BEATS = AXI_BEATS_PER_LINE;
  localparam int unsigned BEAT_W = (LINE_BEATS > 1) ? $clog2(LINE_BEATS) : 1;
  localparam int unsigned PTR_W = $clog2(WRITES_OUTSTANDING);
  localparam int unsigned COUNT_W = $clog2(WRITES_OUTSTANDING + 1);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // OUTSTANDING WRITES
  // Entries stay until the cycle after B, so a load of the line keeps
  // waiting until an error has removed the line from the buffer.
  logic [WRITES_OUTSTANDING-1:0] valid;
  logic [WRITES_OUTSTANDING-1:0] last;  // youngest write of its line
  logic [LINE_ADDR_W-1:0] line[WRITES_OUTSTANDING];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic aw_ready;
  logic w_ready;
  logic push;
  logic b_q;
  logic b_error_q;

  assign push = push_valid && push_ready;
  assign push_ready = (count < COUNT_W'(WRITES_OUTSTANDING)) && aw_ready && w_ready;

  logic [WRITES_OUTSTANDING-1:0] push_match;

  always_comb begin
    load_blocked = 1'b0;
    for (int unsigned i = 0; i < WRITES_OUTSTANDING; i++) begin
      if (valid[i] && line[i] == load_line) load_blocked = 1'b1;
      push_match[i] = valid[i] && (line[i] == push_line);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
      last  <= '0;
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (b_q) begin
        valid[head] <= 1'b0;
        head        <= (head == PTR_W'(WRITES_OUTSTANDING - 1)) ? '0 : head + 1'b1;
      end
      if (push) begin
        valid[tail] <= 1'b1;
        last        <= (last & ~push_match) | (WRITES_OUTSTANDING'(1) << tail);
        tail        <= (tail == PTR_W'(WRITES_OUTSTANDING - 1)) ? '0 : tail + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(b_q);
    end
  end

  always_ff @(posedge clk) begin
    if (push) line[tail] <= push_line;
  end

  // WRITE RESPONSES
  assign axi_bready = !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      b_q       <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_q       <= axi_bvalid;
      b_error_q <= axi_bvalid && axi_berror;
    end
  end

  assign ack_valid = b_q;
  assign ack_error = b_error_q;
  assign ack_line  = line[head];
  assign ack_last  = b_q && last[head] && !(push && push_line == line[head]);

  // ADDRESS QUEUE
  logic aw_pop_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] aw_count;  // ready is enough here
  logic [QUEUE_COUNT_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kok_fifo #(
      .WIDTH(LINE_ADDR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_queue (
      .clk       (clk),
      .rst       (rst),
      .flush     (1'b0),
      .push_valid(push),
      .push_ready(aw_ready),
      .push_data (push_line),
      .pop_valid (aw_pop_valid),
      .pop_ready (axi_awready),
      .pop_data  (axi_awline),
      .count     (aw_count)
  );

  assign axi_awvalid = aw_pop_valid && !rst;

  // DATA QUEUE
  logic w_pop_valid;
  logic w_pop;
  logic [LINE_BITS-1:0] w_data;
  logic [LINE_BYTES-1:0] w_strb;
  logic [BEAT_W-1:0] w_beat;

  kok_fifo #(
      .WIDTH(LINE_BITS + LINE_BYTES),
      .DEPTH(QUEUE_DEPTH)
  ) u_w_queue (
      .clk       (clk),
      .rst       (rst),
      .flush     (1'b0),
      .push_valid(push),
      .push_ready(w_ready),
      .push_data ({push_data, push_strb}),
      .pop_valid (w_pop_valid),
      .pop_ready (w_pop),
      .pop_data  ({w_data, w_strb}),
      .count     (w_count)
  );

  assign axi_wvalid = w_pop_valid && !rst;
  assign axi_wlast = (w_beat == BEAT_W'(LINE_BEATS - 1));
  assign w_pop = axi_wvalid && axi_wready && axi_wlast;
  assign axi_wdata = w_data[w_beat*AXI_DATA_W+:AXI_DATA_W];
  assign axi_wstrb = w_strb[w_beat*AXI_STRB_W+:AXI_STRB_W];

  always_ff @(posedge clk) begin
    if (rst) w_beat <= '0;
    else if (axi_wvalid && axi_wready) w_beat <= axi_wlast ? '0 : w_beat + 1'b1;
  end

endmodule
