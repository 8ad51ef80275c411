// AXI4 subordinate memory with latency, backpressure, reordering and error injection.
module kok_lbuf_axi_mem
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    input  logic                  axi_awvalid,
    output logic                  axi_awready,
    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [      PA_W-1:0] axi_awaddr,
    input  logic [           7:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic                  axi_wvalid,
    output logic                  axi_wready,
    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,
    output logic                  axi_bvalid,
    input  logic                  axi_bready,
    output logic [  AXI_ID_W-1:0] axi_bid,
    output logic [           1:0] axi_bresp,
    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    input  logic [  AXI_ID_W-1:0] axi_arid,
    input  logic [      PA_W-1:0] axi_araddr,
    input  logic [           7:0] axi_arlen,
    input  logic [           2:0] axi_arsize,
    input  logic [           1:0] axi_arburst,
    output logic                  axi_rvalid,
    input  logic                  axi_rready,
    output logic [  AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [           1:0] axi_rresp,
    output logic                  axi_rlast
);

  localparam int unsigned LINE_BEATS = AXI_BEATS_PER_LINE;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] data_t;

  typedef struct {
    int unsigned id;
    line_t       line;
    longint      due;
    int          beat;
    int          error_beat;  // -1 for a clean fill
  } read_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  typedef struct {
    longint due;
    logic   error;
  } resp_t;

  // KNOBS
  int unsigned latency_min = 4;
  int unsigned latency_max = 12;
  int unsigned ready_pct = 100;  // AR, AW and W ready
  int unsigned valid_pct = 100;  // R and B valid once due
  int unsigned read_error_pct = 0;
  int unsigned write_error_pct = 0;
  logic in_order = 1'b0;  // R serves the oldest due read, for cycle-exact runs

  // STATE
  data_t mem[line_t];
  read_t reads[$];
  line_t aw_lines[$];
  beat_t w_beats[$];
  resp_t resps[$];
  logic [READ_IDS-1:0] id_busy;
  int current;  // read burst on R, -1 when idle
  longint now;

  // RESULTS
  int unsigned protocol_errors;
  int unsigned ar_count;
  int unsigned aw_count;
  int unsigned read_errors;  // fills sent with an error beat
  int unsigned write_errors;
  logic b_error_order[$];  // error flag of every B, in order
  longint read_error_time[line_t];  // last errored fill per line

  function automatic data_t initial_line(line_t line);
    data_t value;
    for (int unsigned w = 0; w < LINE_BITS / 32; w++) begin
      value[32*w+:32] = 32'(line) * 32'h9e37_79b9 ^ 32'(w * 32'h0101_0101) ^ 32'(line >> 20);
    end
    return value;
  endfunction

  function automatic data_t read_line(line_t line);
    if (!mem.exists(line)) mem[line] = initial_line(line);
    return mem[line];
  endfunction

  function automatic void write_bytes(line_t line, data_t data, logic [LINE_BYTES-1:0] strb);
    data_t value;
    value = read_line(line);
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    mem[line] = value;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic chance(int unsigned pct);
    return pick(100) < pct;
  endfunction

  task automatic clear();
    reads.delete();
    aw_lines.delete();
    w_beats.delete();
    resps.delete();
    id_busy = '0;
    current = -1;
  endtask

  initial begin
    clear();
    now = 0;
    protocol_errors = 0;
    ar_count = 0;
    aw_count = 0;
    read_errors = 0;
    write_errors = 0;
  end

  always @(posedge clk) begin
    now++;
    if (rst) begin
      clear();
      axi_arready <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_bvalid  <= 1'b0;
    end else begin
      // READ ADDRESS
      if (axi_arvalid && axi_arready) begin
        read_t r;
        if (id_busy[axi_arid] || axi_arlen != 8'(LINE_BEATS - 1)
            || axi_arburst != 2'b01 || axi_araddr[LINE_OFFSET_W-1:0] != '0
            || (1 << axi_arsize) != AXI_STRB_W) begin
          protocol_errors++;
        end
        id_busy[axi_arid] = 1'b1;
        r.id = axi_arid;
        r.line = axi_araddr[PA_W-1:LINE_OFFSET_W];
        r.due = now + longint'($urandom_range(latency_max, latency_min));
        r.beat = 0;
        r.error_beat = chance(read_error_pct) ? int'(pick(LINE_BEATS)) : -1;
        if ($test$plusargs("debug"))
          $display(
              "[%0d] MEM AR id %0d err_beat %0d pct %0d", now, r.id, r.error_beat, read_error_pct
          );
        reads.push_back(r);
        ar_count++;
      end

      // READ DATA
      if (axi_rvalid && axi_rready) begin
        if (axi_rlast) begin
          if (reads[current].error_beat >= 0) begin
            read_errors++;
            read_error_time[reads[current].line] = now;
          end
          id_busy[reads[current].id] = 1'b0;
          reads.delete(current);
        end else begin
          reads[current].beat++;
        end
        current = -1;
        axi_rvalid <= 1'b0;
      end

      if (current < 0 && chance(valid_pct)) begin
        int due[$];
        due.delete();
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= now) due.push_back(i);
        end
        if (due.size() > 0) begin
          data_t line_data;
          current   = in_order ? due[0] : due[pick(due.size())];
          line_data = read_line(reads[current].line);
          axi_rvalid <= 1'b1;
          axi_rid <= AXI_ID_W'(reads[current].id);
          axi_rlast <= (reads[current].beat == LINE_BEATS - 1);
          if (reads[current].beat == reads[current].error_beat) begin
            axi_rresp <= RESP_SLVERR;
            axi_rdata <= {(AXI_DATA_W / 32) {$urandom()}};
          end else begin
            axi_rresp <= RESP_OKAY;
            axi_rdata <= line_data[reads[current].beat*AXI_DATA_W+:AXI_DATA_W];
          end
        end
      end

      // WRITE ADDRESS AND DATA
      if (axi_awvalid && axi_awready) begin
        if (axi_awid != '0 || axi_awlen != 8'(LINE_BEATS - 1) || axi_awburst != 2'b01
            || axi_awaddr[LINE_OFFSET_W-1:0] != '0 || (1 << axi_awsize) != AXI_STRB_W) begin
          protocol_errors++;
        end
        aw_lines.push_back(axi_awaddr[PA_W-1:LINE_OFFSET_W]);
        aw_count++;
      end
      if (axi_wvalid && axi_wready) begin
        beat_t b;
        b.data = axi_wdata;
        b.strb = axi_wstrb;
        b.last = axi_wlast;
        w_beats.push_back(b);
      end

      // Writes are performed once address and every beat have arrived.
      while (aw_lines.size() > 0 && w_beats.size() >= LINE_BEATS) begin
        data_t data;
        logic [LINE_BYTES-1:0] strb;
        resp_t resp;
        for (int unsigned b = 0; b < LINE_BEATS; b++) begin
          beat_t beat;
          beat = w_beats.pop_front();
          if (beat.last != (b == LINE_BEATS - 1)) protocol_errors++;
          data[b*AXI_DATA_W+:AXI_DATA_W] = beat.data;
          strb[b*AXI_STRB_W+:AXI_STRB_W] = beat.strb;
        end
        resp.error = chance(write_error_pct);
        resp.due   = now + longint'($urandom_range(latency_max, latency_min));
        if (!resp.error) write_bytes(aw_lines[0], data, strb);
        void'(aw_lines.pop_front());
        resps.push_back(resp);
      end

      // WRITE RESPONSE
      if (axi_bvalid && axi_bready) begin
        b_error_order.push_back(resps[0].error);
        if (resps[0].error) write_errors++;
        void'(resps.pop_front());
        axi_bvalid <= 1'b0;
      end
      if (!(axi_bvalid && !axi_bready) && resps.size() > 0) begin
        if (resps[0].due <= now && chance(valid_pct)) begin
          axi_bvalid <= 1'b1;
          axi_bid <= '0;
          axi_bresp <= resps[0].error ? RESP_SLVERR : RESP_OKAY;
        end
      end

      axi_arready <= chance(ready_pct);
      axi_awready <= chance(ready_pct);
      axi_wready  <= chance(ready_pct);
    end
  end

endmodule
