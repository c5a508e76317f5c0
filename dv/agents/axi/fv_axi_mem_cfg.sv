// fv_axi_mem_cfg: settings of the AXI4 memory model. Latencies are in AXI clock cycles from the
// address handshake (reads) or the last write beat (writes) to the earliest response; the ready
// and gap figures are percentages per cycle; error rates are per thousand bursts. A test changes
// the fields before the model starts or between phases of traffic. A write latency override
// (set_wr_override) gives the write bursts of one AXI ID that are applied (last W beat and AW
// both arrived) inside a window of the model's AXI cycle count (fv_axi_mem_slave.cycle, counted
// from reset) their own latency bounds; bursts of other IDs, and of that ID outside the window,
// keep wr_lat_min and wr_lat_max.
class fv_axi_mem_cfg;

  // Response latency bounds, drawn per burst
  int unsigned        rd_lat_min          = 1;
  int unsigned        rd_lat_max          = 24;
  int unsigned        wr_lat_min          = 1;
  int unsigned        wr_lat_max          = 24;
  // Chance (percent) that a READY is high in a cycle
  int unsigned        awready_pct         = 70;
  int unsigned        wready_pct          = 70;
  int unsigned        arready_pct         = 70;
  // Chance (percent) that no R or B beat is offered in a cycle where one could be
  int unsigned        rvalid_gap_pct      = 20;
  int unsigned        bvalid_gap_pct      = 20;
  // Responses of different IDs in any order (same ID always in order)
  bit                 reorder             = 1'b1;
  // Read data beats of bursts with different IDs interleaved
  bit                 interleave          = 1'b1;
  // Random errors: chance per thousand bursts; the code is SLVERR or DECERR at random
  int unsigned        rd_err_permille     = 0;
  int unsigned        wr_err_permille     = 0;
  // Address windows that always answer with an error
  fv_axi_err_window_t err_windows    [$];
  // Master's limits on outstanding bursts (address handshake to last response)
  int unsigned        max_rd_out          = 32;
  int unsigned        max_wr_out          = 16;
  // Write latency override: AXI ID (-1: none), bounds, window [from, to) in model AXI cycles
  int                 wr_ovr_id           = -1;
  int unsigned        wr_ovr_lat_min      = 0;
  int unsigned        wr_ovr_lat_max      = 0;
  longint unsigned    wr_ovr_from         = 0;
  longint unsigned    wr_ovr_to           = 0;

  // Write bursts of ID id applied in model cycles from .. to - 1 are answered lat_min to lat_max
  // AXI cycles later (an open window: to = '1).
  function void set_wr_override(int id, int unsigned lat_min, int unsigned lat_max,
                                longint unsigned from, longint unsigned to);
    wr_ovr_id      = id;
    wr_ovr_lat_min = lat_min;
    wr_ovr_lat_max = lat_max;
    wr_ovr_from    = from;
    wr_ovr_to      = to;
  endfunction

  // True when a write burst of ID id applied in model cycle cycle takes the override's latency.
  function bit wr_override_at(int unsigned id, longint unsigned cycle);
    return wr_ovr_id >= 0 && id == unsigned'(wr_ovr_id) && cycle >= wr_ovr_from &&
        cycle < wr_ovr_to;
  endfunction

  function void add_err_window(longint unsigned lo, longint unsigned hi, bit [1:0] resp,
                               bit on_read = 1'b1, bit on_write = 1'b1);
    fv_axi_err_window_t w;
    w.lo       = lo;
    w.hi       = hi;
    w.resp     = resp;
    w.on_read  = on_read;
    w.on_write = on_write;
    err_windows.push_back(w);
  endfunction

  // No backpressure, no gaps, shortest latency, no reordering.
  function void set_ideal();
    rd_lat_min     = 1;
    rd_lat_max     = 1;
    wr_lat_min     = 1;
    wr_lat_max     = 1;
    awready_pct    = 100;
    wready_pct     = 100;
    arready_pct    = 100;
    rvalid_gap_pct = 0;
    bvalid_gap_pct = 0;
    reorder        = 1'b0;
    interleave     = 1'b0;
  endfunction

  // Error response of a burst over [lo, hi] from the windows, else OKAY.
  function bit [1:0] window_resp(longint unsigned lo, longint unsigned hi, bit is_write);
    foreach (err_windows[i]) begin
      if ((is_write ? err_windows[i].on_write : err_windows[i].on_read) &&
          lo <= err_windows[i].hi && hi >= err_windows[i].lo)
        return err_windows[i].resp;
    end
    return FV_AXI_RESP_OKAY;
  endfunction

endclass
