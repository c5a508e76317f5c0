// fv_rfn_ut_brd: the belt's block-read port as refinement sees it (doc/interfaces.rst, belt
// read ports; doc/refc.rst). ready is random with ready_pct, independent of valid. A request
// taken at edge t is answered at edge t + 7, or t + 8 with probability late_pct (a fill write
// won the bank arbitration), in request order and at most one response per cycle, with the
// block of the padded reference picture of the request's list. Checked on every request:
// valid and data held until the transfer, and the request equals the next expected one: the
// NB block reads of each window in raster order of the blocks, windows in index order, MBs in
// coding order (doc/fme.rst, region loads).
class fv_rfn_ut_brd;
  virtual fv_rfn_if                vif;
  fv_rfn_ut_trk                    trk;
  int                              ready_pct;
  int                              late_pct;
  int                              requests;
  local int                        mb_i;  // MB of the next expected request
  local int                        win_i;
  local int                        blk_i;
  local logic       [FV_BRD_W-1:0] rsp_data                                 [$];
  local longint                    rsp_due                                  [$];
  local longint                    last_due;
  local bit                        was_valid;
  local bit                        was_ready;
  local logic       [FV_BRQ_W-1:0] was_data;

  function new(virtual fv_rfn_if vif, fv_rfn_ut_trk trk);
    this.vif  = vif;
    this.trk  = trk;
    ready_pct = 100;
    last_due  = -1;
  endfunction

  task init();
    vif.brd_ready  <= 1'b0;
    vif.brd_rvalid <= 1'b0;
    vif.brd_rdata  <= '0;
  endtask

  function bit idle();
    return rsp_due.size() == 0;
  endfunction

  // Reset under traffic: responses not yet delivered are dropped; requests continue with the
  // first window of MB `next`
  function void reset(int next);
    rsp_data.delete();
    rsp_due.delete();
    last_due  = -1;
    mb_i      = next;
    win_i     = 0;
    blk_i     = 0;
    was_valid = 1'b0;
  endfunction

  local function logic [FV_BRD_W-1:0] junk();
    logic [FV_BRD_W-1:0] r;
    for (int w = 0; w < FV_BRD_W / 32; w++) r[32*w+:32] = $urandom;
    return r;
  endfunction

  // Skips MBs without windows
  local function void next_mb();
    while (mb_i < trk.mbs.size() && trk.mbs[mb_i].nwin == 0) mb_i++;
  endfunction

  local function logic [FV_BRD_W-1:0] serve(logic [FV_BRQ_W-1:0] q);
    fv_rfn_ut_mb mb;
    int          list;
    int          px4;
    int          py4;
    list = int'(q[FV_BRQ_LIST_LSB+:FV_BRQ_LIST_W]);
    px4  = int'($signed(q[FV_BRQ_PX_LSB+:FV_BRQ_PX_W]));
    py4  = int'($signed(q[FV_BRQ_PY_LSB+:FV_BRQ_PY_W]));
    next_mb();
    if (mb_i >= trk.mbs.size()) begin
      fv_ut_report::error(
        $sformatf("block read (list %0d, partition %0d, %0d) with no MB to load", list, px4, py4));
      return junk();
    end
    mb = trk.mbs[mb_i];
    if (q != mb.request(win_i, blk_i)) begin
      fv_ut_report::error($sformatf(
                          {
                            "block read %0d of window %0d: list %0d partition (%0d, %0d), ",
                            "expected list %0d partition (%0d, %0d) (%s)"
                          },
                          blk_i,
                          win_i,
                          list,
                          px4,
                          py4,
                          mb.win_list[win_i],
                          mb.blk_px(
                            win_i, blk_i
                          ),
                          mb.blk_py(
                            win_i, blk_i
                          ),
                          mb.describe()
                          ));
    end
    blk_i++;
    if (blk_i == UT_NB) begin
      blk_i = 0;
      win_i++;
      if (win_i == mb.nwin) begin
        win_i = 0;
        mb_i++;
      end
    end
    if (list > 1 || (list == 1 && mb.ft != FT_B)) return junk();
    return mb.frame.block(list, px4, py4);
  endfunction

  task step();
    if (was_valid && !was_ready && (!vif.brd_valid || vif.brd_data != was_data)) begin
      fv_ut_report::error("block read request dropped or changed before its transfer");
    end
    was_valid = vif.brd_valid;
    was_ready = vif.brd_ready;
    was_data  = vif.brd_data;
    if (vif.brd_valid && vif.brd_ready) begin
      longint due;
      requests++;
      due = trk.cyc + longint'(UT_BRD_LAT) - 1;
      if ($urandom_range(1, 100) <= late_pct) due++;
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      rsp_data.push_back(serve(vif.brd_data));
      rsp_due.push_back(due);
    end
    if (rsp_due.size() != 0 && rsp_due[0] == trk.cyc) begin
      vif.brd_rvalid <= 1'b1;
      vif.brd_rdata  <= rsp_data.pop_front();
      void'(rsp_due.pop_front());
    end else begin
      vif.brd_rvalid <= 1'b0;
      vif.brd_rdata  <= junk();
    end
    vif.brd_ready <= $urandom_range(1, 100) <= ready_pct;
  endtask
endclass
