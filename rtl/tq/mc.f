+incdir+rtl/include
rtl/common/fv_ram_1r1w.v
rtl/common/fv_fifo_sync.v
rtl/tq/fv_mc_tap6.v
rtl/tq/fv_mc_lflt.v
rtl/tq/fv_mc_lrd.v
rtl/tq/fv_mc_cfetch.v
rtl/tq/fv_mc_chroma.v
rtl/tq/fv_mc_crd.v
rtl/tq/fv_mc.v
