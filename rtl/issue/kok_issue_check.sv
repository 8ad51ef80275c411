// Slot, readiness and handshake assertions of the issue unit.
module kok_issue_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned ARITH_DEPTH = 8,
    parameter int unsigned MEM_DEPTH   = 8
) (
    input logic clk,
    input logic rst,
    input logic squash,
    input logic init_done,

    // slot table
    input bank_slots_t slots_used,
    input bank_slots_t slots_with_net,
    input logic        net_take,      // stream beat or result write
    input bank_slots_t net_want,
    input logic        arith_sel,
    input bank_slots_t arith_want,

    // pipes
    input logic      [INT_PIPES-1:0] pipe_start,
    input pipe_cmd_t                 pipe_cmd  [INT_PIPES],
    input logic                      mask_valid,
    input logic      [   PREG_W-1:0] mask_preg,
    input logic      [          2:0] mask_sources,    // arithmetic, early hold, multiply
    input logic      [          2:0] spread_sources,
    input logic                      net_valid,
    input logic      [   PREG_W-1:0] net_preg,

    // readiness
    input logic  [  PHYS_REGS-1:0] preg_ready,
    input logic  [  PHYS_REGS-1:0] written,
    input logic  [  PHYS_REGS-1:0] issue_busy,
    input logic  [ARITH_DEPTH-1:0] arith_valid,
    input ruop_t                   arith_entries[ARITH_DEPTH],
    input logic  [  MEM_DEPTH-1:0] mem_valid,
    input ruop_t                   mem_entries  [  MEM_DEPTH],

    // ports
    input logic  [QUEUES-1:0] push,
    input logic  [QUEUES-1:0] queue_space,
    input logic               mem_valid_out,
    input logic               mem_ready,
    input ruop_t              mem_ruop,
    input logic               rd_valid,
    input logic               rd_ready,
    input logic  [PREG_W-1:0] rd_preg,
    input logic               rd_beat,
    input logic               rd_data_valid,
    input logic               wr_valid,
    input logic               wr_ready,
    input logic  [PREG_W-1:0] wr_preg,
    input logic               wr_beat,
    input logic               arith_done_valid
);

  // SLOTS
  a_net_slots_free :
  assert property (@(posedge clk) disable iff (rst) net_take |-> slots_fit(slots_used, net_want));

  a_arith_slots_free :
  assert property (@(posedge clk) disable iff (rst) arith_sel |-> slots_fit(
      slots_with_net, arith_want
  ));

  a_vrf_read_slot :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_ready |-> slots_used.reads[OFF_PORT][bank_of(
      rd_preg, rd_beat
  )] < 2'd2);

  a_vrf_write_slot :
  assert property (@(posedge clk) disable iff (rst)
      wr_valid && wr_ready |-> !slots_used.writes[OFF_PORT][bank_of(
      wr_preg, wr_beat
  )]);

  for (genvar p = 0; p < INT_PIPES; p++) begin : g_pipe
    a_pipe_free :
    assert property (@(posedge clk) disable iff (rst)
        pipe_start[p] |-> !(pipe_cmd[p].valid && !pipe_cmd[p].beat));

    // Every register of a micro-op in a pipe stays busy until its last write.
    a_pipe_busy :
    assert property (@(posedge clk) disable iff (rst)
        pipe_cmd[p].valid |-> issue_busy[pipe_cmd[p].pdst]
            && (!pipe_cmd[p].src1_valid || issue_busy[pipe_cmd[p].psrc1])
            && (!pipe_cmd[p].src2_valid || issue_busy[pipe_cmd[p].psrc2])
            && (!pipe_cmd[p].old_valid || issue_busy[pipe_cmd[p].pold]));

    // destination of the second beat, two cycles on in W
    logic [1:0] write_due;
    logic [PREG_W-1:0] write_preg[2];

    always_ff @(posedge clk) begin
      if (rst) write_due <= '0;
      else write_due <= {write_due[0], pipe_cmd[p].valid && pipe_cmd[p].beat};
      write_preg[0] <= pipe_cmd[p].pdst;
      write_preg[1] <= write_preg[0];
    end

    a_pipe_busy_to_write :
    assert property (@(posedge clk) disable iff (rst) write_due[1] |-> issue_busy[write_preg[1]]);
  end

  a_mask_busy :
  assert property (@(posedge clk) disable iff (rst) mask_valid |-> issue_busy[mask_preg]);

  a_net_busy :
  assert property (@(posedge clk) disable iff (rst) net_valid |-> issue_busy[net_preg]);

  // READINESS
  // A register whose writer is still queued is neither ready nor written.
  for (genvar i = 0; i < ARITH_DEPTH; i++) begin : g_arith_entry
    a_queued_busy :
    assert property (@(posedge clk) disable iff (rst) arith_valid[i] |-> (ruop_pregs(
        arith_entries[i]
    ) & ~issue_busy) == '0);

    a_not_ready_early :
    assert property (@(posedge clk) disable iff (rst)
        arith_valid[i] && arith_entries[i].uop.dst_valid
        |-> !preg_ready[arith_entries[i].pdst] && !written[arith_entries[i].pdst]);
  end

  for (genvar i = 0; i < MEM_DEPTH; i++) begin : g_mem_entry
    a_queued_busy :
    assert property (@(posedge clk) disable iff (rst) mem_valid[i] |-> (ruop_pregs(
        mem_entries[i]
    ) & ~issue_busy) == '0);

    a_not_ready_early :
    assert property (@(posedge clk) disable iff (rst)
        mem_valid[i] && mem_entries[i].uop.dst_valid
        |-> !preg_ready[mem_entries[i].pdst] && !written[mem_entries[i].pdst]);
  end

  // PORTS
  a_closed_before_init :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> push == '0 && !rd_ready && !wr_ready);

  // Rename holds a credit for every micro-op it sends.
  a_push_has_room :
  assert property (@(posedge clk) disable iff (rst) (push & ~queue_space) == '0);

  a_mem_uop_stable :
  assert property (@(posedge clk) disable iff (rst)
      mem_valid_out && !mem_ready && !squash |=> mem_valid_out && $stable(
      mem_ruop
  ));

  a_read_latency :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_ready |-> ##VRF_READ_LATENCY rd_data_valid);

  a_read_data_requested :
  assert property (@(posedge clk) disable iff (rst) rd_data_valid |-> $past(
      rd_valid && rd_ready, VRF_READ_LATENCY
  ));

  // The load-store unit holds its requests until accepted. A squash may
  // withdraw a refused index or mask read, which is harmless because ready
  // depends only on the request offered in its own cycle.
  a_read_request_stable :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && !rd_ready && !squash |=> rd_valid && $stable(
      rd_preg
  ) && $stable(
      rd_beat
  ));

  a_write_request_stable :
  assert property (@(posedge clk) disable iff (rst) wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_preg
  ) && $stable(
      wr_beat
  ));

  a_no_done_on_squash :
  assert property (@(posedge clk) disable iff (rst) squash |-> !arith_done_valid);

  // The v0 and spread read commands each have one requester per cycle.
  a_one_mask_source :
  assert property (@(posedge clk) disable iff (rst) $onehot0(mask_sources));

  a_one_spread_source :
  assert property (@(posedge clk) disable iff (rst) $onehot0(spread_sources));

endmodule

bind kok_issue kok_issue_check #(
    .ARITH_DEPTH(ARITH_DEPTH),
    .MEM_DEPTH  (MEM_DEPTH)
) u_issue_check (
    .clk             (clk),
    .rst             (rst),
    .squash          (ctrl.squash),
    .init_done       (init_done),
    .slots_used      (slots_used),
    .slots_with_net  (slots_with_net),
    .net_take        (net_go || net_wr_go),
    .net_want        (net_want),
    .arith_sel       (arith_sel),
    .arith_want      (arith_want),
    .pipe_start      (pipe_start),
    .pipe_cmd        (pipe_cmd),
    .mask_valid      (mask_cmd.valid),
    .mask_preg       (mask_cmd.preg),
    .mask_sources    ({
      mul_mask_valid,
      early_valid,
      dist_valid && dist_delay == 2'(MASK_DELAY) && dist_ruop.uop.mask_valid
    }),
    .spread_sources  ({
      mul_spread_req.valid, early_valid, dist_valid && spread_uop(dist_ruop.uop)
    }),
    .net_valid       (net_cmd.valid),
    .net_preg        (net_cmd.preg),
    .preg_ready      (preg_ready),
    .written         (written),
    .issue_busy      (busy_now),
    .arith_valid     (u_arith_queue.valid),
    .arith_entries   (u_arith_queue.entries),
    .mem_valid       (u_mem_queue.valid),
    .mem_entries     (u_mem_queue.entries),
    .push            (push),
    .queue_space     (queue_space),
    .mem_valid_out   (mem_uop.valid),
    .mem_ready       (mem_uop.ready),
    .mem_ruop        (mem_uop.ruop),
    .rd_valid        (vrf.rd_valid),
    .rd_ready        (vrf.rd_ready),
    .rd_preg         (vrf.rd_preg),
    .rd_beat         (vrf.rd_beat),
    .rd_data_valid   (vrf.rd_data_valid),
    .wr_valid        (vrf.wr_valid),
    .wr_ready        (vrf.wr_ready),
    .wr_preg         (vrf.wr_preg),
    .wr_beat         (vrf.wr_beat),
    .arith_done_valid(arith_done.valid)
);
