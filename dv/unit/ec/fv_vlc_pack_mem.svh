// fv_vlc_pack_mem: memory-port model of the packer's write client (FV_CLI_STGW): random ready
// on requests and beats, each beat written with its strobes into a byte memory, and one
// write response per write in order after a random latency. It checks that a beat follows its
// request, that no request is unknown, and that every write falls inside a slot of a row in
// flight; the scoreboard reads the memory and the outstanding counts per row.
class fv_vlc_pack_mem;
  virtual fv_vlc_pack_if       vif;
  fv_vlc_pack_sb               sb;
  bit                    [7:0] mem[longint];
  int                          writes;
  local longint                req_q        [$];
  local longint                rsp_due      [$];
  local longint                rsp_addr     [$];
  local longint                cycle;

  function new(virtual fv_vlc_pack_if vif, fv_vlc_pack_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    vif.mw_req_ready <= 1'b0;
    vif.mw_dat_ready <= 1'b0;
    vif.mw_rsp_valid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        req_q.delete();
        rsp_due.delete();
        rsp_addr.delete();
        vif.mw_req_ready <= 1'b0;
        vif.mw_dat_ready <= 1'b0;
        vif.mw_rsp_valid <= 1'b0;
        continue;
      end
      if (vif.mw_req_valid === 1'b1 && vif.mw_req_ready === 1'b1) begin
        if ($isunknown(vif.mw_req_addr)) fv_ut_report::error("pack: write request address unknown");
        req_q.push_back(longint'(vif.mw_req_addr));
        sb.write_issued(longint'(vif.mw_req_addr));
      end
      if (vif.mw_dat_valid === 1'b1 && vif.mw_dat_ready === 1'b1) begin
        longint a;
        if (req_q.size() == 0) begin
          fv_ut_report::error("pack: write beat without a request");
        end else begin
          a = req_q.pop_front();
          if (a % 16 != 0)
            fv_ut_report::error($sformatf("pack: write address %h not beat-aligned", a));
          for (int b = 0; b < 16; b++) begin
            if (vif.mw_dat_strb[b] === 1'b1) begin
              sb.byte_written(a + longint'(b));
              mem[a+longint'(b)] = vif.mw_dat_data[8*b+:8];
            end
          end
          writes++;
          rsp_due.push_back(cycle + longint'($urandom_range(1, 40)));
          rsp_addr.push_back(a);
        end
      end
      vif.mw_rsp_valid <= 1'b0;
      if (rsp_due.size() > 0 && rsp_due[0] <= cycle) begin
        vif.mw_rsp_valid <= 1'b1;
        void'(rsp_due.pop_front());
        sb.write_done(rsp_addr.pop_front());
      end
      vif.mw_req_ready <= 1'($urandom_range(0, 99) < 60);
      vif.mw_dat_ready <= 1'($urandom_range(0, 99) < 60);
    end
  endtask
endclass
