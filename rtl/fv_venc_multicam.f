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
rtl/common/fv_ram_sp.v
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
rtl/refc/fv_rfc_avg.v
rtl/refc/fv_rfc_lease.v
rtl/refc/fv_rfc_fetch.v
rtl/refc/fv_rfc_fill.v
rtl/refc/fv_rfc_bank.v
rtl/refc/fv_rfc_sub.v
rtl/refc/fv_rfc.v
rtl/ime/fv_ime_lambda.v
rtl/ime/fv_ime_b2m.v
rtl/ime/fv_ime_stair.v
rtl/ime/fv_ime_rdesc.v
rtl/ime/fv_ime_ctr.v
rtl/ime/fv_ime_setup.v
rtl/ime/fv_ime_fe.v
rtl/ime/fv_ime_scan.v
rtl/ime/fv_ime_sarr.v
rtl/ime/fv_ime_pe.v
rtl/ime/fv_ime_tree.v
rtl/ime/fv_ime.v
rtl/fme/fv_rfn_pred.v
rtl/fme/fv_rfn_setup.v
rtl/fme/fv_rfn_load.v
rtl/fme/fv_rfn_arr.v
rtl/fme/fv_rfn_tree.v
rtl/fme/fv_rfn_mvc.v
rtl/fme/fv_rfn_best.v
rtl/fme/fv_rfn_res.v
rtl/fme/fv_rfn.v
rtl/fme/fv_fme_byp.v
rtl/fme/fv_fme_dir.v
rtl/fme/fv_fme_win.v
rtl/fme/fv_fme_seq.v
rtl/fme/fv_fme_intp.v
rtl/fme/fv_fme_lpt.v
rtl/fme/fv_fme_qsel.v
rtl/fme/fv_fme_bi.v
rtl/fme/fv_fme_frac.v
rtl/fme/fv_fme.v
rtl/tq/fv_tq_blk4.v
rtl/md/fv_md_lr.v
rtl/md/fv_md_satd4.v
rtl/md/fv_md_i4pred.v
rtl/md/fv_md_i4cmp.v
rtl/md/fv_md_i4loop.v
rtl/md/fv_md_plane.v
rtl/md/fv_md_i16p.v
rtl/md/fv_md_cip.v
rtl/md/fv_md_intra.v
rtl/md/fv_md_skip.v
rtl/md/fv_md_fin.v
rtl/md/fv_md_interp.v
rtl/md/fv_md_cmc.v
rtl/md/fv_md_rate.v
rtl/md/fv_md_reach.v
rtl/md/fv_md_dec.v
rtl/md/fv_md_satd.v
rtl/md/fv_md_breg.v
rtl/md/fv_md_out.v
rtl/md/fv_md_l.v
rtl/md/fv_md_mvp.v
rtl/md/fv_md_brarb.v
rtl/md/fv_md_pst.v
rtl/md/fv_md_crq.v
rtl/md/fv_md_cla.v
rtl/md/fv_md_fjob.v
rtl/md/fv_md_fmot.v
rtl/md/fv_md_fcost.v
rtl/md/fv_md_f.v
rtl/md/fv_md.v
rtl/nbr/fv_nbr_mvp.v
rtl/nbr/fv_nbr_store.v
rtl/nbr/fv_nbr_qry.v
rtl/nbr/fv_nbr_colr.v
rtl/nbr/fv_nbr_colw.v
rtl/nbr/fv_nbr.v
rtl/tq/fv_mc_tap6.v
rtl/tq/fv_mc_lflt.v
rtl/tq/fv_mc_lrd.v
rtl/tq/fv_mc_cfetch.v
rtl/tq/fv_mc_chroma.v
rtl/tq/fv_mc_crd.v
rtl/tq/fv_mc.v
rtl/tq/fv_tq_qp_tab.v
rtl/tq/fv_tq_fwd4.v
rtl/tq/fv_tq_quant.v
rtl/tq/fv_tq_dequant.v
rtl/tq/fv_tq_inv4.v
rtl/tq/fv_tq_had4.v
rtl/tq/fv_tq_had2.v
rtl/tq/fv_tq_bits.v
rtl/tq/fv_tq_bound.v
rtl/tq/fv_tq_mbinv.v
rtl/tq/fv_tq_mbdp.v
rtl/tq/fv_tq_mb.v
rtl/dbf/fv_dbf_tab.v
rtl/dbf/fv_dbf_qpc.v
rtl/dbf/fv_dbf_bs.v
rtl/dbf/fv_dbf_line.v
rtl/dbf/fv_dbf_par.v
rtl/dbf/fv_dbf_filt.v
rtl/dbf/fv_dbf_mem.v
rtl/dbf/fv_dbf_mbp.v
rtl/dbf/fv_dbf.v
rtl/ec/fv_vlc_ctok.v
rtl/ec/fv_vlc_ztab.v
rtl/ec/fv_vlc_cbpt.v
rtl/ec/fv_vlc_mbdec.v
rtl/ec/fv_vlc_res.v
rtl/ec/fv_vlc_mb.v
rtl/ec/fv_vlc_pack.v
rtl/ec/fv_vlc.v
rtl/ec/fv_nal_seq.v
rtl/ec/fv_nal_hdr.v
rtl/ec/fv_nal_join.v
rtl/ec/fv_nal_bpk.v
rtl/ec/fv_nal_ep.v
rtl/ec/fv_nal_ring.v
rtl/ec/fv_nal_stab.v
rtl/ec/fv_nal.v
rtl/top/fv_venc_pipe.v
rtl/top/fv_venc.v
rtl/top/fv_venc_multicam.v
