// fv_venc_enc_test: base of the top-level encoding tests (doc/testplan.rst, top-level function)
// on the harness tb_fv_venc_top. The flow: reset, agents and reference model started; plan()
// (each test's own) creates its channels (fv_venc_enc_chan) and frames, which the frame producer
// places in the AXI memory model and the model codes; the global registers (TIMER_PRESCALE.DIV =
// 0, so that TIMER.TICK counts core cycles; CTRL.EN, IRQ_EN, FME_EN), every channel's set-up and
// one doorbell per channel; then interrupt service on irq (doc/registers.rst, interrupts) until
// every frame has completed: at each SLICE_DONE the scoreboard compares the new ring bytes with
// the model's stream, at each frame end the status area and the untiled reconstruction; at the
// end ffmpeg decodes every channel's stream and must equal the reconstructions bit for bit, and
// the channels must be idle. Figures printed: core cycles per MB of each frame (T_END - T_START
// of its status area) and luma reference bytes per MB (AXI reads of the reference's tiled luma,
// counted by the monitor), with their averages. A cycle watchdog (40,000 core cycles plus a
// budget per MB of the plan) ends a run that has not finished by then and prints how far each
// channel got, with CH_STATUS, CH_DESC_TAIL and CH_BS_WR_PTR.
class fv_venc_enc_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;
  typedef fv_venc_enc_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) chan_t;

  // Watchdog: core cycles for reset and set-up, and per MB of the plan (a generous multiple of
  // the 240-cycle target of the requirements plus the slice latency of the pipeline).
  localparam longint unsigned SetupCycles = 40000;
  localparam int NumClients = 11;  // AXI IDs FV_CLI_DESC .. FV_CLI_BSW (doc/interfaces.rst)

  env_t env;
  string name;
  string work;
  fv_env_pkg::fv_env_scoreboard sb;
  fv_env_pkg::fv_env_cov cov;
  fv_env_pkg::fv_env_producer prod;
  chan_t chans[$];
  longint unsigned cycles_per_mb;  // watchdog budget per MB (a test with slow memory raises it)
  longint unsigned watchdog_cycles;
  int unsigned n_irq;
  int unsigned n_irq_idle;  // services that found no pending cause
  longint last_irq_cycle;
  bit done;
  bit waiting_irq;  // the interrupt service waits for irq (no APB access in progress)
  bit expired;  // the watchdog has expired and owns the APB agent
  bit check_belt;  // compare the belt tops of sch's group-start events with the model's
  bit isr_hold;  // a test's background holds the interrupt service (while it resets the core)

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    env  = new(vif, axi_vif, apb_vif, cfg, test_name);
    name = test_name;
    if (!$value$plusargs("work=%s", work)) work = ".";
    cov                    = new();
    sb                     = new(env.mem.store, cov, work);
    prod                   = new(env.mem.store, null, work);
    n_irq                  = 0;
    n_irq_idle             = 0;
    last_irq_cycle         = 0;
    done                   = 1'b0;
    isr_hold               = 1'b0;
    cycles_per_mb          = 3000;
    check_belt             = 1'b0;
    // The monitor's burst lists are not used: counts and windows only.
    env.mem.monitor.record = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Hooks of the tests
  // ---------------------------------------------------------------------------------------------
  // Channels and frames of the test; 0 on success.
  virtual function int plan();
    env.fail("the base class plans no frame");
    return -1;
  endfunction

  // Checks of the test's own conditions (the stimulus reaches its race, and so on), called
  // after the plan; failures go to env.fail.
  virtual function void check_plan();
  endfunction

  // Checks of the test's own at the end of the run (before the verdict).
  virtual function void check_end();
  endfunction

  // Runs beside the interrupt service (AXI stalls and the like); must return when done is set.
  virtual task automatic background();
  endtask

  // Group-start event of sch to rfc seen by the harness (fields of FV_GRP, belt tops in MB
  // rows): handed to its channel, which compares the belt tops with the model's (tests that set
  // check_belt).
  function void grp_event(int ch, bit frmf, int ft, int gy0, int rows, bit rit, int rrow, int bt0,
                          int bt1);
    if (!check_belt) return;
    foreach (chans[k])
    if (chans[k].ch == ch) chans[k].grp_event(frmf, ft, gy0, rows, rit, rrow, bt0, bt1);
  endfunction

  // dbf's RECW client port seen by the harness in a core cycle with a request handshake (req)
  // or a write response (rsp); a test that counts outstanding writes overrides it.
  virtual function void recw_event(bit req, bit rsp);
  endfunction

  // Row record of vlc to nal (vlc_nal_row) seen by the harness: channel, MB row, its RUN_LAST
  // flag, core cycle; for tests that time an abort's drain from the run's last row record.
  virtual function void row_event(int ch, int mby, bit run_last, longint cycle);
  endfunction

  // Change of sch_abort seen by the harness (bit t: the frame of tag t is aborted), at core cycle
  // cycle; for tests that time an abort's effect.
  virtual function void abort_event(int bits, longint cycle);
  endfunction

  // Called when the watchdog expires, before the test fails: a test's partial figures.
  virtual function void report_expired();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Helpers for plan()
  // ---------------------------------------------------------------------------------------------
  function chan_t add_chan(int ch, bit is_rt);
    chan_t c = new(env, sb, prod, cov, ch, is_rt);
    chans.push_back(c);
    return c;
  endfunction

  // Frame index of a lavfi source of w x h pixels; null (and a failure) when ffmpeg fails.
  function fv_env_pkg::fv_env_frame lavfi_frame(string source, int w, int h, int frames, int index,
                                                string filters = "");
    string                   path;
    fv_env_pkg::fv_env_frame f;
    path = prod.lavfi_file(source, w, h, frames, filters);
    if (path == "") begin
      env.fail($sformatf("ffmpeg could not make %0d frames of %s at %0dx%0d", frames, source, w, h
               ));
      return null;
    end
    f = prod.file_frame(path, w, h, index);
    if (f == null) env.fail($sformatf("%s frame %0d missing in %s", source, index, path));
    return f;
  endfunction

  // An IDR frame then P frames of one channel from a lavfi source, layout by the arguments.
  function int add_ipp(chan_t c, string source, int frames, bit nv12, int w, int h, int y_stride,
                       int c_stride, int cx, int cy, int cw, int chh, int slice_h,
                       string filters = "");
    for (int i = 0; i < frames; i++) begin
      fv_env_pkg::fv_env_frame  f = lavfi_frame(source, w, h, frames, i, filters);
      fv_env_pkg::fv_env_layout lay;
      if (f == null) return -1;
      lay = new(nv12, w, h, y_stride, c_stride, cx, cy, cw, chh, c.src_base(i));
      if (c.add_frame(
          f, lay, i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P, i == 0, slice_h
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  function int total_mbs();
    int n = 0;
    foreach (chans[k]) foreach (chans[k].frame_mbs[i]) n += chans[k].frame_mbs[i];
    return n;
  endfunction

  function int frames_left();
    int n = 0;
    foreach (chans[k]) n += chans[k].descs.size() - chans[k].n_done;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
  function string client_name(int id);
    string names[NumClients] = '{
      "DESC",
      "SRC",
      "FILL",
      "CFETCH",
      "COLR",
      "COLW",
      "RECW",
      "DBSV",
      "STGW",
      "STGR",
      "BSW"
    };
    return (id >= 0 && id < NumClients) ? names[id] : $sformatf("ID %0d", id);
  endfunction

  function void print_bus();
    string s = "";
    for (int id = 0; id < NumClients; id++) begin
      longint unsigned r = env.mem.monitor.bytes_read_id(unsigned'(id));
      longint unsigned w = env.mem.monitor.bytes_written_id(unsigned'(id));
      if (r != 0 || w != 0) s = {s, $sformatf(" %s %0d/%0d", client_name(id), r, w)};
    end
    if (s.len() == 0) s = " none";
    $display("%s: AXI bytes read/written per client:%s; %0d read and %0d write bursts", name, s,
             env.mem.monitor.n_rd, env.mem.monitor.n_wr);
  endfunction

  function void print_progress();
    foreach (chans[k]) begin
      chan_t c = chans[k];
      $display("%s: channel %0d: %0d of %0d frames completed, %0d ring publications, %0d bytes %s",
               name, c.ch, c.n_done, c.descs.size(), c.n_publish, sb.chan(c.ch).consumed,
               $sformatf("of %0d expected", sb.chan(c.ch).exp_all.size()));
    end
    $display("%s: %0d interrupts serviced, the last at core cycle %0d; irq %b", name, n_irq,
             last_irq_cycle, env.vif.irq);
    print_bus();
  endfunction

  task automatic watchdog();
    for (longint unsigned i = 0; i < watchdog_cycles; i++) @(posedge env.vif.core_clk);
    $display("%t %s: watchdog expired at core cycle %0d (%0d cycles after the start)", $time, name,
             env.vif.core_cycle, watchdog_cycles);
    expired = 1'b1;
    print_progress();
    if (waiting_irq) begin
      foreach (chans[k]) begin
        bit [31:0] st;
        bit [31:0] tl;
        bit [31:0] wp;
        env.rd_ok(chans[k].ca("CH_STATUS"), st);
        env.rd_ok(chans[k].ca("CH_DESC_TAIL"), tl);
        env.rd_ok(chans[k].ca("CH_BS_WR_PTR"), wp);
        $display("%s: channel %0d: CH_STATUS 0x%08h, CH_DESC_TAIL %0d (HEAD %0d), %s %0d", name,
                 chans[k].ch, st, tl, prod.desc_head[chans[k].ch], "CH_BS_WR_PTR", wp);
      end
    end
    sb.report();
    report_expired();
    $display("TEST FAILED %s: watchdog expired after %0d core cycles, %0d of %0d frames %s", name,
             watchdog_cycles, total_frames() - frames_left(), total_frames(),
             $sformatf("completed (%0d errors before)", env.errors));
    $finish;
  endtask

  function int total_frames();
    int n = 0;
    foreach (chans[k]) n += chans[k].descs.size();
    return n;
  endfunction

  // One interrupt: IRQ_SUMMARY, then each channel with a PEND bit.
  virtual task automatic service();
    bit [31:0] s;
    n_irq++;
    last_irq_cycle = env.vif.core_cycle;
    env.rd_ok(env.ga("IRQ_SUMMARY"), s);
    if (s[7:0] == 0) n_irq_idle++;
    foreach (chans[k]) if (s[chans[k].ch]) chans[k].service();
  endtask

  // Cycles per MB and luma reference bytes per MB of every frame, and their averages.
  function void report_figures();
    longint unsigned cyc_all = 0;
    longint unsigned mbs_all = 0;
    longint unsigned ref_p = 0;
    longint unsigned mbs_p = 0;
    foreach (chans[k]) begin
      chan_t c = chans[k];
      for (int i = 0; i < c.n_done; i++) begin
        longint unsigned cyc = (c.t_end[i] - c.t_start[i]) & 64'hFFFF_FFFF;
        longint unsigned rb = 0;
        string           t = "B";
        if (c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_I) t = "I";
        if (c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_P) t = "P";
        if (i < c.frame_l0.size() && c.frame_l0[i] >= 0)
          rb = env.mem.monitor.bytes_read_win($sformatf("ch%0d_rec%0d", c.ch, c.frame_l0[i]));
        cyc_all += cyc;
        mbs_all += 64'(unsigned'(c.frame_mbs[i]));
        if (c.frame_type[i] == fv_env_pkg::FV_DSC_TYPE_P) begin
          ref_p += rb;
          mbs_p += 64'(unsigned'(c.frame_mbs[i]));
        end
        $display("%s: channel %0d frame %0d (%s, %0d MBs): %0d core cycles (%0.1f per MB), %s %0d",
                 name, c.ch, i, t, c.frame_mbs[i], cyc, real'(cyc) / real'(c.frame_mbs[i]),
                 $sformatf("luma reference bytes %0d (%0.1f per MB), CH_REF_BYTES", rb,
                           real'(rb) / real'(c.frame_mbs[i])),
                 i < c.ref_reg.size() ? c.ref_reg[i] : 0);
        $display("%s: channel %0d frame %0d seen complete %0d core cycles after the doorbell",
                 name, c.ch, i, c.done_cycle[i] - c.doorbell_cycle);
      end
    end
    if (mbs_all > 0)
      $display(
        "%s: measured %0.1f core cycles per MB over %0d MBs",
        name,
        real'(cyc_all) / real'(mbs_all),
        mbs_all
      );
    if (mbs_p > 0)
      $display(
        "%s: measured %0.1f luma reference bytes per MB over %0d P-frame MBs",
        name,
        real'(ref_p) / real'(mbs_p),
        mbs_p
      );
  endfunction

  virtual task automatic run();
    int model_cfg;
    $display("%s: starting (%s, %0d channels)", name, env.cfg.name, env.cfg.num_ch);
    env.assert_resets();
    env.start();
`ifdef FV_CFG_SENSOR
    model_cfg = fvm_dpi_pkg::FVM_CFG_SENSOR;
`else
    model_cfg = fvm_dpi_pkg::FVM_CFG_MULTICAM;
`endif
    if (fvm_dpi_pkg::fvm_dpi_init(model_cfg, int'(env.cfg.num_ch)) != 0) env.fail("model init");
    if (plan() != 0 || total_frames() == 0) begin
      env.fail("the test's plan failed; nothing submitted");
      env.finish();
      return;
    end
    foreach (chans[k])
      $display("%s: channel %0d plan: %s", name, chans[k].ch, chans[k].stats_string());
    check_plan();
    watchdog_cycles = SetupCycles + cycles_per_mb * 64'(unsigned'(total_mbs()));
    $display("%s: %0d frames, %0d MBs on %0d channels; watchdog %0d core cycles", name,
             total_frames(), total_mbs(), chans.size(), watchdog_cycles);
    fork
      watchdog();
    join_none
    env.release_resets();
    env.wr_ok(env.ga("TIMER_PRESCALE"), 32'd0, "TIMER.TICK per core cycle");
    env.wr_ok(env.ga("CTRL"), 32'h7, "CTRL.EN, IRQ_EN and FME_EN");
    foreach (chans[k]) chans[k].setup();
    foreach (chans[k]) chans[k].submit();
    fork
      background();
    join_none
    while (frames_left() > 0) begin
      waiting_irq = 1'b1;
      wait ((env.vif.irq === 1'b1 && !isr_hold) || expired);
      // After the watchdog has expired it reads the status registers: stay off the APB
      if (expired) wait (1'b0);
      waiting_irq = 1'b0;
      service();
      // irq follows the cleared status one PCLK cycle later
      env.wait_pclk(2);
    end
    done = 1'b1;
    env.wait_pclk(16);
    if (env.vif.irq !== 1'b0) env.fail("irq high after every cause was serviced");
    foreach (chans[k]) chans[k].final_regs();
    env.check(env.ga("GSTATUS"), 32'h1, 32'h1, "GSTATUS.IDLE after the last frame");
    foreach (chans[k]) begin
      sb.check_ffmpeg(chans[k].ch);
      sb.final_check(chans[k].ch);
      if (sb.chan(chans[k].ch).frames_checked != chans[k].descs.size())
        env.fail($sformatf(
                 "channel %0d: %0d of %0d frames checked",
                 chans[k].ch,
                 sb.chan(
                   chans[k].ch
                 ).frames_checked,
                 chans[k].descs.size()
                 ));
    end
    sb.report();
    report_figures();
    print_bus();
    check_end();
    if (sb.total() != 0) env.fail($sformatf("%0d scoreboard mismatches", sb.total()));
    if (env.mem.store.uninit_reads != 0)
      env.note($sformatf("%0d reads of memory never written", env.mem.store.uninit_reads));
    env.finish();
  endtask

endclass
