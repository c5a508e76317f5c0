// fv_rfn_ut_src: the source queue's read port and release event as refinement sees them
// (doc/interfaces.rst, source queue outputs). A slot holds one MB from its fill (before its
// record is offered) to its release. A read (src_rfn_rd_en, slot, addr) is answered with the
// word FV_SRC_RD_LAT = 1 cycle later, random data in every other cycle. Checked: reads only
// of a held slot and of words 0 .. 23; releases in record order, each of the slot of the next
// MB to release and only after all 24 words of that MB were read.
class fv_rfn_ut_src;
  virtual fv_rfn_if                  vif;
  fv_rfn_ut_trk                      trk;
  int                                released;
  local fv_rfn_ut_mb                 held     [FV_SRC_SLOTS];
  local bit          [FV_SRCW_N-1:0] rd_mask  [FV_SRC_SLOTS];

  function new(virtual fv_rfn_if vif, fv_rfn_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
  endfunction

  task init();
    vif.src_rd_data <= '0;
  endtask

  // Reset under traffic: every slot is emptied; releases continue with MB `next`
  function void reset(int next);
    for (int s = 0; s < FV_SRC_SLOTS; s++) held[s] = null;
    released = next;
  endfunction

  function bit slot_free(int s);
    return held[s] == null;
  endfunction

  function void fill(fv_rfn_ut_mb mb);
    held[mb.slot]    = mb;
    rd_mask[mb.slot] = '0;
  endfunction

  task step();
    int s;
    int a;
    if (vif.src_rd_en) begin
      s = int'(vif.src_rd_slot);
      a = int'(vif.src_rd_addr);
      if (held[s] == null) begin
        fv_ut_report::error($sformatf("source read of slot %0d, which holds no MB", s));
        vif.src_rd_data <= {$urandom, $urandom, $urandom, $urandom};
      end else if (a >= FV_SRCW_N) begin
        fv_ut_report::error($sformatf("source read of word %0d of slot %0d", a, s));
        vif.src_rd_data <= {$urandom, $urandom, $urandom, $urandom};
      end else begin
        rd_mask[s][a] = 1'b1;
        vif.src_rd_data <= held[s].src[a];
      end
    end else begin
      vif.src_rd_data <= {$urandom, $urandom, $urandom, $urandom};
    end
    if (vif.src_rel_valid) begin
      s = int'(vif.src_rel_slot);
      if (released >= trk.mbs.size() || held[trk.mbs[released].slot] != trk.mbs[released]) begin
        fv_ut_report::error($sformatf("source release of slot %0d with no MB to release", s));
      end else if (s != trk.mbs[released].slot) begin
        fv_ut_report::error($sformatf(
                            "source release of slot %0d, expected slot %0d of %s",
                            s,
                            trk.mbs[released].slot,
                            trk.mbs[released].describe()
                            ));
      end else if (rd_mask[s] != '1) begin
        fv_ut_report::error($sformatf(
                            "source slot %0d released with words %h unread (%s)",
                            s,
                            ~rd_mask[s],
                            trk.mbs[released].describe()
                            ));
      end
      if (released < trk.mbs.size()) begin
        held[trk.mbs[released].slot] = null;
        released++;
      end
    end
  endtask
endclass
