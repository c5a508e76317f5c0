// fv_vlc_mem: memory-port model of the coder's staging writes (client STGW, doc/interfaces.rst,
// memory-port client interface): random ready on requests and beats (none in fast mode), each
// beat written with its strobes into a byte memory, one write response per write, in order,
// after a random latency. It checks the request record (single-beat bursts, beat aligned,
// client STGW, channel and tag of a row in flight), that a beat follows its request with
// w_last set, and keeps the writes without response for the scoreboard.
class fv_vlc_mem;
  virtual fv_vlc_if       vif;
  fv_vlc_sb               sb;
  bit               [7:0] mem[longint];
  longint                 pend_addr    [$];  // written, response not yet given
  int                     writes;
  bit                     fast;
  local longint           req_q        [$];
  local longint           rsp_due      [$];
  local longint           cycle;

  function new(virtual fv_vlc_if vif);
    this.vif = vif;
  endfunction

  task run();
    logic   [FV_MRQ_W-1:0] r;
    longint                a;
    vif.aw_ready <= 1'b0;
    vif.w_ready  <= 1'b0;
    vif.b_valid  <= 1'b0;
    vif.b_resp   <= '0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        req_q.delete();
        rsp_due.delete();
        pend_addr.delete();
        vif.aw_ready <= 1'b0;
        vif.w_ready  <= 1'b0;
        vif.b_valid  <= 1'b0;
        continue;
      end
      if (vif.aw_valid === 1'b1 && vif.aw_ready === 1'b1) begin
        r = vif.aw_data;
        if ($isunknown(r)) fv_ut_report::error("vlc: STGW request with unknown bits");
        a = longint'(r[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
        if (a % longint'(FV_MEM_BEAT_B) != 0)
          fv_ut_report::error($sformatf("vlc: STGW address %h", a));
        if (r[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W] != 0) fv_ut_report::error("vlc: STGW burst > 1 beat");
        if (r[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] != FV_CLI_STGW) fv_ut_report::error("vlc: client");
        sb.write_req(a, int'(r[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]), int'(r[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]),
                     r[FV_MRQ_TAGV_LSB]);
        req_q.push_back(a);
      end
      if (vif.w_valid === 1'b1 && vif.w_ready === 1'b1) begin
        if (req_q.size() == 0) begin
          fv_ut_report::error("vlc: STGW beat without a request");
        end else begin
          a = req_q.pop_front();
          if (vif.w_last !== 1'b1) fv_ut_report::error("vlc: STGW beat without w_last");
          for (int b = 0; b < FV_MEM_STRB_W; b++) begin
            if (vif.w_strb[b] === 1'b1) mem[a+longint'(b)] = vif.w_data[8*b+:8];
          end
          writes++;
          rsp_due.push_back(cycle + (fast ? 64'd1 : longint'($urandom_range(1, 40))));
          pend_addr.push_back(a);
        end
      end
      // A write leaves pend_addr at the edge where the coder takes its response
      if (vif.b_valid === 1'b1) void'(pend_addr.pop_front());
      vif.b_valid <= 1'b0;
      if (rsp_due.size() > 0 && rsp_due[0] <= cycle) begin
        vif.b_valid <= 1'b1;
        void'(rsp_due.pop_front());
      end
      vif.aw_ready <= fast || 1'($urandom_range(0, 99) < 60);
      vif.w_ready  <= fast || 1'($urandom_range(0, 99) < 60);
    end
  endtask
endclass
