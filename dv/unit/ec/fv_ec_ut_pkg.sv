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
  import "DPI-C" function void ecut_nal_clear();
  import "DPI-C" function void ecut_nal_put(
    int n,
    int value
  );
  import "DPI-C" function int ecut_nal_write(
    int nal_ref_idc,
    int nal_unit_type
  );
  import "DPI-C" function int ecut_nal_byte(int i);
  import "DPI-C" function int ecut_nal_sps(
    int level_idc,
    int width,
    int height
  );
  import "DPI-C" function int ecut_nal_pps(int cqpo);
  import "DPI-C" function int ecut_nal_slice(
    int first_mb,
    int ft,
    int idr,
    int frame_num,
    int idr_pic_id,
    int poc,
    int qp,
    int didc,
    int alpha,
    int beta
  );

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
