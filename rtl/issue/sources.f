rtl/issue/kok_issue_fifo.sv
rtl/issue/kok_issue_arith_queue.sv
rtl/issue/kok_issue_mul.sv
rtl/issue/kok_issue.sv
