// fv_src_ut_req: one expected read request of the source fetch (doc/src.rst, row requests):
// the beat-aligned address, the beat count, and which plane row of which MB it reads, so that
// the memory responder can attribute every returned beat.
class fv_src_ut_req;
  longint addr;  // byte address, beat aligned
  int     beats;  // LEN + 1
  int     plane;  // 0 luma, 1 Cb (NV12: CbCr), 2 Cr
  int     row;  // row of the MB in its plane (0..15 luma, 0..7 chroma)
  bit     row_last;  // the request ends its row
  bit     nv12;
  int     ch;
  int     tag;

  function new(longint addr, int beats, int plane, int row, bit row_last, bit nv12, int ch,
               int tag);
    this.addr     = addr;
    this.beats    = beats;
    this.plane    = plane;
    this.row      = row;
    this.row_last = row_last;
    this.nv12     = nv12;
    this.ch       = ch;
    this.tag      = tag;
  endfunction

  // The beat after which src holds mem_src_r_ready low for one cycle: the last beat of an odd
  // NV12 chroma row (doc/src.rst, assembly).
  function bit bubble_after_last();
    return nv12 && (plane == 1) && row[0] && row_last;
  endfunction
endclass
