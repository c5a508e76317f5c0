// fv_tq_mb_sb: scoreboard of the reconstruction stage. Every MB handed over by md is
// expected, in order, at the vlc handoff (FV_TVH header and the FV_TVB levels of its coded
// blocks, or the I_PCM samples), at the dbf handoff (FV_TDH header and the FV_TDB
// reconstruction) and on the coding-final write-back (FV_NWC), with the model's values; the
// header's NA and NB must be nbr's response to the MB's query. The output MB header equals
// md's with FV_MBF_QPD set for the row's actual carrier only.
// +tq_corrupt_mb=<seq> changes one expected sample and one expected level of that MB on
// purpose (the test must then fail), which shows that the comparisons can fail.
class fv_tq_mb_sb;

  fv_tq_mb_txn vlc_q[$];
  fv_tq_mb_txn dbf_q[$];
  fv_tq_mb_txn wc_q[$];
  int nr_na[int][8];
  int nr_nb[int][8];
  int corrupt_mb = -1;
  int n_vlc;
  int n_dbf;
  int n_wc;
  int n_pcm;
  int n_carrier;
  int n_kind[8];
  int flushed;
  bit qp_seen[52];
  int n_near_under;  // bound within 200 bits below the I_PCM threshold (kept)
  int n_near_over;  // bound within 200 bits above it (I_PCM)

  function new();
    void'($value$plusargs("tq_corrupt_mb=%d", corrupt_mb));
  endfunction

  function void handed(fv_tq_mb_txn t);
    if (t.seq == corrupt_mb) begin
      int i = $urandom_range(0, 383);
      t.rec[i] ^= 1;
      t.lvl[0][0] += 1;
    end
    vlc_q.push_back(t);
    dbf_q.push_back(t);
    wc_q.push_back(t);
  endfunction

  function void nbr_response(logic [FV_MBH_W-1:0] h, int na[8], int nb[8]);
    int key = int'(h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]) * 65536 + int'(h[FV_MBH_POS_LSB+:FV_MBH_POS_W]);
    for (int i = 0; i < 8; i++) begin
      nr_na[key][i] = na[i];
      nr_nb[key][i] = nb[i];
    end
  endfunction

  local function string id(fv_tq_mb_txn t);
    return $sformatf(
      {
        "MB %0d (tag %0d POS %0d, kind %0d ft %0d QP %0d cqpo %0d, ",
        "final %0d pcm %0d cbp %0d bound %0d)"
      },
      t.seq,
      t.tag,
      t.pos,
      t.mbk,
      t.ft,
      t.qp,
      t.cqpo,
      t.mbk_out,
      t.pcm,
      t.cbp,
      t.bound
    );
  endfunction

  local function void cmp(string what, fv_tq_mb_txn t, logic [63:0] got, logic [63:0] exp);
    if (got !== exp)
      fv_ut_report::error($sformatf("%s: %s = %0h, expected %0h", id(t), what, got, exp));
  endfunction

  local function logic [FV_MBH_W-1:0] exp_mbh(fv_tq_mb_txn t);
    return t.mbh(t.cand && !t.pcm);
  endfunction

  local function bit inter_out(fv_tq_mb_txn t);
    return t.mbk_out >= int'(FV_MBK_P_SKIP);
  endfunction

  function void check_vlc(logic [FV_TVH_W-1:0] h, logic [FV_BUF_W-1:0] ram[64]);
    fv_tq_mb_txn t;
    int          key;
    int          cc;
    bit          coded;
    if (vlc_q.size() == 0) begin
      fv_ut_report::error("tq_vlc: header without an MB in flight");
      return;
    end
    t = vlc_q.pop_front();
    n_vlc++;
    n_kind[t.mbk_out]++;
    qp_seen[t.qp] = 1;
    if (t.pcm) n_pcm++;
    if (t.bound > 3000 && t.bound <= 3200) n_near_under++;
    if (t.bound > 3200 && t.bound <= 3400) n_near_over++;
    if (t.cand && !t.pcm) n_carrier++;
    if (h[FV_TVH_MBH_LSB+:FV_TVH_MBH_W] !== exp_mbh(t)) begin
      fv_ut_report::error(
        $sformatf("%s: TVH MBH %h, expected %h", id(t), h[FV_TVH_MBH_LSB+:FV_TVH_MBH_W], exp_mbh(t)
        ));
    end
    cmp("TVH MBK", t, 64'(h[FV_TVH_MBK_LSB+:FV_TVH_MBK_W]), 64'(t.mbk_out));
    if (inter_out(t)) begin
      for (int e = 0; e < 8; e++) begin
        cmp($sformatf("TVH REF[%0d]", e), t, 64'(h[FV_TVH_REF_LSB+e*FV_TVH_REF_W+:FV_TVH_REF_W]),
            64'(2'(unsigned'(t.ref_idx[e]))));
      end
      if (t.mbk_out == int'(FV_MBK_P_INTER) || t.mbk_out == int'(FV_MBK_B_INTER)) begin
        cmp("TVH PT", t, 64'(h[FV_TVH_PT_LSB+:FV_TVH_PT_W]), 64'(t.pt_out));
        for (int e = 0; e < 8; e++) begin
          cmp($sformatf("TVH MVD[%0d]", e), t, 64'(h[FV_TVH_MVD_LSB+e*FV_TVH_MVD_W+:FV_TVH_MVD_W]),
              64'(t.mvd2(e)));
        end
      end
      if (t.mbk_out == int'(FV_MBK_B_INTER)) begin
        for (int k = 0; k < 4; k++) begin
          cmp($sformatf("TVH PD[%0d]", k), t, 64'(h[FV_TVH_PD_LSB+k*FV_TVH_PD_W+:FV_TVH_PD_W]),
              64'(t.pd[k]));
        end
      end
    end
    if (t.mbk_out == int'(FV_MBK_I16))
      cmp("TVH I16M", t, 64'(h[FV_TVH_I16M_LSB+:FV_TVH_I16M_W]), 64'(t.i16m));
    if (t.mbk_out == int'(FV_MBK_I4)) begin
      for (int b = 0; b < 16; b++) begin
        cmp($sformatf("TVH I4C[%0d]", b), t, 64'(h[FV_TVH_I4C_LSB+b*FV_TVH_I4C_W+:FV_TVH_I4C_W]),
            64'(t.i4c[b]));
      end
    end
    if (t.mbk_out == int'(FV_MBK_I16) || t.mbk_out == int'(FV_MBK_I4)) begin
      cmp("TVH CIM", t, 64'(h[FV_TVH_CIM_LSB+:FV_TVH_CIM_W]), 64'(t.cim));
    end
    key = t.tag * 65536 + t.pos;
    if (!nr_na.exists(key)) begin
      fv_ut_report::error($sformatf("%s: header sent without a neighbor total_coeff query", id(t)));
    end else begin
      for (int i = 0; i < 8; i++) begin
        cmp($sformatf("TVH NA[%0d]", i), t, 64'(h[FV_TVH_NA_LSB+i*FV_TVH_NA_W+:FV_TVH_NA_W]),
            64'(nr_na[key][i]));
        cmp($sformatf("TVH NB[%0d]", i), t, 64'(h[FV_TVH_NB_LSB+i*FV_TVH_NB_W+:FV_TVH_NB_W]),
            64'(nr_nb[key][i]));
      end
      nr_na.delete(key);
      nr_nb.delete(key);
    end
    if (t.pcm) begin
      for (int w = 0; w < FV_SRCW_N; w++) begin
        logic [FV_BUF_W-1:0] e = t.srcw_word(w, 0);
        cmp($sformatf("TVB I_PCM word %0d low", w), t, ram[FV_TVB_PCM0+w][63:0], e[63:0]);
        cmp($sformatf("TVB I_PCM word %0d high", w), t, ram[FV_TVB_PCM0+w][127:64], e[127:64]);
      end
      return;
    end
    cmp("TVH CBP", t, 64'(h[FV_TVH_CBP_LSB+:FV_TVH_CBP_W]), 64'(t.cbp));
    cc = (t.cbp >> 4) & 3;
    for (int b = 0; b < FV_NCBLK; b++) begin
      cmp($sformatf("TVH NNZ[%0d]", b), t, 64'(h[FV_TVH_NNZ_LSB+b*FV_TVH_NNZ_W+:FV_TVH_NNZ_W]),
          64'(t.nnz[b]));
      // Levels of the blocks the syntax codes
      if (b < 16) coded = ((t.cbp >> (b / 4)) & 1) != 0;
      else if (b == FV_CBLK_YDC) coded = t.mbk_out == int'(FV_MBK_I16);
      else if (b <= FV_CBLK_CRDC) coded = cc >= 1;
      else coded = cc == 2;
      if (!coded) continue;
      for (int i = 0; i < (b == FV_CBLK_CBDC || b == FV_CBLK_CRDC ? 4 : 16); i++) begin
        cmp($sformatf("TVB block %0d level %0d", b, i), t, 64'($signed(
            ram[FV_TVB_COEF0+2*b+i/8][16*(i%8)+:16])), 64'(t.lvl[b][i]));
      end
    end
  endfunction

  function void check_dbf(logic [FV_TDH_W-1:0] h, logic [FV_BUF_W-1:0] ram[64]);
    fv_tq_mb_txn t;
    if (dbf_q.size() == 0) begin
      fv_ut_report::error("tq_dbf: header without an MB in flight");
      return;
    end
    t = dbf_q.pop_front();
    n_dbf++;
    if (h[FV_TDH_MBH_LSB+:FV_TDH_MBH_W] !== exp_mbh(t)) begin
      fv_ut_report::error(
        $sformatf("%s: TDH MBH %h, expected %h", id(t), h[FV_TDH_MBH_LSB+:FV_TDH_MBH_W], exp_mbh(t)
        ));
    end
    cmp("TDH MBK", t, 64'(h[FV_TDH_MBK_LSB+:FV_TDH_MBK_W]), 64'(t.mbk_out));
    // REF and MV are md's (an I_PCM MB is intra for the boundary strength: not compared)
    for (int e = 0; e < 8 && !t.pcm; e++) begin
      cmp($sformatf("TDH REF[%0d]", e), t, 64'(h[FV_TDH_REF_LSB+e*FV_TDH_REF_W+:FV_TDH_REF_W]),
          64'(2'(unsigned'(t.ref_idx[e]))));
      cmp($sformatf("TDH MV[%0d]", e), t, 64'(h[FV_TDH_MV_LSB+e*FV_TDH_MV_W+:FV_TDH_MV_W]),
          64'(t.mv2(e)));
    end
    if (inter_out(t)) begin
      for (int b = 0; b < 16; b++) begin
        cmp($sformatf("TDH NZ[%0d]", b), t, 64'(h[FV_TDH_NZ_LSB+b]), 64'(t.nnz[b] != 0));
      end
    end
    for (int j = 0; j < 16; j++) begin
      for (int k = 0; k < 16; k++) begin
        cmp($sformatf("TDB luma (%0d, %0d)", k, j), t, 64'(ram[FV_TDB_Y0+j][8*k+:8]),
            64'(t.rec[16*j+k]));
      end
    end
    for (int j = 0; j < 8; j++) begin
      for (int k = 0; k < 8; k++) begin
        cmp($sformatf("TDB Cb (%0d, %0d)", k, j), t, 64'(ram[FV_TDB_C0+j][16*k+:8]),
            64'(t.rec[256+8*j+k]));
        cmp($sformatf("TDB Cr (%0d, %0d)", k, j), t, 64'(ram[FV_TDB_C0+j][16*k+8+:8]),
            64'(t.rec[320+8*j+k]));
      end
    end
  endfunction

  function void check_wc(logic [FV_NWC_W-1:0] d);
    fv_tq_mb_txn t;
    int          nz;
    if (wc_q.size() == 0) begin
      fv_ut_report::error("tq_nbr_wc: write-back without an MB in flight");
      return;
    end
    t = wc_q.pop_front();
    n_wc++;
    if (d[FV_NWC_MBH_LSB+:FV_NWC_MBH_W] !== exp_mbh(t)) begin
      fv_ut_report::error(
        $sformatf("%s: NWC MBH %h, expected %h", id(t), d[FV_NWC_MBH_LSB+:FV_NWC_MBH_W], exp_mbh(t)
        ));
    end
    cmp("NWC PCM", t, 64'(d[FV_NWC_PCM_LSB]), 64'(t.pcm));
    for (int b = 0; b < 24; b++) begin
      nz = t.pcm ? 16 : t.nnz[b < 16 ? b : b + 3];
      cmp($sformatf("NWC NNZ[%0d]", b), t, 64'(d[FV_NWC_NNZ_LSB+b*FV_NWC_NNZ_W+:FV_NWC_NNZ_W]),
          64'(nz));
    end
    for (int i = 0; i < 16; i++) begin
      cmp($sformatf("NWC EBY[%0d]", i), t, 64'(d[FV_NWC_EBY_LSB+8*i+:8]), 64'(t.rec[240+i]));
      cmp($sformatf("NWC ERY[%0d]", i), t, 64'(d[FV_NWC_ERY_LSB+8*i+:8]), 64'(t.rec[16*i+15]));
    end
    for (int i = 0; i < 8; i++) begin
      cmp($sformatf("NWC EBCB[%0d]", i), t, 64'(d[FV_NWC_EBCB_LSB+8*i+:8]), 64'(t.rec[256+56+i]));
      cmp($sformatf("NWC EBCR[%0d]", i), t, 64'(d[FV_NWC_EBCR_LSB+8*i+:8]), 64'(t.rec[320+56+i]));
      cmp($sformatf("NWC ERCB[%0d]", i), t, 64'(d[FV_NWC_ERCB_LSB+8*i+:8]), 64'(t.rec[256+8*i+7]));
      cmp($sformatf("NWC ERCR[%0d]", i), t, 64'(d[FV_NWC_ERCR_LSB+8*i+:8]), 64'(t.rec[320+8*i+7]));
    end
  endfunction

  function void flush();
    flushed += vlc_q.size();
    vlc_q.delete();
    dbf_q.delete();
    wc_q.delete();
    nr_na.delete();
    nr_nb.delete();
  endfunction

  function bit empty();
    return vlc_q.size() == 0 && dbf_q.size() == 0 && wc_q.size() == 0;
  endfunction
endclass
