// fv_rfc_sch_drv: the command processor side of the unit: the group-start events of every
// segment (doc/interfaces.rst, Group-start event) and the MB commands in coding order (MB
// command), each stream with random gaps and valid and data held until ready. Event s + 1 is
// sent once a random share of segment s's commands has been sent (early look-ahead), and a
// segment's first command only after its event. Commands of P and B frames go to the lease
// driver when taken. The abort of one frame (doc/interfaces.rst, Abort) rises after a given
// number of its leases are granted, in a cycle with one of its fill reads in flight (or 20
// leases later without one), and falls when all its leases are released.
class fv_rfc_sch_drv;
  virtual fv_rfc_if vif;
  fv_rfc_lease_drv lsd;
  fv_rfc_mem mem;  // fill reads in flight (abort timing)
  fv_rfc_seg ev[$];  // events in order
  int ev_gate[$];  // commands sent before the event may be offered
  int ev_first[$];  // index of the segment's first command
  fv_rfc_mb mbq[$];  // commands in order
  int mb_ev[$];  // event the command needs sent
  int ev_sent;
  int mb_sent;
  bit ev_on;
  bit mb_on;
  int gap_pct = 20;
  bit early = 1'b0;  // events as early as the queue takes them
  // Abort of one frame
  fv_rfc_pic abort_pic;
  int abort_after;
  bit abort_up;

  function new(virtual fv_rfc_if vif, fv_rfc_lease_drv lsd);
    this.vif = vif;
    this.lsd = lsd;
  endfunction

  function void add_pic(fv_rfc_pic pic);
    foreach (pic.segs[s]) begin
      fv_rfc_seg seg = pic.segs[s];
      int        gate = 0;
      if (ev.size() != 0) begin
        gate = ev_first[$] + (early ? 0 : $urandom_range(0, ev[$].n_mb));
      end
      ev.push_back(seg);
      ev_gate.push_back(gate);
      ev_first.push_back(mbq.size());
      for (int i = seg.first_mb; i < seg.first_mb + seg.n_mb; i++) begin
        mbq.push_back(pic.mbs[i]);
        mb_ev.push_back(ev.size() - 1);
      end
    end
  endfunction

  // Reset in the middle of traffic: everything queued is dropped
  function void flush();
    ev.delete();
    ev_gate.delete();
    ev_first.delete();
    mbq.delete();
    mb_ev.delete();
    ev_sent   = 0;
    mb_sent   = 0;
    ev_on     = 1'b0;
    mb_on     = 1'b0;
    abort_pic = null;
    abort_up  = 1'b0;
    vif.mbc_valid <= 1'b0;
    vif.grp_valid <= 1'b0;
    vif.abort_tag <= '0;
  endfunction

  function bit busy();
    return ev_sent < ev.size() || mb_sent < mbq.size() || abort_up;
  endfunction

  task sample (longint cyc);
    if (vif.grp_valid && vif.grp_ready) begin
      ev_sent++;
      ev_on = 1'b0;
    end
    if (vif.mbc_valid && vif.mbc_ready) begin
      fv_rfc_mb mb = mbq[mb_sent];
      if (mb.pic.ft != FT_I) lsd.unleased.push_back(mb);
      mb_sent++;
      mb_on = 1'b0;
    end
  endtask

  task drive(longint cyc);
    if (!ev_on) begin
      if (ev_sent < ev.size() && mb_sent >= ev_gate[ev_sent] && $urandom_range(
          0, 99
        ) >= gap_pct) begin
        vif.grp_valid <= 1'b1;
        vif.grp_data  <= ev[ev_sent].grp();
        ev_on = 1'b1;
      end else begin
        vif.grp_valid <= 1'b0;
      end
    end
    if (!mb_on) begin
      if (mb_sent < mbq.size() && ev_sent > mb_ev[mb_sent] && $urandom_range(
          0, 99
        ) >= gap_pct) begin
        vif.mbc_valid <= 1'b1;
        vif.mbc_data  <= mbq[mb_sent].mbh();
        mb_on = 1'b1;
      end else begin
        vif.mbc_valid <= 1'b0;
      end
    end
    if (abort_pic != null) begin
      // Raised while a fill read of the frame is in flight, so that mem completes it locally
      if (!abort_up && !abort_pic.aborted && abort_pic.n_granted >= abort_after &&
          (mem == null || mem.reading(
          abort_pic.tag
        ) || abort_pic.n_granted >= abort_after + 20)) begin
        abort_pic.aborted = 1'b1;
        abort_up          = 1'b1;
        vif.abort_tag[abort_pic.tag] <= 1'b1;
        $display("[%0d] abort of tag %0d raised after %0d leases", cyc, abort_pic.tag,
                 abort_pic.n_granted);
      end else if (abort_up && abort_pic.n_released == abort_pic.mbs.size()) begin
        abort_up = 1'b0;
        vif.abort_tag[abort_pic.tag] <= 1'b0;
        abort_pic = null;
      end
    end
  endtask
endclass
