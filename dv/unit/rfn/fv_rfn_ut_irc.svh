// fv_rfn_ut_irc: the coarse search's side of the FV_IRC record stream (doc/interfaces.rst,
// coarse search to refinement). Offers the records of trk.mbs in order with probability
// offer_pct per cycle, each once its source slot is free, after filling the slot in the
// source responder; valid and data are held until the transfer. A reset drops the offer.
class fv_rfn_ut_irc;
  virtual fv_rfn_if vif;
  fv_rfn_ut_trk     trk;
  fv_rfn_ut_src     src;
  int               offer_pct;
  int               sent;
  local bit         offered;

  function new(virtual fv_rfn_if vif, fv_rfn_ut_trk trk, fv_rfn_ut_src src);
    this.vif  = vif;
    this.trk  = trk;
    this.src  = src;
    offer_pct = 100;
  endfunction

  task init();
    vif.rec_valid <= 1'b0;
    vif.rec_data  <= '0;
  endtask

  local function logic [FV_IRC_W-1:0] junk();
    logic [FV_IRC_W-1:0] r;
    for (int b = 0; b < FV_IRC_W; b++) r[b] = 1'($urandom_range(0, 1));
    return r;
  endfunction

  // Reset under traffic: the offered record is withdrawn; records from `sent` on follow
  function void reset();
    offered = 1'b0;
  endfunction

  task step();
    if (offered && vif.rec_ready) begin
      offered = 1'b0;
      sent++;
    end
    if (!offered && sent < trk.mbs.size() && src.slot_free(
        trk.mbs[sent].slot
      ) && $urandom_range(
        1, 100
      ) <= offer_pct) begin
      src.fill(trk.mbs[sent]);
      offered = 1'b1;
      vif.rec_data <= trk.mbs[sent].record();
    end else if (!offered) begin
      vif.rec_data <= junk();
    end
    vif.rec_valid <= offered;
  endtask
endclass
