+incdir+rtl/include
rtl/common/fv_sync_2ff.v
rtl/common/fv_sync_handshake.v
rtl/common/fv_arb_rr.v
rtl/sched/fv_sch_apb_dec.v
rtl/sched/fv_sch_apb.v
rtl/sched/fv_sch_regs_apb.v
rtl/sched/fv_sch_irq.v
rtl/sched/fv_sch_irq_ev.v
rtl/sched/fv_sch_regs_core.v
rtl/sched/fv_sch_regs_copy.v
rtl/sched/fv_sch_regs.v
