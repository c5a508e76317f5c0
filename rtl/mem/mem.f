+incdir+rtl/include
rtl/common/fv_sync_2ff.v
rtl/common/fv_fifo_async.v
rtl/common/fv_fifo_sync.v
rtl/common/fv_skid.v
rtl/common/fv_arb_rr.v
rtl/common/fv_credit.v
rtl/common/fv_ram_1r1w.v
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
