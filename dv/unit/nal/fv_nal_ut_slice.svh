// fv_nal_ut_slice: one slice of a frame and the report the packer owes for it: its rows, the
// expected bytes of its ring slice (SPS and PPS when it carries them, then the slice NAL unit)
// from the reference model over DPI-C, its slice-table record fields, and whether it is
// published or reported dropped (ABT = 1).
class fv_nal_ut_slice;
  int           y0;  // first MB row
  int           rows;  // MB rows
  int           k;  // slice index in the frame (slice table record k)
  bit           sps_pps;
  bit           last;  // last slice of the frame (record INFO.LAST)
  bit           rlast;  // its report carries RLAST
  bit           dropped;  // reported with ABT = 1, no bytes published
  bit           run_end;  // the direct run-end report of an aborted frame (no slice of its own)
  int           qp;
  byte unsigned bytes                                                                           [$];
endclass
