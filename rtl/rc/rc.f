+incdir+rtl/include
rtl/common/fv_ram_1r1w.v
rtl/rc/fv_rc_mul.v
rtl/rc/fv_rc_sizeq.v
rtl/rc/fv_rc.v
