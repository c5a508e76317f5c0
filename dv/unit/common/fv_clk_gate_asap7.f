+define+FV_ASAP7
+incdir+dv/unit/common
rtl/common/fv_clk_gate.v
rtl/common/asap7/ICGx1_ASAP7_75t_R.v
dv/unit/common/fv_ut_pkg.sv
dv/unit/common/fv_clk_gate_tb.sv
