-f rtl/common/checks.f
rtl/check/kok_fifo_check.sv
-f rtl/seq/checks.f
-f rtl/rename/checks.f
-f rtl/rob/checks.f
-f rtl/issue/checks.f
-f rtl/lane/checks.f
-f rtl/xlu/checks.f
-f rtl/vlsu/checks.f
-f rtl/lbuf/checks.f
-f rtl/top/checks.f
