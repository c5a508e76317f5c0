// fv_mem_ut_axi_slave: the AXI4 memory model of dv/agents/axi (fv_axi_mem_slave) with
// responses per beat. A read burst that touches a beat-error window (beat_err_windows) is
// answered OKAY with data before a random beat k (beat 0 for a single-beat burst, else 1 to
// LEN), with the window's code on beat k and a random code (OKAY, SLVERR or DECERR) on each
// later beat, all with zero data from beat k on, so that the port's rule "after the first
// error beat every later beat of the burst carries that code" is exercised. Everything else is
// the base model: run() is the base sequence with the per-beat marking after the AR handshake.
class fv_mem_ut_axi_slave #(
  int DATA_W = 128,
  int ADDR_W = 40,
  int ID_W   = 4
) extends fv_axi_pkg::fv_axi_mem_slave #(DATA_W, ADDR_W, ID_W);

  fv_axi_pkg::fv_axi_err_window_t beat_err_windows                                           [$];
  int unsigned                    n_beat_err;  // bursts answered with errors per beat
  int unsigned                    n_okay_after_err;  // of them: an OKAY beat after the error

  function new(
  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif,
               fv_axi_pkg::fv_axi_mem_cfg cfg, fv_axi_pkg::fv_axi_mem_store store,
               string name = "axi_mem");
    super.new(vif, cfg, store, name);
    n_beat_err       = 0;
    n_okay_after_err = 0;
  endfunction

  function void add_beat_err_window(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    fv_axi_pkg::fv_axi_err_window_t w;
    w.lo       = lo;
    w.hi       = hi;
    w.resp     = resp;
    w.on_read  = 1'b1;
    w.on_write = 1'b0;
    beat_err_windows.push_back(w);
  endfunction

  // Code of the beat-error window that [lo, hi] touches, else OKAY.
  function bit [1:0] beat_window_resp(longint unsigned lo, longint unsigned hi);
    foreach (beat_err_windows[i]) begin
      if (lo <= beat_err_windows[i].hi && hi >= beat_err_windows[i].lo)
        return beat_err_windows[i].resp;
    end
    return fv_axi_pkg::FV_AXI_RESP_OKAY;
  endfunction

  // Per-beat responses of a read just taken (the base model answered it OKAY or as a whole).
  function void mark_beats(fv_axi_pkg::fv_axi_txn t);
    bit          [1:0] code;
    int unsigned       k;
    bit                okay_after;
    if (t.reject || t.resp[0] != fv_axi_pkg::FV_AXI_RESP_OKAY) return;
    code = beat_window_resp(t.addr, t.end_addr(BusBytes) - 1);
    if (code == fv_axi_pkg::FV_AXI_RESP_OKAY) return;
    k          = (t.len == 0) ? 0 : $urandom_range(t.len, 1);
    okay_after = 1'b0;
    for (int unsigned b = k; b <= t.len; b++) begin
      bit [1:0] c = code;
      if (b > k) c = 2'($urandom_range(3));
      if (c == fv_axi_pkg::FV_AXI_RESP_EXOKAY) c = fv_axi_pkg::FV_AXI_RESP_OKAY;
      if (c == fv_axi_pkg::FV_AXI_RESP_OKAY) okay_after = 1'b1;
      t.resp[b] = c;
      for (int unsigned j = 0; j < BusBytes; j++) t.data[b*BusBytes+j] = 8'h00;
    end
    n_beat_err++;
    if (okay_after) n_okay_after_err++;
  endfunction

  task run();
    int unsigned n_pend;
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
      n_pend = rd_pend.size();
      take_ar();
      if (rd_pend.size() > n_pend) mark_beats(rd_pend[$]);
      take_r();
      take_b();
      assemble_writes();
      drive_r();
      drive_b();
      drive_ready();
    end
  endtask

endclass
