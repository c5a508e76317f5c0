// fv_tq_mb_sink: consumer side of a tq output handoff (tq to vlc, or tq to dbf): the two
// buffer halves, random header ready, ownership checks on every write (tq may write only a
// half it owns, and not the half whose header is on offer), a snapshot of the half at each
// header transfer for the scoreboard, and in-order releases after a random hold, sometimes
// keeping both halves. In fast mode (throughput measurement) the header is always ready and
// every half is released in the cycle after its transfer.
class fv_tq_mb_sink;

  virtual fv_tq_mb_if                vif;
  fv_tq_mb_sb                        sb;
  bit                                is_vlc;
  string                             name;
  int                                received;
  bit                                fast;
  local logic         [FV_BUF_W-1:0] ram      [2]                                       [64];
  local int                          owned_q  [$];  // halves owned, in order of receipt
  local int                          hold;
  local int                          rh;
  local int                          mode;
  local int                          cycle;

  function new(virtual fv_tq_mb_if vif, fv_tq_mb_sb sb, bit is_vlc);
    this.vif    = vif;
    this.sb     = sb;
    this.is_vlc = is_vlc;
    this.name   = is_vlc ? "tq_vlc" : "tq_dbf";
  endfunction

  local function bit owned(int h);
    foreach (owned_q[i]) if (owned_q[i] == h) return 1;
    return 0;
  endfunction

  task run();
    logic                we;
    logic                wh;
    int                  wa;
    logic [FV_BUF_W-1:0] wd;
    logic                hv;
    logic                hr;
    logic [FV_TVH_W-1:0] hd;
    if (is_vlc) begin
      vif.vlc_rel       <= 1'b0;
      vif.vlc_hdr_ready <= 1'b0;
    end else begin
      vif.dbf_rel       <= 1'b0;
      vif.dbf_hdr_ready <= 1'b0;
    end
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (cycle % 400 == 0) mode = $urandom_range(0, 2);
      if (is_vlc) begin
        we = vif.vlc_wr_en;
        wh = vif.vlc_wr_half;
        wa = int'(vif.vlc_wr_addr);
        wd = vif.vlc_wr_data;
        hv = vif.vlc_hdr_valid;
        hr = vif.vlc_hdr_ready;
        hd = vif.vlc_hdr_data;
      end else begin
        we = vif.dbf_wr_en;
        wh = vif.dbf_wr_half;
        wa = int'(vif.dbf_wr_addr);
        wd = vif.dbf_wr_data;
        hv = vif.dbf_hdr_valid;
        hr = vif.dbf_hdr_ready;
        hd = FV_TVH_W'(vif.dbf_hdr_data);
      end
      if (!vif.rst_n) begin
        if (hv !== 1'b0 || we !== 1'b0)
          fv_ut_report::error($sformatf("%s: active during reset", name));
        owned_q.delete();
        rh   = 0;
        hold = 0;
        if (is_vlc) begin
          vif.vlc_rel       <= 1'b0;
          vif.vlc_hdr_ready <= 1'b0;
        end else begin
          vif.dbf_rel       <= 1'b0;
          vif.dbf_hdr_ready <= 1'b0;
        end
        continue;
      end
      if ($isunknown(we) || $isunknown(hv))
        fv_ut_report::error($sformatf("%s: strobe unknown", name));
      if (we === 1'b1) begin
        if ($isunknown(wh) || $isunknown(wa)) begin
          fv_ut_report::error($sformatf("%s: write with unknown half or address", name));
        end else begin
          if (owned(int'(wh))) begin
            fv_ut_report::error($sformatf("%s: write to half %0d owned by the consumer", name, wh));
          end
          if (hv === 1'b1 && int'(wh) == rh) begin
            fv_ut_report::error($sformatf(
                                "%s: write to half %0d while its header is offered", name, wh));
          end
          if (wa >= (is_vlc ? FV_TVB_WORDS : FV_TDB_WORDS)) begin
            fv_ut_report::error($sformatf("%s: write to word %0d beyond the buffer map", name, wa));
          end else begin
            ram[wh][wa] = wd;
          end
        end
      end
      if (hv === 1'b1 && hr === 1'b1) begin
        received++;
        owned_q.push_back(rh);
        if (is_vlc) sb.check_vlc(hd, ram[rh]);
        else sb.check_dbf(FV_TDH_W'(hd), ram[rh]);
        rh = 1 - rh;
        if (owned_q.size() == 1) hold = $urandom_range(0, 1) != 0 ? $urandom_range(0, 200) : 0;
        if (fast) hold = 0;
      end
      // Release of the oldest owned half after its hold time
      if (is_vlc) vif.vlc_rel <= 1'b0;
      else vif.dbf_rel <= 1'b0;
      if (owned_q.size() > 0) begin
        if (hold > 0) begin
          hold--;
        end else if (fast || owned_q.size() == 2 || $urandom_range(0, 3) != 0) begin
          void'(owned_q.pop_front());
          if (is_vlc) vif.vlc_rel <= 1'b1;
          else vif.dbf_rel <= 1'b1;
          hold = $urandom_range(0, 1) != 0 ? $urandom_range(0, 150) : 0;
          if (fast) hold = 0;
        end
      end
      hr = fast ? 1'b1 :
        mode == 0 ? 1'b1 : mode == 1 ? 1'($urandom_range(0, 1)) : 1'($urandom_range(0, 9) == 0);
      if (is_vlc) vif.vlc_hdr_ready <= hr;
      else vif.dbf_hdr_ready <= hr;
    end
  endtask
endclass
