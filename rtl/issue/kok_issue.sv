// Issue unit with register readiness and bank slot reservation for the lanes.
module kok_issue
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned ARITH_DEPTH = 8,
    parameter int unsigned XLU_DEPTH   = 4,
    parameter int unsigned MEM_DEPTH   = 8
) (
    input logic clk,
    input logic rst,

    kok_issue_in_if.issue issue_in,
    kok_ctrl_if.issue     ctrl,
    kok_preg_if.issue     preg,
    kok_mem_uop_if.issue  mem_uop,
    kok_vrf_if.vrf        vrf,
    kok_done_if.source    arith_done,
    kok_lane_if.issue     lanes,

    input logic [DLEN-1:0] lane_rd_data  // load-store unit reads, every lane
);

  // Record of a micro-op in an integer pipe, indexed from its first read.
  typedef struct packed {
    logic                 valid;
    logic                 dst_valid;
    logic [PREG_W-1:0]    pdst;
    logic                 report;     // exec_commit and not squashed
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [PHYS_REGS-1:0] pregs;
  } flight_t;

  // RESET ZEROING
  logic zeroing;
  logic [ROW_W-1:0] zero_row;
  logic init_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      zeroing   <= 1'b1;
      zero_row  <= '0;
      init_done <= 1'b0;
    end else if (zeroing) begin
      zero_row <= zero_row + 1'b1;
      if (zero_row == ROW_W'(BANK_DEPTH - 1)) begin
        zeroing   <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign lanes.zero_valid = zeroing && !rst;
  assign lanes.zero_row   = zero_row;
  assign ctrl.init_done   = init_done;

  // ENQUEUE
  queue_e in_queue;
  logic [QUEUES-1:0] queue_space;
  logic [QUEUES-1:0] push;
  logic in_accept;

  assign in_queue = unit_queue(issue_in.ruop.uop.unit);

  // A micro-op presented during a squash is refused rather than dropped, so
  // the handshake never shows a transfer that did not happen.
  assign issue_in.queue_ready = (init_done && !ctrl.squash) ? queue_space : '0;

  always_comb begin
    push = '0;
    push[in_queue] = issue_in.valid && issue_in.queue_ready[in_queue]
        && issue_in.ruop.uop.unit != UNIT_NONE;
  end

  assign in_accept = |push;

  // The multiply and divide pipes are not built, so their queue never accepts.
  assign queue_space[QUEUE_MUL] = 1'b0;

  // READINESS
  logic [PHYS_REGS-1:0] preg_ready;
  logic [PHYS_REGS-1:0] written;
  logic [PHYS_REGS-1:0] alloc_pregs;
  logic [PHYS_REGS-1:0] wake_pregs;
  logic [PHYS_REGS-1:0] finish_pregs;
  logic [PHYS_REGS-1:0] load_done_pregs;
  logic [PHYS_REGS-1:0] load_late_pregs;
  logic load_done_late;
  logic [PREG_W-1:0] load_done_late_preg;
  flight_t flight[FLIGHT_STAGES];

  assign alloc_pregs = preg_bit(in_accept && issue_in.ruop.uop.dst_valid, issue_in.ruop.pdst);
  assign wake_pregs = preg_bit(
      flight[FLIGHT_WAKE].valid && flight[FLIGHT_WAKE].dst_valid, flight[FLIGHT_WAKE].pdst
  );
  assign load_done_pregs = preg_bit(vrf.done_valid && init_done, vrf.done_preg);
  assign load_late_pregs = preg_bit(load_done_late, load_done_late_preg);

  // A register written by the load-store unit is marked written one cycle
  // after done, because its last write may still be landing in the bank.
  assign finish_pregs = preg_bit(
      flight[FLIGHT_LAST_WRITE].valid && flight[FLIGHT_LAST_WRITE].dst_valid,
      flight[FLIGHT_LAST_WRITE].pdst
  ) | load_late_pregs;

  always_ff @(posedge clk) begin
    if (rst) begin
      preg_ready <= '1;
      written <= '1;
      load_done_late <= 1'b0;
      load_done_late_preg <= '0;
    end else begin
      preg_ready <= (preg_ready & ~alloc_pregs) | wake_pregs | load_done_pregs;
      written <= (written & ~alloc_pregs) | finish_pregs;
      load_done_late <= vrf.done_valid && init_done;
      load_done_late_preg <= vrf.done_preg;
    end
  end

  assign mem_uop.written = written;

  // BANK SLOT TABLE
  bank_slots_t slots_used;
  bank_slots_t slots_with_net;
  bank_slots_t net_want;
  bank_slots_t arith_want;
  logic select_enable;

  assign select_enable = init_done && !ctrl.squash;

  // QUEUES
  logic arith_sel;
  ruop_t arith_sel_ruop;
  logic arith_sel_masked;
  logic arith_sel_pipe;
  bank_slots_t arith_sel_slots;
  logic r0_pipe;
  logic r0_claimed;
  logic [PHYS_REGS-1:0] arith_pregs;

  kok_issue_arith_queue #(
      .DEPTH(ARITH_DEPTH)
  ) u_arith_queue (
      .clk           (clk),
      .rst           (rst),
      .squash        (ctrl.squash),
      .commit_valid  (ctrl.commit_valid),
      .commit_rob_idx(ctrl.commit_rob_idx),
      .push          (push[QUEUE_ARITH]),
      .push_ruop     (issue_in.ruop),
      .push_ready    (queue_space[QUEUE_ARITH]),
      .select_enable (select_enable),
      .preg_ready    (preg_ready),
      .slots_used    (slots_with_net),
      .r0_pipe       (r0_pipe),
      .r0_claimed    (r0_claimed),
      .sel_valid     (arith_sel),
      .sel_ruop      (arith_sel_ruop),
      .sel_masked    (arith_sel_masked),
      .sel_pipe      (arith_sel_pipe),
      .sel_slots     (arith_sel_slots),
      .pregs         (arith_pregs)
  );

  logic xlu_head_valid;
  ruop_t xlu_head;
  logic xlu_sel;
  logic [PHYS_REGS-1:0] xlu_pregs;

  kok_issue_fifo #(
      .DEPTH(XLU_DEPTH)
  ) u_xlu_queue (
      .clk           (clk),
      .rst           (rst),
      .squash        (ctrl.squash),
      .commit_valid  (ctrl.commit_valid),
      .commit_rob_idx(ctrl.commit_rob_idx),
      .push          (push[QUEUE_XLU]),
      .push_ruop     (issue_in.ruop),
      .push_ready    (queue_space[QUEUE_XLU]),
      .head_valid    (xlu_head_valid),
      .head_ruop     (xlu_head),
      .pop           (xlu_sel),
      .pregs         (xlu_pregs)
  );

  logic mem_pop;
  logic [PHYS_REGS-1:0] mem_pregs;

  kok_issue_fifo #(
      .DEPTH(MEM_DEPTH)
  ) u_mem_queue (
      .clk           (clk),
      .rst           (rst),
      .squash        (ctrl.squash),
      .commit_valid  (ctrl.commit_valid),
      .commit_rob_idx(ctrl.commit_rob_idx),
      .push          (push[QUEUE_MEM]),
      .push_ruop     (issue_in.ruop),
      .push_ready    (queue_space[QUEUE_MEM]),
      .head_valid    (mem_uop.valid),
      .head_ruop     (mem_uop.ruop),
      .pop           (mem_pop),
      .pregs         (mem_pregs)
  );

  assign mem_pop = mem_uop.valid && mem_uop.ready;

  // CROSS-LANE SELECT
  // The cross-lane head takes its read slot ahead of the integer pipes, so
  // the in-order queue never waits behind a stream of integer micro-ops.
  assign xlu_sel = select_enable && xlu_head_valid && preg_ready[xlu_head.psrc2] && slots_fit(
      slots_used, net_slots(xlu_head)
  );
  assign net_want = xlu_sel ? net_slots(xlu_head) : '0;
  assign slots_with_net = slots_add(slots_used, net_want);
  assign arith_want = arith_sel ? arith_sel_slots : '0;

  always_ff @(posedge clk) begin
    if (rst) slots_used <= '0;
    else slots_used <= slots_advance(slots_add(slots_with_net, arith_want));
  end

  // PIPE SEQUENCING
  // Pipe r0_pipe reads its first beat next cycle. The pipes alternate, so an
  // instruction's micro-ops alternate between them and their banks never meet.
  logic mask_hold_valid;
  logic mask_hold_pipe;
  ruop_t mask_hold;
  logic [INT_PIPES-1:0] pipe_start;
  ruop_t start_ruop;
  pipe_cmd_t pipe_cmd[INT_PIPES];
  mask_cmd_t mask_cmd;
  net_cmd_t net_cmd;

  assign start_ruop = mask_hold_valid ? mask_hold : arith_sel_ruop;

  always_comb begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      pipe_start[p] = (arith_sel && !arith_sel_masked && arith_sel_pipe == 1'(p))
          || (mask_hold_valid && mask_hold_pipe == 1'(p));
    end
  end

  function automatic pipe_cmd_t make_cmd(ruop_t ruop);
    pipe_cmd_t cmd;
    cmd.valid = 1'b1;
    cmd.beat = 1'b0;
    cmd.op = ruop.uop.op;
    cmd.sew = ruop.uop.sew;
    cmd.vxrm = ruop.uop.vxrm;
    cmd.vl = ruop.uop.vl;
    cmd.vstart = ruop.uop.vstart;
    cmd.elem_base = ruop.uop.elem_base;
    cmd.use_scalar = ruop.uop.use_scalar;
    cmd.scalar = ruop.uop.scalar;
    cmd.src1_valid = ruop.uop.src1_valid && !ruop.uop.use_scalar;
    cmd.src2_valid = ruop.uop.src2_valid;
    cmd.old_valid = ruop.uop.old_valid;
    cmd.mask_valid = ruop.uop.mask_valid;
    cmd.psrc1 = ruop.psrc1;
    cmd.psrc2 = ruop.psrc2;
    cmd.pold = ruop.pold;
    cmd.pdst = ruop.pdst;
    return cmd;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      r0_pipe <= 1'(PIPE_FXP);
      r0_claimed <= 1'b0;
      mask_hold_valid <= 1'b0;
      for (int unsigned p = 0; p < INT_PIPES; p++) pipe_cmd[p].valid <= 1'b0;
      mask_cmd.valid <= 1'b0;
      net_cmd.valid  <= 1'b0;
    end else begin
      r0_pipe <= !r0_pipe;
      r0_claimed <= arith_sel && arith_sel_masked;
      mask_hold_valid <= arith_sel && arith_sel_masked;
      mask_cmd.valid <= arith_sel && arith_sel_masked;
      net_cmd.valid <= xlu_sel;
      for (int unsigned p = 0; p < INT_PIPES; p++) begin
        if (pipe_cmd[p].valid && !pipe_cmd[p].beat) pipe_cmd[p].beat <= 1'b1;
        else if (pipe_start[p]) pipe_cmd[p] <= make_cmd(start_ruop);
        else pipe_cmd[p].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    mask_hold <= arith_sel_ruop;
    mask_hold_pipe <= arith_sel_pipe;
    mask_cmd.preg <= arith_sel_ruop.pmask;
    mask_cmd.elem_base <= arith_sel_ruop.uop.elem_base;
    net_cmd.op <= xlu_head.uop.op;
    net_cmd.sew <= xlu_head.uop.sew;
    net_cmd.preg <= xlu_head.psrc2;
    net_cmd.beat <= 1'b0;
    net_cmd.rob_idx <= xlu_head.rob_idx;
  end

  assign lanes.pipe_cmd = pipe_cmd;
  assign lanes.mask_cmd = mask_cmd;
  assign lanes.net_cmd  = net_cmd;

  // FLIGHT RECORD
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned s = 0; s < FLIGHT_STAGES; s++) flight[s] <= '0;
    end else begin
      flight[0].valid <= |pipe_start;
      flight[0].dst_valid <= start_ruop.uop.dst_valid;
      flight[0].pdst <= start_ruop.pdst;
      flight[0].report <= (|pipe_start) && start_ruop.uop.exec_commit && !ctrl.squash;
      flight[0].rob_idx <= start_ruop.rob_idx;
      flight[0].pregs <= (|pipe_start) ? ruop_pregs(start_ruop) : '0;
      for (int unsigned s = 1; s < FLIGHT_STAGES; s++) begin
        flight[s] <= flight[s-1];
        if (ctrl.squash) flight[s].report <= 1'b0;
      end
    end
  end

  // EXECUTION DONE
  // No supported integer op sets vxsat yet, so a report carries it clear.
  logic done_valid;
  logic [ROB_IDX_W-1:0] done_rob_idx;

  always_ff @(posedge clk) begin
    if (rst) done_valid <= 1'b0;
    else
      done_valid <= flight[FLIGHT_LAST_WRITE].valid && flight[FLIGHT_LAST_WRITE].report
          && !ctrl.squash;
    done_rob_idx <= flight[FLIGHT_LAST_WRITE].rob_idx;
  end

  assign arith_done.valid = done_valid && !ctrl.squash;
  assign arith_done.done  = '{rob_idx: done_rob_idx, vxsat: 1'b0, scalar: '0};

  // LOAD-STORE UNIT PORT
  logic [VRF_READ_LATENCY-1:0] rd_pending;

  assign vrf.rd_ready = init_done && slots_used.reads[0][bank_of(
      vrf.rd_preg, vrf.rd_beat
  )] < port_count_t'(READ_PORTS);
  assign vrf.wr_ready = init_done && !slots_used.writes[1][bank_of(vrf.wr_preg, vrf.wr_beat)];

  assign lanes.vrf_rd_valid = vrf.rd_valid && vrf.rd_ready;
  assign lanes.vrf_rd_preg = vrf.rd_preg;
  assign lanes.vrf_rd_beat = vrf.rd_beat;
  assign lanes.vrf_wr_valid = vrf.wr_valid && vrf.wr_ready;
  assign lanes.vrf_wr_preg = vrf.wr_preg;
  assign lanes.vrf_wr_beat = vrf.wr_beat;
  assign lanes.vrf_wr_data = vrf.wr_data;
  assign lanes.vrf_wr_strb = vrf.wr_strb;

  always_ff @(posedge clk) begin
    if (rst) rd_pending <= '0;
    else rd_pending <= {rd_pending[VRF_READ_LATENCY-2:0], vrf.rd_valid && vrf.rd_ready};
  end

  assign vrf.rd_data_valid = rd_pending[VRF_READ_LATENCY-1];
  assign vrf.rd_data = lane_rd_data;

  // BUSY REGISTERS
  always_comb begin
    preg.issue_busy = arith_pregs | xlu_pregs | mem_pregs;
    if (mask_hold_valid) preg.issue_busy |= ruop_pregs(mask_hold);
    if (net_cmd.valid) preg.issue_busy |= preg_bit(1'b1, net_cmd.preg);
    for (int unsigned s = 0; s < FLIGHT_STAGES; s++) preg.issue_busy |= flight[s].pregs;

    // A loaded register stays busy until written is set a cycle after done,
    // so rename cannot hand it out while that late update is pending.
    preg.issue_busy |= load_done_pregs | load_late_pregs;
  end

endmodule
