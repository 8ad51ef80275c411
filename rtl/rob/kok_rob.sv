// Reorder buffer with in-order commit, responses and trap sequencing.
module kok_rob
  import kok_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst,
           kok_rob_alloc_if.rob            alloc,
           kok_commit_if.rob               commit,
           kok_ctrl_if.rob                 ctrl,
           kok_done_if.rob                 arith_done,
           kok_done_if.rob                 xlu_done,
           kok_mem_done_if.rob             mem_done,
           kok_preg_if.observer            preg,
    output logic                           resp_valid,
    input  logic                           resp_ready,
    output logic                [     1:0] resp_kind,
    output logic                [XLEN-1:0] resp_data,
    output logic                [     4:0] resp_cause,
    output logic                [VL_W-1:0] resp_vstart,
    output logic                [XLEN-1:0] resp_tval,
    output logic                           resp_vxsat,
    output logic                           status_busy,
    output rob_events_t                    events
);

  localparam int unsigned SEQ_W = ROB_IDX_W + 1;
  localparam int unsigned COUNT_W = ROB_IDX_W + 1;
  localparam int unsigned RESP_DEPTH = 2;

  typedef logic [ROB_IDX_W-1:0] idx_t;
  typedef logic [SEQ_W-1:0] seq_t;  // index with a wrap bit

  typedef struct packed {
    logic first;
    logic last;
    logic mem;
    logic illegal;
    logic scalar;
    logic release_valid;
    logic [PREG_W-1:0] prelease;
    logic [CKPT_W-1:0] ckpt;
    seq_t first_seq;  // sequence of the first micro-op of the instruction
  } entry_t;

  typedef struct packed {
    resp_kind_e      kind;
    logic [XLEN-1:0] data;
    cause_e          cause;
    logic [VL_W-1:0] vstart;
    logic [XLEN-1:0] tval;
    logic            vxsat;
  } resp_t;

  typedef enum logic [2:0] {
    ST_RUN,
    ST_DRAIN,   // faulting instruction commits its own micro-ops
    ST_SQUASH,
    ST_REPORT,  // trap response waits for the response queue
    ST_WAIT     // trap response waits for the core
  } state_e;

  // ENTRIES
  entry_t entries[ROB_ENTRIES];
  logic [ROB_ENTRIES-1:0] done;
  logic [ROB_ENTRIES-1:0] vxsat;
  seq_t head_seq;
  seq_t tail_seq;
  logic [COUNT_W-1:0] count;
  idx_t head;
  idx_t tail;
  logic open_valid;  // youngest instruction still misses its last micro-op
  seq_t open_first_seq;
  seq_t alloc_first_seq;
  state_e state;

  // FAULT RECORD
  logic fault_valid;
  logic fault_trim;
  idx_t fault_idx;
  seq_t fault_first_seq;
  logic [CKPT_W-1:0] fault_ckpt;
  cause_e fault_cause;
  logic [VL_W-1:0] fault_vstart;
  logic [XLEN-1:0] fault_tval;

  // ILLEGAL INSTRUCTION RECORD
  logic [VL_W-1:0] illegal_vstart;
  logic [XLEN-1:0] illegal_tval;

  // COMMIT SIGNALS
  idx_t slot_idx[COMMIT_WIDTH];
  entry_t slot_entry[COMMIT_WIDTH];
  logic [COMMIT_WIDTH-1:0] slot_present;
  logic [COMMIT_WIDTH-1:0] slot_ready;
  logic [COMMIT_WIDTH-1:0] slot_in_fault;
  logic [COMMIT_WIDTH-1:0] slot_commit;
  logic [COUNT_W-1:0] commit_count;
  logic vxsat_acc;
  logic vxsat_acc_next;
  logic resp_from_commit;
  resp_t commit_resp;
  logic trim_done;
  logic squash;  // a register of its own, high in ST_SQUASH
  logic drain_done;
  logic trap_push;

  // RESPONSE QUEUE
  logic resp_push;
  logic resp_room;
  resp_t resp_in;
  resp_t resp_out;
  logic resp_pop;
  logic resp_queued;
  // The queue count is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RESP_DEPTH+1)-1:0] resp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic trap_taken;

  // SCALAR RESULTS
  idx_t head_next;
  logic [XLEN-1:0] scalar_read;
  logic bypass_valid;
  logic [XLEN-1:0] bypass_data;
  logic [XLEN-1:0] head_scalar;

  // The entry keeps only the commit fields of the renamed micro-op.
  /* verilator lint_off UNUSEDSIGNAL */
  ruop_t alloc_ruop;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_ruop = alloc.ruop;
  assign head = head_seq[ROB_IDX_W-1:0];
  assign tail = tail_seq[ROB_IDX_W-1:0];

  // Reports of squashed micro-ops can still arrive for two cycles after the
  // squash, so completions are ignored until they cannot name a new entry.
  logic [1:0] squash_shadow;
  logic squash_settled;

  always_ff @(posedge clk) begin
    if (rst) squash_shadow <= '0;
    else squash_shadow <= {squash_shadow[0], squash};
  end

  assign squash_settled = !squash && (squash_shadow == '0);

  // ALLOCATION
  // Rename sends a micro-op only with a credit, so there is always room.
  // One sent in the squash cycle is dropped.
  logic alloc_take;

  assign alloc_take = alloc.valid && !squash;
  assign alloc.rob_idx = tail;
  assign alloc_first_seq = alloc_ruop.uop.first ? tail_seq : open_first_seq;

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      entries[tail].first         <= alloc_ruop.uop.first;
      entries[tail].last          <= alloc_ruop.uop.last;
      entries[tail].mem           <= (alloc_ruop.uop.unit == UNIT_MEM);
      entries[tail].illegal       <= alloc_ruop.uop.illegal;
      entries[tail].scalar        <= (alloc_ruop.uop.resp_kind == RESP_SCALAR);
      entries[tail].release_valid <= alloc_ruop.release_valid;
      entries[tail].prelease      <= alloc_ruop.prelease;
      entries[tail].ckpt          <= alloc_ruop.ckpt;
      entries[tail].first_seq     <= alloc_first_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_valid     <= 1'b0;
      open_first_seq <= '0;
    end else if (squash) begin
      open_valid <= 1'b0;
    end else if (alloc_take) begin
      open_valid     <= !alloc_ruop.uop.last;
      open_first_seq <= alloc_first_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take && alloc_ruop.uop.illegal) begin
      illegal_vstart <= alloc_ruop.uop.vstart;
      illegal_tval   <= alloc_ruop.uop.scalar;
    end
  end

  // COMPLETION
  // Arithmetic and trap carriers are committable on entry. Exec-commit
  // micro-ops wait for their unit, memory micro-ops for the load-store unit.
  always_ff @(posedge clk) begin
    if (rst) begin
      done  <= '0;
      vxsat <= '0;
    end else begin
      if (alloc_take) begin
        done[tail]  <= !(alloc_ruop.uop.exec_commit || (alloc_ruop.uop.unit == UNIT_MEM));
        vxsat[tail] <= 1'b0;
      end
      if (squash_settled) begin
        if (arith_done.valid) begin
          done[arith_done.done.rob_idx]  <= 1'b1;
          vxsat[arith_done.done.rob_idx] <= arith_done.done.vxsat;
        end
        if (xlu_done.valid) done[xlu_done.done.rob_idx] <= 1'b1;
        if (mem_done.valid) begin
          for (int e = 0; e < ROB_ENTRIES; e++) begin
            if (idx_t'(mem_done.done.rob_idx - idx_t'(e)) < idx_t'(mem_done.done.count)) begin
              done[e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // FAULT CAPTURE
  // Only the oldest fault is kept. Younger faults are squashed with it.
  logic new_fault;
  logic new_fault_older;
  logic fault_capture;
  idx_t new_fault_age;
  idx_t fault_age;

  assign new_fault = mem_done.valid && (mem_done.done.fault || mem_done.done.trim)
      && (state == ST_RUN);
  assign new_fault_age = mem_done.done.rob_idx - head;
  assign fault_age = fault_idx - head;
  assign new_fault_older = !fault_valid || (new_fault_age < fault_age);
  assign fault_capture = new_fault && (new_fault_older || trim_done);

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_valid <= 1'b0;
    end else if (fault_capture) begin
      fault_valid <= 1'b1;
    end else if (trap_taken || trim_done) begin
      fault_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fault_capture) begin
      fault_trim      <= mem_done.done.trim && !mem_done.done.fault;
      fault_idx       <= mem_done.done.rob_idx;
      fault_first_seq <= entries[mem_done.done.rob_idx].first_seq;
      fault_ckpt      <= entries[mem_done.done.rob_idx].ckpt;
      fault_cause     <= mem_done.done.cause;
      fault_vstart    <= mem_done.done.vstart;
      fault_tval      <= mem_done.done.tval;
    end
  end

  // COMMIT SELECTION
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      slot_idx[k] = head + idx_t'(k);
      slot_entry[k] = entries[slot_idx[k]];
      slot_present[k] = count > COUNT_W'(k);
      slot_ready[k]    = slot_present[k] && done[slot_idx[k]]
          && !(open_valid && (slot_entry[k].first_seq == open_first_seq));
      slot_in_fault[k] = fault_valid && !fault_trim && (slot_entry[k].first_seq == fault_first_seq);
    end
  end

  // At most one instruction finishes per cycle, so one response is pushed.
  always_comb begin
    slot_commit = '0;
    unique case (state)
      ST_RUN: begin
        slot_commit[0] = slot_ready[0] && !slot_in_fault[0] && (!slot_entry[0].last || resp_room);
        slot_commit[1] = slot_commit[0] && slot_ready[1] && !slot_in_fault[1]
            && !slot_entry[0].illegal && !slot_entry[1].illegal && !slot_entry[1].scalar
            && !(slot_entry[0].last && slot_entry[1].last)
            && (!slot_entry[1].last || resp_room);
      end
      ST_DRAIN: begin
        slot_commit[0] = slot_ready[0] && slot_in_fault[0];
        slot_commit[1] = slot_commit[0] && slot_ready[1] && slot_in_fault[1];
      end
      default: slot_commit = '0;
    endcase
  end

  always_comb begin
    commit_count = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) commit_count += COUNT_W'(slot_commit[k]);
  end

  // COMMIT BROADCAST
  always_comb begin
    ctrl.commit_mem = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      ctrl.commit_valid[k]         = slot_commit[k];
      ctrl.commit_rob_idx[k]       = slot_idx[k];
      commit.valid[k]              = slot_commit[k];
      commit.slot[k].release_valid = slot_entry[k].release_valid;
      commit.slot[k].prelease      = slot_entry[k].prelease;
      commit.slot[k].ckpt_free     = slot_entry[k].mem && slot_entry[k].last && (state == ST_RUN);
      commit.slot[k].ckpt          = slot_entry[k].ckpt;
      if (slot_commit[k] && slot_entry[k].mem) ctrl.commit_mem += 2'd1;
    end
  end

  // The faulting instruction keeps its checkpoint until the restore,
  // because rename may reuse a freed checkpoint before the squash.
  assign commit.restore = squash;
  assign commit.restore_ckpt = fault_ckpt;
  assign ctrl.squash = squash;

  // INSTRUCTION RESPONSE
  always_comb begin
    vxsat_acc_next   = vxsat_acc;
    resp_from_commit = 1'b0;
    trim_done        = 1'b0;
    commit_resp      = '0;
    commit_resp.kind = RESP_DONE;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (slot_commit[k]) begin
        vxsat_acc_next = vxsat_acc_next | vxsat[slot_idx[k]];
        if (slot_entry[k].last) begin
          resp_from_commit  = (state == ST_RUN);
          commit_resp.vxsat = vxsat_acc_next;
          if (slot_entry[k].illegal) begin
            commit_resp.kind   = RESP_TRAP;
            commit_resp.cause  = CAUSE_ILLEGAL_INSN;
            commit_resp.vstart = illegal_vstart;
            commit_resp.tval   = illegal_tval;
          end else if (fault_valid && fault_trim
                       && (slot_entry[k].first_seq == fault_first_seq)) begin
            commit_resp.kind = RESP_VL;
            commit_resp.data = XLEN'(fault_vstart);
            trim_done        = 1'b1;
          end else if (slot_entry[k].scalar) begin
            commit_resp.kind = RESP_SCALAR;
            commit_resp.data = head_scalar;
          end
          vxsat_acc_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      vxsat_acc <= 1'b0;
    end else begin
      vxsat_acc <= vxsat_acc_next;
    end
  end

  assign trap_push = (state == ST_REPORT) && resp_room;

  always_comb begin
    resp_in = commit_resp;
    if (state == ST_REPORT) begin
      resp_in        = '0;
      resp_in.kind   = RESP_TRAP;
      resp_in.cause  = fault_cause;
      resp_in.vstart = fault_vstart;
      resp_in.tval   = fault_tval;
    end
  end

  assign resp_push = resp_from_commit || trap_push;

  kok_fifo #(
      .WIDTH($bits(resp_t)),
      .DEPTH(RESP_DEPTH)
  ) u_resp_fifo (
      .clk       (clk),
      .rst       (rst),
      .flush     (1'b0),
      .push_valid(resp_push),
      .push_ready(resp_room),
      .push_data (resp_in),
      .pop_valid (resp_queued),
      .pop_ready (resp_pop),
      .pop_data  (resp_out),
      .count     (resp_count)
  );

  // The response port is held off in the first reset cycle as well, because
  // the core is not reset with the vector unit.
  assign resp_valid  = resp_queued && !rst;
  assign resp_pop    = resp_valid && resp_ready;
  assign resp_kind   = resp_out.kind;
  assign resp_data   = resp_out.data;
  assign resp_cause  = resp_out.cause;
  assign resp_vstart = resp_out.vstart;
  assign resp_tval   = resp_out.tval;
  assign resp_vxsat  = resp_out.vxsat;
  assign trap_taken  = resp_pop && (resp_out.kind == RESP_TRAP);

  // TRAP SEQUENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_RUN;
    end else begin
      unique case (state)
        ST_RUN: begin
          if (slot_present[0] && slot_in_fault[0]) begin
            state <= ST_DRAIN;
          end else if (slot_commit[0] && slot_entry[0].illegal) begin
            state <= ST_WAIT;
          end
        end
        ST_DRAIN:  if (drain_done) state <= ST_SQUASH;
        ST_SQUASH: state <= ST_REPORT;
        ST_REPORT: if (trap_push) state <= ST_WAIT;
        ST_WAIT:   if (trap_taken) state <= ST_RUN;
        default:   state <= ST_RUN;
      endcase
    end
  end

  assign drain_done = (state == ST_DRAIN)
      && ((slot_commit[0] && slot_entry[0].last) || (slot_commit[1] && slot_entry[1].last));

  // The squash leaves a flop, because every unit reads it.
  always_ff @(posedge clk) begin
    if (rst) squash <= 1'b0;
    else squash <= drain_done;
  end

  assign ctrl.trap_hold = (state != ST_RUN)
      || (slot_present[0] && (slot_entry[0].illegal || slot_in_fault[0]));
  assign ctrl.trap_taken = trap_taken;

  // POINTERS
  always_ff @(posedge clk) begin
    if (rst) begin
      head_seq <= '0;
      tail_seq <= '0;
      count    <= '0;
    end else if (squash) begin
      tail_seq <= head_seq;
      count    <= '0;
    end else begin
      head_seq <= head_seq + commit_count;
      if (alloc_take) tail_seq <= tail_seq + 1'b1;
      count <= count + COUNT_W'(alloc_take) - commit_count;
    end
  end

  // CREDIT RETURN
  // Entries freed by commits, or every entry at a squash, are returned to
  // rename in the next cycle.
  always_ff @(posedge clk) begin
    if (rst) alloc.credit <= '0;
    else alloc.credit <= squash ? ROB_CREDIT_W'(count) : ROB_CREDIT_W'(commit_count);
  end

  // SCALAR RESULT STORAGE
  // The read address is the next head. A write to that entry in the same
  // cycle is bypassed, because the RAM's read data is undefined then.
  assign head_next = head + idx_t'(commit_count);

  kok_ram_1r1w #(
      .WIDTH(XLEN),
      .DEPTH(ROB_ENTRIES)
  ) u_scalar_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(head_next),
      .rd_data(scalar_read),
      .wr_en  (xlu_done.valid),
      .wr_addr(xlu_done.done.rob_idx),
      .wr_data(xlu_done.done.scalar)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      bypass_valid <= 1'b0;
    end else begin
      bypass_valid <= xlu_done.valid && (xlu_done.done.rob_idx == head_next);
    end
  end

  always_ff @(posedge clk) begin
    if (xlu_done.valid) bypass_data <= xlu_done.done.scalar;
  end

  assign head_scalar = bypass_valid ? bypass_data : scalar_read;

  // STATUS AND EVENTS
  // Arithmetic responds before it writes, so the busy registers keep the
  // unit busy until every accepted micro-op has read and written them.
  assign status_busy = (count != '0) || alloc.valid || resp_valid || !ctrl.seq_idle || !ctrl.vlsu_idle
      || (state != ST_RUN) || (|preg.issue_busy) || (|preg.vlsu_busy);

  assign events.instructions = {1'b0, resp_pop};
  assign events.uops = 2'(commit_count);
  assign events.trap = trap_taken;

endmodule
