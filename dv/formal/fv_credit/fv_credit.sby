[options]
mode prove

[engines]
abc pdr

[script]
read_slang fv_credit.v fv_credit_formal.sv --top fv_credit_formal
prep -top fv_credit_formal

[files]
../../../rtl/common/fv_credit.v
fv_credit_formal.sv
