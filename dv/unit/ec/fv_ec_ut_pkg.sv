// fv_ec_ut_pkg: classes of the CAVLC unit testbenches (one class per included file) and the
// DPI-C imports of their model glue (fv_ec_ut_dpi.cpp, linked with the model library).
package fv_ec_ut_pkg;
  import fv_ut_pkg::*;

  import "DPI-C" function void ecut_blk_set(
    int i,
    int level
  );
  import "DPI-C" function int ecut_blk_run(
    int max_num,
    int nc
  );
  import "DPI-C" function int ecut_blk_bit(int i);
  import "DPI-C" function void ecut_str_clear();
  import "DPI-C" function void ecut_str_put(
    int n,
    int value
  );
  import "DPI-C" function int ecut_str_bits();
  import "DPI-C" function int ecut_str_bit(int i);

  `include "fv_vlc_res_txn.svh"
  `include "fv_vlc_res_gen.svh"
  `include "fv_vlc_res_sb.svh"
  `include "fv_vlc_res_drv.svh"
  `include "fv_vlc_res_mon.svh"
  typedef class fv_vlc_pack_sb;
  `include "fv_vlc_pack_row.svh"
  `include "fv_vlc_pack_mem.svh"
  `include "fv_vlc_pack_sb.svh"
  `include "fv_vlc_pack_drv.svh"
  `include "fv_vlc_pack_mon.svh"
endpackage
