+incdir+rtl/include
rtl/ime/fv_ime_lambda.v
rtl/ime/fv_ime_b2m.v
rtl/ime/fv_ime_stair.v
rtl/ime/fv_ime_rdesc.v
rtl/ime/fv_ime_ctr.v
rtl/ime/fv_ime_setup.v
rtl/ime/fv_ime_fe.v
rtl/ime/fv_ime_scan.v
rtl/ime/fv_ime_sarr.v
rtl/ime/fv_ime_pe.v
rtl/ime/fv_ime_tree.v
rtl/ime/fv_ime.v
