// fv_agents_axi_master: testbench-side AXI4 master of the agents' self-test (fv_agents_test).
// It issues random INCR bursts on fv_axi_if into the memory agent and checks every response
// against its own image of memory: read data byte for byte, RLAST on the last beat, responses
// only for its outstanding IDs in order per ID, and the error code of bursts in the test's
// error windows. A write updates the image when its B is OKAY. Each burst locks its 4 KB page
// until its response, so no read races a write. AW, W and AR run as independent processes with
// random valid delays, so W data often precedes its AW; RREADY and BREADY are random.
// A fault (brk) makes one request break one rule on purpose; the burst then carries skip_check.
class fv_agents_axi_master #(
  int DATA_W = 128,
  int ADDR_W = 40,
  int ID_W   = 4
);

  localparam int unsigned BusBytes = DATA_W / 8;
  localparam int unsigned SizeLog2 = $clog2(BusBytes);
  localparam int unsigned PageBytes = 4096;

  // A burst with the master's bookkeeping
  typedef struct {
    fv_axi_pkg::fv_axi_txn t;
    bit                    aw_done;
    bit                    w_done;
    bit                    aw_after_w;  // the AW waits for the first W beat of its burst
    bit                    skip_check;
    int                    page;
    bit [1:0]              exp_resp;    // error-window response, OKAY when none applies
  } burst_t;

  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif;
  string name;

  // Settings
  longint unsigned base;  // first byte of the test region
  int unsigned num_pages;
  int unsigned max_rd;
  int unsigned max_wr;
  int unsigned valid_pct;  // chance per cycle to raise a valid when a request waits
  int unsigned rready_pct;
  int unsigned bready_pct;
  bit random_errors;  // the memory answers errors at random too
  bit ignore_limits;  // fault: exceed the outstanding limits
  bit accept_stray;  // fault: a response of an unknown ID is expected
  string brk;  // fault for the AW/AR drivers: stable, hold
  bit brk_armed;

  // Image of memory, and the error windows of the memory's configuration
  bit [7:0] img[longint unsigned];
  fv_axi_pkg::fv_axi_err_window_t windows[$];

  // Queues
  int unsigned page_busy[int unsigned];
  bit w_started[longint unsigned];
  burst_t aw_q[$];
  burst_t w_q[$];
  burst_t ar_q[$];
  burst_t rd_out_q[$];
  burst_t wr_out_q[$];
  int unsigned rd_inflight;
  int unsigned wr_inflight;
  longint unsigned rd_seq;
  longint unsigned wr_seq;
  fv_axi_pkg::fv_axi_txn r_last_burst;

  // Results
  int unsigned errors;
  int unsigned n_rd_done;
  int unsigned n_wr_done;
  int unsigned n_resp[4];
  int unsigned n_reordered;
  int unsigned n_interleaved;
  int unsigned n_stray_seen;
  int unsigned n_aw_stall;
  int unsigned n_w_stall;
  int unsigned n_ar_stall;
  int unsigned n_w_first;  // W bursts whose first beat went before their AW
  longint unsigned rd_bytes_id[int unsigned];
  longint unsigned win_lo;  // byte window counted by the master itself
  longint unsigned win_hi;
  longint unsigned win_bytes;

  function new(
  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif,
  string name,
               longint unsigned base, int unsigned num_pages, int unsigned max_rd,
               int unsigned max_wr);
    this.vif       = vif;
    this.name      = name;
    this.base      = base;
    this.num_pages = num_pages;
    this.max_rd    = max_rd;
    this.max_wr    = max_wr;
    valid_pct      = 60;
    rready_pct     = 70;
    bready_pct     = 70;
    random_errors  = 1'b0;
    ignore_limits  = 1'b0;
    accept_stray   = 1'b0;
    brk            = "";
    brk_armed      = 1'b0;
    rd_inflight    = 0;
    wr_inflight    = 0;
    rd_seq         = 0;
    wr_seq         = 0;
    errors         = 0;
    n_rd_done      = 0;
    n_wr_done      = 0;
    n_reordered    = 0;
    n_interleaved  = 0;
    n_stray_seen   = 0;
    n_aw_stall     = 0;
    n_w_stall      = 0;
    n_ar_stall     = 0;
    n_w_first      = 0;
    win_lo         = 1;
    win_hi         = 0;
    win_bytes      = 0;
    foreach (n_resp[i]) n_resp[i] = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 10) $display("%t ERROR %s: %s", $time, name, msg);
  endfunction

  function longint unsigned page_addr(int unsigned page);
    return base + longint'(page) * PageBytes;
  endfunction

  // Error response the memory's windows give a burst, independent of the memory's own code.
  function bit [1:0] window_resp(longint unsigned lo, longint unsigned hi, bit is_write);
    foreach (windows[i]) begin
      if ((is_write && windows[i].on_write || !is_write && windows[i].on_read) &&
          !(hi < windows[i].lo || lo > windows[i].hi))
        return windows[i].resp;
    end
    return 2'd0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------------------------
  function burst_t make_burst(bit is_write, int unsigned id, longint unsigned addr,
                              int unsigned len, int page);
    burst_t      b;
    int unsigned first;
    b.t          = new();
    b.t.is_write = is_write;
    b.t.id       = id;
    b.t.addr     = addr;
    b.t.len      = len;
    b.t.size     = SizeLog2;
    b.t.burst    = fv_axi_pkg::FV_AXI_BURST_INCR;
    b.t.qos      = 4'($urandom);
    b.t.seq      = is_write ? wr_seq : rd_seq;
    if (is_write) wr_seq++;
    else rd_seq++;
    b.aw_done    = 1'b0;
    b.aw_after_w = is_write && ($urandom_range(99) < 30);
    b.w_done     = 1'b0;
    b.skip_check = 1'b0;
    b.page       = page;
    b.exp_resp   = window_resp(addr, b.t.end_addr(BusBytes) - 1, is_write);
    if (is_write) begin
      first = int'(addr % longint'(BusBytes));
      for (int unsigned i = 0; i <= len; i++) begin
        bit full = ($urandom_range(99) < 80);
        for (int unsigned j = 0; j < BusBytes; j++) begin
          b.t.data.push_back(8'($urandom));
          b.t.strb.push_back(!(i == 0 && j < first) && (full || $urandom_range(1) != 0));
        end
      end
    end
    return b;
  endfunction

  // A random legal burst inside a free page; waits for a free page and an outstanding slot.
  task automatic gen_one();
    bit              is_write = ($urandom_range(1) != 0);
    int unsigned     page;
    int unsigned     id;
    int unsigned     max_len;
    int unsigned     len;
    longint unsigned ofs;
    burst_t          b;
    // IDs biased to a few values so that bursts of one ID queue behind each other
    id = ($urandom_range(99) < 60) ? $urandom_range(3) : $urandom_range((1 << ID_W) - 1);
    forever begin
      page = $urandom_range(num_pages - 1);
      if (!page_busy.exists(page) && (is_write ? wr_inflight < max_wr : rd_inflight < max_rd))
        break;
      @(posedge vif.aclk);
    end
    ofs = longint'($urandom_range(PageBytes / BusBytes - 1)) * BusBytes;
    if ($urandom_range(99) < 20) ofs += longint'($urandom_range(BusBytes - 1));
    max_len = (PageBytes - int'(ofs - ofs % longint'(BusBytes))) / BusBytes - 1;
    if (max_len > 255) max_len = 255;
    len = ($urandom_range(99) < 75) ? $urandom_range(15) : $urandom_range(255);
    if (len > max_len) len = max_len;
    b               = make_burst(is_write, id, page_addr(page) + ofs, len, page);
    page_busy[page] = 1;
    issue(b);
  endtask

  function void issue(burst_t b);
    if (b.t.is_write) begin
      wr_inflight++;
      aw_q.push_back(b);
      w_q.push_back(b);
      wr_out_q.push_back(b);
    end else begin
      rd_inflight++;
      ar_q.push_back(b);
      rd_out_q.push_back(b);
    end
  endfunction

  // Mark the AW (or W) of a write as done in the outstanding list.
  function void mark_write(fv_axi_pkg::fv_axi_txn t, bit aw);
    foreach (wr_out_q[i]) begin
      if (wr_out_q[i].t == t) begin
        if (aw) wr_out_q[i].aw_done = 1'b1;
        else wr_out_q[i].w_done = 1'b1;
      end
    end
  endfunction

  // First W beat of a write accepted: counted when its AW has not been accepted yet.
  function void mark_w_started(fv_axi_pkg::fv_axi_txn t);
    w_started[t.seq] = 1'b1;
    foreach (wr_out_q[i]) if (wr_out_q[i].t == t && !wr_out_q[i].aw_done) n_w_first++;
  endfunction

  function void mark_read(fv_axi_pkg::fv_axi_txn t);
    foreach (rd_out_q[i]) if (rd_out_q[i].t == t) rd_out_q[i].aw_done = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request channels
  // ---------------------------------------------------------------------------------------------
  task automatic aw_proc();
    burst_t cur;
    bit     busy = 1'b0;
    forever begin
      @(posedge vif.aclk);
      if (busy && vif.awready === 1'b1) begin
        busy = 1'b0;
        mark_write(cur.t, 1'b1);
        vif.awvalid <= 1'b0;
      end else if (busy) begin
        n_aw_stall++;
        if (brk_armed && brk == "stable") begin
          // Fault: the address changes while AWVALID waits for AWREADY.
          vif.awaddr <= vif.awaddr ^ ADDR_W'(BusBytes);
          brk_armed = 1'b0;
        end
      end
      if (!busy && aw_q.size() > 0 && $urandom_range(
          99
        ) < valid_pct && (!aw_q[0].aw_after_w || w_started.exists(
          aw_q[0].t.seq
        ))) begin
        cur = aw_q.pop_front();
        w_started.delete(cur.t.seq);
        vif.awid    <= ID_W'(cur.t.id);
        vif.awaddr  <= ADDR_W'(cur.t.addr);
        vif.awlen   <= 8'(cur.t.len);
        vif.awsize  <= 3'(cur.t.size);
        vif.awburst <= cur.t.burst;
        vif.awlock  <= 1'b0;
        vif.awcache <= 4'h3;
        vif.awprot  <= 3'h0;
        vif.awqos   <= cur.t.qos;
        vif.awvalid <= 1'b1;
        busy = 1'b1;
      end
    end
  endtask

  task automatic ar_proc();
    burst_t cur;
    bit     busy = 1'b0;
    bit     dropped = 1'b0;
    forever begin
      @(posedge vif.aclk);
      if (dropped) begin
        // Fault recovery: the request comes back after one low cycle.
        vif.arvalid <= 1'b1;
        dropped = 1'b0;
      end else if (busy && vif.arready === 1'b1) begin
        busy = 1'b0;
        mark_read(cur.t);
        vif.arvalid <= 1'b0;
      end else if (busy) begin
        n_ar_stall++;
        if (brk_armed && brk == "hold") begin
          // Fault: ARVALID drops before ARREADY.
          vif.arvalid <= 1'b0;
          dropped   = 1'b1;
          brk_armed = 1'b0;
        end
      end
      if (!busy && ar_q.size() > 0 && $urandom_range(99) < valid_pct) begin
        cur = ar_q.pop_front();
        vif.arid    <= ID_W'(cur.t.id);
        vif.araddr  <= ADDR_W'(cur.t.addr);
        vif.arlen   <= 8'(cur.t.len);
        vif.arsize  <= 3'(cur.t.size);
        vif.arburst <= cur.t.burst;
        vif.arlock  <= 1'b0;
        vif.arcache <= 4'h3;
        vif.arprot  <= 3'h0;
        vif.arqos   <= cur.t.qos;
        vif.arvalid <= 1'b1;
        busy = 1'b1;
      end
    end
  endtask

  // W bursts in AW order; a burst's beats may start before its AW. With w_fault_armed the next
  // burst sends w_fault_beats beats with WLAST on beat w_fault_last_at instead.
  int unsigned w_fault_last_at;  // beat that carries WLAST in a fault burst
  int unsigned w_fault_beats;  // beats sent of a fault burst
  bit          w_fault_armed;

  task automatic w_proc();
    burst_t      cur;
    bit          busy = 1'b0;
    bit          offered = 1'b0;
    int unsigned beat;
    int unsigned beats;
    int unsigned last_at;
    bit          fault;
    forever begin
      @(posedge vif.aclk);
      if (offered && vif.wready === 1'b1) begin
        offered = 1'b0;
        vif.wvalid <= 1'b0;
        if (beat == 0) mark_w_started(cur.t);
        beat++;
        if (beat == beats) begin
          busy = 1'b0;
          mark_write(cur.t, 1'b0);
        end
      end else if (offered) n_w_stall++;
      if (!busy && w_q.size() > 0) begin
        cur           = w_q.pop_front();
        busy          = 1'b1;
        beat          = 0;
        fault         = w_fault_armed;
        beats         = fault ? w_fault_beats : cur.t.len + 1;
        last_at       = fault ? w_fault_last_at : cur.t.len;
        w_fault_armed = 1'b0;
      end
      if (busy && !offered && $urandom_range(99) < valid_pct) begin
        bit [  DATA_W-1:0] data;
        bit [BusBytes-1:0] strb;
        // Beats past the burst's length (a fault burst) carry zero data and no strobes.
        for (int unsigned j = 0; j < BusBytes; j++) begin
          int unsigned k = beat * BusBytes + j;
          data[8*j+:8] = (k < cur.t.data.size()) ? cur.t.data[k] : 8'h00;
          strb[j]      = (k < cur.t.strb.size()) ? cur.t.strb[k] : 1'b0;
        end
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        vif.wlast  <= (beat == last_at);
        vif.wvalid <= 1'b1;
        offered = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------
  function void apply_write(burst_t b);
    for (int unsigned i = 0; i < b.t.data.size(); i++) begin
      int unsigned lane = i % BusBytes;
      if (b.t.strb[i]) img[b.t.beat_base(i / BusBytes, BusBytes) + longint'(lane)] = b.t.data[i];
    end
  endfunction

  function void check_resp(burst_t b, bit [1:0] resp);
    n_resp[resp]++;
    if (b.skip_check) return;
    if (b.exp_resp != 2'd0 && resp != b.exp_resp)
      fail($sformatf(
           "%s: response %0d, the error window gives %0d", b.t.to_string(), resp, b.exp_resp));
    if (b.exp_resp == 2'd0 && resp != 2'd0 && !random_errors)
      fail($sformatf("%s: response %0d without an error window", b.t.to_string(), resp));
    if (resp == 2'd1) fail($sformatf("%s: EXOKAY to a normal access", b.t.to_string()));
  endfunction

  function void take_r();
    int              k = -1;
    burst_t          b;
    int unsigned     first;
    int unsigned     nbytes;
    longint unsigned bbase;
    foreach (rd_out_q[i]) begin
      if (rd_out_q[i].t.id == int'(vif.rid)) begin
        k = i;
        break;
      end
    end
    if (k < 0 || !rd_out_q[k].aw_done) begin
      if (accept_stray) n_stray_seen++;
      else fail($sformatf("R beat for ID %0d with no read outstanding", vif.rid));
      return;
    end
    b = rd_out_q[k];
    if (r_last_burst != null && r_last_burst != b.t && r_last_burst.beat > 0 &&
        r_last_burst.beat <= r_last_burst.len)
      n_interleaved++;
    r_last_burst = b.t;
    if (vif.rlast !== (b.t.beat == b.t.len))
      fail($sformatf("%s: RLAST %0d on beat %0d", b.t.to_string(), vif.rlast, b.t.beat));
    first  = b.t.first_lane(b.t.beat, BusBytes);
    nbytes = BusBytes - first;
    bbase  = b.t.beat_base(b.t.beat, BusBytes);
    if (rd_bytes_id.exists(b.t.id)) rd_bytes_id[b.t.id] += longint'(nbytes);
    else rd_bytes_id[b.t.id] = longint'(nbytes);
    if (bbase >= win_lo && bbase <= win_hi) win_bytes += longint'(nbytes);
    if (b.t.beat == 0) check_resp(b, vif.rresp);
    else if (vif.rresp != b.t.resp[0])
      fail($sformatf("%s: response changed within the burst", b.t.to_string()));
    if (b.t.beat == 0) b.t.resp.push_back(vif.rresp);
    if (!b.skip_check && vif.rresp == 2'd0) begin
      for (int unsigned j = first; j < BusBytes; j++) begin
        longint unsigned       a = bbase + longint'(j);
        bit              [7:0] exp = img.exists(a) ? img[a] : ~vif.rdata[8*j+:8];
        if (vif.rdata[8*j+:8] !== exp) begin
          fail($sformatf(
               "%s: beat %0d byte 0x%0h read 0x%02h, expected 0x%02h",
               b.t.to_string(),
               b.t.beat,
               a,
               vif.rdata[8*j+:8],
               exp
               ));
          break;
        end
      end
    end
    b.t.beat++;
    if (b.t.beat > b.t.len || vif.rlast === 1'b1) begin
      foreach (rd_out_q[i]) if (rd_out_q[i].t.seq < b.t.seq) n_reordered++;
      rd_out_q.delete(k);
      rd_inflight--;
      n_rd_done++;
      if (b.page >= 0) page_busy.delete(b.page);
    end
  endfunction

  function void take_b();
    int     k = -1;
    burst_t b;
    foreach (wr_out_q[i]) begin
      if (wr_out_q[i].t.id == int'(vif.bid)) begin
        k = i;
        break;
      end
    end
    if (k < 0 || !wr_out_q[k].aw_done || !wr_out_q[k].w_done) begin
      if (accept_stray) n_stray_seen++;
      else fail($sformatf("B for ID %0d with no completed write outstanding", vif.bid));
      return;
    end
    b = wr_out_q[k];
    check_resp(b, vif.bresp);
    if (vif.bresp == 2'd0 && !b.skip_check) apply_write(b);
    foreach (wr_out_q[i]) if (wr_out_q[i].t.seq < b.t.seq) n_reordered++;
    wr_out_q.delete(k);
    wr_inflight--;
    n_wr_done++;
    if (b.page >= 0) page_busy.delete(b.page);
  endfunction

  task automatic resp_proc();
    forever begin
      @(posedge vif.aclk);
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) take_r();
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) take_b();
      vif.rready <= ($urandom_range(99) < rready_pct);
      vif.bready <= ($urandom_range(99) < bready_pct);
    end
  endtask

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.awid    <= '0;
    vif.awaddr  <= '0;
    vif.awlen   <= '0;
    vif.awsize  <= '0;
    vif.awburst <= '0;
    vif.awlock  <= 1'b0;
    vif.awcache <= '0;
    vif.awprot  <= '0;
    vif.awqos   <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.wlast   <= 1'b0;
    vif.arid    <= '0;
    vif.araddr  <= '0;
    vif.arlen   <= '0;
    vif.arsize  <= '0;
    vif.arburst <= '0;
    vif.arlock  <= 1'b0;
    vif.arcache <= '0;
    vif.arprot  <= '0;
    vif.arqos   <= '0;
  endfunction

  task start();
    drive_idle();
    w_fault_armed = 1'b0;
    fork
      aw_proc();
      w_proc();
      ar_proc();
      resp_proc();
    join_none
  endtask

  function bit idle();
    return rd_out_q.size() == 0 && wr_out_q.size() == 0;
  endfunction

endclass
