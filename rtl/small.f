rtl/pkg/small/kok_cfg_pkg.sv
rtl/pkg/kok_pkg.sv
-f rtl/common/sources.f
-f rtl/if/sources.f
-f rtl/seq/sources.f
-f rtl/rename/sources.f
-f rtl/rob/sources.f
-f rtl/issue/sources.f
-f rtl/lane/sources.f
-f rtl/xlu/sources.f
-f rtl/vlsu/sources.f
-f rtl/lbuf/sources.f
-f rtl/top/sources.f
