// fv_nbr_ut_mb: one MB of the neighbor-context testbench: its MB header (doc/interfaces.rst, MB
// command), the ME-final decision that md writes back (kind, partition type, REF and MV per
// quadrant and list, Intra4x4 modes) and the coding-final record that tq writes back (I_PCM
// flag, total_coeff counts, reconstructed edges), the colocated words its B-frame read returned,
// and its progress through the clients. Packs the MB command, the ME-final and the coding-final
// records as fv_if.vh lays them out.
class fv_nbr_ut_mb;
  // MB header
  int tag;
  int ch;
  int ft;
  int mbx;
  int mby;
  int pos;
  bit depv;
  int dep;
  int grow;
  bit [3:0] avl;
  bit [FV_MBF_N-1:0] flg;
  int qp;
  int stg;
  int btop[FV_NLIST];
  int slice;  // slice index of the MB's row
  int idx;  // index in the run's coding order
  int grp;  // group of the frame
  fv_nbr_ut_frame frm;  // the MB's frame
  // ME-final decision (element 2q + l)
  int mbk;
  int pt;
  int mref[8];
  int mvx[8];
  int mvy[8];
  int i4m[16];
  // Coding-final record
  bit pcm;
  int nnz[24];
  byte eby[16];
  byte ery[16];
  byte ebcb[8];
  byte ebcr[8];
  byte ercb[8];
  byte ercr[8];
  // Colocated words returned by the memory for the MB's read (B frames)
  int colw[4];
  bit col_known;
  // Progress
  bit ime_done;
  bit wm_done;
  bit wc_done;
  longint cmd_cyc;  // cycle of the MB command transfer
  longint wc_cyc;  // cycle of the coding-final write-back transfer

  function new();
    for (int e = 0; e < 8; e++) begin
      mref[e] = REF_NONE;
      mvx[e]  = 0;
      mvy[e]  = 0;
    end
    for (int b = 0; b < 16; b++) i4m[b] = int'(FV_I4_DC);
  endfunction

  function bit intra_kind();
    return mbk < int'(FV_MBK_P_SKIP);
  endfunction

  // Inter in the final coded form (doc/nbr.rst, motion report)
  function bit inter_final();
    return !intra_kind() && !pcm;
  endfunction

  function string describe();
    return $sformatf("MB (%0d, %0d) pos %0d tag %0d %s", mbx, mby, pos, tag, ft_name(ft));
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
    h[FV_MBH_DEPV_LSB]                = depv;
    h[FV_MBH_DEP_LSB+:FV_MBH_DEP_W]   = FV_MBH_DEP_W'(dep);
    h[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(grow);
    h[FV_MBH_AVL_LSB+:FV_MBH_AVL_W]   = avl;
    h[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = flg;
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'(qp);
    h[FV_MBH_STG_LSB+:FV_MBH_STG_W]   = FV_MBH_STG_W'(stg);
    for (int l = 0; l < FV_NLIST; l++) begin
      h[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W] = FV_MBH_BTOP_W'(btop[l]);
    end
    return h;
  endfunction

  function logic [FV_NWM_W-1:0] nwm();
    logic [FV_NWM_W-1:0] r;
    r                               = '0;
    r[FV_NWM_MBH_LSB+:FV_NWM_MBH_W] = mbh();
    r[FV_NWM_MBK_LSB+:FV_NWM_MBK_W] = FV_NWM_MBK_W'(mbk);
    for (int e = 0; e < 8; e++) begin
      r[FV_NWM_REF_LSB+e*FV_NWM_REF_W+:FV_NWM_REF_W] = ref_pack(mref[e]);
      r[FV_NWM_MV_LSB+e*FV_NWM_MV_W+:FV_NWM_MV_W]    = mv_pack(mvx[e], mvy[e]);
    end
    for (int b = 0; b < 16; b++) begin
      r[FV_NWM_I4M_LSB+b*FV_NWM_I4M_W+:FV_NWM_I4M_W] = FV_NWM_I4M_W'(i4m[b]);
    end
    return r;
  endfunction

  function logic [FV_NWC_W-1:0] nwc();
    logic [FV_NWC_W-1:0] r;
    r                               = '0;
    r[FV_NWC_MBH_LSB+:FV_NWC_MBH_W] = mbh();
    r[FV_NWC_PCM_LSB]               = pcm;
    for (int b = 0; b < 24; b++) begin
      r[FV_NWC_NNZ_LSB+b*FV_NWC_NNZ_W+:FV_NWC_NNZ_W] = FV_NWC_NNZ_W'(nnz[b]);
    end
    for (int i = 0; i < 16; i++) begin
      r[FV_NWC_EBY_LSB+i*8+:8] = eby[i];
      r[FV_NWC_ERY_LSB+i*8+:8] = ery[i];
    end
    for (int i = 0; i < 8; i++) begin
      r[FV_NWC_EBCB_LSB+i*8+:8] = ebcb[i];
      r[FV_NWC_EBCR_LSB+i*8+:8] = ebcr[i];
      r[FV_NWC_ERCB_LSB+i*8+:8] = ercb[i];
      r[FV_NWC_ERCR_LSB+i*8+:8] = ercr[i];
    end
    return r;
  endfunction
endclass
