// fv_rfc_srd_port: the coarse-search subsampled read port (doc/interfaces.rst, Belt read
// ports): drives the requests the lease driver issues and checks every response: ready
// constant high, rvalid exactly in the cycle after the request's transfer edge (doc/refc.rst,
// Subsampled store), element k the 4 x 2 subsampled pixels of tile column SPX + k and word
// row SPY[k], each the 4x4 average of the padded reference (doc/algorithms-me.rst), for every
// element whose column lies in the live columns L .. H of the request's cycle (doc/refc.rst,
// Read context), also outside the MB's own lease; every other element zero (not read);
// aborted frames as fv_rfc_seg::expect_col states.
class fv_rfc_srd_port;
  virtual fv_rfc_if vif;
  bit req_new;
  bit req_on;
  fv_rfc_mb req_mb;
  int req_list;
  int req_spx;
  int req_spy[FV_SRD_PARTS];
  // Requests taken, answered in the next cycle
  fv_rfc_mb out_mb[$];
  int out_list[$];
  int out_spx[$];
  int out_spy[$];  // FV_SRD_PARTS rows per request
  longint out_t[$];
  int out_l[$];  // L of the request's cycle
  int out_h[$];  // H of the request's cycle
  // Read context of the cycle being driven, set by the lease driver
  int ctx_l;
  int ctx_h;
  int n_rd;
  int n_elem;  // elements checked
  int n_zero;  // elements outside L .. H, checked zero
  int n_out;  // elements in L .. H outside the MB's lease, checked

  function new(virtual fv_rfc_if vif);
    this.vif = vif;
  endfunction

  function void flush();
    req_new = 1'b0;
    req_on  = 1'b0;
    out_mb.delete();
    out_list.delete();
    out_spx.delete();
    out_spy.delete();
    out_t.delete();
    out_l.delete();
    out_h.delete();
  endfunction

  function bit idle();
    return !req_new && !req_on;
  endfunction

  function void issue(fv_rfc_mb mb, int list, int spx, int spy[FV_SRD_PARTS]);
    req_new  = 1'b1;
    req_mb   = mb;
    req_list = list;
    req_spx  = spx;
    req_spy  = spy;
    mb.outstanding++;
  endfunction

  function void check();
    logic     [FV_SRD_W-1:0] d = vif.srd_rdata;
    fv_rfc_mb                mb = out_mb.pop_front();
    int                      req_list = out_list.pop_front();
    int                      req_spx = out_spx.pop_front();
    int                      lc = out_l.pop_front();
    int                      hc = out_h.pop_front();
    int                      req_spy                                     [FV_SRD_PARTS];
    int                      k = mb.pic.ft == FT_B ? GEO_K[1] : GEO_K[0];
    for (int e = 0; e < FV_SRD_PARTS; e++) req_spy[e] = out_spy.pop_front();
    mb.outstanding--;
    n_rd++;
    for (int e = 0; e < FV_SRD_PARTS; e++) begin
      int c = req_spx + e;
      if (c < lc || c > hc) begin
        if (d[FV_SPART_W*e+:FV_SPART_W] != '0) begin
          fv_ut_report::error($sformatf(
                              "subsampled read L%0d SPX %0d element %0d of %s: %s %0d .. %0d %s",
                              req_list,
                              req_spx,
                              e,
                              mb.name(),
                              "column outside the live columns",
                              lc,
                              hc,
                              "not zero"
                              ));
          return;
        end
        n_zero++;
        continue;
      end
      if (c < mb.mbx - k || c > mb.mbx + k) n_out++;
      n_elem++;
      for (int j = 0; j < 2; j++) begin
        for (int i = 0; i < 4; i++) begin
          int got = int'(d[FV_SPART_W*e+6*(4*j+i)+:6]);
          int x0 = 16 * c + 4 * i;
          int y0 = 8 * req_spy[e] + 4 * j;
          int exp = mb.pic.refs[req_list].s6(x0, y0);
          int mode = mb.seg.expect_col(c);
          if (mode == EXP_ZERO) exp = 0;
          if (got != exp && !(mode == EXP_EITHER && got == 0)) begin
            fv_ut_report::error($sformatf(
                                "%s L%0d SPX %0d element %0d SPY %0d of %s %s: %s",
                                "subsampled read",
                                req_list,
                                req_spx,
                                e,
                                req_spy[e],
                                mb.name(),
                                mb.pic.kind(),
                                $sformatf(
                                  "pixel at (%0d, %0d) = %0d, expected %0d", x0, y0, got, exp
                                )
                                ));
            return;
          end
        end
      end
    end
  endfunction

  task sample (longint cyc);
    if (!vif.srd_ready) fv_ut_report::error("ime_rfc_srd_ready low");
    if (out_t.size() != 0 && out_t[0] != cyc - 1) begin
      fv_ut_report::fail($sformatf(
                         "no subsampled response at edge %0d (request at %0d)", cyc, out_t[0]));
    end
    if (vif.srd_rvalid) begin
      if (out_t.size() == 0) begin
        fv_ut_report::fail($sformatf("subsampled response at edge %0d without request", cyc));
      end
      void'(out_t.pop_front());
      check();
    end
    if (vif.srd_valid && vif.srd_ready) begin
      out_mb.push_back(req_mb);
      out_list.push_back(req_list);
      out_spx.push_back(req_spx);
      for (int e = 0; e < FV_SRD_PARTS; e++) out_spy.push_back(req_spy[e]);
      out_t.push_back(cyc);
      out_l.push_back(ctx_l);
      out_h.push_back(ctx_h);
      req_on = 1'b0;
    end
  endtask

  task drive();
    logic [FV_SRQ_W-1:0] d = '0;
    if (req_on) return;
    if (req_new) begin
      d[FV_SRQ_LIST_LSB+:FV_SRQ_LIST_W] = FV_SRQ_LIST_W'(req_list);
      d[FV_SRQ_SPX_LSB+:FV_SRQ_SPX_W]   = FV_SRQ_SPX_W'(req_spx);
      for (int e = 0; e < FV_SRD_PARTS; e++) begin
        d[FV_SRQ_SPY_LSB+e*FV_SRQ_SPY_W+:FV_SRQ_SPY_W] = FV_SRQ_SPY_W'(req_spy[e]);
      end
      vif.srd_valid <= 1'b1;
      vif.srd_data  <= d;
      req_new = 1'b0;
      req_on  = 1'b1;
    end else begin
      vif.srd_valid <= 1'b0;
    end
  endtask
endclass
