// fv_rfc_brd_port: one block-read port of the unit (0 rfn, 1 md, 2 mc; doc/interfaces.rst,
// Belt read ports): drives the requests the lease driver issues (valid and data held until
// ready), and checks every response: in request order, one per request, the FV_RD_BLK x
// FV_RD_BLK block of the padded reference frame at (4 PX, 4 PY) (doc/belt.rst, Boundary
// padding; in an aborted frame fv_rfc_seg::expect_col), and the latency of doc/refc.rst
// (Read pipeline): sampled at edge t + 7 when granted at once, each cycle of arbitration one
// more, a waiting request granted after at most three other accesses, so response e of a
// request taken at edge t lies in [lo, lo + 3] with lo = max(t + 7, previous response + 1).
class fv_rfc_brd_port;
  virtual fv_rfc_if                vif;
  int                              id;
  string                           pname;
  // Request on offer
  bit                              req_new;  // issued, not yet driven
  bit                              req_on;  // driven, not yet taken
  fv_rfc_mb                        req_mb;
  int                              req_list;
  int                              req_px;
  int                              req_py;
  bit                              cur_valid;
  logic             [FV_BRQ_W-1:0] cur_data;
  // Requests taken
  fv_rfc_mb                        out_mb                                   [$];
  int                              out_list                                 [$];
  int                              out_px                                   [$];
  int                              out_py                                   [$];
  longint                          out_t                                    [$];
  longint                          prev_e                                        = -1000;
  // Counts
  int                              n_rd;
  int                              n_lat_min;  // responses at exactly t + 7
  int                              lat_max;

  function new(virtual fv_rfc_if vif, int id);
    this.vif = vif;
    this.id  = id;
    pname    = (id == 0) ? "rfn" : (id == 1) ? "md" : "mc";
  endfunction

  function void flush();
    req_new   = 1'b0;
    req_on    = 1'b0;
    cur_valid = 1'b0;
    out_mb.delete();
    out_list.delete();
    out_px.delete();
    out_py.delete();
    out_t.delete();
    prev_e = -1000;
  endfunction

  function bit idle();
    return !req_new && !req_on;
  endfunction

  function void issue(fv_rfc_mb mb, int list, int px, int py);
    req_new  = 1'b1;
    req_mb   = mb;
    req_list = list;
    req_px   = px;
    req_py   = py;
    mb.outstanding++;
  endfunction

  function void check(longint e);
    fv_rfc_mb                mb = out_mb.pop_front();
    int                      l = out_list.pop_front();
    int                      px = out_px.pop_front();
    int                      py = out_py.pop_front();
    longint                  t = out_t.pop_front();
    longint                  lo = (t + BRD_LAT > prev_e + 1) ? t + BRD_LAT : prev_e + 1;
    logic     [FV_BRD_W-1:0] d = vif.brd_rdata[id];
    int                      bad = 0;
    string                   first = "";
    if (e < lo || e > lo + BRD_WAIT_MAX) begin
      fv_ut_report::error($sformatf(
                          "%s block read of %s taken at edge %0d answered at %0d, %s",
                          pname,
                          mb.name(),
                          t,
                          e,
                          $sformatf(
                            "expected %0d .. %0d", lo, lo + BRD_WAIT_MAX
                          )
                          ));
    end
    if (e == t + BRD_LAT) n_lat_min++;
    if (e - t > longint'(lat_max)) lat_max = int'(e - t);
    prev_e = e;
    for (int j = 0; j < FV_RD_BLK; j++) begin
      for (int i = 0; i < FV_RD_BLK; i++) begin
        int got = int'(d[8*(FV_RD_BLK*j+i)+:8]);
        int exp = mb.pic.refs[l].px(4 * px + i, 4 * py + j);
        int mode = mb.seg.expect_col(tile_col(4 * px + i));
        if (mode == EXP_ZERO) exp = 0;
        if (got != exp && !(mode == EXP_EITHER && got == 0)) begin
          if (bad == 0) begin
            first =
              $sformatf("pixel (%0d, %0d) = %0d, expected %0d", 4 * px + i, 4 * py + j, got, exp);
          end
          bad++;
        end
      end
    end
    if (bad != 0) begin
      fv_ut_report::error($sformatf(
                          "%s block read L%0d (PX %0d, PY %0d) of %s %s frame: %0d %s%s",
                          pname,
                          l,
                          px,
                          py,
                          mb.name(),
                          mb.pic.kind(),
                          bad,
                          "pixels differ, first ",
                          first
                          ));
    end
    mb.outstanding--;
    n_rd++;
  endfunction

  task sample (longint cyc);
    if (vif.brd_valid[id] && vif.brd_ready[id]) begin
      out_mb.push_back(req_mb);
      out_list.push_back(req_list);
      out_px.push_back(req_px);
      out_py.push_back(req_py);
      out_t.push_back(cyc);
      req_on = 1'b0;
    end
    if (vif.brd_rvalid[id]) begin
      if (out_mb.size() == 0)
        fv_ut_report::fail($sformatf("%s block response without request", pname));
      check(cyc);
    end
  endtask

  // Updates the request on offer (cur_valid, cur_data); the lease driver drives all three
  // ports with one assignment
  task drive();
    if (req_on) return;
    if (req_new) begin
      cur_data                                 = '0;
      cur_data[FV_BRQ_LIST_LSB+:FV_BRQ_LIST_W] = FV_BRQ_LIST_W'(req_list);
      cur_data[FV_BRQ_PX_LSB+:FV_BRQ_PX_W]     = FV_BRQ_PX_W'(req_px);
      cur_data[FV_BRQ_PY_LSB+:FV_BRQ_PY_W]     = FV_BRQ_PY_W'(req_py);
      cur_valid                                = 1'b1;
      req_new                                  = 1'b0;
      req_on                                   = 1'b1;
    end else begin
      cur_valid = 1'b0;
    end
  endtask
endclass
