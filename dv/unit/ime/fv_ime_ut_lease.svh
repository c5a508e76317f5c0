// fv_ime_ut_lease: the lease granter of rfc as the coarse search sees it (doc/interfaces.rst,
// lease interface). lease_ready depends neither on the acquire's valid nor on its data: it is
// high with ready_pct while a P or B MB accepted by the unit has no lease and fewer than
// FV_LEASE_DEPTH leases are held. Every grant must carry TAG, POS, MBX and MBY of the oldest
// P or B MB without a lease; the MB then counts as held until its record transfers.
class fv_ime_ut_lease;
  virtual fv_ime_if vif;
  fv_ime_ut_trk     trk;
  int               ready_pct;
  int               grants;
  int               max_held;

  function new(virtual fv_ime_if vif, fv_ime_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
  endfunction

  task init();
    vif.lease_ready <= 1'b0;
  endtask

  task step();
    if (vif.lease_valid && vif.lease_ready) begin
      if (trk.lease_q.size() == 0) begin
        fv_ut_report::error("lease granted without a P or B MB waiting for its lease");
      end else begin
        fv_ime_ut_mb                mb;
        logic        [FV_LSQ_W-1:0] e;
        mb                              = trk.lease_q.pop_front();
        e                               = '0;
        e[FV_LSQ_TAG_LSB+:FV_LSQ_TAG_W] = FV_LSQ_TAG_W'(mb.tag);
        e[FV_LSQ_POS_LSB+:FV_LSQ_POS_W] = FV_LSQ_POS_W'(mb.pos);
        e[FV_LSQ_MBX_LSB+:FV_LSQ_MBX_W] = FV_LSQ_MBX_W'(mb.mbx);
        e[FV_LSQ_MBY_LSB+:FV_LSQ_MBY_W] = FV_LSQ_MBY_W'(mb.mby);
        if (vif.lease_data !== e) begin
          fv_ut_report::error(
            $sformatf("lease acquire %h, expected %h (%s)", vif.lease_data, e, mb.describe()));
        end
        trk.scan_q.push_back(mb);
        trk.leases_held++;
        grants++;
        if (trk.leases_held > max_held) max_held = trk.leases_held;
      end
    end
    vif.lease_ready <= trk.lease_q.size() != 0 && trk.leases_held < FV_LEASE_DEPTH &&
        $urandom_range(
      1, 100
    ) <= ready_pct;
  endtask
endclass
