+incdir+rtl/include
rtl/common/fv_ram_1r1w.v
rtl/tq/fv_tq_qp_tab.v
rtl/tq/fv_tq_fwd4.v
rtl/tq/fv_tq_quant.v
rtl/tq/fv_tq_dequant.v
rtl/tq/fv_tq_inv4.v
rtl/tq/fv_tq_had4.v
rtl/tq/fv_tq_had2.v
rtl/tq/fv_tq_bits.v
rtl/tq/fv_tq_bound.v
rtl/tq/fv_tq_blk4.v
rtl/tq/fv_tq_mbinv.v
rtl/tq/fv_tq_mbdp.v
rtl/tq/fv_tq_mb.v
