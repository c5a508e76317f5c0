// fv_mem_ut_axi_obs: AXI-side observer of the memory-port unit test. Every AXI clock edge it
// takes the handshakes and keeps the outstanding counts (reads from AR to the RLAST beat,
// writes from AW to B) in total, per ID and per write class: RECW, STGW and BSW, and the other
// write clients. It checks the write-slot reservation (the other clients never hold more than
// MAX_WR_OUT - FV_WR_RSV_REC - FV_WR_RSV_BS slots, RECW's reserve is never used by anyone else,
// nor STGW/BSW's), that every AR and AW carries an ID of a client with that direction and the
// AxQOS of its channel's CH_QOS, and records the bytes of every request with the core cycle of
// its handshake for the regulator measurement. It checks the totals against MAX_RD_OUT and
// MAX_WR_OUT itself (counted from the AXI handshakes, which the port's own count, from issue in
// the core domain to the response back in it, can only exceed), and every AR and AW burst:
// INCR, AxSIZE of the bus width, beat-aligned address, inside one 4 KB block, at most 32 beats,
// and its AxLOCK, AxCACHE and AxPROT.
// It keeps the maxima for the test. Findings go to ctx.flag under the checker names rd_out,
// wr_out, wr_rsv, axi_burst, axi_id and qos; their deliberate breaks (ctx.brk) make the limit,
// the shared-slot count or the AxQOS expected one lower or higher, or the block 2 KB. It counts
// the read beats requested per ID (the return-buffer bound of fv_mem_ut_env), and with
// check_rready set it requires RREADY high whenever RVALID is (doc/interfaces.rst: R data is
// always accepted; set at the clock ratios of the specification's figures). While meas_on is
// set it counts the AXI cycles and the R and W beats transferred (throughput measurement). It
// counts the W beats with and without a WSTRB bit set (soft-reset drain).
class fv_mem_ut_axi_obs;

  virtual fv_axi_if #(
    .DATA_W(FV_MEM_DATA_W),
    .ADDR_W(FV_MEM_ADDR_W),
    .ID_W  (CFG_AXI_ID_W)
  ) vif;
  fv_mem_ut_ctx ctx;

  int unsigned rd_out;
  int unsigned wr_out;
  int unsigned wr_rec;
  int unsigned wr_bs;
  int unsigned wr_other;
  int unsigned rd_out_id[FV_NUM_CLI];
  int unsigned max_rd;
  int unsigned max_wr;
  int unsigned max_wr_other;
  int unsigned max_wr_rec;
  int unsigned max_wr_bs;
  int unsigned n_ar;
  int unsigned n_aw;
  int unsigned n_w_strb;  // W beats with some WSTRB bit set
  int unsigned n_w_zero;  // W beats with WSTRB all zero
  int unsigned rd_beats_issued[FV_NUM_CLI];  // beats of the reads on AR per ID since reset
  bit check_rready;
  int unsigned n_r_wait;  // cycles with RVALID high and RREADY low
  // Throughput measurement
  bit meas_on;
  int unsigned meas_cycles;
  int unsigned meas_r;
  int unsigned meas_w;
  int unsigned meas_r_offer;  // cycles with RVALID high
  int unsigned meas_w_offer;  // cycles with WVALID high

  function new(
    virtual fv_axi_if #(
      .DATA_W(FV_MEM_DATA_W),
      .ADDR_W(FV_MEM_ADDR_W),
      .ID_W  (CFG_AXI_ID_W)
    ) vif,
    fv_mem_ut_ctx ctx);
    this.vif     = vif;
    this.ctx     = ctx;
    check_rready = 1'b0;
    n_r_wait     = 0;
    meas_on      = 1'b0;
    clear_meas();
    clear();
    clear_max();
  endfunction

  function void clear();
    rd_out   = 0;
    wr_out   = 0;
    wr_rec   = 0;
    wr_bs    = 0;
    wr_other = 0;
    foreach (rd_out_id[i]) rd_out_id[i] = 0;
    foreach (rd_beats_issued[i]) rd_beats_issued[i] = 0;
  endfunction

  function void clear_meas();
    meas_cycles  = 0;
    meas_r       = 0;
    meas_w       = 0;
    meas_r_offer = 0;
    meas_w_offer = 0;
  endfunction

  function void clear_max();
    max_rd       = 0;
    max_wr       = 0;
    max_wr_other = 0;
    max_wr_rec   = 0;
    max_wr_bs    = 0;
    n_ar         = 0;
    n_aw         = 0;
    n_w_strb     = 0;
    n_w_zero     = 0;
  endfunction

  function bit is_bs(int unsigned id);
    return id == CliStgw || id == CliBsw;
  endfunction

  function void check_qos(string what, longint unsigned addr, bit [3:0] qos);
    int unsigned       ch = ctx.chan_of_addr(addr);
    bit          [3:0] exp_qos;
    if (ch >= CFG_NUM_CH) begin
      ctx.flag("axi_id", $sformatf("AXI %s at 0x%0h: outside every request window", what, addr));
      return;
    end
    exp_qos = ctx.qos[ch] + 4'(ctx.is_brk("qos"));
    if (qos !== exp_qos)
      ctx.flag(
        "qos", $sformatf(
        "AXI %s at 0x%0h: AxQOS %0d, channel %0d has CH_QOS %0d", what, addr, qos, ch, exp_qos));
    if (ctx.log_bytes) begin
      ctx.log_cycle.push_back(ctx.core_cycle);
      ctx.log_ch.push_back(ch);
      ctx.log_bytes_n.push_back(0);
    end
  endfunction

  // One AR or AW burst: INCR of the bus size, beat aligned, inside one 4 KB block (2 KB when
  // the check is deliberately broken).
  function void check_burst(string what, longint unsigned addr, int len, int size, int burst);
    longint unsigned block = ctx.is_brk("axi_burst") ? 2048 : 4096;
    longint unsigned bytes = longint'(len) * longint'(UtBeatB) + longint'(UtBeatB);
    if (burst != int'(fv_axi_pkg::FV_AXI_BURST_INCR) || size != FV_MEM_SIZE)
      ctx.flag("axi_burst", $sformatf(
               "AXI %s at 0x%0h: AxBURST %0d AxSIZE %0d, expected INCR of %0d",
               what,
               addr,
               burst,
               size,
               FV_MEM_SIZE
               ));
    if (addr % longint'(UtBeatB) != 0)
      ctx.flag("axi_burst", $sformatf("AXI %s at 0x%0h: not beat aligned", what, addr));
    if (addr % block + bytes > block)
      ctx.flag("axi_burst", $sformatf(
               "AXI %s at 0x%0h, %0d beats: crosses a %0d-byte boundary", what, addr, len + 1, block
               ));
  endfunction

  // AxLOCK, AxCACHE and AxPROT of doc/mem.rst (AXI-domain pipeline) at fv_mem_port's defaults,
  // which the harness keeps: normal access, 0011 (normal non-cacheable bufferable), 010
  // (unprivileged, non-secure, data).
  function void check_attr(string what, longint unsigned addr, logic lock, logic [3:0] cache,
                           logic [2:0] prot);
    if (lock !== 1'b0 || cache !== 4'b0011 || prot !== 3'b010)
      ctx.flag("axi_burst", $sformatf(
               "AXI %s at 0x%0h: AxLOCK %0b AxCACHE %4b AxPROT %3b, expected 0 0011 010",
               what,
               addr,
               lock,
               cache,
               prot
               ));
  endfunction

  function void step();
    int unsigned id;
    if (vif.rvalid === 1'b1 && vif.rready !== 1'b1) begin
      n_r_wait++;
      if (check_rready)
        ctx.fail($sformatf(
                 "AXI cycle %0d: RVALID high with RREADY low (ID %0d): an R beat waited",
                 ctx.axi_cycle,
                 vif.rid
                 ));
    end
    if (meas_on) begin
      meas_cycles++;
      if (vif.rvalid === 1'b1) meas_r_offer++;
      if (vif.wvalid === 1'b1) meas_w_offer++;
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) meas_r++;
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) meas_w++;
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      if (vif.wstrb != '0) n_w_strb++;
      else n_w_zero++;
    end
    // Completions first: a slot freed at this edge is not yet reusable by the core side.
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      id = int'(vif.bid);
      if (wr_out > 0) wr_out--;
      if (id == CliRecw) begin
        if (wr_rec > 0) wr_rec--;
      end else if (is_bs(id)) begin
        if (wr_bs > 0) wr_bs--;
      end else if (wr_other > 0) wr_other--;
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1) begin
      id = int'(vif.rid);
      if (rd_out > 0) rd_out--;
      if (id < FV_NUM_CLI && rd_out_id[id] > 0) rd_out_id[id]--;
    end
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      id = int'(vif.arid);
      n_ar++;
      rd_out++;
      check_burst("read", longint'(vif.araddr), int'(vif.arlen), int'(vif.arsize),
                  int'(vif.arburst));
      check_attr("read", longint'(vif.araddr), vif.arlock, vif.arcache, vif.arprot);
      if (!(id inside {UtRdCli}))
        ctx.flag("axi_id", $sformatf("AXI read with ID %0d: no read client", id));
      else begin
        rd_out_id[id]++;
        rd_beats_issued[id] += int'(vif.arlen) + 1;
      end
      check_qos("read", longint'(vif.araddr), vif.arqos);
      if (ctx.log_bytes) ctx.log_bytes_n[$] = (int'(vif.arlen) + 1) * UtBeatB;
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      id = int'(vif.awid);
      n_aw++;
      wr_out++;
      check_burst("write", longint'(vif.awaddr), int'(vif.awlen), int'(vif.awsize),
                  int'(vif.awburst));
      check_attr("write", longint'(vif.awaddr), vif.awlock, vif.awcache, vif.awprot);
      if (!(id inside {UtWrCli}))
        ctx.flag("axi_id", $sformatf("AXI write with ID %0d: no write client", id));
      if (id == CliRecw) wr_rec++;
      else if (is_bs(id)) wr_bs++;
      else wr_other++;
      check_qos("write", longint'(vif.awaddr), vif.awqos);
      if (ctx.log_bytes) ctx.log_bytes_n[$] = (int'(vif.awlen) + 1) * UtBeatB;
    end
    // Reservation: RECW's FV_WR_RSV_REC slots and STGW/BSW's FV_WR_RSV_BS slots are theirs.
    if (rd_out > CFG_MAX_RD_OUT - int'(ctx.is_brk("rd_out")))
      ctx.flag("rd_out", $sformatf(
               "%0d reads outstanding on AXI, at most %0d",
               rd_out,
               CFG_MAX_RD_OUT - int'(ctx.is_brk(
                 "rd_out"
               ))
               ));
    if (wr_out > CFG_MAX_WR_OUT - int'(ctx.is_brk("wr_out")))
      ctx.flag("wr_out", $sformatf(
               "%0d writes outstanding on AXI, at most %0d",
               wr_out,
               CFG_MAX_WR_OUT - int'(ctx.is_brk(
                 "wr_out"
               ))
               ));
    if (wr_other > UtWrShared - int'(ctx.is_brk("wr_rsv")))
      ctx.flag("wr_rsv", $sformatf(
               {
                 "%0d writes of other clients outstanding, at most %0d (%0d slots, %0d + %0d ",
                 "reserved)"
               },
               wr_other,
               UtWrShared,
               CFG_MAX_WR_OUT,
               FV_WR_RSV_REC,
               FV_WR_RSV_BS
               ));
    if (wr_other + wr_bs > CFG_MAX_WR_OUT - FV_WR_RSV_REC)
      ctx.flag("wr_rsv", $sformatf(
               "%0d non-RECW writes outstanding: RECW's %0d reserved slots taken",
               wr_other + wr_bs,
               FV_WR_RSV_REC
               ));
    if (wr_other + wr_rec > CFG_MAX_WR_OUT - FV_WR_RSV_BS)
      ctx.flag("wr_rsv", $sformatf(
               "%0d non-STGW/BSW writes outstanding: their %0d reserved slots taken",
               wr_other + wr_rec,
               FV_WR_RSV_BS
               ));
    if (rd_out > max_rd) max_rd = rd_out;
    if (wr_out > max_wr) max_wr = wr_out;
    if (wr_other > max_wr_other) max_wr_other = wr_other;
    if (wr_rec > max_wr_rec) max_wr_rec = wr_rec;
    if (wr_bs > max_wr_bs) max_wr_bs = wr_bs;
  endfunction

  task run();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn !== 1'b1) begin
        clear();
        continue;
      end
      ctx.axi_cycle++;
      step();
    end
  endtask

endclass
