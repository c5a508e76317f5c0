// fv_md_ut_tq: the reconstruction side of the md to tq handoff (doc/interfaces.rst, Stage
// handoff; Mode decision to reconstruction). It models md's producer state (write half wh,
// free count 2 at reset) and checks every write against it: only to wh, only while the free
// count is at least 1, never while the header is offered, only below word 48. Header ready is
// random. At each header transfer it compares the FV_MDR record field by field with the
// model's decision of the next MB in coding order, and the half: the 24 source words for every
// MB, the 24 intra prediction words (Intra16x16 or Intra4x4 luma, chroma intra) for an intra
// winner and no prediction word for any other MB, each word with the model's. It releases the
// halves in order, a random 0..tq_rel_max cycles after their header (one pulse a cycle).
class fv_md_ut_tq;
  virtual fv_md_if vif;
  fv_md_ut_cfg cfg;
  fv_md_ut_nbr nbr;
  fv_md_ut_mb exp[$];  // MBs whose header is still due, coding order
  fv_md_ut_mb done[$];  // MBs whose header was transferred
  bit wh;
  int free_cnt;
  logic [FV_BUF_W-1:0] buf_q[2][FV_MDB_WORDS];
  bit [FV_MDB_WORDS-1:0] wmask[2];
  longint rel_due[$];
  longint last_rel;
  int n_hdr;
  int n_words;
  int n_bad_words;
  int n_bad_hdr;
  int n_mbk[8];  // MBs by the model's MB kind
  int n_pt[2][4];  // P and B inter MBs by partition type
  int n_b8_direct;  // B_8x8 MBs with a direct quadrant
  bit [8:0] hit_i4;  // Intra4x4 modes chosen
  bit [3:0] hit_i16;  // Intra16x16 modes chosen
  bit [3:0] hit_cim;  // chroma modes chosen
  bit [15:0] hit_lf;  // luma fractions (4 yF + xF) of the final MVs of inter MBs
  int n_skip_pass;  // skip or direct candidates whose skip test passes
  int n_skip_fail;  // and fails

  function new(virtual fv_md_if v, fv_md_ut_cfg c, fv_md_ut_nbr n);
    vif = v;
    cfg = c;
    nbr = n;
    flush();
  endfunction

  function bit busy();
    return exp.size() != 0 || rel_due.size() != 0;
  endfunction

  static function string fld(string name, logic [63:0] d, logic [63:0] e, bit sgn, int w);
    if (d === e) return "";
    if (sgn) return $sformatf(" %s %0d exp %0d;", name, sx(longint'(d), w), sx(longint'(e), w));
    return $sformatf(" %s %0d exp %0d;", name, d, e);
  endfunction

  static function string mdr_diff(logic [FV_MDR_W-1:0] d, logic [FV_MDR_W-1:0] e);
    string s = "";
    if (d[FV_MDR_MBH_LSB+:FV_MDR_MBH_W] !== e[FV_MDR_MBH_LSB+:FV_MDR_MBH_W])
      s = {
        s,
        $sformatf(
          " MBH %h exp %h;", d[FV_MDR_MBH_LSB+:FV_MDR_MBH_W], e[FV_MDR_MBH_LSB+:FV_MDR_MBH_W]
        )
      };
    s = {
      s,
      fld(
        "MBK",
        64'(d[FV_MDR_MBK_LSB+:FV_MDR_MBK_W]),
        64'(e[FV_MDR_MBK_LSB+:FV_MDR_MBK_W]),
        0,
        FV_MDR_MBK_W
      )
    };
    s = {
      s,
      fld(
        "PT", 64'(d[FV_MDR_PT_LSB+:FV_MDR_PT_W]), 64'(e[FV_MDR_PT_LSB+:FV_MDR_PT_W]), 0, FV_MDR_PT_W
      )
    };
    for (int k = 0; k < 4; k++) begin
      s = {
        s,
        fld(
          $sformatf(
            "PD[%0d]", k
          ),
          64'(d[FV_MDR_PD_LSB+k*FV_MDR_PD_W+:FV_MDR_PD_W]),
          64'(e[FV_MDR_PD_LSB+k*FV_MDR_PD_W+:FV_MDR_PD_W]),
          0,
          FV_MDR_PD_W
        )
      };
      s = {
        s,
        fld(
          $sformatf(
            "SPT[%0d]", k
          ),
          64'(d[FV_MDR_SPT_LSB+k*FV_MDR_SPT_W+:FV_MDR_SPT_W]),
          64'(e[FV_MDR_SPT_LSB+k*FV_MDR_SPT_W+:FV_MDR_SPT_W]),
          0,
          FV_MDR_SPT_W
        )
      };
    end
    for (int k = 0; k < 8; k++) begin
      logic [ FV_MV2_W-1:0] dm = d[FV_MDR_MV_LSB+k*FV_MDR_MV_W+:FV_MDR_MV_W];
      logic [ FV_MV2_W-1:0] em = e[FV_MDR_MV_LSB+k*FV_MDR_MV_W+:FV_MDR_MV_W];
      logic [FV_MVD2_W-1:0] dd = d[FV_MDR_MVD_LSB+k*FV_MDR_MVD_W+:FV_MDR_MVD_W];
      logic [FV_MVD2_W-1:0] ed = e[FV_MDR_MVD_LSB+k*FV_MDR_MVD_W+:FV_MDR_MVD_W];
      s = {
        s,
        fld(
          $sformatf(
            "REF[%0d]", k
          ),
          64'(d[FV_MDR_REF_LSB+k*FV_MDR_REF_W+:FV_MDR_REF_W]),
          64'(e[FV_MDR_REF_LSB+k*FV_MDR_REF_W+:FV_MDR_REF_W]),
          1,
          FV_MDR_REF_W
        )
      };
      s = {s, fld($sformatf("MV[%0d].x", k), 64'(dm[0+:FV_MV_W]), 64'(em[0+:FV_MV_W]), 1, FV_MV_W)};
      s = {
        s,
        fld(
          $sformatf(
            "MV[%0d].y", k
          ),
          64'(dm[FV_MV_W+:FV_MV_W]),
          64'(em[FV_MV_W+:FV_MV_W]),
          1,
          FV_MV_W
        )
      };
      s = {
        s, fld($sformatf("MVD[%0d].x", k), 64'(dd[0+:FV_MVD_W]), 64'(ed[0+:FV_MVD_W]), 1, FV_MVD_W)
      };
      s = {
        s,
        fld(
          $sformatf(
            "MVD[%0d].y", k
          ),
          64'(dd[FV_MVD_W+:FV_MVD_W]),
          64'(ed[FV_MVD_W+:FV_MVD_W]),
          1,
          FV_MVD_W
        )
      };
    end
    s = {
      s,
      fld(
        "I16M",
        64'(d[FV_MDR_I16M_LSB+:FV_MDR_I16M_W]),
        64'(e[FV_MDR_I16M_LSB+:FV_MDR_I16M_W]),
        0,
        FV_MDR_I16M_W
      )
    };
    for (int b = 0; b < 16; b++) begin
      s = {
        s,
        fld(
          $sformatf(
            "I4C[%0d]", b
          ),
          64'(d[FV_MDR_I4C_LSB+b*FV_MDR_I4C_W+:FV_MDR_I4C_W]),
          64'(e[FV_MDR_I4C_LSB+b*FV_MDR_I4C_W+:FV_MDR_I4C_W]),
          0,
          FV_MDR_I4C_W
        )
      };
    end
    s = {
      s,
      fld(
        "CIM",
        64'(d[FV_MDR_CIM_LSB+:FV_MDR_CIM_W]),
        64'(e[FV_MDR_CIM_LSB+:FV_MDR_CIM_W]),
        0,
        FV_MDR_CIM_W
      )
    };
    return s;
  endfunction

  // Model's debug figures of an MB, printed with a mismatch
  static function string costs(fv_md_ut_mb m);
    return $sformatf(
      "model: skip cand %0d pass %0d, J inter %0d %0d %0d %0d direct %0d, J_I16 %0d, J_I4 %0d",
      m.g[G_SKIPC],
      m.g[G_SKIPP],
      m.g[G_JINT],
      m.g[G_JINT+1],
      m.g[G_JINT+2],
      m.g[G_JINT+3],
      m.g[G_JINT+4],
      m.g[G_JI16],
      m.g[G_JI4]
    );
  endfunction

  function void check_half(fv_md_ut_mb m, int h);
    bit [FV_MDB_WORDS-1:0] want = {24'h0, 24'hff_ffff};
    int                    bad = 0;
    if (m.intra()) want = '1;
    if (wmask[h] != want)
      fv_md_ut_log::bad("tq half words", $sformatf(
                        "header of %s (%s) with words %012h of half %0d written, %s %012h",
                        m.name(),
                        mbk_name(
                          m.mbk()
                        ),
                        wmask[h],
                        h,
                        "expected",
                        want
                        ));
    for (int w = 0; w < FV_MDB_WORDS; w++) begin
      logic [FV_BUF_W-1:0] e;
      if (!want[w] || !wmask[h][w]) continue;
      e = (w < FV_MDB_PRED0) ? m.src_word(w) : m.pred_word(w);
      n_words++;
      if (buf_q[h][w] !== e) begin
        n_bad_words++;
        bad++;
        if (bad <= 3)
          fv_md_ut_log::bad(
            "tq word", $sformatf(
            "%s (%s) word %0d: %h, expected %h", m.name(), mbk_name(m.mbk()), w, buf_q[h][w], e));
      end
    end
  endfunction

  function void sample (longint cyc);
    if (vif.tq_wr_en) begin
      int a = int'(vif.tq_wr_addr);
      int h = int'(vif.tq_wr_half);
      if (free_cnt < 1) fv_md_ut_log::bad("tq write rule", "md to tq write while md owns no half");
      else if (h != int'(wh))
        fv_md_ut_log::bad("tq write rule", $sformatf("md to tq write to half %0d, wh %0d", h, wh));
      else if (vif.tq_hdr_valid)
        fv_md_ut_log::bad("tq write rule", "md to tq write while the header is offered");
      else if (a >= FV_MDB_WORDS)
        fv_md_ut_log::bad("tq write rule", $sformatf("md to tq write to word %0d", a));
      else begin
        buf_q[h][a] = vif.tq_wr_data;
        wmask[h][a] = 1'b1;
      end
    end
    if (vif.tq_rel) free_cnt++;
    if (vif.tq_hdr_valid && vif.tq_hdr_ready) begin
      n_hdr++;
      if (exp.size() == 0)
        fv_md_ut_log::bad("tq header order", "md to tq header without an MB due");
      else begin
        fv_md_ut_mb                m = exp.pop_front();
        logic       [FV_MDR_W-1:0] e = m.mdr();
        n_mbk[m.mbk()]++;
        count(m);
        if (m.mbk() == int'(FV_MBK_P_INTER)) n_pt[0][m.g[G_PT]]++;
        if (m.mbk() == int'(FV_MBK_B_INTER)) begin
          n_pt[1][m.g[G_PT]]++;
          if (m.g[G_PT] == 3 && (m.g[G_PD] == 3 || m.g[G_PD+1] == 3 || m.g[G_PD+2] == 3 ||
                                 m.g[G_PD+3] == 3))
            n_b8_direct++;
        end
        if (vif.tq_hdr_data !== e) begin
          n_bad_hdr++;
          fv_md_ut_log::bad("tq header (FV_MDR)", $sformatf(
                            "header of %s (%s):%s %s",
                            m.name(),
                            mbk_name(
                              m.mbk()
                            ),
                            mdr_diff(
                              vif.tq_hdr_data, e
                            ),
                            costs(
                              m
                            )
                            ));
        end
        check_half(m, int'(wh));
        m.t_hdr = cyc;
        nbr.maybe_cf(m);
        done.push_back(m);
      end
      wmask[wh] = '0;
      wh        = !wh;
      free_cnt--;
      begin
        longint t = cyc + fv_md_ut_cfg::urand(cfg.tq_rel_max, cfg.tq_rel_min);
        if (t <= last_rel) t = last_rel + 1;
        last_rel = t;
        rel_due.push_back(t);
      end
    end
  endfunction

  // Counts the cover points of the model's decision of MB m
  function void count(fv_md_ut_mb m);
    if (m.mbk() == int'(FV_MBK_I4)) begin
      for (int b = 0; b < 16; b++) hit_i4[m.g[G_I4M+b]] = 1'b1;
    end
    if (m.mbk() == int'(FV_MBK_I16)) hit_i16[m.g[G_I16M]] = 1'b1;
    if (m.intra()) hit_cim[m.g[G_CIM]] = 1'b1;
    for (int e = 0; e < 8; e++) begin
      if (!m.intra() && m.g[G_REF+e] >= 0) hit_lf[4*(m.g[G_MVY+e]&3)+(m.g[G_MVX+e]&3)] = 1'b1;
    end
    if (m.g[G_SKIPC] != 0 && m.g[G_SKIPP] != 0) n_skip_pass++;
    if (m.g[G_SKIPC] != 0 && m.g[G_SKIPP] == 0) n_skip_fail++;
  endfunction

  // Cover points (doc/testplan.rst, mode decision): every MB kind other than I_PCM, every
  // partition type of P and B inter MBs, a B_8x8 MB with a direct quadrant, every Intra4x4,
  // Intra16x16 and chroma mode, every luma fraction of a final MV, a skip test passing and one
  // failing; a point not hit fails the test
  function void check_cover();
    string s = $sformatf(
      "I4 %0d, I16 %0d, P_Skip %0d, P %0d/%0d/%0d/%0d, B_Skip %0d, %s",
      n_mbk[0],
      n_mbk[1],
      n_mbk[3],
      n_pt[0][0],
      n_pt[0][1],
      n_pt[0][2],
      n_pt[0][3],
      n_mbk[5],
      $sformatf(
        "B_Direct %0d, B %0d/%0d/%0d/%0d (%0d with a direct quadrant)",
        n_mbk[6],
        n_pt[1][0],
        n_pt[1][1],
        n_pt[1][2],
        n_pt[1][3],
        n_b8_direct
      )
    );
    bit ok = n_mbk[0] != 0 && n_mbk[1] != 0 && n_mbk[3] != 0 && n_mbk[5] != 0 && n_mbk[6] != 0 &&
        n_b8_direct != 0;
    for (int k = 0; k < 2; k++) for (int p = 0; p < 4; p++) if (n_pt[k][p] == 0) ok = 1'b0;
    s = {
      s,
      $sformatf(
        "; I4 modes %b, I16 modes %b, chroma modes %b, luma fractions %h, %s",
        hit_i4,
        hit_i16,
        hit_cim,
        hit_lf,
        $sformatf(
          "skip test pass %0d fail %0d", n_skip_pass, n_skip_fail
        )
      )
    };
    if (hit_i4 != '1 || hit_i16 != '1 || hit_cim != '1 || hit_lf != '1 || n_skip_pass == 0 ||
        n_skip_fail == 0)
      ok = 1'b0;
    $display("cover (model's decisions): %s", s);
    if (!ok) fv_ut_report::error($sformatf("mode-decision cover points not all hit: %s", s));
  endfunction

  function void drive(longint cyc);
    bit r = 1'b0;
    if (rel_due.size() != 0 && rel_due[0] <= cyc) begin
      r = 1'b1;
      void'(rel_due.pop_front());
    end
    vif.tq_rel       <= r;
    vif.tq_hdr_ready <= fv_md_ut_cfg::chance(cfg.tq_hdr_ready_pct);
  endfunction

  function void flush();
    exp.delete();
    rel_due.delete();
    wh       = 1'b0;
    free_cnt = 2;
    wmask[0] = '0;
    wmask[1] = '0;
    last_rel = 0;
    if (vif != null) vif.tq_rel <= 1'b0;
  endfunction
endclass
