+incdir+rtl/include
rtl/common/fv_sync_2ff.v
rtl/common/fv_rst_sync.v
rtl/top/fv_venc.v
rtl/top/fv_venc_multicam.v
