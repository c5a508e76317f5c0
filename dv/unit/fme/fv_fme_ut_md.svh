// fv_fme_ut_md: mode decision's side of the fractional-to-mode-decision handoff
// (doc/interfaces.rst, stage handoff and fractional to mode decision; doc/fme.rst, output
// handoff). Holds both halves of the FMB source buffer and the FMR result RAM, takes headers
// with ready_pct and releases each owned half, oldest first, 0 .. rel_max cycles after its
// header. Tracks fme's write half and free count from the transfers and releases and checks
// every write: only to half wh while the free count is at least 1 and no header is offered,
// and within the map; header valid and data held until the transfer; no strobe or valid
// unknown. At each header transfer the half is compared with the next MB: the FV_FMH header
// (every field), the 24 source words and the nine FV_FMR entries, each written since the half
// was last handed over (doc/fme.rst: fme writes every word and entry of each MB).
class fv_fme_ut_md;
  virtual fv_fme_if vif;
  fv_fme_ut_trk trk;
  int ready_pct;
  int rel_max;
  int checked;
  int both_owned;  // cycles in which md owns both halves
  int stalls;  // cycles with a header offered and not taken
  int mismatches;  // MBs with at least one differing entry
  local int wh;
  local int free_cnt;
  local int owned[$];
  local longint rel_due[$];
  local bit rel_now;
  local bit was_valid;
  local bit was_ready;
  local logic [FV_FMH_W-1:0] was_data;
  local logic [FV_BUF_W-1:0] sbuf[2][FV_FMB_WORDS];
  local bit sbuf_w[2][FV_FMB_WORDS];
  local logic [FV_FMR_W-1:0] rbuf[2][FV_FMR_ENTRIES];
  local bit rbuf_w[2][FV_FMR_ENTRIES];

  function new(virtual fv_fme_if vif, fv_fme_ut_trk trk);
    this.vif  = vif;
    this.trk  = trk;
    ready_pct = 100;
    free_cnt  = 2;
  endfunction

  task init();
    vif.md_hdr_ready <= 1'b0;
    vif.md_rel       <= 1'b0;
  endtask

  function bit idle();
    return owned.size() == 0;
  endfunction

  // Reset of the test: both halves return to fme, the buffers are forgotten; the next header
  // is that of MB `next`
  function void reset(int next);
    wh        = 0;
    free_cnt  = 2;
    rel_now   = 1'b0;
    was_valid = 1'b0;
    owned.delete();
    rel_due.delete();
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < FV_FMB_WORDS; w++) sbuf_w[h][w] = 1'b0;
      for (int w = 0; w < FV_FMR_ENTRIES; w++) rbuf_w[h][w] = 1'b0;
    end
    checked = next;
  endfunction

  // Two's-complement field value of width w as an int
  static function int sx(logic [31:0] v, int w);
    return $signed(v << (32 - w)) >>> (32 - w);
  endfunction

  static function string fmr_str(logic [FV_FMR_W-1:0] e);
    return $sformatf(
      "VLD %0d PD %0d MV0 (%0d,%0d) MV1 (%0d,%0d) COST %0d",
      e[FV_FMR_VLD_LSB+:FV_FMR_VLD_W],
      e[FV_FMR_PD_LSB+:FV_FMR_PD_W],
      sx(
        32'(e[FV_FMR_MV_LSB+:FV_MV_W]), FV_MV_W
      ),
      sx(
        32'(e[FV_FMR_MV_LSB+FV_MV_Y_LSB+:FV_MV_W]), FV_MV_W
      ),
      sx(
        32'(e[FV_FMR_MV_LSB+FV_FMR_MV_W+:FV_MV_W]), FV_MV_W
      ),
      sx(
        32'(e[FV_FMR_MV_LSB+FV_FMR_MV_W+FV_MV_Y_LSB+:FV_MV_W]), FV_MV_W
      ),
      e[FV_FMR_COST_LSB+:FV_FMR_COST_W]
    );
  endfunction

  // Write legality under the ownership rules of the stage handoff
  local function void check_write(string what, int h, int addr, int words);
    if (!(h == wh && free_cnt >= 1 && !vif.md_hdr_valid)) begin
      fv_ut_report::error($sformatf(
                          "%s write to half %0d word %0d: write half %0d, free count %0d, %s",
                          what,
                          h,
                          addr,
                          wh,
                          free_cnt,
                          vif.md_hdr_valid ? "header offered" : "no header offered"
                          ));
    end
    if (addr >= words) begin
      fv_ut_report::error($sformatf("%s write to word %0d of %0d", what, addr, words));
    end
  endfunction

  local function void sample_writes();
    int h;
    int a;
    if (vif.md_wr_en === 1'bx || vif.md_rw_en === 1'bx || vif.md_hdr_valid === 1'bx) begin
      fv_ut_report::error("an fme_md strobe or valid is unknown");
    end
    if (vif.md_wr_en) begin
      h = int'(vif.md_wr_half);
      a = int'(vif.md_wr_addr);
      check_write("FMB", h, a, FV_FMB_WORDS);
      if (a < FV_FMB_WORDS) begin
        sbuf[h][a]   = vif.md_wr_data;
        sbuf_w[h][a] = 1'b1;
      end
    end
    if (vif.md_rw_en) begin
      h = int'(vif.md_rw_half);
      a = int'(vif.md_rw_addr);
      check_write("FMR", h, a, FV_FMR_ENTRIES);
      if (a < FV_FMR_ENTRIES) begin
        rbuf[h][a]   = vif.md_rw_data;
        rbuf_w[h][a] = 1'b1;
      end
    end
  endfunction

  // Compares half h with the next MB at its header transfer
  local function void compare(int h);
    fv_fme_ut_mb mb;
    bit          bad;
    if (checked >= trk.mbs.size()) begin
      fv_ut_report::error("FV_FMH header transfer with no MB expected");
      return;
    end
    mb  = trk.mbs[checked];
    bad = 1'b0;
    if (vif.md_hdr_data !== mb.fmh()) begin
      fv_ut_report::error(
        $sformatf("FV_FMH header of %s: %h, expected %h", mb.describe(), vif.md_hdr_data, mb.fmh()
        ));
    end
    for (int w = 0; w < FV_FMB_WORDS; w++) begin
      if (!sbuf_w[h][w]) begin
        fv_ut_report::error($sformatf("FMB word %0d not written (%s)", w, mb.describe()));
      end else if (sbuf[h][w] !== mb.src[w]) begin
        fv_ut_report::error(
          $sformatf("FMB word %0d: %h, expected %h (%s)", w, sbuf[h][w], mb.src[w], mb.describe()));
      end
    end
    for (int p = 0; p < FV_FMR_ENTRIES; p++) begin
      if (!rbuf_w[h][p]) begin
        fv_ut_report::error($sformatf("FMR entry %0d not written (%s)", p, mb.describe()));
      end else if (rbuf[h][p] !== mb.fmr(p)) begin
        bad = 1'b1;
        fv_ut_report::error($sformatf(
                            "FMR entry %0d of %s: got %s, expected %s%s",
                            p,
                            mb.describe(),
                            fmr_str(
                              rbuf[h][p]
                            ),
                            fmr_str(
                              mb.fmr(p)
                            ),
                            (mb.fme_on != 0 && mb.luse != 0) ? $sformatf(
                              " (model CF L0 %0d cand %0d, CF L1 %0d cand %0d, bi %0d; CI %0d %0d)",
                              mb.fcost[0][p],
                              mb.fcand[0][p],
                              mb.fcost[1][p],
                              mb.fcand[1][p],
                              mb.bcost[p],
                              mb.cost[0][p],
                              mb.cost[1][p]
                            ) : ""
                            ));
      end
    end
    if (bad) mismatches++;
    for (int w = 0; w < FV_FMB_WORDS; w++) sbuf_w[h][w] = 1'b0;
    for (int w = 0; w < FV_FMR_ENTRIES; w++) rbuf_w[h][w] = 1'b0;
    trk.md_xfer[checked] = trk.cyc;
    checked++;
  endfunction

  task step();
    bit xfer;
    if (was_valid && !was_ready && (!vif.md_hdr_valid || vif.md_hdr_data !== was_data)) begin
      fv_ut_report::error("FV_FMH header dropped or changed before its transfer");
    end
    if (vif.md_hdr_valid && checked < trk.mbs.size() && trk.md_offer[checked] < 0) begin
      trk.md_offer[checked] = trk.cyc;
    end
    if (vif.md_hdr_valid && !vif.md_hdr_ready) stalls++;
    was_valid = vif.md_hdr_valid;
    was_ready = vif.md_hdr_ready;
    was_data  = vif.md_hdr_data;
    sample_writes();
    xfer = vif.md_hdr_valid && vif.md_hdr_ready;
    if (xfer) begin
      if (free_cnt < 1) fv_ut_report::error("FV_FMH header transferred with no half free");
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
    if (owned.size() == 2) both_owned++;
    rel_now = owned.size() != 0 && rel_due[0] <= trk.cyc;
    vif.md_rel       <= rel_now;
    vif.md_hdr_ready <= $urandom_range(1, 100) <= ready_pct;
  endtask
endclass
