+incdir+rtl/include
rtl/common/fv_fifo_sync.v
rtl/common/fv_ram_1r1w.v
rtl/ime/fv_ime_lambda.v
rtl/fme/fv_rfn_mvc.v
rtl/fme/fv_fme_dir.v
rtl/fme/fv_fme_win.v
rtl/fme/fv_fme_seq.v
rtl/fme/fv_fme_intp.v
rtl/fme/fv_fme_lpt.v
rtl/fme/fv_fme_qsel.v
rtl/fme/fv_fme_bi.v
rtl/fme/fv_fme_frac.v
rtl/fme/fv_fme_byp.v
rtl/fme/fv_fme.v
