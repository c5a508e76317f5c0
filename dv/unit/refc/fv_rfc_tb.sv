// fv_rfc_tb: unit test of fv_rfc, the sliding reference cache, in the configuration of the
// build (fv_rfc_multicam.f or fv_rfc_sensor.f), written from doc/refc.rst, doc/belt.rst and
// doc/interfaces.rst. Phase 1 (+rounds=N, default 3): frames P, I, B, P (P, I, B, B in odd
// rounds) on two channels of different sizes, random belt offsets per group, MB commands in
// coding order (wavefront or rows in turn), leases acquired and released in coding order with
// random delays, random block and subsampled reads inside each lease, a memory model with
// random latency, gaps and back-pressure. Reset phase: a P and a B frame, reset after a
// random number of leases. Phase 2: a P frame aborted after some leases (drains to idle),
// then a B frame. Phase 3: ideal memory and leases (P and B frames): cycles per tile column
// (first beat of column 1 to first beat of the last column) against the column budget.
// Every read is checked against the testbench's padded reference frames, every fill read
// against the fill order; rfc_idle must rise after each phase. +srd_partial: subsampled reads
// of sensor-node B leases partly outside the lease (elements outside the live columns must
// read zero, and some must occur). Cycle watchdog.
module fv_rfc_tb;
  import fv_ut_pkg::*;
  import fv_rfc_ut_pkg::*;

  localparam int WATCHDOG = 3000000;  // cycles
  localparam int IDLE_WAIT = 200;  // cycles from the last release to rfc_idle

  logic            clk;
  logic            rst_n;
  longint          cyc;
  fv_rfc_mem       mem;
  fv_rfc_lease_drv lsd;
  fv_rfc_sch_drv   sch;
  bit              run_env = 1'b0;
  bit              reset_req = 1'b0;  // reset the unit at the next edge (reset_phase)
  int              idle_bad;

  fv_rfc_if vif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_rfc #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .P_SR_X          (CFG_P_SR_X),
    .P_SR_Y          (CFG_P_SR_Y),
    .B_SR_X          (CFG_B_SR_X),
    .B_SR_Y          (CFG_B_SR_Y),
    .IME_CAND        (CFG_IME_CAND),
    .RFC_BANKS       (CFG_RFC_BANKS),
    .BELT_BYTES      (CFG_BELT_BYTES),
    .P_BELT_ROWS     (CFG_P_BELT_ROWS),
    .P_BELT_COLS     (CFG_P_BELT_COLS),
    .B_BELT_ROWS     (CFG_B_BELT_ROWS),
    .B_BELT_COLS     (CFG_B_BELT_COLS),
    .GROUP_ROWS      (CFG_GROUP_ROWS),
    .GROUP_SKEW      (CFG_GROUP_SKEW),
    .ROWS_IN_TURN    (CFG_ROWS_IN_TURN),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .AXI_ID_W        (CFG_AXI_ID_W),
    .MAX_RD_OUT      (CFG_MAX_RD_OUT),
    .MAX_WR_OUT      (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (vif.ftab),
    .sch_ftab_vld       (vif.ftab_vld),
    .sch_abort          (vif.abort_tag),
    .sch_rfc_mbc_valid  (vif.mbc_valid),
    .sch_rfc_mbc_ready  (vif.mbc_ready),
    .sch_rfc_mbc_data   (vif.mbc_data),
    .sch_rfc_grp_valid  (vif.grp_valid),
    .sch_rfc_grp_ready  (vif.grp_ready),
    .sch_rfc_grp_data   (vif.grp_data),
    .ime_rfc_lease_valid(vif.lease_valid),
    .ime_rfc_lease_ready(vif.lease_ready),
    .ime_rfc_lease_data (vif.lease_data),
    .mc_rfc_rel_valid   (vif.rel_valid),
    .mc_rfc_rel_data    (vif.rel_data),
    .ime_rfc_srd_valid  (vif.srd_valid),
    .ime_rfc_srd_ready  (vif.srd_ready),
    .ime_rfc_srd_data   (vif.srd_data),
    .ime_rfc_srd_rvalid (vif.srd_rvalid),
    .ime_rfc_srd_rdata  (vif.srd_rdata),
    .rfn_rfc_brd_valid  (vif.brd_valid[0]),
    .rfn_rfc_brd_ready  (vif.brd_ready[0]),
    .rfn_rfc_brd_data   (vif.brd_data[0]),
    .rfn_rfc_brd_rvalid (vif.brd_rvalid[0]),
    .rfn_rfc_brd_rdata  (vif.brd_rdata[0]),
    .md_rfc_brd_valid   (vif.brd_valid[1]),
    .md_rfc_brd_ready   (vif.brd_ready[1]),
    .md_rfc_brd_data    (vif.brd_data[1]),
    .md_rfc_brd_rvalid  (vif.brd_rvalid[1]),
    .md_rfc_brd_rdata   (vif.brd_rdata[1]),
    .mc_rfc_brd_valid   (vif.brd_valid[2]),
    .mc_rfc_brd_ready   (vif.brd_ready[2]),
    .mc_rfc_brd_data    (vif.brd_data[2]),
    .mc_rfc_brd_rvalid  (vif.brd_rvalid[2]),
    .mc_rfc_brd_rdata   (vif.brd_rdata[2]),
    .fill_mem_ar_valid  (vif.ar_valid),
    .fill_mem_ar_ready  (vif.ar_ready),
    .fill_mem_ar_data   (vif.ar_data),
    .mem_fill_r_valid   (vif.r_valid),
    .mem_fill_r_ready   (vif.r_ready),
    .mem_fill_r_data    (vif.r_data),
    .mem_fill_r_last    (vif.r_last),
    .mem_fill_r_resp    (vif.r_resp),
    .rfc_sch_fill_valid (vif.fill_valid),
    .rfc_sch_fill_tag   (vif.fill_tag),
    .rfc_idle           (vif.idle)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf(
                       "watchdog expired: %0d events, %0d commands, %0d leases, %s",
                       sch.ev_sent,
                       sch.mb_sent,
                       lsd.n_grant,
                       $sformatf(
                         "%0d releases, %0d fill reads", lsd.n_rel, mem.n_ar
                       )
                       ));
  end

  // Every component samples the signals before the edge, then drives the next cycle
  initial begin
    cyc      = 0;
    idle_bad = 0;
    forever begin
      @(posedge clk);
      if (!run_env) continue;
      cyc++;
      mem.sample(cyc);
      lsd.sample(cyc);
      sch.sample(cyc);
      // rfc_idle is low while a lease is held (one cycle of slack for the release edge)
      if (vif.idle && lsd.held.size() != 0) idle_bad++;
      else idle_bad = 0;
      if (idle_bad > 1) fv_ut_report::error("rfc_idle high while a lease is held");
      // ... and while a fill read has data to return
      if (vif.idle && mem.rd_addr.size() != 0 && mem.rd_due[0] + 1 < cyc) begin
        fv_ut_report::error("rfc_idle high with a fill read outstanding");
      end
      sch.drive(cyc);
      lsd.drive(cyc);
      mem.drive(cyc);
      if (reset_req) begin
        // Each component drops its valids itself: the signals it drives are written by it only
        rst_n <= 1'b0;
        sch.flush();
        lsd.flush();
        mem.flush();
        reset_req = 1'b0;
        run_env   = 1'b0;
      end
    end
  end

  // Writes the table entries of a phase's frames (valid low while an entry changes)
  task automatic load_ftab(fv_rfc_pic pics[$]);
    logic [FV_TAG_N*FV_FTB_W-1:0] tab = vif.ftab;
    logic [         FV_TAG_N-1:0] vld = vif.ftab_vld;
    foreach (pics[i]) vld[pics[i].tag] = 1'b0;
    vif.ftab_vld <= vld;
    @(posedge clk);
    foreach (pics[i]) tab[pics[i].tag*FV_FTB_W+:FV_FTB_W] = pics[i].ftb();
    vif.ftab <= tab;
    @(posedge clk);
    foreach (pics[i]) vld[pics[i].tag] = 1'b1;
    vif.ftab_vld <= vld;
    @(posedge clk);
  endtask

  // Queues a phase's frames, waits until every MB is released and the unit is idle, then
  // checks that every segment of a frame not aborted got all its fill reads
  task automatic run_phase(string name, fv_rfc_pic pics[$]);
    longint t0 = cyc;
    int     n_exp = 0;
    int     ar0 = mem.n_ar;
    int     idle_wait = 0;
    load_ftab(pics);
    foreach (pics[i]) begin
      sch.add_pic(pics[i]);
      if (pics[i].ft != FT_I) foreach (pics[i].segs[s]) mem.add_seg(pics[i].segs[s]);
      $display("%s: tag %0d ch %0d %s frame %0d x %0d MBs, %0d segments", name, pics[i].tag,
               pics[i].ch, pics[i].kind(), pics[i].w_mb, pics[i].h_mb, pics[i].segs.size());
    end
    while (sch.busy() || lsd.busy() || mem.busy()) @(posedge clk);
    while (!vif.idle && idle_wait < IDLE_WAIT) begin
      @(posedge clk);
      idle_wait++;
    end
    if (!vif.idle)
      fv_ut_report::error(
        $sformatf("%s: rfc_idle low %0d cycles after the last %s", name, IDLE_WAIT, "release"));
    foreach (pics[i]) begin
      if (pics[i].ft == FT_I) continue;
      foreach (pics[i].segs[s]) begin
        fv_rfc_seg seg = pics[i].segs[s];
        if (pics[i].aborted) continue;
        n_exp += seg.exp_addr.size();
        if (!seg.reads_complete() || !seg.cols_filled(0, pics[i].w_mb - 1)) begin
          fv_ut_report::error($sformatf(
                              "%s: segment %0d: %0d of %0d fill reads issued",
                              name,
                              seg.idx,
                              seg.exp_ptr,
                              seg.exp_addr.size()
                              ));
        end
      end
    end
    $display("%s: %0d cycles, %0d fill reads (%0d expected outside aborted frames, %0d %s", name,
             cyc - t0, mem.n_ar - ar0, n_exp, mem.n_drop, "dropped in total)");
    // Nothing moves while idle
    repeat (20) @(posedge clk);
    if (!vif.idle || vif.ar_valid)
      fv_ut_report::error($sformatf("%s: unit not idle at rest", name));
  endtask

  // Queues a phase's frames and resets the unit once n_grant leases have been granted in all;
  // after the reset the unit must be idle with nothing queued
  task automatic reset_phase(fv_rfc_pic pics[$], int n_grant);
    load_ftab(pics);
    foreach (pics[i]) begin
      sch.add_pic(pics[i]);
      foreach (pics[i].segs[s]) mem.add_seg(pics[i].segs[s]);
    end
    while (lsd.n_grant < n_grant) @(posedge clk);
    $display("reset at %0t: after %0d leases, %0d fill reads taken, %0d in flight, %0d %s", $time,
             lsd.n_grant, mem.n_ar, mem.rd_addr.size(), lsd.held.size(), "leases held");
    // The reset is applied by the component loop after its own drives of the edge
    reset_req = 1'b1;
    while (run_env) @(posedge clk);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!vif.idle || vif.ar_valid || vif.lease_ready || !vif.mbc_ready || !vif.grp_ready) begin
      fv_ut_report::error($sformatf(
                          "reset: idle %0d, ar_valid %0d, lease_ready %0d %s",
                          vif.idle,
                          vif.ar_valid,
                          vif.lease_ready,
                          "after the reset"
                          ));
    end
    run_env = 1'b1;
  endtask

  // Cycles per tile column of the phase's segments (ideal memory and leases)
  task automatic report_perf(fv_rfc_pic pics[$]);
    foreach (pics[i]) begin
      real sum = 0.0;
      int  n = 0;
      real worst = 0.0;
      if (pics[i].w_mb < 3) continue;
      foreach (pics[i].segs[s]) begin
        fv_rfc_seg seg = pics[i].segs[s];
        int        w = pics[i].w_mb;
        real       cpc = real'(seg.col_beat0[w-1] - seg.col_beat0[1]) / real'(w - 2);
        int        tiles = seg.col_reads[1];
        $display("perf %s frame segment %0d: %0d tiles from memory per column (of %0d), %0.1f %s",
                 pics[i].kind(), s, tiles, seg.nl * GEO_TR[seg.kb], cpc, "cycles per tile column");
        sum += cpc;
        n++;
        if (cpc > worst) worst = cpc;
      end
      $display("perf %s frame %0d x %0d (%s): %0.1f cycles per tile column on average, %s %0d",
               pics[i].kind(), pics[i].w_mb, pics[i].h_mb, CFG_NAME, sum / n,
               $sformatf("worst %0.1f; budget", worst), COL_BUDGET);
      if (worst > COL_BUDGET) begin
        fv_ut_report::error($sformatf(
                            "%s fill %0.1f cycles per tile column above the %0d %s",
                            pics[i].kind(),
                            worst,
                            COL_BUDGET,
                            "cycle budget"
                            ));
      end
    end
  endtask

  function automatic void add_pic(ref fv_rfc_pic pics[$], input int tag, input int ch, input int ft,
                                  input int w_mb, input int h_mb, input fv_rfc_ref r0,
                                  input fv_rfc_ref r1, ref int nseg, input bit zero_motion);
    fv_rfc_pic pic = new(tag, ch, ft, w_mb, h_mb, r0, r1, nseg, zero_motion);
    pics.push_back(pic);
  endfunction

  function automatic longint next_base(ref longint base, input int w_mb, input int h_mb);
    longint b = base;
    base = base + ((256 * longint'(w_mb * h_mb) + 65535) / 65536) * 65536 +
      256 * longint'($urandom_range(0, 255));
    return b;
  endfunction

  initial begin
    fv_rfc_pic pics [$];
    fv_rfc_ref r    [6];
    longint    base;
    int        nseg;
    int w0, h0, w1, h1;
    int    rounds;
    string summary;
    base = 64'h01_0000_0000;
    nseg = 0;
    fv_ut_report::set_name(RIT ? "fv_rfc_sensor" : "fv_rfc_multicam");
    mem             = new(vif);
    lsd             = new(vif);
    sch             = new(vif, lsd);
    sch.mem         = mem;
    vif.ftab        = '0;
    vif.ftab_vld    = '0;
    vif.abort_tag   = '0;
    vif.mbc_valid   = 1'b0;
    vif.mbc_data    = '0;
    vif.grp_valid   = 1'b0;
    vif.grp_data    = '0;
    vif.lease_valid = 1'b0;
    vif.lease_data  = '0;
    vif.rel_valid   = 1'b0;
    vif.rel_data    = '0;
    vif.srd_valid   = 1'b0;
    vif.srd_data    = '0;
    vif.brd_valid   = '0;
    vif.brd_data    = '0;
    vif.ar_ready    = 1'b0;
    vif.r_valid     = 1'b0;
    vif.r_data      = '0;
    vif.r_last      = 1'b0;
    vif.r_resp      = '0;
    rst_n           = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!vif.idle) fv_ut_report::error("rfc_idle low after reset");
    run_env = 1'b1;
    $display("%s: K %0d / %0d, TR %0d / %0d, NTC %0d / %0d (P / B)", CFG_NAME, GEO_K[0], GEO_K[1],
             GEO_TR[0], GEO_TR[1], GEO_NTC[0], GEO_NTC[1]);

    // Phase 1: P, I, B, P on two channels, several rounds of new sizes
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    for (int n = 0; n < rounds; n++) begin
      pics.delete();
      if (RIT) begin
        w0 = $urandom_range(3, 10);
        h0 = $urandom_range(3, 6);
        w1 = $urandom_range(2, 8);
        h1 = $urandom_range(2, 5);
      end else begin
        w0 = $urandom_range(3, 12);
        h0 = $urandom_range(5, 10);
        w1 = $urandom_range(2, 10);
        h1 = $urandom_range(3, 9);
      end
      r[0] = new(w0, h0, next_base(base, w0, h0));
      r[1] = new(w0, h0, next_base(base, w0, h0));
      r[2] = new(w0, h0, next_base(base, w0, h0));
      r[3] = new(w1, h1, next_base(base, w1, h1));
      add_pic(pics, 0, 0, FT_P, w0, h0, r[0], null, nseg, 1'b0);
      add_pic(pics, 1, 1, FT_I, w1, h1, null, null, nseg, 1'b0);
      add_pic(pics, 2, 0, FT_B, w0, h0, r[1], r[2], nseg, 1'b0);
      // Every second round codes B after B (no ring restart between them)
      if (n % 2 == 0) add_pic(pics, 3, 1, FT_P, w1, h1, r[3], null, nseg, 1'b0);
      else add_pic(pics, 3, 0, FT_B, w0, h0, r[2], r[0], nseg, 1'b0);
      run_phase($sformatf("random %0d", n), pics);
    end

    // Reset in the middle of traffic: a P and a B frame, reset after a random number of
    // leases (during the P frame's fills or the B frame's), then the unit must be idle
    pics.delete();
    w0   = RIT ? 6 : 8;
    h0   = RIT ? 4 : 6;
    r[0] = new(w0, h0, next_base(base, w0, h0));
    r[1] = new(w0, h0, next_base(base, w0, h0));
    r[2] = new(w0, h0, next_base(base, w0, h0));
    add_pic(pics, 0, 0, FT_P, w0, h0, r[0], null, nseg, 1'b0);
    add_pic(pics, 1, 1, FT_B, w0, h0, r[1], r[2], nseg, 1'b0);
    reset_phase(pics, lsd.n_grant + $urandom_range(w0, 2 * w0 * h0 - w0));

    // Phase 2: an aborted P frame, then a B frame
    pics.delete();
    w0   = RIT ? 8 : 20;
    h0   = RIT ? 4 : 7;
    r[0] = new(w0, h0, next_base(base, w0, h0));
    r[1] = new(w0, h0, next_base(base, w0, h0));
    r[2] = new(w0, h0, next_base(base, w0, h0));
    add_pic(pics, 0, 0, FT_P, w0, h0, r[0], null, nseg, 1'b0);
    add_pic(pics, 1, 1, FT_B, w0, h0, r[1], r[2], nseg, 1'b0);
    sch.abort_pic   = pics[0];
    sch.abort_after = $urandom_range(2, 2 * w0);
    run_phase("abort", pics);
    if (!pics[0].aborted) fv_ut_report::error("abort: the abort bit was never raised");
    // Columns admitted before the abort may still read: at most a ring of them
    $display("abort: %0d fill reads taken with the abort bit set, %0d completed with zero %s",
             mem.n_ar_abort, mem.n_drop, "data");
    if (mem.n_ar_abort > GEO_NTC[0] * GEO_TR[0]) begin
      fv_ut_report::error($sformatf("abort: %0d fill reads after the abort", mem.n_ar_abort));
    end

    // Phase 3: ideal memory and leases
    pics.delete();
    mem.set_ideal(1'b1);
    lsd.set_ideal(1'b1);
    sch.gap_pct = 0;
    sch.early   = 1'b1;
    w0          = RIT ? 22 : 20;
    h0          = RIT ? 6 : 24;
    h1          = RIT ? 6 : 16;
    r[4]        = new(w0, h0, next_base(base, w0, h0));
    r[5]        = new(w0, h1, next_base(base, w0, h1));
    r[3]        = new(w0, h1, next_base(base, w0, h1));
    add_pic(pics, 2, 0, FT_P, w0, h0, r[4], null, nseg, 1'b1);
    add_pic(pics, 3, 1, FT_B, w0, h1, r[5], r[3], nseg, 1'b1);
    run_phase("ideal", pics);
    report_perf(pics);

    for (int p = 0; p < 3; p++) begin
      if (lsd.bport[p].n_rd == 0 || lsd.bport[p].n_lat_min == 0) begin
        fv_ut_report::error($sformatf(
                            "%s port: %0d block reads, %0d answered at t + 7",
                            lsd.bport[p].pname,
                            lsd.bport[p].n_rd,
                            lsd.bport[p].n_lat_min
                            ));
      end
    end
    if (lsd.sport.n_rd == 0) fv_ut_report::error("no subsampled read");
    if (lsd.srd_partial && lsd.sport.n_zero == 0) begin
      fv_ut_report::error("+srd_partial: no subsampled element outside the live columns");
    end
    summary = $sformatf(
      "%s: %0d leases (at most %0d held), %0d fill reads",
      CFG_NAME,
      lsd.n_grant,
      lsd.max_held,
      mem.n_ar
    );
    summary = {
      summary,
      $sformatf(
        ", %0d block reads (%0d answered at t + 7)",
        lsd.bport[0].n_rd + lsd.bport[1].n_rd + lsd.bport[2].n_rd,
        lsd.bport[0].n_lat_min + lsd.bport[1].n_lat_min + lsd.bport[2].n_lat_min
      )
    };
    summary = {
      summary,
      $sformatf(
        ", %0d subsampled reads (%0d elements checked, %0d of them outside their MB's %s",
        lsd.sport.n_rd,
        lsd.sport.n_elem,
        lsd.sport.n_out,
        "lease"
      )
    };
    summary = {
      summary,
      $sformatf(
        ", %0d outside the live columns checked zero), %0d reads of a segment %s",
        lsd.sport.n_zero,
        lsd.n_rd_old,
        "while the next one fills"
      )
    };
    summary = {
      summary,
      $sformatf(
        " (P %0d and B %0d of them issued after the next segment's first fill write)",
        lsd.n_rd_old_wr[0],
        lsd.n_rd_old_wr[1]
      )
    };
    summary = {summary, $sformatf(", fill rule slack at least %0d positions", mem.min_slack)};
    fv_ut_report::finish(summary);
  end
endmodule
