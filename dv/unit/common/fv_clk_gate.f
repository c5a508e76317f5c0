+incdir+dv/unit/common
rtl/common/fv_clk_gate.v
dv/unit/common/fv_ut_pkg.sv
dv/unit/common/fv_clk_gate_tb.sv
