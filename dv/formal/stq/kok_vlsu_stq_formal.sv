// Store queue under a model of generation, commit, register reads and writes, for SymbiYosys.
module kok_vlsu_stq_formal
  import kok_pkg::*;
  import kok_vlsu_pkg::*;
#(
    parameter int unsigned LINE_CHOICE_W = 2
) (
    input logic                     clk,
    input logic                     free_rst,
    input logic                     start_try,
    input logic [       PREG_W-1:0] start_pdata,
    input logic [LINE_OFFSET_W-1:0] start_offset,
    input logic                     emit_try,
    input logic [LINE_CHOICE_W-1:0] emit_line,
    input logic                     end_try,
    input logic [              1:0] commit_try,
    input logic                     squash_try,
    input logic                     drain_rd_ready,
    input logic [         DLEN-1:0] drain_data,
    input logic                     st_ready,
    input logic                     ack_try,
    input logic [LINE_CHOICE_W-1:0] probe_line,
    input logic [   LINE_BYTES-1:0] probe_bytes,
    input logic [              1:0] track_try
);

  localparam int unsigned K = UNIT_LINES_PER_CYCLE;

  logic started;
  logic rst;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst = free_rst || !started;

  // Line addresses are drawn from a few values, which is enough for every
  // overlap and keeps the solver fast.

  // GENERATION MODEL
  // Unit-stride store micro-ops of one whole register, one or two lines
  // each, as the address generator emits them: a queue slot is taken with
  // each line, the line arrives a cycle later, and the micro-op ends with or
  // after its last line.
  logic g_active;
  logic [LINE_COUNT_W-1:0] g_total;
  logic [LINE_COUNT_W-1:0] g_emitted;
  logic [LINE_OFFSET_W-1:0] g_offset;
  logic [SPAN_BYTES-1:0] g_span;
  logic room;
  logic sq_free;
  logic start_valid;
  gen_start_t start;
  logic emit;
  logic end_valid;
  gen_end_t end_info;
  logic squash;
  logic line_valid;
  gen_line_t line;
  logic [LINE_COUNT_W-1:0] start_total;

  assign start_total = (32'(start_offset) + VLENB > LINE_BYTES) ? LINE_COUNT_W'(2) : LINE_COUNT_W'(1);
  assign start_valid = start_try && !g_active && room && !squash && !rst;
  assign emit = g_active && emit_try && sq_free && g_emitted != g_total && !squash;
  assign end_valid = g_active && end_try && !squash && (g_emitted + LINE_COUNT_W'(emit) == g_total);
  assign g_span = SPAN_BYTES'({VLENB{1'b1}}) << g_offset;

  always_comb begin
    start = '0;
    start.store = 1'b1;
    start.pdata = start_pdata;
    start.offset = start_offset;
    end_info = '0;
    end_info.store = 1'b1;
    end_info.bytes = '1;
    end_info.lines = REQ_COUNT_W'(g_total);
    end_info.count = 1;
  end

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      g_active <= 1'b0;
    end else begin
      if (end_valid) g_active <= 1'b0;
      if (start_valid) begin
        g_active  <= 1'b1;
        g_total   <= start_total;
        g_emitted <= '0;
        g_offset  <= start_offset;
      end else if (emit) begin
        g_emitted <= g_emitted + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || squash) line_valid <= 1'b0;
    else line_valid <= emit;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      line <= '0;
      line.line <= LINE_ADDR_W'(emit_line);
      line.index <= LINE_IDX_W'(g_emitted);
      line.bytes <= g_span[LINE_BYTES*g_emitted[0]+:LINE_BYTES];
    end
  end

  // COMMIT AND SQUASH
  // A store micro-op commits after it ends, in order. The squash cuts every
  // micro-op that has not committed, and no commit comes with it.
  logic [5:0] ended;
  logic [1:0] stores_committed;

  assign squash = squash_try && started && !rst;

  always_comb begin
    stores_committed = '0;
    if (!squash) begin
      if (commit_try == 2'd2 && ended >= 6'd2) stores_committed = 2'd2;
      else if (commit_try != 2'd0 && ended != '0) stores_committed = 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      ended <= '0;
    end else begin
      ended <= ended + 6'(end_valid) - 6'(stores_committed);
    end
  end

  // REGISTER FILE MODEL
  // Every register is written, and data returns two cycles after a read.
  logic drain_rd_valid;
  logic [PREG_W-1:0] drain_rd_preg;
  logic drain_rd_beat;
  logic [1:0] read_valid;
  logic [1:0] read_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[0], drain_rd_valid && drain_rd_ready};
    end
    read_beat <= {read_beat[0], drain_rd_beat};
  end

  // LINE BUFFER MODEL
  // Every accepted write is acknowledged later, in order.
  logic st_valid;
  logic [LINE_ADDR_W-1:0] st_line;
  logic [LINE_BITS-1:0] st_data;
  logic [LINE_BYTES-1:0] st_strb;
  logic st_fire;
  logic ack_valid;
  logic [4:0] acks_owed;

  assign st_fire   = st_valid && st_ready;
  assign ack_valid = ack_try && acks_owed != '0;

  always_ff @(posedge clk) begin
    if (rst) acks_owed <= '0;
    else acks_owed <= acks_owed + 5'(st_fire) - 5'(ack_valid);
  end

  // DESIGN
  logic probe_wait[K];
  logic [SQ_PTR_W-1:0] probe_store[K];
  logic [SQ_PTR_W-1:0] retire_ptr;
  logic [SQ_PTR_W-1:0] tail_ptr;
  logic [PHYS_REGS-1:0] busy_regs;
  logic empty;
  logic [LINE_ADDR_W-1:0] probe_lines[K];
  logic [LINE_BYTES-1:0] probe_masks[K];

  assign probe_lines[0] = LINE_ADDR_W'(probe_line);
  assign probe_masks[0] = probe_bytes;

  kok_vlsu_stq u_stq (
      .clk             (clk),
      .rst             (rst),
      .squash          (squash),
      .start_valid     (start_valid),
      .start           (start),
      .end_valid       (end_valid),
      .end_info        (end_info),
      .sq_taken        (emit),
      .line_valid      (line_valid),
      .line            (line),
      .line_store      (1'b1),
      .room            (room),
      .sq_free         (sq_free),
      .stores_committed(stores_committed),
      .tag_tail_ptr    ('0),
      .tags_taken      ('0),
      .load_send_ptr   ('0),
      .probe_line      (probe_lines),
      .probe_bytes     (probe_masks),
      .probe_wait      (probe_wait),
      .probe_store     (probe_store),
      .retire_ptr      (retire_ptr),
      .tail_ptr        (tail_ptr),
      .written         ('1),
      .drain_rd_valid  (drain_rd_valid),
      .drain_rd_ready  (drain_rd_ready),
      .drain_rd_preg   (drain_rd_preg),
      .drain_rd_beat   (drain_rd_beat),
      .drain_data_valid(read_valid[1]),
      .drain_data_beat (read_beat[1]),
      .drain_data      (drain_data),
      .st_valid        (st_valid),
      .st_ready        (st_ready),
      .st_line         (st_line),
      .st_data         (st_data),
      .st_strb         (st_strb),
      .ack_valid       (ack_valid),
      .busy_regs       (busy_regs),
      .empty           (empty)
  );

  // TRACKED STORE LINES
  // The solver picks two store lines as they arrive, the second younger
  // than the first. A tracked line is held until it retires or is squashed.
  // Its line address is not shared by any other store line held meanwhile,
  // so its write can be recognized at the port.
  logic [1:0] tracked;
  logic [SQ_PTR_W-1:0] t_position[2];
  logic [LINE_ADDR_W-1:0] t_line[2];
  logic [LINE_BYTES-1:0] t_bytes[2];
  logic [1:0] t_sent[2];
  logic push;
  logic [1:0] t_retired;
  logic [1:0] t_squashed;
  logic [1:0] t_write;
  logic [SQ_PTR_W-1:0] squash_tail;

  assign push = line_valid && !squash;
  assign squash_tail = u_stq.squash_tail;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      t_retired[t] = tracked[t] && u_stq.retire && retire_ptr == t_position[t];
      t_squashed[t] = tracked[t] && squash
          && (t_position[t] - retire_ptr) >= (squash_tail - retire_ptr);
      t_write[t] = tracked[t] && st_fire && st_line == t_line[t];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (t_retired[t] || t_squashed[t]) tracked[t] <= 1'b0;
        if (t_write[t] && t_sent[t] != '1) t_sent[t] <= t_sent[t] + 1'b1;
      end
      if (push && track_try[0] && !tracked[0] && !tracked[1]) begin
        tracked[0] <= 1'b1;
        t_position[0] <= u_stq.sq_push;
        t_line[0] <= line.line;
        t_bytes[0] <= line.bytes;
        t_sent[0] <= '0;
      end
      if (push && track_try[1] && tracked[0] && !tracked[1]) begin
        tracked[1] <= 1'b1;
        t_position[1] <= u_stq.sq_push;
        t_line[1] <= line.line;
        t_bytes[1] <= line.bytes;
        t_sent[1] <= '0;
      end
    end
  end

  logic [LINE_CHOICE_W-1:0] held_line[STORE_QUEUE];
  logic line_held;

  always_ff @(posedge clk) begin
    if (push) held_line[u_stq.sq_push[SQ_IDX_W-1:0]] <= LINE_CHOICE_W'(line.line);
  end

  always_comb begin
    line_held = 1'b0;
    for (int k = 0; k < STORE_QUEUE; k++) begin
      if (SQ_PTR_W'(k) < u_stq.sq_push - retire_ptr
          && held_line[SQ_IDX_W'(retire_ptr + SQ_PTR_W'(k))] == LINE_CHOICE_W'(line.line)) begin
        line_held = 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      for (int t = 0; t < 2; t++) begin
        assume (!(push && tracked[t] && line.line == t_line[t]));
      end
      assume (!(push && (track_try != '0) && line_held));
    end
  end

  // PROPERTIES
  // Load order: a load line that overlaps a tracked store line is told to
  // wait for that store or a younger one. Store order: each tracked line is
  // written once with its own bytes before it retires, never after a
  // younger tracked line, and never once squashed.
  logic [1:0] probe_ordered;
  logic [1:0] written_once;
  logic [1:0] strobes_match;
  logic in_order;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      probe_ordered[t] = !(tracked[t] && probe_lines[0] == t_line[t]
                           && (probe_bytes & t_bytes[t]) != '0)
          || (probe_wait[0]
              && (probe_store[0] - retire_ptr) >= (t_position[t] - retire_ptr));
      written_once[t] = !(t_write[t] && t_sent[t] != '0) && !(t_retired[t] && t_sent[t] != 2'd1)
          && !(t_squashed[t] && t_sent[t] != '0);
      strobes_match[t] = !t_write[t] || st_strb == t_bytes[t];
    end
    in_order = !(t_write[1] && tracked[0] && t_sent[0] == '0);
  end

  always_comb begin
    if (started && !rst) begin
      a_load_waits : assert (probe_ordered == '1);
      a_written_once : assert (written_once == '1);
      a_strobes : assert (strobes_match == '1);
      a_in_order : assert (in_order);
    end
  end

  // REACHED STATES
  always_comb begin
    if (started && !rst) begin
      c_retire_tracked : cover (t_retired[1] && t_sent[1] == 2'd1);
      c_wait_tracked : cover (tracked[0] && probe_wait[0] && probe_lines[0] == t_line[0]);
    end
  end

endmodule
