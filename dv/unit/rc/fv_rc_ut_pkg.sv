// fv_rc_ut_pkg: classes of the rate-control testbench (one class per included file) and the
// DPI-C imports of its model glue (fv_rc_ut_dpi.cpp, linked with the model library).
package fv_rc_ut_pkg;
  import fv_ut_pkg::*;
  import fv_rc_ut_defs_pkg::*;

  // Per-channel reference rate controller: register values, IDR reset, frame start, row QP,
  // coded size, VBUF
  import "DPI-C" function int rcut_set(
    int ch,
    int field,
    int value
  );
  import "DPI-C" function int rcut_reset(int ch);
  import "DPI-C" function int rcut_frame_start(int ch);
  import "DPI-C" function int rcut_row_qp(
    int ch,
    int ftype,
    int slice_first_row,
    int qp_ovr,
    int qp
  );
  import "DPI-C" function int rcut_add_size(
    int ch,
    int bits,
    int ftype,
    int counted
  );
  import "DPI-C" function longint rcut_vbuf(int ch);

  `include "fv_rc_ut_frame.svh"
  `include "fv_rc_ut_gen.svh"
  `include "fv_rc_ut_pipe.svh"
  `include "fv_rc_ut_sch.svh"
endpackage
