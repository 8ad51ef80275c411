// Decode and sequencer, from dispatched instructions to renamed-order micro-ops.
module kok_sequencer
  import kok_pkg::*;
  import kok_seq_pkg::*;
(
    input logic clk,
    input logic rst,

    // DISPATCH
    input  logic            dispatch_valid,
    output logic            dispatch_ready,
    input  logic [    31:0] dispatch_insn,
    input  logic [XLEN-1:0] dispatch_rs1,
    input  logic [XLEN-1:0] dispatch_rs2,
    input  logic [     7:0] dispatch_vtype,
    input  logic            dispatch_vill,
    input  logic [VL_W-1:0] dispatch_vl,
    input  logic [VL_W-1:0] dispatch_vstart,
    input  logic [     1:0] dispatch_vxrm,
    input  logic            dispatch_epoch,

    kok_uop_if.source uop_out,
    kok_ctrl_if.seq   ctrl
);

  localparam int unsigned DISPATCH_DEPTH = 2;

  typedef struct packed {
    logic [31:0]     insn;
    logic [XLEN-1:0] rs1;
    logic [XLEN-1:0] rs2;
    vtype_t          vtype;
    logic            vill;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] vstart;
    vxrm_e           vxrm;
  } dispatch_t;

  // TRAP AND EPOCH STATE
  logic epoch;
  logic trap_wait;  // illegal instruction sent, waiting for trap_taken
  logic illegal_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch     <= 1'b0;
      trap_wait <= 1'b0;
    end else begin
      if (ctrl.trap_taken) epoch <= !epoch;
      if (ctrl.squash || ctrl.trap_taken) trap_wait <= 1'b0;
      else if (illegal_taken) trap_wait <= 1'b1;
    end
  end

  // DISPATCH QUEUE
  dispatch_t                                dispatch_in;
  dispatch_t                                dispatch_head;
  logic                                     queue_push_ready;
  logic                                     queue_push;
  logic                                     queue_valid;
  logic                                     queue_pop;
  logic                                     queue_flush;
  logic      [$clog2(DISPATCH_DEPTH+1)-1:0] queue_count;

  assign dispatch_ready = !rst && ctrl.init_done && !ctrl.trap_hold && !trap_wait
                       && queue_push_ready;

  // A dispatch from the previous epoch is accepted and dropped here.
  assign queue_push = dispatch_valid && dispatch_ready && dispatch_epoch == epoch;

  assign dispatch_in = '{
          insn: dispatch_insn,
          rs1: dispatch_rs1,
          rs2: dispatch_rs2,
          vtype: vtype_t'(dispatch_vtype),
          vill: dispatch_vill,
          vl: dispatch_vl,
          vstart: dispatch_vstart,
          vxrm: vxrm_e'(dispatch_vxrm)
      };

  // Younger instructions queued behind an illegal one are dropped with it,
  // because the trap discards them on the core side as well.
  assign queue_flush = ctrl.squash || illegal_taken;

  kok_fifo #(
      .WIDTH($bits(dispatch_t)),
      .DEPTH(DISPATCH_DEPTH)
  ) u_dispatch_queue (
      .clk       (clk),
      .rst       (rst),
      .flush     (queue_flush),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (dispatch_in),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (dispatch_head),
      .count     (queue_count)
  );

  // DECODE
  dec_t decoded;
  logic split_ready;
  logic split_busy;

  kok_decoder u_decoder (
      .insn  (dispatch_head.insn),
      .rs1   (dispatch_head.rs1),
      .rs2   (dispatch_head.rs2),
      .vtype (dispatch_head.vtype),
      .vill  (dispatch_head.vill),
      .vl    (dispatch_head.vl),
      .vstart(dispatch_head.vstart),
      .vxrm  (dispatch_head.vxrm),
      .dec   (decoded)
  );

  assign queue_pop = split_ready && !ctrl.squash;
  assign illegal_taken = queue_valid && queue_pop && decoded.tmpl.illegal;

  // SPLIT
  logic out_valid;

  kok_splitter u_splitter (
      .clk      (clk),
      .rst      (rst),
      .flush    (ctrl.squash),
      .in_valid (queue_valid && !ctrl.squash),
      .in_ready (split_ready),
      .in_dec   (decoded),
      .out_valid(out_valid),
      .out_ready(uop_out.ready),
      .out_uop  (uop_out.uop),
      .busy     (split_busy)
  );

  assign uop_out.valid = out_valid && !ctrl.squash;
  assign ctrl.seq_idle = !queue_valid && !split_busy;

endmodule
