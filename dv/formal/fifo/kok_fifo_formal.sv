// FIFO wrapper against a reference queue, for SymbiYosys and Verilator.
module kok_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
`ifdef FORMAL
    input logic             free_rst,
    input logic             free_flush,
    input logic             free_push_valid,
    input logic             free_pop_ready,
    input logic [WIDTH-1:0] free_push_data,
`endif
    input logic             clk
);

  // STIMULUS
  // The proof leaves every input port free. The simulation draws them at random
  // and raises reset and flush now and then.
  logic rst;
  logic flush;
  logic push_valid;
  logic pop_ready;
  logic [WIDTH-1:0] push_data;
  logic started;

`ifdef FORMAL
  assign rst = free_rst || !started;
  assign flush = free_flush;
  assign push_valid = free_push_valid;
  assign pop_ready = free_pop_ready;
  assign push_data = free_push_data;
`else
  always_ff @(posedge clk) begin
    rst <= !started || ($urandom_range(199) == 0);
    flush <= ($urandom_range(99) == 0);
    push_valid <= $urandom_range(2) != 0;
    pop_ready <= $urandom_range(2) != 0;
    push_data <= WIDTH'($urandom);
  end
`endif

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // DESIGN
  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  kok_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // REFERENCE QUEUE
  logic [WIDTH-1:0] queue[DEPTH];
  logic [COUNT_W-1:0] queue_count;
  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      queue_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pop && i + 1 < DEPTH) queue[i] <= queue[i+1];
      end
      if (push) queue[queue_count-COUNT_W'(pop)] <= push_data;
      queue_count <= queue_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // PROPERTIES
  // Every pushed entry pops exactly once, in order, and the handshakes
  // follow the occupancy.
  logic count_matches;
  logic ready_matches;
  logic valid_matches;
  logic data_matches;

  assign count_matches = count == queue_count;
  assign ready_matches = push_ready == (queue_count < COUNT_W'(DEPTH));
  assign valid_matches = pop_valid == (queue_count != '0);
  assign data_matches = !pop_valid || pop_data == queue[0];

`ifdef FORMAL
  always_comb begin
    if (started) begin
      a_count : assert (count_matches);
      a_ready : assert (ready_matches);
      a_valid : assert (valid_matches);
      a_data : assert (data_matches);
    end
  end

  always_comb begin
    if (started) c_full_pop : cover (queue_count == COUNT_W'(DEPTH) && pop);
  end
`else
  a_count :
  assert property (@(posedge clk) disable iff (!started) count_matches);

  a_ready :
  assert property (@(posedge clk) disable iff (!started) ready_matches);

  a_valid :
  assert property (@(posedge clk) disable iff (!started) valid_matches);

  a_data :
  assert property (@(posedge clk) disable iff (!started) data_matches);
`endif

endmodule
