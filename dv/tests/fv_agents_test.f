+incdir+rtl/include
+incdir+dv/agents/axi
+incdir+dv/agents/apb
dv/assert/top/fv_chk_log_pkg.sv
dv/agents/axi/fv_axi_pkg.sv
dv/agents/apb/fv_regs_pkg.sv
dv/agents/apb/fv_apb_pkg.sv
dv/agents/axi/fv_axi_if.sv
dv/agents/apb/fv_apb_if.sv
dv/assert/axi/fv_axi_protocol_chk.sv
dv/assert/apb/fv_apb_protocol_chk.sv
dv/tests/fv_agents_axi_master.sv
dv/tests/fv_agents_test.sv
dv/tests/tb_fv_agents_apb_slave.sv
dv/tests/tb_fv_agents.sv
