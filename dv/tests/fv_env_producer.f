+incdir+rtl/include
+incdir+dv/env
+incdir+dv/agents/axi
+incdir+dv/agents/apb
dv/model/fvm_dpi_pkg.sv
dv/assert/top/fv_chk_log_pkg.sv
dv/agents/axi/fv_axi_pkg.sv
dv/agents/apb/fv_regs_pkg.sv
dv/agents/apb/fv_apb_pkg.sv
dv/agents/apb/fv_apb_if.sv
dv/assert/apb/fv_apb_protocol_chk.sv
dv/env/fv_env_pkg.sv
dv/tests/fv_env_apb_slave.sv
dv/tests/tb_fv_env_producer.sv
