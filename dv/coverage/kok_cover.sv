// Cover points of the test plan, seen at the block's ports.
module kok_cover
  import kok_pkg::*;
(
    input logic            clk,
    input logic            rst,
    input logic            dispatch_valid,
    input logic            dispatch_ready,
    input logic [    31:0] dispatch_insn,
    input logic            dispatch_epoch,
    input logic            resp_valid,
    input logic            resp_ready,
    input logic [     1:0] resp_kind,
    input logic [     4:0] resp_cause,
    input logic [VL_W-1:0] resp_vstart,
    input logic            resp_vxsat,
    input logic            mmu_flush_valid,
    input logic            mmu_flush_ready,
    input logic            inval_valid,
    input logic            inval_ready,
    input logic            inval_all,
    input logic            axi_rvalid,
    input logic            axi_rready,
    input logic [     1:0] axi_rresp,
    input logic            axi_bvalid,
    input logic            axi_bready,
    input logic [     1:0] axi_bresp,
    input logic            status_busy,
    input logic            status_loads_pending,
    input logic [TRACE_SLOTS-1:0] trace_valid
);

  localparam int unsigned OWED = 64;  // responses owed, more than the reorder buffer holds

  // RESPONSES OWED
  // Each accepted instruction of the current epoch owes one response, in
  // order. The queue remembers which of them are fault-only-first loads.
  logic epoch;
  logic [OWED-1:0] fof_owed;
  logic [$clog2(OWED)-1:0] owed_head;
  logic [$clog2(OWED)-1:0] owed_tail;
  logic dispatch_fof;
  logic accepted;
  logic answered;

  assign dispatch_fof = dispatch_insn[6:0] == 7'b0000111 && dispatch_insn[27:26] == 2'b00
                        && dispatch_insn[24:20] == 5'b10000;
  assign accepted = dispatch_valid && dispatch_ready && dispatch_epoch == epoch;
  assign answered = resp_valid && resp_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch     <= 1'b0;
      owed_head <= '0;
      owed_tail <= '0;
    end else begin
      if (answered && resp_kind == RESP_TRAP) epoch <= !epoch;
      if (answered) owed_head <= owed_head + 1'b1;
      if (accepted) begin
        fof_owed[owed_tail] <= dispatch_fof;
        owed_tail <= owed_tail + 1'b1;
      end
    end
  end

  logic answer_fof;
  logic page_fault;

  assign answer_fof = answered && fof_owed[owed_head];
  assign page_fault = resp_cause == CAUSE_LOAD_PAGE_FAULT || resp_cause == CAUSE_STORE_PAGE_FAULT;

  // FAULTS AND RESPONSES
  c_fof_fault_first :
  cover property (@(posedge clk) disable iff (rst)
      answer_fof && resp_kind == RESP_TRAP && page_fault && resp_vstart == '0);

  c_fof_trimmed :
  cover property (@(posedge clk) disable iff (rst) answer_fof && resp_kind == RESP_VL);

  c_fault_later_element :
  cover property (@(posedge clk) disable iff (rst)
      answered && !fof_owed[owed_head] && resp_kind == RESP_TRAP && page_fault
      && resp_vstart != '0);

  c_access_fault :
  cover property (@(posedge clk) disable iff (rst)
      answered && resp_kind == RESP_TRAP
      && (resp_cause == CAUSE_LOAD_ACCESS || resp_cause == CAUSE_STORE_ACCESS));

  c_illegal :
  cover property (@(posedge clk) disable iff (rst)
      answered && resp_kind == RESP_TRAP && resp_cause == CAUSE_ILLEGAL_INSN);

  c_scalar_result :
  cover property (@(posedge clk) disable iff (rst) answered && resp_kind == RESP_SCALAR);

  c_vxsat :
  cover property (@(posedge clk) disable iff (rst) answered && resp_vxsat);

  c_response_held :
  cover property (@(posedge clk) disable iff (rst) resp_valid && !resp_ready);

  // MEMORY AND MMU
  c_read_error :
  cover property (@(posedge clk) disable iff (rst) axi_rvalid && axi_rready && axi_rresp[1]);

  c_write_error :
  cover property (@(posedge clk) disable iff (rst) axi_bvalid && axi_bready && axi_bresp[1]);

  c_invalidate_line_under_loads :
  cover property (@(posedge clk) disable iff (rst)
      inval_valid && inval_ready && !inval_all && status_loads_pending);

  c_invalidate_all :
  cover property (@(posedge clk) disable iff (rst) inval_valid && inval_ready && inval_all);

  c_mmu_flush :
  cover property (@(posedge clk) disable iff (rst) mmu_flush_valid && mmu_flush_ready);

  c_trace_every_slot :
  cover property (@(posedge clk) disable iff (rst) trace_valid == '1);

  // RESET UNDER TRAFFIC
  logic busy_before;

  always_ff @(posedge clk) busy_before <= status_busy;

  c_reset_while_busy :
  cover property (@(posedge clk) rst && busy_before);

endmodule

bind kok_vpu kok_cover u_cover (
    .clk                 (clk),
    .rst                 (rst),
    .dispatch_valid      (dispatch_valid),
    .dispatch_ready      (dispatch_ready),
    .dispatch_insn       (dispatch_insn),
    .dispatch_epoch      (dispatch_epoch),
    .resp_valid          (resp_valid),
    .resp_ready          (resp_ready),
    .resp_kind           (resp_kind),
    .resp_cause          (resp_cause),
    .resp_vstart         (resp_vstart),
    .resp_vxsat          (resp_vxsat),
    .mmu_flush_valid     (mmu_flush_valid),
    .mmu_flush_ready     (mmu_flush_ready),
    .inval_valid         (inval_valid),
    .inval_ready         (inval_ready),
    .inval_all           (inval_all),
    .axi_rvalid          (axi_rvalid),
    .axi_rready          (axi_rready),
    .axi_rresp           (axi_rresp),
    .axi_bvalid          (axi_bvalid),
    .axi_bready          (axi_bready),
    .axi_bresp           (axi_bresp),
    .status_busy         (status_busy),
    .status_loads_pending(status_loads_pending),
    .trace_valid         (trace_valid)
);
