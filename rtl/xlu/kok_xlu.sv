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

  // NETWORK BEATS
  // A beat read in cycle c leaves the banks in c+1 and reaches its engine
  // from a register in c+2. Each beat carries its engine, because the first
  // beat of the next micro-op can follow the last beat of the previous one.
  logic read_valid;
  xlu_engine_e read_engine;
  sew_e read_sew;
  logic [ROB_IDX_W-1:0] read_rob_idx;
  logic beat_valid;
  xlu_engine_e beat_engine;
  sew_e beat_sew;
  logic [ROB_IDX_W-1:0] beat_rob_idx;
  logic [DLEN-1:0] beat_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      read_valid <= cmd.net_cmd.valid;
      beat_valid <= read_valid;
    end
    read_engine <= xlu_engine(cmd.net_cmd.op);
    read_sew <= cmd.net_cmd.sew;
    read_rob_idx <= cmd.net_cmd.rob_idx;
    beat_engine <= read_engine;
    beat_sew <= read_sew;
    beat_rob_idx <= read_rob_idx;
    beat_data <= net_slices;
  end

  // ENGINES
  logic [XLU_ENGINES-1:0] engine_cmd;
  logic [XLU_ENGINES-1:0] engine_cmd_ready;
  logic [XLU_ENGINES-1:0] engine_in;
  logic [XLU_ENGINES-1:0] engine_in_ready;
  logic [XLU_ENGINES-1:0] engine_out_valid;
  logic [XLU_ENGINES-1:0] engine_out_ready;
  logic [XLU_ENGINES-1:0] engine_out_beat;
  logic [DLEN-1:0] engine_out_data[XLU_ENGINES];
  logic mask_done_valid;
  logic [ROB_IDX_W-1:0] mask_done_rob_idx;
  logic [XLEN-1:0] mask_done_scalar;
  uop_t cmd_uop;

  assign cmd_uop = cmd.xlu_cmd_ruop.uop;

  always_comb begin
    for (int unsigned e = 0; e < XLU_ENGINES; e++) begin
      engine_cmd[e] = cmd.xlu_cmd_valid && xlu_engine(cmd_uop.op) == xlu_engine_e'(e);
      engine_in[e]  = beat_valid && beat_engine == xlu_engine_e'(e);
    end
  end

  // A squash does not flush the engines. A result of a committed micro-op
  // can wait in an engine behind which a squashed one is being captured, so
  // every micro-op runs to its end, and only scalar results are dropped.
  kok_xlu_perm u_perm (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .cmd_valid(engine_cmd[XLU_PERM]),
      .cmd_ready(engine_cmd_ready[XLU_PERM]),
      .cmd_uop  (cmd_uop),
      .in_valid (engine_in[XLU_PERM]),
      .in_ready (engine_in_ready[XLU_PERM]),
      .in_data  (beat_data),
      .out_valid(engine_out_valid[XLU_PERM]),
      .out_ready(engine_out_ready[XLU_PERM]),
      .out_beat (engine_out_beat[XLU_PERM]),
      .out_data (engine_out_data[XLU_PERM])
  );

  kok_xlu_reduce u_reduce (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .cmd_valid(engine_cmd[XLU_REDUCE]),
      .cmd_ready(engine_cmd_ready[XLU_REDUCE]),
      .cmd_uop  (cmd_uop),
      .in_valid (engine_in[XLU_REDUCE]),
      .in_ready (engine_in_ready[XLU_REDUCE]),
      .in_data  (beat_data),
      .out_valid(engine_out_valid[XLU_REDUCE]),
      .out_ready(engine_out_ready[XLU_REDUCE]),
      .out_beat (engine_out_beat[XLU_REDUCE]),
      .out_data (engine_out_data[XLU_REDUCE])
  );

  kok_xlu_maskops u_maskops (
      .clk         (clk),
      .rst         (rst),
      .flush       (1'b0),
      .cmd_valid   (engine_cmd[XLU_MASK]),
      .cmd_ready   (engine_cmd_ready[XLU_MASK]),
      .cmd_uop     (cmd_uop),
      .cmd_rob_idx (cmd.xlu_cmd_ruop.rob_idx),
      .in_valid    (engine_in[XLU_MASK]),
      .in_ready    (engine_in_ready[XLU_MASK]),
      .in_data     (beat_data),
      .out_valid   (engine_out_valid[XLU_MASK]),
      .out_ready   (engine_out_ready[XLU_MASK]),
      .out_beat    (engine_out_beat[XLU_MASK]),
      .out_data    (engine_out_data[XLU_MASK]),
      .done_valid  (mask_done_valid),
      .done_rob_idx(mask_done_rob_idx),
      .done_scalar (mask_done_scalar)
  );

  // SCALAR MOVE
  // vmv.x.s reads beat 0 of vs2, which holds element 0 in lane 0.
  logic move_pending;
  logic move_valid;
  logic move_drop;
  logic [ROB_IDX_W-1:0] move_rob_idx;
  logic [XLEN-1:0] move_scalar;
  logic [XLEN-1:0] element;
  logic move_leave;

  always_comb begin
    unique case (beat_sew)
      SEW_8:   element = XLEN'(signed'(beat_data[7:0]));
      SEW_16:  element = XLEN'(signed'(beat_data[15:0]));
      SEW_32:  element = XLEN'(signed'(beat_data[31:0]));
      default: element = beat_data[XLEN-1:0];
    endcase
  end

  // The mask engine's scalar has no ready, so a scalar move waits for it.
  assign move_leave = move_valid && (move_drop || !mask_done_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      move_pending <= 1'b0;
      move_valid <= 1'b0;
    end else begin
      if (engine_cmd[XLU_MOVE]) move_pending <= 1'b1;
      else if (move_leave) move_pending <= 1'b0;
      if (engine_in[XLU_MOVE]) move_valid <= 1'b1;
      else if (move_leave) move_valid <= 1'b0;
    end
    if (engine_cmd[XLU_MOVE]) begin
      move_drop <= cmd.xlu_cmd_drop || ctrl.squash;
    end else if (ctrl.squash) begin
      move_drop <= 1'b1;
    end
    if (engine_in[XLU_MOVE]) begin
      move_scalar  <= element;
      move_rob_idx <= beat_rob_idx;
    end
  end

  assign engine_cmd_ready[XLU_MOVE] = !rst && !move_pending;
  assign engine_in_ready[XLU_MOVE] = move_pending && !move_valid;
  assign engine_out_valid[XLU_MOVE] = 1'b0;
  assign engine_out_beat[XLU_MOVE] = 1'b0;
  assign engine_out_data[XLU_MOVE] = '0;

  // RECORDS
  // Each engine finishes its micro-ops in order, so a two-entry queue per
  // engine names the destination of its next result and whether a squash
  // has dropped its scalar.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              drop;
    logic [PREG_W-1:0] pdst;
  } record_t;

  localparam int unsigned RECORDS = 2;

  record_t records[XLU_ENGINES][RECORDS];
  record_t records_next[XLU_ENGINES][RECORDS];
  logic [XLU_ENGINES-1:0] record_pop;

  always_comb begin
    for (int unsigned e = 0; e < XLU_ENGINES; e++) begin
      record_pop[e] = engine_out_valid[e] && engine_out_ready[e] && engine_out_beat[e];
    end
    record_pop[XLU_MASK] = record_pop[XLU_MASK] || mask_done_valid;
    record_pop[XLU_MOVE] = move_leave;
  end

  always_comb begin
    for (int unsigned e = 0; e < XLU_ENGINES; e++) begin
      record_t incoming;
      incoming.valid = 1'b1;
      incoming.write = cmd_uop.dst_valid;
      incoming.drop = cmd.xlu_cmd_drop || ctrl.squash;
      incoming.pdst = cmd.xlu_cmd_ruop.pdst;
      records_next[e] = records[e];
      if (record_pop[e]) begin
        records_next[e][0] = records[e][1];
        records_next[e][1] = '0;
      end
      if (ctrl.squash) begin
        for (int unsigned k = 0; k < RECORDS; k++) records_next[e][k].drop = 1'b1;
      end
      if (engine_cmd[e]) begin
        if (records_next[e][0].valid) records_next[e][1] = incoming;
        else records_next[e][0] = incoming;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < XLU_ENGINES; e++) begin
      for (int unsigned k = 0; k < RECORDS; k++) begin
        if (rst) records[e][k] <= '0;
        else records[e][k] <= records_next[e][k];
      end
    end
  end

  // The busy bits are decoded from the next records and registered, so they
  // equal the decode of the records in every cycle and leave a flop.
  logic [PHYS_REGS-1:0] busy_next;

  always_comb begin
    busy_next = '0;
    for (int unsigned e = 0; e < XLU_ENGINES; e++) begin
      for (int unsigned k = 0; k < RECORDS; k++) begin
        busy_next |=
            preg_bit(records_next[e][k].valid && records_next[e][k].write, records_next[e][k].pdst);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) cmd.xlu_busy <= '0;
    else cmd.xlu_busy <= busy_next;
  end

  // Engines are idle in the cycle after this one unless a command is taken
  // now, because only a command makes an idle engine busy.
  always_ff @(posedge clk) begin
    if (rst) cmd.xlu_free <= '0;
    else cmd.xlu_free <= engine_cmd_ready & ~engine_cmd;
  end

  // RESULT WRITES
  // One result at a time asks the issue unit for write slots. The lanes
  // write beat 0 and beat 1 on net_wr, and the engine lets each go as it is
  // written.
  logic write_pending;
  logic write_request;
  xlu_engine_e write_engine;
  logic [PREG_W-1:0] write_preg;
  logic write_pick_valid;
  xlu_engine_e write_pick;

  always_comb begin
    write_pick_valid = 1'b0;
    write_pick = XLU_PERM;
    for (int e = XLU_ENGINES - 1; e >= 0; e--) begin
      if (engine_out_valid[e]) begin
        write_pick_valid = 1'b1;
        write_pick = xlu_engine_e'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_pending <= 1'b0;
      write_request <= 1'b0;
    end else if (!write_pending) begin
      write_pending <= write_pick_valid;
      write_request <= write_pick_valid;
    end else begin
      if (cmd.xlu_wr_grant) write_request <= 1'b0;
      if (cmd.net_wr_valid && cmd.net_wr_beat) write_pending <= 1'b0;
    end
    if (!write_pending) begin
      write_engine <= write_pick;
      write_preg <= records[write_pick][0].pdst;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < XLU_ENGINES; e++) begin
      engine_out_ready[e] = cmd.net_wr_valid && write_engine == xlu_engine_e'(e);
    end
  end

  assign cmd.xlu_wr_request = write_request;
  assign cmd.xlu_wr_preg = write_preg;
  assign cmd.net_wr_data = engine_out_data[write_engine];

  // SCALAR RESULTS
  logic mask_report;
  logic done_valid;
  logic [ROB_IDX_W-1:0] done_rob_idx;
  logic [XLEN-1:0] done_scalar;

  assign mask_report = mask_done_valid && !records[XLU_MASK][0].drop;

  always_ff @(posedge clk) begin
    if (rst) done_valid <= 1'b0;
    else done_valid <= (mask_report || (move_leave && !move_drop)) && !ctrl.squash;
    done_rob_idx <= mask_done_valid ? mask_done_rob_idx : move_rob_idx;
    done_scalar  <= mask_done_valid ? mask_done_scalar : move_scalar;
  end

  assign xlu_done.valid = done_valid && !ctrl.squash;
  assign xlu_done.done  = '{rob_idx: done_rob_idx, vxsat: 1'b0, scalar: done_scalar};

endmodule
