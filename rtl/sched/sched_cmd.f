+incdir+rtl/include
rtl/common/fv_arb_rr.v
rtl/common/fv_fifo_sync.v
rtl/common/fv_ram_1r1w.v
rtl/sched/fv_sch_timer.v
rtl/sched/fv_sch_dma.v
rtl/sched/fv_sch_arb.v
rtl/sched/fv_sch_start.v
rtl/sched/fv_sch_ftab.v
rtl/sched/fv_sch_seq.v
rtl/sched/fv_sch_d16.v
rtl/sched/fv_sch_ret.v
rtl/sched/fv_sch_ev.v
rtl/sched/fv_sch_cmd.v
