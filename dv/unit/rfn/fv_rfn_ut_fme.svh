// fv_rfn_ut_fme: fractional search's side of the refinement-to-fractional handoff
// (doc/interfaces.rst, stage handoff and refinement to fractional; doc/fme.rst, handoff). Holds
// both halves of the source buffer, the region buffer and the result RAM, takes headers with
// ready_pct and releases each owned half, oldest first, 0 .. rel_max cycles after its header.
// Tracks the producer's write half and free count from the transfers and releases, and checks
// every write: to a half the consumer owns, to the half of an offered header, or to half
// wh ^ 1 while the free count is below 2 (the producer rule of doc/fme.rst) is an error, as is
// an address outside the map; header valid and data held until the transfer. At each header
// transfer the half is compared with the next MB: the header (every field), the 24 source
// words, the NB blocks of every region, the result entries 9 l + PIDX of every searched list
// (VLD, REG, MV, COST, NC[8]), each written since the half was last handed over.
class fv_rfn_ut_fme;
  virtual fv_rfn_if vif;
  fv_rfn_ut_trk trk;
  int ready_pct;
  int rel_max;
  int checked;
  int next_half_writes;  // writes to wh ^ 1 (producer rule)
  int both_owned;  // cycles in which fme owns both halves
  longint hdr_cyc[$];  // transfer cycle per MB index
  local int wh;
  local int free_cnt;
  local int owned[$];
  local longint rel_due[$];
  local bit rel_now;
  local bit was_valid;
  local bit was_ready;
  local logic [FV_RFH_W-1:0] was_data;
  local logic [FV_BUF_W-1:0] sbuf[2][FV_RFB_WORDS];
  local bit sbuf_w[2][FV_RFB_WORDS];
  local logic [FV_BRD_W-1:0] gbuf[2][FV_RFG_WORDS];
  local bit gbuf_w[2][FV_RFG_WORDS];
  local logic [FV_RFR_W-1:0] rbuf[2][FV_RFR_ENTRIES];
  local bit rbuf_w[2][FV_RFR_ENTRIES];

  function new(virtual fv_rfn_if vif, fv_rfn_ut_trk trk);
    this.vif  = vif;
    this.trk  = trk;
    ready_pct = 100;
    free_cnt  = 2;
  endfunction

  task init();
    vif.hdr_ready <= 1'b0;
    vif.rel       <= 1'b0;
  endtask

  function bit idle();
    return owned.size() == 0;
  endfunction

  // Reset under traffic: both halves return to the producer (write half 0, free count 2), the
  // buffers are forgotten; the next header is that of MB `next` (hdr_cyc holds -1 for the MBs
  // discarded by the reset)
  function void reset(int next);
    wh        = 0;
    free_cnt  = 2;
    rel_now   = 1'b0;
    was_valid = 1'b0;
    owned.delete();
    rel_due.delete();
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < FV_RFB_WORDS; w++) sbuf_w[h][w] = 1'b0;
      for (int w = 0; w < FV_RFG_WORDS; w++) gbuf_w[h][w] = 1'b0;
      for (int w = 0; w < FV_RFR_ENTRIES; w++) rbuf_w[h][w] = 1'b0;
    end
    while (checked < next) begin
      hdr_cyc.push_back(-1);
      checked++;
    end
  endfunction

  // Two's-complement field value of width w as an int
  local static function int sx(logic [31:0] v, int w);
    return $signed(v << (32 - w)) >>> (32 - w);
  endfunction

  // Write legality under the ownership rules and the producer rule
  local function void check_write(string what, int h, int addr, int words);
    bit ok;
    ok = (h == wh && free_cnt >= 1 && !vif.hdr_valid) || (h == (wh ^ 1) && free_cnt == 2);
    if (ok && h != wh) next_half_writes++;
    if (!ok) begin
      fv_ut_report::error($sformatf(
                          {
                            "%s write to half %0d word %0d: write half %0d, free count %0d, ",
                            "header %s"
                          },
                          what,
                          h,
                          addr,
                          wh,
                          free_cnt,
                          vif.hdr_valid ? "offered" : "not offered"
                          ));
    end
    if (addr >= words) begin
      fv_ut_report::error($sformatf("%s write to word %0d of %0d", what, addr, words));
    end
  endfunction

  local function void sample_writes();
    int h;
    int a;
    if (vif.wr_en) begin
      h = int'(vif.wr_half);
      a = int'(vif.wr_addr);
      check_write("source", h, a, FV_RFB_WORDS);
      if (a < FV_RFB_WORDS) begin
        sbuf[h][a]   = vif.wr_data;
        sbuf_w[h][a] = 1'b1;
      end
    end
    if (vif.bw_en) begin
      h = int'(vif.bw_half);
      a = int'(vif.bw_addr);
      check_write("region", h, a, FV_RFG_WORDS);
      if (a < FV_RFG_WORDS) begin
        gbuf[h][a]   = vif.bw_data;
        gbuf_w[h][a] = 1'b1;
      end
    end
    if (vif.rw_en) begin
      h = int'(vif.rw_half);
      a = int'(vif.rw_addr);
      check_write("result", h, a, FV_RFR_ENTRIES);
      if (a < FV_RFR_ENTRIES) begin
        rbuf[h][a]   = vif.rw_data;
        rbuf_w[h][a] = 1'b1;
      end
    end
  endfunction

  local function string entry_diff(logic [FV_RFR_W-1:0] g, logic [FV_RFR_W-1:0] e);
    string s;
    s = $sformatf(
      "VLD %0d/%0d REG %0d/%0d MV (%0d,%0d)/(%0d,%0d) COST %0d/%0d",
      g[FV_RFR_VLD_LSB+:FV_RFR_VLD_W],
      e[FV_RFR_VLD_LSB+:FV_RFR_VLD_W],
      g[FV_RFR_REG_LSB+:FV_RFR_REG_W],
      e[FV_RFR_REG_LSB+:FV_RFR_REG_W],
      sx(
        32'(g[FV_RFR_MV_LSB+:FV_MV_W]), FV_MV_W
      ),
      sx(
        32'(g[FV_RFR_MV_LSB+FV_MV_Y_LSB+:FV_MV_W]), FV_MV_W
      ),
      sx(
        32'(e[FV_RFR_MV_LSB+:FV_MV_W]), FV_MV_W
      ),
      sx(
        32'(e[FV_RFR_MV_LSB+FV_MV_Y_LSB+:FV_MV_W]), FV_MV_W
      ),
      g[FV_RFR_COST_LSB+:FV_RFR_COST_W],
      e[FV_RFR_COST_LSB+:FV_RFR_COST_W]
    );
    for (int k = 0; k < 8; k++) begin
      s = {
        s,
        $sformatf(
          " NC%0d %0d/%0d",
          k,
          g[FV_RFR_NC_LSB+k*FV_RFR_NC_W+:FV_RFR_NC_W],
          e[FV_RFR_NC_LSB+k*FV_RFR_NC_W+:FV_RFR_NC_W]
        )
      };
    end
    return {s, " (got/expected)"};
  endfunction

  local function string header_diff(logic [FV_RFH_W-1:0] g, logic [FV_RFH_W-1:0] e);
    string s;
    s = "";
    if (g[FV_RFH_MBH_LSB+:FV_RFH_MBH_W] != e[FV_RFH_MBH_LSB+:FV_RFH_MBH_W]) s = {s, " MBH"};
    if (g[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W] != e[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W]) begin
      s = {
        s,
        $sformatf(
          " LUSE %0d/%0d", g[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W], e[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W]
        )
      };
    end
    for (int t = 0; t < 2; t++) begin
      if (g[FV_RFH_TYP_LSB+t*FV_RFH_TYP_W+:FV_RFH_TYP_W] !=
          e[FV_RFH_TYP_LSB+t*FV_RFH_TYP_W+:FV_RFH_TYP_W]) begin
        s = {
          s,
          $sformatf(
            " TYP[%0d] %0d/%0d",
            t,
            g[FV_RFH_TYP_LSB+t*FV_RFH_TYP_W+:FV_RFH_TYP_W],
            e[FV_RFH_TYP_LSB+t*FV_RFH_TYP_W+:FV_RFH_TYP_W]
          )
        };
      end
    end
    for (int l = 0; l < FV_NLIST; l++) begin
      if (g[FV_RFH_PMV_LSB+l*FV_RFH_PMV_W+:FV_RFH_PMV_W] !=
          e[FV_RFH_PMV_LSB+l*FV_RFH_PMV_W+:FV_RFH_PMV_W]) begin
        s = {s, $sformatf(" PMV[%0d]", l)};
      end
    end
    for (int r = 0; r < FV_NREGION; r++) begin
      if (g[FV_RFH_RVLD_LSB+r] != e[FV_RFH_RVLD_LSB+r]) begin
        s = {s, $sformatf(" RVLD[%0d] %0d/%0d", r, g[FV_RFH_RVLD_LSB+r], e[FV_RFH_RVLD_LSB+r])};
      end
      if (g[FV_RFH_RLST_LSB+r] != e[FV_RFH_RLST_LSB+r]) begin
        s = {s, $sformatf(" RLST[%0d] %0d/%0d", r, g[FV_RFH_RLST_LSB+r], e[FV_RFH_RLST_LSB+r])};
      end
      if (g[FV_RFH_RX_LSB+r*FV_RFH_RX_W+:FV_RFH_RX_W] !=
          e[FV_RFH_RX_LSB+r*FV_RFH_RX_W+:FV_RFH_RX_W]) begin
        s = {
          s,
          $sformatf(
            " RX[%0d] %0d/%0d",
            r,
            sx(
              32'(g[FV_RFH_RX_LSB+r*FV_RFH_RX_W+:FV_RFH_RX_W]), FV_RFH_RX_W
            ),
            sx(
              32'(e[FV_RFH_RX_LSB+r*FV_RFH_RX_W+:FV_RFH_RX_W]), FV_RFH_RX_W
            )
          )
        };
      end
      if (g[FV_RFH_RY_LSB+r*FV_RFH_RY_W+:FV_RFH_RY_W] !=
          e[FV_RFH_RY_LSB+r*FV_RFH_RY_W+:FV_RFH_RY_W]) begin
        s = {
          s,
          $sformatf(
            " RY[%0d] %0d/%0d",
            r,
            sx(
              32'(g[FV_RFH_RY_LSB+r*FV_RFH_RY_W+:FV_RFH_RY_W]), FV_RFH_RY_W
            ),
            sx(
              32'(e[FV_RFH_RY_LSB+r*FV_RFH_RY_W+:FV_RFH_RY_W]), FV_RFH_RY_W
            )
          )
        };
      end
    end
    return {s, " (got/expected)"};
  endfunction

  // Compares half h with the next MB at its header transfer
  local function void compare(int h);
    fv_rfn_ut_mb mb;
    if (checked >= trk.mbs.size()) begin
      fv_ut_report::error("header transfer with no MB expected");
      return;
    end
    mb = trk.mbs[checked];
    if (vif.hdr_data !== mb.header()) begin
      fv_ut_report::error(
        $sformatf("header of %s:%s", mb.describe(), header_diff(vif.hdr_data, mb.header())));
    end
    for (int w = 0; w < FV_RFB_WORDS; w++) begin
      if (!sbuf_w[h][w]) begin
        fv_ut_report::error($sformatf("source word %0d not written (%s)", w, mb.describe()));
      end else if (sbuf[h][w] !== mb.src[w]) begin
        fv_ut_report::error(
          $sformatf("source word %0d: %h, expected %h (%s)", w, sbuf[h][w], mb.src[w], mb.describe()
          ));
      end
    end
    for (int n = 0; n < mb.nwin; n++) begin
      for (int k = 0; k < UT_NB; k++) begin
        int a;
        a = n * UT_NB + k;
        if (!gbuf_w[h][a]) begin
          fv_ut_report::error($sformatf("region %0d block %0d not written (%s)", n, k, mb.describe()
                              ));
        end else if (gbuf[h][a] !== mb.block(n, k)) begin
          fv_ut_report::error($sformatf(
                              "region %0d block %0d (partition %0d, %0d list %0d) differs (%s)",
                              n,
                              k,
                              mb.blk_px(
                                n, k
                              ),
                              mb.blk_py(
                                n, k
                              ),
                              mb.win_list[n],
                              mb.describe()
                              ));
        end
      end
    end
    for (int l = 0; l < FV_NLIST; l++) begin
      if (mb.luse[l] || (l == 0 && mb.luse == 0)) begin
        for (int p = 0; p < 9; p++) begin
          int a;
          a = 9 * l + p;
          if (!rbuf_w[h][a]) begin
            fv_ut_report::error($sformatf("result entry %0d not written (%s)", a, mb.describe()));
          end else if (rbuf[h][a] !== mb.entry(l, p)) begin
            fv_ut_report::error(
              $sformatf(
              "result entry %0d of %s: %s", a, mb.describe(), entry_diff(rbuf[h][a], mb.entry(l, p))
              ));
          end
        end
      end
    end
    for (int w = 0; w < FV_RFB_WORDS; w++) sbuf_w[h][w] = 1'b0;
    for (int w = 0; w < FV_RFG_WORDS; w++) gbuf_w[h][w] = 1'b0;
    for (int w = 0; w < FV_RFR_ENTRIES; w++) rbuf_w[h][w] = 1'b0;
    hdr_cyc.push_back(trk.cyc);
    checked++;
  endfunction

  task step();
    bit xfer;
    if (was_valid && !was_ready && (!vif.hdr_valid || vif.hdr_data !== was_data)) begin
      fv_ut_report::error("header dropped or changed before its transfer");
    end
    was_valid = vif.hdr_valid;
    was_ready = vif.hdr_ready;
    was_data  = vif.hdr_data;
    sample_writes();
    xfer = vif.hdr_valid && vif.hdr_ready;
    if (xfer) begin
      compare(wh);
      owned.push_back(wh);
      rel_due.push_back(trk.cyc + longint'($urandom_range(0, rel_max)));
      wh = wh ^ 1;
    end
    if (rel_now) begin
      void'(owned.pop_front());
      void'(rel_due.pop_front());
    end
    free_cnt = free_cnt - (xfer ? 1 : 0) + (rel_now ? 1 : 0);
    if (free_cnt < 0) fv_ut_report::error("header transferred with no half free");
    if (owned.size() == 2) both_owned++;
    rel_now = owned.size() != 0 && rel_due[0] <= trk.cyc;
    vif.rel       <= rel_now;
    vif.hdr_ready <= $urandom_range(1, 100) <= ready_pct;
  endtask
endclass
