+incdir+rtl/include
rtl/common/fv_fifo_sync.v
rtl/ime/fv_ime_lambda.v
rtl/fme/fv_rfn_pred.v
rtl/fme/fv_rfn_setup.v
rtl/fme/fv_rfn_load.v
rtl/fme/fv_rfn_arr.v
rtl/fme/fv_rfn_tree.v
rtl/fme/fv_rfn_mvc.v
rtl/fme/fv_rfn_best.v
rtl/fme/fv_rfn_res.v
rtl/fme/fv_rfn.v
