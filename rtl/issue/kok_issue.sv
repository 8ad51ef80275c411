// Issue unit with register readiness and bank slot reservation for the lanes.
module kok_issue
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned ARITH_DEPTH = 8,
    parameter int unsigned MUL_DEPTH   = 8,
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

    input logic [DLEN-1:0] lane_rd_data,  // load-store unit reads, every lane
    input logic [LANES*SAT_PIPES-1:0] lane_saturated
);

  // Record of a micro-op in an integer pipe, indexed from its first read.
  typedef struct packed {
    logic                 valid;
    logic                 dst_valid;
    logic [PREG_W-1:0]    pdst;
    logic                 pipe;
    logic                 pack;       // mask result, written two cycles later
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
  ) | mul_wake_pregs;
  assign load_done_pregs = preg_bit(load_done, load_done_preg);
  assign finish_pregs = preg_bit(
      flight[FLIGHT_LAST_WRITE].valid && flight[FLIGHT_LAST_WRITE].dst_valid
          && !flight[FLIGHT_LAST_WRITE].pack,
      flight[FLIGHT_LAST_WRITE].pdst
  ) | preg_bit(
      flight[PACK_LAST_WRITE].valid && flight[PACK_LAST_WRITE].dst_valid
          && flight[PACK_LAST_WRITE].pack,
      flight[PACK_LAST_WRITE].pdst
  ) | mul_finish_pregs;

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
  logic mul_mask_taken;
  bank_slots_t slots_next;
  bank_slots_t net_want;
  bank_slots_t arith_want;
  bank_slots_t port_want;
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
      .select_enable (select_enable && !mul_starving),
      .preg_ready    (preg_ready),
      .slots_used    (slots_with_mul),
      .mask_taken    (mul_mask_taken),
      .r0_pipe       (r0_pipe),
      .r0_claimed    (r0_claimed),
      .sel_valid     (arith_sel),
      .sel_ruop      (arith_sel_ruop),
      .sel_masked    (arith_sel_masked),
      .sel_pipe      (arith_sel_pipe),
      .sel_slots     (arith_sel_slots),
      .pregs         (arith_pregs),
      .starving      (arith_starving)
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
  assign xlu_sel = select_enable && !arith_starving && !mul_starving && xlu_head_valid
      && all_sources_ready(
      xlu_head, preg_ready
  ) && slots_fit(
      slots_used, net_slots(xlu_head)
  );
  assign net_want = xlu_sel ? net_slots(xlu_head) : '0;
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
      .select_enable (select_enable),
      .preg_ready    (preg_ready),
      .slots_used    (slots_with_net),
      .want          (mul_want),
      .mask_taken    (mul_mask_taken),
      .arith_starving(arith_starving),
      .starving      (mul_starving),
      .mask_valid    (mul_mask_valid),
      .mask_preg     (mul_mask_preg),
      .mask_elem_base(mul_mask_elem_base),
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
  logic  dist_valid;
  ruop_t dist_ruop;
  logic  dist_masked;
  logic  dist_pipe;
  logic  net_dist_valid;
  ruop_t net_dist;

  always_ff @(posedge clk) begin
    if (rst) begin
      dist_valid <= 1'b0;
      net_dist_valid <= 1'b0;
    end else begin
      dist_valid <= arith_sel;
      net_dist_valid <= xlu_sel;
    end
    dist_ruop <= arith_sel_ruop;
    dist_masked <= arith_sel_masked;
    dist_pipe <= arith_sel_pipe;
    net_dist <= xlu_head;
  end

  // PIPE SEQUENCING
  // Pipe r0_pipe reads its first beat two cycles after select. The pipes
  // alternate, so an instruction's micro-ops alternate between them and their
  // banks never meet.
  logic mask_hold_valid;
  logic mask_hold_report;  // exec_commit and no squash since select
  logic mask_hold_pipe;
  ruop_t mask_hold;
  logic [INT_PIPES-1:0] pipe_start;
  ruop_t start_ruop;
  pipe_cmd_t pipe_cmd[INT_PIPES];
  mask_cmd_t mask_cmd;
  net_cmd_t net_cmd;

  assign start_ruop = mask_hold_valid ? mask_hold : dist_ruop;

  always_comb begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      pipe_start[p] = (dist_valid && !dist_masked && dist_pipe == 1'(p))
          || (mask_hold_valid && mask_hold_pipe == 1'(p));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      r0_pipe <= 1'(PIPE_FXP);
      r0_claimed <= 1'b0;
      mask_hold_valid <= 1'b0;
      mask_hold_report <= 1'b0;
      for (int unsigned p = 0; p < INT_PIPES; p++) pipe_cmd[p].valid <= 1'b0;
      mask_cmd.valid <= 1'b0;
      net_cmd.valid  <= 1'b0;
    end else begin
      r0_pipe <= !r0_pipe;
      r0_claimed <= arith_sel && arith_sel_masked;
      mask_hold_valid <= dist_valid && dist_masked;
      mask_hold_report <= dist_ruop.uop.exec_commit && !ctrl.squash;
      mask_cmd.valid <= (dist_valid && dist_masked) || mul_mask_valid;
      // A squash catches a reporting micro-op here or in the cross-lane unit.
      net_cmd.valid <= net_dist_valid && !(ctrl.squash && net_dist.uop.exec_commit);
      for (int unsigned p = 0; p < INT_PIPES; p++) begin
        if (pipe_cmd[p].valid && !pipe_cmd[p].beat) pipe_cmd[p].beat <= 1'b1;
        else if (pipe_start[p]) pipe_cmd[p] <= pipe_command(start_ruop);
        else pipe_cmd[p].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    mask_hold <= dist_ruop;
    mask_hold_pipe <= dist_pipe;
    mask_cmd.preg <= mul_mask_valid ? mul_mask_preg : dist_ruop.pmask;
    mask_cmd.elem_base <= mul_mask_valid ? mul_mask_elem_base : dist_ruop.uop.elem_base;
    net_cmd.op <= net_dist.uop.op;
    net_cmd.sew <= net_dist.uop.sew;
    net_cmd.preg <= net_dist.psrc2;
    net_cmd.beat <= 1'b0;
    net_cmd.rob_idx <= net_dist.rob_idx;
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
      flight[0].pipe <= pipe_start[PIPE_FXP];
      flight[0].pack <= mask_result_op(start_ruop.uop.op);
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
  always_comb begin
    preg.issue_busy = arith_pregs | mul_pregs | xlu_pregs | mem_pregs;
    if (dist_valid) preg.issue_busy |= ruop_pregs(dist_ruop);
    if (mask_hold_valid) preg.issue_busy |= ruop_pregs(mask_hold);
    if (net_dist_valid) preg.issue_busy |= ruop_pregs(net_dist);
    if (net_cmd.valid) preg.issue_busy |= preg_bit(1'b1, net_cmd.preg);
    for (int unsigned s = 0; s < FLIGHT_STAGES; s++) preg.issue_busy |= flight[s].pregs;
    preg.issue_busy |= load_done_pregs;
  end

endmodule
