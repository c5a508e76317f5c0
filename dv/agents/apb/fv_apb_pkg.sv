// fv_apb_pkg: APB4 verification components: transaction, master driver, passive monitor, agent
// and the register access helper over the block's register map (fv_regs_pkg).
package fv_apb_pkg;

  import fv_regs_pkg::*;

  `include "fv_apb_txn.sv"
  `include "fv_apb_driver.sv"
  `include "fv_apb_monitor.sv"
  `include "fv_apb_agent.sv"
  `include "fv_apb_regs.sv"

endpackage
