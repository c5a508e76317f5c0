// fv_nal_ut_pkg: classes of the NAL packer unit testbench (one class per included file) and
// the DPI-C imports of its model glue (fv_nal_ut_dpi.cpp, linked with the model library).
package fv_nal_ut_pkg;
  import fv_ut_pkg::*;
  import fv_nal_ut_defs_pkg::*;

  import "DPI-C" function void nalut_slice_begin(
    int first_mb,
    int ft,
    int idr,
    int frame_num,
    int idr_pic_id,
    int poc,
    int qp,
    int didc,
    int alpha,
    int beta,
    int sps_pps,
    int level,
    int crop_w,
    int crop_h,
    int cqpo
  );
  import "DPI-C" function void nalut_row_begin(
    int lead,
    int trail,
    int all_skip,
    int qp,
    int carrier,
    int qpd_pos,
    int nbits
  );
  import "DPI-C" function void nalut_row_pcm(int pos);
  import "DPI-C" function void nalut_row_byte(int b);
  import "DPI-C" function int nalut_row_end();
  import "DPI-C" function int nalut_slice_end();
  import "DPI-C" function int nalut_byte(int i);

  `include "fv_nal_ut_row.svh"
  `include "fv_nal_ut_slice.svh"
  `include "fv_nal_ut_frame.svh"
  `include "fv_nal_ut_mem.svh"
  `include "fv_nal_ut_drv.svh"
  `include "fv_nal_ut_chan.svh"
  `include "fv_nal_ut_rdr.svh"
  `include "fv_nal_ut_sb.svh"
  `include "fv_nal_ut_env.svh"
endpackage
