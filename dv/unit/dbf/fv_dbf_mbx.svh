// fv_dbf_mbx: one MB of the deblocking filter's input: its MB header fields (position, flags,
// QP_Y), final kind, motion per quadrant and list (element 2q + l: ref_idx 0 or unused, MV),
// the non-zero flags of its luma 4x4 blocks (luma4x4BlkIdx order) and its unfiltered
// reconstruction (luma 16 x 16, Cb and Cr 8 x 8); the FV_TDH header and the FV_TDB words that
// tq sends (doc/interfaces.rst, reconstruction to deblocking).
class fv_dbf_mbx;
  int                tag;
  int                ch;
  int                ft;
  int                mbx;
  int                mby;
  int                pos;
  int                grow;
  bit [         3:0] avl;
  bit [FV_MBF_N-1:0] flg;
  int                qp;
  int                mbk;
  int                ref_idx[ 8];  // 0, or -1 for an unused list
  int                mvx    [ 8];
  int                mvy    [ 8];
  bit                nz     [16];  // luma4x4BlkIdx order
  int                y      [16]                                 [16];  // [row][column]
  int                cb     [ 8]                                 [ 8];
  int                cr     [ 8]                                 [ 8];

  function bit is_intra();
    return mbk < int'(FV_MBK_P_SKIP);
  endfunction

  function bit is_pcm();
    return mbk == int'(FV_MBK_IPCM);
  endfunction

  // Raster 4x4 block (x4, y4) of luma4x4BlkIdx b (the standard's inverse block scan)
  static function int blk_x4(int b);
    return 2 * ((b / 4) % 2) + (b % 4) % 2;
  endfunction

  static function int blk_y4(int b);
    return 2 * ((b / 4) / 2) + (b % 4) / 2;
  endfunction

  function logic [FV_MBH_W-1:0] mbh();
    logic [FV_MBH_W-1:0] h = '0;
    h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]   = FV_MBH_TAG_W'(tag);
    h[FV_MBH_CH_LSB+:FV_MBH_CH_W]     = FV_MBH_CH_W'(ch);
    h[FV_MBH_FT_LSB+:FV_MBH_FT_W]     = FV_MBH_FT_W'(ft);
    h[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]   = FV_MBH_MBX_W'(mbx);
    h[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]   = FV_MBH_MBY_W'(mby);
    h[FV_MBH_POS_LSB+:FV_MBH_POS_W]   = FV_MBH_POS_W'(pos);
    h[FV_MBH_DEPV_LSB+:FV_MBH_DEPV_W] = FV_MBH_DEPV_W'(avl[FV_AVL_A] || avl[FV_AVL_B]);
    h[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(grow);
    h[FV_MBH_AVL_LSB+:FV_MBH_AVL_W]   = FV_MBH_AVL_W'(avl);
    h[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = flg;
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'(qp);
    h[FV_MBH_STG_LSB+:FV_MBH_STG_W]   = FV_MBH_STG_W'(mby % 16);
    return h;
  endfunction

  function logic [FV_TDH_W-1:0] tdh();
    logic [FV_TDH_W-1:0] h = '0;
    h[FV_TDH_MBH_LSB+:FV_TDH_MBH_W] = mbh();
    h[FV_TDH_MBK_LSB+:FV_TDH_MBK_W] = FV_TDH_MBK_W'(mbk);
    for (int e = 0; e < 8; e++) begin
      h[FV_TDH_REF_LSB+e*FV_TDH_REF_W+:FV_TDH_REF_W] =
          ref_idx[e] < 0 ? FV_REFIDX_NONE : FV_TDH_REF_W'(ref_idx[e]);
      h[FV_TDH_MV_LSB+e*FV_TDH_MV_W+:FV_TDH_MV_W] = {FV_MV_W'(mvy[e]), FV_MV_W'(mvx[e])};
    end
    for (int b = 0; b < 16; b++) h[FV_TDH_NZ_LSB+b] = nz[b];
    return h;
  endfunction

  // Word a of the FV_TDB map: luma row a, or CbCr row a - 16 (Cb at even bytes)
  function logic [FV_BUF_W-1:0] word(int a);
    logic [FV_BUF_W-1:0] d = '0;
    for (int i = 0; i < 16; i++) begin
      if (a < 16) d[8*i+:8] = 8'(y[a][i]);
      else d[8*i+:8] = 8'(i % 2 == 0 ? cb[a-16][i/2] : cr[a-16][i/2]);
    end
    return d;
  endfunction
endclass
