// fv_src_ut_pkg: classes of the source fetch testbench (one class per included file) and the
// DPI-C imports of its model glue (fv_src_ut_dpi.cpp, linked with the model library).
package fv_src_ut_pkg;
  import fv_ut_pkg::*;
  import fv_src_ut_defs_pkg::*;

  // Source picture of a tag (plane bytes at their offsets), the model's source fetch, the
  // coded pixels and the subsampled pixels of an MB
  import "DPI-C" function int srcut_pic_begin(
    int tag,
    int y_stride,
    int c_stride,
    int nv12,
    int crop_x,
    int crop_y,
    int crop_w,
    int crop_h,
    int y_bytes,
    int u_bytes,
    int v_bytes
  );
  import "DPI-C" function int srcut_pic_byte(
    int tag,
    int plane,
    int offset,
    int value
  );
  import "DPI-C" function int srcut_pic_fetch(int tag);
  import "DPI-C" function int srcut_pix(
    int tag,
    int plane,
    int x,
    int y
  );
  import "DPI-C" function int srcut_sub(
    int tag,
    int mbx,
    int mby,
    int i,
    int j
  );

  `include "fv_src_ut_req.svh"
  `include "fv_src_ut_frame.svh"
  `include "fv_src_ut_mb.svh"
  `include "fv_src_ut_sch.svh"
  `include "fv_src_ut_mem.svh"
  `include "fv_src_ut_rfn.svh"
endpackage
