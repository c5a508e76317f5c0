// fv_venc_enc_soft_rst_test: CTRL.SOFT_RST while two channels code (doc/testplan.rst, abort
// sequence and soft reset: fv_venc_enc_soft_rst_multicam; doc/registers.rst, soft reset).
// Channel 0 (best-effort, 64x48) and the last channel (real-time, 64x96) get four and three
// frames (IDR then P, one-row slices) at the first doorbell and two more (IDR, P) held back.
// Once both have completed a frame, the interrupt service is held, both rings are consumed and
// CTRL.SOFT_RST is written. Checks, from the specification:
//  - the drain: every write beat taken on AXI later than DrainAxiCycles after the CTRL write
//    completed has WSTRB all low (the write data of frames in flight is dropped; bursts already
//    started finish with all strobes low); the bound stands for the crossing of the request to
//    the AXI domain, which the specification does not give in cycles;
//  - CTRL.SOFT_RST reads 0 within the polling limit, with no AXI burst still open;
//  - after it: CTRL.EN 0 with IRQ_EN and FME_EN kept, every CH_CTRL.EN 0, CH_STATUS.NEED_IDR 1
//    and BUSY 0, CH_DESC_TAIL and CH_BS_WR_PTR 0 (core-domain registers at reset);
//  - each channel's frames not seen complete: a frame whose status area reads DONE is checked by
//    the scoreboard (OK, or ABORTED with a prefix of its slices) with its bytes up to its
//    RING_END; any other one cut by the reset may have published a prefix of its slices only
//    (as far as the rings were consumed before the CTRL write: CH_BS_WR_PTR is reset with the
//    core, so slices published after that read are not seen), a later one nothing;
//  - restart as doc/registers.rst describes (CH_DESC_SIZE and CH_BS_SIZE rewritten to clear the
//    pointers, CTRL.EN, CH_CTRL.EN, the held-back IDR and P frames pushed from ring entry 0): both
//    channels' later frames bit-exact with the model and decoded by ffmpeg.
class fv_venc_enc_soft_rst_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam longint DrainAxiCycles = 16;
  localparam int PollReads = 2000;
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;

  int     first_n                                               [2];
  bit     watching;
  longint w_after;  // AXI cycles since the CTRL write completed
  int     n_w_late_strobed;
  int     n_w_late;
  int     n_w_early;
  int     n_cut;
  int     n_done_at_reset;
  bit     reset_done;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    first_n          = '{4, 3};
    watching         = 1'b0;
    w_after          = 0;
    n_w_late_strobed = 0;
    n_w_late         = 0;
    n_w_early        = 0;
    n_cut            = 0;
    n_done_at_reset  = 0;
    reset_done       = 1'b0;
  endfunction

  function int add(chan_t c, string src, int frames, int i, int w, int h, int ftype, string filt);
    fv_env_pkg::fv_env_frame  f = lavfi_frame(src, w, h, frames, i, filt);
    fv_env_pkg::fv_env_layout lay;
    if (f == null) return -1;
    lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
    return c.add_frame(f, lay, ftype, ftype == I, fv_env_pkg::FV_DSC_SLICE_ROW);
  endfunction

  virtual function int plan();
    chan_t c0;
    chan_t c1;
    if (env.cfg.num_ch < 3) begin
      env.fail("the soft-reset test is planned for the multi-camera configuration");
      return -1;
    end
    c0 = add_chan(0, 1'b0);
    c1 = add_chan(int'(env.cfg.num_ch) - 1, 1'b1);
    foreach (chans[k]) begin
      chan_t c = chans[k];
      int    n = first_n[k] + 2;
      int    h = k == 0 ? 48 : 96;
      c.n_first     = first_n[k];
      c.vary_idr_id = 1'b1;
      c.model_setup();
      sb.set_deferred(c.ch);
      for (int i = 0; i < n; i++)
      if (add(
          c,
          k == 0 ? "testsrc2" : "smptebars",
          n,
          i,
          64,
          h,
          (i == 0 || i == first_n[k]) ? I : P,
          k == 0 ? "" : "noise=alls=20:allf=t"
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  // W beats from the CTRL write's completion on.
  task automatic watch_w();
    while (watching) begin
      @(posedge env.axi_vif.aclk);
      w_after++;
      if (env.axi_vif.wvalid === 1'b1 && env.axi_vif.wready === 1'b1) begin
        if (w_after <= DrainAxiCycles) n_w_early++;
        else begin
          n_w_late++;
          if (env.axi_vif.wstrb != 0) n_w_late_strobed++;
        end
      end
    end
  endtask

  // Frames of channel c not seen complete before the reset.
  task automatic settle(chan_t c);
    bit cut = 1'b0;
    while (c.n_done < c.n_first) begin
      int k = c.n_done;
      addr_t da = prod.desc_addr(c.ch, c.desc_idx[k]);
      bit [31:0] st0 = chan_t::word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT0_OFS));
      if (!cut && st0[fv_env_pkg::FV_DSC_DONE_BIT]) begin
        // Completed before the reset; ABORTED when the reset's cause reached it first. Its
        // slices up to RING_END were published after the rings were last consumed.
        int re = int'(chan_t::word_at(
          env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_RING_END_OFS)
        ) & 32'h0FFF_FFFF);
        if (re != c.rd_ptr) begin
          void'(sb.publish(c.ch, re));
          c.rd_ptr = re;
        end
        if (int'(st0[7:0]) == fv_regs_pkg::FV_FSTAT_ABORTED)
          sb.set_next_code(c.ch, fv_regs_pkg::FV_FSTAT_ABORTED);
        sb.check_frame(c.ch, c.descs[k], da, c.desc_idx[k]);
        n_done_at_reset++;
        env.note($sformatf("%s frame %0d completed before the reset, STAT0 0x%08h", c.tag(), k, st0
                 ));
      end else begin
        if (st0[fv_env_pkg::FV_DSC_DONE_BIT])
          env.fail($sformatf(
                   "%s frame %0d: status written after an earlier frame was cut", c.tag(), k));
        sb.drop_frame(c.ch, c.desc_idx[k]);
        cut = 1'b1;
        n_cut++;
      end
      c.t_start.push_back(0);
      c.t_end.push_back(0);
      c.done_cycle.push_back(env.vif.core_cycle);
      c.n_done++;
    end
  endtask

  // Restart of channel c: ring pointers cleared by the size writes, held-back frames pushed.
  task automatic restart(chan_t c);
    prod.set_ring(c.ch, c.region + chan_t::OfsDesc, c.desc_n);
    env.wr_ok(c.ca("CH_DESC_SIZE"), unsigned'(c.desc_n), "ring size rewritten: HEAD, TAIL 0");
    env.wr_ok(c.ca("CH_BS_SIZE"), unsigned'(c.bs_size), "bitstream ring size rewritten");
    sb.restart_ring(c.ch);
    c.tail   = 0;
    c.rd_ptr = 0;
    for (int k = c.n_first; k < c.descs.size(); k++) begin
      int idx = prod.push_desc(c.ch, c.descs[k], 0);
      if (idx < 0) env.fail({c.tag(), ": descriptor ring full at the restart"});
      c.desc_idx[k] = idx;
    end
    env.wr_ok(c.ca("CH_INT_STATUS"), 32'h3F, "clear the causes");
    env.wr_ok(c.ca("CH_CTRL"), 32'h1, "CH_CTRL.EN after the soft reset");
    c.n_sub = c.descs.size();
    env.wr_ok(c.ca("CH_DESC_HEAD"), unsigned'(prod.desc_head[c.ch]), "doorbell after the reset");
  endtask

  virtual task automatic background();
    bit [31:0] v;
    bit        ok;
    wait (chans[0].n_done >= 1 && chans[1].n_done >= 1);
    isr_hold = 1'b1;
    wait (waiting_irq);
    foreach (chans[k]) chans[k].consume();
    $display("%t %s: CTRL.SOFT_RST at core cycle %0d; frames completed %0d and %0d", $time, name,
             env.vif.core_cycle, chans[0].n_done, chans[1].n_done);
    env.wr_ok(env.ga("CTRL"), 32'h7 | env.rm.bit_of("CTRL.SOFT_RST"), "CTRL.SOFT_RST");
    watching = 1'b1;
    fork
      watch_w();
    join_none
    ok = 1'b0;
    for (int i = 0; i < PollReads && !ok; i++) begin
      env.rd_ok(env.ga("CTRL"), v);
      ok = (v & env.rm.bit_of("CTRL.SOFT_RST")) == 0;
    end
    watching = 1'b0;
    if (!ok) env.fail("CTRL.SOFT_RST still reads 1 after the polling limit");
    if (!env.mem.slave.idle()) env.fail("AXI bursts still open when CTRL.SOFT_RST reads 0");
    env.check(env.ga("CTRL"), 32'h6, 32'h7 | env.rm.bit_of("CTRL.SOFT_RST"),
              "CTRL after the soft reset: EN 0, IRQ_EN and FME_EN kept");
    foreach (chans[k]) begin
      chan_t c = chans[k];
      env.check(c.ca("CH_CTRL"), 32'h0, 32'h1, "CH_CTRL.EN cleared by the soft reset");
      env.check(c.ca("CH_DESC_TAIL"), 32'h0, '1, "CH_DESC_TAIL at reset");
      env.check(c.ca("CH_BS_WR_PTR"), 32'h0, '1, "CH_BS_WR_PTR at reset");
      env.rd_ok(c.ca("CH_STATUS"), v);
      if (!v[env.rm.lsb("CH_STATUS.NEED_IDR")] || v[env.rm.lsb("CH_STATUS.BUSY")])
        env.fail($sformatf(
                 "%s: CH_STATUS 0x%08h after the soft reset (NEED_IDR 1, BUSY 0)", c.tag(), v));
      settle(c);
    end
    env.wr_ok(env.ga("CTRL"), 32'h7, "CTRL.EN after the soft reset");
    foreach (chans[k]) restart(chans[k]);
    reset_done = 1'b1;
    isr_hold   = 1'b0;
  endtask

  virtual function void check_end();
    $display(
      "%s: W beats after the CTRL.SOFT_RST write: %0d within %0d AXI cycles, %0d later, %s %0d",
      name, n_w_early, DrainAxiCycles, n_w_late, "of which with strobes", n_w_late_strobed);
    $display("%s: %0d frames completed unseen before the reset, %0d cut by it", name,
             n_done_at_reset, n_cut);
    if (!reset_done) env.fail("the soft reset was not applied");
    if (n_w_late_strobed != 0)
      env.fail($sformatf(
               "%0d write beats with strobes set %0d AXI cycles or more after CTRL.SOFT_RST",
               n_w_late_strobed,
               DrainAxiCycles + 1
               ));
    if (n_cut == 0) env.fail("the soft reset cut no frame: the race was not reached");
  endfunction

endclass
