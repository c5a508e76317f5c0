// fv_mc_ut_md: mode decision's side of the md to tq handoff (doc/interfaces.rst, Stage
// handoff): offers each MB's FV_MDR header in coding order once md has a free half (free
// count 2 after reset, minus transfers, plus tq's releases one cycle after the pulse), after
// a random gap; valid and data are held until the transfer. mc observes these nets.
class fv_mc_ut_md;
  virtual fv_mc_if vif;
  fv_mc_ut_cfg     cfg;
  fv_mc_ut_mb      q                                       [$];  // MBs still to offer
  fv_mc_ut_mb      sent                                    [$];  // transferred, for tq
  int              free_cnt                                                             = 2;
  int              rel_seen;  // releases to add next cycle
  int              gap;
  bit              on;  // a header is offered

  function new(virtual fv_mc_if v, fv_mc_ut_cfg c);
    vif = v;
    cfg = c;
  endfunction

  function bit busy();
    return q.size() != 0 || on;
  endfunction

  // tq releases its oldest md half (pulse driven this cycle)
  function void release_half();
    rel_seen++;
  endfunction

  task sample (longint cyc);
    free_cnt += rel_seen;
    rel_seen = 0;
    if (on && vif.md_valid && vif.md_ready) begin
      fv_mc_ut_mb mb = q.pop_front();
      mb.t_md = cyc;
      sent.push_back(mb);
      free_cnt--;
      on  = 1'b0;
      gap = fv_mc_ut_cfg::urand(cfg.md_gap_max, 0);
    end
  endtask

  task drive();
    if (!on && q.size() != 0 && free_cnt >= 1) begin
      if (gap > 0) begin
        gap--;
      end else begin
        on = 1'b1;
        vif.md_data <= q[0].mdr();
      end
    end
    vif.md_valid <= on;
  endtask

  // Reset: drops the MBs not yet offered and the halves; drives valid low
  function void flush();
    q.delete();
    sent.delete();
    free_cnt = 2;
    rel_seen = 0;
    gap      = 0;
    on       = 1'b0;
    vif.md_valid <= 1'b0;
  endfunction
endclass
