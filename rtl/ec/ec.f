// CAVLC coder of the entropy unit (top fv_vlc). The NAL packer (top fv_nal) has its own list,
// rtl/ec/nal.f.
+incdir+rtl/include
rtl/common/fv_fifo_sync.v
rtl/common/fv_skid.v
rtl/common/fv_ram_1r1w.v
rtl/ec/fv_vlc_ctok.v
rtl/ec/fv_vlc_ztab.v
rtl/ec/fv_vlc_cbpt.v
rtl/ec/fv_vlc_mbdec.v
rtl/ec/fv_vlc_res.v
rtl/ec/fv_vlc_mb.v
rtl/ec/fv_vlc_pack.v
rtl/ec/fv_vlc.v
