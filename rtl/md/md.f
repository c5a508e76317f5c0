+incdir+rtl/include
rtl/common/fv_ram_1r1w.v
rtl/common/fv_fifo_sync.v
rtl/ime/fv_ime_lambda.v
rtl/tq/fv_tq_qp_tab.v
rtl/tq/fv_tq_fwd4.v
rtl/tq/fv_tq_quant.v
rtl/tq/fv_tq_dequant.v
rtl/tq/fv_tq_inv4.v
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
rtl/tq/fv_tq_had2.v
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
