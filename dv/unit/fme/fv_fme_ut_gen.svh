// fv_fme_ut_gen: builds the frames and MBs of the fractional-search testbench. A frame (I, P or
// B, its FME bit, texture, global motion, noise) is built in the model glue; its reference
// pictures are copied into a fv_fme_ut_frame; every MB in raster order gets random
// pass-through header fields, a row QP, predictors (zero, near the global motion, anywhere in
// the search range, or far outside it), belt tops and the source words (luma of the current
// picture, random chroma). For P and B MBs the model's motion search (doc/algorithms-me.rst)
// with the frame's FME_ON gives the refinement results that the handoff carries and the
// results md must receive.
class fv_fme_ut_gen;
  fv_fme_ut_trk trk;
  int           pos;

  function new(fv_fme_ut_trk trk);
    this.trk = trk;
  endfunction

  local function int pick_pmv(int mode, int range4, int glob4);
    case (mode)
      0: return 0;
      1: return glob4 + $urandom_range(0, 8) - 4;
      2: return $urandom_range(0, 2 * range4) - range4;
      default: begin
        if ($urandom_range(0, 1) != 0) return 4 * range4 + $urandom_range(0, 40);
        return -4 * range4 - $urandom_range(0, 40);
      end
    endcase
  endfunction

  // Belt top of an MB row: the MB row centered in the belt, in pixels
  function int belt_top(int ft, int mby);
    int rows;
    rows = (ft == FT_B) ? CFG_B_BELT_ROWS : CFG_P_BELT_ROWS;
    return 16 * (mby - (rows / 16 - 1) / 2);
  endfunction

  // Builds a frame and appends its MBs to trk.mbs; noise, picture seed, level and the QP of
  // every MB are random unless given (not negative)
  function void frame(int ft, int fme, int wmb, int hmb, int tex, int gdx, int gdy, int pmv_mode,
                      int noise = -1, int seed = -1, int level = -1, int qp = -1);
    fv_fme_ut_frame f;
    int             srx;
    int             sry;
    f = new(trk.frames.size(), ft, fme, wmb, hmb);
    trk.frames.push_back(f);
    if (noise < 0) noise = $urandom_range(0, 6);
    if (seed < 0) seed = $urandom_range(0, 32'h7fffffff);
    if (level < 0) level = $urandom_range(0, 255);
    if (fmeut_frame(16 * wmb, 16 * hmb, tex, level, gdx, gdy, noise, seed) != 0) begin
      fv_ut_report::fail("fmeut_frame refused a frame");
    end
    f.load();
    f.first_idx = trk.mbs.size();
    srx         = (ft == FT_B) ? CFG_B_SR_X : CFG_P_SR_X;
    sry         = (ft == FT_B) ? CFG_B_SR_Y : CFG_P_SR_Y;
    for (int y = 0; y < hmb; y++) begin
      for (int x = 0; x < wmb; x++) begin
        fv_fme_ut_mb mb;
        mb        = new(f);
        mb.tag    = f.tag();
        mb.ch     = $urandom_range(0, CFG_NUM_CH - 1);
        mb.ft     = ft;
        mb.mbx    = x;
        mb.mby    = y;
        mb.pos    = pos % (1 << FV_POS_W);
        mb.depv   = $urandom_range(0, 1);
        mb.dep    = $urandom_range(0, (1 << FV_POS_W) - 1);
        mb.grow   = y % CFG_GROUP_ROWS;
        mb.avl    = $urandom_range(0, (1 << FV_AVL_W) - 1);
        mb.flg    = $urandom_range(0, (1 << FV_MBF_N) - 1);
        mb.qp     = (qp >= 0) ? qp : $urandom_range(0, 51);
        mb.stg    = $urandom_range(0, (1 << FV_STG_SLOT_W) - 1);
        mb.fme_on = CFG_FME_EN & fme;
        pos++;
        for (int j = 0; j < 16; j++) begin
          for (int i = 0; i < 16; i++) begin
            int v;
            v = fmeut_cur(16 * x + i, 16 * y + j);
            if (v < 0) fv_ut_report::fail("fmeut_cur refused a pixel");
            mb.src[j][8*i+:8] = 8'(v);
          end
        end
        for (int w = 16; w < FV_SRCW_N; w++) mb.src[w] = {$urandom, $urandom, $urandom, $urandom};
        mb.luse = (ft == FT_P) ? 1 : ((ft == FT_B) ? 3 : 0);
        for (int l = 0; l < FV_NLIST; l++) begin
          mb.btop[l]  = 0;
          mb.pmv_x[l] = 0;
          mb.pmv_y[l] = 0;
          if (mb.luse[l]) begin
            mb.btop[l]  = belt_top(ft, y) / 16;
            mb.pmv_x[l] = pick_pmv(pmv_mode, 4 * srx, 4 * ((l == 0) ? gdx : -gdx));
            mb.pmv_y[l] = pick_pmv(pmv_mode, 4 * sry, 4 * gdy);
          end
        end
        mb.nwin   = 0;
        mb.typ[0] = int'(FV_PT_16X16);
        mb.typ[1] = int'(FV_PT_16X8);
        for (int p = 0; p < 9; p++) begin
          mb.dvld[p]  = 0;
          mb.dpd[p]   = 0;
          mb.dcost[p] = 0;
          mb.bcost[p] = 0;
          for (int l = 0; l < FV_NLIST; l++) begin
            mb.mv_x[l][p]  = 0;
            mb.mv_y[l][p]  = 0;
            mb.cost[l][p]  = 0;
            mb.own[l][p]   = 0;
            mb.dmv_x[l][p] = 0;
            mb.dmv_y[l][p] = 0;
            mb.fcost[l][p] = 0;
            mb.fcand[l][p] = 0;
            for (int k = 0; k < 8; k++) mb.nc[l][p][k] = 0;
          end
        end
        if (ft != FT_I) model(mb);
        trk.add(mb);
      end
    end
    f.last_idx = trk.mbs.size() - 1;
  endfunction

  // The model's motion search of one P or B MB: refinement results and delivered results
  local function void model(fv_fme_ut_mb mb);
    int n0;
    if (fmeut_search(
        (mb.ft == FT_B) ? 1 : 0,
        mb.mbx,
        mb.mby,
        mb.qp,
        UT_LEVEL,
        mb.pmv_x[0],
        mb.pmv_y[0],
        mb.pmv_x[1],
        mb.pmv_y[1],
        16 * mb.btop[0],
        16 * mb.btop[1],
        mb.fme_on
      ) != 0) begin
      fv_ut_report::fail("fmeut_search refused an MB");
    end
    for (int l = 0; l < FV_NLIST; l++) begin
      if (mb.luse[l]) begin
        for (int p = 0; p < 9; p++) begin
          mb.mv_x[l][p]  = fmeut_get(5, l, p, 0);
          mb.mv_y[l][p]  = fmeut_get(6, l, p, 0);
          mb.cost[l][p]  = fmeut_get(7, l, p, 0);
          mb.own[l][p]   = fmeut_get(8, l, p, 0);
          mb.fcost[l][p] = fmeut_get(25, l, p, 0);
          mb.fcand[l][p] = fmeut_get(29, l, p, 0);
          for (int k = 0; k < 8; k++) mb.nc[l][p][k] = fmeut_get(9, l, p, k);
        end
      end
    end
    for (int p = 0; p < 9; p++) begin
      mb.dvld[p]  = fmeut_get(20, 0, p, 0);
      mb.dpd[p]   = fmeut_get(21, 0, p, 0);
      mb.dcost[p] = fmeut_get(24, 0, p, 0);
      mb.bcost[p] = fmeut_get(28, 0, p, 0);
      for (int l = 0; l < FV_NLIST; l++) begin
        mb.dmv_x[l][p] = fmeut_get(22, l, p, 0);
        mb.dmv_y[l][p] = fmeut_get(23, l, p, 0);
      end
    end
    mb.typ[0] = fmeut_get(10, 0, 0, 0);
    mb.typ[1] = fmeut_get(10, 0, 0, 1);
    n0        = fmeut_get(11, 0, 0, 0);
    mb.nwin   = n0 + ((mb.ft == FT_B) ? fmeut_get(11, 1, 0, 0) : 0);
    for (int n = 0; n < 4; n++) begin
      mb.win_list[n] = (n >= n0) ? 1 : 0;
      mb.win_x[n]    = (n < mb.nwin) ? fmeut_get(12, 0, 0, n) / 4 : 0;
      mb.win_y[n]    = (n < mb.nwin) ? fmeut_get(13, 0, 0, n) / 4 : 0;
    end
  endfunction
endclass
