// fv_ime_ut_srd: the subsampled-store read port of rfc as the coarse search sees it
// (doc/interfaces.rst, belt read ports; doc/belt.rst, companion subsampled store). Requests are
// accepted with ready_pct (ready independent of valid) and answered exactly UT_SRD_LAT cycles
// after the transfer: element k is the word of partition column SPX + k and word row SPY[k]
// of the list's reference, pixel (i, j) = Ref6(4 (SPX + k) + i, 2 SPY[k] + j) at bits
// [6 (4 j + i) +: 6], from the reference model's subsampled plane; an element outside the MB's
// lease columns or its belt rows holds random data (the store does not define it). Request
// rules checked on every transfer: a P or B MB is being scanned (its lease granted, its record
// not loaded), LIST 0 in P frames and L0 before L1 in B frames, SPX in_store the lease columns
// mbx - K .. mbx + K, the first Min(NPE, 2K + 1) elements in_store the lease columns, every
// element's row in_store the belt rows BT .. BT + ROWS - 1 of the list.
class fv_ime_ut_srd;
  virtual fv_ime_if                 vif;
  fv_ime_ut_trk                     trk;
  int                               ready_pct;
  int                               requests;
  int                               filler_elems;  // elements answered with random data
  bit                               trace;  // +srd_trace: print every request
  local logic        [FV_SRD_W-1:0] rsp_data                                            [$];
  local longint                     rsp_due                                             [$];
  local fv_ime_ut_mb                last_mb;
  local int                         last_list;

  function new(virtual fv_ime_if vif, fv_ime_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
    trace    = $test$plusargs("srd_trace");
  endfunction

  function bit idle();
    return rsp_due.size() == 0;
  endfunction

  // Reset: responses not yet delivered are dropped
  function void reset();
    rsp_data.delete();
    rsp_due.delete();
    last_mb = null;
  endfunction

  task init();
    vif.srd_ready  <= 1'b0;
    vif.srd_rvalid <= 1'b0;
    vif.srd_rdata  <= '0;
  endtask

  local function logic [FV_SRD_W-1:0] serve(logic [FV_SRQ_W-1:0] q);
    logic        [FV_SRD_W-1:0] r;
    fv_ime_ut_mb                mb;
    int                         list;
    int                         spx;
    int                         spy;
    int                         k_reach;
    int                         rows;
    int                         bt;
    int                         n_in;
    r    = '0;
    list = int'(q[FV_SRQ_LIST_LSB+:FV_SRQ_LIST_W]);
    spx  = int'($signed(q[FV_SRQ_SPX_LSB+:FV_SRQ_SPX_W]));
    if (trk.scan_q.size() == 0) begin
      fv_ut_report::error($sformatf("subsampled read %h while no MB is being scanned", q));
      for (int k = 0; k < FV_SRD_PARTS; k++)
      r[k*FV_SPART_W+:FV_SPART_W] = FV_SPART_W'({$urandom, $urandom});
      return r;
    end
    mb = trk.scan_q[0];
    if (mb != last_mb) last_list = 0;
    last_mb = mb;
    if (!mb.bframe() && list != 0) begin
      fv_ut_report::error($sformatf(
                          "subsampled read of list %0d in a P frame (%s)", list, mb.describe()));
    end
    if (list < last_list) begin
      fv_ut_report::error($sformatf("subsampled read of L0 after L1 (%s)", mb.describe()));
    end
    last_list = list;
    if (trace) begin
      string t;
      t = $sformatf("cycle %0d srd L%0d SPX %0d SPY", trk.cyc, list, spx);
      for (int k = 0; k < FV_SRD_PARTS; k++) begin
        t = {t, $sformatf(" %0d", int'($signed(q[FV_SRQ_SPY_LSB+k*FV_SRQ_SPY_W+:FV_SRQ_SPY_W])))};
      end
      $display("%s (%s)", t, mb.describe());
    end
    k_reach = mb.bframe() ? FV_BELT_B_K : FV_BELT_P_K;
    rows    = mb.bframe() ? CFG_B_BELT_ROWS : CFG_P_BELT_ROWS;
    bt      = 16 * mb.btop[list];
    n_in    = (FV_SRD_PARTS < 2 * k_reach + 1) ? FV_SRD_PARTS : 2 * k_reach + 1;
    if (spx < mb.mbx - k_reach || spx + n_in - 1 > mb.mbx + k_reach) begin
      fv_ut_report::error($sformatf(
                          {
                            "subsampled read SPX %0d: elements 0..%0d leave ",
                            "the lease columns %0d..%0d (%s)"
                          },
                          spx,
                          n_in - 1,
                          mb.mbx - k_reach,
                          mb.mbx + k_reach,
                          mb.describe()
                          ));
    end
    for (int k = 0; k < FV_SRD_PARTS; k++) begin
      bit in_store;
      spy = int'($signed(q[FV_SRQ_SPY_LSB+k*FV_SRQ_SPY_W+:FV_SRQ_SPY_W]));
      if (8 * spy < bt || 8 * spy + 7 > bt + rows - 1) begin
        fv_ut_report::error($sformatf(
                            {
                              "subsampled read element %0d row %0d (pixel rows ",
                              "%0d..%0d) outside the belt rows %0d..%0d (%s)"
                            },
                            k,
                            spy,
                            8 * spy,
                            8 * spy + 7,
                            bt,
                            bt + rows - 1,
                            mb.describe()
                            ));
      end
      in_store = spx + k >= mb.mbx - k_reach && spx + k <= mb.mbx + k_reach && 8 * spy >= bt &&
          8 * spy + 7 <= bt + rows - 1;
      if (!in_store) begin
        r[k*FV_SPART_W+:FV_SPART_W] = FV_SPART_W'({$urandom, $urandom});
        filler_elems++;
      end else begin
        for (int j = 0; j < 2; j++) begin
          for (int i = 0; i < 4; i++) begin
            int v;
            v = imeut_ref6(mb.frame.id, list, 4 * (spx + k) + i, 2 * spy + j);
            if (v < 0) fv_ut_report::fail("imeut_ref6 refused a read");
            r[k*FV_SPART_W+6*(4*j+i)+:6] = 6'(v);
          end
        end
      end
    end
    return r;
  endfunction

  local function logic [FV_SRD_W-1:0] junk();
    logic [FV_SRD_W-1:0] r;
    for (int k = 0; k < FV_SRD_PARTS; k++)
    r[k*FV_SPART_W+:FV_SPART_W] = FV_SPART_W'({$urandom, $urandom});
    return r;
  endfunction

  task step();
    if (vif.srd_valid && vif.srd_ready) begin
      requests++;
      rsp_data.push_back(serve(vif.srd_data));
      rsp_due.push_back(trk.cyc + longint'(UT_SRD_LAT) - 1);
    end
    if (rsp_due.size() != 0 && rsp_due[0] == trk.cyc) begin
      vif.srd_rvalid <= 1'b1;
      vif.srd_rdata  <= rsp_data.pop_front();
      void'(rsp_due.pop_front());
    end else begin
      vif.srd_rvalid <= 1'b0;
      vif.srd_rdata  <= junk();
    end
    vif.srd_ready <= $urandom_range(1, 100) <= ready_pct;
  endtask
endclass
