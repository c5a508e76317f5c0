// fv_axi_mem_slave: AXI4 slave memory model that answers the block's AXI4 master.
// Every AXI clock edge it takes the handshakes of the five channels (sampled at the edge), then
// drives the next cycle with nonblocking assignments: random AWREADY, WREADY and ARREADY, and at
// most one R beat and one B response. A read is answered after a random latency from its AR
// handshake with data read from the store at that handshake; a write is applied to the store when
// its last W beat and its AW have both arrived (W beats may come before their AW), and its B
// follows after a random latency, drawn from the bounds of the configuration's write latency
// override when that covers the burst's ID and the cycle in which the write is applied.
// Responses of different IDs leave in any order and read beats of different IDs interleave
// (cfg.reorder, cfg.interleave); bursts of one ID always keep their order. A burst touching an
// error window, or drawn at the configured rate, is answered with SLVERR or DECERR and leaves
// the store untouched (reads return zero data).
// Checks on the master, reported through fv_chk_log (rules mem_*): INCR bursts only (others are
// answered with SLVERR), AxSIZE equal to the bus width (else SLVERR), no 4 KB crossing, WLAST on
// the last beat and only there, no strobe below the start address, outstanding limits, no X on
// the valids. Once driven high, RVALID and BVALID stay high with their payload until accepted.
class fv_axi_mem_slave #(
  int DATA_W = 128,
  int ADDR_W = 40,
  int ID_W   = 4
);

  localparam int unsigned BusBytes = DATA_W / 8;
  localparam int unsigned SizeLog2 = $clog2(BusBytes);

  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif;
  fv_axi_mem_cfg cfg;
  fv_axi_mem_store store;
  string name;

  // State
  longint unsigned cycle;
  fv_axi_txn aw_q[$];  // waiting for W beats
  bit [DATA_W-1:0] w_data_q[$];  // W beats not yet used
  bit [BusBytes-1:0] w_strb_q[$];
  bit w_last_q[$];
  fv_axi_txn rd_pend[$];  // reads being answered
  fv_axi_txn b_pend[$];  // writes awaiting B
  fv_axi_txn r_cur;  // burst of the R beat on the bus
  bit r_busy;
  fv_axi_txn r_last_burst;  // burst of the previous R beat
  fv_axi_txn b_cur;
  bit b_busy;
  longint unsigned rd_seq;
  longint unsigned wr_seq;
  int unsigned rd_out;
  int unsigned wr_out;

  // Statistics: bursts, errors answered, responses out of acceptance order, interleaved beats,
  // cycles with a valid held low by backpressure
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_rd_err;
  int unsigned n_wr_err;
  int unsigned n_rd_reordered;
  int unsigned n_wr_reordered;
  int unsigned n_rd_interleaved;
  int unsigned n_aw_stalled;
  int unsigned n_w_stalled;
  int unsigned n_ar_stalled;
  int unsigned n_w_before_aw;

  function new(
  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif,
               fv_axi_mem_cfg cfg, fv_axi_mem_store store, string name = "axi_mem");
    this.vif   = vif;
    this.cfg   = cfg;
    this.store = store;
    this.name  = name;
    clear_state();
    n_rd             = 0;
    n_wr             = 0;
    n_rd_err         = 0;
    n_wr_err         = 0;
    n_rd_reordered   = 0;
    n_wr_reordered   = 0;
    n_rd_interleaved = 0;
    n_aw_stalled     = 0;
    n_w_stalled      = 0;
    n_ar_stalled     = 0;
    n_w_before_aw    = 0;
  endfunction

  function void violation(string rule, string msg);
    fv_chk_log::report(rule, $sformatf("%s: %s", name, msg));
  endfunction

  // Drop everything in flight (reset).
  function void clear_state();
    cycle = 0;
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    rd_pend.delete();
    b_pend.delete();
    r_cur        = null;
    r_busy       = 1'b0;
    r_last_burst = null;
    b_cur        = null;
    b_busy       = 1'b0;
    rd_seq       = 0;
    wr_seq       = 0;
    rd_out       = 0;
    wr_out       = 0;
  endfunction

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endfunction

  // True when no burst is in flight in the model.
  function bit idle();
    return aw_q.size() == 0 && w_data_q.size() == 0 && rd_pend.size() == 0 &&
        b_pend.size() == 0 && !r_busy && !b_busy;
  endfunction

  // Answer with a response that no request asked for, for testing a master's or a checker's
  // handling of it: one R beat (last) or one B with the given ID, as soon as the channel is free.
  function void inject_stray(bit is_write, int unsigned id, bit [1:0] resp = FV_AXI_RESP_OKAY);
    fv_axi_txn t = new();
    t.is_write    = is_write;
    t.id          = id;
    t.len         = 0;
    t.size        = SizeLog2;
    t.burst       = FV_AXI_BURST_INCR;
    t.stray       = 1'b1;
    t.ready_cycle = cycle;
    t.resp.push_back(resp);
    for (int unsigned j = 0; j < BusBytes; j++) t.data.push_back(8'($urandom));
    if (is_write) b_pend.push_front(t);
    else rd_pend.push_front(t);
  endfunction

  // Checks of one address-channel request; an illegal burst type or size is rejected.
  function void check_request(fv_axi_txn t);
    string what = t.to_string();
    if (t.burst != FV_AXI_BURST_INCR) begin
      violation("mem_burst", {what, ": burst type is not INCR"});
      t.reject = 1'b1;
    end
    if (t.size != SizeLog2) begin
      violation("mem_size", $sformatf("%s: AxSIZE is not the bus width (%0d)", what, SizeLog2));
      t.reject = 1'b1;
    end
    if (t.burst == FV_AXI_BURST_INCR && t.crosses_4k())
      violation("mem_4k", {what, ": burst crosses a 4 KB boundary"});
    if (t.lock) violation("mem_lock", {what, ": exclusive access (AxLOCK) is not used"});
  endfunction

  // Response of a burst: rejected, error window, random error, else OKAY.
  function bit [1:0] pick_resp(fv_axi_txn t);
    bit          [1:0] resp;
    int unsigned       permille = t.is_write ? cfg.wr_err_permille : cfg.rd_err_permille;
    if (t.reject) return FV_AXI_RESP_SLVERR;
    resp = cfg.window_resp(t.addr, t.end_addr(BusBytes) - 1, t.is_write);
    if (resp != FV_AXI_RESP_OKAY) return resp;
    if (permille != 0 && $urandom_range(999) < permille)
      return ($urandom_range(1) != 0) ? FV_AXI_RESP_SLVERR : FV_AXI_RESP_DECERR;
    return FV_AXI_RESP_OKAY;
  endfunction

  function int unsigned latency(bit is_write);
    if (is_write) return $urandom_range(cfg.wr_lat_max, cfg.wr_lat_min);
    return $urandom_range(cfg.rd_lat_max, cfg.rd_lat_min);
  endfunction

  // Latency of a write burst applied in this cycle.
  function int unsigned wr_latency(fv_axi_txn t);
    if (cfg.wr_override_at(t.id, cycle))
      return $urandom_range(cfg.wr_ovr_lat_max, cfg.wr_ovr_lat_min);
    return latency(1'b1);
  endfunction

  function void check_known();
    if ($isunknown({vif.awvalid, vif.wvalid, vif.arvalid, vif.rready, vif.bready}))
      violation("mem_x", "X or Z on AWVALID, WVALID, ARVALID, RREADY or BREADY");
    if (vif.awvalid === 1'b1 && $isunknown(
        {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst}
      ))
      violation("mem_x", "X or Z on the write address payload");
    if (vif.arvalid === 1'b1 && $isunknown(
        {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst}
      ))
      violation("mem_x", "X or Z on the read address payload");
    if (vif.wvalid === 1'b1 && $isunknown({vif.wstrb, vif.wlast}))
      violation("mem_x", "X or Z on WSTRB or WLAST");
  endfunction

  function void take_aw();
    fv_axi_txn t;
    if (vif.awvalid !== 1'b1) return;
    if (vif.awready !== 1'b1) begin
      n_aw_stalled++;
      return;
    end
    t            = new();
    t.is_write   = 1'b1;
    t.id         = int'(vif.awid);
    t.addr       = longint'(vif.awaddr);
    t.len        = int'(vif.awlen);
    t.size       = int'(vif.awsize);
    t.burst      = vif.awburst;
    t.lock       = vif.awlock;
    t.cache      = vif.awcache;
    t.prot       = vif.awprot;
    t.qos        = vif.awqos;
    t.seq        = wr_seq++;
    t.addr_cycle = cycle;
    check_request(t);
    if (w_data_q.size() > 0) n_w_before_aw++;
    wr_out++;
    if (wr_out > cfg.max_wr_out)
      violation("mem_wr_outstanding", $sformatf(
                "%0d writes outstanding, limit %0d", wr_out, cfg.max_wr_out));
    aw_q.push_back(t);
  endfunction

  function void take_w();
    if (vif.wvalid !== 1'b1) return;
    if (vif.wready !== 1'b1) begin
      n_w_stalled++;
      return;
    end
    w_data_q.push_back(vif.wdata);
    w_strb_q.push_back(vif.wstrb);
    w_last_q.push_back(vif.wlast);
  endfunction

  function void take_ar();
    fv_axi_txn       t;
    bit        [1:0] resp;
    if (vif.arvalid !== 1'b1) return;
    if (vif.arready !== 1'b1) begin
      n_ar_stalled++;
      return;
    end
    t            = new();
    t.is_write   = 1'b0;
    t.id         = int'(vif.arid);
    t.addr       = longint'(vif.araddr);
    t.len        = int'(vif.arlen);
    t.size       = int'(vif.arsize);
    t.burst      = vif.arburst;
    t.lock       = vif.arlock;
    t.cache      = vif.arcache;
    t.prot       = vif.arprot;
    t.qos        = vif.arqos;
    t.seq        = rd_seq++;
    t.addr_cycle = cycle;
    check_request(t);
    rd_out++;
    if (rd_out > cfg.max_rd_out)
      violation("mem_rd_outstanding", $sformatf(
                "%0d reads outstanding, limit %0d", rd_out, cfg.max_rd_out));
    resp = pick_resp(t);
    if (resp != FV_AXI_RESP_OKAY) n_rd_err++;
    for (int unsigned i = 0; i <= t.len; i++) begin
      longint unsigned base = t.beat_base(i, BusBytes);
      t.resp.push_back(resp);
      for (int unsigned j = 0; j < BusBytes; j++) begin
        if (resp == FV_AXI_RESP_OKAY && j >= t.first_lane(i, BusBytes))
          t.data.push_back(store.read_byte(base + longint'(j)));
        else t.data.push_back(8'h00);
      end
    end
    t.ready_cycle = cycle + longint'(latency(1'b0));
    rd_pend.push_back(t);
    n_rd++;
  endfunction

  // Remove a burst from a pending list.
  function void remove(ref fv_axi_txn q[$], input fv_axi_txn t);
    foreach (q[i]) begin
      if (q[i] == t) begin
        q.delete(i);
        return;
      end
    end
  endfunction

  // A response leaves out of acceptance order when an older burst of the direction is pending.
  function bit overtakes(const ref fv_axi_txn q[$], input fv_axi_txn t);
    foreach (q[i]) if (!q[i].stray && q[i].seq < t.seq && q[i] != t) return 1'b1;
    return 1'b0;
  endfunction

  function void take_r();
    if (!r_busy || vif.rready !== 1'b1) return;
    r_busy = 1'b0;
    r_cur.beat++;
    if (r_cur.beat > r_cur.len) begin
      r_cur.done_cycle = cycle;
      remove(rd_pend, r_cur);
      if (!r_cur.stray) rd_out--;
    end
  endfunction

  function void take_b();
    if (!b_busy || vif.bready !== 1'b1) return;
    b_busy           = 1'b0;
    b_cur.done_cycle = cycle;
    remove(b_pend, b_cur);
    if (!b_cur.stray) wr_out--;
  endfunction

  // Apply one completed write burst and schedule its response.
  function void complete_write(fv_axi_txn t);
    bit [1:0] resp = pick_resp(t);
    if (resp != FV_AXI_RESP_OKAY) n_wr_err++;
    if (resp == FV_AXI_RESP_OKAY) begin
      for (int unsigned i = 0; i < t.data.size(); i++) begin
        int unsigned lane = i % BusBytes;
        if (t.strb[i])
          store.write_byte(t.beat_base(i / BusBytes, BusBytes) + longint'(lane), t.data[i]);
      end
    end
    t.resp.push_back(resp);
    t.ready_cycle = cycle + longint'(wr_latency(t));
    b_pend.push_back(t);
    n_wr++;
  endfunction

  // Match W beats to the oldest AW; W beats may have arrived before it.
  function void assemble_writes();
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      fv_axi_txn                  t = aw_q[0];
      int unsigned                idx = t.beat;
      bit          [  DATA_W-1:0] data = w_data_q.pop_front();
      bit          [BusBytes-1:0] strb = w_strb_q.pop_front();
      bit                         last = w_last_q.pop_front();
      if (idx == t.len && !last)
        violation("mem_wlast", $sformatf("%s: WLAST low on the last beat", t.to_string()));
      if (idx < t.len && last)
        violation("mem_wlast", $sformatf("%s: WLAST on beat %0d", t.to_string(), idx));
      if (idx == 0 && t.first_lane(
          0, BusBytes
        ) != 0 && (strb & ((BusBytes'(1) << t.first_lane(
          0, BusBytes
        )) - 1)) != 0)
        violation("mem_wstrb", $sformatf("%s: WSTRB set below the start address", t.to_string()));
      for (int unsigned j = 0; j < BusBytes; j++) begin
        t.data.push_back(data[8*j+:8]);
        t.strb.push_back(strb[j] && !t.reject);
      end
      t.beat++;
      if (last || idx == t.len) begin
        void'(aw_q.pop_front());
        complete_write(t);
      end
    end
  endfunction

  // Bursts whose response may be sent now: the oldest pending burst of each ID, once its
  // latency has passed; without reordering only the oldest burst of all.
  function void eligible(const ref fv_axi_txn q[$], ref fv_axi_txn cand[$]);
    bit seen[int unsigned];
    cand.delete();
    foreach (q[i]) begin
      if (!seen.exists(q[i].id)) begin
        seen[q[i].id] = 1'b1;
        if (q[i].ready_cycle <= cycle) cand.push_back(q[i]);
      end
      if (!cfg.reorder) break;
    end
  endfunction

  function void drive_r();
    fv_axi_txn              cand [$];
    fv_axi_txn              t;
    bit        [DATA_W-1:0] data;
    if (r_busy) return;  // beat still offered: RVALID and payload hold
    vif.rvalid <= 1'b0;
    if (rd_pend.size() == 0 || $urandom_range(99) < cfg.rvalid_gap_pct) return;
    // Without interleaving a started burst runs to its last beat first.
    if (!cfg.interleave && r_last_burst != null && r_last_burst.beat > 0 &&
        r_last_burst.beat <= r_last_burst.len)
      cand.push_back(r_last_burst);
    else eligible(rd_pend, cand);
    if (cand.size() == 0) return;
    t = cand[$urandom_range(cand.size()-1)];
    if (t.beat == 0 && overtakes(rd_pend, t)) n_rd_reordered++;
    if (r_last_burst != null && r_last_burst != t && r_last_burst.beat > 0 &&
        r_last_burst.beat <= r_last_burst.len)
      n_rd_interleaved++;
    for (int unsigned j = 0; j < BusBytes; j++) data[8*j+:8] = t.data[t.beat*BusBytes+j];
    vif.rvalid <= 1'b1;
    vif.rid    <= ID_W'(t.id);
    vif.rdata  <= data;
    vif.rresp  <= t.resp[t.beat];
    vif.rlast  <= (t.beat == t.len);
    r_cur        = t;
    r_busy       = 1'b1;
    r_last_burst = t;
  endfunction

  function void drive_b();
    fv_axi_txn cand[$];
    fv_axi_txn t;
    if (b_busy) return;
    vif.bvalid <= 1'b0;
    if (b_pend.size() == 0 || $urandom_range(99) < cfg.bvalid_gap_pct) return;
    eligible(b_pend, cand);
    if (cand.size() == 0) return;
    t = cand[$urandom_range(cand.size()-1)];
    if (overtakes(b_pend, t)) n_wr_reordered++;
    vif.bvalid <= 1'b1;
    vif.bid    <= ID_W'(t.id);
    vif.bresp  <= t.resp[0];
    b_cur  = t;
    b_busy = 1'b1;
  endfunction

  function void drive_ready();
    vif.awready <= ($urandom_range(99) < cfg.awready_pct);
    vif.wready  <= ($urandom_range(99) < cfg.wready_pct);
    vif.arready <= ($urandom_range(99) < cfg.arready_pct);
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn !== 1'b1) begin
        clear_state();
        drive_idle();
        continue;
      end
      cycle++;
      check_known();
      take_aw();
      take_w();
      take_ar();
      take_r();
      take_b();
      assemble_writes();
      drive_r();
      drive_b();
      drive_ready();
    end
  endtask

endclass
