// fv_fme_ut_env: the fractional-search testbench environment: frame-parameter table, refinement
// stand-in (producer of the rfn-to-fme handoff) and mode-decision stand-in (consumer of the
// fme-to-md handoff), stepped once per clock edge, each sampling the signals of the cycle that
// ended at the edge and driving the next cycle with nonblocking assignments. Two timing profiles:
// random (write gaps, header delays, use of the producer rule, md back-pressure and release
// delays; the rates change every VARY_CYCLES cycles) and ideal (every word written at once and no
// word fme ignores, headers offered and taken at once, each md half released in the cycle after
// its header), the conditions of the cycle counts of doc/fme.rst. A reset after the start discards
// every MB not yet handed to md; the unit's valids, strobes and release must be low in reset.
class fv_fme_ut_env;
  localparam int VARY_CYCLES = 1000;
  virtual fv_fme_if vif;
  fv_fme_ut_trk     trk;
  fv_fme_ut_gen     gen;
  fv_fme_ut_ftab    ftab;
  fv_fme_ut_rfn     rfn;
  fv_fme_ut_md      md;
  bit               vary;
  int               discarded;  // MBs discarded by resets under traffic
  int               resets;
  int               rate_picks;  // random_rates calls
  local bit         in_reset;
  local bit         started;

  function new(virtual fv_fme_if vif);
    this.vif = vif;
    trk      = new();
    gen      = new(trk);
    ftab     = new(vif, trk);
    rfn      = new(vif, trk, ftab);
    md       = new(vif, trk);
  endfunction

  // Rates in turn: every fourth period at full rate, the others random between 15 and 100 %
  // (md's ready below 100 %, so that headers meet back-pressure in every run)
  local function int pick_pct(int hi);
    return (rate_picks % 4 == 0) ? 100 : $urandom_range(15, hi);
  endfunction

  function void random_rates();
    rate_picks++;
    rfn.wr_pct    = pick_pct(100);
    rfn.offer_pct = pick_pct(100);
    rfn.next_pct  = $urandom_range(0, 100);
    rfn.extra     = 1'b1;
    md.ready_pct  = pick_pct(90);
    // Release delays in turn: short, up to about ten bypass MBs, or longer than a fractional B MB
    case (rate_picks % 3)
      0:       md.rel_max = $urandom_range(0, 8);
      1:       md.rel_max = $urandom_range(0, 300);
      default: md.rel_max = $urandom_range(200, 600);
    endcase
  endfunction

  function void ideal();
    vary          = 1'b0;
    rfn.wr_pct    = 100;
    rfn.offer_pct = 100;
    rfn.next_pct  = 100;
    rfn.extra     = 1'b0;
    md.ready_pct  = 100;
    md.rel_max    = 0;
  endfunction

  // Every MB generated so far handed to md and every half released
  function bit done();
    return md.checked == trk.mbs.size() && md.idle() && rfn.idle();
  endfunction

  // Reset in the middle of traffic: the MBs not handed to md are discarded and sent again
  // (their expected values do not change)
  task reset();
    int next;
    next = md.checked;
    discarded += rfn.next_mb() - next;
    for (int i = next; i < trk.mbs.size(); i++) begin
      trk.rfn_xfer[i] = -1;
      trk.md_offer[i] = -1;
    end
    rfn.reset(next);
    md.reset(next);
    ftab.clear();
    init();
  endtask

  // Reset clears every valid (doc/interfaces.rst, streams) and the release pulses
  local function void check_reset_outputs();
    if (vif.md_hdr_valid !== 1'b0 || vif.md_wr_en !== 1'b0 || vif.md_rw_en !== 1'b0 ||
        vif.rel !== 1'b0) begin
      fv_ut_report::error("a valid, strobe or release of fv_fme is high or unknown in reset");
    end
  endfunction

  task init();
    ftab.init();
    rfn.init();
    md.init();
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
        ftab.step();
        rfn.step();
        md.step();
      end
    end
  endtask
endclass
