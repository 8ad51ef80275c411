// Multiply queue of the issue unit with the multiply-accumulate and divide pipe sequencing.
module kok_issue_mul
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic squash,
    input logic [COMMIT_WIDTH-1:0] commit_valid,
    input logic [ROB_IDX_W-1:0] commit_rob_idx[COMMIT_WIDTH],

    input  logic  push,
    input  ruop_t push_ruop,
    output logic  push_ready,

    output logic [QUEUE_CREDIT_W-1:0] leaving,  // popped or dropped this cycle

    // select, after the cross-lane head and ahead of the arithmetic pick
    input  logic                        select_enable,
    input  logic        [PHYS_REGS-1:0] preg_ready,
    input  bank_slots_t                 slots_used,
    output bank_slots_t                 want,
    // Single read commands shared with the arithmetic queue, by cycle after
    // the pick: index 0 is two cycles later, index 1 three.
    input  logic                        mask_next,       // v0 read two cycles on, taken
    input  logic                        spread_next,     // spread read two cycles on, taken
    output logic        [          1:0] mask_taken,      // v0 reads claimed by this pick
    output logic        [          1:0] spread_taken,    // spread reads claimed by this pick
    input  logic                        arith_starving,
    output logic                        starving,

    // v0 read two cycles after a masked pick, three when two cycles late
    output logic              mask_valid,
    output logic [PREG_W-1:0] mask_preg,
    output logic [  VL_W-1:0] mask_elem_base,

    // narrow source reads of a widening multiply
    output spread_cmd_t spread_req,

    // lane commands
    output pipe_cmd_t   mac_cmd,
    output pipe_cmd_t   div_cmd,
    output logic        div_write,
    output logic        div_write_beat,
    output bank_slots_t post_want,       // divider result writes, at OFF_POST

    // readiness
    output logic [PHYS_REGS-1:0] wake_pregs,
    output logic [PHYS_REGS-1:0] finish_pregs,
    output logic [PHYS_REGS-1:0] pregs,

    // saturation reports of vsmul, taken when the done port is free
    input  logic [    LANES-1:0] lane_saturated,
    input  logic                 report_ready,
    output logic                 report_valid,
    output logic [ROB_IDX_W-1:0] report_rob_idx,
    output logic                 report_vxsat
);

  typedef struct packed {
    logic                 valid;
    logic                 dst_valid;
    logic [PREG_W-1:0]    pdst;
    logic                 report;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [PHYS_REGS-1:0] pregs;
  } flight_t;

  // QUEUE
  logic head_valid;
  ruop_t head;
  logic pop;
  logic [PHYS_REGS-1:0] queue_pregs;

  kok_issue_fifo #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk           (clk),
      .rst           (rst),
      .squash        (squash),
      .commit_valid  (commit_valid),
      .commit_rob_idx(commit_rob_idx),
      .push          (push),
      .push_ruop     (push_ruop),
      .push_ready    (push_ready),
      .head_valid    (head_valid),
      .head_ruop     (head),
      .pop           (pop),
      .leaving       (leaving),
      .pregs         (queue_pregs)
  );

  // SELECT
  // The multiply-accumulate pipe reads two beats per micro-op, so a pick
  // also reserves the pipe's read cycles.
  logic [SLOT_OFFSETS-1:0] mac_reads;
  logic [SLOT_OFFSETS-1:0] mac_want;
  logic mac_sel;
  logic div_sel;
  logic div_active;
  logic head_ready;
  int unsigned head_shift;
  logic [1:0] head_mask_reads;
  logic [1:0] head_spread_reads;

  // STARVATION GUARD
  // The arithmetic queue and this head can take each other's bank slots. A
  // starving head holds the other off until the slot table has drained, and
  // this head wins when both starve.
  localparam int unsigned STARVE_LIMIT = 4;
  localparam int unsigned STARVE_W = $clog2(STARVE_LIMIT + 1);

  logic [STARVE_W-1:0] starve_count;
  logic head_waits;

  assign head_waits = head_valid && all_sources_ready(
      head, preg_ready
  ) && !(head.uop.unit == UNIT_DIV && div_active);
  assign starving = starve_count == STARVE_W'(STARVE_LIMIT);

  // As in the arithmetic queue, a cycle with select disabled holds the count.
  always_ff @(posedge clk) begin
    if (rst || !head_waits || pop) starve_count <= '0;
    else if (select_enable && !starving) starve_count <= starve_count + 1'b1;
  end

  assign head_ready = select_enable && head_valid && all_sources_ready(
      head, preg_ready
  ) && (starving || !arith_starving) && !(head_mask_reads[0] && mask_next)
      && !(head_spread_reads[0] && spread_next);
  assign head_shift = int'(start_delay(head.uop));

  // v0 and narrow source reads, two and three cycles after the pick
  always_comb begin
    head_mask_reads = '0;
    head_spread_reads = '0;
    if (head.uop.mask_valid) head_mask_reads[head_shift == LATE_DELAY] = 1'b1;
    head_spread_reads[0] = spread_uop(head.uop);
    head_spread_reads[1] = head_shift == LATE_DELAY;
  end

  always_comb begin
    mac_want = '0;
    mac_want[OFF_SRC_READ+head_shift] = 1'b1;
    mac_want[OFF_SRC_READ+head_shift+1] = 1'b1;
  end

  assign mac_sel = head_ready && head.uop.unit == UNIT_MUL && (mac_reads & mac_want) == '0
      && slots_fit(
      slots_used, mac_slots(head)
  );
  assign div_sel = head_ready && head.uop.unit == UNIT_DIV && !div_active && slots_fit(
      slots_used, div_slots(head)
  );
  assign pop = mac_sel || div_sel;
  assign mask_taken = pop ? head_mask_reads : '0;
  assign spread_taken = pop ? head_spread_reads : '0;

  always_comb begin
    want = '0;
    if (mac_sel) want = mac_slots(head);
    if (div_sel) want = div_slots(head);
  end

  always_ff @(posedge clk) begin
    if (rst) mac_reads <= '0;
    else mac_reads <= (mac_reads | (mac_sel ? mac_want : '0)) >> 1;
  end

  // DISTRIBUTION AND V0 READ
  logic  dist_valid;
  logic  dist_div;
  ruop_t dist_ruop;
  logic  [1:0] dist_delay;
  logic  early_valid;  // two cycles late, vs1 read
  logic  early_report;
  ruop_t early_hold;
  logic  hold_valid;
  logic  hold_report;  // exec_commit and no squash since select
  logic  hold_div;
  ruop_t hold;
  logic  mac_start;
  logic  div_start;
  ruop_t mac_ruop;
  ruop_t div_start_ruop;

  always_ff @(posedge clk) begin
    if (rst) begin
      dist_valid   <= 1'b0;
      early_valid  <= 1'b0;
      early_report <= 1'b0;
      hold_valid   <= 1'b0;
      hold_report  <= 1'b0;
    end else begin
      dist_valid   <= pop;
      early_valid  <= dist_valid && dist_delay == 2'(LATE_DELAY);
      early_report <= dist_ruop.uop.exec_commit && !squash;
      hold_valid   <= (dist_valid && dist_delay == 2'(MASK_DELAY)) || early_valid;
      hold_report  <= (early_valid ? early_report : dist_ruop.uop.exec_commit) && !squash;
    end
    dist_div <= div_sel;
    dist_ruop <= head;
    dist_delay <= start_delay(head.uop);
    early_hold <= dist_ruop;
    hold_div <= early_valid ? 1'b0 : dist_div;
    hold <= early_valid ? early_hold : dist_ruop;
  end

  assign mask_valid = (dist_valid && dist_delay == 2'(MASK_DELAY) && dist_ruop.uop.mask_valid)
      || early_valid;
  assign mask_preg = early_valid ? early_hold.pmask : dist_ruop.pmask;
  assign mask_elem_base = early_valid ? early_hold.uop.elem_base : dist_ruop.uop.elem_base;

  // The early hold sends the vs2 read of a two-cycle-late micro-op, and the
  // distribution register every other narrow read.
  always_comb begin
    uop_t source;
    source = early_valid ? early_hold.uop : dist_ruop.uop;
    spread_req = '0;
    spread_req.valid = early_valid || (dist_valid && spread_uop(dist_ruop.uop));
    spread_req.pipe = 2'(PIPE_MAC);
    spread_req.a_valid = !early_valid && spreads_a(source);
    spread_req.a_early = !early_valid && dist_delay == 2'(LATE_DELAY);
    spread_req.preg_a = early_valid ? early_hold.psrc1 : dist_ruop.psrc1;
    spread_req.b_valid = spreads_b(source) && (early_valid || dist_delay != 2'(LATE_DELAY));
    spread_req.preg_b = early_valid ? early_hold.psrc2 : dist_ruop.psrc2;
    spread_req.factor_log = spread_log(source.op);
    spread_req.part = 3'(source.index);
    spread_req.sew = source.dst_eew;
  end

  // A micro-op leaving the hold and an unmasked one leaving the distribution
  // register can start together only in different pipes.
  assign mac_start = (dist_valid && dist_delay == 2'd0 && !dist_div) || (hold_valid && !hold_div);
  assign div_start = (dist_valid && dist_delay == 2'd0 && dist_div) || (hold_valid && hold_div);
  assign mac_ruop = (hold_valid && !hold_div) ? hold : dist_ruop;
  assign div_start_ruop = (hold_valid && hold_div) ? hold : dist_ruop;

  // COMMANDS
  always_ff @(posedge clk) begin
    if (rst) begin
      mac_cmd.valid <= 1'b0;
      div_cmd.valid <= 1'b0;
    end else begin
      if (mac_cmd.valid && !mac_cmd.beat) mac_cmd.beat <= 1'b1;
      else if (mac_start) mac_cmd <= pipe_command(mac_ruop);
      else mac_cmd.valid <= 1'b0;
      if (div_cmd.valid && !div_cmd.beat) div_cmd.beat <= 1'b1;
      else if (div_start) div_cmd <= pipe_command(div_start_ruop);
      else div_cmd.valid <= 1'b0;
    end
  end

  // MULTIPLY FLIGHT RECORD
  // Indexed from the first read R0. The last beat is written in R0+5 and its
  // saturation flag comes back in R0+6.
  flight_t flight[MAC_STAGES];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned s = 0; s < MAC_STAGES; s++) flight[s] <= '0;
    end else begin
      flight[0].valid <= mac_start;
      flight[0].dst_valid <= mac_ruop.uop.dst_valid;
      flight[0].pdst <= mac_ruop.pdst;
      flight[0].report <= mac_start && !squash
          && ((hold_valid && !hold_div) ? hold_report : mac_ruop.uop.exec_commit);
      flight[0].rob_idx <= mac_ruop.rob_idx;
      flight[0].pregs <= mac_start ? ruop_pregs(mac_ruop) : '0;
      for (int unsigned s = 1; s < MAC_STAGES; s++) begin
        flight[s] <= flight[s-1];
        if (squash) flight[s].report <= 1'b0;
      end
      flight[MAC_REPORT].pregs <= '0;
    end
  end

  // DIVIDE TRACKER
  // One divide runs at a time. Its latency is fixed by SEW, so the tracker
  // counts down to the cycle after its last write and posts both result
  // writes OFF_POST cycles ahead of them.
  ruop_t div_ruop;
  logic [DIV_COUNT_W-1:0] div_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      div_active <= 1'b0;
      div_count <= '0;
      div_write <= 1'b0;
      div_write_beat <= 1'b0;
    end else begin
      if (div_sel) div_active <= 1'b1;
      else if (div_active && div_count == '0) div_active <= 1'b0;
      if (div_sel) begin
        div_count <= DIV_COUNT_W'(2 * DIV_CYCLES[head.uop.sew] + 4 + head_shift);
      end else if (div_count != '0) begin
        div_count <= div_count - 1'b1;
      end
      div_write <= div_active && (div_count == DIV_COUNT_W'(2) || div_count == DIV_COUNT_W'(1));
      div_write_beat <= div_count == DIV_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (div_sel) div_ruop <= head;
  end

  always_comb begin
    post_want = '0;
    if (div_active && div_ruop.uop.dst_valid) begin
      if (div_count == DIV_COUNT_W'(OFF_POST + 1)) begin
        post_want = add_write(post_want, OFF_POST, div_ruop.pdst, 1'b0);
      end
      if (div_count == DIV_COUNT_W'(OFF_POST)) begin
        post_want = add_write(post_want, OFF_POST, div_ruop.pdst, 1'b1);
      end
    end
  end

  // READINESS
  always_comb begin
    wake_pregs =
        preg_bit(flight[MAC_WAKE].valid && flight[MAC_WAKE].dst_valid, flight[MAC_WAKE].pdst);
    finish_pregs = preg_bit(flight[MAC_LAST_WRITE].valid && flight[MAC_LAST_WRITE].dst_valid,
                            flight[MAC_LAST_WRITE].pdst);
    if (div_active && div_count == DIV_COUNT_W'(2)) begin
      wake_pregs |= preg_bit(div_ruop.uop.dst_valid, div_ruop.pdst);
    end
    if (div_active && div_count == '0) begin
      finish_pregs |= preg_bit(div_ruop.uop.dst_valid, div_ruop.pdst);
    end
  end

  always_comb begin
    pregs = queue_pregs;
    if (dist_valid) pregs |= ruop_pregs(dist_ruop);
    if (early_valid) pregs |= ruop_pregs(early_hold);
    if (hold_valid) pregs |= ruop_pregs(hold);
    if (div_active) pregs |= ruop_pregs(div_ruop);
    for (int unsigned s = 0; s < MAC_STAGES; s++) pregs |= flight[s].pregs;
  end

  // REPORTS
  // Integer pipe reports take the done port first. Those come from the
  // fixed-point pipe at most every other cycle, so two entries are enough.
  localparam int unsigned REPORT_W = ROB_IDX_W + 1;

  logic report_push;
  logic report_push_ready;
  logic [REPORT_W-1:0] report_entry;
  logic [1:0] report_count;

  assign report_push = flight[MAC_REPORT].valid && flight[MAC_REPORT].report && !squash;

  kok_fifo #(
      .WIDTH(REPORT_W),
      .DEPTH(2)
  ) u_reports (
      .clk       (clk),
      .rst       (rst),
      .flush     (squash),
      .push_valid(report_push),
      .push_ready(report_push_ready),
      .push_data ({flight[MAC_REPORT].rob_idx, |lane_saturated}),
      .pop_valid (report_valid),
      .pop_ready (report_ready),
      .pop_data  (report_entry),
      .count     (report_count)
  );

  assign report_rob_idx = report_entry[REPORT_W-1:1];
  assign report_vxsat   = report_entry[0];

  // The checker asserts that a report always finds room.
  logic unused_reports;
  assign unused_reports = report_push_ready ^ (^report_count);

endmodule
