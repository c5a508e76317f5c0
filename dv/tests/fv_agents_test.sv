// fv_agents_test: self-test of the verification components (AXI4 memory agent, APB4 agent and
// register helper, AXI4 and APB4 protocol checkers), on the harness tb_fv_agents.
// AXI phase: a testbench-side master (fv_agents_axi_master) runs random bursts through the
// memory model with random latency, cross-ID reordering, read interleaving, READY backpressure,
// R/B valid gaps, error windows (DECERR on reads and writes of one page, SLVERR on writes of
// another) and random errors; it checks every read and response against its own image. Then a
// phase without backpressure or reordering. The test requires that reordering, interleaving,
// backpressure, W before AW and both error codes occurred, that the monitor's burst and byte
// counts (per ID and per window) equal the master's own, that no byte was read uninitialized
// and that the store's backdoor read equals the image.
// APB phase: two threads of random reads and writes with strobes through the agent to the
// testbench register slave, checked against an expected copy; read-modify-write of fields
// through fv_apb_regs; PSLVERR on unmapped and read-only accesses; monitor counts.
// Fault mode (+break=<fault>): after the checked phases one request breaks one rule on purpose.
// The rules that must catch it come from +fv_expect_violation=<rule>,...: each must have no
// count before the fault and at least one after, and no other rule may fire (fv_chk_log). The
// test passes only when every listed rule caught the fault.
// A watchdog on the AXI clock ends the test as failed. Last line: TEST PASSED or TEST FAILED.
class fv_agents_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  localparam int unsigned BusBytes = DATA_W / 8;
  localparam int unsigned SizeLog2 = $clog2(BusBytes);
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned DrainCycles = 200000;
  localparam int unsigned NumPages = 64;
  localparam longint unsigned Base = 64'h12_3400_0000;  // above 4 GB: 40-bit addresses
  localparam int unsigned DecerrPage = 5;
  localparam int unsigned SlverrPage = 6;
  localparam int unsigned WinFirstPage = 8;  // byte-count window: pages 8 to 11
  localparam int unsigned WinPages = 4;
  localparam int unsigned NumBursts = 500;
  localparam int unsigned NumIdealBursts = 100;
  localparam int unsigned ApbAccesses = 150;  // per thread
  localparam int unsigned ApbWords = 64;

  typedef fv_agents_axi_master#(DATA_W, ADDR_W, ID_W) master_t;

  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) axi_vif;
  virtual fv_apb_if apb_vif;
  string name;
  string brk;
  fv_axi_pkg::fv_axi_mem_agent #(DATA_W, ADDR_W, ID_W) mem;
  master_t master;
  fv_apb_pkg::fv_apb_agent apb;
  fv_apb_pkg::fv_apb_regs regs;
  int unsigned errors;
  bit [31:0] apb_exp[ApbWords];
  int unsigned apb_issued;
  int unsigned apb_exp_slverr;

  function new(
  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) axi_vif,
               virtual fv_apb_if apb_vif, string name);
    this.axi_vif = axi_vif;
    this.apb_vif = apb_vif;
    this.name    = name;
    errors       = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 10) $display("%t ERROR %s: %s", $time, name, msg);
  endfunction

  task automatic watchdog();
    repeat (WatchdogCycles) @(posedge axi_vif.aclk);
    $display("TEST FAILED %s: watchdog expired after %0d AXI cycles", name, WatchdogCycles);
    $finish;
  endtask

  task automatic wait_master_idle(string what);
    for (int unsigned i = 0; i < DrainCycles; i++) begin
      @(posedge axi_vif.aclk);
      if (master.idle()) return;
    end
    fail({what, ": bursts still outstanding after the drain time"});
  endtask

  // ---------------------------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------------------------
  function void setup_axi();
    fv_axi_pkg::fv_axi_mem_cfg cfg = new();
    cfg.rd_lat_min       = 1;
    cfg.rd_lat_max       = 40;
    cfg.wr_lat_min       = 1;
    cfg.wr_lat_max       = 40;
    cfg.awready_pct      = 60;
    cfg.wready_pct       = 65;
    cfg.arready_pct      = 60;
    cfg.rvalid_gap_pct   = 25;
    cfg.bvalid_gap_pct   = 25;
    cfg.reorder          = 1'b1;
    cfg.interleave       = 1'b1;
    cfg.rd_err_permille  = 15;
    cfg.wr_err_permille  = 15;
    cfg.max_rd_out       = MAX_RD_OUT;
    cfg.max_wr_out       = MAX_WR_OUT;
    mem                  = new(axi_vif, cfg, "axi_mem");
    master               = new(axi_vif, "axi_master", Base, NumPages, MAX_RD_OUT, MAX_WR_OUT);
    master.random_errors = 1'b1;
    // The same error windows, given to the model and to the master's own expectation
    cfg.add_err_window(Base + DecerrPage * 4096, Base + DecerrPage * 4096 + 4095,
                       fv_axi_pkg::FV_AXI_RESP_DECERR);
    cfg.add_err_window(Base + SlverrPage * 4096, Base + SlverrPage * 4096 + 4095,
                       fv_axi_pkg::FV_AXI_RESP_SLVERR, 1'b0, 1'b1);
    master.windows = cfg.err_windows;
    master.win_lo  = Base + WinFirstPage * 4096;
    master.win_hi  = master.win_lo + longint'(WinPages * 4096) - 1;
    mem.monitor.add_window("win", master.win_lo, master.win_hi);
  endfunction

  // Random initial contents, written by backdoor and kept in the master's image
  function void preload();
    bit [7:0] bytes[$];
    for (int unsigned i = 0; i < NumPages * 4096; i++) begin
      bytes.push_back(8'($urandom));
      master.img[Base+longint'(i)] = bytes[$];
    end
    mem.write_bytes(Base, bytes);
  endfunction

  task automatic traffic(int unsigned bursts, string what);
    for (int unsigned i = 0; i < bursts; i++) master.gen_one();
    wait_master_idle(what);
  endtask

  function void check_axi();
    bit [7:0] bytes[$];
    if (master.errors != 0) fail($sformatf("AXI master: %0d errors", master.errors));
    if (master.n_rd_done + master.n_wr_done != NumBursts + NumIdealBursts)
      fail($sformatf(
           "AXI: %0d reads and %0d writes completed, %0d issued",
           master.n_rd_done,
           master.n_wr_done,
           NumBursts + NumIdealBursts
           ));
    // The stimulus must have produced every feature of the model
    if (master.n_reordered == 0) fail("AXI: no response overtook an older one");
    if (master.n_interleaved == 0) fail("AXI: no interleaved read data");
    if (mem.slave.n_rd_reordered == 0 || mem.slave.n_wr_reordered == 0)
      fail("AXI: the model reordered no read or no write response");
    if (master.n_aw_stall == 0 || master.n_w_stall == 0 || master.n_ar_stall == 0)
      fail("AXI: no AW, W or AR backpressure");
    if (master.n_w_first == 0 || mem.slave.n_w_before_aw == 0) fail("AXI: no W data before its AW");
    if (master.n_resp[2] == 0 || master.n_resp[3] == 0) fail("AXI: no SLVERR or no DECERR seen");
    // Monitor against the master's own counts
    if (mem.monitor.n_rd != master.n_rd_done || mem.monitor.n_wr != master.n_wr_done)
      fail($sformatf(
           "AXI monitor: %0d reads, %0d writes; master %0d, %0d",
           mem.monitor.n_rd,
           mem.monitor.n_wr,
           master.n_rd_done,
           master.n_wr_done
           ));
    if (mem.monitor.n_stray != 0) fail("AXI monitor: responses without a request");
    for (int unsigned id = 0; id < (1 << ID_W); id++) begin
      longint unsigned exp = master.rd_bytes_id.exists(id) ? master.rd_bytes_id[id] : 0;
      if (mem.monitor.bytes_read_id(id) != exp)
        fail($sformatf(
             "AXI monitor: %0d bytes read by ID %0d, master counted %0d",
             mem.monitor.bytes_read_id(
               id
             ),
             id,
             exp
             ));
    end
    if (mem.monitor.bytes_read_win("win") != master.win_bytes || master.win_bytes == 0)
      fail($sformatf(
           "AXI monitor: %0d bytes read in the window, master counted %0d",
           mem.monitor.bytes_read_win(
             "win"
           ),
           master.win_bytes
           ));
    if (mem.store.uninit_reads != 0)
      fail($sformatf("AXI: %0d bytes read that were never written", mem.store.uninit_reads));
    // Backdoor read of the whole region against the image
    mem.read_bytes(Base, NumPages * 4096, bytes);
    foreach (bytes[i]) begin
      if (bytes[i] != master.img[Base+longint'(i)]) begin
        fail($sformatf(
             "AXI: backdoor byte 0x%0h is 0x%02h, image 0x%02h",
             Base + longint'(i),
             bytes[i],
             master.img[Base+longint'(i)]
             ));
        break;
      end
    end
    $display(
      "%s: AXI %0d reads, %0d writes, %0d SLVERR, %0d DECERR, %0d reordered, %0d interleaved",
      name, master.n_rd_done, master.n_wr_done, master.n_resp[2], master.n_resp[3],
      master.n_reordered, master.n_interleaved);
  endfunction

  task automatic axi_phase();
    setup_axi();
    preload();
    mem.start();
    master.start();
    @(posedge axi_vif.aclk);
    while (axi_vif.aresetn !== 1'b1) @(posedge axi_vif.aclk);
    traffic(NumBursts, "random traffic");
    // No backpressure, no reordering, no errors
    mem.cfg.set_ideal();
    mem.cfg.rd_err_permille = 0;
    mem.cfg.wr_err_permille = 0;
    master.random_errors    = 1'b0;
    master.valid_pct        = 100;
    master.rready_pct       = 100;
    master.bready_pct       = 100;
    traffic(NumIdealBursts, "ideal traffic");
    check_axi();
  endtask

  // ---------------------------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------------------------
  // One random access of a thread: RW words of its half, the RO word, or an unmapped address.
  task automatic apb_one(int unsigned thread);
    bit          [31:0] addr;
    bit          [31:0] data;
    bit          [31:0] rdata;
    bit          [ 3:0] strb;
    bit                 slverr;
    bit                 exp_err;
    int unsigned        pick = $urandom_range(99);
    int unsigned        word = thread * (ApbWords / 2) + $urandom_range(ApbWords / 2 - 1);
    bit                 write = ($urandom_range(1) != 0);
    if (pick < 80) begin
      addr    = word * 4;
      exp_err = 1'b0;
    end else if (pick < 88) begin
      addr    = 32'h100;
      exp_err = write;
    end else begin
      addr    = (pick < 94) ? 32'h104 + 4 * $urandom_range(200) : word * 4 + $urandom_range(3, 1);
      exp_err = 1'b1;
    end
    data = $urandom;
    strb = ($urandom_range(1) != 0) ? 4'hF : 4'($urandom);
    apb_issued++;
    if (exp_err) apb_exp_slverr++;
    if (write) begin
      regs.write(addr, data, slverr, strb);
      if (!exp_err) begin
        for (int b = 0; b < 4; b++) if (strb[b]) apb_exp[word][8*b+:8] = data[8*b+:8];
      end
    end else begin
      regs.read(addr, rdata, slverr);
      if (!exp_err && addr == 32'h100 && rdata != 32'h4656454E)
        fail($sformatf("APB read of the RO word: 0x%08h", rdata));
      if (!exp_err && addr < 32'h100 && rdata != apb_exp[word])
        fail($sformatf("APB read 0x%08h: 0x%08h, expected 0x%08h", addr, rdata, apb_exp[word]));
      if (exp_err && rdata != 32'd0) fail($sformatf("APB read 0x%08h with error: data", addr));
    end
    if (slverr != exp_err)
      fail(
        $sformatf(
        "APB %s 0x%08h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, slverr, exp_err
        ));
  endtask

  task automatic apb_phase();
    bit [31:0] value;
    bit [31:0] old;
    bit [31:0] exp;
    bit        slverr;
    apb  = new(apb_vif);
    regs = new(apb);
    apb.start();
    apb_issued     = 0;
    apb_exp_slverr = 0;
    foreach (apb_exp[i]) apb_exp[i] = 32'd0;
    while (apb_vif.PRESETn !== 1'b1) @(posedge apb_vif.PCLK);
    // Register map arithmetic of the helper against the documented layout (channel n at
    // 0x100 + n * 0x100, CH_QOS at 0x18)
    if (fv_apb_pkg::fv_apb_regs::ch_addr(3, fv_regs_pkg::FV_CH_QOS_OFS) != 32'h418)
      fail("fv_apb_regs: address of channel 3 CH_QOS is not 0x418");
    fork
      for (int unsigned i = 0; i < ApbAccesses; i++) apb_one(0);
      for (int unsigned i = 0; i < ApbAccesses; i++) apb_one(1);
    join
    // Read-modify-write of a field: CH_QOS.AXQOS position on word 5
    for (int k = 0; k < 8; k++) begin
      int unsigned        lsb = $urandom_range(28);
      int unsigned        w = $urandom_range(32 - lsb, 1);
      bit          [31:0] field = $urandom;
      regs.read(5 * 4, old, slverr);
      regs.write_field(5 * 4, lsb, w, field, slverr);
      apb_issued += 4;
      exp = old;
      for (int unsigned b = 0; b < w; b++) exp[lsb+b] = field[b];
      regs.read(5 * 4, value, slverr);
      if (value != exp)
        fail(
          $sformatf(
          "fv_apb_regs: field [%0d +: %0d] write gave 0x%08h, expected 0x%08h", lsb, w, value, exp
          ));
      regs.read_field(5 * 4, lsb, w, value, slverr);
      apb_issued += 1;
      if (value != 32'(({1'b0, exp} >> lsb) & ((33'd1 << w) - 33'd1)))
        fail("fv_apb_regs: read_field differs from the register");
      apb_exp[5] = exp;
    end
    regs.read_field(32'h100, fv_regs_pkg::FV_ID_ID_LSB, fv_regs_pkg::FV_ID_ID_W, value, slverr);
    apb_issued++;
    if (value != fv_regs_pkg::FV_ID_VALUE || slverr) fail("APB: ID field read");
    repeat (2) @(posedge apb_vif.PCLK);
    if (apb.monitor.n_reads + apb.monitor.n_writes != apb_issued)
      fail($sformatf(
           "APB monitor: %0d transfers, %0d issued",
           apb.monitor.n_reads + apb.monitor.n_writes,
           apb_issued
           ));
    if (apb.monitor.n_slverr != apb_exp_slverr)
      fail($sformatf("APB monitor: %0d PSLVERR, %0d expected", apb.monitor.n_slverr, apb_exp_slverr
           ));
    if (apb.monitor.n_wait == 0) fail("APB: no wait states seen");
    if (apb.driver.n_timeouts != 0) fail("APB: PREADY timeouts");
    $display("%s: APB %0d transfers, %0d PSLVERR, %0d wait states", name, apb_issued,
             apb.monitor.n_slverr, apb.monitor.n_wait);
  endtask

  // A raw APB transfer for the faults the agent's driver never makes.
  task automatic apb_raw(bit write, bit [31:0] addr, bit [3:0] strb, string fault);
    @(posedge apb_vif.PCLK);
    apb_vif.PSEL    <= 1'b1;
    apb_vif.PENABLE <= (fault == "apb_setup");
    apb_vif.PWRITE  <= write;
    apb_vif.PADDR   <= addr;
    apb_vif.PWDATA  <= $urandom;
    apb_vif.PSTRB   <= strb;
    apb_vif.PPROT   <= (fault == "apb_slverr") ? 3'b111 : 3'b000;
    @(posedge apb_vif.PCLK);
    apb_vif.PENABLE <= 1'b1;
    for (int i = 0; i < 16; i++) begin
      @(posedge apb_vif.PCLK);
      if (apb_vif.PREADY === 1'b1) break;
      if (fault == "apb_stable" && i == 0) apb_vif.PADDR <= addr + 4;
    end
    apb_vif.PSEL    <= 1'b0;
    apb_vif.PENABLE <= 1'b0;
    apb_vif.PPROT   <= 3'b000;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------------------------
  function master_t::burst_t fault_burst(bit is_write, int unsigned page, int unsigned ofs,
                                         int unsigned len);
    int unsigned      rel = page * 4096 + ofs;
    master_t::burst_t b = master.make_burst(is_write, 7, Base + longint'(rel), len, -1);
    b.skip_check = 1'b1;
    return b;
  endfunction

  task automatic inject(string fault);
    master_t::burst_t b;
    case (fault)
      "wlast", "wlast_early": begin
        // Write of 4 beats: WLAST missing on beat 3 (a fifth beat ends the burst), or on beat 1
        // with only two beats sent. The long B latency keeps the B after the last W beat.
        mem.cfg.wr_lat_min     = 50;
        mem.cfg.wr_lat_max     = 50;
        master.w_fault_beats   = (fault == "wlast") ? 5 : 2;
        master.w_fault_last_at = (fault == "wlast") ? 4 : 1;
        master.w_fault_armed   = 1'b1;
        master.issue(fault_burst(1'b1, 20, 0, 3));
      end
      "4k": master.issue(fault_burst(1'b0, 20, 4096 - 2 * BusBytes, 3));
      "burst": begin
        b         = fault_burst(1'b0, 20, 0, 0);
        b.t.burst = fv_axi_pkg::FV_AXI_BURST_FIXED;
        master.issue(b);
      end
      "size": begin
        b        = fault_burst(1'b0, 20, 0, 0);
        b.t.size = SizeLog2 - 1;
        master.issue(b);
      end
      "stable", "hold": begin
        // A request waits for READY, then breaks the rule once
        mem.cfg.awready_pct = 10;
        mem.cfg.arready_pct = 10;
        master.brk          = fault;
        master.brk_armed    = 1'b1;
        for (int i = 0; i < 20 && master.brk_armed; i++) begin
          master.issue(fault_burst(fault == "stable", 20 + i, 0, 0));
          wait_master_idle("fault");
        end
      end
      "rd_out", "wr_out": begin
        // One burst more than the limit, all accepted before the first response
        mem.cfg.rd_lat_min  = 400;
        mem.cfg.rd_lat_max  = 400;
        mem.cfg.wr_lat_min  = 400;
        mem.cfg.wr_lat_max  = 400;
        mem.cfg.awready_pct = 100;
        mem.cfg.arready_pct = 100;
        for (int i = 0; i <= (fault == "rd_out" ? MAX_RD_OUT : MAX_WR_OUT); i++)
        master.issue(fault_burst(fault == "wr_out", 20 + i, 0, 0));
      end
      "r_stray", "b_stray": begin
        master.accept_stray = 1'b1;
        mem.slave.inject_stray(fault == "b_stray", 9);
        repeat (100) @(posedge axi_vif.aclk);
        if (master.n_stray_seen == 0) fail("the injected response never reached the master");
      end
      "apb_setup", "apb_stable", "apb_slverr": apb_raw(1'b0, 32'h0C0, 4'h0, fault);
      "apb_rd_strb": apb_raw(1'b0, 32'h040, 4'hF, fault);
      default: fail({"unknown fault ", fault});
    endcase
    wait_master_idle("fault");
    repeat (20) @(posedge axi_vif.aclk);
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic run();
    string       rules[$];
    int unsigned prior[string];
    $display("%s: starting, %0d-bit AXI, %0d reads / %0d writes outstanding", name, DATA_W,
             MAX_RD_OUT, MAX_WR_OUT);
    if (!$value$plusargs("break=%s", brk)) brk = "";
    fv_chk_log_pkg::fv_chk_log::expected_rules(rules);
    if ((brk == "") != (rules.size() == 0)) fail("+break and +fv_expect_violation go together");
    fork
      watchdog();
    join_none
    fork
      axi_phase();
      apb_phase();
    join
    foreach (rules[i]) begin
      prior[rules[i]] = fv_chk_log_pkg::fv_chk_log::count(rules[i]);
      if (prior[rules[i]] != 0)
        fail($sformatf("rule %s fired before the fault: %0d times", rules[i], prior[rules[i]]));
    end
    if (brk != "") begin
      $display("%s: injecting fault %s", name, brk);
      inject(brk);
      foreach (rules[i]) begin
        if (fv_chk_log_pkg::fv_chk_log::count(rules[i]) == 0)
          fail($sformatf("fault %s was not detected by rule %s", brk, rules[i]));
        else
          $display(
            "%s: fault %s detected by rule %s (%0d reports)",
            name,
            brk,
            rules[i],
            fv_chk_log_pkg::fv_chk_log::count(
              rules[i]
            )
          );
      end
    end
    if (fv_chk_log_pkg::fv_chk_log::unexpected_total() != 0)
      fail("protocol rules fired that were not expected");
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors", name, errors);
    $finish;
  endtask

endclass
