+incdir+dv/unit/common
rtl/common/fv_sync_2ff.v
dv/unit/common/fv_ut_pkg.sv
dv/unit/common/fv_sync_2ff_tb.sv
