// fv_ime_ut_env: the coarse-search test environment: the shared MB tracker, the frame sequencer
// and source queue, the predictor responder, the lease granter, the subsampled-store responder
// and the record sink. One process steps them in this fixed order after every rising clock
// edge, each sampling the signals of the cycle that ended at the edge and driving the next
// cycle with nonblocking assignments. Two timing profiles: random (gaps, back-pressure, slow
// grants and predictor answers, late write-backs that force FIN = 0 re-queries, and every
// VARY_CYCLES cycles new acceptance rates of 15 to 100 percent on the four ready signals) and
// ideal (every request taken at once, answers in the next cycle, neighbors final), the
// conditions of the cycle count of doc/ime.rst. A reset after the start discards everything
// in flight.
class fv_ime_ut_env;
  virtual fv_ime_if vif;
  fv_ime_ut_trk     trk;
  fv_ime_ut_seq     seq;
  fv_ime_ut_nbr     nbr;
  fv_ime_ut_lease   lease;
  fv_ime_ut_srd     srd;
  fv_ime_ut_rfn     rfn;
  int               flushed;  // MBs in flight discarded by resets
  bit               vary;  // random profile: new acceptance rates every VARY_CYCLES cycles
  int               resets;
  local bit         started;

  function new(virtual fv_ime_if vif);
    this.vif = vif;
    trk      = new();
    seq      = new(vif, trk);
    nbr      = new(vif, trk);
    lease    = new(vif, trk);
    srd      = new(vif, trk);
    rfn      = new(vif, trk);
  endfunction

  localparam int VARY_CYCLES = 600;

  local function int pick_pct();
    case ($urandom_range(
      0, 3
    ))
      0:       return 15;
      1:       return 50;
      2:       return 85;
      default: return 100;
    endcase
  endfunction

  function void timing_random();
    vary            = 1'b1;
    seq.gap_pct     = 30;
    nbr.ready_pct   = 60;
    nbr.rsp_max     = 6;
    nbr.wb_min      = 0;
    nbr.wb_max      = 40;
    nbr.long_pct    = 8;
    nbr.long_min    = 150;
    nbr.long_max    = 500;
    nbr.ahead       = 1'b0;
    lease.ready_pct = 40;
    srd.ready_pct   = 80;
    rfn.ready_pct   = 50;
    rfn.measure     = 1'b0;
  endfunction

  function void timing_ideal();
    vary            = 1'b0;
    seq.gap_pct     = 0;
    nbr.ready_pct   = 100;
    nbr.rsp_max     = 0;
    nbr.wb_min      = 0;
    nbr.wb_max      = 0;
    nbr.long_pct    = 0;
    nbr.ahead       = 1'b1;
    lease.ready_pct = 100;
    srd.ready_pct   = 100;
    rfn.ready_pct   = 100;
    rfn.measure     = 1'b1;
  endfunction

  function bit idle();
    return seq.idle() && trk.idle() && nbr.idle() && srd.idle();
  endfunction

  task init();
    seq.init();
    nbr.init();
    lease.init();
    srd.init();
    rfn.init();
  endtask

  // Reset in the middle of traffic: everything in flight is discarded and every valid dropped
  task reset();
    flushed += trk.flush();
    seq.reset();
    nbr.reset();
    srd.reset();
    rfn.reset();
    init();
  endtask

  task run();
    bit in_reset;
    forever begin
      @(posedge vif.clk);
      trk.cyc++;
      if (!vif.rst_n && !in_reset && started) begin
        reset();
        resets++;
      end
      in_reset = !vif.rst_n;
      if (vary && trk.cyc % longint'(VARY_CYCLES) == 0) begin
        srd.ready_pct   = pick_pct();
        rfn.ready_pct   = pick_pct();
        lease.ready_pct = pick_pct();
        nbr.ready_pct   = pick_pct();
      end
      if (vif.rst_n) begin
        started = 1'b1;
        seq.step();
        nbr.step();
        lease.step();
        srd.step();
        rfn.step();
      end
    end
  endtask
endclass
