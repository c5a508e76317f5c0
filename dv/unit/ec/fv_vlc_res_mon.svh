// fv_vlc_res_mon: samples the residual coder's pair output at every rising edge (values of
// the cycle before the edge): hands each transfer to the scoreboard, checks that an offered
// pair stays offered and unchanged until taken, and that no pair is offered during reset.
class fv_vlc_res_mon #(
  int TAG_W = 4
);
  virtual fv_vlc_res_if #(TAG_W)              vif;
  fv_vlc_res_sb                               sb;
  local bit                                   stalled;
  local logic                    [37+TAG_W:0] held;

  function new(virtual fv_vlc_res_if #(TAG_W) vif, fv_vlc_res_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    logic [37+TAG_W:0] now;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (vif.out_valid !== 1'b0) fv_ut_report::error("res: pair offered during reset");
        stalled = 0;
        sb.flush();
      end else begin
        now = {vif.out_code, vif.out_len, vif.out_tag};
        if ($isunknown(vif.out_valid) || $isunknown(vif.in_ready)) begin
          fv_ut_report::error("res: valid or ready unknown after reset");
        end
        if (stalled && (vif.out_valid !== 1'b1 || now !== held)) begin
          fv_ut_report::error("res: offered pair withdrawn or changed before it was taken");
        end
        stalled = vif.out_valid === 1'b1 && vif.out_ready !== 1'b1;
        held    = now;
        if (vif.out_valid === 1'b1 && vif.out_ready === 1'b1) begin
          if ($isunknown(now)) fv_ut_report::error("res: pair with unknown bits");
          sb.pair(vif.out_code, int'(vif.out_len), int'(vif.out_tag));
        end
      end
    end
  endtask
endclass
