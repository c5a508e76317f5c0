// fv_nbr_ut_env: the neighbor-context testbench environment: shared state, memory model, MB
// command driver, the ime, md and tq clients as concurrent threads, and the output monitor; a
// reset under traffic discards every MB in flight and restarts every component.
// Two timing profiles: random (query, write-back and command gaps, response back-pressure,
// memory back-pressure and latency, changed every VARY_CYCLES cycles) and ideal (no gaps,
// every ready high, memory latency 1), the latter for the cycle count.
class fv_nbr_ut_env;
  localparam int VARY_CYCLES = 2000;
  virtual fv_nbr_if vif;
  fv_nbr_ut_trk     trk;
  fv_nbr_ut_mem     mem;
  fv_nbr_ut_sch     sch;
  fv_nbr_ut_mon     mon;
  fv_nbr_ut_ime     ime;
  fv_nbr_ut_md      md;
  fv_nbr_ut_tq      tq;
  bit               vary;
  int               resets;  // resets under traffic
  int               discarded;  // MBs dispatched and not through tq at a reset

  function new(virtual fv_nbr_if vif);
    this.vif = vif;
    trk      = new();
    mem      = new(vif, trk);
    sch      = new(vif, trk, mem);
    mon      = new(vif, trk, sch);
    ime      = new(vif, trk);
    md       = new(vif, trk, mon);
    tq       = new(vif, trk, mon, mem);
  endfunction

  local function int pick_pct();
    int r;
    r = $urandom_range(0, 3);
    return (r == 0) ? 100 : $urandom_range(20, 100);
  endfunction

  function void random_rates();
    sch.offer_pct = pick_pct();
    ime.offer_pct = pick_pct();
    ime.ready_pct = pick_pct();
    ime.gap_max   = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 30) : 0;
    md.offer_pct  = pick_pct();
    md.ready_pct  = pick_pct();
    md.gap_max    = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 30) : 0;
    tq.offer_pct  = pick_pct();
    tq.ready_pct  = pick_pct();
    tq.gap_max    = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 30) : 0;
    mem.ar_pct    = pick_pct();
    mem.aw_pct    = pick_pct();
    mem.w_pct     = pick_pct();
    mem.lat_min   = $urandom_range(1, 20);
    mem.lat_max   = mem.lat_min + $urandom_range(0, 80);
    trk.window    = $urandom_range(6, 16);
  endfunction

  function void ideal();
    vary          = 1'b0;
    sch.offer_pct = 100;
    ime.offer_pct = 100;
    ime.ready_pct = 100;
    ime.gap_max   = 0;
    md.offer_pct  = 100;
    md.ready_pct  = 100;
    md.gap_max    = 0;
    tq.offer_pct  = 100;
    tq.ready_pct  = 100;
    tq.gap_max    = 0;
    mem.ar_pct    = 100;
    mem.aw_pct    = 100;
    mem.w_pct     = 100;
    mem.lat_min   = 1;
    mem.lat_max   = 1;
    trk.window    = 12;
  endfunction

  // Every frame submitted has run, retired and been checked to the end
  function bit done();
    return sch.all_retired() && trk.tq_next == trk.pipe.size() && mem.idle() && mon.idle();
  endfunction

  // Reset under traffic (rst_n falls after the start): every MB in flight is discarded, every
  // component drops its state, the testbench's valids fall; frames not yet started run later
  task reset();
    discarded += trk.pipe.size() - trk.tq_next;
    resets++;
    trk.epoch++;
    trk.ime_next = trk.pipe.size();
    trk.md_next  = trk.pipe.size();
    trk.wm_next  = trk.pipe.size();
    trk.nq_next  = trk.pipe.size();
    trk.tq_next  = trk.pipe.size();
    mem.reset();
    sch.reset();
    mon.reset();
    ime.reset();
    md.reset();
    tq.reset();
    init();
  endtask

  task init();
    mem.init();
    sch.init();
    ime.init();
    md.init();
    tq.init();
  endtask

  task run();
    fork
      forever begin
        @(negedge vif.clk);
        trk.cyc++;
        if (vary && trk.cyc % longint'(VARY_CYCLES) == 0) random_rates();
      end
      begin
        bit up;
        bit in_rst;
        up     = 1'b0;
        in_rst = 1'b1;
        forever begin
          @(posedge vif.clk);
          if (!vif.rst_n && !in_rst && up) reset();
          in_rst = !vif.rst_n;
          if (vif.rst_n) up = 1'b1;
        end
      end
      mem.run();
      sch.run();
      mon.run();
    join_none
    ime.run();
    md.run();
    tq.run();
  endtask
endclass
