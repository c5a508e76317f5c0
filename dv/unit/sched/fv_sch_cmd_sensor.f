+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/sched
+define+FV_SCH_UT_SENSOR
dv/unit/sched/fv_sch_ut.vlt
-f rtl/sched/sched_cmd.f
dv/assert/top/fv_chk_log_pkg.sv
dv/assert/common/fv_fifo_sync_chk.sv
dv/assert/common/fv_fifo_async_chk.sv
dv/assert/common/fv_sync_handshake_chk.sv
dv/assert/common/fv_skid_chk.sv
dv/assert/common/fv_credit_chk.sv
dv/assert/common/fv_arb_rr_chk.sv
dv/assert/common/fv_ram_sp_chk.sv
dv/assert/common/fv_ram_1r1w_chk.sv
dv/assert/common/fv_common_bind.sv
dv/assert/sched/fv_sch_chk.sv
dv/assert/sched/fv_sch_bind.sv
dv/unit/common/fv_ut_pkg.sv
dv/unit/sched/fv_sch_ut_defs_pkg.sv
dv/unit/sched/fv_sch_ut_pkg.sv
dv/unit/sched/fv_sch_ut_if.sv
dv/unit/sched/fv_sch_ut_tb.sv
