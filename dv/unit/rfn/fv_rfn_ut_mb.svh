// fv_rfn_ut_mb: one MB of the refinement testbench: MB header fields, source slot and source
// words (FV_SRCW layout), the FV_IRC record fields taken from the reference model's coarse
// search, and the expected refinement outputs from the model's refinement and mode filter
// (doc/algorithms-me.rst): windows (list, candidate), the two kept types, per list and PIDX the
// MV, cost, owning window and eight neighbor costs. Packs the record, the expected header, the
// expected result entries and the expected block reads of each window (doc/fme.rst, region
// loads; doc/interfaces.rst, FV_RFH RX, RY).
class fv_rfn_ut_mb;
  fv_rfn_ut_frame frame;
  int idx;  // index in the test, coding order
  int tag;
  int ch;
  int ft;
  int mbx;
  int mby;
  int pos;
  int depv;
  int dep;
  int grow;
  int avl;
  int flg;
  int qp;
  int stg;
  int btop[FV_NLIST];  // BT / 16 per list
  int slot;
  logic [FV_BUF_W-1:0] src[FV_SRCW_N];
  // Record fields
  int luse;
  int pmv_x[FV_NLIST];
  int pmv_y[FV_NLIST];
  int ctr_x[FV_NLIST];  // quarter-pel
  int ctr_y[FV_NLIST];
  int cvld[4];
  int cmv_x[4];  // quarter-pel
  int cmv_y[4];
  int ccost[4];
  // Expected refinement results
  int nwin;
  int win_list[4];
  int win_x[4];  // candidate, full-pel
  int win_y[4];
  int typ[2];
  int mv_x[FV_NLIST][9];  // quarter-pel
  int mv_y[FV_NLIST][9];
  int cost[FV_NLIST][9];
  int own[FV_NLIST][9];
  int nc[FV_NLIST][9][8];

  function new(fv_rfn_ut_frame frame);
    this.frame = frame;
  endfunction

  static function logic [FV_MV2_W-1:0] mv2(int x, int y);
    logic [FV_MV2_W-1:0] m;
    m[0+:FV_MV_W]           = FV_MV_W'(x);
    m[FV_MV_Y_LSB+:FV_MV_W] = FV_MV_W'(y);
    return m;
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

  function logic [FV_IRC_W-1:0] record();
    logic [FV_IRC_W-1:0] r;
    r                                 = '0;
    r[FV_IRC_MBH_LSB+:FV_IRC_MBH_W]   = mbh();
    r[FV_IRC_SLOT_LSB+:FV_IRC_SLOT_W] = FV_IRC_SLOT_W'(slot);
    r[FV_IRC_LUSE_LSB+:FV_IRC_LUSE_W] = FV_IRC_LUSE_W'(luse);
    for (int l = 0; l < FV_NLIST; l++) begin
      r[FV_IRC_PMV_LSB+l*FV_IRC_PMV_W+:FV_IRC_PMV_W] = mv2(pmv_x[l], pmv_y[l]);
      r[FV_IRC_CTR_LSB+l*FV_IRC_CTR_W+:FV_IRC_CTR_W] = mv2(ctr_x[l], ctr_y[l]);
    end
    for (int e = 0; e < 4; e++) begin
      r[FV_IRC_CVLD_LSB+e*FV_IRC_CVLD_W+:FV_IRC_CVLD_W]    = FV_IRC_CVLD_W'(cvld[e]);
      r[FV_IRC_CMV_LSB+e*FV_IRC_CMV_W+:FV_IRC_CMV_W]       = mv2(cmv_x[e], cmv_y[e]);
      r[FV_IRC_CCOST_LSB+e*FV_IRC_CCOST_W+:FV_IRC_CCOST_W] = FV_IRC_CCOST_W'(ccost[e]);
    end
    return r;
  endfunction

  // Region origin of window n (doc/interfaces.rst, FV_RFH): RX = 4 floor((X + cx - 6) / 4),
  // RY = 4 floor((Y + cy - 5) / 4), on integers (arithmetic shifts floor)
  function int rx(int n);
    return ((16 * mbx + win_x[n] - 6) >>> 2) * 4;
  endfunction

  function int ry(int n);
    return ((16 * mby + win_y[n] - 5) >>> 2) * 4;
  endfunction

  // Top-left partition of block k (raster order in the region) of window n
  function int blk_px(int n, int k);
    return rx(n) / 4 + (k % UT_NBS) * (UT_BLK / 4);
  endfunction

  function int blk_py(int n, int k);
    return ry(n) / 4 + (k / UT_NBS) * (UT_BLK / 4);
  endfunction

  function logic [FV_BRQ_W-1:0] request(int n, int k);
    logic [FV_BRQ_W-1:0] q;
    q                                 = '0;
    q[FV_BRQ_LIST_LSB+:FV_BRQ_LIST_W] = FV_BRQ_LIST_W'(win_list[n]);
    q[FV_BRQ_PX_LSB+:FV_BRQ_PX_W]     = FV_BRQ_PX_W'(blk_px(n, k));
    q[FV_BRQ_PY_LSB+:FV_BRQ_PY_W]     = FV_BRQ_PY_W'(blk_py(n, k));
    return q;
  endfunction

  function logic [FV_BRD_W-1:0] block(int n, int k);
    return frame.block(win_list[n], blk_px(n, k), blk_py(n, k));
  endfunction

  function logic [FV_RFH_W-1:0] header();
    logic [FV_RFH_W-1:0] h;
    h                                 = '0;
    h[FV_RFH_MBH_LSB+:FV_RFH_MBH_W]   = mbh();
    h[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W] = FV_RFH_LUSE_W'(luse);
    for (int t = 0; t < 2; t++) h[FV_RFH_TYP_LSB+t*FV_RFH_TYP_W+:FV_RFH_TYP_W] = FV_PT_W'(typ[t]);
    for (int l = 0; l < FV_NLIST; l++) begin
      h[FV_RFH_PMV_LSB+l*FV_RFH_PMV_W+:FV_RFH_PMV_W] = mv2(pmv_x[l], pmv_y[l]);
    end
    for (int n = 0; n < nwin; n++) begin
      h[FV_RFH_RVLD_LSB+n*FV_RFH_RVLD_W+:FV_RFH_RVLD_W] = 1'b1;
      h[FV_RFH_RLST_LSB+n*FV_RFH_RLST_W+:FV_RFH_RLST_W] = FV_RFH_RLST_W'(win_list[n]);
      h[FV_RFH_RX_LSB+n*FV_RFH_RX_W+:FV_RFH_RX_W]       = FV_RFH_RX_W'(rx(n));
      h[FV_RFH_RY_LSB+n*FV_RFH_RY_W+:FV_RFH_RY_W]       = FV_RFH_RY_W'(ry(n));
    end
    return h;
  endfunction

  // Whether PIDX p belongs to one of the two kept types
  function bit kept(int p);
    int t;
    t = (p == 0) ? 0 : ((p <= 2) ? 1 : ((p <= 4) ? 2 : 3));
    return t == typ[0] || t == typ[1];
  endfunction

  // Expected entry 9 l + p (an MB without windows: all fields 0)
  function logic [FV_RFR_W-1:0] entry(int l, int p);
    logic [FV_RFR_W-1:0] e;
    e = '0;
    if (luse == 0) return e;
    e[FV_RFR_VLD_LSB+:FV_RFR_VLD_W]   = FV_RFR_VLD_W'(kept(p));
    e[FV_RFR_REG_LSB+:FV_RFR_REG_W]   = FV_RFR_REG_W'(own[l][p]);
    e[FV_RFR_MV_LSB+:FV_RFR_MV_W]     = mv2(mv_x[l][p], mv_y[l][p]);
    e[FV_RFR_COST_LSB+:FV_RFR_COST_W] = FV_RFR_COST_W'(cost[l][p]);
    for (int k = 0; k < 8; k++) begin
      e[FV_RFR_NC_LSB+k*FV_RFR_NC_W+:FV_RFR_NC_W] = FV_RFR_NC_W'(nc[l][p][k]);
    end
    return e;
  endfunction

  function string describe();
    return $sformatf(
      "MB #%0d (frame %0d %s %0dx%0d, MB (%0d, %0d), qp %0d, slot %0d, %0d windows)",
      idx,
      frame.id,
      (ft == FT_I) ? "I" : ((ft == FT_P) ? "P" : "B"),
      frame.wmb,
      frame.hmb,
      mbx,
      mby,
      qp,
      slot,
      nwin
    );
  endfunction
endclass
