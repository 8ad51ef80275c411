// Load micro-op queue, load data slots, merge copies and register write-back.
module kok_vlsu_ldq
  import kok_pkg::*;
  import kok_vlsu_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic squash,

    // GENERATION EVENTS
    input  logic                          start_valid,
    // the data register field belongs to stores
    /* verilator lint_off UNUSEDSIGNAL */
    input  gen_start_t                    start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          end_valid,
    // loads count their requests as the tags are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  gen_end_t                      end_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [   TAG_PTR_W-1:0] tag_tail_ptr,
    input  logic       [LINE_COUNT_W-1:0] tags_taken,
    output logic                          room,
    input  logic       [             1:0] loads_committed,

    // TAGS
    input  logic [   LOAD_TAGS-1:0] arrived,
    output logic [LINE_COUNT_W-1:0] tags_freed,
    output logic                    uncommitted_any,
    output logic [   TAG_PTR_W-1:0] uncommitted_tag,

    // TRANSLATED LINES
    input logic      [UNIT_LINES_PER_CYCLE-1:0] line_valid,
    input gen_line_t                            line      [UNIT_LINES_PER_CYCLE],
    input logic      [          LOAD_TAG_W-1:0] line_tag  [UNIT_LINES_PER_CYCLE],
    input logic                                 line_store,

    // LINE DATA
    input logic                  rsp_valid,
    input logic [LOAD_TAG_W-1:0] rsp_tag,
    input logic [ LINE_BITS-1:0] rsp_data,
    input logic                  rsp_error,

    // REGISTER FILE
    input  logic [PHYS_REGS-1:0] written,
    output logic                 copy_rd_valid,
    input  logic                 copy_rd_ready,
    output logic [   PREG_W-1:0] copy_rd_preg,
    output logic                 copy_rd_beat,
    input  logic                 copy_data_valid,
    input  logic [     DLEN-1:0] copy_data,

    output logic                  wr_valid,
    input  logic                  wr_ready,
    output logic [    PREG_W-1:0] wr_preg,
    output logic                  wr_beat,
    output logic [      DLEN-1:0] wr_data,
    output logic [DLEN_BYTES-1:0] wr_strb,
    output logic                  done_valid,
    output logic [    PREG_W-1:0] done_preg,

    // REPORT OF A STOPPED LOAD
    input  fault_t    fault_record,
    output logic      report_busy,
    output logic      report_valid,
    output mem_done_t report,
    output logic      fault_reported,

    output logic [PHYS_REGS-1:0] busy_regs,
    output logic                 empty
);

  localparam int unsigned PTR_W = LMQ_IDX_W + 1;

  // QUEUE
  logic [PTR_W-1:0] head;  // oldest, leaves after write-back
  logic [PTR_W-1:0] tail;
  logic [PTR_W-1:0] commit_ptr;
  logic [PTR_W-1:0] read_ptr;  // next to read its data slots
  logic [PTR_W-1:0] copy_ptr;  // next to start its merge copy

  logic [LMQ_DEPTH-1:0] gen_done;
  logic [LMQ_DEPTH-1:0] squashed;
  logic [LMQ_DEPTH-1:0] copy_done;
  logic [LMQ_DEPTH-1:0] report_flag;
  logic [PREG_W-1:0] pdst[LMQ_DEPTH];
  logic [PREG_W-1:0] pold[LMQ_DEPTH];
  logic [ROB_IDX_W-1:0] rob_idx[LMQ_DEPTH];
  logic [TAG_PTR_W-1:0] first_tag[LMQ_DEPTH];
  logic [REQ_COUNT_W-1:0] lines[LMQ_DEPTH];  // line requests so far
  logic [VLENB-1:0] bytes[LMQ_DEPTH];
  logic [LINE_OFFSET_W-1:0] offset[LMQ_DEPTH];
  logic [UOP_IDX_W:0] count[LMQ_DEPTH];

  logic [LMQ_IDX_W-1:0] tail_idx;
  logic [LMQ_IDX_W-1:0] last_idx;
  logic [PTR_W-1:0] commit_next;

  assign tail_idx = tail[LMQ_IDX_W-1:0];
  assign last_idx = tail_idx - 1'b1;
  assign room = (tail - head) < PTR_W'(LMQ_DEPTH);
  assign empty = (head == tail) && !done_valid && !report_valid;
  assign commit_next = commit_ptr + PTR_W'(loads_committed);

  // The squash boundary is kept for the cycle after the squash, when the
  // request side cancels the requests it has not sent.
  always_ff @(posedge clk) begin
    if (rst) begin
      uncommitted_any <= 1'b0;
    end else if (squash) begin
      uncommitted_any <= (commit_next != tail);
    end
  end

  always_ff @(posedge clk) begin
    if (squash) uncommitted_tag <= first_tag[commit_next[LMQ_IDX_W-1:0]];
  end

  // DATA SLOTS
  logic [LOAD_TAGS-1:0] slot_error;
  logic slot_rd_en;
  logic [LOAD_TAG_W-1:0] slot_rd_tag;
  logic [LINE_BITS-1:0] slot_rd_data;

  kok_ram_1r1w #(
      .WIDTH(LINE_BITS),
      .DEPTH(LOAD_TAGS)
  ) u_slots (
      .clk    (clk),
      .rd_en  (slot_rd_en),
      .rd_addr(slot_rd_tag),
      .rd_data(slot_rd_data),
      .wr_en  (rsp_valid),
      .wr_addr(rsp_tag),
      .wr_data(rsp_data)
  );

  // Lines without active bytes are never requested, so each slot keeps the
  // position of its line within the micro-op. Element requests keep their
  // pieces instead, in a RAM read together with the line.
  logic [LINE_IDX_W-1:0] slot_line[LOAD_TAGS];
  logic [LOAD_TAGS-1:0] slot_element;
  piece_t [PIECES-1:0] merge_pieces;

  always_ff @(posedge clk) begin
    if (rsp_valid) slot_error[rsp_tag] <= rsp_error;
    for (int unsigned k = 0; k < UNIT_LINES_PER_CYCLE; k++) begin
      if (line_valid[k] && !line_store) begin
        slot_line[line_tag[k]]    <= line[k].index;
        slot_element[line_tag[k]] <= line[k].element;
      end
    end
  end

  kok_ram_1r1w #(
      .WIDTH(PIECES * $bits(piece_t)),
      .DEPTH(LOAD_TAGS)
  ) u_pieces (
      .clk    (clk),
      .rd_en  (slot_rd_en),
      .rd_addr(slot_rd_tag),
      .rd_data(merge_pieces),
      .wr_en  (line_valid[0] && !line_store && line[0].element),
      .wr_addr(line_tag[0]),
      .wr_data(line[0].pieces)
  );

  // READ STAGE
  logic [LMQ_IDX_W-1:0] read_idx;
  logic read_entry;
  logic read_arrived;
  logic [REQ_COUNT_W-1:0] read_line;
  logic read_last;
  logic read_drop;  // tag of a squashed entry freed without reading
  logic read_pass;  // image complete, entry goes to write-back
  logic merge_element;
  logic w_free_next;

  logic merge_valid;
  logic merge_last;
  logic merge_error;
  logic [LINE_IDX_W-1:0] merge_line;
  logic [LMQ_IDX_W-1:0] merge_idx;
  logic [8*VLENB-1:0] image;

  // WRITE-BACK STAGE
  logic w_valid;
  logic [LMQ_IDX_W-1:0] w_idx;
  logic [8*VLENB-1:0] w_image;
  logic [1:0] w_written;
  logic [1:0] w_needed;
  logic w_finish;

  // Lines are merged in tag order as they arrive, while the micro-op may
  // still be generating, so a micro-op can make more requests than there
  // are tags.
  assign read_idx = read_ptr[LMQ_IDX_W-1:0];
  assign read_entry = (read_ptr != tail);
  assign slot_rd_tag = first_tag[read_idx][LOAD_TAG_W-1:0] + LOAD_TAG_W'(read_line);
  assign read_arrived = read_entry && (read_line < lines[read_idx]) && arrived[slot_rd_tag];

  // The last line of an entry merges straight into the write-back stage,
  // and waits in the merge stage while that stage is busy. The slot RAMs
  // hold their output while no read is enabled.
  logic merge_stall;

  assign w_free_next = !w_valid || w_finish;
  assign merge_stall = merge_valid && merge_last && !w_free_next;
  assign read_last = gen_done[read_idx] && (read_line + 1'b1 == lines[read_idx]);
  assign slot_rd_en = read_arrived && !squashed[read_idx] && !merge_stall;
  assign read_drop = read_arrived && squashed[read_idx];
  assign read_pass = read_entry && gen_done[read_idx] && (read_line == lines[read_idx])
      && w_free_next && !merge_valid;
  assign tags_freed = LINE_COUNT_W'(slot_rd_en || read_drop);

  always_ff @(posedge clk) begin
    if (rst) begin
      read_line   <= '0;
      merge_valid <= 1'b0;
    end else begin
      merge_valid <= slot_rd_en || merge_stall;
      if (slot_rd_en || read_drop) read_line <= read_line + 1'b1;
      if ((slot_rd_en && read_last) || read_pass) read_line <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_rd_en) begin
      merge_last    <= read_last;
      merge_error   <= slot_error[slot_rd_tag];
      merge_line    <= slot_line[slot_rd_tag];
      merge_element <= slot_element[slot_rd_tag];
      merge_idx     <= read_idx;
    end
  end

  // ELEMENT PLACEMENT
  // Each piece is cut out of the line as eight bytes and placed at its
  // register offset.
  function automatic logic [8*VLENB-1:0] place_pieces(logic [8*VLENB-1:0] old,
                                                      logic [LINE_BITS-1:0] data,
                                                      piece_t [PIECES-1:0] pieces, logic error);
    logic [8*VLENB-1:0] result;
    logic [63:0] cut[PIECES];
    result = old;
    for (int unsigned p = 0; p < PIECES; p++) begin
      cut[p] = error ? '0 : 64'({data, data} >> (8 * pieces[p].line_offset));
    end
    for (int unsigned j = 0; j < VLENB; j++) begin
      for (int unsigned p = 0; p < PIECES; p++) begin
        logic [REG_OFFSET_W:0] distance;
        distance = (REG_OFFSET_W + 1)'(j) - (REG_OFFSET_W + 1)'(pieces[p].reg_offset);
        if (pieces[p].valid && in_piece(
                (REG_OFFSET_W + 1)'(j), (REG_OFFSET_W + 1)'(pieces[p].reg_offset), pieces[p].length
            )) begin
          result[8*j+:8] = cut[p][8*distance[2:0]+:8];
        end
      end
    end
    return result;
  endfunction

  // ROTATION
  logic [LINE_OFFSET_W-1:0] merge_offset;
  logic [LINE_BITS-1:0] rotated;
  logic [8*VLENB-1:0] merged;

  assign merge_offset = offset[merge_idx];

  always_comb begin
    rotated = merge_error ? '0 : LINE_BITS'({slot_rd_data, slot_rd_data} >> (8 * merge_offset));
    merged  = image;
    for (int unsigned j = 0; j < VLENB; j++) begin
      if (!merge_element && ((LINE_OFFSET_W + 2)'(merge_offset) + (LINE_OFFSET_W + 2)'(j))
          >> LINE_OFFSET_W == (LINE_OFFSET_W + 2)'(merge_line)) begin
        merged[8*j+:8] = rotated[8*(j%LINE_BYTES)+:8];
      end
    end
    if (merge_element) merged = place_pieces(image, slot_rd_data, merge_pieces, merge_error);
  end

  always_ff @(posedge clk) begin
    if (merge_valid && !merge_stall) image <= merged;
  end

  // WRITE-BACK
  logic [PREG_W-1:0] w_pdst;
  logic w_squashed;
  logic w_report;
  logic w_copy_done;
  logic w_writes_done;
  logic [VLENB-1:0] w_bytes;
  logic w_wr_valid;
  logic w_wr_beat;
  logic w_wr_fire;

  assign w_pdst = pdst[w_idx];
  assign w_squashed = squashed[w_idx];
  assign w_report = report_flag[w_idx] && !w_squashed;
  assign w_bytes = bytes[w_idx];
  assign w_copy_done = copy_done[w_idx];
  // The stage finishes with its last write, so back-to-back registers keep
  // the write port busy every cycle.
  logic [1:0] w_written_now;

  assign w_written_now = w_written | (w_wr_fire ? (2'b01 << w_wr_beat) : 2'b00);
  assign w_writes_done = (w_written & w_needed) == w_needed;
  assign w_finish = w_valid && ((w_written_now & w_needed) == w_needed) && w_copy_done;
  assign w_wr_valid = w_valid && !w_writes_done;
  assign w_wr_beat = w_needed[0] && !w_written[0] ? 1'b0 : 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_valid   <= 1'b0;
      w_written <= '0;
    end else begin
      if (w_finish) w_valid <= 1'b0;
      if (w_wr_fire) w_written[w_wr_beat] <= 1'b1;
      if ((merge_valid && merge_last && !merge_stall) || read_pass) begin
        w_valid   <= 1'b1;
        w_written <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid && merge_last && !merge_stall) begin
      w_idx    <= merge_idx;
      w_image  <= merged;
      w_needed <= {|beat_strobes(bytes[merge_idx], 1'b1), |beat_strobes(bytes[merge_idx], 1'b0)};
    end else if (read_pass) begin
      w_idx <= read_idx;
      w_image <= image;
      w_needed <= squashed[read_idx] ? '0 : {|beat_strobes(
          bytes[read_idx], 1'b1
      ), |beat_strobes(
          bytes[read_idx], 1'b0
      )};
    end
  end

  // MERGE COPIES
  logic [LMQ_IDX_W-1:0] copy_idx;
  logic copy_entry;
  logic copy_needed;
  logic copy_beat;  // next beat to ask for
  logic copy_skip;
  logic copy_ask;

  typedef struct packed {
    logic [PREG_W-1:0]     preg;
    logic                  beat;
    logic [DLEN_BYTES-1:0] strobes;
    logic [LMQ_IDX_W-1:0]  idx;
  } copy_meta_t;

  copy_meta_t            copy_meta        [2];
  logic       [DLEN-1:0] copy_buf         [2];
  logic       [     1:0] copy_slot_valid;
  logic       [     1:0] copy_slot_filled;
  logic                  copy_alloc_ptr;
  logic                  copy_fill_ptr;
  logic                  copy_write_ptr;
  logic                  copy_wr_valid;
  logic                  copy_wr_fire;

  assign copy_idx = copy_ptr[LMQ_IDX_W-1:0];
  assign copy_entry = (copy_ptr != tail) && gen_done[copy_idx];
  assign copy_needed = !squashed[copy_idx] && (bytes[copy_idx] != '1);
  assign copy_skip = copy_entry && !copy_beat && !copy_needed;
  assign copy_rd_valid = copy_entry && (copy_needed || copy_beat) && written[pold[copy_idx]]
      && !copy_slot_valid[copy_alloc_ptr];
  assign copy_rd_preg = pold[copy_idx];
  assign copy_rd_beat = copy_beat;
  assign copy_ask = copy_rd_valid && copy_rd_ready;
  assign copy_wr_valid = copy_slot_valid[copy_write_ptr] && copy_slot_filled[copy_write_ptr];

  always_ff @(posedge clk) begin
    if (rst) begin
      copy_beat        <= 1'b0;
      copy_slot_valid  <= '0;
      copy_slot_filled <= '0;
      copy_alloc_ptr   <= 1'b0;
      copy_fill_ptr    <= 1'b0;
      copy_write_ptr   <= 1'b0;
    end else begin
      if (copy_ask) begin
        copy_beat <= !copy_beat;
        copy_slot_valid[copy_alloc_ptr] <= 1'b1;
        copy_alloc_ptr <= !copy_alloc_ptr;
      end
      if (copy_data_valid) begin
        copy_slot_filled[copy_fill_ptr] <= 1'b1;
        copy_fill_ptr <= !copy_fill_ptr;
      end
      if (copy_wr_fire) begin
        copy_slot_valid[copy_write_ptr] <= 1'b0;
        copy_slot_filled[copy_write_ptr] <= 1'b0;
        copy_write_ptr <= !copy_write_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_ask) begin
      copy_meta[copy_alloc_ptr] <= '{
          preg: pdst[copy_idx],
          beat: copy_beat,
          strobes: beat_strobes(~bytes[copy_idx], copy_beat),
          idx: copy_idx
      };
    end
    if (copy_data_valid) copy_buf[copy_fill_ptr] <= copy_data;
  end

  // WRITE PORT
  // A write offered to the register file stays offered until accepted.
  logic wr_hold;
  logic wr_hold_copy;
  logic select_copy;

  assign select_copy = wr_hold ? wr_hold_copy : copy_wr_valid;
  assign wr_valid = !rst && (select_copy ? copy_wr_valid : w_wr_valid);
  assign wr_preg = select_copy ? copy_meta[copy_write_ptr].preg : w_pdst;
  assign wr_beat = select_copy ? copy_meta[copy_write_ptr].beat : w_wr_beat;
  assign wr_data = select_copy ? copy_buf[copy_write_ptr] : beat_data(w_image, w_wr_beat);
  assign wr_strb = select_copy ? copy_meta[copy_write_ptr].strobes : beat_strobes(
      w_bytes, w_wr_beat
  );
  assign copy_wr_fire = select_copy && wr_valid && wr_ready;
  assign w_wr_fire = !select_copy && wr_valid && wr_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_hold      <= 1'b0;
      wr_hold_copy <= 1'b0;
    end else begin
      wr_hold      <= wr_valid && !wr_ready;
      wr_hold_copy <= select_copy;
    end
  end

  // DONE AND REPORT
  // Generation is held off mem_done while a reporting entry is in the stage,
  // which keeps the register file's write ready out of generation.
  assign report_busy = w_valid && w_report;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_valid     <= 1'b0;
      report_valid   <= 1'b0;
      fault_reported <= 1'b0;
    end else begin
      done_valid     <= w_finish && !w_squashed;
      report_valid   <= w_finish && w_report;
      fault_reported <= w_finish && w_report;
    end
  end

  always_ff @(posedge clk) begin
    if (w_finish) done_preg <= w_pdst;
    if (w_finish) begin
      report.rob_idx <= rob_idx[w_idx];
      report.count   <= count[w_idx];
      report.fault   <= !fault_record.trim;
      report.trim    <= fault_record.trim;
      report.cause   <= fault_record.cause;
      report.vstart  <= fault_record.element;
      report.tval    <= fault_record.tval;
    end
  end

  // QUEUE CONTROL
  always_ff @(posedge clk) begin
    if (rst) begin
      head       <= '0;
      tail       <= '0;
      commit_ptr <= '0;
      read_ptr   <= '0;
      copy_ptr   <= '0;
      gen_done   <= '0;
      squashed   <= '0;
      copy_done  <= '0;
    end else begin
      commit_ptr <= commit_next;
      if (start_valid && !start.store) begin
        tail                <= tail + 1'b1;
        gen_done[tail_idx]  <= 1'b0;
        squashed[tail_idx]  <= 1'b0;
        copy_done[tail_idx] <= 1'b0;
      end
      if (end_valid && !end_info.store) gen_done[last_idx] <= 1'b1;
      if (w_finish) head <= head + 1'b1;
      if ((slot_rd_en && read_last) || read_pass) read_ptr <= read_ptr + 1'b1;
      if (copy_skip) begin
        copy_done[copy_idx] <= 1'b1;
        copy_ptr <= copy_ptr + 1'b1;
      end
      if (copy_ask && copy_beat) copy_ptr <= copy_ptr + 1'b1;
      if (copy_wr_fire && copy_meta[copy_write_ptr].beat) begin
        copy_done[copy_meta[copy_write_ptr].idx] <= 1'b1;
      end
      if (squash) begin
        commit_ptr <= tail;
        for (int unsigned e = 0; e < LMQ_DEPTH; e++) begin
          if ((LMQ_IDX_W'(e) - commit_next[LMQ_IDX_W-1:0]) < LMQ_IDX_W'(tail - commit_next)
              || (tail - commit_next) == PTR_W'(LMQ_DEPTH)) begin
            squashed[e] <= 1'b1;
            gen_done[e] <= 1'b1;
          end
        end
      end
    end
  end

  // ENTRY PAYLOAD
  always_ff @(posedge clk) begin
    if (start_valid && !start.store) begin
      pdst[tail_idx]        <= start.pdst;
      pold[tail_idx]        <= start.pold;
      rob_idx[tail_idx]     <= start.rob_idx;
      offset[tail_idx]      <= start.offset;
      first_tag[tail_idx]   <= tag_tail_ptr + TAG_PTR_W'(tags_taken);
      report_flag[tail_idx] <= 1'b0;
    end
    if (start_valid && !start.store) lines[tail_idx] <= '0;
    if (!gen_done[last_idx]) lines[last_idx] <= lines[last_idx] + REQ_COUNT_W'(tags_taken);
    if (end_valid && !end_info.store) begin
      bytes[last_idx]       <= end_info.bytes;
      report_flag[last_idx] <= end_info.report;
      count[last_idx]       <= end_info.count;
    end
    // an entry squashed in generation keeps the tags it already took
    if (squash && tail != commit_next && !gen_done[last_idx]) bytes[last_idx] <= '0;
  end

  // BUSY REGISTERS
  always_comb begin
    busy_regs = '0;
    for (int unsigned e = 0; e < LMQ_DEPTH; e++) begin
      if ((LMQ_IDX_W'(e) - head[LMQ_IDX_W-1:0]) < LMQ_IDX_W'(tail - head)
          || (tail - head) == PTR_W'(LMQ_DEPTH)) begin
        busy_regs[pdst[e]] = 1'b1;
        if (!copy_done[e]) busy_regs[pold[e]] = 1'b1;
      end
    end
  end

endmodule
