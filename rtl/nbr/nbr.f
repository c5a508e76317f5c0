+incdir+rtl/include
rtl/common/fv_arb_rr.v
rtl/common/fv_fifo_sync.v
rtl/common/fv_ram_1r1w.v
rtl/nbr/fv_nbr_mvp.v
rtl/nbr/fv_nbr_store.v
rtl/nbr/fv_nbr_qry.v
rtl/nbr/fv_nbr_colr.v
rtl/nbr/fv_nbr_colw.v
rtl/nbr/fv_nbr.v
