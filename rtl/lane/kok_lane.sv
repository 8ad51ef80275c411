// Register file slice of one lane with its four banks and two integer pipes.
module kok_lane
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [LANE_W-1:0] lane_index,  // tied off at the top

    kok_lane_if.lane cmd,

    input  logic [        FRAG_W-1:0] mask_fragment,   // from the cross-lane unit
    input  logic [        FRAG_W-1:0] fragment_value,  // packed mask result
    input  logic [        FRAG_W-1:0] fragment_take,
    output logic [    LANE_BYTES-1:0] pack_value,      // mask result flags of this lane
    output logic [    LANE_BYTES-1:0] pack_take,
    output logic [LANE_BEAT_BITS-1:0] vrf_rd_data,     // load-store unit read
    output logic [    SLICE_BITS-1:0] mask_slice,      // this lane's part of v0
    output logic [LANE_BEAT_BITS-1:0] net_slice,       // operand network read
    output logic [     SAT_PIPES-1:0] saturated,       // per pipe, see kok_lane_pipe

    // spread stage
    output logic [SLICE_BITS-1:0] spread_a_slice,  // narrow vs1 read
    output logic [SLICE_BITS-1:0] spread_b_slice,  // narrow vs2 read
    input logic [LANE_BEAT_BITS-1:0] spread_a[SPREAD_PIPES],  // operand a in X or M1, per pipe
    input logic [LANE_BEAT_BITS-1:0] spread_b[SPREAD_PIPES],

    // narrowing pack, per integer pipe
    output logic [LANE_BEAT_BITS-1:0] narrow_result[INT_PIPES],
    input  logic [LANE_BEAT_BITS-1:0] narrow_packed[INT_PIPES][BEATS]
);

  // Read requesters in port order. The issue unit never lets more than two
  // of them meet in one bank, so the order only picks the port.
  typedef enum int unsigned {
    READ_VRF,
    READ_MASK_LOW,
    READ_MASK_HIGH,
    READ_NET,
    READ_SPREAD_A_LOW,
    READ_SPREAD_A_HIGH,
    READ_SPREAD_B_LOW,
    READ_SPREAD_B_HIGH,
    READ_ALU_SRC1,
    READ_ALU_SRC2,
    READ_FXP_SRC1,
    READ_FXP_SRC2,
    READ_ALU_OLD,
    READ_FXP_OLD,
    READ_MAC_SRC1,
    READ_MAC_SRC2,
    READ_MAC_ADDEND,
    READ_DIV_SRC1,
    READ_DIV_SRC2,
    READ_DIV_OLD,
    READ_ALU_PACK_OLD,
    READ_FXP_PACK_OLD,
    READERS
  } reader_e;

  typedef enum int unsigned {
    WRITE_VRF,
    WRITE_ALU,
    WRITE_FXP,
    WRITE_MAC,
    WRITE_DIV,
    WRITE_ALU_PACK,
    WRITE_FXP_PACK,
    WRITE_NET,
    WRITERS
  } writer_e;

  logic [READERS-1:0] rd_valid;
  logic [PREG_W-1:0] rd_preg[READERS];
  logic [READERS-1:0] rd_beat;
  logic [BANK_W-1:0] rd_bank[READERS];
  logic [READERS-1:0] rd_port;
  logic [BANK_W-1:0] rd_bank_q[READERS];
  logic [READERS-1:0] rd_port_q;
  logic [LANE_BEAT_BITS-1:0] rd_data[READERS];

  logic [WRITERS-1:0] wr_valid;
  logic [PREG_W-1:0] wr_preg[WRITERS];
  logic [WRITERS-1:0] wr_beat;
  logic [LANE_BEAT_BITS-1:0] wr_data[WRITERS];
  logic [LANE_BYTES-1:0] wr_strb[WRITERS];

  logic [1:0] bank_rd_en[BANKS];
  logic [ROW_W-1:0] bank_rd_row[BANKS][READ_PORTS];
  logic [LANE_BEAT_BITS-1:0] bank_rd_data[BANKS][READ_PORTS];
  logic bank_wr_en[BANKS];
  logic [ROW_W-1:0] bank_wr_row[BANKS];
  logic [LANE_BEAT_BITS-1:0] bank_wr_data[BANKS];
  logic [LANE_BYTES-1:0] bank_wr_strb[BANKS];

  // INTEGER PIPES
  logic [1:0] src_rd_valid[INT_PIPES];
  logic [PREG_W-1:0] src_rd_preg[INT_PIPES][2];
  logic [INT_PIPES-1:0] src_rd_beat;
  logic [LANE_BEAT_BITS-1:0] src_data[INT_PIPES][2];
  logic [INT_PIPES-1:0] old_rd_valid;
  logic [PREG_W-1:0] old_rd_preg[INT_PIPES];
  logic [INT_PIPES-1:0] old_rd_beat;
  logic [LANE_BEAT_BITS-1:0] old_data[INT_PIPES];
  logic [INT_PIPES-1:0] pipe_wr_valid;
  logic [PREG_W-1:0] pipe_wr_preg[INT_PIPES];
  logic [INT_PIPES-1:0] pipe_wr_beat;
  logic [LANE_BEAT_BITS-1:0] pipe_wr_data[INT_PIPES];
  logic [LANE_BYTES-1:0] pipe_pack_value[INT_PIPES];
  logic [LANE_BYTES-1:0] pipe_pack_take[INT_PIPES];
  logic [INT_PIPES-1:0] pack_rd_valid;
  logic [PREG_W-1:0] pack_rd_preg[INT_PIPES];
  logic [INT_PIPES-1:0] pack_rd_beat;
  logic [LANE_BEAT_BITS-1:0] pack_old_data[INT_PIPES];
  logic [INT_PIPES-1:0] pack_wr_valid;
  logic [PREG_W-1:0] pack_wr_preg[INT_PIPES];
  logic [INT_PIPES-1:0] pack_wr_beat;
  logic [LANE_BEAT_BITS-1:0] pack_wr_data[INT_PIPES];

  for (genvar p = 0; p < INT_PIPES; p++) begin : g_pipe
    kok_lane_pipe #(
        .PIPE(p)
    ) u_pipe (
        .clk           (clk),
        .rst           (rst),
        .lane_index    (lane_index),
        .cmd           (cmd.pipe_cmd[p]),
        .mask_fragment (mask_fragment),
        .src_rd_valid  (src_rd_valid[p]),
        .src_rd_preg   (src_rd_preg[p]),
        .src_rd_beat   (src_rd_beat[p]),
        .src_data      (src_data[p]),
        .old_rd_valid  (old_rd_valid[p]),
        .old_rd_preg   (old_rd_preg[p]),
        .old_rd_beat   (old_rd_beat[p]),
        .old_data      (old_data[p]),
        .wr_valid      (pipe_wr_valid[p]),
        .wr_preg       (pipe_wr_preg[p]),
        .wr_beat       (pipe_wr_beat[p]),
        .wr_data       (pipe_wr_data[p]),
        .saturated     (saturated[p]),
        .pack_value    (pipe_pack_value[p]),
        .pack_take     (pipe_pack_take[p]),
        .fragment_value(fragment_value),
        .fragment_take (fragment_take),
        .pack_rd_valid (pack_rd_valid[p]),
        .pack_rd_preg  (pack_rd_preg[p]),
        .pack_rd_beat  (pack_rd_beat[p]),
        .pack_old_data (pack_old_data[p]),
        .pack_wr_valid (pack_wr_valid[p]),
        .pack_wr_preg  (pack_wr_preg[p]),
        .pack_wr_beat  (pack_wr_beat[p]),
        .pack_wr_data  (pack_wr_data[p]),
        .narrow_result (narrow_result[p]),
        .narrow_packed (narrow_packed[p])
    );
  end

  // Only the ALU pipe produces mask results.
  assign pack_value = pipe_pack_value[PIPE_ALU];
  assign pack_take  = pipe_pack_take[PIPE_ALU];

  // MULTIPLY AND DIVIDE PIPES
  logic [1:0] mac_src_rd_valid;
  logic [PREG_W-1:0] mac_src_rd_preg[2];
  logic mac_src_rd_beat;
  logic [LANE_BEAT_BITS-1:0] mac_src_data[2];
  logic mac_addend_rd_valid;
  logic [PREG_W-1:0] mac_addend_rd_preg;
  logic mac_addend_rd_beat;
  logic [LANE_BEAT_BITS-1:0] mac_addend_data;
  logic mac_wr_valid;
  logic [PREG_W-1:0] mac_wr_preg;
  logic mac_wr_beat;
  logic [LANE_BEAT_BITS-1:0] mac_wr_data;

  kok_lane_mac_pipe u_mac_pipe (
      .clk            (clk),
      .rst            (rst),
      .lane_index     (lane_index),
      .cmd            (cmd.mac_cmd),
      .mask_fragment  (mask_fragment),
      .src_rd_valid   (mac_src_rd_valid),
      .src_rd_preg    (mac_src_rd_preg),
      .src_rd_beat    (mac_src_rd_beat),
      .src_data       (mac_src_data),
      .addend_rd_valid(mac_addend_rd_valid),
      .addend_rd_preg (mac_addend_rd_preg),
      .addend_rd_beat (mac_addend_rd_beat),
      .addend_data    (mac_addend_data),
      .wr_valid       (mac_wr_valid),
      .wr_preg        (mac_wr_preg),
      .wr_beat        (mac_wr_beat),
      .wr_data        (mac_wr_data),
      .saturated      (saturated[PIPE_MAC])
  );

  logic [1:0] div_src_rd_valid;
  logic [PREG_W-1:0] div_src_rd_preg[2];
  logic div_src_rd_beat;
  logic [LANE_BEAT_BITS-1:0] div_src_data[2];
  logic div_old_rd_valid;
  logic [PREG_W-1:0] div_old_rd_preg;
  logic div_old_rd_beat;
  logic [LANE_BEAT_BITS-1:0] div_old_data;
  logic div_wr_valid;
  logic [PREG_W-1:0] div_wr_preg;
  logic div_wr_beat;
  logic [LANE_BEAT_BITS-1:0] div_wr_data;

  kok_lane_div_pipe u_div_pipe (
      .clk          (clk),
      .rst          (rst),
      .lane_index   (lane_index),
      .cmd          (cmd.div_cmd),
      .mask_fragment(mask_fragment),
      .write        (cmd.div_write),
      .write_beat   (cmd.div_write_beat),
      .src_rd_valid (div_src_rd_valid),
      .src_rd_preg  (div_src_rd_preg),
      .src_rd_beat  (div_src_rd_beat),
      .src_data     (div_src_data),
      .old_rd_valid (div_old_rd_valid),
      .old_rd_preg  (div_old_rd_preg),
      .old_rd_beat  (div_old_rd_beat),
      .old_data     (div_old_data),
      .wr_valid     (div_wr_valid),
      .wr_preg      (div_wr_preg),
      .wr_beat      (div_wr_beat),
      .wr_data      (div_wr_data)
  );

  // READ REQUESTS
  always_comb begin
    rd_valid[READ_VRF] = cmd.vrf_rd_valid;
    rd_preg[READ_VRF] = cmd.vrf_rd_preg;
    rd_beat[READ_VRF] = cmd.vrf_rd_beat;

    rd_valid[READ_MASK_LOW] = cmd.mask_cmd.valid;
    rd_preg[READ_MASK_LOW] = cmd.mask_cmd.preg;
    rd_beat[READ_MASK_LOW] = 1'b0;
    rd_valid[READ_MASK_HIGH] = cmd.mask_cmd.valid;
    rd_preg[READ_MASK_HIGH] = cmd.mask_cmd.preg;
    rd_beat[READ_MASK_HIGH] = 1'b1;

    rd_valid[READ_NET] = cmd.net_cmd.valid;
    rd_preg[READ_NET] = cmd.net_cmd.preg;
    rd_beat[READ_NET] = cmd.net_cmd.beat;

    rd_valid[READ_SPREAD_A_LOW] = cmd.spread_cmd.valid && cmd.spread_cmd.a_valid;
    rd_preg[READ_SPREAD_A_LOW] = cmd.spread_cmd.preg_a;
    rd_beat[READ_SPREAD_A_LOW] = 1'b0;
    rd_valid[READ_SPREAD_A_HIGH] = cmd.spread_cmd.valid && cmd.spread_cmd.a_valid;
    rd_preg[READ_SPREAD_A_HIGH] = cmd.spread_cmd.preg_a;
    rd_beat[READ_SPREAD_A_HIGH] = 1'b1;
    rd_valid[READ_SPREAD_B_LOW] = cmd.spread_cmd.valid && cmd.spread_cmd.b_valid;
    rd_preg[READ_SPREAD_B_LOW] = cmd.spread_cmd.preg_b;
    rd_beat[READ_SPREAD_B_LOW] = 1'b0;
    rd_valid[READ_SPREAD_B_HIGH] = cmd.spread_cmd.valid && cmd.spread_cmd.b_valid;
    rd_preg[READ_SPREAD_B_HIGH] = cmd.spread_cmd.preg_b;
    rd_beat[READ_SPREAD_B_HIGH] = 1'b1;

    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        rd_valid[READ_ALU_SRC1+2*p+s] = src_rd_valid[p][s];
        rd_preg[READ_ALU_SRC1+2*p+s]  = src_rd_preg[p][s];
        rd_beat[READ_ALU_SRC1+2*p+s]  = src_rd_beat[p];
      end
      rd_valid[READ_ALU_OLD+p] = old_rd_valid[p];
      rd_preg[READ_ALU_OLD+p]  = old_rd_preg[p];
      rd_beat[READ_ALU_OLD+p]  = old_rd_beat[p];
    end

    for (int unsigned s = 0; s < 2; s++) begin
      rd_valid[READ_MAC_SRC1+s] = mac_src_rd_valid[s];
      rd_preg[READ_MAC_SRC1+s]  = mac_src_rd_preg[s];
      rd_beat[READ_MAC_SRC1+s]  = mac_src_rd_beat;
      rd_valid[READ_DIV_SRC1+s] = div_src_rd_valid[s];
      rd_preg[READ_DIV_SRC1+s]  = div_src_rd_preg[s];
      rd_beat[READ_DIV_SRC1+s]  = div_src_rd_beat;
    end
    rd_valid[READ_MAC_ADDEND] = mac_addend_rd_valid;
    rd_preg[READ_MAC_ADDEND] = mac_addend_rd_preg;
    rd_beat[READ_MAC_ADDEND] = mac_addend_rd_beat;
    rd_valid[READ_DIV_OLD] = div_old_rd_valid;
    rd_preg[READ_DIV_OLD] = div_old_rd_preg;
    rd_beat[READ_DIV_OLD] = div_old_rd_beat;
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      rd_valid[READ_ALU_PACK_OLD+p] = pack_rd_valid[p];
      rd_preg[READ_ALU_PACK_OLD+p]  = pack_rd_preg[p];
      rd_beat[READ_ALU_PACK_OLD+p]  = pack_rd_beat[p];
    end
  end

  // PORT ASSIGNMENT
  // A requester takes port 1 when an earlier requester uses the same bank.
  always_comb begin
    for (int unsigned i = 0; i < READERS; i++) begin
      rd_bank[i] = bank_of(rd_preg[i], rd_beat[i]);
      rd_port[i] = 1'b0;
      for (int unsigned j = 0; j < i; j++) begin
        if (rd_valid[j] && rd_bank[j] == rd_bank[i]) rd_port[i] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < BANKS; k++) begin
      bank_rd_en[k] = '0;
      bank_rd_row[k][0] = '0;
      bank_rd_row[k][1] = '0;
      for (int unsigned i = 0; i < READERS; i++) begin
        if (rd_valid[i] && rd_bank[i] == BANK_W'(k)) begin
          bank_rd_en[k][rd_port[i]]  = 1'b1;
          bank_rd_row[k][rd_port[i]] = row_of(rd_preg[i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < READERS; i++) begin
      rd_bank_q[i] <= rd_bank[i];
      rd_port_q[i] <= rd_port[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < READERS; i++) begin
      rd_data[i] = bank_rd_data[rd_bank_q[i]][rd_port_q[i]];
    end
  end

  // SPREAD OPERAND SELECT
  // The select is decoded here from the pipe commands in R and registered,
  // so the operand mux does not wait for the spread stage's valid, which
  // crosses the lane array late in the cycle.
  pipe_cmd_t spread_cmd_of[SPREAD_PIPES];
  logic [SPREAD_PIPES-1:0] spread_a_valid;  // operand a in X or M1
  logic [SPREAD_PIPES-1:0] spread_b_valid;

  assign spread_cmd_of[PIPE_ALU] = cmd.pipe_cmd[PIPE_ALU];
  assign spread_cmd_of[PIPE_FXP] = cmd.pipe_cmd[PIPE_FXP];
  assign spread_cmd_of[PIPE_MAC] = cmd.mac_cmd;

  always_ff @(posedge clk) begin
    if (rst) begin
      spread_a_valid <= '0;
      spread_b_valid <= '0;
    end else begin
      for (int unsigned p = 0; p < SPREAD_PIPES; p++) begin
        spread_a_valid[p] <= spread_cmd_of[p].valid && spread_a_op(
            spread_cmd_of[p].op, spread_cmd_of[p].use_scalar
        );
        spread_b_valid[p] <= spread_cmd_of[p].valid && spread_b_op(spread_cmd_of[p].op);
      end
    end
  end

  // READ DATA
  // A spread operand replaces vs1 or vs2, which the pipe does not read.
  always_comb begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      src_data[p][0] = spread_a_valid[p] ? spread_a[p] : rd_data[READ_ALU_SRC1+2*p];
      src_data[p][1] = spread_b_valid[p] ? spread_b[p] : rd_data[READ_ALU_SRC1+2*p+1];
      old_data[p] = rd_data[READ_ALU_OLD+p];
      pack_old_data[p] = rd_data[READ_ALU_PACK_OLD+p];
    end
    mac_src_data[0] = spread_a_valid[PIPE_MAC] ? spread_a[PIPE_MAC] : rd_data[READ_MAC_SRC1];
    mac_src_data[1] = spread_b_valid[PIPE_MAC] ? spread_b[PIPE_MAC] : rd_data[READ_MAC_SRC2];
    mac_addend_data = rd_data[READ_MAC_ADDEND];
    div_src_data[0] = rd_data[READ_DIV_SRC1];
    div_src_data[1] = rd_data[READ_DIV_SRC2];
    div_old_data = rd_data[READ_DIV_OLD];
  end

  assign mask_slice = {rd_data[READ_MASK_HIGH], rd_data[READ_MASK_LOW]};
  assign net_slice = rd_data[READ_NET];
  assign spread_a_slice = {rd_data[READ_SPREAD_A_HIGH], rd_data[READ_SPREAD_A_LOW]};
  assign spread_b_slice = {rd_data[READ_SPREAD_B_HIGH], rd_data[READ_SPREAD_B_LOW]};

  // The port read reaches the load-store unit straight from the bank output
  // through the bank and port select, which are registered.
  assign vrf_rd_data = rd_data[READ_VRF];

  // WRITE REQUESTS
  always_comb begin
    wr_valid[WRITE_VRF] = cmd.vrf_wr_valid;
    wr_preg[WRITE_VRF]  = cmd.vrf_wr_preg;
    wr_beat[WRITE_VRF]  = cmd.vrf_wr_beat;
    wr_data[WRITE_VRF]  = cmd.vrf_wr_data[lane_index*LANE_BEAT_BITS+:LANE_BEAT_BITS];
    wr_strb[WRITE_VRF]  = cmd.vrf_wr_strb[lane_index*LANE_BYTES+:LANE_BYTES];
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      wr_valid[WRITE_ALU+p] = pipe_wr_valid[p];
      wr_preg[WRITE_ALU+p]  = pipe_wr_preg[p];
      wr_beat[WRITE_ALU+p]  = pipe_wr_beat[p];
      wr_data[WRITE_ALU+p]  = pipe_wr_data[p];
      wr_strb[WRITE_ALU+p]  = '1;
    end
    wr_valid[WRITE_MAC] = mac_wr_valid;
    wr_preg[WRITE_MAC]  = mac_wr_preg;
    wr_beat[WRITE_MAC]  = mac_wr_beat;
    wr_data[WRITE_MAC]  = mac_wr_data;
    wr_strb[WRITE_MAC]  = '1;
    wr_valid[WRITE_DIV] = div_wr_valid;
    wr_preg[WRITE_DIV]  = div_wr_preg;
    wr_beat[WRITE_DIV]  = div_wr_beat;
    wr_data[WRITE_DIV]  = div_wr_data;
    wr_strb[WRITE_DIV]  = '1;
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      wr_valid[WRITE_ALU_PACK+p] = pack_wr_valid[p];
      wr_preg[WRITE_ALU_PACK+p]  = pack_wr_preg[p];
      wr_beat[WRITE_ALU_PACK+p]  = pack_wr_beat[p];
      wr_data[WRITE_ALU_PACK+p]  = pack_wr_data[p];
      wr_strb[WRITE_ALU_PACK+p]  = '1;
    end
    wr_valid[WRITE_NET] = cmd.net_wr_valid;
    wr_preg[WRITE_NET]  = cmd.net_wr_preg;
    wr_beat[WRITE_NET]  = cmd.net_wr_beat;
    wr_data[WRITE_NET]  = cmd.net_wr_data[lane_index*LANE_BEAT_BITS+:LANE_BEAT_BITS];
    wr_strb[WRITE_NET]  = '1;
  end

  // WRITE PORTS
  // Reset zeroing owns every write port until the issue unit accepts work.
  always_comb begin
    for (int unsigned k = 0; k < BANKS; k++) begin
      bank_wr_en[k]   = cmd.zero_valid;
      bank_wr_row[k]  = cmd.zero_row;
      bank_wr_data[k] = '0;
      bank_wr_strb[k] = '1;
      for (int unsigned i = 0; i < WRITERS; i++) begin
        if (wr_valid[i] && bank_of(wr_preg[i], wr_beat[i]) == BANK_W'(k)) begin
          bank_wr_en[k]   = 1'b1;
          bank_wr_row[k]  = row_of(wr_preg[i]);
          bank_wr_data[k] = wr_data[i];
          bank_wr_strb[k] = wr_strb[i];
        end
      end
    end
  end

  // BANKS
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    kok_ram_2r1w #(
        .WIDTH(LANE_BEAT_BITS),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk     (clk),
        .rd0_en  (bank_rd_en[k][0]),
        .rd0_addr(bank_rd_row[k][0]),
        .rd0_data(bank_rd_data[k][0]),
        .rd1_en  (bank_rd_en[k][1]),
        .rd1_addr(bank_rd_row[k][1]),
        .rd1_data(bank_rd_data[k][1]),
        .wr_en   (bank_wr_en[k]),
        .wr_addr (bank_wr_row[k]),
        .wr_data (bank_wr_data[k]),
        .wr_strb (bank_wr_strb[k])
    );
  end

endmodule
