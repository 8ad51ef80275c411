// CLOCK AND RESET
logic clk = 1'b0;
logic rst = 1'b1;

always #5 clk = ~clk;

// UNITS UNDER TEST
kok_uop_if uop_if ();
kok_rob_alloc_if rob_alloc ();
kok_issue_in_if issue_in ();
kok_commit_if commit ();
kok_ctrl_if ctrl ();
kok_preg_if preg ();
kok_done_if arith_done ();
kok_done_if xlu_done ();
kok_mem_done_if mem_done ();

logic                   resp_valid;
logic                   resp_ready;
logic        [     1:0] resp_kind;
logic        [XLEN-1:0] resp_data;
logic        [     4:0] resp_cause;
logic        [VL_W-1:0] resp_vstart;
logic        [XLEN-1:0] resp_tval;
logic                   resp_vxsat;
logic                   status_busy;
rob_events_t            events;

kok_rename u_rename (
    .clk      (clk),
    .rst      (rst),
    .uop_in   (uop_if),
    .rob_alloc(rob_alloc),
    .issue_in (issue_in),
    .commit   (commit),
    .preg     (preg),
    .ctrl     (ctrl)
);

kok_rob u_rob (
    .clk        (clk),
    .rst        (rst),
    .alloc      (rob_alloc),
    .commit     (commit),
    .ctrl       (ctrl),
    .arith_done (arith_done),
    .xlu_done   (xlu_done),
    .mem_done   (mem_done),
    .resp_valid (resp_valid),
    .resp_ready (resp_ready),
    .resp_kind  (resp_kind),
    .resp_data  (resp_data),
    .resp_cause (resp_cause),
    .resp_vstart(resp_vstart),
    .resp_tval  (resp_tval),
    .resp_vxsat (resp_vxsat),
    .preg       (preg),
    .status_busy(status_busy),
    .events     (events)
);

