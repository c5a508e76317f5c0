// fv_venc_enc_perf_test: throughput and latency figures of make perf (doc/testplan.rst,
// throughput and latency): an IDR frame and a P frame of the project's moving texture panning
// (+5, +2) pixels per frame, channel 0, best-effort, one-row slices, fixed QP, a 1 MB ring; the
// frame is 1280x720 at multi-camera and 352x288 (the width limit of the configuration, CIF) at
// sensor-node. Figures: core cycles per MB (T_END - T_START of the status areas, over all MBs),
// luma reference bytes per MB of the P frame (AXI reads of the reference's tiled luma, counted
// by the memory monitor; CH_REF_BYTES must equal it) and the slice-done latency of every slice
// (printed per slice and per frame, the worst checked): from the coarse-search entry of its last
// MB to the interrupt. Probes of the harness (tb_fv_venc_top, +fv_test=perf) report three
// events: coarse-search entry, the src-to-ime MB handshake inside fv_venc_pipe (channel,
// position, MB row of its header); the slice-done record of nal to sch (written and answered,
// ABT = 0); the event record that sets CH_INT_STATUS.SLICE_DONE in the APB domain, stamped at
// the next PCLK edge, where irq follows.
// The latency of slice k of the channel ends at the first such record after its k-th slice-done
// record. At multi-camera each figure above its target (the requirements: 240 cycles per MB,
// 1,100 bytes per MB, 2,500 cycles) fails the test; the requirements state no sensor-node
// target, so there the figures are printed only. Memory plan: frames up to 1.5 MB of source and
// reconstruction, placed by this class (the channel helper's plan holds 128 MBs).
class fv_venc_enc_perf_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int Frames = 2;
  // Targets of the requirements (multi-camera, 1280x720)
  localparam int TargetCyclesPerMb = 240;
  localparam int TargetRefBytesPerMb = 1100;
  localparam int TargetSliceLatency = 2500;
  // Memory plan inside the channel's region: source of frame i in slot i, its reconstruction in
  // slot Frames + i (luma, then chroma at RecChromaOfs), colocated data at OfsCol; below the
  // channel helper's staging (8 MB), save area (12 MB) and ring (14 MB) offsets.
  localparam addr_t OfsSlot = 64'h10_0000;
  localparam addr_t SlotSpan = 64'h18_0000;
  localparam addr_t RecChromaOfs = 64'h10_0000;
  localparam addr_t OfsCol = 64'h70_0000;
  localparam addr_t ColSpan = 64'h1_0000;
  localparam int RingBytes = 1 << 20;

  bit mc;  // multi-camera: targets checked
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

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    mc        = cfg.num_ch > 2;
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
    addr_t                    src = c.region + OfsSlot + addr_t'(i) * SlotSpan;
    string                    why;
    int                       rec_slot = Frames + i;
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
    d            = new();
    d.ftype      = i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P;
    d.idr        = i == 0;
    d.sps_pps    = i == 0;
    d.poc        = 2 * i;
    d.idr_pic_id = c.ch;
    d.slice_h    = slice_h;
    d.set_source(lay);
    d.rec_y   = c.region + OfsSlot + addr_t'(rec_slot) * SlotSpan;
    d.rec_c   = d.rec_y + RecChromaOfs;
    d.rec_col = c.region + OfsCol + addr_t'(i) * ColSpan;
    if (i > 0) begin
      d.l0_y   = c.descs[i-1].rec_y;
      d.l0_c   = c.descs[i-1].rec_c;
      d.l0_col = c.descs[i-1].rec_col;
    end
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
    // One-row slices: one slice per MB row (the model's count is checked in check_plan)
    slice_base.push_back(n_slices);
    slice_rows.push_back(1);
    n_slices += d.h_mb();
    return 0;
  endfunction

  virtual function int plan();
    chan_t                     c = add_chan(0, 1'b0);
    int                        w = mc ? 1280 : 352;
    int                        h = mc ? 720 : 288;
    fv_env_pkg::fv_env_texture t = new(81, fv_env_pkg::FV_TEX_PAN, 5, 2);
    c.bs_size = RingBytes;
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame f = t.frame(i, w, h);
      if (add_big_frame(c, f, i, fv_env_pkg::FV_DSC_SLICE_ROW) != 0) return -1;
    end
    $display("%s: %0dx%0d, %0d frames, %0d slices", name, w, h, Frames, n_slices);
    return 0;
  endfunction

  virtual function void check_plan();
    int ns = 0;
    for (int i = 0; i < chans[0].descs.size(); i++) ns += chans[0].descs[i].h_mb();
    if (sb.chan(chans[0].ch).slice_end.size() != n_slices || ns != n_slices)
      env.fail($sformatf(
               "plan: the model codes %0d slices, one-row slices give %0d",
               sb.chan(
                 chans[0].ch
               ).slice_end.size(),
               n_slices
               ));
    if (chans[0].n_p_inter == 0) env.fail("plan: the P frame holds no coded inter MB");
    if (chans[0].largest_slice() >= RingBytes) env.fail("plan: a slice does not fit the ring");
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
  // One figure with its target; above the target fails at multi-camera.
  function void figure(string what, real value, int target, string unit_name);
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
    longint unsigned worst = 0;
    longint unsigned worst_sdn = 0;
    longint unsigned sum = 0;
    int              worst_k = -1;
    int              j = 0;
    longint unsigned lat_all       [$];
    if (c.n_done != Frames) begin
      env.fail($sformatf("%0d of %0d frames completed: no figure", c.n_done, Frames));
      return;
    end
    // Cycles per MB (each frame printed, the average over all MBs checked) and reference bytes
    // per MB
    for (int i = 0; i < Frames; i++) begin
      longint unsigned fc = (c.t_end[i] - c.t_start[i]) & 64'hFFFF_FFFF;
      $display("%s: frame %0d (%s): %0.1f core cycles per MB", name, i,
               c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_I ? "I" : "P",
               real'(fc) / real'(c.frame_mbs[i]));
      cyc += fc;
      mbs += 64'(unsigned'(c.frame_mbs[i]));
      if (c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_P) begin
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
    figure("core cycles per MB (I and P frames)", real'(cyc) / real'(mbs), TargetCyclesPerMb,
           "cycles");
    figure("luma reference bytes per MB (panning P frame)", real'(ref_b) / real'(ref_mbs),
           TargetRefBytesPerMb, "bytes");
    // Slice-done latency
    if (n_entries != int'(mbs))
      env.fail($sformatf("probe: %0d coarse-search entries, %0d MBs coded", n_entries, mbs));
    if (sdn_cycle.size() != n_slices || last_entry.num() != n_slices) begin
      env.fail($sformatf(
               "probe: %0d slice-done records and %0d slices entered, %0d slices coded",
               sdn_cycle.size(),
               last_entry.num(),
               n_slices
               ));
      return;
    end
    for (int k = 0; k < n_slices; k++) begin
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
      sum += lat;
      if (lat > worst) begin
        worst     = lat;
        worst_k   = k;
        worst_sdn = sdn_cycle[k] - last_entry[k];
      end
    end
    for (int i = 0; i < Frames; i++) begin
      longint unsigned fsum = 0;
      longint unsigned fworst = 0;
      int              n = c.descs[i].h_mb();
      for (int k = slice_base[i]; k < slice_base[i] + n; k++) begin
        fsum += lat_all[k];
        if (lat_all[k] > fworst) fworst = lat_all[k];
      end
      $display("%s: frame %0d (%s): slice-done latency over %0d slices: mean %0.1f, worst %0d",
               name, i, c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_I ? "I" : "P", n,
               real'(fsum) / real'(n), fworst);
    end
    $display("%s: slice-done latency over %0d slices: mean %0.1f, worst %0d (slice %0d; %0d %s)",
             name, n_slices, real'(sum) / real'(n_slices), worst, worst_k, worst_sdn,
             "cycles to its slice-done record");
    figure("slice-done latency, worst slice", real'(worst), TargetSliceLatency, "cycles");
  endfunction

endclass
