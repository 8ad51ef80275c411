// Bank commands broadcast from the issue unit to every lane and the cross-lane unit.
interface kok_lane_if;

  import kok_pkg::*;
  import kok_exec_pkg::*;

  // reset zeroing, every bank writes one row
  logic zero_valid;
  logic [ROW_W-1:0] zero_row;

  // integer pipes, multiply-accumulate and divide pipes, operand network
  pipe_cmd_t pipe_cmd[INT_PIPES];  // source reads this cycle
  pipe_cmd_t mac_cmd;
  pipe_cmd_t div_cmd;
  logic div_write;  // divider result beat written this cycle
  logic div_write_beat;
  mask_cmd_t mask_cmd;  // v0 read this cycle
  net_cmd_t net_cmd;  // cross-lane source read this cycle
  spread_cmd_t spread_cmd;  // narrow source read this cycle

  // cross-lane micro-op, with the read of its first beat
  logic xlu_cmd_valid;
  // The engines read only some fields of the micro-op.
  /* verilator lint_off UNUSEDSIGNAL */
  ruop_t xlu_cmd_ruop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic xlu_cmd_drop;  // squashed scalar result, not reported
  logic [XLU_ENGINES-1:0] xlu_free;  // engine idle, registered

  // cross-lane result writes, beat 0 then beat 1
  logic xlu_wr_request;
  logic [PREG_W-1:0] xlu_wr_preg;
  logic xlu_wr_grant;
  logic net_wr_valid;
  logic [PREG_W-1:0] net_wr_preg;
  logic net_wr_beat;
  logic [DLEN-1:0] net_wr_data;
  logic [PHYS_REGS-1:0] xlu_busy;  // destinations not yet written

  // load-store unit port, registered in the issue unit
  logic vrf_rd_valid;
  logic [PREG_W-1:0] vrf_rd_preg;
  logic vrf_rd_beat;
  logic vrf_wr_valid;
  logic [PREG_W-1:0] vrf_wr_preg;
  logic vrf_wr_beat;
  logic [DLEN-1:0] vrf_wr_data;
  logic [DLEN_BYTES-1:0] vrf_wr_strb;

  modport issue(
      output zero_valid,
      output zero_row,
      output pipe_cmd,
      output mac_cmd,
      output div_cmd,
      output div_write,
      output div_write_beat,
      output mask_cmd,
      output net_cmd,
      output xlu_cmd_valid,
      output xlu_cmd_ruop,
      output xlu_cmd_drop,
      input xlu_free,
      input xlu_wr_request,
      input xlu_wr_preg,
      output xlu_wr_grant,
      output net_wr_valid,
      output net_wr_preg,
      output net_wr_beat,
      input xlu_busy,
      output spread_cmd,
      output vrf_rd_valid,
      output vrf_rd_preg,
      output vrf_rd_beat,
      output vrf_wr_valid,
      output vrf_wr_preg,
      output vrf_wr_beat,
      output vrf_wr_data,
      output vrf_wr_strb
  );
  modport lane(
      input zero_valid,
      input zero_row,
      input pipe_cmd,
      input mac_cmd,
      input div_cmd,
      input div_write,
      input div_write_beat,
      input mask_cmd,
      input net_cmd,
      input net_wr_valid,
      input net_wr_preg,
      input net_wr_beat,
      input net_wr_data,
      input spread_cmd,
      input vrf_rd_valid,
      input vrf_rd_preg,
      input vrf_rd_beat,
      input vrf_wr_valid,
      input vrf_wr_preg,
      input vrf_wr_beat,
      input vrf_wr_data,
      input vrf_wr_strb
  );
  modport xlu(
      input pipe_cmd,
      input mac_cmd,
      input mask_cmd,
      input net_cmd,
      input spread_cmd,
      input xlu_cmd_valid,
      input xlu_cmd_ruop,
      input xlu_cmd_drop,
      output xlu_free,
      output xlu_wr_request,
      output xlu_wr_preg,
      input xlu_wr_grant,
      input net_wr_valid,
      input net_wr_beat,
      output net_wr_data,
      output xlu_busy
  );

  modport spread(input pipe_cmd, input mac_cmd, input spread_cmd);

endinterface
