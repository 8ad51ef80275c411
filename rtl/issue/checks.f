rtl/issue/kok_issue_check.sv
rtl/issue/kok_issue_fifo_check.sv
rtl/issue/kok_issue_arith_check.sv
rtl/issue/kok_issue_mul_check.sv
