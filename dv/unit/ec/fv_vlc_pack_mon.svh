// fv_vlc_pack_mon: samples the packer's outputs at every rising edge: row records (with
// random ready, held records must not change), MB size and overflow events, and the ring's
// stall events (only for the channel of the slice being written); nothing may be offered
// during reset.
class fv_vlc_pack_mon;
  virtual fv_vlc_pack_if        vif;
  fv_vlc_pack_sb                sb;
  local bit                     stalled;
  local logic            [22:0] held;

  function new(virtual fv_vlc_pack_if vif, fv_vlc_pack_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    vif.rd_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (vif.rd_valid !== 1'b0 || vif.mw_req_valid !== 1'b0 || vif.sz_valid !== 1'b0) begin
          fv_ut_report::error("pack: output active during reset");
        end
        stalled = 0;
        vif.rd_ready <= 1'b0;
        continue;
      end
      if (stalled && (vif.rd_valid !== 1'b1 || vif.rd_nbits !== held)) begin
        fv_ut_report::error("pack: row record withdrawn or changed before it was taken");
      end
      stalled = vif.rd_valid === 1'b1 && vif.rd_ready !== 1'b1;
      held    = vif.rd_nbits;
      if (vif.rd_valid === 1'b1 && vif.rd_ready === 1'b1) sb.check_rd(vif);
      if (vif.sz_valid === 1'b1) sb.mb_size(int'(vif.sz_bits), int'(vif.sz_arg));
      if (vif.ovf_valid === 1'b1) sb.ovf_events++;
      if (vif.stall_valid === 1'b1) begin
        sb.stalls++;
        if (sb.sdn_ch_q.size() == 0 || int'(vif.stall_ch) != sb.sdn_ch_q[0]) begin
          fv_ut_report::error($sformatf(
                              "ring: stall event of channel %0d, not the slice's", vif.stall_ch));
        end
      end
      vif.rd_ready <= 1'($urandom_range(0, 99) < 50);
    end
  endtask
endclass
