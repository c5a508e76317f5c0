+incdir+rtl/include
rtl/common/fv_fifo_sync.v
rtl/common/fv_skid.v
rtl/common/fv_arb_rr.v
rtl/common/fv_ram_sp.v
rtl/common/fv_ram_1r1w.v
rtl/refc/fv_rfc_avg.v
rtl/refc/fv_rfc_lease.v
rtl/refc/fv_rfc_fetch.v
rtl/refc/fv_rfc_fill.v
rtl/refc/fv_rfc_bank.v
rtl/refc/fv_rfc_sub.v
rtl/refc/fv_rfc.v
