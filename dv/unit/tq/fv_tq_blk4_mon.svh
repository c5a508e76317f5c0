// fv_tq_blk4_mon: samples fv_tq_blk4's input and outputs at every rising edge (values of the
// cycle before the edge) and hands them to the scoreboard with the cycle number. During reset
// it checks that no output is valid and drops the blocks in flight.
class fv_tq_blk4_mon #(
  int SB_W = 16
);
  virtual fv_tq_blk4_if #(SB_W) vif;
  fv_tq_blk4_sb                 sb;
  longint                       cycle;

  function new(virtual fv_tq_blk4_if #(SB_W) vif, fv_tq_blk4_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        if (vif.lvl_valid !== 1'b0 || vif.rec_valid !== 1'b0) begin
          fv_ut_report::error("blk4: output valid during reset");
        end
        sb.flush();
      end else begin
        if ($isunknown(vif.lvl_valid) || $isunknown(vif.rec_valid)) begin
          fv_ut_report::error("blk4: output valid unknown after reset");
        end
        if (vif.in_valid) sb.input_seen(int'(vif.in_sb), cycle);
        if (vif.lvl_valid === 1'b1) sb.check_lvl(int'(vif.lvl_sb), vif.lvl_data, cycle);
        if (vif.rec_valid === 1'b1) sb.check_rec(int'(vif.rec_sb), vif.rec_data, cycle);
      end
    end
  endtask
endclass
