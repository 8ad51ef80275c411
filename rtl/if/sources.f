rtl/if/kok_commit_if.sv
rtl/if/kok_ctrl_if.sv
rtl/if/kok_done_if.sv
rtl/if/kok_issue_in_if.sv
rtl/if/kok_lbuf_if.sv
rtl/if/kok_mem_done_if.sv
rtl/if/kok_mem_uop_if.sv
rtl/if/kok_preg_if.sv
rtl/if/kok_rob_alloc_if.sv
rtl/if/kok_uop_if.sv
rtl/if/kok_vrf_if.sv
rtl/if/kok_exec_pkg.sv
rtl/if/kok_lane_if.sv
