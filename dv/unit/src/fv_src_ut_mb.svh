// fv_src_ut_mb: one MB command that src has accepted: its frame, coding-order position,
// header and the slot that acceptance takes (slots in cyclic order, doc/src.rst, acceptance
// and slots).
class fv_src_ut_mb;
  fv_src_ut_frame                frame;
  int                            k;
  logic           [FV_MBH_W-1:0] mbh;
  int                            slot;
  longint                        t_accept;

  function new(fv_src_ut_frame frame, int k, logic [FV_MBH_W-1:0] mbh, int slot, longint t_accept);
    this.frame    = frame;
    this.k        = k;
    this.mbh      = mbh;
    this.slot     = slot;
    this.t_accept = t_accept;
  endfunction

  function string describe();
    return
      $sformatf("MB (%0d,%0d) pos %0d of %s", frame.mb_x[k], frame.mb_y[k], k, frame.describe());
  endfunction
endclass
