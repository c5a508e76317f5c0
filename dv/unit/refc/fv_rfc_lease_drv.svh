// fv_rfc_lease_drv: the coarse search, refinement, mode decision and motion compensation side
// of the unit (doc/interfaces.rst, Lease interface): acquires a lease for every MB of a P or B
// frame in coding order after its MB command, each after a random delay, holds it a random
// time while random block reads (three ports) and subsampled reads lie inside the MB's lease
// columns and belt rows, and releases the leases in coding order once their reads are
// answered. Checks at every grant: fewer than FV_LEASE_DEPTH leases held, every held lease of
// the same segment (doc/refc.rst, Read context), and the entry rule of doc/belt.rst: every
// in-frame tile column of the lease has all its fill reads returned (frames not aborted).
class fv_rfc_lease_drv;
  virtual fv_rfc_if vif;
  fv_rfc_brd_port bport[3];
  fv_rfc_srd_port sport;
  fv_rfc_mb unleased[$];  // commanded, no lease yet
  fv_rfc_mb held[$];  // granted, not released
  bit acq_on;
  int acq_wait = -1;
  // Settings
  int acq_max = 24;  // acquire delay, cycles
  int acq_long_pct = 3;  // share of acquires delayed by up to 400 cycles
  int hold_min = 4;
  int hold_max = 160;
  int brd_pct = 25;  // per idle port and cycle
  int srd_pct = 30;
  int edge_pct = 30;  // reads placed at the lease or belt edges
  bit srd_partial;  // subsampled reads partly outside a short lease
  // Counts
  int n_grant;
  int n_rel;
  int max_held;
  int n_rd_old;  // reads of a segment whose successor fills
  int n_rd_old_wr[2];  // ... issued after the successor's first tile was written (P, B)
  // Read context (doc/refc.rst, Read context): segment of the latest grant and the rightmost
  // lease column H granted in it
  fv_rfc_seg ctx_seg;
  int ctx_h;

  function new(virtual fv_rfc_if vif);
    this.vif = vif;
    for (int p = 0; p < 3; p++) bport[p] = new(vif, p);
    sport       = new(vif);
    srd_partial = $test$plusargs("srd_partial");
  endfunction

  function void set_ideal(bit ideal);
    acq_max      = ideal ? 0 : 24;
    acq_long_pct = ideal ? 0 : 3;
    hold_min     = ideal ? 1 : 4;
    hold_max     = ideal ? 1 : 160;
    brd_pct      = ideal ? 0 : 25;
    srd_pct      = ideal ? 0 : 30;
  endfunction

  // Reset in the middle of traffic: leases, requests and responses expected are dropped
  function void flush();
    unleased.delete();
    held.delete();
    acq_on   = 1'b0;
    acq_wait = -1;
    ctx_seg  = null;
    ctx_h    = 0;
    for (int p = 0; p < 3; p++) bport[p].flush();
    sport.flush();
    vif.lease_valid <= 1'b0;
    vif.rel_valid   <= 1'b0;
    vif.brd_valid   <= '0;
    vif.srd_valid   <= 1'b0;
  endfunction

  function bit busy();
    return unleased.size() != 0 || held.size() != 0;
  endfunction

  // A random value in lo .. hi, at one of the ends with probability edge_pct
  function int pick(int lo, int hi);
    if (hi <= lo) return lo;
    if ($urandom_range(0, 99) < edge_pct) return ($urandom_range(0, 1) != 0) ? hi : lo;
    return lo + $urandom_range(0, hi - lo);
  endfunction

  function void grant(longint cyc);
    fv_rfc_mb mb = unleased.pop_front();
    int       kb = mb.seg.kb;
    int       k = GEO_K[kb];
    if (held.size() >= FV_LEASE_DEPTH) begin
      fv_ut_report::error($sformatf("lease of %s granted with %0d held", mb.name(), held.size()));
    end
    foreach (held[i]) begin
      if (held[i].seg != mb.seg) begin
        fv_ut_report::error($sformatf(
                            "lease of %s (segment %0d) granted while %s of segment %0d %s"
                            , mb.name(),
                            mb.seg.idx,
                            held[i].name(),
                            held[i].seg.idx,
                            "holds its lease"
                            ));
        break;
      end
    end
    if (!mb.pic.aborted && !mb.seg.cols_filled(mb.mbx - k, mb.mbx + k)) begin
      fv_ut_report::error($sformatf(
                          "entry rule: lease of %s granted before tile columns %0d .. %0d%s"
                          , mb.name(),
                          mb.mbx - k,
                          mb.mbx + k,
                          " were fetched"
                          ));
    end
    if (mb.seg != ctx_seg || mb.mbx + k > ctx_h) ctx_h = mb.mbx + k;
    ctx_seg      = mb.seg;
    mb.granted   = 1'b1;
    mb.grant_cyc = cyc;
    mb.rel_cyc   = cyc + longint'($urandom_range(hold_min, hold_max));
    held.push_back(mb);
    if (held.size() > max_held) max_held = held.size();
    mb.pic.n_granted++;
    n_grant++;
    acq_on = 1'b0;
  endfunction

  // Left bound at a release (doc/refc.rst, Release): a bottom-row MB advances it by one, the
  // segment's last MB to the next segment's base
  function void move_bound(fv_rfc_mb mb);
    fv_rfc_seg s = mb.seg;
    int        n = s.pic.w_mb + 2 * GEO_K[s.kb];
    if (mb == mb.pic.mbs[s.first_mb+s.n_mb-1]) begin
      ring_lpos = s.base + longint'(n);
    end else if (RIT || mb.mby == s.gy0 + s.rows - 1) begin
      s.xb++;
      ring_lpos = s.base + longint'(s.xb);
    end
  endfunction

  task sample (longint cyc);
    if (vif.lease_valid && vif.lease_ready) grant(cyc);
    for (int p = 0; p < 3; p++) bport[p].sample(cyc);
    sport.sample(cyc);
  endtask

  function void issue_reads(longint cyc);
    fv_rfc_mb cand[$];
    foreach (held[i]) if (cyc + 1 < held[i].rel_cyc) cand.push_back(held[i]);
    if (cand.size() == 0) return;
    for (int p = 0; p < 3; p++) begin
      if (bport[p].idle() && $urandom_range(0, 99) < brd_pct) begin
        fv_rfc_mb mb = cand[$urandom_range(0, cand.size() - 1)];
        int       kb = mb.seg.kb;
        int       k = GEO_K[kb];
        int       l = $urandom_range(0, mb.seg.nl - 1);
        int       bt = 16 * mb.btop[l];
        int       px = pick(4 * (mb.mbx - k), (16 * (mb.mbx + k) + 16 - FV_RD_BLK) / 4);
        int       py = pick(bt / 4, (bt + GEO_ROWS[kb] - FV_RD_BLK) / 4);
        bport[p].issue(mb, l, px, py);
        if (mb.seg.idx < fill_seg_latest) n_rd_old++;
        if (mb.seg.idx < fill_wr_seg_latest) n_rd_old_wr[kb]++;
      end
    end
    if (sport.idle() && $urandom_range(0, 99) < srd_pct) begin
      fv_rfc_mb mb = cand[$urandom_range(0, cand.size() - 1)];
      int       kb = mb.seg.kb;
      int       k = GEO_K[kb];
      int       l = $urandom_range(0, mb.seg.nl - 1);
      int       bt = 16 * mb.btop[l];
      int       lo = mb.mbx - k;
      int       hi = mb.mbx + k - FV_SRD_PARTS + 1;
      int       spy                                           [FV_SRD_PARTS];
      int       spx;
      // Fewer lease columns than elements (sensor-node B): no request lies wholly inside the
      // lease; doc/refc.rst reads the elements inside the live columns L .. H and returns
      // zero for the others. Such requests (covering the lease) are issued only with
      // +srd_partial.
      if (hi < lo) begin
        if (!srd_partial) return;
        hi = lo;
        lo = mb.mbx + k - FV_SRD_PARTS + 1;
      end
      spx = pick(lo, hi);
      for (int e = 0; e < FV_SRD_PARTS; e++) begin
        spy[e] = pick(bt / 8, (bt + GEO_ROWS[kb]) / 8 - 1);
      end
      sport.issue(mb, l, spx, spy);
      if (mb.seg.idx < fill_seg_latest) n_rd_old++;
      if (mb.seg.idx < fill_wr_seg_latest) n_rd_old_wr[kb]++;
    end
  endfunction

  task drive(longint cyc);
    logic [2:0]               valid;
    logic [2:0][FV_BRQ_W-1:0] data;
    // Context of this cycle: a release driven now moves L at the edge that ends it
    if (ctx_seg != null) begin
      sport.ctx_l = ctx_seg.xb - GEO_K[ctx_seg.kb];
      sport.ctx_h = ctx_h;
    end
    // Acquire: the oldest MB without a lease, after a random delay
    if (!acq_on && unleased.size() != 0) begin
      if (acq_wait < 0) begin
        acq_wait = ($urandom_range(0, 99) < acq_long_pct) ? $urandom_range(0, 400) :
          $urandom_range(0, acq_max);
      end
      if (acq_wait == 0) begin
        vif.lease_valid <= 1'b1;
        vif.lease_data  <= unleased[0].lsq();
        acq_on   = 1'b1;
        acq_wait = -1;
      end else begin
        acq_wait--;
        vif.lease_valid <= 1'b0;
      end
    end else if (!acq_on) begin
      vif.lease_valid <= 1'b0;
    end
    // Release: the oldest lease, once its hold time is over and its reads are answered
    if (held.size() != 0 && cyc + 1 >= held[0].rel_cyc && held[0].outstanding == 0) begin
      fv_rfc_mb mb = held.pop_front();
      vif.rel_valid <= 1'b1;
      vif.rel_data  <= mb.lsr();
      mb.released = 1'b1;
      mb.pic.n_released++;
      move_bound(mb);
      n_rel++;
    end else begin
      vif.rel_valid <= 1'b0;
    end
    issue_reads(cyc);
    for (int p = 0; p < 3; p++) begin
      bport[p].drive();
      valid[p] = bport[p].cur_valid;
      data[p]  = bport[p].cur_data;
    end
    vif.brd_valid <= valid;
    vif.brd_data  <= data;
    sport.drive();
  endtask
endclass
