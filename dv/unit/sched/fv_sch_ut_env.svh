// fv_sch_ut_env: the testbench environment: the channel models, scoreboard, memory model and
// pipeline model, the per-cycle loop that runs them, and the register file's side of the
// command processor (register copies and their write pulses as doc/sched.rst, register file
// boundary, describes them: channel setup, CH_CTRL.EN, doorbells, CH_ABORT, CH_ERR_INFO clear).
// The cycle watchdog ends the test when a limit is passed.
class fv_sch_ut_env;
  virtual fv_sch_ut_if vif;
  fv_sch_ut_chan       chans    [];
  fv_sch_ut_sb         sb;
  fv_sch_ut_mem        mem;
  fv_sch_ut_pipe       pipe;
  longint              cyc;
  longint              watchdog;
  int                  seq;
  int                  pend_head[];
  fv_sch_ut_desc       descs    [$ ];  // every submitted descriptor, by submission number
  localparam int TDIV = 7;

  function new(virtual fv_sch_ut_if vif, longint watchdog);
    this.vif      = vif;
    this.watchdog = watchdog;
    chans         = new[CFG_NUM_CH];
    pend_head     = new[CFG_NUM_CH];
    foreach (chans[i]) chans[i] = new(i);
    sb   = new(vif, chans);
    mem  = new(vif, sb);
    pipe = new(vif, sb, chans);
  endfunction

  // Register copies at their reset values, outputs of the models idle
  function void init();
    vif.reg_en           = 1'b0;
    vif.reg_fme_en       = 1'b1;
    vif.reg_soft_rst     = 1'b0;
    vif.reg_tdiv         = 16'(TDIV);
    vif.reg_tdiv_wr      = 1'b0;
    vif.reg_ch_en        = '0;
    vif.reg_abort        = '0;
    vif.reg_class        = '0;
    vif.reg_late_skip    = '0;
    vif.reg_quantum      = '0;
    vif.reg_desc_base    = '0;
    vif.reg_desc_size    = '0;
    vif.reg_desc_size_wr = '0;
    vif.reg_desc_head    = '0;
    vif.reg_stg_base     = '0;
    vif.reg_stg_size     = '0;
    vif.reg_stg_cnt      = '0;
    vif.reg_save_base    = '0;
    vif.reg_level        = '0;
    vif.reg_cqpo         = '0;
    vif.reg_slice_h      = '0;
    vif.reg_rcm          = '0;
    vif.reg_bs_size      = '0;
    vif.reg_bs_size_wr   = '0;
    vif.reg_err_clr      = '0;
    vif.ev_ready         = 1'b0;
    vif.ar_ready         = 1'b0;
    vif.r_valid          = 1'b0;
    vif.r_data           = '0;
    vif.r_last           = 1'b0;
    vif.r_resp           = '0;
    vif.aw_ready         = 1'b0;
    vif.w_ready          = 1'b0;
    vif.b_valid          = 1'b0;
    vif.b_resp           = '0;
    vif.err_valid        = 1'b0;
    vif.err_data         = '0;
    for (int s = 0; s < 3; s++) vif.mbc_ready[s] = 1'b0;
    vif.src_room2      = 1'b0;
    vif.grp_ready      = 1'b0;
    vif.rq_ready       = 1'b0;
    vif.qp_valid       = 1'b0;
    vif.qp_data        = '0;
    vif.mot_valid      = 1'b0;
    vif.mot_data       = '0;
    vif.dbf_done_valid = 1'b0;
    vif.dbf_done_tag   = '0;
    vif.nbr_done_valid = 1'b0;
    vif.nbr_done_tag   = '0;
    vif.ovf_valid      = 1'b0;
    vif.ovf_tag        = '0;
    vif.free_valid     = 1'b0;
    vif.free_ch        = '0;
    vif.free_slot      = '0;
    vif.sdn_valid      = 1'b0;
    vif.sdn_data       = '0;
    vif.stall_valid    = 1'b0;
    vif.stall_ch       = '0;
    vif.fill_valid     = 1'b0;
    vif.fill_tag       = '0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      cyc++;
      sb.step();
      mem.step(cyc);
      pipe.step(cyc);
      if (cyc > watchdog) fv_ut_report::fail($sformatf("watchdog: %0d cycles", cyc));
    end
  endtask

  task clocks(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Timer prescaler and CTRL.EN
  task start();
    vif.reg_tdiv_wr <= 1'b1;
    @(posedge vif.clk);
    vif.reg_tdiv_wr <= 1'b0;
    sb.tdiv       = TDIV;
    sb.tick_known = 1'b0;
    vif.reg_en <= 1'b1;
    @(posedge vif.clk);
  endtask

  // Channel setup while disabled, then CH_CTRL.EN
  task setup(int ch, int cls, int nring, int stg_cnt, int slice_h, int quantum, bit late_skip);
    fv_sch_ut_chan c;
    if (chans[ch].en) ch_off(ch);
    c             = chans[ch];
    c.cls         = cls;
    c.late_skip   = late_skip;
    c.quantum     = quantum;
    c.desc_base   = 64'h10_0000_0000 + 64'h1_0000 * ch;
    c.nring       = nring;
    c.ring        = new[nring];
    c.head        = 0;
    c.tail        = 0;
    c.stg_base    = 64'h20_0000_0000 + 64'h10_0000 * ch;
    c.stg_size    = 9216 + 256 * ch;
    c.stg_cnt     = stg_cnt;
    c.save_base   = 64'h30_0000_0000 + 64'h1_0000 * ch;
    c.level       = 40 + ch;
    c.cqpo        = (ch * 3) & 31;
    c.slice_h     = slice_h;
    c.rcm         = ch % 3;
    c.bs_size     = 65536 + 256 * ch;
    c.wptr        = 0;
    pend_head[ch] = 0;
    pipe.ring_reset(ch);
    vif.reg_class[ch]                                  <= cls;
    vif.reg_late_skip[ch]                              <= late_skip;
    vif.reg_quantum[ch*8+:8]                           <= quantum;
    vif.reg_desc_base[ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] <= c.desc_base;
    vif.reg_desc_size[ch*16+:16]                       <= nring;
    vif.reg_desc_head[ch*16+:16]                       <= 0;
    vif.reg_stg_base[ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W]  <= c.stg_base;
    vif.reg_stg_size[ch*FV_STG_SZ_W+:FV_STG_SZ_W]      <= c.stg_size;
    vif.reg_stg_cnt[ch*5+:5]                           <= stg_cnt;
    vif.reg_save_base[ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] <= c.save_base;
    vif.reg_level[ch*8+:8]                             <= c.level;
    vif.reg_cqpo[ch*5+:5]                              <= c.cqpo;
    vif.reg_slice_h[ch*2+:2]                           <= slice_h;
    vif.reg_rcm[ch*2+:2]                               <= c.rcm;
    vif.reg_bs_size[ch*FV_RING_W+:FV_RING_W]           <= c.bs_size;
    vif.reg_desc_size_wr[ch]                           <= 1'b1;
    vif.reg_bs_size_wr[ch]                             <= 1'b1;
    sb.last_change[ch] = cyc;
    @(posedge vif.clk);
    vif.reg_desc_size_wr[ch] <= 1'b0;
    vif.reg_bs_size_wr[ch]   <= 1'b0;
    @(posedge vif.clk);
    enable(ch);
  endtask

  task enable(int ch);
    if ($test$plusargs("fv_trace")) $display("[%0t] enable ch %0d", $time, ch);
    vif.reg_ch_en[ch] <= 1'b1;
    chans[ch].en = 1'b1;
    chans[ch].enable_rise();
    sb.last_change[ch] = cyc;
    @(posedge vif.clk);
  endtask

  task ch_off(int ch);
    sb.last_change[ch] = cyc;
    vif.reg_ch_en[ch] <= 1'b0;
    chans[ch].en = 1'b0;
    if (chans[ch].cur == null) chans[ch].fetched = 1'b0;
    @(posedge vif.clk);
  endtask

  // A lock register (class, default slice height) changed while the channel is disabled
  task reclass(int ch, int cls, int slice_h, int quantum, bit late_skip);
    ch_off(ch);
    chans[ch].cls       = cls;
    chans[ch].slice_h   = slice_h;
    chans[ch].quantum   = quantum;
    chans[ch].late_skip = late_skip;
    vif.reg_class[ch]        <= cls;
    vif.reg_slice_h[ch*2+:2] <= slice_h;
    vif.reg_quantum[ch*8+:8] <= quantum;
    vif.reg_late_skip[ch]    <= late_skip;
    @(posedge vif.clk);
    enable(ch);
  endtask

  // CH_ABORT with ABORT = 1: the register file clears CH_CTRL.EN in the same write
  task abort(int ch);
    fv_sch_ut_chan c;
    c = chans[ch];
    if ($test$plusargs("fv_trace")) $display("[%0t] abort ch %0d", $time, ch);
    vif.reg_abort[ch] <= 1'b1;
    vif.reg_ch_en[ch] <= 1'b0;
    c.en = 1'b0;
    sb.raise(ch, fv_sch_ut_sb::C_ABORT);
    if (c.cur != null) begin
      c.cur.abort_req = 1'b1;
      c.cur.d.inject  = fv_sch_ut_desc::INJ_ABORT;
    end else begin
      c.fetched = 1'b0;  // a fetched descriptor of the disabled channel is dropped
    end
    @(posedge vif.clk);
    vif.reg_abort[ch] <= 1'b0;
  endtask

  task err_clear(int ch);
    vif.reg_err_clr[ch] <= 1'b1;
    chans[ch].err_vld  = 1'b0;
    sb.last_change[ch] = cyc;
    @(posedge vif.clk);
    vif.reg_err_clr[ch] <= 1'b0;
  endtask

  // Writes descriptor d into the next free entry of the ring of channel ch (not yet rung)
  function void push(int ch, fv_sch_ut_desc d);
    fv_sch_ut_chan c;
    int unsigned   w [32];
    c = chans[ch];
    if ((pend_head[ch] + 1) % c.nring == c.tail) fv_ut_report::fail("test overfills a ring");
    d.ch   = ch;
    d.idx  = pend_head[ch];
    d.addr = c.desc_base + 128 * d.idx;
    d.seq  = seq++;
    descs.push_back(d);
    if (d.late) d.deadline = vif.stat_tick - 5000;
    else if (d.deadline == 0) d.deadline = vif.stat_tick + 32'h0100_0000;
    d.image(w);
    foreach (w[i]) mem.words[(d.addr>>2)+i] = w[i];
    if (d.fetch_resp != 0) mem.err_resp[d.addr] = d.fetch_resp;
    c.ring[d.idx] = d;
    pend_head[ch] = (pend_head[ch] + 1) % c.nring;
  endfunction

  // The doorbell: CH_DESC_HEAD takes every pushed descriptor
  task ring(int ch);
    chans[ch].head     = pend_head[ch];
    sb.last_change[ch] = cyc;
    vif.reg_desc_head[ch*16+:16] <= pend_head[ch];
    @(posedge vif.clk);
  endtask

  // HEAD back to TAIL while the channel is disabled: the pending descriptors are dropped
  task drop(int ch);
    chans[ch].head     = chans[ch].tail;
    pend_head[ch]      = chans[ch].tail;
    sb.last_change[ch] = cyc;
    vif.reg_desc_head[ch*16+:16] <= chans[ch].tail;
    @(posedge vif.clk);
  endtask

  function bit quiet();
    foreach (chans[i]) begin
      if (chans[i].en && !chans[i].ring_empty()) return 1'b0;
      if (chans[i].cur != null) return 1'b0;
    end
    for (int s = 0; s < 3; s++) if (sb.in_run[s]) return 1'b0;
    return mem.idle() && pipe.idle() && vif.stat_idle === 1'b1;
  endfunction

  // Waits until every submitted descriptor has completed, the block is idle and every raised
  // interrupt cause has been reported; fails after max_cycles
  task wait_idle(string what, int max_cycles);
    longint t0;
    int     calm;
    bit     causes;
    t0   = cyc;
    calm = 0;
    forever begin
      @(posedge vif.clk);
      if (quiet()) calm++;
      else calm = 0;
      causes = 1'b0;
      foreach (chans[i]) if (chans[i].cause_open()) causes = 1'b1;
      if (calm > 100 && !causes) break;
      if (cyc - t0 > max_cycles) begin
        foreach (chans[i]) begin
          $display("channel %0d: en %0d head %0d tail %0d fetched %0d cur %0d causes 0x%0h", i,
                   chans[i].en, chans[i].head, chans[i].tail, chans[i].fetched,
                   chans[i].cur != null, chans[i].cause_exp);
        end
        $display("mem idle %0d pipe idle %0d stat_idle %0d in_run %0d %0d %0d", mem.idle(),
                 pipe.idle(), vif.stat_idle, sb.in_run[0], sb.in_run[1], sb.in_run[2]);
        fv_ut_report::fail($sformatf("%s: not idle after %0d cycles", what, max_cycles));
      end
    end
  endtask
endclass
