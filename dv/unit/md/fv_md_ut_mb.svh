// fv_md_ut_mb: one MB of the mode-decision testbench: its header (doc/interfaces.rst, MB
// command), fme's handoff (FV_FMH, the nine FV_FMR entries, the 24 source words), the context
// response (FV_NCR) and the expected outputs (FV_MDR, FV_NWM, the intra prediction words), all
// taken from the reference model through the glue (mdut_mb, mdut_ctx, mdut_pred) when the MB
// is built. Times of its transfers are kept for the cycle figures.
class fv_md_ut_mb;
  int fid;  // glue frame id
  int idx;  // coding index in the frame
  int tag;
  int ch;
  int ft;
  int g[200];  // glue fields (fv_md_ut_defs_pkg G_*)
  int pred[384];
  logic [FV_NCR_W-1:0] ncr_q;
  // Times
  longint t_fme;  // fme header transfer
  longint t_cq;  // context query transfer
  longint t_hdr;  // md to tq header transfer
  longint t_wm;  // ME-final write-back transfer

  function new(int fid, int idx, int tag, int ch, int ft);
    int r;
    this.fid = fid;
    this.idx = idx;
    this.tag = tag;
    this.ch  = ch;
    this.ft  = ft;
    r        = mdut_mb(fid, idx);
    if (r != 0) fv_ut_report::fail($sformatf("glue: MB %0d of frame %0d: code %0d", idx, fid, r));
    foreach (g[i]) g[i] = mdut_get(i);
    foreach (pred[i]) pred[i] = mdut_pred(i);
    ncr_q = build_ncr();
    t_fme = -1;
    t_cq  = -1;
    t_hdr = -1;
    t_wm  = -1;
  endfunction

  function string name();
    return $sformatf(
      "MB (%0d, %0d) pos %0d of %s frame %0d (tag %0d)",
      g[G_MBX],
      g[G_MBY],
      g[G_POS],
      ft_name(
        ft
      ),
      fid,
      tag
    );
  endfunction

  function int mbk();
    return g[G_MBK];
  endfunction

  function bit intra();
    return g[G_INTRA] != 0;
  endfunction

  function logic [FV_MBH_W-1:0] mbh();
    logic [FV_MBH_W-1:0] h = '0;
    h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]   = FV_MBH_TAG_W'(tag);
    h[FV_MBH_CH_LSB+:FV_MBH_CH_W]     = FV_MBH_CH_W'(ch);
    h[FV_MBH_FT_LSB+:FV_MBH_FT_W]     = FV_MBH_FT_W'(ft);
    h[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]   = FV_MBH_MBX_W'(g[G_MBX]);
    h[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]   = FV_MBH_MBY_W'(g[G_MBY]);
    h[FV_MBH_POS_LSB+:FV_MBH_POS_W]   = FV_MBH_POS_W'(g[G_POS]);
    h[FV_MBH_DEPV_LSB+:FV_MBH_DEPV_W] = FV_MBH_DEPV_W'(g[G_DEPV]);
    h[FV_MBH_DEP_LSB+:FV_MBH_DEP_W]   = FV_MBH_DEP_W'(g[G_DEP]);
    h[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(g[G_GROW]);
    h[FV_MBH_AVL_LSB+:FV_MBH_AVL_W]   = FV_MBH_AVL_W'(g[G_AVL]);
    h[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = FV_MBH_FLG_W'(g[G_FLG]);
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'(g[G_QP]);
    h[FV_MBH_STG_LSB+:FV_MBH_STG_W]   = FV_MBH_STG_W'(g[G_MBY] % 16);
    for (int l = 0; l < FV_NLIST; l++) begin
      h[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W] = FV_MBH_BTOP_W'(g[G_BTOP+l]);
    end
    return h;
  endfunction

  function logic [FV_FMH_W-1:0] fmh();
    logic [FV_FMH_W-1:0] h = '0;
    h[FV_FMH_MBH_LSB+:FV_FMH_MBH_W]   = mbh();
    h[FV_FMH_LUSE_LSB+:FV_FMH_LUSE_W] = FV_FMH_LUSE_W'(g[G_LUSE]);
    for (int k = 0; k < 2; k++) begin
      h[FV_FMH_TYP_LSB+k*FV_FMH_TYP_W+:FV_FMH_TYP_W] = FV_FMH_TYP_W'(g[G_TYP+k]);
    end
    for (int l = 0; l < 2; l++) begin
      h[FV_FMH_PMV_LSB+l*FV_FMH_PMV_W+:FV_FMH_PMV_W] = mv2(g[G_PMVX+l], g[G_PMVY+l]);
    end
    return h;
  endfunction

  // FV_FMR entry pidx
  function logic [FV_FMR_W-1:0] fmr(int p);
    logic [FV_FMR_W-1:0] e = '0;
    e[FV_FMR_VLD_LSB]             = g[G_FVLD+p] != 0;
    e[FV_FMR_PD_LSB+:FV_FMR_PD_W] = FV_FMR_PD_W'(g[G_FPD+p]);
    for (int l = 0; l < 2; l++) begin
      e[FV_FMR_MV_LSB+l*FV_FMR_MV_W+:FV_FMR_MV_W] = mv2(g[G_FMVX+2*p+l], g[G_FMVY+2*p+l]);
    end
    e[FV_FMR_COST_LSB+:FV_FMR_COST_W] = FV_FMR_COST_W'(g[G_FCOST+p]);
    return e;
  endfunction

  // Word w of the MB's source in the FV_SRCW layout
  function logic [FV_BUF_W-1:0] src_word(int w);
    logic [FV_BUF_W-1:0] d;
    int                  x0 = 16 * g[G_MBX];
    int                  y0 = 16 * g[G_MBY];
    for (int i = 0; i < 16; i++) begin
      int v;
      if (w < 16) v = mdut_src(fid, 0, x0 + i, y0 + w);
      else if (w < 20) v = mdut_src(fid, 1, x0 / 2 + i % 8, y0 / 2 + 2 * (w - 16) + i / 8);
      else v = mdut_src(fid, 2, x0 / 2 + i % 8, y0 / 2 + 2 * (w - 20) + i / 8);
      d[8*i+:8] = 8'(v);
    end
    return d;
  endfunction

  // Word w (24..47) of the expected intra prediction in the FV_SRCW layout
  function logic [FV_BUF_W-1:0] pred_word(int w);
    logic [FV_BUF_W-1:0] d;
    int                  k = w - FV_MDB_PRED0;
    for (int i = 0; i < 16; i++) begin
      int v;
      if (k < 16) v = pred[16*k+i];
      else if (k < 20) v = pred[256+8*(2*(k-16)+i/8)+i%8];
      else v = pred[320+8*(2*(k-20)+i/8)+i%8];
      d[8*i+:8] = 8'(v);
    end
    return d;
  endfunction

  function logic [FV_NCR_W-1:0] build_ncr();
    logic [FV_NCR_W-1:0] r = '0;
    r[FV_NCR_FIN_LSB]                 = 1'b1;
    r[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W] = mv2(g[G_SKMVX], g[G_SKMVY]);
    for (int l = 0; l < 2; l++) begin
      r[FV_NCR_DREF_LSB+l*FV_NCR_DREF_W+:FV_NCR_DREF_W] = FV_NCR_DREF_W'(g[G_DREF+l]);
    end
    for (int e = 0; e < 8; e++) begin
      r[FV_NCR_DMV_LSB+e*FV_NCR_DMV_W+:FV_NCR_DMV_W] = mv2(g[G_DMVX+e], g[G_DMVY+e]);
    end
    for (int e = 0; e < 4; e++) begin
      r[FV_NCR_I4A_LSB+e*FV_NCR_I4A_W+:FV_NCR_I4A_W] = FV_NCR_I4A_W'(mdut_ctx(fid, idx, C_I4A, e));
      r[FV_NCR_I4B_LSB+e*FV_NCR_I4B_W+:FV_NCR_I4B_W] = FV_NCR_I4B_W'(mdut_ctx(fid, idx, C_I4B, e));
      r[FV_NCR_TRT_LSB+8*e+:8]                       = 8'(mdut_ctx(fid, idx, C_TRT, e));
    end
    for (int e = 0; e < 16; e++) begin
      r[FV_NCR_TOP_LSB+8*e+:8] = 8'(mdut_ctx(fid, idx, C_TOP, e));
      r[FV_NCR_LFT_LSB+8*e+:8] = 8'(mdut_ctx(fid, idx, C_LFT, e));
    end
    for (int e = 0; e < 8; e++) begin
      r[FV_NCR_TCB_LSB+8*e+:8] = 8'(mdut_ctx(fid, idx, C_TCB, e));
      r[FV_NCR_TCR_LSB+8*e+:8] = 8'(mdut_ctx(fid, idx, C_TCR, e));
      r[FV_NCR_LCB_LSB+8*e+:8] = 8'(mdut_ctx(fid, idx, C_LCB, e));
      r[FV_NCR_LCR_LSB+8*e+:8] = 8'(mdut_ctx(fid, idx, C_LCR, e));
    end
    r[FV_NCR_TLY_LSB+:8]  = 8'(mdut_ctx(fid, idx, C_TLY, 0));
    r[FV_NCR_TLCB_LSB+:8] = 8'(mdut_ctx(fid, idx, C_TLCB, 0));
    r[FV_NCR_TLCR_LSB+:8] = 8'(mdut_ctx(fid, idx, C_TLCR, 0));
    return r;
  endfunction

  function logic [FV_NCR_W-1:0] ncr();
    return ncr_q;
  endfunction

  function logic [FV_MDR_W-1:0] mdr();
    logic [FV_MDR_W-1:0] h = '0;
    h[FV_MDR_MBH_LSB+:FV_MDR_MBH_W] = mbh();
    h[FV_MDR_MBK_LSB+:FV_MDR_MBK_W] = FV_MDR_MBK_W'(g[G_MBK]);
    h[FV_MDR_PT_LSB+:FV_MDR_PT_W]   = FV_MDR_PT_W'(g[G_PT]);
    for (int k = 0; k < 4; k++) begin
      h[FV_MDR_PD_LSB+k*FV_MDR_PD_W+:FV_MDR_PD_W]    = FV_MDR_PD_W'(g[G_PD+k]);
      h[FV_MDR_SPT_LSB+k*FV_MDR_SPT_W+:FV_MDR_SPT_W] = FV_MDR_SPT_W'(g[G_SPT+k]);
    end
    for (int e = 0; e < 8; e++) begin
      h[FV_MDR_REF_LSB+e*FV_MDR_REF_W+:FV_MDR_REF_W] = FV_MDR_REF_W'(g[G_REF+e]);
      h[FV_MDR_MV_LSB+e*FV_MDR_MV_W+:FV_MDR_MV_W]    = mv2(g[G_MVX+e], g[G_MVY+e]);
      h[FV_MDR_MVD_LSB+e*FV_MDR_MVD_W+:FV_MDR_MVD_W] = mvd2(g[G_MVDX+e], g[G_MVDY+e]);
    end
    h[FV_MDR_I16M_LSB+:FV_MDR_I16M_W] = FV_MDR_I16M_W'(g[G_I16M]);
    for (int b = 0; b < 16; b++) begin
      h[FV_MDR_I4C_LSB+b*FV_MDR_I4C_W+:FV_MDR_I4C_W] = FV_MDR_I4C_W'(g[G_I4C+b]);
    end
    h[FV_MDR_CIM_LSB+:FV_MDR_CIM_W] = FV_MDR_CIM_W'(g[G_CIM]);
    return h;
  endfunction

  function logic [FV_NWM_W-1:0] nwm();
    logic [FV_NWM_W-1:0] h = '0;
    h[FV_NWM_MBH_LSB+:FV_NWM_MBH_W] = mbh();
    h[FV_NWM_MBK_LSB+:FV_NWM_MBK_W] = FV_NWM_MBK_W'(g[G_MBK]);
    for (int e = 0; e < 8; e++) begin
      h[FV_NWM_REF_LSB+e*FV_NWM_REF_W+:FV_NWM_REF_W] = FV_NWM_REF_W'(g[G_REF+e]);
      h[FV_NWM_MV_LSB+e*FV_NWM_MV_W+:FV_NWM_MV_W]    = mv2(g[G_MVX+e], g[G_MVY+e]);
    end
    for (int b = 0; b < 16; b++) begin
      h[FV_NWM_I4M_LSB+b*FV_NWM_I4M_W+:FV_NWM_I4M_W] = FV_NWM_I4M_W'(g[G_I4M+b]);
    end
    return h;
  endfunction

  // Chroma reads md may send for this MB: (list, CX, CY) of every MV of the skip or direct
  // candidate (doc/md.rst, Chroma reference for the skip test); empty for I MBs
  function void crd_allowed(ref int lst[$], ref int cx[$], ref int cy[$]);
    lst.delete();
    cx.delete();
    cy.delete();
    if (ft == FT_P) begin
      lst.push_back(0);
      cx.push_back(8 * g[G_MBX] + (g[G_SKMVX] >>> 3));
      cy.push_back(8 * g[G_MBY] + (g[G_SKMVY] >>> 3));
    end else if (ft == FT_B) begin
      for (int l = 0; l < 2; l++) begin
        if (g[G_DREF+l] < 0) continue;
        for (int q = 0; q < 4; q++) begin
          lst.push_back(l);
          cx.push_back(8 * g[G_MBX] + (g[G_DMVX+2*q+l] >>> 3));
          cy.push_back(8 * g[G_MBY] + (g[G_DMVY+2*q+l] >>> 3));
        end
      end
    end
  endfunction
endclass
