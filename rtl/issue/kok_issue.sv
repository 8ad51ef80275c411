// Issue unit with register readiness and bank slot reservation for the lanes.
module kok_issue
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned ARITH_DEPTH = ARITH_QUEUE_DEPTH,
    parameter int unsigned MUL_DEPTH   = MUL_QUEUE_DEPTH,
    parameter int unsigned XLU_DEPTH   = XLU_QUEUE_DEPTH,
    parameter int unsigned MEM_DEPTH   = MEM_QUEUE_DEPTH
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

    input logic [DLEN-1:0] lane_rd_data,  // load-store unit reads, every lane
    input logic [LANES*SAT_PIPES-1:0] lane_saturated
);

  // Record of a micro-op in an integer pipe, indexed from its first read.
  typedef struct packed {
    logic                 valid;
    logic                 dst_valid;
    logic [PREG_W-1:0]    pdst;
    logic                 pipe;
    logic                 pack;       // mask or narrowing result, written two cycles later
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
  // Rename sends a micro-op only with a credit of its queue, so there is
  // always room. One sent in the squash cycle is dropped, and rename takes
  // its credit back itself.
  queue_e in_queue;
  logic [QUEUES-1:0] queue_space;
  logic [QUEUES-1:0] push;
  logic in_accept;
  logic [QUEUE_CREDIT_W-1:0] leaving[QUEUES];

  assign in_queue = unit_queue(issue_in.ruop.uop.unit);

  always_comb begin
    push = '0;
    push[in_queue] = issue_in.valid && !ctrl.squash && issue_in.ruop.uop.unit != UNIT_NONE;
  end

  assign in_accept = |push;

  // CREDIT RETURN
  always_ff @(posedge clk) begin
    if (rst) begin
      issue_in.credit <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) issue_in.credit[q] <= leaving[q];
    end
  end


  // CROSS-LANE STREAM STATE
  localparam int unsigned STARVE_LIMIT = 4;
  localparam int unsigned STARVE_W = 3;
  localparam int unsigned STREAM_SLOT_W = $clog2(STREAM_SLOTS);
  logic stream_active;
  stream_t stream;
  ruop_t stream_ruop;
  logic stream_beat;
  logic stream_first;
  logic stream_drop;
  logic [STREAM_SLOTS-1:0] stream_rest;
  logic [STREAM_SLOT_W-1:0] stream_slot;
  logic [PREG_W-1:0] stream_preg;
  logic stream_single;
  logic stream_end;
  logic net_go;
  logic net_wr_go;
  logic stream_starving;
  logic stream_hold;
  logic [STARVE_W-1:0] stream_wait;
  logic [STARVE_W-1:0] net_wr_wait;
  logic net_dist_valid;
  logic net_dist_first;
  logic [PREG_W-1:0] net_dist_preg;
  logic net_dist_beat;
  logic [2:0] net_wr_stage;
  logic [PREG_W-1:0] net_wr_stage_preg[3];
  logic [PHYS_REGS-1:0] net_wake_pregs;
  logic [PHYS_REGS-1:0] net_finish_pregs;

  // READINESS
  logic [PHYS_REGS-1:0] preg_ready;
  logic [PHYS_REGS-1:0] written;
  logic [PHYS_REGS-1:0] alloc_pregs;
  logic [PHYS_REGS-1:0] wake_pregs;
  logic [PHYS_REGS-1:0] finish_pregs;
  logic [PHYS_REGS-1:0] load_done_pregs;
  logic load_done;
  logic [PREG_W-1:0] load_done_preg;
  flight_t flight[FLIGHT_STAGES];

  logic [PHYS_REGS-1:0] mul_wake_pregs;
  logic [PHYS_REGS-1:0] mul_finish_pregs;

  assign alloc_pregs = preg_bit(in_accept && issue_in.ruop.uop.dst_valid, issue_in.ruop.pdst);
  assign wake_pregs = preg_bit(
      flight[FLIGHT_WAKE].valid && flight[FLIGHT_WAKE].dst_valid && !flight[FLIGHT_WAKE].pack,
      flight[FLIGHT_WAKE].pdst
  ) | preg_bit(
      flight[PACK_WAKE].valid && flight[PACK_WAKE].dst_valid && flight[PACK_WAKE].pack,
      flight[PACK_WAKE].pdst
  ) | mul_wake_pregs | net_wake_pregs;
  assign load_done_pregs = preg_bit(load_done, load_done_preg);
  assign finish_pregs = preg_bit(
      flight[FLIGHT_LAST_WRITE].valid && flight[FLIGHT_LAST_WRITE].dst_valid
          && !flight[FLIGHT_LAST_WRITE].pack,
      flight[FLIGHT_LAST_WRITE].pdst
  ) | preg_bit(
      flight[PACK_LAST_WRITE].valid && flight[PACK_LAST_WRITE].dst_valid
          && flight[PACK_LAST_WRITE].pack,
      flight[PACK_LAST_WRITE].pdst
  ) | mul_finish_pregs | net_finish_pregs;

  // Load done is registered at the boundary, so a loaded register becomes
  // ready and written one cycle after done, when its last write has landed.
  // An allocation wins over a late set, because rename may reuse the register
  // in that cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      preg_ready <= '1;
      written <= '1;
      load_done <= 1'b0;
      load_done_preg <= '0;
    end else begin
      preg_ready <= (preg_ready | wake_pregs | load_done_pregs) & ~alloc_pregs;
      written <= (written | finish_pregs | load_done_pregs) & ~alloc_pregs;
      load_done <= vrf.done_valid && init_done;
      load_done_preg <= vrf.done_preg;
    end
  end

  assign mem_uop.written = written;

  // BANK SLOT TABLE
  bank_slots_t slots_used;
  bank_slots_t slots_with_net;
  bank_slots_t slots_with_mul;
  bank_slots_t mul_want;
  bank_slots_t post_want;
  logic [1:0] mul_mask_taken;
  logic [1:0] mul_spread_taken;
  logic mask_next;  // v0 read two cycles on, taken by an earlier pick
  logic spread_next;  // spread read two cycles on, taken by an earlier pick
  logic [1:0] mask_busy;
  logic [1:0] spread_busy;
  spread_cmd_t mul_spread_req;
  bank_slots_t slots_next;
  bank_slots_t net_want;
  bank_slots_t arith_want;
  bank_slots_t port_want;
  logic select_enable;

  assign select_enable = init_done && !ctrl.squash;

  // QUEUES
  logic arith_sel;
  ruop_t arith_sel_ruop;
  logic [1:0] arith_sel_delay;
  logic arith_sel_pipe;
  bank_slots_t arith_sel_slots;
  logic r0_pipe;
  logic [LATE_DELAY:0] delay_blocked;
  logic sel_late_q;  // picked last cycle, one cycle late
  logic sel_later_q;  // picked last cycle, two cycles late
  logic sel_later_qq;  // picked two cycles ago, two cycles late
  logic [PHYS_REGS-1:0] arith_pregs;
  logic arith_starving;
  logic mul_starving;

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
      .select_enable (select_enable && !mul_starving && !stream_hold),
      .preg_ready    (preg_ready),
      .slots_used    (slots_with_mul),
      .mask_busy     (mask_busy),
      .spread_busy   (spread_busy),
      .r0_pipe       (r0_pipe),
      .delay_blocked (delay_blocked),
      .sel_valid     (arith_sel),
      .sel_ruop      (arith_sel_ruop),
      .sel_delay     (arith_sel_delay),
      .sel_pipe      (arith_sel_pipe),
      .sel_slots     (arith_sel_slots),
      .pregs         (arith_pregs),
      .leaving       (leaving[QUEUE_ARITH]),
      .starving      (arith_starving)
  );

  logic xlu_head_valid;
  ruop_t xlu_head;
  ruop_t xlu_push_ruop;
  logic xlu_sel;
  logic [PHYS_REGS-1:0] xlu_pregs;

  // The engines merge into the old destination even where vl covers the
  // whole register (elements below a slide offset), so the queue waits for
  // it and holds it busy.
  always_comb begin
    xlu_push_ruop = issue_in.ruop;
    if (stream_of(issue_in.ruop).valid[STREAM_FIXED-1]) xlu_push_ruop.uop.old_valid = 1'b1;
  end

  kok_issue_fifo #(
      .DEPTH(XLU_DEPTH)
  ) u_xlu_queue (
      .clk           (clk),
      .rst           (rst),
      .squash        (ctrl.squash),
      .commit_valid  (ctrl.commit_valid),
      .commit_rob_idx(ctrl.commit_rob_idx),
      .push          (push[QUEUE_XLU]),
      .push_ruop     (xlu_push_ruop),
      .push_ready    (queue_space[QUEUE_XLU]),
      .head_valid    (xlu_head_valid),
      .head_ruop     (xlu_head),
      .pop           (xlu_sel),
      .leaving       (leaving[QUEUE_XLU]),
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
      .leaving       (leaving[QUEUE_MEM]),
      .pregs         (mem_pregs)
  );

  assign mem_pop = mem_uop.valid && mem_uop.ready;

  // CROSS-LANE STREAM
  // The head is selected once its engine is idle and every register it
  // reads is ready. Its registers are then read one beat per cycle, each
  // beat taking a read slot at OFF_NET_READ ahead of the integer pipes.

  always_comb begin
    stream_slot = '0;
    for (int k = STREAM_SLOTS - 1; k >= 0; k--) begin
      if (stream.valid[k]) stream_slot = STREAM_SLOT_W'(k);
    end
    stream_rest = stream.valid & ~(STREAM_SLOTS'(1) << stream_slot);
  end

  assign stream_preg = stream.preg[stream_slot];
  assign stream_single = stream.single[stream_slot];
  assign stream_end = (stream_beat || stream_single) && stream_rest == '0;

  // The engine flags are registered, so they do not yet show a command
  // taken in this cycle.
  assign xlu_sel = select_enable && !arith_starving && !mul_starving && xlu_head_valid
      && !stream_active && !lanes.xlu_cmd_valid
      && lanes.xlu_free[xlu_engine(xlu_head.uop.op)] && all_sources_ready(xlu_head, preg_ready);

  assign net_go = stream_active
      && slots_used.reads[OFF_NET_READ][bank_of(stream_preg, stream_beat)]
      < port_count_t'(READ_PORTS);

  // A stream beat or a result write that has waited STARVE_LIMIT cycles
  // holds the other picks off until the table drains, unless one of them
  // is starving already.
  assign stream_starving = stream_wait == STARVE_W'(STARVE_LIMIT)
      || net_wr_wait == STARVE_W'(STARVE_LIMIT);
  assign stream_hold = stream_starving && !arith_starving && !mul_starving;

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_active <= 1'b0;
      stream_wait <= '0;
      net_wr_wait <= '0;
    end else begin
      if (xlu_sel) stream_active <= 1'b1;
      else if (net_go && stream_end) stream_active <= 1'b0;
      if (!stream_active || net_go) stream_wait <= '0;
      else if (stream_wait != STARVE_W'(STARVE_LIMIT)) stream_wait <= stream_wait + 1'b1;
      if (!lanes.xlu_wr_request || net_wr_go || net_wr_stage[0]) net_wr_wait <= '0;
      else if (net_wr_wait != STARVE_W'(STARVE_LIMIT)) net_wr_wait <= net_wr_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (xlu_sel) begin
      stream <= stream_of(xlu_head);
      stream_ruop <= xlu_head;
      stream_beat <= 1'b0;
      stream_first <= 1'b1;
      stream_drop <= 1'b0;
    end else begin
      if (ctrl.squash) stream_drop <= 1'b1;
      if (net_go) begin
        stream_first <= 1'b0;
        if (stream_beat || stream_single) begin
          stream.valid <= stream_rest;
          stream_beat  <= 1'b0;
        end else begin
          stream_beat <= 1'b1;
        end
      end
    end
  end

  // A result write takes beat 0 at OFF_NET_WRITE and beat 1 one cycle later.
  function automatic bank_slots_t net_write_slots(logic [PREG_W-1:0] dst);
    bank_slots_t result = add_write('0, OFF_NET_WRITE, dst, 1'b0);
    return add_write(result, OFF_NET_WRITE + 1, dst, 1'b1);
  endfunction

  // The grant leaves a register, so the request is still raised in the
  // cycle after a grant and is not granted again there.
  assign net_wr_go = lanes.xlu_wr_request && init_done && !net_wr_stage[0]
      && slots_fit(slots_used, net_write_slots(lanes.xlu_wr_preg));
  assign lanes.xlu_wr_grant = net_wr_stage[0];

  always_comb begin
    net_want = '0;
    if (net_go) net_want = add_read(net_want, OFF_NET_READ, stream_preg, stream_beat);
    if (net_wr_go) net_want = slots_add(net_want, net_write_slots(lanes.xlu_wr_preg));
  end

  assign slots_with_net = slots_add(slots_used, net_want);
  assign arith_want = arith_sel ? arith_sel_slots : '0;
  assign slots_with_mul = slots_add(slots_with_net, mul_want);
  assign slots_next = slots_advance(
      slots_add(slots_add(slots_add(slots_with_mul, arith_want), port_want), post_want)
  );

  always_ff @(posedge clk) begin
    if (rst) slots_used <= '0;
    else slots_used <= slots_next;
  end

  // MULTIPLY AND DIVIDE
  // The multiply head picks after the cross-lane head and ahead of the
  // arithmetic queue, and a masked multiply keeps the v0 read to itself.
  logic mul_mask_valid;
  logic [PREG_W-1:0] mul_mask_preg;
  logic [VL_W-1:0] mul_mask_elem_base;
  logic [PHYS_REGS-1:0] mul_pregs;
  logic [LANES-1:0] mac_saturated;
  logic mul_report_ready;
  logic mul_report_valid;
  logic [ROB_IDX_W-1:0] mul_report_rob_idx;
  logic mul_report_vxsat;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      mac_saturated[l] = lane_saturated[l*SAT_PIPES+PIPE_MAC];
    end
  end

  kok_issue_mul #(
      .DEPTH(MUL_DEPTH)
  ) u_mul (
      .clk           (clk),
      .rst           (rst),
      .squash        (ctrl.squash),
      .commit_valid  (ctrl.commit_valid),
      .commit_rob_idx(ctrl.commit_rob_idx),
      .push          (push[QUEUE_MUL]),
      .push_ruop     (issue_in.ruop),
      .push_ready    (queue_space[QUEUE_MUL]),
      .leaving       (leaving[QUEUE_MUL]),
      .select_enable (select_enable && !stream_hold),
      .preg_ready    (preg_ready),
      .slots_used    (slots_with_net),
      .want          (mul_want),
      .mask_next     (mask_next),
      .spread_next   (spread_next),
      .mask_taken    (mul_mask_taken),
      .spread_taken  (mul_spread_taken),
      .arith_starving(arith_starving),
      .starving      (mul_starving),
      .mask_valid    (mul_mask_valid),
      .mask_preg     (mul_mask_preg),
      .mask_elem_base(mul_mask_elem_base),
      .spread_req    (mul_spread_req),
      .mac_cmd       (lanes.mac_cmd),
      .div_cmd       (lanes.div_cmd),
      .div_write     (lanes.div_write),
      .div_write_beat(lanes.div_write_beat),
      .post_want     (post_want),
      .wake_pregs    (mul_wake_pregs),
      .finish_pregs  (mul_finish_pregs),
      .pregs         (mul_pregs),
      .lane_saturated(mac_saturated),
      .report_ready  (mul_report_ready),
      .report_valid  (mul_report_valid),
      .report_rob_idx(mul_report_rob_idx),
      .report_vxsat  (mul_report_vxsat)
  );

  // DISTRIBUTION
  // A selected micro-op is registered once before its commands are loaded, so
  // every lane command comes from a flop and no pick reserves offset 1.
  logic        dist_valid;
  ruop_t       dist_ruop;
  logic  [1:0] dist_delay;
  logic        dist_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      dist_valid <= 1'b0;
      net_dist_valid <= 1'b0;
      net_dist_first <= 1'b0;
    end else begin
      dist_valid <= arith_sel;
      net_dist_valid <= net_go;
      net_dist_first <= net_go && stream_first;
    end
    dist_ruop <= arith_sel_ruop;
    dist_delay <= arith_sel_delay;
    dist_pipe <= arith_sel_pipe;
    net_dist_preg <= stream_preg;
    net_dist_beat <= stream_beat;
  end

  // The micro-op reaches the cross-lane unit with the read of its first
  // beat. The stream register still holds it, because a new head is
  // selected only after the last beat has left.
  assign lanes.xlu_cmd_valid = net_dist_first;
  assign lanes.xlu_cmd_ruop  = stream_ruop;
  assign lanes.xlu_cmd_drop  = stream_drop;

  // PIPE SEQUENCING
  // Pipe r0_pipe reads its first beat two cycles after select. The pipes
  // alternate, so an instruction's micro-ops alternate between them and their
  // banks never meet. A micro-op that starts late waits in the early hold
  // and the mask hold. Each first read it can take is claimed here ahead of
  // every later pick.
  logic early_valid;  // two cycles late, vs1 read
  logic early_report;
  logic early_pipe;
  ruop_t early_hold;
  logic mask_hold_valid;  // v0 and narrow vs2 read
  logic mask_hold_report;  // exec_commit and no squash since select
  logic mask_hold_pipe;
  ruop_t mask_hold;
  logic spread_pipe;
  uop_t spread_uop_sel;
  logic [PREG_W-1:0] spread_preg_a;
  logic [PREG_W-1:0] spread_preg_b;
  logic [INT_PIPES-1:0] pipe_start;
  ruop_t start_ruop;
  pipe_cmd_t pipe_cmd[INT_PIPES];
  mask_cmd_t mask_cmd;
  net_cmd_t net_cmd;
  spread_cmd_t spread_cmd;

  assign start_ruop = mask_hold_valid ? mask_hold : dist_ruop;

  // The early hold sends the vs2 read of a two-cycle-late micro-op, and the
  // distribution register every other spread read.
  assign spread_pipe = early_valid ? early_pipe : dist_pipe;
  assign spread_uop_sel = early_valid ? early_hold.uop : dist_ruop.uop;
  assign spread_preg_a = early_valid ? early_hold.psrc1 : dist_ruop.psrc1;
  assign spread_preg_b = early_valid ? early_hold.psrc2 : dist_ruop.psrc2;

  always_comb begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      pipe_start[p] = (dist_valid && dist_delay == 2'd0 && dist_pipe == 1'(p))
          || (mask_hold_valid && mask_hold_pipe == 1'(p));
    end
  end

  // First reads claimed, by start delay
  assign delay_blocked[0] = sel_late_q || sel_later_qq;
  assign delay_blocked[1] = sel_later_q;
  assign delay_blocked[2] = 1'b0;

  // SINGLE READ COMMANDS
  // The v0 read and the spread reads are one command each per cycle. The
  // multiply head picks first, and a pick two cycles late holds both
  // commands three cycles on, which the next cycle's picks see as taken.
  assign mask_busy = {mul_mask_taken[1], mask_next || mul_mask_taken[0]};
  assign spread_busy = {mul_spread_taken[1], spread_next || mul_spread_taken[0]};

  always_ff @(posedge clk) begin
    if (rst) begin
      mask_next   <= 1'b0;
      spread_next <= 1'b0;
    end else begin
      mask_next   <= mul_mask_taken[1] || (arith_sel && arith_sel_delay == 2'(LATE_DELAY));
      spread_next <= mul_spread_taken[1] || (arith_sel && arith_sel_delay == 2'(LATE_DELAY));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      r0_pipe <= 1'(PIPE_FXP);
      sel_late_q <= 1'b0;
      sel_later_q <= 1'b0;
      sel_later_qq <= 1'b0;
      early_valid <= 1'b0;
      early_report <= 1'b0;
      mask_hold_valid <= 1'b0;
      mask_hold_report <= 1'b0;
      for (int unsigned p = 0; p < INT_PIPES; p++) pipe_cmd[p].valid <= 1'b0;
      mask_cmd.valid <= 1'b0;
      net_cmd.valid <= 1'b0;
      spread_cmd.valid <= 1'b0;
    end else begin
      r0_pipe <= !r0_pipe;
      sel_late_q <= arith_sel && arith_sel_delay == 2'(MASK_DELAY);
      sel_later_q <= arith_sel && arith_sel_delay == 2'(LATE_DELAY);
      sel_later_qq <= sel_later_q;
      early_valid <= dist_valid && dist_delay == 2'(LATE_DELAY);
      early_report <= dist_ruop.uop.exec_commit && !ctrl.squash;
      mask_hold_valid <= (dist_valid && dist_delay == 2'(MASK_DELAY)) || early_valid;
      mask_hold_report <= (early_valid ? early_report : dist_ruop.uop.exec_commit)
          && !ctrl.squash;
      mask_cmd.valid <= (dist_valid && dist_delay == 2'(MASK_DELAY) && dist_ruop.uop.mask_valid)
          || early_valid || mul_mask_valid;
      spread_cmd.valid <= (dist_valid && spread_uop(dist_ruop.uop)) || early_valid
          || mul_spread_req.valid;
      net_cmd.valid <= net_dist_valid;
      for (int unsigned p = 0; p < INT_PIPES; p++) begin
        if (pipe_cmd[p].valid && !pipe_cmd[p].beat) pipe_cmd[p].beat <= 1'b1;
        else if (pipe_start[p]) pipe_cmd[p] <= pipe_command(start_ruop);
        else pipe_cmd[p].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    early_hold <= dist_ruop;
    early_pipe <= dist_pipe;
    mask_hold <= early_valid ? early_hold : dist_ruop;
    mask_hold_pipe <= early_valid ? early_pipe : dist_pipe;
    if (mul_mask_valid) begin
      mask_cmd.preg <= mul_mask_preg;
      mask_cmd.elem_base <= mul_mask_elem_base;
    end else begin
      mask_cmd.preg <= early_valid ? early_hold.pmask : dist_ruop.pmask;
      mask_cmd.elem_base <= early_valid ? early_hold.uop.elem_base : dist_ruop.uop.elem_base;
    end
    net_cmd.op <= stream_ruop.uop.op;
    net_cmd.sew <= stream_ruop.uop.sew;
    net_cmd.preg <= net_dist_preg;
    net_cmd.beat <= net_dist_beat;
    net_cmd.rob_idx <= stream_ruop.rob_idx;
    if (mul_spread_req.valid) begin
      spread_cmd.pipe <= mul_spread_req.pipe;
      spread_cmd.a_valid <= mul_spread_req.a_valid;
      spread_cmd.a_early <= mul_spread_req.a_early;
      spread_cmd.preg_a <= mul_spread_req.preg_a;
      spread_cmd.b_valid <= mul_spread_req.b_valid;
      spread_cmd.preg_b <= mul_spread_req.preg_b;
      spread_cmd.factor_log <= mul_spread_req.factor_log;
      spread_cmd.part <= mul_spread_req.part;
      spread_cmd.sew <= mul_spread_req.sew;
    end else begin
      spread_cmd.pipe <= 2'(spread_pipe);
      spread_cmd.a_valid <= !early_valid && spreads_a(spread_uop_sel);
      spread_cmd.a_early <= !early_valid && dist_delay == 2'(LATE_DELAY);
      spread_cmd.preg_a <= spread_preg_a;
      spread_cmd.b_valid <= spreads_b(spread_uop_sel)
          && (early_valid || dist_delay != 2'(LATE_DELAY));
      spread_cmd.preg_b <= spread_preg_b;
      spread_cmd.factor_log <= spread_log(spread_uop_sel.op);
      spread_cmd.part <= 3'(spread_uop_sel.index);
      spread_cmd.sew <= spread_sew(spread_uop_sel);
    end
  end

  assign lanes.pipe_cmd = pipe_cmd;
  assign lanes.mask_cmd = mask_cmd;
  assign lanes.net_cmd = net_cmd;
  assign lanes.spread_cmd = spread_cmd;

  // CROSS-LANE RESULT WRITES
  // A granted write reaches the lanes two cycles later, beat 0 then beat 1.
  // Its register wakes NET_WAKE cycles after the grant, so a consumer reads
  // beat 0 after it is written, v0 reads included.

  always_ff @(posedge clk) begin
    if (rst) net_wr_stage <= '0;
    else net_wr_stage <= {net_wr_stage[1:0], net_wr_go};
    net_wr_stage_preg[0] <= lanes.xlu_wr_preg;
    net_wr_stage_preg[1] <= net_wr_stage_preg[0];
    net_wr_stage_preg[2] <= net_wr_stage_preg[1];
  end

  assign lanes.net_wr_valid = net_wr_stage[1] || net_wr_stage[2];
  assign lanes.net_wr_beat = net_wr_stage[2];
  assign lanes.net_wr_preg = net_wr_stage[2] ? net_wr_stage_preg[2] : net_wr_stage_preg[1];
  assign net_wake_pregs = preg_bit(net_wr_stage[NET_WAKE-1], net_wr_stage_preg[NET_WAKE-1]);
  assign net_finish_pregs = preg_bit(net_wr_stage[2], net_wr_stage_preg[2]);

  // FLIGHT RECORD
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned s = 0; s < FLIGHT_STAGES; s++) flight[s] <= '0;
    end else begin
      flight[0].valid <= |pipe_start;
      flight[0].dst_valid <= start_ruop.uop.dst_valid;
      flight[0].pipe <= pipe_start[PIPE_FXP];
      flight[0].pack <= late_write_op(start_ruop.uop.op);
      flight[0].pdst <= start_ruop.pdst;
      flight[0].report <= (|pipe_start) && !ctrl.squash
          && (mask_hold_valid ? mask_hold_report : start_ruop.uop.exec_commit);
      flight[0].rob_idx <= start_ruop.rob_idx;
      flight[0].pregs <= (|pipe_start) ? ruop_pregs(start_ruop) : '0;
      for (int unsigned s = 1; s < FLIGHT_STAGES; s++) begin
        flight[s] <= flight[s-1];
        if (ctrl.squash) flight[s].report <= 1'b0;
      end
    end
  end

  // EXECUTION DONE
  // A reporting micro-op reports once the saturation flags of both its beats
  // have come back from every lane.
  logic done_valid;
  logic [ROB_IDX_W-1:0] done_rob_idx;
  logic done_vxsat;
  logic report_vxsat;

  logic int_report;

  assign int_report = flight[FLIGHT_REPORT].valid && flight[FLIGHT_REPORT].report;
  assign mul_report_ready = !int_report;

  always_comb begin
    report_vxsat = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      report_vxsat |= lane_saturated[l*SAT_PIPES+int'(flight[FLIGHT_REPORT].pipe)];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) done_valid <= 1'b0;
    else done_valid <= (int_report || mul_report_valid) && !ctrl.squash;
    done_rob_idx <= int_report ? flight[FLIGHT_REPORT].rob_idx : mul_report_rob_idx;
    done_vxsat   <= int_report ? report_vxsat : mul_report_vxsat;
  end

  assign arith_done.valid = done_valid && !ctrl.squash;
  assign arith_done.done  = '{rob_idx: done_rob_idx, vxsat: done_vxsat, scalar: '0};

  // LOAD-STORE UNIT PORT
  // Requests are registered here and reach the banks one cycle after
  // acceptance. A port access takes offset 1 of the slot table, which no pick
  // reserves, so ready is a per-bank flag registered from the table.
  logic [VRF_READ_LATENCY-1:0] rd_pending;
  logic [BANKS-1:0] port_read_free;
  logic [BANKS-1:0] port_write_free;
  logic rd_accept;
  logic wr_accept;
  logic port_rd_valid;
  logic [PREG_W-1:0] port_rd_preg;
  logic port_rd_beat;
  logic port_wr_valid;
  logic [PREG_W-1:0] port_wr_preg;
  logic port_wr_beat;
  logic [DLEN-1:0] port_wr_data;
  logic [DLEN_BYTES-1:0] port_wr_strb;

  assign vrf.rd_ready = init_done && port_read_free[bank_of(vrf.rd_preg, vrf.rd_beat)];
  assign vrf.wr_ready = init_done && port_write_free[bank_of(vrf.wr_preg, vrf.wr_beat)];
  assign rd_accept = vrf.rd_valid && vrf.rd_ready;
  assign wr_accept = vrf.wr_valid && vrf.wr_ready;

  always_comb begin
    port_want = '0;
    if (rd_accept) port_want = add_read(port_want, OFF_PORT, vrf.rd_preg, vrf.rd_beat);
    if (wr_accept) port_want = add_write(port_want, OFF_PORT, vrf.wr_preg, vrf.wr_beat);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      port_read_free  <= '0;
      port_write_free <= '0;
      port_rd_valid   <= 1'b0;
      port_wr_valid   <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < BANKS; k++) begin
        port_read_free[k]  <= slots_next.reads[OFF_PORT][k] < port_count_t'(READ_PORTS);
        port_write_free[k] <= !slots_next.writes[OFF_PORT][k];
      end
      port_rd_valid <= rd_accept;
      port_wr_valid <= wr_accept;
    end
    port_rd_preg <= vrf.rd_preg;
    port_rd_beat <= vrf.rd_beat;
    port_wr_preg <= vrf.wr_preg;
    port_wr_beat <= vrf.wr_beat;
    port_wr_data <= vrf.wr_data;
    port_wr_strb <= vrf.wr_strb;
  end

  assign lanes.vrf_rd_valid = port_rd_valid;
  assign lanes.vrf_rd_preg  = port_rd_preg;
  assign lanes.vrf_rd_beat  = port_rd_beat;
  assign lanes.vrf_wr_valid = port_wr_valid;
  assign lanes.vrf_wr_preg  = port_wr_preg;
  assign lanes.vrf_wr_beat  = port_wr_beat;
  assign lanes.vrf_wr_data  = port_wr_data;
  assign lanes.vrf_wr_strb  = port_wr_strb;

  always_ff @(posedge clk) begin
    if (rst) rd_pending <= '0;
    else rd_pending <= {rd_pending[VRF_READ_LATENCY-2:0], rd_accept};
  end

  assign vrf.rd_data_valid = rd_pending[VRF_READ_LATENCY-1];
  assign vrf.rd_data = lane_rd_data;

  // BUSY REGISTERS
  // Rename sees the OR one cycle late. A reader shows from two cycles after
  // its push, before any release of its registers can reach rename's
  // draining set.
  logic [PHYS_REGS-1:0] busy_now;

  always_comb begin
    busy_now = arith_pregs | mul_pregs | xlu_pregs | mem_pregs;
    if (dist_valid) busy_now |= ruop_pregs(dist_ruop);
    if (early_valid) busy_now |= ruop_pregs(early_hold);
    if (mask_hold_valid) busy_now |= ruop_pregs(mask_hold);
    if (stream_active || net_dist_valid) busy_now |= ruop_pregs(stream_ruop);
    if (net_cmd.valid) busy_now |= preg_bit(1'b1, net_cmd.preg);
    busy_now |= lanes.xlu_busy;
    for (int unsigned s = 0; s < FLIGHT_STAGES; s++) busy_now |= flight[s].pregs;
    busy_now |= load_done_pregs;
  end

  always_ff @(posedge clk) begin
    if (rst) preg.issue_busy <= '0;
    else preg.issue_busy <= busy_now;
  end

endmodule
