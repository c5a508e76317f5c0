// fv_env_pkg: the top-level environment's frame producer, scoreboard and coverage (classes, one
// per file, included here). It uses the reference model over DPI-C (fvm_dpi_pkg), the AXI4
// memory model's byte store (fv_axi_pkg), the APB4 register access class (fv_apb_pkg) and the
// memory formats and encodings of rtl/include (fv_fmt.vh, fv_defs.vh, fv_regs.vh).
package fv_env_pkg;

  import fvm_dpi_pkg::*;
  import fv_regs_pkg::*;

  `include "fv_fmt.vh"
  `include "fv_defs.vh"

  // Byte address of the memory model, and an unsigned byte (casts to these keep the address and
  // sample arithmetic unsigned).
  typedef longint unsigned fv_env_addr_t;
  typedef byte unsigned fv_env_u8_t;

  // Motions of the moving-texture source (fv_env_texture).
  typedef enum int {
    FV_TEX_PAN,
    FV_TEX_VERTICAL,
    FV_TEX_CONVEYOR,
    FV_TEX_ZOOM
  } fv_env_motion_e;

  // Where a bitstream ring wrap falls in the stream (cover point of fv_env_cov).
  localparam int FV_ENV_WRAP_PLAIN = 0;
  localparam int FV_ENV_WRAP_START_CODE = 1;
  localparam int FV_ENV_WRAP_EP = 2;
  localparam int FV_ENV_WRAP_SLICE_END = 3;

  // Channel switch points (cover point of fv_env_cov, sampled by the environment's monitor).
  localparam int FV_ENV_SW_GROUP = 0;
  localparam int FV_ENV_SW_RING_FULL = 1;
  localparam int FV_ENV_SW_RESUME = 2;

  // Waivers for the classes below: the UNUSED and UNDRIVEN analysis of Verilator follows neither
  // class members read or written through handles from other classes and modules nor the
  // variables that covergroups sample, and reports each of them. (The class files waive slang's
  // unused-method reports themselves.)
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  `include "fv_env_frame.sv"
  `include "fv_env_ffmpeg.sv"
  `include "fv_env_texture.sv"
  `include "fv_env_layout.sv"
  `include "fv_env_desc.sv"
  `include "fv_env_producer.sv"
  `include "fv_env_tiled.sv"
  `include "fv_env_cov.sv"
  `include "fv_env_sb_chan.sv"
  `include "fv_env_scoreboard.sv"

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
