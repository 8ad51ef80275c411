// Cross-lane unit with the operand network for v0 fragments and scalar moves.
module kok_xlu
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,

    kok_lane_if.xlu    cmd,
    kok_ctrl_if.observer ctrl,
    kok_done_if.source xlu_done,

    input  logic [    LANES*SLICE_BITS-1:0] mask_slices,   // v0 from every lane
    // The scalar move uses lane 0 only, and the permutations that will use
    // the rest of the network are not built.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LANES*LANE_BEAT_BITS-1:0] net_slices,    // network reads
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [              FRAG_W-1:0] mask_fragment, // to every lane

    // mask result packing
    input  logic [LANES*LANE_BYTES-1:0] pack_values,     // flags of every lane, in element order
    input  logic [LANES*LANE_BYTES-1:0] pack_takes,
    output logic [          FRAG_W-1:0] fragment_value,  // to every lane
    output logic [          FRAG_W-1:0] fragment_take
);

  localparam int unsigned SLICE_ELEMS_W = $clog2(SLICE_BITS);
  localparam int unsigned GRAIN_W = $clog2(FRAG_GRAIN);
  localparam int unsigned CHUNKS = SLICE_BITS / FRAG_GRAIN;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);

  // MASK FRAGMENT
  // Every mask bit of one micro-op lies in one lane's slice of v0. The
  // fragment starts at elem_base, a multiple of the micro-op's element count,
  // so it is picked in steps of FRAG_GRAIN bits.
  logic [LANE_W-1:0] frag_lane;
  logic [CHUNK_W-1:0] frag_chunk;
  logic [SLICE_BITS-1:0] lane_slice;
  logic [FRAG_W-1:0] fragment;

  always_ff @(posedge clk) begin
    frag_lane  <= LANE_W'(cmd.mask_cmd.elem_base >> SLICE_ELEMS_W);
    frag_chunk <= CHUNK_W'(cmd.mask_cmd.elem_base[SLICE_ELEMS_W-1:0] >> GRAIN_W);
  end

  assign lane_slice = mask_slices[frag_lane*SLICE_BITS+:SLICE_BITS];
  assign fragment   = FRAG_W'(lane_slice >> (SLICE_ELEMS_W'(frag_chunk) << GRAIN_W));

  always_ff @(posedge clk) begin
    mask_fragment <= fragment;
  end

  // MASK RESULT PACK
  // A compare or carry-out micro-op in the ALU pipe hands over the flags of
  // each beat two cycles after its read. Lane l, beat b holds elements from
  // (16l + 8b) / SEW bytes on, so each lane's flags land at that fragment
  // position. The fragment is registered after beat 1 and reaches the lanes
  // in their P2 stage of beat 0.
  logic [1:0] pack_valid;
  logic [1:0] pack_beat;
  sew_e pack_sew[2];
  logic [FRAG_W-1:0] value_acc;
  logic [FRAG_W-1:0] take_acc;
  logic [FRAG_W-1:0] value_placed;
  logic [FRAG_W-1:0] take_placed;

  always_ff @(posedge clk) begin
    if (rst) begin
      pack_valid <= '0;
    end else begin
      pack_valid <= {
        pack_valid[0], cmd.pipe_cmd[PIPE_ALU].valid && mask_result_op(cmd.pipe_cmd[PIPE_ALU].op)
      };
    end
    pack_beat   <= {pack_beat[0], cmd.pipe_cmd[PIPE_ALU].beat};
    pack_sew[0] <= cmd.pipe_cmd[PIPE_ALU].sew;
    pack_sew[1] <= pack_sew[0];
  end

  always_comb begin
    value_placed = '0;
    take_placed  = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned e = 0; e < LANE_BYTES; e++) begin
        int unsigned position;
        position = ((LANE_REG_BYTES * l + LANE_BYTES * int'(pack_beat[1])) >> pack_sew[1]) + e;
        if (e < (LANE_BYTES >> pack_sew[1]) && position < FRAG_W) begin
          value_placed[position] = pack_values[l*LANE_BYTES+e];
          take_placed[position]  = pack_takes[l*LANE_BYTES+e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pack_valid[1] && !pack_beat[1]) begin
      value_acc <= value_placed;
      take_acc  <= take_placed;
    end
    if (pack_valid[1] && pack_beat[1]) begin
      fragment_value <= value_acc | value_placed;
      fragment_take  <= take_acc | take_placed;
    end
  end

  // SCALAR MOVE
  // Element 0 of every register sits in lane 0, beat 0.
  logic read_valid;
  sew_e read_sew;
  logic [ROB_IDX_W-1:0] read_rob_idx;
  logic [XLEN-1:0] element;
  logic done_valid;
  logic [ROB_IDX_W-1:0] done_rob_idx;
  logic [XLEN-1:0] done_scalar;

  always_ff @(posedge clk) begin
    if (rst || ctrl.squash) read_valid <= 1'b0;
    else read_valid <= cmd.net_cmd.valid && cmd.net_cmd.op == OP_MV_X_S;
    read_sew <= cmd.net_cmd.sew;
    read_rob_idx <= cmd.net_cmd.rob_idx;
  end

  always_comb begin
    unique case (read_sew)
      SEW_8:   element = XLEN'(signed'(net_slices[7:0]));
      SEW_16:  element = XLEN'(signed'(net_slices[15:0]));
      SEW_32:  element = XLEN'(signed'(net_slices[31:0]));
      default: element = net_slices[XLEN-1:0];
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst || ctrl.squash) done_valid <= 1'b0;
    else done_valid <= read_valid;
    done_rob_idx <= read_rob_idx;
    done_scalar  <= element;
  end

  assign xlu_done.valid = done_valid && !ctrl.squash;
  assign xlu_done.done  = '{rob_idx: done_rob_idx, vxsat: 1'b0, scalar: done_scalar};

endmodule
