// fv_env_test_pkg: stand-ins of the env self-tests for what the encoder writes (ring bytes,
// reconstruction tiles, descriptor status), written from doc/formats.rst independently of the
// scoreboard that reads them.
package fv_env_test_pkg;

  import fvm_dpi_pkg::*;
  import fv_env_pkg::fv_env_addr_t;

  // Waiver: the UNUSED analysis of Verilator does not follow class members read through handles
  // from the test module.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "fv_env_ring_emu.sv"
  `include "fv_env_rec_emu.sv"
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
