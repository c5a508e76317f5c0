// fv_vlc_mbx: one MB of the CAVLC coder's input: the reconstruction stage's MB (fv_tq_mb_txn,
// with the model's levels, counts, kind and cbp), the neighbor counts NA and NB that nbr gave,
// the FV_TVH header and FV_TVB words tq sends, and the model's macroblock_layer bits in the
// row-staging form (no pcm_alignment_zero_bit, the carrier's mb_qp_delta left out) with the
// two insertion points.
class fv_vlc_mbx;
  fv_tq_mb_txn t;
  int          na                                                             [8];
  int          nb                                                             [8];
  bit          carrier;  // the row's actual carrier
  bit          coded;  // has a macroblock_layer (not a skipped MB)
  bit          bits                                                           [$];
  int          qpd_pos;  // offset of the left-out mb_qp_delta, -1 without
  int          pcm_pos;  // offset after the I_PCM mb_type, -1 for other kinds
  int          w;  // frame width in MBs
  int          h;  // frame height in MBs

  // Neighbor counts as nbr gives them (zero where unavailable), then the model's bits
  function new(fv_tq_mb_txn t, int w, int h);
    int n;
    this.t  = t;
    this.w  = w;
    this.h  = h;
    carrier = t.cand && !t.pcm;
    coded   = t.mbk_out != int'(FV_MBK_P_SKIP) && t.mbk_out != int'(FV_MBK_B_SKIP);
    for (int i = 0; i < 8; i++) begin
      na[i] = t.avl[FV_AVL_A] ? ($urandom_range(0, 3) == 0 ? 16 : $urandom_range(0, 16)) : 0;
      nb[i] = t.avl[FV_AVL_B] ? ($urandom_range(0, 3) == 0 ? 16 : $urandom_range(0, 16)) : 0;
      tqut_mb_nbr(i, na[i], nb[i]);
    end
    n = tqut_mb_code(t.ft, int'(t.avl[FV_AVL_A]), int'(t.avl[FV_AVL_B]), int'(carrier));
    if (n < 0) fv_ut_report::fail($sformatf("model cannot code MB %0d", t.seq));
    if (coded && n == 0) fv_ut_report::fail($sformatf("model codes MB %0d with no bits", t.seq));
    for (int i = 0; i < n; i++) bits.push_back(tqut_mb_code_bit(i) != 0);
    qpd_pos = tqut_mb_code_info(0);
    pcm_pos = tqut_mb_code_info(1);
  endfunction

  function logic [FV_TVH_W-1:0] tvh();
    logic [FV_TVH_W-1:0] h = '0;
    h[FV_TVH_MBH_LSB+:FV_TVH_MBH_W] = t.mbh(carrier);
    h[FV_TVH_MBK_LSB+:FV_TVH_MBK_W] = FV_TVH_MBK_W'(t.mbk_out);
    h[FV_TVH_PT_LSB+:FV_TVH_PT_W]   = FV_TVH_PT_W'(t.pt_out);
    for (int k = 0; k < 4; k++) begin
      h[FV_TVH_PD_LSB+k*FV_TVH_PD_W+:FV_TVH_PD_W]    = FV_TVH_PD_W'(t.pd[k]);
      h[FV_TVH_SPT_LSB+k*FV_TVH_SPT_W+:FV_TVH_SPT_W] = FV_TVH_SPT_W'(t.spt[k]);
    end
    for (int e = 0; e < 8; e++) begin
      h[FV_TVH_REF_LSB+e*FV_TVH_REF_W+:FV_TVH_REF_W] = FV_TVH_REF_W'(t.ref_idx[e]);
      h[FV_TVH_MVD_LSB+e*FV_TVH_MVD_W+:FV_TVH_MVD_W] = t.mvd2(e);
    end
    h[FV_TVH_I16M_LSB+:FV_TVH_I16M_W] = FV_TVH_I16M_W'(t.i16m);
    for (int b = 0; b < 16; b++) begin
      h[FV_TVH_I4C_LSB+b*FV_TVH_I4C_W+:FV_TVH_I4C_W] = FV_TVH_I4C_W'(t.i4c[b]);
    end
    h[FV_TVH_CIM_LSB+:FV_TVH_CIM_W] = FV_TVH_CIM_W'(t.cim);
    h[FV_TVH_CBP_LSB+:FV_TVH_CBP_W] = FV_TVH_CBP_W'(t.pcm ? 0 : t.cbp);
    for (int b = 0; b < FV_NCBLK; b++) begin
      h[FV_TVH_NNZ_LSB+b*FV_TVH_NNZ_W+:FV_TVH_NNZ_W] = FV_TVH_NNZ_W'(t.pcm ? 16 : t.nnz[b]);
    end
    for (int i = 0; i < 8; i++) begin
      h[FV_TVH_NA_LSB+i*FV_TVH_NA_W+:FV_TVH_NA_W] = FV_TVH_NA_W'(na[i]);
      h[FV_TVH_NB_LSB+i*FV_TVH_NB_W+:FV_TVH_NB_W] = FV_TVH_NB_W'(nb[i]);
    end
    return h;
  endfunction

  // Words of the buffer: all 54 coefficient words, or, with only_coded, those of the blocks
  // with nonzero levels; the 24 source words for I_PCM
  function void words(bit only_coded, ref int q[$]);
    q.delete();
    if (t.pcm) begin
      for (int w = 0; w < FV_SRCW_N; w++) q.push_back(FV_TVB_PCM0 + w);
      return;
    end
    for (int b = 0; b < FV_NCBLK; b++) begin
      if (only_coded && t.nnz[b] == 0) continue;
      q.push_back(FV_TVB_COEF0 + 2 * b);
      q.push_back(FV_TVB_COEF0 + 2 * b + 1);
    end
  endfunction

  function logic [FV_BUF_W-1:0] word(int a);
    logic [FV_BUF_W-1:0] d = '0;
    if (t.pcm) return t.srcw_word(a - FV_TVB_PCM0, 1'b0);
    for (int i = 0; i < 8; i++) begin
      d[16*i+:16] = 16'(t.lvl[(a-FV_TVB_COEF0)/2][8*((a-FV_TVB_COEF0)%2)+i]);
    end
    return d;
  endfunction
endclass
