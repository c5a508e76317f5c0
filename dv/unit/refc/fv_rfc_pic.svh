// fv_rfc_pic: one coded frame (a frame-parameter table entry): tag, channel, type, size, its
// reference frames (L0, L1), its MBs in coding order (doc/architecture.rst, MB coding order:
// wavefront with skew CFG_GROUP_SKEW, or rows in turn) and its belt segments with the belt
// tops of doc/belt.rst (Belt position) from a random offset d16 per group and list (0 for
// group 0, or for every group when zero_motion is set).
class fv_rfc_pic;
  int        tag;
  int        ch;
  int        ft;
  int        w_mb;
  int        h_mb;
  fv_rfc_ref refs                                              [2];
  fv_rfc_mb  mbs                                               [$];
  fv_rfc_seg segs                                              [$];
  bit        aborted;  // the frame's abort bit has been raised
  int        n_granted;
  int        n_released;

  function new(int tag, int ch, int ft, int w_mb, int h_mb, fv_rfc_ref r0, fv_rfc_ref r1,
               ref int seg_count, input bit zero_motion);
    this.tag  = tag;
    this.ch   = ch;
    this.ft   = ft;
    this.w_mb = w_mb;
    this.h_mb = h_mb;
    refs[0]   = r0;
    refs[1]   = r1;
    build(seg_count, zero_motion);
  endfunction

  function string kind();
    return (ft == FT_I) ? "I" : (ft == FT_P) ? "P" : "B";
  endfunction

  // Belt top BT of doc/belt.rst, Belt position, for the segment's top pixel row ys
  function int belt_top(int kb, int ys, int d16);
    int top = GEO_TOP[kb];
    int lo = ys + 16 * d16 - top;
    int hi = 16 * h_mb + top - GEO_ROWS[kb];
    if (lo < -top) lo = -top;
    if (hi < -top) hi = -top;
    return (lo < hi) ? lo : hi;
  endfunction

  function void build(ref int seg_count, input bit zero_motion);
    int kb = (ft == FT_B) ? 1 : 0;
    int nl = (ft == FT_I) ? 0 : (ft == FT_P) ? 1 : 2;
    int skew = RIT ? w_mb : CFG_GROUP_SKEW;
    int pos = 0;
    for (int g = 0; 4 * g < h_mb; g++) begin
      int rg = (h_mb - 4 * g < 4) ? h_mb - 4 * g : 4;
      int d16                                        [2];
      int nseg = RIT ? rg : 1;
      int gfirst = mbs.size();
      for (int l = 0; l < 2; l++) begin
        d16[l] = (g == 0 || zero_motion || l >= nl) ? 0 : $urandom_range(0, 12) - 6;
      end
      for (int s = 0; s < nseg; s++) begin
        int        ys = 16 * (4 * g + s);
        int        bt                    [2];
        fv_rfc_seg seg;
        for (int l = 0; l < 2; l++) bt[l] = (l < nl) ? belt_top(kb, ys, d16[l]) / 16 : 0;
        seg          = new(this, seg_count, 4 * g, rg, RIT ? s : 0, bt[0], bt[1]);
        seg.first_mb = mbs.size();
        seg_count++;
        segs.push_back(seg);
        // MBs of the segment: column steps t, rows r in increasing order (x = t - S r)
        for (int t = 0; t <= w_mb - 1 + skew * (rg - 1); t++) begin
          for (int r = 0; r < rg; r++) begin
            int x = t - skew * r;
            if ((!RIT || r == s) && x >= 0 && x < w_mb) begin
              fv_rfc_mb mb = new(this, x, 4 * g + r, pos, r);
              mb.seg     = seg;
              mb.btop[0] = bt[0];
              mb.btop[1] = bt[1];
              mbs.push_back(mb);
              pos++;
            end
          end
        end
        seg.n_mb = mbs.size() - seg.first_mb;
      end
      // Flags (coding order): frame, run and slice (one slice per frame, one run), group, row
      for (int i = gfirst; i < mbs.size(); i++) begin
        fv_rfc_mb mb = mbs[i];
        mb.flg[FV_MBF_GRP_FIRST] = (i == gfirst);
        mb.flg[FV_MBF_GRP_LAST]  = (i == mbs.size() - 1);
        mb.flg[FV_MBF_ROW_FIRST] = (mb.mbx == 0);
        mb.flg[FV_MBF_ROW_LAST]  = (mb.mbx == w_mb - 1);
        mb.flg[FV_MBF_SLC_ROW0]  = (mb.mby == 0);
        mb.flg[FV_MBF_QPD]       = (mb.mbx == 0 && mb.mby != 0);
      end
    end
    mbs[0].flg[FV_MBF_FRM_FIRST]           = 1'b1;
    mbs[0].flg[FV_MBF_RUN_FIRST]           = 1'b1;
    mbs[0].flg[FV_MBF_SLC_FIRST]           = 1'b1;
    mbs[mbs.size()-1].flg[FV_MBF_FRM_LAST] = 1'b1;
    mbs[mbs.size()-1].flg[FV_MBF_RUN_LAST] = 1'b1;
    mbs[mbs.size()-1].flg[FV_MBF_SLC_LAST] = 1'b1;
  endfunction

  function logic [FV_FTB_W-1:0] ftb();
    logic [FV_FTB_W-1:0] d = '0;
    d[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(ch);
    d[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(ft);
    d[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(w_mb - 1);
    d[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(h_mb - 1);
    for (int l = 0; l < FV_NREF; l++) begin
      if (refs[l] != null) begin
        d[FV_FTB_REFY_LSB+l*FV_FTB_REFY_W+:FV_FTB_REFY_W] = FV_FTB_REFY_W'(refs[l].base);
      end
    end
    d[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W] = FV_FTB_LEVEL_W'(40);
    return d;
  endfunction
endclass
