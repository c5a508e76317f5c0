+incdir+rtl/include
rtl/common/fv_ram_1r1w.v
rtl/common/fv_fifo_sync.v
rtl/dbf/fv_dbf_tab.v
rtl/dbf/fv_dbf_qpc.v
rtl/dbf/fv_dbf_bs.v
rtl/dbf/fv_dbf_line.v
rtl/dbf/fv_dbf_par.v
rtl/dbf/fv_dbf_filt.v
rtl/dbf/fv_dbf_mem.v
rtl/dbf/fv_dbf_mbp.v
rtl/dbf/fv_dbf.v
