// fv_ime_ut_rfn: the refinement side of ime_rfn_rec (doc/interfaces.rst, coarse search to
// refinement). ready is random with ready_pct, independent of valid. Each record transfer is
// compared field by field with the expected record of the next MB the unit accepted (MBH,
// SLOT, LUSE, PMV, CTR, CVLD, CMV, CCOST; doc/ime.rst, FV_IRC fields as delivered); valid and
// data must hold until the transfer. A record that becomes valid is the one of the scanned MB
// (P and B). The cycle each record becomes valid is kept; with `measure` set, the intervals
// between consecutive records of the same frame and kind are collected for the cycle count.
class fv_ime_ut_rfn;
  virtual fv_ime_if vif;
  fv_ime_ut_trk trk;
  int ready_pct;
  int records;
  int field_errors;
  bit measure;
  // Interval statistics per kind (0 P, 1 B, 2 I)
  int meas_n[3];
  longint meas_sum[3];
  int meas_min[3];
  int meas_max[3];
  int meas_bad[3];  // intervals that differ from the count of doc/ime.rst
  int ties_cost;  // lists whose BEST1 and BEST2 have the same cost (the key decides)
  int ties_dist;  // ... and the same distance from the predictor (mv.y, mv.x decide)
  local bit prev_valid;
  local bit prev_xfer;
  local logic [FV_IRC_W-1:0] prev_data;
  local fv_ime_ut_mb prev_loaded;

  function new(virtual fv_ime_if vif, fv_ime_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
    for (int k = 0; k < 3; k++) meas_min[k] = 1 << 30;
  endfunction

  // Reset: the record in flight is discarded
  function void reset();
    prev_valid  = 1'b0;
    prev_xfer   = 1'b0;
    prev_loaded = null;
  endfunction

  task init();
    vif.rec_ready <= 1'b0;
  endtask

  // Cycle count of doc/ime.rst (cycle count) for a P or B MB (an I MB: one record every 3)
  static function int count(bit b);
    if (b) return 2 * ((7 + UT_SRD_LAT) + 9 + UT_E_B) + (8 + UT_LOG2_NPE);
    return (7 + UT_SRD_LAT) + 9 + UT_E_P + (8 + UT_LOG2_NPE);
  endfunction

  local function void compare_field(string name, int w, int lsb, logic [FV_IRC_W-1:0] got,
                                    logic [FV_IRC_W-1:0] exp, fv_ime_ut_mb mb);
    logic [63:0] g;
    logic [63:0] e;
    g = 64'(got >> lsb) & ((64'd1 << w) - 1);
    e = 64'(exp >> lsb) & ((64'd1 << w) - 1);
    if (g !== e) begin
      field_errors++;
      fv_ut_report::error($sformatf("record %s = %h, expected %h (%s)", name, g, e, mb.describe()));
    end
  endfunction

  static function int comp(logic [FV_MV_W-1:0] c);
    return int'({{(32 - FV_MV_W) {c[FV_MV_W-1]}}, c});
  endfunction

  // list >= 0: a candidate MV of that list, described with the model's cost of the MV found
  local function void compare_mv(string name, int lsb, logic [FV_IRC_W-1:0] got,
                                 logic [FV_IRC_W-1:0] exp, fv_ime_ut_mb mb, int list);
    int    gx;
    int    gy;
    int    ex;
    int    ey;
    string c;
    gx = comp(got[lsb+:FV_MV_W]);
    gy = comp(got[lsb+FV_MV_Y_LSB+:FV_MV_W]);
    ex = comp(exp[lsb+:FV_MV_W]);
    ey = comp(exp[lsb+FV_MV_Y_LSB+:FV_MV_W]);
    if (gx != ex || gy != ey) begin
      field_errors++;
      c = "";
      if (list >= 0) begin
        c = $sformatf(
          "; the model's cost of the MV found is %0d",
          imeut_cost(
            mb.frame.id, list, mb.mbx, mb.mby, mb.qp, mb.pmv_x[list], mb.pmv_y[list], gx, gy
          )
        );
      end
      fv_ut_report::error(
        $sformatf(
        "record %s = (%0d, %0d), expected (%0d, %0d)%s (%s)", name, gx, gy, ex, ey, c, mb.describe()
        ));
    end
  endfunction

  local function void count_ties(fv_ime_ut_mb mb);
    int d[2];
    for (int l = 0; l < FV_NLIST; l++) begin
      if (!mb.luse[l] || mb.ccost[2*l] != mb.ccost[2*l+1]) continue;
      ties_cost++;
      for (int k = 0; k < 2; k++) begin
        d[k] = ((mb.cmv_x[2*l+k] > mb.pmv_x[l]) ? mb.cmv_x[2*l+k] - mb.pmv_x[l] :
                mb.pmv_x[l] - mb.cmv_x[2*l+k]) + ((mb.cmv_y[2*l+k] > mb.pmv_y[l]) ?
                mb.cmv_y[2*l+k] - mb.pmv_y[l] : mb.pmv_y[l] - mb.cmv_y[2*l+k]);
      end
      if (d[0] == d[1]) ties_dist++;
    end
  endfunction

  local function void check(logic [FV_IRC_W-1:0] got, fv_ime_ut_mb mb);
    logic [FV_IRC_W-1:0] exp;
    exp = mb.expected();
    count_ties(mb);
    compare_field("MBH", FV_IRC_MBH_W, FV_IRC_MBH_LSB, got, exp, mb);
    compare_field("SLOT", FV_IRC_SLOT_W, FV_IRC_SLOT_LSB, got, exp, mb);
    compare_field("LUSE", FV_IRC_LUSE_W, FV_IRC_LUSE_LSB, got, exp, mb);
    for (int l = 0; l < FV_NLIST; l++) begin
      compare_mv($sformatf("PMV[%0d]", l), FV_IRC_PMV_LSB + l * FV_IRC_PMV_W, got, exp, mb, -1);
      compare_mv($sformatf("CTR[%0d]", l), FV_IRC_CTR_LSB + l * FV_IRC_CTR_W, got, exp, mb, -1);
    end
    for (int e = 0; e < 4; e++) begin
      compare_field($sformatf("CVLD[%0d]", e), FV_IRC_CVLD_W, FV_IRC_CVLD_LSB + e * FV_IRC_CVLD_W,
                    got, exp, mb);
      compare_mv($sformatf("CMV[%0d]", e), FV_IRC_CMV_LSB + e * FV_IRC_CMV_W, got, exp, mb, e / 2);
      compare_field($sformatf("CCOST[%0d]", e), FV_IRC_CCOST_W,
                    FV_IRC_CCOST_LSB + e * FV_IRC_CCOST_W, got, exp, mb);
    end
    if (got !== exp && field_errors == 0) begin
      fv_ut_report::error($sformatf("record %h, expected %h (%s)", got, exp, mb.describe()));
    end
  endfunction

  local function void loaded();
    fv_ime_ut_mb mb;
    int          kind;
    // The record belongs to the oldest accepted MB without a loaded record
    for (int i = 0; i < trk.acc_q.size(); i++) begin
      if (trk.acc_q[i].load_cyc < 0) begin
        mb = trk.acc_q[i];
        break;
      end
    end
    if (mb == null) begin
      fv_ut_report::error("record valid without an accepted MB");
      return;
    end
    mb.load_cyc = trk.cyc;
    if (mb.inter()) begin
      if (trk.scan_q.size() == 0 || trk.scan_q[0] != mb) begin
        fv_ut_report::error($sformatf("record of an MB without a granted lease (%s)", mb.describe()
                            ));
      end else begin
        void'(trk.scan_q.pop_front());
      end
    end
    kind = mb.ft == FT_P ? 0 : (mb.ft == FT_B ? 1 : 2);
    if (measure && prev_loaded != null && prev_loaded.frame == mb.frame && mb.pos >= 1) begin
      int d;
      d = int'(mb.load_cyc - prev_loaded.load_cyc);
      meas_n[kind]++;
      meas_sum[kind] += longint'(d);
      if (d < meas_min[kind]) meas_min[kind] = d;
      if (d > meas_max[kind]) meas_max[kind] = d;
      if (d != ((kind == 2) ? 3 : count(kind == 1))) meas_bad[kind]++;
    end
    prev_loaded = mb;
  endfunction

  task step();
    bit xfer;
    xfer = vif.rec_valid && vif.rec_ready;
    if (prev_valid && !prev_xfer) begin
      if (!vif.rec_valid) fv_ut_report::error("ime_rfn_rec_valid dropped before the transfer");
      else if (vif.rec_data !== prev_data)
        fv_ut_report::error("ime_rfn_rec_data changed before the transfer");
    end
    if (vif.rec_valid && (!prev_valid || prev_xfer)) loaded();
    if (xfer) begin
      fv_ime_ut_mb mb;
      if (trk.acc_q.size() == 0) begin
        fv_ut_report::error("record transfer without an accepted MB");
      end else begin
        mb           = trk.acc_q.pop_front();
        field_errors = 0;
        check(vif.rec_data, mb);
        records++;
        mb.frame.done++;
        if (mb.inter()) trk.leases_held--;
        trk.wb_q.push_back(mb);
      end
    end
    prev_valid = vif.rec_valid;
    prev_xfer  = xfer;
    prev_data  = vif.rec_data;
    vif.rec_ready <= $urandom_range(1, 100) <= ready_pct;
  endtask
endclass
