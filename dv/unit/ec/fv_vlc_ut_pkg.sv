// fv_vlc_ut_pkg: classes of the CAVLC coder testbench (one class per included file). The MBs
// come from the reconstruction-stage generator and the model glue of the tq testbench
// (fv_tq_ut_pkg, fv_tq_ut_dpi.cpp), which also gives each MB's macroblock_layer bits.
package fv_vlc_ut_pkg;
  import fv_ut_pkg::*;
  import fv_tq_mb_defs_pkg::*;
  import fv_tq_ut_pkg::*;

  typedef class fv_vlc_sb;
  `include "fv_vlc_mbx.svh"
  `include "fv_vlc_row.svh"
  `include "fv_vlc_mem.svh"
  `include "fv_vlc_sb.svh"
  `include "fv_vlc_src.svh"
  `include "fv_vlc_mon.svh"
endpackage
