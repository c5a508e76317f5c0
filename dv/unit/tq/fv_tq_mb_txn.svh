// fv_tq_mb_txn: one MB of the reconstruction stage: the mode-decision record (FV_MDR), the
// source and prediction samples, and the model's expected results (final kind, cbp, levels
// in scan order, total_coeff, reconstruction, I_PCM decision). Samples are raster arrays:
// luma at 0..255, Cb at 256..319, Cr at 320..383.
class fv_tq_mb_txn;

  // MB header fields (FV_MBH)
  int        tag;
  int        ft;
  int        mbx;
  int        mby;
  int        pos;
  bit        depv;
  int        dep;
  int        grow;
  bit [ 3:0] avl;
  bit [11:0] flg;
  int        qp;
  int        stg;
  int        btop                                        [  2];
  // Mode decision record
  int        mbk;
  int        pt;
  int        pd                                          [  4];
  int        spt                                         [  4];
  int        ref_idx                                     [  8];
  int        mvx                                         [  8];
  int        mvy                                         [  8];
  int        mvdx                                        [  8];
  int        mvdy                                        [  8];
  int        i16m;
  int        i4c                                         [ 16];
  int        cim;
  int        cqpo;
  bit        cand;  // carrier candidate when tq takes it
  int        src                                         [384];
  int        pred                                        [384];
  // Model results
  int        mbk_out;
  int        pt_out;
  int        cbp;
  int        bound;
  bit        pcm;
  int        lvl                                         [ 27] [16];
  int        nnz                                         [ 27];
  int        rec                                         [384];
  // Neighbor response given to this MB (set by the nbr responder)
  bit        nr_seen;
  int        na                                          [  8];
  int        nb                                          [  8];
  int        seq;

  function bit is_intra();
    return mbk == int'(FV_MBK_I4) || mbk == int'(FV_MBK_I16);
  endfunction

  function bit is_inter();
    return !is_intra() && mbk != int'(FV_MBK_IPCM);
  endfunction

  // Packed MB header; qpd selects the FV_MBF_QPD flag
  function logic [FV_MBH_W-1:0] mbh(bit qpd);
    logic [FV_MBH_W-1:0] h = '0;
    bit   [        11:0] f = flg;
    f[FV_MBF_QPD]                     = qpd;
    h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]   = FV_MBH_TAG_W'(tag);
    h[FV_MBH_CH_LSB+:FV_MBH_CH_W]     = FV_MBH_CH_W'(tag);
    h[FV_MBH_FT_LSB+:FV_MBH_FT_W]     = FV_MBH_FT_W'(ft);
    h[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]   = FV_MBH_MBX_W'(mbx);
    h[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]   = FV_MBH_MBY_W'(mby);
    h[FV_MBH_POS_LSB+:FV_MBH_POS_W]   = FV_MBH_POS_W'(pos);
    h[FV_MBH_DEPV_LSB+:FV_MBH_DEPV_W] = FV_MBH_DEPV_W'(depv);
    h[FV_MBH_DEP_LSB+:FV_MBH_DEP_W]   = FV_MBH_DEP_W'(dep);
    h[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(grow);
    h[FV_MBH_AVL_LSB+:FV_MBH_AVL_W]   = FV_MBH_AVL_W'(avl);
    h[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = FV_MBH_FLG_W'(f);
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'(qp);
    h[FV_MBH_STG_LSB+:FV_MBH_STG_W]   = FV_MBH_STG_W'(stg);
    for (int l = 0; l < FV_MBH_BTOP_N; l++) begin
      h[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W] = FV_MBH_BTOP_W'(btop[l]);
    end
    return h;
  endfunction

  function logic [FV_MV2_W-1:0] mv2(int e);
    return {FV_MV_W'(mvy[e]), FV_MV_W'(mvx[e])};
  endfunction

  function logic [FV_MVD2_W-1:0] mvd2(int e);
    return {FV_MVD_W'(mvdy[e]), FV_MVD_W'(mvdx[e])};
  endfunction

  function logic [FV_MDR_W-1:0] mdr();
    logic [FV_MDR_W-1:0] r = '0;
    r[FV_MDR_MBH_LSB+:FV_MDR_MBH_W] = mbh(flg[FV_MBF_QPD]);
    r[FV_MDR_MBK_LSB+:FV_MDR_MBK_W] = FV_MDR_MBK_W'(mbk);
    r[FV_MDR_PT_LSB+:FV_MDR_PT_W]   = FV_MDR_PT_W'(pt);
    for (int k = 0; k < 4; k++) begin
      r[FV_MDR_PD_LSB+k*FV_MDR_PD_W+:FV_MDR_PD_W]    = FV_MDR_PD_W'(pd[k]);
      r[FV_MDR_SPT_LSB+k*FV_MDR_SPT_W+:FV_MDR_SPT_W] = FV_MDR_SPT_W'(spt[k]);
    end
    for (int e = 0; e < 8; e++) begin
      r[FV_MDR_REF_LSB+e*FV_MDR_REF_W+:FV_MDR_REF_W] = FV_MDR_REF_W'(ref_idx[e]);
      r[FV_MDR_MV_LSB+e*FV_MDR_MV_W+:FV_MDR_MV_W]    = mv2(e);
      r[FV_MDR_MVD_LSB+e*FV_MDR_MVD_W+:FV_MDR_MVD_W] = mvd2(e);
    end
    r[FV_MDR_I16M_LSB+:FV_MDR_I16M_W] = FV_MDR_I16M_W'(i16m);
    for (int b = 0; b < 16; b++) begin
      r[FV_MDR_I4C_LSB+b*FV_MDR_I4C_W+:FV_MDR_I4C_W] = FV_MDR_I4C_W'(i4c[b]);
    end
    r[FV_MDR_CIM_LSB+:FV_MDR_CIM_W] = FV_MDR_CIM_W'(cim);
    return r;
  endfunction

  // Raster index of byte k of word w of the FV_SRCW layout
  static function int srcw_index(int w, int k);
    if (w < FV_SRCW_CB0) return 16 * w + k;
    if (w < FV_SRCW_CR0) return 256 + 8 * (2 * (w - FV_SRCW_CB0) + k / 8) + k % 8;
    return 320 + 8 * (2 * (w - FV_SRCW_CR0) + k / 8) + k % 8;
  endfunction

  function logic [FV_BUF_W-1:0] srcw_word(int w, bit of_pred);
    logic [FV_BUF_W-1:0] d;
    for (int k = 0; k < 16; k++)
    d[8*k+:8] = 8'(of_pred ? pred[srcw_index(w, k)] : src[srcw_index(w, k)]);
    return d;
  endfunction

  // Expected results from the reference model
  function void compute();
    tqut_mb_clear();
    for (int i = 0; i < 384; i++) begin
      tqut_mb_src(i, src[i]);
      tqut_mb_pred(i, pred[i]);
    end
    tqut_mb_set(TQF_MBK, 0, mbk);
    tqut_mb_set(TQF_PT, 0, pt);
    tqut_mb_set(TQF_FT, 0, ft);
    tqut_mb_set(TQF_QP, 0, qp);
    tqut_mb_set(TQF_CQPO, 0, cqpo);
    tqut_mb_set(TQF_I16M, 0, i16m);
    tqut_mb_set(TQF_CIM, 0, cim);
    tqut_mb_set(TQF_CARRIER, 0, int'(cand));
    for (int k = 0; k < 4; k++) tqut_mb_set(TQF_PD, k, pd[k]);
    for (int b = 0; b < 16; b++) tqut_mb_set(TQF_I4C, b, i4c[b]);
    for (int e = 0; e < 8; e++) begin
      tqut_mb_set(TQF_MVDX, e, mvdx[e]);
      tqut_mb_set(TQF_MVDY, e, mvdy[e]);
    end
    if (tqut_mb_run() != 0) fv_ut_report::fail($sformatf("model refused MB %0d", seq));
    mbk_out = tqut_mb_get(TQF_MBK_OUT, 0);
    pt_out  = tqut_mb_get(TQF_PT_OUT, 0);
    cbp     = tqut_mb_get(TQF_CBP, 0);
    bound   = tqut_mb_get(TQF_BOUND, 0);
    pcm     = tqut_mb_get(TQF_PCM, 0) != 0;
    for (int b = 0; b < 27; b++) begin
      nnz[b] = tqut_mb_get(TQF_NNZ, b);
      for (int i = 0; i < 16; i++) lvl[b][i] = tqut_mb_lvl(b, i);
    end
    for (int i = 0; i < 384; i++) rec[i] = tqut_mb_rec(i);
  endfunction
endclass
