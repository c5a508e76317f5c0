// fv_mc_ut_belt: the belt's block-read port and lease release for mc (doc/interfaces.rst, Belt
// read ports, Lease interface; doc/refc.rst, Read pipeline). Takes requests with random
// readiness and answers each in request order with the FV_RD_BLK x FV_RD_BLK block of the
// padded reference picture at (4 PX, 4 PY), sampled at edge t + 7 (t + 8 at random, a fill
// write winning the arbitration). Leases are held by every MB of a P or B frame in coding
// order; every read belongs to the oldest unreleased MB and is checked against that MB's
// read plan (doc/mc.rst, Luma reads: list, PX, PY in job order), against its lease columns
// (16 (MBX - K) .. 16 (MBX + K) + 15) and its belt rows (16 BTOP .. 16 BTOP + ROWS - 1).
// Each release must name the oldest unreleased MB (TAG, POS), come after all its planned
// reads and every response, and never for an I-frame MB.
class fv_mc_ut_belt;
  virtual fv_mc_if vif;
  fv_mc_ut_cfg cfg;
  fv_mc_ut_mb held[$];  // leases in coding order
  // Responses owed: drive cycle, data, MB
  longint r_due[$];
  logic [FV_BRD_W-1:0] r_data[$];
  fv_mc_ut_mb r_mb[$];
  // Counts
  int n_rd;
  int n_rel;
  int n_slow;
  longint rel_gap_max;  // release edge minus last response edge
  longint rel_gap_sum;
  int n_rel_inter;

  function new(virtual fv_mc_if v, fv_mc_ut_cfg c);
    vif = v;
    cfg = c;
  endfunction

  // Mean cycles from an inter MB's last response to its release
  function real rel_gap_mean();
    return (n_rel_inter != 0) ? real'(rel_gap_sum) / real'(n_rel_inter) : 0.0;
  endfunction

  function void add(fv_mc_ut_mb mb);
    if (mb.leased()) held.push_back(mb);
  endfunction

  function bit busy();
    return held.size() != 0 || r_due.size() != 0;
  endfunction

  function void check_read(longint cyc, int l, int px, int py);
    fv_mc_ut_mb                mb;
    int                        k;
    int                        rows;
    int                        bt;
    int                        x0 = 4 * px;
    int                        y0 = 4 * py;
    string                     rq = $sformatf("block read L%0d (%0d, %0d)", l, px, py);
    logic       [FV_BRD_W-1:0] d = '0;
    n_rd++;
    if (held.size() == 0) begin
      fv_ut_report::error($sformatf("%s without a held lease", rq));
      return;
    end
    mb = held[0];
    if (!mb.inter()) fv_ut_report::error($sformatf("%s for intra %s", rq, mb.name()));
    else if (mb.n_rd >= mb.rd_list.size())
      fv_ut_report::error($sformatf(
                          "%s: %s has only %0d planned reads (motion%s)",
                          rq,
                          mb.name(),
                          mb.rd_list.size(),
                          mb.motion()
                          ));
    else if (mb.rd_list[mb.n_rd] != l || mb.rd_px[mb.n_rd] != px || mb.rd_py[mb.n_rd] != py)
      fv_ut_report::error($sformatf(
                          "%s of %s: read %0d of the plan is L%0d (%0d, %0d) (motion%s)",
                          rq,
                          mb.name(),
                          mb.n_rd,
                          mb.rd_list[mb.n_rd],
                          mb.rd_px[mb.n_rd],
                          mb.rd_py[mb.n_rd],
                          mb.motion()
                          ));
    if (l >= mb.frm.nlists())
      fv_ut_report::error($sformatf("%s: list unused by %s", rq, mb.name()));
    k    = GEO_K[mb.frm.kind()];
    rows = GEO_ROWS[mb.frm.kind()];
    bt   = mb.frm.btop(l, mb.mby);
    if (x0 < 16 * (mb.mbx - k) || x0 + FV_RD_BLK - 1 > 16 * (mb.mbx + k) + 15)
      fv_ut_report::error($sformatf("%s of %s outside the lease columns", rq, mb.name()));
    if (y0 < 16 * bt || y0 + FV_RD_BLK - 1 > 16 * bt + rows - 1)
      fv_ut_report::error($sformatf("%s of %s outside the belt rows", rq, mb.name()));
    mb.n_rd++;
    for (int j = 0; j < FV_RD_BLK; j++) begin
      for (int i = 0; i < FV_RD_BLK; i++) begin
        int p = (l < mb.frm.nlists()) ? mcut_luma(mb.frm.pic[l], x0 + i, y0 + j) : 0;
        d[8*(FV_RD_BLK*j+i)+:8] = 8'(unsigned'(p));
      end
    end
    begin
      // Driven in the cycle after edge t + 6 (t + 7 when slow), after the previous response
      longint due = cyc + longint'(BRD_LAT) - 1;
      if (fv_mc_ut_cfg::chance(cfg.brd_slow_pct)) begin
        due++;
        n_slow++;
      end
      if (r_due.size() != 0 && due <= r_due[r_due.size()-1]) due = r_due[r_due.size()-1] + 1;
      r_due.push_back(due);
      r_data.push_back(d);
      r_mb.push_back(mb);
    end
  endfunction

  function void check_release(longint cyc);
    logic       [FV_LSR_W-1:0] d = vif.rel_data;
    int                        tag = int'(d[FV_LSR_TAG_LSB+:FV_LSR_TAG_W]);
    int                        pos = int'(d[FV_LSR_POS_LSB+:FV_LSR_POS_W]);
    fv_mc_ut_mb                mb;
    n_rel++;
    if (held.size() == 0) begin
      fv_ut_report::error($sformatf("release of tag %0d pos %0d without a held lease", tag, pos));
      return;
    end
    mb       = held.pop_front();
    mb.t_rel = cyc;
    if (tag != mb.frm.tag || pos != mb.frm.w_mb * mb.mby + mb.mbx)
      fv_ut_report::error($sformatf(
                          "release of tag %0d pos %0d, oldest lease is %s", tag, pos, mb.name()));
    if (mb.n_rd != mb.rd_list.size())
      fv_ut_report::error(
        $sformatf("release of %s after %0d of %0d reads", mb.name(), mb.n_rd, mb.rd_list.size()));
    if (mb.n_resp != mb.rd_list.size())
      fv_ut_report::error(
        $sformatf(
        "release of %s after %0d of %0d responses", mb.name(), mb.n_resp, mb.rd_list.size()));
    if (mb.inter()) begin
      if (mb.t_last_resp >= cyc)
        fv_ut_report::error($sformatf("release of %s not after its last response", mb.name()));
      if (cyc - mb.t_last_resp > rel_gap_max) rel_gap_max = cyc - mb.t_last_resp;
      rel_gap_sum += cyc - mb.t_last_resp;
      n_rel_inter++;
    end
  endfunction

  task sample (longint cyc);
    if (vif.rel_valid) check_release(cyc);
    if (vif.brd_rvalid) begin
      fv_mc_ut_mb mb = r_mb.pop_front();
      mb.n_resp++;
      mb.t_last_resp = cyc;
    end
    if (vif.brd_valid && vif.brd_ready) begin
      logic [FV_BRQ_W-1:0] d = vif.brd_data;
      check_read(cyc, int'(d[FV_BRQ_LIST_LSB+:FV_BRQ_LIST_W]), int'($signed(
                 d[FV_BRQ_PX_LSB+:FV_BRQ_PX_W])), int'($signed(d[FV_BRQ_PY_LSB+:FV_BRQ_PY_W])));
    end
  endtask

  task drive(longint cyc);
    vif.brd_ready <= fv_mc_ut_cfg::chance(cfg.brd_ready_pct);
    if (r_due.size() != 0 && r_due[0] == cyc) begin
      vif.brd_rvalid <= 1'b1;
      vif.brd_rdata  <= r_data.pop_front();
      void'(r_due.pop_front());
    end else begin
      vif.brd_rvalid <= 1'b0;
    end
  endtask

  // Reset: leases and owed responses dropped (rfc is reset with the unit)
  function void flush();
    held.delete();
    r_due.delete();
    r_data.delete();
    r_mb.delete();
    vif.brd_rvalid <= 1'b0;
    vif.brd_ready  <= 1'b0;
  endfunction
endclass
