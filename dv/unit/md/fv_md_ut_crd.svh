// fv_md_ut_crd: mc's side of md's chroma read port (doc/interfaces.rst, Chroma reads for mode
// decision; doc/md.rst, Chroma reference for the skip test). Takes a request (LIST at bit 0,
// TAG, CX, CY signed) when its random ready is high; the request must carry the tag of the MB
// of the latest context query (md reads at the context response, one MB ahead of F: doc/md.rst,
// Context look-ahead and chroma reads) and the area of one of that MB's skip or direct MVs
// ((CX, CY) = (8 MBX + (mv.x >> 3), 8 MBY + (mv.y >> 3))). After a random latency it returns nine rvalid beats per request in
// request order (random gaps), beat r holding Cb samples 0..8 of area row r at [71:0] and Cr at
// [143:72], each the reference sample clamped into the coded picture.
class fv_md_ut_crd;
  virtual fv_md_if vif;
  fv_md_ut_cfg     cfg;
  fv_md_ut_nbr     nbr;
  int              q_fid  [$];
  int              q_l    [$];
  int              q_cx   [$];
  int              q_cy   [$];
  longint          q_due  [$];
  int              beat;
  int              n_req;
  int              n_beat;
  int              n_bad;

  function new(virtual fv_md_if v, fv_md_ut_cfg c, fv_md_ut_nbr n);
    vif = v;
    cfg = c;
    nbr = n;
    flush();
  endfunction

  function bit busy();
    return q_fid.size() != 0;
  endfunction

  function void sample (longint cyc);
    if (vif.crd_valid && vif.crd_ready) begin
      logic [MD_CRQ_W-1:0] d = vif.crd_data;
      int l = int'(d[0]);
      int tg = int'(d[1+:FV_TAG_W]);
      int cx = sx(longint'(d[1+FV_TAG_W+:FV_PIX_X_W-1]), FV_PIX_X_W - 1);
      int cy = sx(longint'(d[FV_PIX_X_W+FV_TAG_W+:FV_PIX_X_W-1]), FV_PIX_X_W - 1);
      fv_md_ut_mb m = nbr.cur_cq;
      n_req++;
      if (m == null) fv_md_ut_log::bad("chroma read", "chroma read before any MB reached F");
      else begin
        int al        [$];
        int ax        [$];
        int ay        [$];
        bit ok = 1'b0;
        m.crd_allowed(al, ax, ay);
        foreach (al[i]) if (al[i] == l && ax[i] == cx && ay[i] == cy) ok = 1'b1;
        if (tg != m.tag || !ok) begin
          string a = "";
          foreach (al[i]) a = {a, $sformatf(" L%0d (%0d, %0d)", al[i], ax[i], ay[i])};
          $display("allowed chroma areas of %s:%s", m.name(), a);
          n_bad++;
          fv_md_ut_log::bad("chroma read", $sformatf(
                            "chroma read tag %0d list %0d at (%0d, %0d) for %s: %s",
                            tg,
                            l,
                            cx,
                            cy,
                            m.name(),
                            "not the area of one of its skip or direct MVs"
                            ));
        end
        q_fid.push_back(m.fid);
        q_l.push_back(l);
        q_cx.push_back(cx);
        q_cy.push_back(cy);
        q_due.push_back(cyc + fv_md_ut_cfg::urand(cfg.crd_lat_max, cfg.crd_lat_min));
      end
    end
  endfunction

  function void drive(longint cyc);
    bit rv = 1'b0;
    if (q_fid.size() != 0 && q_due[0] <= cyc + 1 && !fv_md_ut_cfg::chance(cfg.crd_gap_pct)) begin
      logic [MD_CRD_W-1:0] d;
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < 9; i++) begin
          d[72*c+8*i+:8] = 8'(mdut_chroma(q_fid[0], q_l[0], c, q_cx[0] + i, q_cy[0] + beat));
        end
      end
      vif.crd_rdata <= d;
      rv = 1'b1;
      n_beat++;
      beat++;
      if (beat == CRD_BEATS) begin
        beat = 0;
        void'(q_fid.pop_front());
        void'(q_l.pop_front());
        void'(q_cx.pop_front());
        void'(q_cy.pop_front());
        void'(q_due.pop_front());
      end
    end
    vif.crd_rvalid <= rv;
    vif.crd_ready  <= fv_md_ut_cfg::chance(cfg.crd_ready_pct);
  endfunction

  function void flush();
    q_fid.delete();
    q_l.delete();
    q_cx.delete();
    q_cy.delete();
    q_due.delete();
    beat = 0;
    if (vif != null) vif.crd_rvalid <= 1'b0;
  endfunction
endclass
