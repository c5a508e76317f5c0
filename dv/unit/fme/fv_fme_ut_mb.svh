// fv_fme_ut_mb: one MB of the fractional-search testbench: MB header fields, source words
// (FV_SRCW layout), the refinement results the handoff carries (taken from the reference
// model's motion search: windows, the two kept types, per list and PIDX the MV, cost, owning
// window and eight neighbor costs) and the delivered results the model gives with the frame's
// FME_ON (doc/algorithms-me.rst, delivered results and the fractional-search enable). Packs
// what refinement hands over (FV_RFH header, FV_RFR entries, FV_RFG region blocks; doc/fme.rst,
// handoff from refinement) and what md must receive (FV_FMH header, FV_FMR entries). A second,
// independent computation of the bypass entries from the FV_RFR entries (doc/fme.rst, bypass)
// cross-checks the model where FME_ON is 0.
class fv_fme_ut_mb;
  fv_fme_ut_frame frame;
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
  logic [FV_BUF_W-1:0] src[FV_SRCW_N];
  int luse;
  int pmv_x[FV_NLIST];  // quarter-pel
  int pmv_y[FV_NLIST];
  int fme_on;  // CFG_FME_EN and the frame's FV_FTB_FME
  // Refinement results (the handoff's content)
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
  // Delivered results (the model with the frame's FME_ON)
  int dvld[9];
  int dpd[9];
  int dmv_x[FV_NLIST][9];
  int dmv_y[FV_NLIST][9];
  int dcost[9];
  int fcost[FV_NLIST][9];  // fractional cost per list (FME_ON 1; reported on a mismatch)
  int fcand[FV_NLIST][9];  // winning fractional candidate per list
  int bcost[9];  // bi-prediction cost

  function new(fv_fme_ut_frame frame);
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

  // Region word r NB + k of the handoff: the block read of partition (blk_px, blk_py)
  function logic [FV_BRD_W-1:0] block(int n, int k);
    return frame.block(win_list[n], blk_px(n, k), blk_py(n, k));
  endfunction

  // FV_RFH header as refinement offers it
  function logic [FV_RFH_W-1:0] rfh();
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

  // FV_RFR entry 9 l + p as refinement writes it (an MB without windows: all fields 0)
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

  // FV_FMH header md must receive: MBH, LUSE, TYP, PMV copied from FV_RFH
  function logic [FV_FMH_W-1:0] fmh();
    logic [FV_FMH_W-1:0] h;
    h                                 = '0;
    h[FV_FMH_MBH_LSB+:FV_FMH_MBH_W]   = mbh();
    h[FV_FMH_LUSE_LSB+:FV_FMH_LUSE_W] = FV_FMH_LUSE_W'(luse);
    for (int t = 0; t < 2; t++) h[FV_FMH_TYP_LSB+t*FV_FMH_TYP_W+:FV_FMH_TYP_W] = FV_PT_W'(typ[t]);
    for (int l = 0; l < FV_NLIST; l++) begin
      h[FV_FMH_PMV_LSB+l*FV_FMH_PMV_W+:FV_FMH_PMV_W] = mv2(pmv_x[l], pmv_y[l]);
    end
    return h;
  endfunction

  static function logic [FV_FMR_W-1:0] pack_fmr(int vld, int pd, int mv0x, int mv0y, int mv1x,
                                                int mv1y, int c);
    logic [FV_FMR_W-1:0] e;
    e                                         = '0;
    e[FV_FMR_VLD_LSB+:FV_FMR_VLD_W]           = FV_FMR_VLD_W'(vld);
    e[FV_FMR_PD_LSB+:FV_FMR_PD_W]             = FV_FMR_PD_W'(pd);
    e[FV_FMR_MV_LSB+:FV_FMR_MV_W]             = mv2(mv0x, mv0y);
    e[FV_FMR_MV_LSB+FV_FMR_MV_W+:FV_FMR_MV_W] = mv2(mv1x, mv1y);
    e[FV_FMR_COST_LSB+:FV_FMR_COST_W]         = FV_FMR_COST_W'(c);
    return e;
  endfunction

  // FV_FMR entry p md must receive: the model's delivered result (all zero for a partition
  // outside the delivered types and for an I MB)
  function logic [FV_FMR_W-1:0] fmr(int p);
    if (luse == 0 || dvld[p] == 0) return '0;
    return pack_fmr(1, dpd[p], dmv_x[0][p], dmv_y[0][p], dmv_x[1][p], dmv_y[1][p], dcost[p]);
  endfunction

  // Bypass entry p from the FV_RFR entries (doc/fme.rst, bypass): E0.VLD 0 gives all zero;
  // P: L0, MV[0] = E0.MV, COST = E0.COST; B: L0 when E0.COST <= E1.COST, else L1, the other
  // list's MV 0
  function logic [FV_FMR_W-1:0] byp_fmr(int p);
    if (luse == 0 || !kept(p)) return '0;
    if (luse == 1 || cost[0][p] <= cost[1][p]) begin
      return pack_fmr(1, int'(FV_PD_L0), mv_x[0][p], mv_y[0][p], 0, 0, cost[0][p]);
    end
    return pack_fmr(1, int'(FV_PD_L1), 0, 0, mv_x[1][p], mv_y[1][p], cost[1][p]);
  endfunction

  function string describe();
    return $sformatf(
      "MB #%0d (frame %0d %s FME %0d %0dx%0d, MB (%0d, %0d), qp %0d, tag %0d, %0d windows)",
      idx,
      frame.id,
      (ft == FT_I) ? "I" : ((ft == FT_P) ? "P" : "B"),
      frame.fme,
      frame.wmb,
      frame.hmb,
      mbx,
      mby,
      qp,
      tag,
      nwin
    );
  endfunction
endclass
