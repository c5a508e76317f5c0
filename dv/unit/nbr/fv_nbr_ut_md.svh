// fv_nbr_ut_md: mode decision's side of nbr, as two threads (doc/nbr.rst, requirements on the
// clients): for every MB whose predictor query is done, in pipeline order, the query thread
// waits for nbr_sb_cf_nxt[TAG] > DEP, sends one context query, then (P and B frames) one to
// three MVP queries back to back, the last one with the MB's decided motion; the write-back
// thread then sends, in order and as soon as nbr takes it, the ME-final write-back of a random
// decision: intra kinds with random Intra4x4 modes; P_Skip with the
// model's skip MV; B_Skip and B_Direct_16x16 with the model's direct motion; inter MBs of
// every partition type with random vectors (zero, small, large and at the ends of the 14-bit
// range), B partitions of L0, L1 or both lists, B_8x8 quadrants also direct. Every response is
// checked: FIN = 1; SKMV, DREF and DMV against the model (coding-final field, the colocated
// words the memory returned for the MB); the neighbor data against fv_nbr_ut_exp; each MVP
// against the model's clause 8.4.1.3 predictor with the query's own partitions.
class fv_nbr_ut_md;
  virtual fv_nbr_if vif;
  fv_nbr_ut_trk trk;
  fv_nbr_ut_mon mon;
  int offer_pct;
  int ready_pct;
  int gap_max;
  int cr_checked;
  int mr_checked;
  int wm_sent;
  int kinds[int];  // ME-final decisions by MB kind
  int pts[int];  // MVP queries by partition type
  int skmv_nz;  // context responses with a non-zero P_Skip MV
  int colzero;  // direct quadrants zeroed by colZeroFlag
  fv_nbr_ut_lat cr_lat;
  int wm_close;  // write-backs within 4 cycles of the previous one
  local longint last_wm;
  fv_nbr_ut_lat mr_lat;
  local logic [FV_NCR_W-1:0] cr_q[$];
  local logic [FV_NMR_W-1:0] mr_q[$];
  local int cr_out;
  local fv_nbr_ut_mb wm_q[$];
  local int ep_q;  // epoch of the MB of the query thread
  local int ep_w;  // epoch of the MB of the write-back thread
  local int mr_out;
  // Expected values of the context response, kept for the decision
  local int e_sk[2];
  local int e_dref[2];
  local int e_dmv[8][2];

  function new(virtual fv_nbr_if vif, fv_nbr_ut_trk trk, fv_nbr_ut_mon mon);
    this.vif  = vif;
    this.trk  = trk;
    this.mon  = mon;
    offer_pct = 100;
    ready_pct = 100;
    gap_max   = 0;
    cr_lat    = new("context");
    mr_lat    = new("MVP");
  endfunction

  task init();
    vif.cq_valid <= 1'b0;
    vif.cq_data  <= '0;
    vif.cr_ready <= 1'b0;
    vif.mq_valid <= 1'b0;
    vif.mq_data  <= '0;
    vif.mr_ready <= 1'b0;
    vif.wm_valid <= 1'b0;
    vif.wm_data  <= '0;
  endtask

  function int sb(int tag);
    return int'(vif.sb_cf[tag*(FV_POS_W+1)+:FV_POS_W+1]);
  endfunction

  local task collect();
    bit crdy;
    bit mrdy;
    crdy = 1'b0;
    mrdy = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.cr_valid && crdy) begin
        if (cr_out == 0) fv_ut_report::error("context response without a query");
        else cr_out--;
        cr_lat.got(trk.cyc);
        cr_q.push_back(vif.cr_data);
      end
      if (vif.rst_n && vif.mr_valid && mrdy) begin
        if (mr_out == 0) fv_ut_report::error("MVP response without a query");
        else mr_out--;
        mr_lat.got(trk.cyc);
        mr_q.push_back(vif.mr_data);
      end
      crdy = $urandom_range(1, 100) <= ready_pct;
      mrdy = $urandom_range(1, 100) <= ready_pct;
      vif.cr_ready <= crdy;
      vif.mr_ready <= mrdy;
    end
  endtask

  static function int rand_comp(int kind);
    case (kind)
      0: return 0;
      1: return $urandom_range(0, 8) - 4;
      2: return $urandom_range(0, 600) - 300;
      3: return $urandom_range(0, 8191) - 4096;
      default: begin
        case ($urandom_range(
          0, 3
        ))
          0:       return MV_MIN;
          1:       return MV_MAX;
          2:       return MV_MIN + 1;
          default: return MV_MAX - 1;
        endcase
      end
    endcase
  endfunction

  // A random MV: zero, small, medium, large, or at the ends of the component range
  static function void rand_mv(output int x, output int y);
    int r;
    int k;
    r = $urandom_range(0, 99);
    k = (r < 10) ? 0 : ((r < 40) ? 1 : ((r < 70) ? 2 : ((r < 90) ? 3 : 4)));
    x = rand_comp(k);
    y = rand_comp(($urandom_range(0, 3) == 0) ? $urandom_range(0, 4) : k);
  endfunction

  // Random motion of partition type pt into ref, mvx, mvy (element 2q + l); P: L0 only,
  // B: per partition L0, L1 or both; B_8x8 quadrants may take the direct motion (dq set)
  function void rand_motion(int ft, int pt, bit allow_direct, output int ref_o[8],
                            output int mvx_o[8], output int mvy_o[8]);
    int np;
    np = (pt == int'(FV_PT_16X16)) ? 1 : ((pt == int'(FV_PT_8X8)) ? 4 : 2);
    for (int k = 0; k < np; k++) begin
      int pd;
      int r   [2];
      int x   [2];
      int y   [2];
      bit dir;
      pd  = (ft == FT_P) ? int'(FV_PD_L0) : $urandom_range(0, 2);
      dir = allow_direct && pt == int'(FV_PT_8X8) && $urandom_range(0, 3) == 0;
      for (int l = 0; l < 2; l++) begin
        rand_mv(x[l], y[l]);
        r[l] = ((l == 0 && pd != int'(FV_PD_L1)) || (l == 1 && pd != int'(FV_PD_L0))) ? 0 :
            REF_NONE;
        if (r[l] == REF_NONE) begin
          x[l] = 0;
          y[l] = 0;
        end
      end
      for (int q = 0; q < 4; q++) begin
        bit in_k;
        case (pt)
          int'(FV_PT_16X16): in_k = 1'b1;
          int'(FV_PT_16X8):  in_k = (q >> 1) == k;
          int'(FV_PT_8X16):  in_k = (q & 1) == k;
          default:           in_k = q == k;
        endcase
        if (in_k) begin
          for (int l = 0; l < 2; l++) begin
            ref_o[2*q+l] = dir ? e_dref[l] : r[l];
            mvx_o[2*q+l] = dir ? e_dmv[2*q+l][0] : x[l];
            mvy_o[2*q+l] = dir ? e_dmv[2*q+l][1] : y[l];
          end
        end
      end
    end
  endfunction

  // The ME-final decision of the MB
  local function void decide(fv_nbr_ut_mb m);
    int r;
    bit intra;
    r     = $urandom_range(0, 99);
    intra = (m.ft == FT_I) || r < 15;
    for (int b = 0; b < 16; b++) m.i4m[b] = int'(FV_I4_DC);
    for (int e = 0; e < 8; e++) begin
      m.mref[e] = REF_NONE;
      m.mvx[e]  = 0;
      m.mvy[e]  = 0;
    end
    m.pt = int'(FV_PT_16X16);
    if (intra) begin
      r     = $urandom_range(0, 99);
      m.mbk = (r < 55) ? int'(FV_MBK_I4) : ((r < 92) ? int'(FV_MBK_I16) : int'(FV_MBK_IPCM));
      if (m.mbk == int'(FV_MBK_I4)) for (int b = 0; b < 16; b++) m.i4m[b] = $urandom_range(0, 8);
    end else if (m.ft == FT_P && r < 40) begin
      m.mbk = int'(FV_MBK_P_SKIP);
      for (int q = 0; q < 4; q++) begin
        m.mref[2*q] = 0;
        m.mvx[2*q]  = e_sk[0];
        m.mvy[2*q]  = e_sk[1];
      end
    end else if (m.ft == FT_B && r < 45) begin
      m.mbk = (r < 30) ? int'(FV_MBK_B_SKIP) : int'(FV_MBK_B_DIRECT);
      for (int e = 0; e < 8; e++) begin
        m.mref[e] = e_dref[e%2];
        m.mvx[e]  = e_dmv[e][0];
        m.mvy[e]  = e_dmv[e][1];
      end
    end else begin
      m.mbk = (m.ft == FT_P) ? int'(FV_MBK_P_INTER) : int'(FV_MBK_B_INTER);
      m.pt  = $urandom_range(0, 3);
      rand_motion(m.ft, m.pt, m.ft == FT_B, m.mref, m.mvx, m.mvy);
    end
    if (!kinds.exists(m.mbk)) kinds[m.mbk] = 0;
    kinds[m.mbk]++;
  endfunction

  local function bit live(int e);
    return trk.epoch == e;
  endfunction

  // Reset under traffic: queries, responses and write-backs in flight are dropped
  function void reset();
    cr_q.delete();
    mr_q.delete();
    wm_q.delete();
    cr_out = 0;
    mr_out = 0;
    cr_lat.clear();
    mr_lat.clear();
  endfunction

  local task send_cq(fv_nbr_ut_mb m);
    while ($urandom_range(1, 100) > offer_pct && live(ep_q)) @(posedge vif.clk);
    if (!live(ep_q)) return;
    vif.cq_valid <= 1'b1;
    vif.cq_data  <= m.mbh();
    do @(posedge vif.clk); while (!(vif.cq_ready && vif.rst_n) && live(ep_q));
    if (!live(ep_q)) return;
    cr_out++;
    cr_lat.sent(trk.cyc);
    vif.cq_valid <= 1'b0;
    vif.cq_data  <= ~m.mbh();
  endtask

  local task send_mq(logic [FV_NMQ_W-1:0] d);
    while ($urandom_range(1, 100) > offer_pct && live(ep_q)) @(posedge vif.clk);
    if (!live(ep_q)) return;
    vif.mq_valid <= 1'b1;
    vif.mq_data  <= d;
    do @(posedge vif.clk); while (!(vif.mq_ready && vif.rst_n) && live(ep_q));
    if (!live(ep_q)) return;
    mr_out++;
    mr_lat.sent(trk.cyc);
    vif.mq_valid <= 1'b0;
    vif.mq_data  <= ~d;
  endtask

  local task send_wm(fv_nbr_ut_mb m);
    while ($urandom_range(1, 100) > offer_pct && live(ep_w)) @(posedge vif.clk);
    if (!live(ep_w)) return;
    vif.wm_valid <= 1'b1;
    vif.wm_data  <= m.nwm();
    do @(posedge vif.clk); while (!(vif.wm_ready && vif.rst_n) && live(ep_w));
    if (!live(ep_w)) return;
    vif.wm_valid <= 1'b0;
    vif.wm_data  <= ~m.nwm();
    for (int e = 0; e < 8; e++) void'(nbrut_cur(e, m.mref[e], m.mvx[e], m.mvy[e]));
    void'(nbrut_wm(m.tag, m.mbx, m.mby, m.slice));
    mon.expect_sb(0, m, trk.cyc);
    if (wm_sent != 0 && trk.cyc - last_wm <= 4) wm_close++;
    last_wm = trk.cyc;
    wm_sent++;
  endtask

  // Context response against the model and the neighbor records
  local function void check_cr(fv_nbr_ut_mb m, logic [FV_NCR_W-1:0] r);
    logic [FV_NCR_W-1:0] e;
    logic [FV_NCR_W-1:0] k;
    int                  sk_x;
    bit                  fdmv;
    if (!r[FV_NCR_FIN_LSB])
      fv_ut_report::error($sformatf("%s: context response with FIN = 0", m.describe()));
    if (m.ft == FT_B && !m.col_known) begin
      fv_ut_report::error($sformatf("%s: context response before its colocated read", m.describe()
                          ));
    end
    void'(nbrut_cr(m.tag, m.mbx, m.mby, m.slice, m.ft, m.colw[0], m.colw[1], m.colw[2], m.colw[3]));
    e_sk[0] = nbrut_get(0);
    e_sk[1] = nbrut_get(1);
    for (int l = 0; l < 2; l++) e_dref[l] = (m.ft == FT_B) ? nbrut_get(2 + l) : REF_NONE;
    for (int i = 0; i < 8; i++) begin
      e_dmv[i][0] = nbrut_get(4 + 2 * i);
      e_dmv[i][1] = nbrut_get(5 + 2 * i);
    end
    sk_x = e_sk[0] + (fv_nbr_ut_brk::fault("skmv") ? 1 : 0);
    fdmv = fv_nbr_ut_brk::fault("dmv");
    if (mv_x(
        r[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W]
      ) != sk_x || mv_y(
        r[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W]
      ) != e_sk[1]) begin
      fv_nbr_ut_brk::error("skmv", $sformatf(
                           "%s: SKMV %s, expected %s",
                           m.describe(),
                           mv_str(
                             mv_x(
                               r[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W]
                             ),
                             mv_y(
                               r[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W])
                           ),
                           mv_str(
                             sk_x, e_sk[1]
                           )
                           ));
    end
    if (e_sk[0] != 0 || e_sk[1] != 0) skmv_nz++;
    for (int l = 0; l < 2; l++) begin
      int g;
      g = ref_int(r[FV_NCR_DREF_LSB+l*FV_NCR_DREF_W+:FV_NCR_DREF_W]);
      if (g != e_dref[l]) begin
        fv_ut_report::error($sformatf(
                            "%s: DREF[%0d] %0d, expected %0d", m.describe(), l, g, e_dref[l]));
      end
    end
    for (int i = 0; i < 8; i++) begin
      int gx;
      int gy;
      gx = mv_x(r[FV_NCR_DMV_LSB+i*FV_NCR_DMV_W+:FV_NCR_DMV_W]);
      gy = mv_y(r[FV_NCR_DMV_LSB+i*FV_NCR_DMV_W+:FV_NCR_DMV_W]);
      if (gx != e_dmv[i][0] + ((fdmv && i == 0) ? 1 : 0) || gy != e_dmv[i][1]) begin
        fv_nbr_ut_brk::error("dmv", $sformatf(
                             {
                               "%s: DMV[%0d] (quadrant %0d, list %0d) %s, expected %s (colocated ",
                               "word %h)"
                             },
                             m.describe(),
                             i,
                             i / 2,
                             i % 2,
                             mv_str(
                               gx, gy
                             ),
                             mv_str(
                               e_dmv[i][0] + ((fdmv && i == 0) ? 1 : 0), e_dmv[i][1]
                             ),
                             m.colw[i/2]
                             ));
      end
    end
    if (m.ft == FT_B) begin
      for (int q = 0; q < 4; q++) begin
        int w;
        int cx;
        int cy;
        w  = m.colw[q];
        cx = int'(signed'(w[13:0]));
        cy = int'(signed'(w[27:14]));
        if (w[28] && !w[29] && cx >= -1 && cx <= 1 && cy >= -1 && cy <= 1) colzero++;
      end
    end
    e = fv_nbr_ut_exp::cr_data(m);
    if (fv_nbr_ut_brk::fault("edge")) e[FV_NCR_TOP_LSB] = !e[FV_NCR_TOP_LSB];
    k = fv_nbr_ut_exp::cr_data_mask();
    if ((r & k) !== e) begin
      for (int b = 0; b < FV_NCR_W; b++) begin
        if (k[b] && r[b] !== e[b]) begin
          fv_nbr_ut_brk::error("edge", $sformatf(
                               {
                                 "%s: context response field %s differs (bit %0d: %b, expected ",
                                 "%b; AVL %b)"
                               },
                               m.describe(),
                               fv_nbr_ut_exp::cr_field(
                                 b
                               ),
                               b,
                               r[b],
                               e[b],
                               m.avl
                               ));
          break;
        end
      end
    end
    cr_checked++;
  endfunction

  local function logic [FV_NMQ_W-1:0] mq_data(fv_nbr_ut_mb m, int pt, int ref_i[8], int mvx_i[8],
                                              int mvy_i[8]);
    logic [FV_NMQ_W-1:0] d;
    d                               = '0;
    d[FV_NMQ_MBH_LSB+:FV_NMQ_MBH_W] = m.mbh();
    d[FV_NMQ_PT_LSB+:FV_NMQ_PT_W]   = FV_NMQ_PT_W'(pt);
    for (int e = 0; e < 8; e++) begin
      d[FV_NMQ_REF_LSB+e*FV_NMQ_REF_W+:FV_NMQ_REF_W] = ref_pack(ref_i[e]);
      d[FV_NMQ_MV_LSB+e*FV_NMQ_MV_W+:FV_NMQ_MV_W]    = mv_pack(mvx_i[e], mvy_i[e]);
    end
    return d;
  endfunction

  task serve();
    forever begin
      fv_nbr_ut_mb                m;
      logic        [FV_NCR_W-1:0] r;
      int                         nq;
      int                         exp_mvp[$];
      string                      what   [$];
      while (!(trk.md_next < trk.ime_next)) @(posedge vif.clk);
      m    = trk.pipe[trk.md_next];
      ep_q = trk.epoch;
      repeat ($urandom_range(0, gap_max)) @(posedge vif.clk);
      if (m.depv) while (sb(m.tag) <= m.dep && live(ep_q)) @(posedge vif.clk);
      send_cq(m);
      while (cr_q.size() == 0 && live(ep_q)) @(posedge vif.clk);
      if (!live(ep_q)) continue;
      r = cr_q.pop_front();
      check_cr(m, r);
      decide(m);
      // MVP queries: random candidates, then the decided motion; each answer compared in order
      nq = (m.ft == FT_I) ? 0 : $urandom_range(1, 3);
      for (int i = 0; i < nq; i++) begin
        int ref_i[8];
        int mvx_i[8];
        int mvy_i[8];
        int pt;
        if (i == nq - 1 && m.mbk != int'(FV_MBK_I4) && m.mbk != int'(FV_MBK_I16) &&
            m.mbk != int'(FV_MBK_IPCM)) begin
          pt    = m.pt;
          ref_i = m.mref;
          mvx_i = m.mvx;
          mvy_i = m.mvy;
        end else begin
          pt = $urandom_range(0, 3);
          rand_motion(m.ft, pt, m.ft == FT_B, ref_i, mvx_i, mvy_i);
        end
        if (!pts.exists(pt)) pts[pt] = 0;
        pts[pt]++;
        for (int e = 0; e < 8; e++) void'(nbrut_cur(e, ref_i[e], mvx_i[e], mvy_i[e]));
        void'(nbrut_mr(m.tag, m.mbx, m.mby, m.slice, pt));
        for (int e = 0; e < 16; e++) exp_mvp.push_back(nbrut_get(e));
        if (fv_nbr_ut_brk::fault("mvp")) exp_mvp[16*i]++;
        what.push_back($sformatf("PT %0d, REF %p, MVX %p, MVY %p", pt, ref_i, mvx_i, mvy_i));
        send_mq(mq_data(m, pt, ref_i, mvx_i, mvy_i));
      end
      for (int i = 0; i < nq; i++) begin
        logic [FV_NMR_W-1:0] g;
        while (mr_q.size() == 0 && live(ep_q)) @(posedge vif.clk);
        if (!live(ep_q)) break;
        g = mr_q.pop_front();
        for (int e = 0; e < 8; e++) begin
          int gx;
          int gy;
          gx = mv_x(g[FV_NMR_MVP_LSB+e*FV_NMR_MVP_W+:FV_NMR_MVP_W]);
          gy = mv_y(g[FV_NMR_MVP_LSB+e*FV_NMR_MVP_W+:FV_NMR_MVP_W]);
          if (gx != exp_mvp[16*i+2*e] || gy != exp_mvp[16*i+2*e+1]) begin
            fv_nbr_ut_brk::error("mvp", $sformatf(
                                 "%s: MVP[%0d] (partition %0d, list %0d) %s, expected %s; query %s",
                                 m.describe(),
                                 e,
                                 e / 2,
                                 e % 2,
                                 mv_str(
                                   gx, gy
                                 ),
                                 mv_str(
                                   exp_mvp[16*i+2*e], exp_mvp[16*i+2*e+1]
                                 ),
                                 what[i]
                                 ));
          end
        end
        mr_checked++;
      end
      if (!live(ep_q)) continue;
      wm_q.push_back(m);
      trk.md_next++;
    end
  endtask

  // ME-final write-backs in order, as soon as the MB's queries are done
  task write_back();
    forever begin
      fv_nbr_ut_mb m;
      while (wm_q.size() == 0) @(posedge vif.clk);
      m    = wm_q.pop_front();
      ep_w = trk.epoch;
      if ($urandom_range(0, 1) != 0) repeat ($urandom_range(0, gap_max)) @(posedge vif.clk);
      send_wm(m);
      if (!live(ep_w)) continue;
      m.wm_done = 1'b1;
      trk.wm_next++;
    end
  endtask

  task run();
    fork
      collect();
      serve();
      write_back();
    join_none
  endtask
endclass
