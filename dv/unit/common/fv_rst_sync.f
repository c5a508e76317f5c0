+incdir+dv/unit/common
rtl/common/fv_sync_2ff.v
rtl/common/fv_rst_sync.v
dv/unit/common/fv_ut_pkg.sv
dv/unit/common/fv_rst_sync_tb.sv
