// fv_nbr_ut_exp: expected neighbor data of the context and total_coeff responses, written from
// doc/interfaces.rst (neighbor context interface) and doc/nbr.rst (responses) over the
// testbench's own record of every MB's write-backs: I4A = Intra4x4 modes of blocks 5, 7, 13, 15
// of A, I4B = blocks 10, 11, 14, 15 of B (2 for a neighbor coded as I_PCM); TOP, TCB, TCR the
// bottom rows of B; TRT the first four samples of C's bottom row; LFT, LCB, LCR the right
// columns of A; TLY, TLCB, TLCR the bottom-right samples of D; NA the total_coeff of A's
// right-column blocks (luma 5, 7, 13, 15, Cb 1, 3, Cr 1, 3), NB of B's bottom-row blocks (luma
// 10, 11, 14, 15, Cb 2, 3, Cr 2, 3). Fields of unavailable neighbors (MBH AVL) are zero.
class fv_nbr_ut_exp;
  static function fv_nbr_ut_mb nbr(fv_nbr_ut_mb m, int which);
    fv_nbr_ut_frame f;
    f = m.frm;
    if (!m.avl[which]) return null;
    case (which)
      FV_AVL_A: return f.at(m.mbx - 1, m.mby);
      FV_AVL_B: return f.at(m.mbx, m.mby - 1);
      FV_AVL_C: return f.at(m.mbx + 1, m.mby - 1);
      default:  return f.at(m.mbx - 1, m.mby - 1);
    endcase
  endfunction

  // The neighbor-data fields of FV_NCR (every field but FIN, SKMV, DREF and DMV)
  static function logic [FV_NCR_W-1:0] cr_data(fv_nbr_ut_mb m);
    logic        [FV_NCR_W-1:0] r;
    fv_nbr_ut_mb                a;
    fv_nbr_ut_mb                b;
    fv_nbr_ut_mb                c;
    fv_nbr_ut_mb                d;
    int                         blk_a[4] = '{5, 7, 13, 15};
    int                         blk_b[4] = '{10, 11, 14, 15};
    r = '0;
    a = nbr(m, FV_AVL_A);
    b = nbr(m, FV_AVL_B);
    c = nbr(m, FV_AVL_C);
    d = nbr(m, FV_AVL_D);
    for (int i = 0; i < 4; i++) begin
      if (a != null)
        r[FV_NCR_I4A_LSB+i*FV_NCR_I4A_W+:FV_NCR_I4A_W] = a.pcm ? FV_I4_DC : 4'(a.i4m[blk_a[i]]);
      if (b != null)
        r[FV_NCR_I4B_LSB+i*FV_NCR_I4B_W+:FV_NCR_I4B_W] = b.pcm ? FV_I4_DC : 4'(b.i4m[blk_b[i]]);
      if (c != null) r[FV_NCR_TRT_LSB+i*8+:8] = c.eby[i];
    end
    for (int i = 0; i < 16; i++) begin
      if (b != null) r[FV_NCR_TOP_LSB+i*8+:8] = b.eby[i];
      if (a != null) r[FV_NCR_LFT_LSB+i*8+:8] = a.ery[i];
    end
    for (int i = 0; i < 8; i++) begin
      if (b != null) r[FV_NCR_TCB_LSB+i*8+:8] = b.ebcb[i];
      if (b != null) r[FV_NCR_TCR_LSB+i*8+:8] = b.ebcr[i];
      if (a != null) r[FV_NCR_LCB_LSB+i*8+:8] = a.ercb[i];
      if (a != null) r[FV_NCR_LCR_LSB+i*8+:8] = a.ercr[i];
    end
    if (d != null) begin
      r[FV_NCR_TLY_LSB+:8]  = d.eby[15];
      r[FV_NCR_TLCB_LSB+:8] = d.ebcb[7];
      r[FV_NCR_TLCR_LSB+:8] = d.ebcr[7];
    end
    return r;
  endfunction

  // Mask of the neighbor-data fields of FV_NCR
  static function logic [FV_NCR_W-1:0] cr_data_mask();
    logic [FV_NCR_W-1:0] k;
    k                                               = '1;
    k[FV_NCR_FIN_LSB]                               = 1'b0;
    k[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W]               = '0;
    k[FV_NCR_DREF_LSB+:FV_NCR_DREF_N*FV_NCR_DREF_W] = '0;
    k[FV_NCR_DMV_LSB+:FV_NCR_DMV_N*FV_NCR_DMV_W]    = '0;
    return k;
  endfunction

  static function logic [FV_NNR_W-1:0] nr_data(fv_nbr_ut_mb m);
    logic        [FV_NNR_W-1:0] r;
    fv_nbr_ut_mb                a;
    fv_nbr_ut_mb                b;
    int                         blk_a[8] = '{5, 7, 13, 15, 17, 19, 21, 23};
    int                         blk_b[8] = '{10, 11, 14, 15, 18, 19, 22, 23};
    r = '0;
    a = nbr(m, FV_AVL_A);
    b = nbr(m, FV_AVL_B);
    for (int i = 0; i < 8; i++) begin
      if (a != null) r[FV_NNR_NA_LSB+i*FV_NNR_NA_W+:FV_NNR_NA_W] = 5'(a.nnz[blk_a[i]]);
      if (b != null) r[FV_NNR_NB_LSB+i*FV_NNR_NB_W+:FV_NNR_NB_W] = 5'(b.nnz[blk_b[i]]);
    end
    return r;
  endfunction

  // Names of the neighbor-data fields for a mismatch report
  static function string cr_field(int bitpos);
    if (bitpos >= FV_NCR_TLCR_LSB) return "TLCR";
    if (bitpos >= FV_NCR_TLCB_LSB) return "TLCB";
    if (bitpos >= FV_NCR_LCR_LSB) return "LCR";
    if (bitpos >= FV_NCR_LCB_LSB) return "LCB";
    if (bitpos >= FV_NCR_TCR_LSB) return "TCR";
    if (bitpos >= FV_NCR_TCB_LSB) return "TCB";
    if (bitpos >= FV_NCR_LFT_LSB) return "LFT";
    if (bitpos >= FV_NCR_TLY_LSB) return "TLY";
    if (bitpos >= FV_NCR_TRT_LSB) return "TRT";
    if (bitpos >= FV_NCR_TOP_LSB) return "TOP";
    if (bitpos >= FV_NCR_I4B_LSB) return "I4B";
    if (bitpos >= FV_NCR_I4A_LSB) return "I4A";
    return "?";
  endfunction
endclass
