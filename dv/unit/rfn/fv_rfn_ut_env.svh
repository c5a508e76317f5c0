// fv_rfn_ut_env: the refinement testbench environment: record driver, source responder, belt
// responder and fme stand-in, stepped once per clock edge, each sampling the signals of the
// cycle that ended at the edge and driving the next cycle with nonblocking assignments. Two
// timing profiles: random (record gaps, belt back-pressure and late responses, header
// back-pressure, release delays; the rates change every VARY_CYCLES cycles) and ideal (every
// request and header taken at once, belt responses at t + 7, each half released in the cycle
// after its header), the conditions of the cycle count of doc/fme.rst. A reset after the start
// discards every MB sent and not yet handed over; the unit's valids must be low in reset.
class fv_rfn_ut_env;
  localparam int VARY_CYCLES = 3000;
  virtual fv_rfn_if vif;
  fv_rfn_ut_trk     trk;
  fv_rfn_ut_gen     gen;
  fv_rfn_ut_src     src;
  fv_rfn_ut_irc     irc;
  fv_rfn_ut_brd     brd;
  fv_rfn_ut_fme     fme;
  bit               vary;
  int               discarded;  // MBs discarded by resets under traffic
  int               resets;
  local bit         in_reset;
  local bit         started;

  function new(virtual fv_rfn_if vif);
    this.vif = vif;
    trk      = new();
    gen      = new(trk);
    src      = new(vif, trk);
    irc      = new(vif, trk, src);
    brd      = new(vif, trk);
    fme      = new(vif, trk);
  endfunction

  local function int pick_pct();
    int r;
    r = $urandom_range(0, 3);
    return (r == 0) ? 100 : $urandom_range(15, 100);
  endfunction

  function void random_rates();
    irc.offer_pct = pick_pct();
    brd.ready_pct = pick_pct();
    brd.late_pct  = $urandom_range(0, 40);
    fme.ready_pct = pick_pct();
    fme.rel_max   = $urandom_range(0, 1) != 0 ? $urandom_range(0, 400) : $urandom_range(0, 8);
  endfunction

  function void ideal();
    vary          = 1'b0;
    irc.offer_pct = 100;
    brd.ready_pct = 100;
    brd.late_pct  = 0;
    fme.ready_pct = 100;
    fme.rel_max   = 0;
  endfunction

  // Every MB generated so far handed over, released and its slot released
  function bit done();
    return fme.checked == trk.mbs.size() && fme.idle() && src.released == trk.mbs.size() &&
        brd.idle();
  endfunction

  // Reset in the middle of traffic: the MBs sent and not handed over are discarded
  task reset();
    int next;
    next = irc.sent;
    discarded += next - fme.checked;
    irc.reset();
    src.reset(next);
    brd.reset(next);
    fme.reset(next);
    init();
  endtask

  // Reset clears every valid of the unit (doc/interfaces.rst, streams)
  local function void check_reset_outputs();
    if (vif.hdr_valid || vif.brd_valid || vif.src_rel_valid || vif.src_rd_en || vif.wr_en ||
        vif.rw_en || vif.rec_ready === 1'bx) begin
      fv_ut_report::error("a valid, strobe or ready of fv_rfn is high or unknown in reset");
    end
  endfunction

  // Region buffer writes are the belt's responses passed through, each in the cycle its block
  // returns (doc/fme.rst, handoff)
  local function void check_passthrough();
    if (vif.bw_en !== vif.brd_rvalid) begin
      fv_ut_report::error(
        $sformatf(
        "region write strobe %b in a cycle with block response %b", vif.bw_en, vif.brd_rvalid));
    end else if (vif.bw_en && vif.bw_data !== vif.brd_rdata) begin
      fv_ut_report::error("region write data differs from the block response of its cycle");
    end
  endfunction

  task init();
    irc.init();
    src.init();
    brd.init();
    fme.init();
  endtask

  task run();
    forever begin
      @(posedge vif.clk);
      trk.cyc++;
      if (!vif.rst_n && !in_reset && started) begin
        reset();
        resets++;
      end
      if (!vif.rst_n && started) check_reset_outputs();
      in_reset = !vif.rst_n;
      if (vary && trk.cyc % longint'(VARY_CYCLES) == 0) random_rates();
      if (vif.rst_n) begin
        started = 1'b1;
        check_passthrough();
        irc.step();
        src.step();
        brd.step();
        fme.step();
      end
    end
  endtask
endclass
