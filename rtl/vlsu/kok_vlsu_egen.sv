// Strided and indexed element addresses, index fetch and line coalescing.
module kok_vlsu_egen
  import kok_pkg::*;
  import kok_vlsu_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic squash,

    // INDEX GROUPS
    input logic                             group_push,
    input logic [ MAX_UOPS-1:0][PREG_W-1:0] group_pregs,
    input logic [  UOP_IDX_W:0]             group_count,
    input logic [PHYS_REGS-1:0]             written,

    // INDEX READS
    output logic              index_rd_valid,
    input  logic              index_rd_ready,
    output logic [PREG_W-1:0] index_rd_preg,
    output logic              index_rd_beat,
    input  logic              index_data_valid,
    input  logic              index_data_beat,
    input  logic [  DLEN-1:0] index_data,

    // MICRO-OP
    input logic               start,            // micro-op enters generation
    input logic               start_first,
    input logic               start_indexed,
    input sew_e               start_eew,
    input sew_e               start_index_eew,
    input logic [   VL_W-1:0] start_elem_base,
    input logic [   XLEN-1:0] start_base,
    input logic [   XLEN-1:0] start_stride,
    input logic [UOP_IDX_W:0] start_regs,       // index registers of the micro-op
    input logic [  VLENB-1:0] start_bytes,      // active register bytes
    input logic               start_skip,       // instruction already stopped
    input logic               stop,             // fault found, generate nothing more
    input logic               consume,          // head request taken

    // HEAD REQUEST
    output logic                    head_valid,
    output logic   [ LINE_VA_W-1:0] head_line_va,
    output logic   [REG_OFFSET_W:0] head_element,  // within the micro-op
    output logic   [      XLEN-1:0] head_address,  // first byte of the head part
    output logic   [LINE_BYTES-1:0] head_bytes,
    output piece_t [    PIECES-1:0] head_pieces,
    output logic                    done,
    output logic                    last           // done after this consume
);

  localparam int unsigned E = ELEMS_PER_CYCLE;
  localparam int unsigned E_LOG = $clog2(E);
  localparam int unsigned SLOTS = 2 * E;  // both parts of every element
  localparam int unsigned LOCAL_W = REG_OFFSET_W + 1;
  localparam int unsigned VLENB_LOG = $clog2(VLENB);
  localparam int unsigned GROUP_W = MAX_UOPS * PREG_W + UOP_IDX_W + 1;
  localparam int unsigned BUFFER_W = $clog2(INDEX_BUFFERS + 1);
  localparam int unsigned BUFFER_PTR_W = $clog2(INDEX_BUFFERS);  // a power of two

  // INDEX GROUP QUEUE
  // One entry per indexed micro-op between the entry stage and generation.
  logic                            group_valid;
  logic                            group_pop;
  logic [ GROUP_W-1:0]             group_data;
  logic [MAX_UOPS-1:0][PREG_W-1:0] group_head_pregs;
  logic [ UOP_IDX_W:0]             group_head_count;
  logic                            group_ready;
  logic [         2:0]             group_entries;

  kok_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(4)
  ) u_groups (
      .clk       (clk),
      .rst       (rst),
      .flush     (squash),
      .push_valid(group_push && !squash),
      .push_ready(group_ready),
      .push_data ({group_pregs, group_count}),
      .pop_valid (group_valid),
      .pop_ready (group_pop),
      .pop_data  (group_data),
      .count     (group_entries)
  );

  assign {group_head_pregs, group_head_count} = group_data;

  // INDEX FETCH
  logic [UOP_IDX_W-1:0] fetch_reg;
  logic                 fetch_beat;
  logic [ BUFFER_W-1:0] in_flight;  // registers asked for and not yet buffered
  logic [ BUFFER_W-1:0] buffered;
  logic                 fetch_fire;
  logic                 buffer_push;
  logic                 buffer_pop;
  logic [     DLEN-1:0] first_beat;

  assign index_rd_preg = group_head_pregs[fetch_reg];
  assign index_rd_beat = fetch_beat;
  assign index_rd_valid = !rst && !squash && group_valid && written[index_rd_preg]
      && (fetch_beat || (in_flight + buffered) < BUFFER_W'(INDEX_BUFFERS));
  assign fetch_fire = index_rd_valid && index_rd_ready;
  assign group_pop = fetch_fire && fetch_beat
      && ((UOP_IDX_W + 1)'(fetch_reg) + 1'b1 == group_head_count);
  assign buffer_push = index_data_valid && index_data_beat;

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      fetch_reg  <= '0;
      fetch_beat <= 1'b0;
      in_flight  <= '0;
    end else begin
      if (fetch_fire) begin
        fetch_beat <= !fetch_beat;
        if (fetch_beat) fetch_reg <= group_pop ? '0 : fetch_reg + 1'b1;
      end
      in_flight <= in_flight + BUFFER_W'(fetch_fire && !fetch_beat) - BUFFER_W'(buffer_push);
    end
  end

  always_ff @(posedge clk) begin
    if (index_data_valid && !index_data_beat) first_beat <= index_data;
  end

  // INDEX BUFFERS
  logic [8*VLENB-1:0] buffer_image[INDEX_BUFFERS];
  logic [8*VLENB-1:0] arriving;
  logic [BUFFER_PTR_W-1:0] buffer_head;
  logic [BUFFER_PTR_W-1:0] buffer_tail;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      arriving[8*LANE_REG_BYTES*l+:64]     = first_beat[64*l+:64];
      arriving[8*(LANE_REG_BYTES*l+8)+:64] = index_data[64*l+:64];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      buffered    <= '0;
      buffer_head <= '0;
      buffer_tail <= '0;
    end else begin
      buffered <= buffered + BUFFER_W'(buffer_push) - BUFFER_W'(buffer_pop);
      if (buffer_push) buffer_tail <= buffer_tail + 1'b1;
      if (buffer_pop) buffer_head <= buffer_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push) buffer_image[buffer_tail] <= arriving;
  end

  // ADDRESS STAGE
  logic               a_busy;
  logic               a_stopped;
  logic               a_fresh;  // first cycle of the micro-op
  logic               a_indexed;
  sew_e               a_eew;
  sew_e               a_index_eew;
  logic [LOCAL_W-1:0] a_cur;
  logic [  VLENB-1:0] a_active;  // active elements from a_cur on
  logic [   XLEN-1:0] a_addr;  // element a_cur, or the base when indexed
  logic [   XLEN-1:0] a_multiple                                         [E];  // i times the stride
  logic [   XLEN-1:0] a_step;
  logic [   XLEN-1:0] a_span;  // stride times the elements of a register
  logic [   XLEN-1:0] a_next_uop;  // element 0 of the next micro-op
  logic [UOP_IDX_W:0] a_regs_left;
  logic               a_first_reg;
  logic [LOCAL_W-1:0] a_per_reg;  // indices taken from one register
  logic [        2:0] a_index_eighth;
  logic [8*VLENB-1:0] work;
  logic [LOCAL_W-1:0] work_left;
  logic               a_finished;
  logic               a_form;
  logic               b_free;
  logic               load_work;

  logic [  VLENB-1:0] start_active;
  logic [LOCAL_W-1:0] start_count;
  logic [LOCAL_W-1:0] start_per_reg;
  logic [   XLEN-1:0] start_multiple                                     [E];
  logic [        2:0] start_index_eighth;

  // A register holding fewer indices than the micro-op has elements is
  // entered at a multiple of VLENB / 8.
  assign start_index_eighth = 3'((start_elem_base << start_index_eew) >> (VLENB_LOG - 3));

  always_comb begin
    start_count   = LOCAL_W'(VLENB >> start_eew);
    start_per_reg = LOCAL_W'(VLENB >> start_index_eew);
    if (start_per_reg > start_count) start_per_reg = start_count;
    start_active = '0;
    unique case (start_eew)
      SEW_8:   start_active = start_bytes;
      SEW_16:  for (int unsigned j = 0; j < VLENB / 2; j++) start_active[j] = start_bytes[2*j];
      SEW_32:  for (int unsigned j = 0; j < VLENB / 4; j++) start_active[j] = start_bytes[4*j];
      default: for (int unsigned j = 0; j < VLENB / 8; j++) start_active[j] = start_bytes[8*j];
    endcase
    if (start_skip) start_active = '0;
    for (int unsigned i = 0; i < E; i++) begin
      start_multiple[i] = '0;
      for (int unsigned b = 0; b <= E_LOG; b++) begin
        if (i[b]) start_multiple[i] = start_multiple[i] + (start_stride << b);
      end
    end
  end

  assign a_finished = a_stopped || (a_active == '0);
  assign a_form = a_busy && !a_finished && b_free && (!a_indexed || work_left != '0);

  // The next index register is loaded as the last batch of the current one
  // leaves, so a register boundary costs no cycle.
  assign load_work = a_busy && a_indexed && !a_finished && a_regs_left != '0 && buffered != '0
      && (work_left == '0 || (a_form && work_left == LOCAL_W'(E)));
  // The first index register is taken as the micro-op starts when it is
  // already buffered.
  logic start_load;

  assign start_load = start && start_indexed && start_regs != '0 && buffered != '0;
  assign buffer_pop = start_load || load_work
      || (a_busy && a_finished && a_regs_left != '0 && buffered != '0);

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      a_busy    <= 1'b0;
      a_stopped <= 1'b0;
      a_fresh   <= 1'b0;
      a_active  <= '0;
      work_left <= '0;
    end else begin
      a_fresh <= start;
      if (start) begin
        a_busy    <= 1'b1;
        a_stopped <= start_skip;
        a_active  <= start_active;
        work_left <= start_load ? start_per_reg : '0;
      end else begin
        if (stop) a_stopped <= 1'b1;
        if (a_form) begin
          a_active  <= a_active >> E;
          work_left <= work_left - LOCAL_W'(E);
        end
        if (load_work) work_left <= a_per_reg;
        if (a_finished && (a_regs_left == '0 || (buffer_pop && a_regs_left == 1))) a_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_indexed      <= start_indexed;
      a_eew          <= start_eew;
      a_index_eew    <= start_index_eew;
      a_cur          <= '0;
      a_addr         <= (start_indexed || start_first) ? start_base : a_next_uop;
      a_multiple     <= start_multiple;
      a_step         <= start_stride << E_LOG;
      a_span         <= start_stride << (VLENB_LOG - 32'(start_eew));
      a_regs_left    <= start_indexed ? start_regs - (UOP_IDX_W + 1)'(start_load) : '0;
      a_first_reg    <= !start_load;
      a_per_reg      <= start_per_reg;
      a_index_eighth <= start_index_eighth;
    end else begin
      if (a_fresh) a_next_uop <= a_addr + a_span;
      if (a_form) begin
        a_cur <= a_cur + LOCAL_W'(E);
        if (!a_indexed) a_addr <= a_addr + a_step;
      end
      if (buffer_pop) begin
        a_regs_left <= a_regs_left - 1'b1;
        a_first_reg <= 1'b0;
      end
    end
  end

  // WORK REGISTER
  // Indices are consumed from the bottom of the work register.
  logic [8*VLENB-1:0] work_shifted;
  logic [        2:0] load_eighth;
  logic [8*VLENB-1:0] work_loaded;

  assign load_eighth  = a_first_reg ? a_index_eighth : '0;
  assign work_loaded  = buffer_image[buffer_head] >> (VLENB * load_eighth);
  assign work_shifted = work >> (8 * E << a_index_eew);

  always_ff @(posedge clk) begin
    if (start_load) work <= buffer_image[buffer_head] >> (VLENB * start_index_eighth);
    else if (load_work) work <= work_loaded;
    else if (a_form) work <= work_shifted;
  end

  // BATCH OF ELEMENT ADDRESSES
  logic [XLEN-1:0] batch_va[E];

  always_comb begin
    for (int unsigned i = 0; i < E; i++) begin
      logic [XLEN-1:0] index;
      unique case (a_index_eew)
        SEW_8:   index = XLEN'(work[8*i+:8]);
        SEW_16:  index = XLEN'(work[16*i+:16]);
        SEW_32:  index = XLEN'(work[32*i+:32]);
        default: index = XLEN'(work[64*i+:64]);
      endcase
      batch_va[i] = a_addr + (a_indexed ? index : a_multiple[i]);
    end
  end

  // COALESCING STAGE
  logic [   XLEN-1:0] b_va                                                            [E];
  logic [LOCAL_W-1:0] b_cur;
  sew_e               b_eew;
  logic [  SLOTS-1:0] b_left;  // parts not yet requested
  logic [  SLOTS-1:0] b_parts;  // b_left without the second parts of unsplit elements
  logic [  SLOTS-1:0] taken_parts;
  logic [  SLOTS-1:0] b_remaining;
  logic               consume_last;

  assign b_remaining = b_parts & ~(consume ? taken_parts : '0);
  assign consume_last = consume && (b_remaining == '0);
  assign b_free = (b_parts == '0) || consume_last;

  // parts of every element
  logic   [LINE_VA_W-1:0] slot_line   [SLOTS];
  logic   [     XLEN-1:0] slot_address[SLOTS];
  piece_t                 slot_piece  [SLOTS];
  logic   [  LOCAL_W-1:0] slot_element[SLOTS];
  logic   [        E-1:0] batch_split;

  always_comb begin
    for (int unsigned i = 0; i < E; i++) begin
      logic [LINE_OFFSET_W:0] offset;
      logic [LINE_OFFSET_W:0] first_length;
      logic [            3:0] size;
      size = 4'(1 << b_eew);
      offset = {1'b0, b_va[i][LINE_OFFSET_W-1:0]};
      batch_split[i] = (offset + (LINE_OFFSET_W + 1)'(size)) > (LINE_OFFSET_W + 1)'(LINE_BYTES);
      first_length = batch_split[i] ? (LINE_OFFSET_W + 1)'(LINE_BYTES) - offset
                                    : (LINE_OFFSET_W + 1)'(size);
      b_parts[2*i] = b_left[2*i];
      b_parts[2*i+1] = b_left[2*i+1] && batch_split[i];
      slot_element[2*i] = b_cur + LOCAL_W'(i);
      slot_element[2*i+1] = b_cur + LOCAL_W'(i);
      slot_line[2*i] = b_va[i][XLEN-1:LINE_OFFSET_W];
      slot_line[2*i+1] = b_va[i][XLEN-1:LINE_OFFSET_W] + 1'b1;
      slot_address[2*i] = b_va[i];
      slot_address[2*i+1] = {slot_line[2*i+1], {LINE_OFFSET_W{1'b0}}};
      slot_piece[2*i] = '{
          valid: 1'b1,
          reg_offset: REG_OFFSET_W'(slot_element[2*i] << b_eew),
          line_offset: b_va[i][LINE_OFFSET_W-1:0],
          length: 3'(first_length - 1'b1)
      };
      slot_piece[2*i+1] = '{
          valid: 1'b1,
          reg_offset: REG_OFFSET_W'(slot_element[2*i] << b_eew) + REG_OFFSET_W'(first_length),
          line_offset: '0,
          length: 3'((LINE_OFFSET_W + 1)'(size) - first_length - 1'b1)
      };
    end
  end

  // Parts are taken in element order while they fall in the head line, up
  // to four. The first part in another line ends the request, so a store
  // never writes a later element before an earlier one.
  logic [LINE_VA_W-1:0] line_of_head;
  logic [    SLOTS-1:0] head_one;

  always_comb begin
    logic found;
    logic blocked;
    int unsigned taken;
    found = 1'b0;
    blocked = 1'b0;
    taken = 0;
    taken_parts = '0;
    head_one = '0;
    line_of_head = '0;
    head_pieces = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (b_parts[s]) begin
        if (!found) begin
          found = 1'b1;
          head_one[s] = 1'b1;
          line_of_head = slot_line[s];
        end
        if (!blocked && slot_line[s] == line_of_head && taken < PIECES) begin
          taken_parts[s] = 1'b1;
          head_pieces[taken] = slot_piece[s];
          taken++;
        end else begin
          blocked = 1'b1;
        end
      end
    end
  end

  always_comb begin
    head_element = '0;
    head_address = '0;
    head_bytes   = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (head_one[s]) begin
        head_element = slot_element[s];
        head_address = slot_address[s];
      end
    end
    for (int unsigned p = 0; p < PIECES; p++) begin
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        if (head_pieces[p].valid && b >= head_pieces[p].line_offset
            && b <= 32'(head_pieces[p].line_offset) + 32'(head_pieces[p].length)) begin
          head_bytes[b] = 1'b1;
        end
      end
    end
  end

  assign head_line_va = line_of_head;
  assign head_valid   = (b_parts != '0) && !a_stopped;

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      b_left <= '0;
    end else if (stop || (start && start_skip)) begin
      b_left <= '0;
    end else if (a_form) begin
      for (int unsigned i = 0; i < E; i++) begin
        b_left[2*i]   <= a_active[i];
        b_left[2*i+1] <= a_active[i];
      end
    end else begin
      b_left <= b_remaining;
    end
  end

  always_ff @(posedge clk) begin
    if (a_form) begin
      b_va  <= batch_va;
      b_cur <= a_cur;
      b_eew <= a_eew;
    end
  end

  assign done = !a_busy && (b_parts == '0);
  assign last = consume_last && (!a_busy || (a_finished && a_regs_left == '0));

endmodule
