+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/sched
dv/unit/sched/fv_sch_ut.vlt
rtl/sched/fv_sch_regs_copy.v
dv/unit/common/fv_ut_pkg.sv
dv/agents/apb/fv_regs_pkg.sv
dv/unit/sched/fv_sch_regs_copy_tb.sv
