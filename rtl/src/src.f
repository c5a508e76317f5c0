+incdir+rtl/include
rtl/common/fv_fifo_sync.v
rtl/common/fv_ram_1r1w.v
rtl/src/fv_src_setup.v
rtl/src/fv_src_req.v
rtl/src/fv_src_asm.v
rtl/src/fv_src_sub.v
rtl/src/fv_src.v
