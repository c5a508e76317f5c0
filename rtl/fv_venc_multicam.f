+incdir+rtl/include
rtl/common/fv_sync_2ff.v
rtl/common/fv_sync_handshake.v
rtl/common/fv_rst_sync.v
rtl/common/fv_fifo_async.v
rtl/common/fv_fifo_sync.v
rtl/common/fv_skid.v
rtl/common/fv_arb_rr.v
rtl/common/fv_credit.v
rtl/common/fv_ram_1r1w.v
rtl/sched/fv_sch_apb_dec.v
rtl/sched/fv_sch_apb.v
rtl/sched/fv_sch_regs_apb.v
rtl/sched/fv_sch_irq.v
rtl/sched/fv_sch_irq_ev.v
rtl/sched/fv_sch_regs_core.v
rtl/sched/fv_sch_regs_copy.v
rtl/sched/fv_sch_regs.v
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
rtl/mem/fv_mem_rbuf.v
rtl/mem/fv_mem_rd_cli.v
rtl/mem/fv_mem_rd_arb.v
rtl/mem/fv_mem_wr_cli.v
rtl/mem/fv_mem_wr.v
rtl/mem/fv_mem_bucket.v
rtl/mem/fv_mem_regul.v
rtl/mem/fv_mem_err.v
rtl/mem/fv_mem_core.v
rtl/mem/fv_mem_axi.v
rtl/mem/fv_mem_xing.v
rtl/mem/fv_mem_port.v
rtl/src/fv_src_setup.v
rtl/src/fv_src_req.v
rtl/src/fv_src_asm.v
rtl/src/fv_src_sub.v
rtl/src/fv_src.v
rtl/rc/fv_rc_mul.v
rtl/rc/fv_rc_sizeq.v
rtl/rc/fv_rc.v
rtl/top/fv_venc.v
rtl/top/fv_venc_multicam.v
