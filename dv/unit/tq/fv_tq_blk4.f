+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/tq
-f rtl/tq/tq.f
dv/unit/common/fv_ut_pkg.sv
dv/unit/tq/fv_tq_mb_defs_pkg.sv
dv/unit/tq/fv_tq_ut_pkg.sv
dv/unit/tq/fv_tq_blk4_if.sv
dv/unit/tq/fv_tq_blk4_tb.sv
dv/unit/tq/fv_tq_ut_dpi.cpp
