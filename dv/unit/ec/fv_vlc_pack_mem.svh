// fv_vlc_pack_mem: memory-port model of the packer's write client (FV_CLI_STGW): random ready
// on requests and beats, each beat written with its strobes into a byte memory, and one
// write response per write in order after a random latency. It checks that a beat follows its
// request, that no request is unknown, and that every write falls inside a slot of a row in
// flight; the scoreboard reads the memory and the outstanding counts per row. Ring side
// (run_ring): the BSW client of fv_nal_ring (random ready, bursts checked to stay in one
// 256-byte block of the channel's ring and to write no byte of its unread part, one response
// per burst after a random latency), the slice-done records (random ready, sampled before the
// responses of the same edge), and software's reader per channel: after a random delay
// (sometimes long enough for the ring to fill, so that bursts wait) it reads the published
// bytes from RD_PTR to WR_PTR across the ring end, compares them with the model's bytes and
// advances RD_PTR; it counts wraps, emulation-prevention bytes and those whose zero bytes lie
// on the other side of the ring end.
class fv_vlc_pack_mem;
  virtual fv_vlc_pack_if vif;
  fv_vlc_pack_sb sb;
  bit [7:0] mem[longint];
  int writes;
  local longint req_q[$];
  local longint rsp_due[$];
  local longint rsp_addr[$];
  local longint cycle;
  // Ring side
  bit [7:0] ring[3][int];
  int rd[3];  // RD_PTR
  int pub[3];  // published WR_PTR
  int zc[3];  // zero bytes before the next byte read
  int wraps;
  int ep_bytes;
  int ep_wrap;
  int bursts;
  local int rdelay[3];
  local int bs_len[$];
  local int bs_ch[$];
  local longint bs_addr[$];
  local int bs_beat;
  local longint bs_due[$];
  local int bs_slice[$];  // slice of each burst (slice starts counted)
  local int rsp_slice[$];  // slice of each burst waiting for its response
  local int pend_sl[int];  // bursts without response, by slice
  local int st_n;  // slice starts taken by the ring
  local int sdn_n;  // slice-done records taken
  local longint rcycle;

  function new(virtual fv_vlc_pack_if vif, fv_vlc_pack_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  local function void ring_flush();
    for (int c = 0; c < 3; c++) begin
      ring[c].delete();
      rd[c]     = 0;
      pub[c]    = 0;
      zc[c]     = 0;
      rdelay[c] = 0;
    end
    bs_len.delete();
    bs_ch.delete();
    bs_addr.delete();
    bs_due.delete();
    bs_beat = 0;
    bs_slice.delete();
    rsp_slice.delete();
    pend_sl.delete();
    st_n  = 0;
    sdn_n = 0;
  endfunction

  // Offset o of channel c lies in the unread part RD_PTR .. WR_PTR - 1
  local function bit unread(int c, int o);
    return rd[c] <= pub[c] ? (o >= rd[c] && o < pub[c]) : (o >= rd[c] || o < pub[c]);
  endfunction

  local function void ring_req();
    longint a = longint'(vif.bs_aw_addr);
    int     c = int'(vif.bs_aw_ch);
    int     n = 16 * (int'(vif.bs_aw_len) + 1);
    if (c >= 3) begin
      fv_ut_report::error($sformatf("ring: burst of channel %0d", c));
      c = 0;
    end
    if (a % 16 != 0 || a < sb.ring_base[c] ||
        a + longint'(n) > sb.ring_base[c] + longint'(sb.ring_size[c]) ||
        (a % 256) + longint'(n) > 256) begin
      fv_ut_report::error($sformatf(
                          "ring: burst %h + %0d outside one 256-byte block of the ring", a, n));
    end
    bs_addr.push_back(a);
    bs_len.push_back(int'(vif.bs_aw_len));
    bs_ch.push_back(c);
    bs_slice.push_back(st_n - 1);
    if (pend_sl.exists(st_n - 1)) pend_sl[st_n-1]++;
    else pend_sl[st_n-1] = 1;
    bursts++;
  endfunction

  local function void ring_beat();
    int c;
    int o;
    if (bs_addr.size() == 0) begin
      fv_ut_report::error("ring: beat without a request");
      return;
    end
    c = bs_ch[0];
    for (int b = 0; b < 16; b++) begin
      if (vif.bs_w_strb[b] !== 1'b1) continue;
      o = int'(bs_addr[0] - sb.ring_base[c]) + 16 * bs_beat + b;
      if (unread(c, o))
        fv_ut_report::error($sformatf("ring: channel %0d byte %0d overwritten unread", c, o));
      ring[c][o] = vif.bs_w_data[8*b+:8];
    end
    if (vif.bs_w_last !== (bs_beat == bs_len[0])) fv_ut_report::error("ring: w_last misplaced");
    if (bs_beat == bs_len[0]) begin
      void'(bs_addr.pop_front());
      void'(bs_len.pop_front());
      void'(bs_ch.pop_front());
      bs_beat = 0;
      rsp_slice.push_back(bs_slice.pop_front());
      bs_due.push_back(rcycle + longint'($urandom_range(1, 30)));
    end else begin
      bs_beat++;
    end
  endfunction

  // Software: read channel c's published bytes and compare them with the model's
  local function void read_ring(int c);
    bit [7:0] b;
    while (rd[c] != pub[c]) begin
      b = ring[c].exists(rd[c]) ? ring[c][rd[c]] : 8'hxx;
      if (sb.exp_q[c].size() == 0) begin
        fv_ut_report::error($sformatf(
                            "ring: channel %0d byte %0d beyond the model's stream", c, rd[c]));
        rd[c] = pub[c];
        break;
      end
      if (b !== sb.exp_q[c][0]) begin
        fv_ut_report::error(
          $sformatf("ring: channel %0d offset %0d = %h, model %h", c, rd[c], b, sb.exp_q[c][0]));
      end
      if (zc[c] >= 2 && sb.exp_q[c][0] == 8'h03) begin
        ep_bytes++;
        if (rd[c] < 2) ep_wrap++;
      end
      zc[c] = sb.exp_q[c][0] == 8'h00 ? zc[c] + 1 : 0;
      void'(sb.exp_q[c].pop_front());
      rd[c] = rd[c] + 1 == sb.ring_size[c] ? 0 : rd[c] + 1;
      if (rd[c] == 0) wraps++;
    end
  endfunction

  task run_ring();
    ring_flush();
    vif.bs_aw_ready  <= 1'b0;
    vif.bs_w_ready   <= 1'b0;
    vif.bs_b_valid   <= 1'b0;
    vif.sdn_ready    <= 1'b0;
    vif.ring_rd_ptr  <= '0;
    vif.ring_size_wr <= '0;
    forever begin
      @(posedge vif.clk);
      rcycle++;
      if (!vif.rst_n) begin
        ring_flush();
        vif.bs_aw_ready <= 1'b0;
        vif.bs_w_ready  <= 1'b0;
        vif.bs_b_valid  <= 1'b0;
        vif.sdn_ready   <= 1'b0;
        vif.ring_rd_ptr <= '0;
        if (vif.bs_aw_valid !== 1'b0 || vif.sdn_valid !== 1'b0) begin
          fv_ut_report::error("ring: request or slice done during reset");
        end
        continue;
      end
      if ($isunknown(vif.bs_aw_valid) || $isunknown(vif.bs_w_valid) || $isunknown(vif.sdn_valid))
        fv_ut_report::error("ring: output valid unknown");
      // Slice done first: responses taken at this edge do not count for it
      if (vif.sdn_valid === 1'b1 && vif.sdn_ready === 1'b1) begin
        int c = int'(vif.sdn_ch);
        // Bursts of this slice (the sdn_n-th) still without response
        sb.slice_done(c, int'(vif.sdn_ftag), int'(vif.sdn_wptr), pend_sl.exists(sdn_n
                      ) ? pend_sl[sdn_n] : 0);
        sdn_n++;
        if (c < 3) pub[c] = int'(vif.sdn_wptr);
      end
      if (vif.bs_b_valid === 1'b1) begin
        if (rsp_slice.size() == 0) fv_ut_report::error("ring: response without a burst");
        else pend_sl[rsp_slice.pop_front()]--;
      end
      if (vif.st_valid === 1'b1 && vif.st_ready === 1'b1) st_n++;
      if (vif.bs_aw_valid === 1'b1 && vif.bs_aw_ready === 1'b1) ring_req();
      if (vif.bs_w_valid === 1'b1 && vif.bs_w_ready === 1'b1) ring_beat();
      vif.bs_b_valid <= 1'b0;
      if (bs_due.size() > 0 && bs_due[0] <= rcycle) begin
        void'(bs_due.pop_front());
        vif.bs_b_valid <= 1'b1;
      end
      for (int c = 0; c < 3; c++) begin
        if (rd[c] == pub[c]) continue;
        if (rdelay[c] == 0) begin
          int d = $urandom_range(0, 99);
          // Mostly prompt; sometimes slow, and now and then long enough for the ring to fill
          rdelay[c] = d < 80 ? $urandom_range(1, 40) :
            d < 95 ? $urandom_range(500, 3000) : $urandom_range(10000, 30000);
        end else if (--rdelay[c] == 0) begin
          read_ring(c);
          vif.ring_rd_ptr[28*c+:28] <= 28'(rd[c]);
        end
      end
      vif.bs_aw_ready <= 1'($urandom_range(0, 99) < 70);
      vif.bs_w_ready  <= 1'($urandom_range(0, 99) < 70);
      vif.sdn_ready   <= 1'($urandom_range(0, 99) < 60);
    end
  endtask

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
