[tasks]
direct
outreg

[options]
mode prove

[engines]
abc pdr

[script]
direct: read_slang fv_fifo_sync.v fv_fifo_sync_formal.sv --top fv_fifo_sync_formal -G OUT_REG=0
outreg: read_slang fv_fifo_sync.v fv_fifo_sync_formal.sv --top fv_fifo_sync_formal -G OUT_REG=1
prep -top fv_fifo_sync_formal

[files]
../../../rtl/common/fv_fifo_sync.v
fv_fifo_sync_formal.sv
