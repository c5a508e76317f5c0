// fv_venc_top_rst_test: resets under traffic at the top level, for either configuration
// (doc/integration.rst, clocks and resets; doc/registers.rst, soft reset). The descriptor
// service and checks are those of fv_venc_top_desc_test, which this test extends.
// 1. A batch of invalid descriptors on channel 0 completes (the reference run).
// 2. CTRL.SOFT_RST while AXI bursts are outstanding (long read and write latency), once with a
//    descriptor fetch and once with a status write outstanding: every burst outstanding
//    completes on AXI before SOFT_RST reads 0, no new AXI burst starts from DrainSettle core
//    cycles after the SOFT_RST write (doc/mem.rst, soft-reset drain; the bound checker
//    fv_mem_chk checks at every cycle that nothing is granted and every W beat entering the W
//    register has WSTRB zero while the drain lasts), and while it reads 1 other shadow and core
//    registers refuse accesses (PSLVERR rule 7); the register file keeps its values except
//    CTRL.EN and CH_CTRL.EN; every core-domain register is at its reset value
//    (CH_STATUS.DESC_EMPTY excepted: HEAD keeps its value while TAIL returns to 0); the channel,
//    restarted as the driver does, processes descriptors as before.
// 3. The three resets asserted together (the block's only supported hardware reset,
//    doc/integration.rst) while AXI bursts are outstanding and an APB read of a core register
//    waits for its crossing: no AXI request valid and irq low in reset; after it every register
//    of the map reads its reset value; the channel, programmed again, processes descriptors as
//    before.
// 4. Valid descriptors are fetched, start frames and complete (fv_venc_top_desc_test, part b).
// 5. With +fv_rst_started_frame: a started frame is aborted and drains (ABORT_DONE, CH_ABORT
//    reads 0, FSTAT ABORTED or OK, TAIL past it; doc/registers.rst, abort sequence), then
//    CTRL.SOFT_RST completes, core registers are at reset, and the channel recovers: failing
//    descriptors, then a valid frame coded OK (registered as a test of its own).
// Every AXI burst after a reset must belong to the new submissions (checked by the ring).
class fv_venc_top_rst_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_top_desc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int unsigned SlowLatency = 300;  // AXI cycles of a burst held outstanding
  localparam int unsigned TrafficWait = 40000;  // core cycles to wait for outstanding bursts
  // Core cycles after the SOFT_RST write for the requests already granted to pass the crossing
  localparam int unsigned DrainSettle = 100;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string name);
    super.new(vif, axi_vif, apb_vif, cfg, name);
  endfunction

  function fv_venc_top_desc_q_t bad_batch(int unsigned cnt);
    fv_venc_top_desc_q_t b;
    for (int unsigned i = 0; i < cnt; i++) begin
      fv_venc_top_desc d = make_bad($urandom_range(NumBadKinds - 1));
      if (d.slice_h == 2'(fv_venc_top_desc::SliceFrame)) d = make_bad(0);
      b.push_back(d);
    end
    return b;
  endfunction

  task automatic set_latency(bit slow);
    if (slow) begin
      env.mem_cfg.rd_lat_min = SlowLatency;
      env.mem_cfg.rd_lat_max = SlowLatency + 100;
      env.mem_cfg.wr_lat_min = SlowLatency;
      env.mem_cfg.wr_lat_max = SlowLatency + 100;
    end else begin
      env.mem_cfg.rd_lat_min = 1;
      env.mem_cfg.rd_lat_max = 24;
      env.mem_cfg.wr_lat_min = 1;
      env.mem_cfg.wr_lat_max = 24;
    end
  endtask

  function int unsigned rd_open();
    return env.mem.monitor.rd_open.size();
  endfunction

  // Write bursts whose address or data has been seen and whose response has not.
  function int unsigned wr_open();
    return env.mem.monitor.aw_open.size() + env.mem.monitor.w_open.size() +
        env.mem.monitor.b_wait.size();
  endfunction

  // Push a batch of invalid descriptors and wait until a descriptor fetch (want_write = 0) or
  // a status write (want_write = 1) is outstanding on AXI; bursts of the other direction may be
  // outstanding as well.
  task automatic push_until_traffic(ring_t r, bit want_write, output bit seen);
    fv_venc_top_desc_q_t b = bad_batch(r.n - 1);
    seen = 1'b0;
    r.push(b);
    for (int unsigned i = 0; i < TrafficWait && !seen; i++) begin
      @(posedge env.vif.core_clk);
      seen = want_write ? (wr_open() > 0) : (rd_open() > 0);
    end
    if (!seen)
      env.fail($sformatf(
               "%s: no %s outstanding after the doorbell",
               r.tag(),
               want_write ? "status write" : "descriptor fetch"
               ));
    env.note($sformatf("%s: %0d reads and %0d writes outstanding", r.tag(), rd_open(), wr_open()));
  endtask

  task automatic common_setup(ring_t r);
    env.wr_ok(env.ga("TIMER_PRESCALE"), TimerDiv, "timer prescaler");
    env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | 32'h3, "CTRL.EN and IRQ_EN");
    r.setup();
  endtask

  // Every core-domain register at its reset value (TIMER excepted: it runs); skip_mask bits of
  // CH_STATUS of channel skip_ch are not compared.
  task automatic check_core_reset(string what, int unsigned skip_ch, bit [31:0] skip_mask);
    foreach (env.rm.regs[i]) begin
      fv_venc_reg_model::reg_t rg = env.rm.regs[i];
      if (rg.dom != fv_venc_reg_model::DomCore || rg.name == "TIMER") continue;
      for (int unsigned c = 0; c < (rg.chan ? env.cfg.num_ch : 1); c++)
      env.check(env.rm.addr(rg, c), rg.rst,
                (rg.name == "CH_STATUS" && c == skip_ch) ? ~skip_mask : '1, what);
    end
  endtask

  // Every register of the map at its reset value (TIMER excepted: it runs).
  task automatic check_reset_values(string what);
    foreach (env.rm.regs[i]) begin
      fv_venc_reg_model::reg_t rg = env.rm.regs[i];
      if (rg.name == "TIMER") continue;
      for (int unsigned c = 0; c < (rg.chan ? env.cfg.num_ch : 1); c++)
      env.check(env.rm.addr(rg, c), rg.rst, '1, what);
    end
  endtask

  task automatic soft_reset_under_traffic(ring_t r, bit want_write);
    bit                 seen;
    bit          [31:0] ctrl;
    bit                 done;
    int unsigned        n_rd_before;
    int unsigned        n_wr_before;
    bit          [31:0] qos_before;
    bit          [31:0] size_before;
    bit          [31:0] head_before;
    int unsigned        n_judged = 0;
    int unsigned        n_rd_settled = 0;
    int unsigned        n_wr_settled = 0;
    bit                 settled = 1'b0;
    bit          [31:0] soft_rst = env.rm.bit_of("CTRL.SOFT_RST");
    set_latency(1'b1);
    env.rd_ok(r.ca("CH_QOS"), qos_before);
    env.rd_ok(r.ca("CH_DESC_SIZE"), size_before);
    push_until_traffic(r, want_write, seen);
    env.rd_ok(r.ca("CH_DESC_HEAD"), head_before);
    n_rd_before = env.mem.monitor.n_rd + rd_open();
    n_wr_before = env.mem.monitor.n_wr + wr_open();
    env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | 32'h3 | env.rm.get("CTRL").w1smask,
              "CTRL.SOFT_RST with bursts outstanding");
    // The bursts seen by DrainSettle cycles after the write are all there will be until the
    // soft reset completes.
    fork
      begin
        env.wait_core(DrainSettle);
        n_rd_settled = env.mem.monitor.n_rd + rd_open();
        n_wr_settled = env.mem.monitor.n_wr + wr_open();
        settled      = 1'b1;
      end
    join_none
    // While SOFT_RST reads 1, shadow and core registers other than CTRL refuse every access
    // (doc/registers.rst, PSLVERR rule 7); an access is judged when CTRL reads 1 before and
    // after it. The outstanding bursts keep the soft reset waiting long enough.
    done = 1'b0;
    for (int unsigned i = 0; i < PollReads && !done; i++) begin
      env.rd_ok(env.ga("CTRL"), ctrl);
      done = (ctrl & soft_rst) == 0;
      if (!done) begin
        bit        e_rd;
        bit        e_wr;
        bit [31:0] d;
        env.rd(r.ca((i % 2 != 0) ? "CH_QOS" : "CH_DESC_TAIL"), d, e_rd);
        env.wr(r.ca("CH_QOS"), qos_before, e_wr);
        env.rd_ok(env.ga("CTRL"), ctrl);
        if ((ctrl & soft_rst) != 0) begin
          n_judged++;
          if (!e_rd) env.fail("a read during the soft reset completed without PSLVERR");
          if (!e_wr) env.fail("a CH_QOS write during the soft reset completed without PSLVERR");
        end
        env.wait_pclk(4);
      end
    end
    if (!done) env.fail("CTRL.SOFT_RST still reads 1 after the polling limit");
    if (n_judged == 0) env.fail("the soft reset ended before an access could be judged");
    if (!settled) env.fail("the soft reset ended before the drain's settle time");
    else if (env.mem.monitor.n_rd != n_rd_settled || env.mem.monitor.n_wr != n_wr_settled)
      env.fail($sformatf(
               "%0d reads and %0d writes on AXI started during the soft-reset drain",
               env.mem.monitor.n_rd - n_rd_settled,
               env.mem.monitor.n_wr - n_wr_settled
               ));
    // Every AXI transaction outstanding at the soft reset completed first
    if (rd_open() != 0 || wr_open() != 0)
      env.fail(
        $sformatf(
        "%0d reads and %0d writes still open on AXI when SOFT_RST reads 0", rd_open(), wr_open()));
    if (env.mem.monitor.n_rd < n_rd_before || env.mem.monitor.n_wr < n_wr_before)
      env.fail($sformatf(
               "bursts outstanding at the soft reset did not complete: %0d of %0d %s",
               env.mem.monitor.n_rd + env.mem.monitor.n_wr,
               n_rd_before + n_wr_before,
               "reads and writes"
               ));
    take_bus();
    env.check(env.ga("CTRL"), (env.rm.get("CTRL").rst | 32'h2), '1,
              "after soft reset: EN cleared, IRQ_EN and FME_EN kept");
    env.check(r.ca("CH_CTRL"), 0, '1, "CH_CTRL.EN cleared by the soft reset");
    env.check(r.ca("CH_QOS"), qos_before, '1, "CH_QOS kept by the soft reset");
    env.check(r.ca("CH_DESC_SIZE"), size_before, '1, "CH_DESC_SIZE kept by the soft reset");
    env.check(r.ca("CH_DESC_HEAD"), head_before, '1, "CH_DESC_HEAD kept by the soft reset");
    check_core_reset("core register at its reset value after the soft reset", r.ch, env.rm.bit_of(
                     "CH_STATUS.DESC_EMPTY"));
    // Restart as the driver does: drop the pending entries, enable, push again
    r.subs.delete();
    set_latency(1'b0);
    env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | 32'h3, "CTRL.EN after soft reset");
    env.wr_ok(r.ca("CH_DESC_SIZE"), r.n, "ring size rewritten: clears HEAD and TAIL");
    env.check(r.ca("CH_DESC_HEAD"), 0, '1, "HEAD cleared by the ring size write");
    r.head     = 0;
    r.tail     = 0;
    r.need_idr = 1'b1;
    env.wr_ok(r.ca("CH_INT_STATUS"), 32'h3F, "clear causes");
    env.wr_ok(r.ca("CH_CTRL"), 1, "CH_CTRL.EN after soft reset");
    run_batch(r, bad_batch(r.n - 1), 0);
  endtask

  // An APB read of a core-domain register (CH_DESC_TAIL of channel ch) cut by the three resets
  // while it waits for its crossing: the resets are asserted after one or two access cycles with
  // PREADY low; the master then abandons the access. The APB driver is kept off the bus.
  task automatic reset_during_apb_access(int unsigned ch);
    bit [31:0] a = env.ca("CH_DESC_TAIL", ch);
    bit        waiting = 1'b1;
    env.apb.driver.bus.get(1);
    @(posedge env.vif.PCLK);
    env.apb_vif.PSEL    <= 1'b1;
    env.apb_vif.PENABLE <= 1'b0;
    env.apb_vif.PWRITE  <= 1'b0;
    env.apb_vif.PADDR   <= a;
    env.apb_vif.PWDATA  <= 32'd0;
    env.apb_vif.PSTRB   <= 4'h0;
    env.apb_vif.PPROT   <= 3'd0;
    @(posedge env.vif.PCLK);
    env.apb_vif.PENABLE <= 1'b1;
    repeat ($urandom_range(
      2, 1
    )) begin
      @(posedge env.vif.PCLK);
      if (env.apb_vif.PREADY === 1'b1) waiting = 1'b0;
    end
    if (!waiting) env.fail("the APB read of CH_DESC_TAIL completed before the resets");
    #($urandom_range(1, 99) * 0.1ns);
    env.assert_resets();
    @(posedge env.vif.PCLK);
    env.apb_vif.PSEL    <= 1'b0;
    env.apb_vif.PENABLE <= 1'b0;
    env.apb.driver.bus.put(1);
  endtask

  task automatic hard_reset_under_traffic(ring_t r);
    bit seen;
    set_latency(1'b1);
    push_until_traffic(r, 1'b1, seen);
    env.wait_core($urandom_range(60));
    reset_during_apb_access(r.ch);
    env.wait_pclk(3);
    if (env.axi_vif.arvalid !== 1'b0 || env.axi_vif.awvalid !== 1'b0 || env.axi_vif.wvalid !== 1'b0)
      env.fail("an AXI request valid is not low while the resets are asserted");
    if (env.vif.irq !== 1'b0) env.fail("irq is not low while the resets are asserted");
    take_bus();
    r.subs.delete();
    set_latency(1'b0);
    env.release_resets();
    if (env.vif.out_known !== 1'b1) env.fail("an output is unknown after the reset");
    check_reset_values("reset value after a reset under traffic");
    rd_cur = env.mem.monitor.rd_done.size();
    wr_cur = env.mem.monitor.wr_done.size();
    common_setup(r);
    run_batch(r, bad_batch(r.n - 1), 1);
    run_batch(r, bad_batch(r.n - 1), 2);
  endtask

  // 5. A started frame is aborted and drains (abort_started()); CTRL.SOFT_RST then completes:
  // SOFT_RST reads 0 again, CH_ABORT.ABORT reads 0, the register file keeps its values, the
  // core registers are at their reset values, and the channel, restarted, processes failing
  // descriptors and codes valid frames (part_valid()). Should the soft reset not complete, the
  // three resets are asserted so that the restart is still checked.
  task automatic soft_reset_started_frame(ring_t r);
    bit [31:0] v;
    bit        ok;
    bit [31:0] head_before;
    bit [31:0] qos_before;
    bit [31:0] soft_rst = env.rm.bit_of("CTRL.SOFT_RST");
    abort_started(r);
    env.rd_ok(r.ca("CH_DESC_HEAD"), head_before);
    env.rd_ok(r.ca("CH_QOS"), qos_before);
    env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | 32'h3 | env.rm.get("CTRL").w1smask,
              "CTRL.SOFT_RST after the aborted frame drained");
    env.poll(env.ga("CTRL"), soft_rst, 32'd0, PollReads, v, ok);
    take_bus();
    if (!ok) begin
      env.fail({
               "CTRL.SOFT_RST still reads 1 after the polling limit after an aborted frame ",
               "drained (doc/registers.rst, soft reset); the three resets follow"
               });
      env.assert_resets();
      env.release_resets();
      rd_cur = env.mem.monitor.rd_done.size();
      wr_cur = env.mem.monitor.wr_done.size();
      r.subs.delete();
      common_setup(r);
    end else begin
      env.check(r.ca("CH_ABORT"), 0, '1, "CH_ABORT.ABORT reads 0 after the soft reset");
      env.check(env.ga("CTRL"), (env.rm.get("CTRL").rst | 32'h2), '1,
                "after soft reset: EN cleared, IRQ_EN and FME_EN kept");
      env.check(r.ca("CH_QOS"), qos_before, '1, "CH_QOS kept by the soft reset");
      env.check(r.ca("CH_DESC_HEAD"), head_before, '1, "CH_DESC_HEAD kept by the soft reset");
      check_core_reset("core register at its reset value after the soft reset (aborted frame)",
                       r.ch, env.rm.bit_of("CH_STATUS.DESC_EMPTY"));
      r.subs.delete();
      env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | 32'h3, "CTRL.EN after soft reset");
      env.wr_ok(r.ca("CH_DESC_SIZE"), r.n, "ring size rewritten: clears HEAD and TAIL");
      // The soft reset returns CH_BS_WR_PTR to 0 while CH_BS_RD_PTR (APB side) keeps its value;
      // the bitstream ring size write clears both (doc/registers.rst, bitstream ring)
      env.wr_ok(r.ca("CH_BS_SIZE"), 32'(ring_t::BsSize), "bitstream ring size rewritten");
      env.check(r.ca("CH_BS_RD_PTR"), 0, '1, "CH_BS_RD_PTR cleared by the ring size write");
      r.head     = 0;
      r.tail     = 0;
      r.need_idr = 1'b1;
      env.wr_ok(r.ca("CH_INT_STATUS"), 32'h3F, "clear causes");
      env.wr_ok(r.ca("CH_CTRL"), 1, "CH_CTRL.EN after soft reset");
    end
    run_batch(r, bad_batch(r.n - 1), 0);
    // The channel codes frames again
    part_valid(r);
  endtask

  virtual task automatic run();
    ring_t r0;
    $display("%s: starting (%s, %0d channels)", name, env.cfg.name, env.cfg.num_ch);
    fork
      env.watchdog(WatchdogCycles);
    join_none
    env.assert_resets();
    env.start();
    env.release_resets();
    r0 = new(env, 0, 64'h02_4000_0000 + 64'h80 * $urandom_range(255), $urandom_range(6, 3), 1'b0);
    rings.push_back(r0);
    common_setup(r0);
    $display("%t %s: 1. reference run", $time, name);
    $fflush();
    run_batch(r0, bad_batch(r0.n - 1), 0);
    $display("%t %s: 2. soft reset with a read, then with a write outstanding", $time, name);
    $fflush();
    soft_reset_under_traffic(r0, 1'b0);
    soft_reset_under_traffic(r0, 1'b1);
    $display("%t %s: 3. resets asserted with bursts and an APB access outstanding", $time, name);
    $fflush();
    hard_reset_under_traffic(r0);
    check_irq_low("after the restart");
    $display("%t %s: 4. a valid descriptor after the resets", $time, name);
    $fflush();
    part_valid(r0);
    if ($test$plusargs("fv_rst_started_frame")) begin
      $display("%t %s: 5. CH_ABORT of a started frame, then soft reset", $time, name);
      $fflush();
      soft_reset_started_frame(r0);
    end
    check_irq_low("at the end");
    report_counts();
    env.finish();
  endtask

endclass
