// fv_vlc_mon: samples the coder's outputs at every rising edge: row records (random ready, none
// in fast mode; a held record must not change), coded-size events and overflow events (none
// expected: the slots are large enough); nothing may be offered during reset.
class fv_vlc_mon;
  virtual fv_vlc_if                 vif;
  fv_vlc_sb                         sb;
  bit                               fast;
  local bit                         stalled;
  local logic       [FV_ROWR_W-1:0] held;

  function new(virtual fv_vlc_if vif, fv_vlc_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    vif.row_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (vif.row_valid !== 1'b0 || vif.aw_valid !== 1'b0 || vif.sz_valid !== 1'b0) begin
          fv_ut_report::error("vlc: output active during reset");
        end
        stalled = 0;
        vif.row_ready <= 1'b0;
        continue;
      end
      if ($isunknown(vif.row_valid) || $isunknown(vif.sz_valid) || $isunknown(vif.ovf_valid)) begin
        fv_ut_report::error("vlc: output valid unknown");
      end
      if (stalled && (vif.row_valid !== 1'b1 || vif.row_data !== held)) begin
        fv_ut_report::error("vlc: row record withdrawn or changed before it was taken");
      end
      stalled = vif.row_valid === 1'b1 && vif.row_ready !== 1'b1;
      held    = vif.row_data;
      if (vif.row_valid === 1'b1 && vif.row_ready === 1'b1) sb.row_record(vif.row_data);
      if (vif.sz_valid === 1'b1) sb.size_event(vif.sz_data);
      if (vif.ovf_valid === 1'b1) fv_ut_report::error("vlc: staging overflow event");
      vif.row_ready <= fast || 1'($urandom_range(0, 99) < 50);
    end
  endtask
endclass
