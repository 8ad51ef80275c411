// Bank port assertions of every lane.
module kok_lane_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned READERS = 10,
    parameter int unsigned WRITERS = 3
) (
    input logic                    clk,
    input logic                    rst,
    input logic      [READERS-1:0] rd_valid,
    input logic      [ BANK_W-1:0] rd_bank   [  READERS],
    input logic      [WRITERS-1:0] wr_valid,
    input logic      [ PREG_W-1:0] wr_preg   [  WRITERS],
    input logic      [WRITERS-1:0] wr_beat,
    input logic                    zero_valid,
    input pipe_cmd_t               pipe_cmd  [INT_PIPES]
);

  logic [2:0] reads_per_bank [BANKS];
  logic [1:0] writes_per_bank[BANKS];

  always_comb begin
    for (int unsigned k = 0; k < BANKS; k++) begin
      reads_per_bank[k]  = '0;
      writes_per_bank[k] = '0;
      for (int unsigned i = 0; i < READERS; i++) begin
        if (rd_valid[i] && rd_bank[i] == BANK_W'(k)) reads_per_bank[k] += 3'd1;
      end
      for (int unsigned i = 0; i < WRITERS; i++) begin
        if (wr_valid[i] && bank_of(wr_preg[i], wr_beat[i]) == BANK_W'(k)) begin
          writes_per_bank[k] += 2'd1;
        end
      end
    end
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    a_read_ports :
    assert property (@(posedge clk) disable iff (rst) reads_per_bank[k] <= 3'(READ_PORTS));

    a_one_write :
    assert property (@(posedge clk) disable iff (rst) writes_per_bank[k] <= 2'd1);
  end

  a_zeroing_alone :
  assert property (@(posedge clk) disable iff (rst) zero_valid |-> wr_valid == '0);

  // Only the element-wise ops below have a datapath in the lanes.
  for (genvar p = 0; p < INT_PIPES; p++) begin : g_pipe
    a_supported_op :
    assert property (@(posedge clk) disable iff (rst)
        pipe_cmd[p].valid |-> pipe_cmd[p].op inside {OP_ADD, OP_SUB, OP_RSUB, OP_AND, OP_OR,
            OP_XOR, OP_SLL, OP_SRL, OP_SRA, OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_MERGE, OP_MV});
  end

endmodule

bind kok_lane kok_lane_check #(
    .READERS(READERS),
    .WRITERS(WRITERS)
) u_lane_check (
    .clk       (clk),
    .rst       (rst),
    .rd_valid  (rd_valid),
    .rd_bank   (rd_bank),
    .wr_valid  (wr_valid),
    .wr_preg   (wr_preg),
    .wr_beat   (wr_beat),
    .zero_valid(cmd.zero_valid),
    .pipe_cmd  (cmd.pipe_cmd)
);
