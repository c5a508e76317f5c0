// fv_axi_monitor: passive AXI4 monitor. At every AXI clock edge it takes the handshakes of the
// five channels and rebuilds the bursts: AR with its R beats (matched by ID, in order per ID),
// AW with its W beats (in AW order; W may come first) and its B. It counts the bytes read per ID
// and per named address window (a beat counts the bytes of its lanes that carry data, error
// beats included), the bytes written per ID, the bursts and the error responses, and keeps the
// completed bursts in rd_done and wr_done while record is set. It judges nothing: the protocol
// rules are the bound checker's and the memory model's.
class fv_axi_monitor #(
  int DATA_W = 128,
  int ADDR_W = 40,
  int ID_W   = 4
);

  localparam int unsigned BusBytes = DATA_W / 8;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } window_t;

  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif;

  bit record;
  fv_axi_txn rd_done[$];
  fv_axi_txn wr_done[$];
  // Counters
  longint unsigned rd_bytes;
  longint unsigned rd_bytes_id[int unsigned];
  longint unsigned rd_bytes_win[string];
  longint unsigned wr_bytes_id[int unsigned];
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_rd_err;
  int unsigned n_wr_err;
  int unsigned n_stray;  // R or B with no matching request
  window_t windows[string];

  // Bursts in flight
  fv_axi_txn rd_open[$];
  fv_axi_txn aw_open[$];  // AW waiting for W
  fv_axi_txn w_open[$];  // W bursts before AW
  fv_axi_txn w_cur;  // W burst being received
  fv_axi_txn b_wait[$];  // AW and W done
  longint unsigned cycle;

  function new(
  virtual fv_axi_if #(
  .DATA_W(DATA_W),
  .ADDR_W(ADDR_W),
  .ID_W  (ID_W)
  ) vif);
    this.vif = vif;
    record   = 1'b1;
    clear_counts();
    clear_state();
  endfunction

  function void clear_counts();
    rd_bytes = 0;
    rd_bytes_id.delete();
    wr_bytes_id.delete();
    foreach (windows[n]) rd_bytes_win[n] = 0;
    n_rd     = 0;
    n_wr     = 0;
    n_rd_err = 0;
    n_wr_err = 0;
    n_stray  = 0;
    rd_done.delete();
    wr_done.delete();
  endfunction

  function void clear_state();
    rd_open.delete();
    aw_open.delete();
    w_open.delete();
    b_wait.delete();
    w_cur = null;
    cycle = 0;
  endfunction

  // Count the bytes read in [lo, hi] under name from now on.
  function void add_window(string name, longint unsigned lo, longint unsigned hi);
    window_t w;
    w.lo               = lo;
    w.hi               = hi;
    windows[name]      = w;
    rd_bytes_win[name] = 0;
  endfunction

  function longint unsigned bytes_read_id(int unsigned id);
    return rd_bytes_id.exists(id) ? rd_bytes_id[id] : 0;
  endfunction

  function longint unsigned bytes_read_win(string name);
    return rd_bytes_win.exists(name) ? rd_bytes_win[name] : 0;
  endfunction

  function longint unsigned bytes_written_id(int unsigned id);
    return wr_bytes_id.exists(id) ? wr_bytes_id[id] : 0;
  endfunction

  // Bytes of [lo, hi] inside [wlo, whi].
  static function longint unsigned overlap(longint unsigned lo, longint unsigned hi,
                                           longint unsigned wlo, longint unsigned whi);
    longint unsigned a = (lo > wlo) ? lo : wlo;
    longint unsigned b = (hi < whi) ? hi : whi;
    return (a > b) ? 0 : b - a + 1;
  endfunction

  function fv_axi_txn new_txn(bit is_write);
    fv_axi_txn t = new();
    t.is_write   = is_write;
    t.addr_cycle = cycle;
    if (is_write) begin
      t.id    = int'(vif.awid);
      t.addr  = longint'(vif.awaddr);
      t.len   = int'(vif.awlen);
      t.size  = int'(vif.awsize);
      t.burst = vif.awburst;
      t.lock  = vif.awlock;
      t.cache = vif.awcache;
      t.prot  = vif.awprot;
      t.qos   = vif.awqos;
    end else begin
      t.id    = int'(vif.arid);
      t.addr  = longint'(vif.araddr);
      t.len   = int'(vif.arlen);
      t.size  = int'(vif.arsize);
      t.burst = vif.arburst;
      t.lock  = vif.arlock;
      t.cache = vif.arcache;
      t.prot  = vif.arprot;
      t.qos   = vif.arqos;
    end
    return t;
  endfunction

  function void take_r();
    fv_axi_txn       t;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned n;
    int              k = -1;
    foreach (rd_open[i]) begin
      if (rd_open[i].id == int'(vif.rid)) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      n_stray++;
      return;
    end
    t  = rd_open[k];
    lo = t.beat_base(t.beat, BusBytes) + longint'(t.first_lane(t.beat, BusBytes));
    hi = t.beat_base(t.beat, BusBytes) + longint'(BusBytes) - 1;
    n  = hi - lo + 1;
    rd_bytes += n;
    if (rd_bytes_id.exists(t.id)) rd_bytes_id[t.id] += n;
    else rd_bytes_id[t.id] = n;
    foreach (windows[w]) rd_bytes_win[w] += overlap(lo, hi, windows[w].lo, windows[w].hi);
    for (int unsigned j = 0; j < BusBytes; j++) t.data.push_back(vif.rdata[8*j+:8]);
    t.resp.push_back(vif.rresp);
    t.beat++;
    if (vif.rlast === 1'b1 || t.beat > t.len) begin
      t.done_cycle = cycle;
      rd_open.delete(k);
      n_rd++;
      if (t.worst_resp() >= FV_AXI_RESP_SLVERR) n_rd_err++;
      if (record) rd_done.push_back(t);
    end
  endfunction

  // A W beat joins the oldest AW without data, or a W burst that waits for its AW.
  function void take_w();
    if (w_cur == null) begin
      if (aw_open.size() > 0) w_cur = aw_open.pop_front();
      else begin
        w_cur          = new();
        w_cur.is_write = 1'b1;
        w_open.push_back(w_cur);
      end
    end
    for (int unsigned j = 0; j < BusBytes; j++) begin
      w_cur.data.push_back(vif.wdata[8*j+:8]);
      w_cur.strb.push_back(vif.wstrb[j]);
    end
    w_cur.beat++;
    if (vif.wlast === 1'b1) begin
      if (w_open.size() == 0 || w_open[$] != w_cur) b_wait.push_back(w_cur);
      w_cur = null;
    end
  endfunction

  function void take_aw();
    fv_axi_txn t = new_txn(1'b1);
    if (w_open.size() > 0 && w_open[0] != w_cur) begin
      // Its W burst arrived first and is complete.
      fv_axi_txn w = w_open.pop_front();
      t.data = w.data;
      t.strb = w.strb;
      t.beat = w.beat;
      b_wait.push_back(t);
    end else if (w_open.size() > 0) begin
      // Its W burst is in progress.
      fv_axi_txn w = w_open.pop_front();
      w.id         = t.id;
      w.addr       = t.addr;
      w.len        = t.len;
      w.size       = t.size;
      w.burst      = t.burst;
      w.lock       = t.lock;
      w.cache      = t.cache;
      w.prot       = t.prot;
      w.qos        = t.qos;
      w.addr_cycle = cycle;
    end else aw_open.push_back(t);
  endfunction

  function void take_b();
    int        k = -1;
    fv_axi_txn t;
    foreach (b_wait[i]) begin
      if (b_wait[i].id == int'(vif.bid)) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      n_stray++;
      return;
    end
    t = b_wait[k];
    b_wait.delete(k);
    t.resp.push_back(vif.bresp);
    t.done_cycle = cycle;
    n_wr++;
    if (vif.bresp >= FV_AXI_RESP_SLVERR) n_wr_err++;
    if (wr_bytes_id.exists(t.id)) wr_bytes_id[t.id] += longint'(t.data.size());
    else wr_bytes_id[t.id] = longint'(t.data.size());
    if (record) wr_done.push_back(t);
  endfunction

  task run();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn !== 1'b1) begin
        clear_state();
        continue;
      end
      cycle++;
      // B before AW and W: a response at this edge belongs to a burst completed earlier.
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) take_b();
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) take_r();
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) take_aw();
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) take_w();
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) rd_open.push_back(new_txn(1'b0));
    end
  endtask

endclass
