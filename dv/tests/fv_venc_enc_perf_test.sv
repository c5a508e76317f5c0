// fv_venc_enc_perf_test: throughput and latency figures of make perf (doc/testplan.rst,
// throughput and latency): an IDR frame and a P frame (with +perf_b also a B frame between them
// in display order, coded last with the I frame as L0 and the P frame as L1) of the project's
// moving texture panning (+5, +2) pixels per frame, channel 0, fixed QP, a 1 MB ring; one-row
// slices on a best-effort channel, or with +perf_slice=group one-group slices, or with
// +perf_slice=frame frame slices on a real-time channel. The frame is 1280x720 at multi-camera
// and 352x288 (CIF) at sensor-node. Figures: core cycles per MB (T_END - T_START of the status
// areas), luma reference bytes per MB of the P frame (AXI reads of the reference's tiled luma;
// CH_REF_BYTES must equal it) and the slice-done latency of every slice (printed per slice, the
// worst and mean per frame type checked): from the coarse-search entry of its last MB to the
// interrupt. Probes of the harness (tb_fv_venc_top, +fv_test=perf): coarse-search entry (the
// src-to-ime MB handshake), the slice-done record of nal to sch (ABT = 0) and the event record
// that sets CH_INT_STATUS.SLICE_DONE in the APB domain, stamped at the next PCLK edge. At
// multi-camera each figure above its target (240 cycles per MB, 1,100 bytes per MB, 2,500
// cycles) fails; a frame type of the plan whose frame did not complete (the watchdog, a
// mismatch) is reported as not run and fails. Sensor-node figures are printed only. Memory model:
// its defaults (1 to 24 AXI cycles from the AR transfer to the first R beat, READY 70%), or with
// +perf_lat=N every read answered N AXI cycles after its AR transfer with no back-pressure, gaps
// or reordering (the 100-cycle read latency of doc/mem.rst with N = 100); the test prints it.
class fv_venc_enc_perf_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  // Targets of the requirements (multi-camera, 1280x720)
  localparam int TargetCyclesPerMb = 240;
  localparam int TargetRefBytesPerMb = 1100;
  localparam int TargetSliceLatency = 2500;
  // Memory plan inside the channel's region: source of frame i (I or P) in slot i, its
  // reconstruction in slot 2 + i (luma, then chroma at RecChromaOfs), colocated data at OfsCol;
  // below the channel helper's staging (8 MB), save area (12 MB) and ring (14 MB) offsets. The B
  // frame's source and reconstruction are in the next 16 MB (the region of channel 1, unused).
  localparam addr_t OfsSlot = 64'h10_0000;
  localparam addr_t SlotSpan = 64'h18_0000;
  localparam addr_t RecChromaOfs = 64'h10_0000;
  localparam addr_t OfsCol = 64'h70_0000;
  localparam addr_t ColSpan = 64'h1_0000;
  localparam int RingBytes = 1 << 20;
  localparam addr_t OfsBFrame = 64'h100_0000;

  bit mc;  // multi-camera: targets checked
  int Frames;  // frames of the plan (2, or 3 with +perf_b)
  int slice_h;  // FV_DSC_SLICE_ROW, _GROUP or _FRAME
  int group_rows;  // MB rows of a group slice
  // Slices of the plan in coding order: frame, MB rows per slice
  int slice_rows[$];  // MB rows per slice of each frame
  int slice_base[$];  // index of each frame's first slice
  int n_slices;
  // Probe records
  int ime_frame;  // frame of the latest coarse-search entry (-1 before the first)
  longint unsigned last_entry[int];  // slice index: coarse-search entry of its latest MB
  longint unsigned sdn_cycle[$];  // slice-done records of nal, in order
  longint unsigned irq_cycle[$];  // SLICE_DONE event records in the APB domain (irq edge)
  int n_entries;
  int rd_lat;  // +perf_lat=N: fixed read latency in AXI cycles, -1: the memory model's defaults

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    mc      = cfg.num_ch > 2;
    Frames  = $test$plusargs("perf_b") ? 3 : 2;
    slice_h = fv_env_pkg::FV_DSC_SLICE_ROW;
    begin
      string sh;
      if ($value$plusargs("perf_slice=%s", sh)) begin
        if (sh == "group") slice_h = fv_env_pkg::FV_DSC_SLICE_GROUP;
        else if (sh == "frame") slice_h = fv_env_pkg::FV_DSC_SLICE_FRAME;
        else if (sh != "row") $fatal(1, "fv_venc_enc_perf_test: +perf_slice=%s unknown", sh);
      end
    end
    group_rows = 4;
    rd_lat     = -1;
    void'($value$plusargs("perf_lat=%d", rd_lat));
    ime_frame = -1;
    n_slices  = 0;
    n_entries = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Probe hooks (called by the harness)
  // ---------------------------------------------------------------------------------------------
  // An MB of channel ch enters coarse search: position pos in coding order, MB row mby.
  function void ime_entry(int ch, int pos, int mby, longint unsigned cycle);
    int s;
    if (chans.size() == 0 || ch != chans[0].ch) return;
    if (pos == 0) ime_frame++;
    if (ime_frame < 0 || ime_frame >= slice_rows.size()) begin
      env.fail($sformatf("probe: coarse-search entry of MB row %0d outside the plan's frames", mby
               ));
      return;
    end
    s             = slice_base[ime_frame] + mby / slice_rows[ime_frame];
    last_entry[s] = cycle;
    n_entries++;
  endfunction

  // nal's slice-done record of channel ch (ABT = 0).
  function void slice_done(int ch, longint unsigned cycle);
    if (chans.size() == 0 || ch != chans[0].ch) return;
    sdn_cycle.push_back(cycle);
  endfunction

  // An event record with SLICE_DONE for channel ch set CH_INT_STATUS; cycle: the irq edge.
  function void slice_irq(int ch, longint unsigned cycle);
    if (chans.size() == 0 || ch != chans[0].ch) return;
    irq_cycle.push_back(cycle);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------------------------
  // Frame i of channel c (a copy of the channel helper's add_frame with this class's memory
  // plan): placed, coded by the model, expected by the scoreboard.
  function int add_big_frame(chan_t c, fv_env_pkg::fv_env_frame f, int i, int slice_h);
    fv_env_pkg::fv_env_layout lay;
    fv_env_pkg::fv_env_desc   d;
    addr_t                    base = i < 2 ? c.region : c.region + OfsBFrame;
    int                       src_slot = i < 2 ? i : 0;
    int                       rec_slot = i < 2 ? 2 + i : 1;
    addr_t                    src = base + OfsSlot + addr_t'(src_slot) * SlotSpan;
    string                    why;
    int                       rows;
    lay = new(1'b1, f.width, f.height, f.width, f.width, 0, 0, f.width, f.height, src);
    why = lay.check(int'(env.cfg.max_width), int'(env.cfg.max_height));
    if (why != "") begin
      env.fail($sformatf("frame %0d: source layout: %s", i, why));
      return -1;
    end
    if (lay.footprint() > SlotSpan || 256 * lay.w_mb() * lay.h_mb() > RecChromaOfs ||
        16 * lay.w_mb() * lay.h_mb() > ColSpan) begin
      env.fail($sformatf("frame %0d: frame too large for the memory plan", i));
      return -1;
    end
    prod.place(f, lay);
    if (prod.load_model(c.ch, lay) != 0) begin
      env.fail($sformatf("frame %0d: model source load", i));
      return -1;
    end
    d = new();
    // Coding order I, P, B; display order I (POC 0), B (POC 2), P (POC 4)
    d.ftype = i == 0 ? fv_env_pkg::FV_DSC_TYPE_I :
        (i == 1 ? fv_env_pkg::FV_DSC_TYPE_P : fv_env_pkg::FV_DSC_TYPE_B);
    d.idr = i == 0;
    d.sps_pps = i == 0;
    d.poc = i == 0 ? 0 : (i == 1 ? 4 : 2);
    d.idr_pic_id = c.ch;
    d.slice_h = slice_h;
    d.set_source(lay);
    d.rec_y   = base + OfsSlot + addr_t'(rec_slot) * SlotSpan;
    d.rec_c   = d.rec_y + RecChromaOfs;
    d.rec_col = c.region + OfsCol + addr_t'(i) * ColSpan;
    if (i == 1) begin
      d.l0_y   = c.descs[0].rec_y;
      d.l0_c   = c.descs[0].rec_c;
      d.l0_col = c.descs[0].rec_col;
    end
    if (i == 2) begin
      d.l0_y   = c.descs[0].rec_y;
      d.l0_c   = c.descs[0].rec_c;
      d.l0_col = c.descs[0].rec_col;
      d.l1_y   = c.descs[1].rec_y;
      d.l1_c   = c.descs[1].rec_c;
      d.l1_col = c.descs[1].rec_col;
    end
    if (c.is_rt) d.deadline = 32'hFFFF_FFFF;  // rewritten from TIMER.TICK before the doorbell
    if (d.model_encode(c.ch, 1'b1, c.ch_slice_h) != 0) begin
      env.fail($sformatf("frame %0d: model: %s", i, fvm_dpi_pkg::fvm_dpi_error()));
      return -1;
    end
    sb.expect_frame(c.ch, d);
    cov.sample_frame(c.ch, d.ftype, slice_h);
    c.frame_stats(d);
    c.descs.push_back(d);
    c.frame_mbs.push_back(d.w_mb() * d.h_mb());
    c.frame_type.push_back(d.ftype);
    c.frame_l0.push_back(i > 0 ? i - 1 : -1);
    if (d.w_mb() > c.widest_mb) c.widest_mb = d.w_mb();
    env.mem.monitor.add_window($sformatf("ch%0d_rec%0d", c.ch, i), d.rec_y,
                               d.rec_y + addr_t'(256 * d.w_mb() * d.h_mb()) - 1);
    // Slices of slice_h MB rows (the model's count is checked in check_plan)
    rows = slice_h == fv_env_pkg::FV_DSC_SLICE_ROW ? 1 :
        (slice_h == fv_env_pkg::FV_DSC_SLICE_GROUP ? group_rows : d.h_mb());
    slice_base.push_back(n_slices);
    slice_rows.push_back(rows);
    n_slices += (d.h_mb() + rows - 1) / rows;
    return 0;
  endfunction

  virtual function int plan();
    chan_t                     c = add_chan(0, slice_h == fv_env_pkg::FV_DSC_SLICE_FRAME);
    int                        w = mc ? 1280 : 352;
    int                        h = mc ? 720 : 288;
    fv_env_pkg::fv_env_texture t = new(81, fv_env_pkg::FV_TEX_PAN, 5, 2);
    c.bs_size = RingBytes;
    if (rd_lat >= 0) begin
      env.mem_cfg.set_ideal();
      env.mem_cfg.rd_lat_min = rd_lat;
      env.mem_cfg.rd_lat_max = rd_lat;
    end
    $display("%s: memory model: %s", name, mem_name());
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      // The B frame shows the texture between the I and the P frame
      fv_env_pkg::fv_env_frame f = t.frame(Frames == 2 ? i : (i == 0 ? 0 : (i == 1 ? 2 : 1)), w, h);
      if (add_big_frame(c, f, i, slice_h) != 0) begin
        if (i == 2) env.fail("FIGURE slice-done latency, B frames: could not run (plan)");
        return -1;
      end
    end
    $display("%s: %0dx%0d, %0d frames, %0d slices of %s", name, w, h, Frames, n_slices,
             slice_name());
    return 0;
  endfunction

  virtual function void check_plan();
    int ns = 0;
    for (int i = 0; i < chans[0].descs.size(); i++)
    ns += (chans[0].descs[i].h_mb() + slice_rows[i] - 1) / slice_rows[i];
    if (sb.chan(chans[0].ch).slice_end.size() != n_slices || ns != n_slices)
      env.fail($sformatf(
               "plan: the model codes %0d slices, slices of %s give %0d",
               sb.chan(
                 chans[0].ch
               ).slice_end.size(),
               slice_name(),
               n_slices
               ));
    if (chans[0].n_p_inter == 0) env.fail("plan: the P frame holds no coded inter MB");
    if (chans[0].largest_slice() >= RingBytes) env.fail("plan: a slice does not fit the ring");
  endfunction

  function string mem_name();
    if (rd_lat >= 0)
      return $sformatf(
        "every read answered %0d AXI cycles after its AR transfer, READY 100%%, no gaps", rd_lat
      );
    return $sformatf(
      "read latency %0d to %0d AXI cycles from the AR transfer, ARREADY %0d%%, RVALID gaps %0d%%",
      env.mem_cfg.rd_lat_min,
      env.mem_cfg.rd_lat_max,
      env.mem_cfg.arready_pct,
      env.mem_cfg.rvalid_gap_pct
    );
  endfunction

  function string slice_name();
    if (slice_h == fv_env_pkg::FV_DSC_SLICE_GROUP)
      return $sformatf("one group (%0d MB rows)", group_rows);
    if (slice_h == fv_env_pkg::FV_DSC_SLICE_FRAME) return "one frame (real-time channel)";
    return "one MB row";
  endfunction

  static function string type_name(int ftype);
    if (ftype == fv_env_pkg::FV_DSC_TYPE_I) return "I";
    if (ftype == fv_env_pkg::FV_DSC_TYPE_P) return "P";
    return "B";
  endfunction

  // Each frame's cycles per MB soon after it completes (a long run that fails later still shows
  // the frames before).
  virtual task automatic background();
    chan_t c = chans[0];
    int    shown = 0;
    while (!done && !expired) begin
      #2000ns;  // polled every 1,000 core cycles
      while (shown < c.n_done && shown < c.t_end.size()) begin
        $display(
          "%s: frame %0d completed at core cycle %0d: %0d core cycles, %0.1f per MB", name, shown,
          env.vif.core_cycle, (c.t_end[shown] - c.t_start[shown]) & 64'hFFFF_FFFF,
          real'((c.t_end[shown] - c.t_start[shown]) & 64'hFFFF_FFFF) / real'(c.frame_mbs[shown]));
        shown++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------------------------
  // One figure with its target; above the target fails at multi-camera (target -1: printed
  // only).
  function void figure(string what, real value, int target, string unit_name);
    if (target < 0) begin
      $display("%s: FIGURE %s: %0.1f %s", name, what, value, unit_name);
      return;
    end
    if (!mc) begin
      $display("%s: FIGURE %s: %0.1f %s (the requirements state no sensor-node target; %s %0d)",
               name, what, value, unit_name, "multi-camera target", target);
      return;
    end
    $display("%s: FIGURE %s: %0.1f %s, target at most %0d: %s", name, what, value, unit_name,
             target, value <= real'(target) ? "met" : "MISSED");
    if (value > real'(target))
      env.fail($sformatf("%s %0.1f %s above the target of %0d", what, value, unit_name, target));
  endfunction

  virtual function void check_end();
    chan_t           c = chans[0];
    longint unsigned cyc = 0;
    longint unsigned mbs = 0;
    longint unsigned ref_b = 0;
    longint unsigned ref_mbs = 0;
    if (c.n_done != Frames) begin
      env.fail($sformatf("%0d of %0d frames completed", c.n_done, Frames));
      latency_figures(c.n_done);
      return;
    end
    // Cycles per MB (each frame printed, the average over all MBs checked) and reference bytes
    // per MB
    for (int i = 0; i < Frames; i++) begin
      longint unsigned fc = (c.t_end[i] - c.t_start[i]) & 64'hFFFF_FFFF;
      $display("%s: frame %0d (%s): %0.1f core cycles per MB", name, i, type_name(c.frame_type[i]),
               real'(fc) / real'(c.frame_mbs[i]));
      cyc += fc;
      mbs += 64'(unsigned'(c.frame_mbs[i]));
      // The monitor counts a window over the whole run: with a B frame the P frame's reference
      // is read again (the B frame's L0), so the figure is taken without B frames only.
      if (c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_P && Frames == 2) begin
        longint unsigned rb = env.mem.monitor.bytes_read_win(
          $sformatf("ch%0d_rec%0d", c.ch, i - 1)
        );
        ref_b += rb;
        ref_mbs += 64'(unsigned'(c.frame_mbs[i]));
        if (i >= c.ref_reg.size() || c.ref_reg[i] != rb)
          env.fail($sformatf(
                   "frame %0d: CH_REF_BYTES %0d, the memory monitor counted %0d",
                   i,
                   i < c.ref_reg.size() ? c.ref_reg[i] : -1,
                   rb
                   ));
      end
    end
    figure($sformatf("core cycles per MB (%0d frames; memory: %s)", Frames, mem_name()),
           real'(cyc) / real'(mbs), TargetCyclesPerMb, "cycles");
    if (Frames == 2)
      figure("luma reference bytes per MB (panning P frame)", real'(ref_b) / real'(ref_mbs),
             TargetRefBytesPerMb, "bytes");
    else
      $display(
        "%s: luma reference bytes per MB: not measured with a B frame (%s)",
        name,
        "fv_venc_enc_perf_multicam measures it"
      );
    latency_figures(Frames);
  endfunction

  // The watchdog expired: the figures of the frames that completed, the frame types that did
  // not run.
  virtual function void report_expired();
    $display("%s: %0d of %0d frames completed before the watchdog", name, chans[0].n_done, Frames);
    latency_figures(chans[0].n_done);
  endfunction

  // Slice-done latency of the slices of the first n_done frames (printed per slice; worst and
  // mean per frame type, each worst checked); a frame type of the plan none of whose frames is
  // among them could not run, which fails.
  function void latency_figures(int n_done);
    chan_t           c = chans[0];
    longint unsigned lat_all      [$];
    int              n_sl;
    int              j = 0;
    int              ftypes       [3];
    n_sl = n_done < Frames ? slice_base[n_done] : n_slices;
    if (n_done == Frames && n_entries != total_mbs())
      env.fail($sformatf("probe: %0d coarse-search entries, %0d MBs coded", n_entries, total_mbs()
               ));
    if (sdn_cycle.size() < n_sl) begin
      env.fail(
        $sformatf(
        "probe: %0d slice-done records, %0d slices in the completed frames", sdn_cycle.size(), n_sl
        ));
      return;
    end
    if (n_done == Frames && (sdn_cycle.size() != n_slices || last_entry.num() != n_slices)) begin
      env.fail($sformatf(
               "probe: %0d slice-done records and %0d slices entered, %0d slices coded",
               sdn_cycle.size(),
               last_entry.num(),
               n_slices
               ));
      return;
    end
    for (int k = 0; k < n_sl; k++) begin
      longint unsigned lat;
      while (j < irq_cycle.size() && irq_cycle[j] <= sdn_cycle[k]) j++;
      if (j == irq_cycle.size()) begin
        env.fail($sformatf("probe: no SLICE_DONE interrupt after slice %0d's record", k));
        return;
      end
      if (!last_entry.exists(k) || sdn_cycle[k] < last_entry[k]) begin
        env.fail($sformatf("probe: slice %0d done before its last MB entered coarse search", k));
        return;
      end
      lat = irq_cycle[j] - last_entry[k];
      $display("%s: slice %0d: last MB's coarse-search entry at core cycle %0d, %s %0d, irq %0d",
               name, k, last_entry[k], "slice-done record", sdn_cycle[k] - last_entry[k], lat);
      lat_all.push_back(lat);
    end
    for (int i = 0; i < n_done; i++) begin
      longint unsigned fsum = 0;
      longint unsigned fworst = 0;
      int              n = (c.descs[i].h_mb() + slice_rows[i] - 1) / slice_rows[i];
      for (int k = slice_base[i]; k < slice_base[i] + n; k++) begin
        fsum += lat_all[k];
        if (lat_all[k] > fworst) fworst = lat_all[k];
      end
      $display("%s: frame %0d (%s): slice-done latency over %0d slices of %s: mean %0.1f, %s %0d",
               name, i, type_name(c.frame_type[i]), n, slice_name(), real'(fsum) / real'(n),
               "worst", fworst);
    end
    // Per frame type: I, P, B (the frame types of the plan)
    ftypes = '{fv_env_pkg::FV_DSC_TYPE_I, fv_env_pkg::FV_DSC_TYPE_P, fv_env_pkg::FV_DSC_TYPE_B};
    foreach (ftypes[t]) begin
      longint unsigned sum = 0;
      longint unsigned worst = 0;
      int              worst_k = -1;
      int              n = 0;
      bit              planned = 1'b0;
      for (int i = 0; i < Frames; i++) if (c.descs[i].ftype == ftypes[t]) planned = 1'b1;
      if (!planned) continue;
      for (int i = 0; i < n_done; i++) begin
        if (c.descs[i].ftype != ftypes[t]) continue;
        for (
          int k = slice_base[i];
          k < slice_base[i] + (c.descs[i].h_mb() + slice_rows[i] - 1) / slice_rows[i];
          k++
        ) begin
          sum += lat_all[k];
          n++;
          if (lat_all[k] > worst) begin
            worst   = lat_all[k];
            worst_k = k;
          end
        end
      end
      if (n == 0) begin
        $display("%s: FIGURE slice-done latency, %s frames: could not run (%s)", name, type_name(
                 ftypes[t]), "the frame did not complete");
        env.fail($sformatf("slice-done latency of %s frames: could not run", type_name(ftypes[t])));
        continue;
      end
      $display("%s: slice-done latency of %s frames over %0d slices of %s: mean %0.1f, %s %0d %s",
               name, type_name(ftypes[t]), n, slice_name(), real'(sum) / real'(n), "worst", worst,
               $sformatf("(slice %0d)", worst_k));
      figure($sformatf("slice-done latency, mean of %s frames (printed)", type_name(ftypes[t])),
             real'(sum) / real'(n), -1, "cycles");
      figure($sformatf("slice-done latency, worst slice of %s frames", type_name(ftypes[t])),
             real'(worst), TargetSliceLatency, "cycles");
    end
  endfunction

endclass
