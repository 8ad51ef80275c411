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
    input pipe_cmd_t               pipe_cmd  [INT_PIPES],
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_cmd_t               mac_cmd,
    input pipe_cmd_t               div_cmd
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [2:0] reads_per_bank [BANKS];
  logic [2:0] writes_per_bank[BANKS];

  always_comb begin
    for (int unsigned k = 0; k < BANKS; k++) begin
      reads_per_bank[k]  = '0;
      writes_per_bank[k] = '0;
      for (int unsigned i = 0; i < READERS; i++) begin
        if (rd_valid[i] && rd_bank[i] == BANK_W'(k)) reads_per_bank[k] += 3'd1;
      end
      for (int unsigned i = 0; i < WRITERS; i++) begin
        if (wr_valid[i] && bank_of(wr_preg[i], wr_beat[i]) == BANK_W'(k)) begin
          writes_per_bank[k] += 3'd1;
        end
      end
    end
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    a_read_ports :
    assert property (@(posedge clk) disable iff (rst) reads_per_bank[k] <= 3'(READ_PORTS));

    a_one_write :
    assert property (@(posedge clk) disable iff (rst) writes_per_bank[k] <= 3'd1);
  end

  a_zeroing_alone :
  assert property (@(posedge clk) disable iff (rst) zero_valid |-> wr_valid == '0);

  // Only the ops below have a datapath behind each pipe.
  a_alu_op :
  assert property (@(posedge clk) disable iff (rst)
      pipe_cmd[PIPE_ALU].valid |-> pipe_cmd[PIPE_ALU].op inside {OP_ADD, OP_SUB, OP_RSUB, OP_AND,
          OP_OR, OP_XOR, OP_SLL, OP_SRL, OP_SRA, OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_MERGE, OP_MV,
          OP_MVNR, OP_ADC, OP_SBC, OP_ID, OP_MV_S_X, OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR,
          OP_MNOR, OP_MORN, OP_MXNOR, OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE,
          OP_MSGTU, OP_MSGT, OP_MADC, OP_MSBC, OP_ZEXT2, OP_ZEXT4, OP_ZEXT8, OP_SEXT2, OP_SEXT4,
          OP_SEXT8, OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WADDU_W, OP_WADD_W, OP_WSUBU_W,
          OP_WSUB_W, OP_NSRL, OP_NSRA});

  a_fxp_op :
  assert property (@(posedge clk) disable iff (rst)
      pipe_cmd[PIPE_FXP].valid |-> pipe_cmd[PIPE_FXP].op inside {OP_ADD, OP_SUB, OP_RSUB, OP_AND,
          OP_OR, OP_XOR, OP_SLL, OP_SRL, OP_SRA, OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_MERGE, OP_MV,
          OP_MVNR, OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB,
          OP_SSRL, OP_SSRA, OP_NCLIPU, OP_NCLIP});

  a_mac_op :
  assert property (@(posedge clk) disable iff (rst)
      mac_cmd.valid |-> mac_cmd.op inside {OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU, OP_MACC, OP_NMSAC,
          OP_MADD, OP_NMSUB, OP_SMUL, OP_WMUL, OP_WMULU, OP_WMULSU, OP_WMACCU, OP_WMACC,
          OP_WMACCSU, OP_WMACCUS});

  a_div_op :
  assert property (@(posedge clk) disable iff (rst)
      div_cmd.valid |-> div_cmd.op inside {OP_DIVU, OP_DIV, OP_REMU, OP_REM});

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
    .pipe_cmd  (cmd.pipe_cmd),
    .mac_cmd   (cmd.mac_cmd),
    .div_cmd   (cmd.div_cmd)
);
