// fv_ime_ut_mb: one MB of the coarse-search testbench: its MB header fields (doc/interfaces.rst,
// MB command), source slot, subsampled current MB, the 16x16 predictor of each list that the
// predictor responder returns with FIN = 1, and the expected FV_IRC record fields (from the
// reference model, doc/ime.rst, FV_IRC fields as delivered). Packs the MB header, the FV_SUBMB
// source record and the expected record.
class fv_ime_ut_mb;
  fv_ime_ut_frame frame;
  int             tag;
  int             ch;
  int             ft;
  int             mbx;
  int             mby;
  int             pos;
  int             depv;
  int             dep;
  int             grow;
  int             avl;
  int             flg;
  int             qp;
  int             stg;
  int             btop     [FV_NLIST];  // belt top BT / 16 per list (zero for an unused list)
  int             slot;
  int             cur6     [      16];  // pixel (i, j) at element 4 j + i
  int             pmv_x    [FV_NLIST];  // predictor, quarter-pel
  int             pmv_y    [FV_NLIST];
  // Expected record fields
  int             luse;
  int             ctr_x    [FV_NLIST];  // quarter-pel
  int             ctr_y    [FV_NLIST];
  int             cvld     [       4];  // element 2 l + k
  int             cmv_x    [       4];
  int             cmv_y    [       4];
  int             ccost    [       4];
  // Observations
  int             queries;
  longint         load_cyc;

  function new(fv_ime_ut_frame frame);
    this.frame = frame;
    load_cyc   = -1;
  endfunction

  function bit inter();
    return ft != FT_I;
  endfunction

  function bit bframe();
    return ft == FT_B;
  endfunction

  function logic [FV_MBH_W-1:0] mbh();
    logic [FV_MBH_W-1:0] h;
    h                                 = '0;
    h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]   = FV_MBH_TAG_W'(tag);
    h[FV_MBH_CH_LSB+:FV_MBH_CH_W]     = FV_MBH_CH_W'(ch);
    h[FV_MBH_FT_LSB+:FV_MBH_FT_W]     = FV_MBH_FT_W'(ft);
    h[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]   = FV_MBH_MBX_W'(mbx);
    h[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]   = FV_MBH_MBY_W'(mby);
    h[FV_MBH_POS_LSB+:FV_MBH_POS_W]   = FV_MBH_POS_W'(pos);
    h[FV_MBH_DEPV_LSB+:FV_MBH_DEPV_W] = FV_MBH_DEPV_W'(depv);
    h[FV_MBH_DEP_LSB+:FV_MBH_DEP_W]   = FV_MBH_DEP_W'(dep);
    h[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(grow);
    h[FV_MBH_AVL_LSB+:FV_MBH_AVL_W]   = FV_MBH_AVL_W'(avl);
    h[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = FV_MBH_FLG_W'(flg);
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'(qp);
    h[FV_MBH_STG_LSB+:FV_MBH_STG_W]   = FV_MBH_STG_W'(stg);
    for (int l = 0; l < FV_NLIST; l++) begin
      h[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W] = FV_MBH_BTOP_W'(btop[l]);
    end
    return h;
  endfunction

  function logic [FV_SUBMB_W-1:0] submb();
    logic [FV_SUBMB_W-1:0] d;
    d                                     = '0;
    d[FV_SUBMB_MBH_LSB+:FV_SUBMB_MBH_W]   = mbh();
    d[FV_SUBMB_SLOT_LSB+:FV_SUBMB_SLOT_W] = FV_SUBMB_SLOT_W'(slot);
    for (int e = 0; e < 16; e++) begin
      d[FV_SUBMB_SUB_LSB+e*FV_SUBMB_SUB_W+:FV_SUBMB_SUB_W] = FV_SUBMB_SUB_W'(cur6[e]);
    end
    return d;
  endfunction

  static function logic [FV_MV2_W-1:0] mv2(int x, int y);
    logic [FV_MV2_W-1:0] m;
    m[0+:FV_MV_W]           = FV_MV_W'(x);
    m[FV_MV_Y_LSB+:FV_MV_W] = FV_MV_W'(y);
    return m;
  endfunction

  // The 16x16 predictors of the FIN = 1 response (zero for an unused list)
  function logic [FV_NPR_PMV_N*FV_NPR_PMV_W-1:0] pmv_field();
    logic [FV_NPR_PMV_N*FV_NPR_PMV_W-1:0] p;
    for (int l = 0; l < FV_NLIST; l++) p[l*FV_NPR_PMV_W+:FV_NPR_PMV_W] = mv2(pmv_x[l], pmv_y[l]);
    return p;
  endfunction

  function logic [FV_IRC_W-1:0] expected();
    logic [FV_IRC_W-1:0] r;
    r                                 = '0;
    r[FV_IRC_MBH_LSB+:FV_IRC_MBH_W]   = mbh();
    r[FV_IRC_SLOT_LSB+:FV_IRC_SLOT_W] = FV_IRC_SLOT_W'(slot);
    r[FV_IRC_LUSE_LSB+:FV_IRC_LUSE_W] = FV_IRC_LUSE_W'(luse);
    for (int l = 0; l < FV_NLIST; l++) begin
      if (luse[l]) begin
        r[FV_IRC_PMV_LSB+l*FV_IRC_PMV_W+:FV_IRC_PMV_W] = mv2(pmv_x[l], pmv_y[l]);
        r[FV_IRC_CTR_LSB+l*FV_IRC_CTR_W+:FV_IRC_CTR_W] = mv2(ctr_x[l], ctr_y[l]);
      end
    end
    for (int e = 0; e < 4; e++) begin
      r[FV_IRC_CVLD_LSB+e*FV_IRC_CVLD_W+:FV_IRC_CVLD_W]    = FV_IRC_CVLD_W'(cvld[e]);
      r[FV_IRC_CMV_LSB+e*FV_IRC_CMV_W+:FV_IRC_CMV_W]       = mv2(cmv_x[e], cmv_y[e]);
      r[FV_IRC_CCOST_LSB+e*FV_IRC_CCOST_W+:FV_IRC_CCOST_W] = FV_IRC_CCOST_W'(ccost[e]);
    end
    return r;
  endfunction

  function string describe();
    string s;
    s = $sformatf(
      "frame %0d tag %0d %s %0dx%0d MB (%0d, %0d) pos %0d qp %0d level %0d",
      frame.id,
      tag,
      frame.ftype_name(),
      frame.wmb,
      frame.hmb,
      mbx,
      mby,
      pos,
      qp,
      frame.level
    );
    for (int l = 0; l < FV_NLIST; l++) begin
      if (luse[l]) begin
        s = {s, $sformatf(" L%0d pmv (%0d, %0d) bt %0d", l, pmv_x[l], pmv_y[l], 16 * btop[l])};
      end
    end
    return s;
  endfunction
endclass
