// fv_md_ut_belt: the belt's block-read port for md (doc/interfaces.rst, Belt read ports;
// doc/refc.rst, read pipeline). Takes a request (LIST, PX, PY in 4-pixel units, signed) when
// its random ready is high and returns one rvalid pulse per request in request order, BRD_LAT
// plus a random 0..brd_extra_max cycles after it, with the FV_RD_BLK x FV_RD_BLK block of the
// padded reference picture (pixel (i, j) at bits [8 (FV_RD_BLK j + i) +: 8]). Each read is
// attributed to the MB in F (md's latest fme header transfer) and must lie inside that MB's lease
// columns and its list's belt rows (doc/interfaces.rst: every read inside the requesting MB's
// lease); no read is allowed for an I MB or on list 1 of a P MB. A violation is recorded once
// per MB and every violating read is counted.
class fv_md_ut_belt;
  virtual fv_md_if                vif;
  fv_md_ut_cfg                    cfg;
  fv_md_ut_nbr                    nbr;
  logic            [FV_BRD_W-1:0] r_data                                             [$];
  longint                         r_due                                              [$];
  longint                         last_due;
  int                             n_rd;
  int                             n_bad;  // reads outside the lease or the belt rows
  fv_md_ut_mb                     bad_mb;  // last MB with such a read

  function new(virtual fv_md_if v, fv_md_ut_cfg c, fv_md_ut_nbr n);
    vif = v;
    cfg = c;
    nbr = n;
    flush();
  endfunction

  function bit busy();
    return r_due.size() != 0;
  endfunction

  function void sample (longint cyc);
    if (vif.brd_valid && vif.brd_ready) begin
      logic       [FV_BRQ_W-1:0] d = vif.brd_data;
      logic       [FV_BRD_W-1:0] blk = '0;
      int                        l = int'(d[FV_BRQ_LIST_LSB]);
      int                        px = sx(longint'(d[FV_BRQ_PX_LSB+:FV_BRQ_PX_W]), FV_BRQ_PX_W);
      int                        py = sx(longint'(d[FV_BRQ_PY_LSB+:FV_BRQ_PY_W]), FV_BRQ_PY_W);
      fv_md_ut_mb                m = nbr.cur_f;
      longint                    due;
      n_rd++;
      if (m == null) fv_md_ut_log::bad("block read", "block read before any MB reached F");
      else begin
        int k = GEO_K[(m.ft==FT_B)?1 : 0];
        int rows = GEO_ROWS[(m.ft==FT_B)?1 : 0];
        int bt = 16 * m.g[G_BTOP+l];
        int x0 = 4 * px;
        int y0 = 4 * py;
        if (m.ft == FT_I || (m.ft == FT_P && l != 0))
          fv_md_ut_log::bad("block read", $sformatf("block read of list %0d for %s", l, m.name()));
        if (x0 < 16 * (m.g[G_MBX] - k) || x0 + FV_RD_BLK > 16 * (m.g[G_MBX] + k + 1) ||
            y0 < bt || y0 + FV_RD_BLK > bt + rows) begin
          n_bad++;
          // One record per MB; n_bad counts every such read
          if (m != bad_mb) begin
            fv_md_ut_log::bad("block read", $sformatf(
                              "block read list %0d at (%0d, %0d) for %s: outside the lease %s",
                              l,
                              x0,
                              y0,
                              m.name(),
                              $sformatf(
                                "columns %0d..%0d or belt rows %0d..%0d",
                                16 * (m.g[G_MBX] - k),
                                16 * (m.g[G_MBX] + k + 1) - 1,
                                bt,
                                bt + rows - 1
                              )
                              ));
            bad_mb = m;
          end
        end
        for (int j = 0; j < FV_RD_BLK; j++) begin
          for (int i = 0; i < FV_RD_BLK; i++) begin
            blk[8*(FV_RD_BLK*j+i)+:8] = 8'(mdut_luma(m.fid, l, x0 + i, y0 + j));
          end
        end
      end
      due = cyc + BRD_LAT + fv_md_ut_cfg::urand(cfg.brd_extra_max, 0);
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      r_data.push_back(blk);
      r_due.push_back(due);
    end
  endfunction

  function void drive(longint cyc);
    bit rv = 1'b0;
    if (r_due.size() != 0 && r_due[0] <= cyc + 1) begin
      rv = 1'b1;
      vif.brd_rdata <= r_data.pop_front();
      void'(r_due.pop_front());
    end
    vif.brd_rvalid <= rv;
    vif.brd_ready  <= fv_md_ut_cfg::chance(cfg.brd_ready_pct);
  endfunction

  function void flush();
    r_data.delete();
    r_due.delete();
    last_due = 0;
    if (vif != null) vif.brd_rvalid <= 1'b0;
  endfunction
endclass
