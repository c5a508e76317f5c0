// fv_mc_ut_frame: one coded frame of the test: frame-table fields (tag, channel, type, size in
// MBs, chroma tile bases REFC of L0 and L1), the reference pictures of its lists (pictures
// of the DPI glue) and the belt top of each segment (doc/belt.rst: the belt of a segment
// holds GEO_ROWS rows from 16 BTOP; the testbench centres it on the segment).
class fv_mc_ut_frame;
  int     tag;
  int     ch;
  int     ft;
  int     w_mb;
  int     h_mb;
  int     pic     [2];  // picture ids of L0 and L1 (-1: none)
  longint refc    [2];  // chroma tile base of L0 and L1, bytes
  int     btop_ofs[2];  // belt top minus the segment's first MB row, per list

  function new(int t, int c, int f, int w, int h);
    tag  = t;
    ch   = c;
    ft   = f;
    w_mb = w;
    h_mb = h;
    pic  = '{-1, -1};
    refc = '{0, 0};
    for (int l = 0; l < 2; l++) begin
      int rows_mb = GEO_ROWS[kind()] / 16;
      // Centre the belt on the segment's rows; odd spare rows go below or above at random
      btop_ofs[l] = -((rows_mb - SEG_ROWS) / 2) -
        (((rows_mb - SEG_ROWS) % 2 != 0 && fv_mc_ut_cfg::urand(1, 0) != 0) ? 1 : 0);
    end
  endfunction

  // Belt geometry index: 0 P, 1 B
  function int kind();
    return (ft == FT_B) ? 1 : 0;
  endfunction

  function int nlists();
    return (ft == FT_B) ? 2 : ((ft == FT_P) ? 1 : 0);
  endfunction

  // Belt top (MB rows) of list l for an MB of row mby
  function int btop(int l, int mby);
    return (mby / SEG_ROWS) * SEG_ROWS + btop_ofs[l];
  endfunction

  function string kind_name();
    return (ft == FT_I) ? "I" : ((ft == FT_P) ? "P" : "B");
  endfunction

  // Frame-parameter table entry (doc/interfaces.rst, Frame-parameter table lookup)
  function logic [FV_FTB_W-1:0] ftb();
    logic [FV_FTB_W-1:0] e = '0;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(unsigned'(ch));
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(unsigned'(ft));
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(unsigned'(w_mb - 1));
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(unsigned'(h_mb - 1));
    for (int l = 0; l < 2; l++) begin
      e[FV_FTB_REFC_LSB+l*FV_FTB_REFC_W+:FV_FTB_REFC_W] = FV_FTB_REFC_W'(unsigned'(refc[l]));
    end
    return e;
  endfunction
endclass
