[options]
mode prove

[engines]
abc pdr

[script]
read_slang fv_arb_rr.v fv_arb_rr_formal.sv --top fv_arb_rr_formal
prep -top fv_arb_rr_formal

[files]
../../../rtl/common/fv_arb_rr.v
fv_arb_rr_formal.sv
