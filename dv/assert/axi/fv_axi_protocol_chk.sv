// fv_axi_protocol_chk: AXI4 protocol checker of a master port (the block's m_axi_* port), bound
// by dv/assert/top/fv_venc_bind.sv or instantiated by a harness. Concurrent assertions on the
// AXI clock, disabled in reset:
// - every valid stays high until its ready, with its payload stable (all five channels);
// - no X on the valids and readies, nor on a valid channel's control payload;
// - AxBURST INCR, AxSIZE the bus width, AxLOCK low, no burst across a 4 KB boundary, and with
//   ALIGNED set, beat-aligned addresses;
// - WLAST on the last beat of each write burst and only there (W beats may precede their AW:
//   the count is checked when the AW arrives);
// - at most MAX_RD_OUT reads (AR handshake to RLAST handshake) and MAX_WR_OUT writes (AW
//   handshake to B handshake) outstanding;
// - slave side: R only for an ID with a read outstanding, RLAST on the last beat of that ID's
//   oldest burst; B only for an ID with a write outstanding whose W beats are complete.
// Counter-based rules keep small tables per ID; they assume at most TrackDepth bursts of W data
// ahead of or behind their AW. Every failure goes to fv_chk_log under a rule name axi_*.
module fv_axi_protocol_chk
  import fv_chk_log_pkg::*;
#(
  parameter int DATA_W     = 128,
  parameter int ADDR_W     = 40,
  parameter int ID_W       = 4,
  parameter int MAX_RD_OUT = 32,
  parameter int MAX_WR_OUT = 16,
  parameter bit ALIGNED    = 1'b0
) (
  input logic                aclk,
  input logic                aresetn,
  // Write address channel
  input logic [    ID_W-1:0] awid,
  input logic [  ADDR_W-1:0] awaddr,
  input logic [         7:0] awlen,
  input logic [         2:0] awsize,
  input logic [         1:0] awburst,
  input logic                awlock,
  input logic [         3:0] awcache,
  input logic [         2:0] awprot,
  input logic [         3:0] awqos,
  input logic                awvalid,
  input logic                awready,
  // Write data channel
  input logic [  DATA_W-1:0] wdata,
  input logic [DATA_W/8-1:0] wstrb,
  input logic                wlast,
  input logic                wvalid,
  input logic                wready,
  // Write response channel
  input logic [    ID_W-1:0] bid,
  input logic [         1:0] bresp,
  input logic                bvalid,
  input logic                bready,
  // Read address channel
  input logic [    ID_W-1:0] arid,
  input logic [  ADDR_W-1:0] araddr,
  input logic [         7:0] arlen,
  input logic [         2:0] arsize,
  input logic [         1:0] arburst,
  input logic                arlock,
  input logic [         3:0] arcache,
  input logic [         2:0] arprot,
  input logic [         3:0] arqos,
  input logic                arvalid,
  input logic                arready,
  // Read data channel
  input logic [    ID_W-1:0] rid,
  input logic [  DATA_W-1:0] rdata,
  input logic [         1:0] rresp,
  input logic                rlast,
  input logic                rvalid,
  input logic                rready
);

  localparam int SizeLog2 = $clog2(DATA_W / 8);
  localparam int NumIds = 1 << ID_W;
  localparam int RdDepth = MAX_RD_OUT + 4;  // per-ID table depth (room past the limit)
  localparam int WrDepth = MAX_WR_OUT + 4;
  localparam int TrackDepth = 64;  // W bursts tracked ahead of or behind their AW
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam int PageBytes = 4096;

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  function automatic void fail(string rule, string msg);
    fv_chk_log::report(rule, $sformatf("%m: %s", msg));
  endfunction

  // Last byte offset of a burst inside its 4 KB page, from the aligned start.
  function automatic int unsigned last_offset(logic [ADDR_W-1:0] addr, logic [7:0] len,
                                              logic [2:0] size);
    int unsigned start = int'(addr[11:0]) & ~((32'd1 << size) - 1);
    return start + ((int'(len) + 1) << size) - 1;
  endfunction

  wire  aw_hs = awvalid && awready;
  wire  w_hs = wvalid && wready;
  wire  b_hs = bvalid && bready;
  wire  ar_hs = arvalid && arready;
  wire  r_hs = rvalid && rready;

  // Response without a matching request (computed with the per-ID tables below)
  logic r_stray_c;
  logic rlast_err_c;
  logic b_stray_c;

  // ---------------------------------------------------------------------------------------------
  // Handshakes: valid held until ready, payload stable meanwhile
  // ---------------------------------------------------------------------------------------------
  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid)
  else fail("axi_hold", "AWVALID dropped before AWREADY");
  a_w_hold :
  assert property (wvalid && !wready |=> wvalid)
  else fail("axi_hold", "WVALID dropped before WREADY");
  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid)
  else fail("axi_hold", "ARVALID dropped before ARREADY");
  a_r_hold :
  assert property (rvalid && !rready |=> rvalid)
  else fail("axi_hold", "RVALID dropped before RREADY (slave)");
  a_b_hold :
  assert property (bvalid && !bready |=> bvalid)
  else fail("axi_hold", "BVALID dropped before BREADY (slave)");

  a_aw_stable :
  assert property (awvalid && !awready |=> $stable(
    {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else fail("axi_stable", "AW payload changed while AWVALID waited for AWREADY");
  a_w_stable :
  assert property (wvalid && !wready |=> $stable({wdata, wstrb, wlast}))
  else fail("axi_stable", "W payload changed while WVALID waited for WREADY");
  a_ar_stable :
  assert property (arvalid && !arready |=> $stable(
    {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else fail("axi_stable", "AR payload changed while ARVALID waited for ARREADY");
  a_r_stable :
  assert property (rvalid && !rready |=> $stable({rid, rdata, rresp, rlast}))
  else fail("axi_stable", "R payload changed while RVALID waited for RREADY (slave)");
  a_b_stable :
  assert property (bvalid && !bready |=> $stable({bid, bresp}))
  else fail("axi_stable", "B payload changed while BVALID waited for BREADY (slave)");

  // ---------------------------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------------------------
  a_x_master :
  assert property (!$isunknown({awvalid, wvalid, bready, arvalid, rready}))
  else fail("axi_x", "X or Z on AWVALID, WVALID, BREADY, ARVALID or RREADY");
  a_x_slave :
  assert property (!$isunknown({awready, wready, bvalid, arready, rvalid}))
  else fail("axi_x", "X or Z on AWREADY, WREADY, BVALID, ARREADY or RVALID (slave)");
  a_x_aw :
  assert property (awvalid |-> !$isunknown({awid, awaddr, awlen, awsize, awburst, awlock}))
  else fail("axi_x", "X or Z on the AW payload");
  a_x_w :
  assert property (wvalid |-> !$isunknown({wstrb, wlast}))
  else fail("axi_x", "X or Z on WSTRB or WLAST");
  a_x_ar :
  assert property (arvalid |-> !$isunknown({arid, araddr, arlen, arsize, arburst, arlock}))
  else fail("axi_x", "X or Z on the AR payload");
  a_x_r :
  assert property (rvalid |-> !$isunknown({rid, rresp, rlast}))
  else fail("axi_x", "X or Z on RID, RRESP or RLAST (slave)");
  a_x_b :
  assert property (bvalid |-> !$isunknown({bid, bresp}))
  else fail("axi_x", "X or Z on BID or BRESP (slave)");

  // ---------------------------------------------------------------------------------------------
  // Burst attributes
  // ---------------------------------------------------------------------------------------------
  a_aw_burst :
  assert property (awvalid |-> awburst == BurstIncr)
  else fail("axi_burst", $sformatf("AWBURST %0d is not INCR", $sampled(awburst)));
  a_ar_burst :
  assert property (arvalid |-> arburst == BurstIncr)
  else fail("axi_burst", $sformatf("ARBURST %0d is not INCR", $sampled(arburst)));
  a_aw_size :
  assert property (awvalid |-> awsize == 3'(SizeLog2))
  else fail("axi_size", $sformatf("AWSIZE %0d is not the bus width", $sampled(awsize)));
  a_ar_size :
  assert property (arvalid |-> arsize == 3'(SizeLog2))
  else fail("axi_size", $sformatf("ARSIZE %0d is not the bus width", $sampled(arsize)));
  a_aw_lock :
  assert property (awvalid |-> !awlock)
  else fail("axi_lock", "AWLOCK set (no exclusive access)");
  a_ar_lock :
  assert property (arvalid |-> !arlock)
  else fail("axi_lock", "ARLOCK set (no exclusive access)");
  a_aw_4k :
  assert property (awvalid |-> last_offset(awaddr, awlen, awsize) < PageBytes)
  else
    fail(
      "axi_4k", $sformatf(
      "write burst at 0x%0h, AWLEN %0d crosses a 4 KB boundary", $sampled(awaddr), $sampled(awlen)
      ));
  a_ar_4k :
  assert property (arvalid |-> last_offset(araddr, arlen, arsize) < PageBytes)
  else
    fail("axi_4k", $sformatf(
         "read burst at 0x%0h, ARLEN %0d crosses a 4 KB boundary", $sampled(araddr), $sampled(arlen)
         ));

  generate
    if (ALIGNED) begin : g_aligned
      a_aw_align :
      assert property (awvalid |-> awaddr[SizeLog2-1:0] == '0)
      else fail("axi_align", $sformatf("AWADDR 0x%0h is not beat aligned", $sampled(awaddr)));
      a_ar_align :
      assert property (arvalid |-> araddr[SizeLog2-1:0] == '0)
      else fail("axi_align", $sformatf("ARADDR 0x%0h is not beat aligned", $sampled(araddr)));
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Outstanding bursts
  // ---------------------------------------------------------------------------------------------
  int unsigned rd_out_cnt;
  int unsigned wr_out_cnt;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      rd_out_cnt <= 0;
      wr_out_cnt <= 0;
    end else begin
      rd_out_cnt <= rd_out_cnt + int'(ar_hs) - int'(r_hs && rlast && !r_stray_c);
      wr_out_cnt <= wr_out_cnt + int'(aw_hs) - int'(b_hs && !b_stray_c);
    end
  end

  a_rd_outstanding :
  assert property (rd_out_cnt <= MAX_RD_OUT)
  else
    fail("axi_rd_outstanding", $sformatf("%0d reads outstanding, limit %0d", rd_out_cnt, MAX_RD_OUT
         ));
  a_wr_outstanding :
  assert property (wr_out_cnt <= MAX_WR_OUT)
  else
    fail("axi_wr_outstanding", $sformatf("%0d writes outstanding, limit %0d", wr_out_cnt, MAX_WR_OUT
         ));

  // ---------------------------------------------------------------------------------------------
  // Write data: WLAST against AWLEN. AW number n and W burst number n belong together; the
  // rings keep the AWLEN of AWs whose data is not complete and the beat counts of W bursts whose
  // AW has not arrived.
  // ---------------------------------------------------------------------------------------------
  int unsigned       aw_cnt;  // AW handshakes since reset
  int unsigned       w_cnt;  // W bursts completed (WLAST handshakes) since reset
  int unsigned       w_beat;  // beats of W burst number w_cnt so far
  logic        [7:0] aw_len_ring                                                 [TrackDepth];
  int unsigned       w_beats_ring                                                [TrackDepth];

  logic              w_len_known_c;
  logic        [7:0] w_len_c;
  logic              wlast_w_err_c;
  logic              wlast_aw_err_c;

  always_comb begin
    w_len_known_c = (aw_cnt > w_cnt) || (aw_hs && aw_cnt == w_cnt);
    w_len_c = (aw_cnt > w_cnt) ? aw_len_ring[w_cnt%TrackDepth] : awlen;
    // A W beat whose burst length is known: WLAST exactly on beat AWLEN.
    wlast_w_err_c = w_hs && w_len_known_c &&
        (wlast ? (w_beat != int'(w_len_c)) : (w_beat >= int'(w_len_c)));
    // An AW whose W burst is complete (its beat count must be AWLEN + 1), or in progress
    // without WLAST so far (its beats must not exceed AWLEN).
    wlast_aw_err_c = 1'b0;
    if (aw_hs && aw_cnt < w_cnt)
      wlast_aw_err_c = (w_beats_ring[aw_cnt%TrackDepth] != int'(awlen) + 1);
    else if (aw_hs && aw_cnt == w_cnt) wlast_aw_err_c = (w_beat > int'(awlen));
  end

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      aw_cnt <= 0;
      w_cnt  <= 0;
      w_beat <= 0;
    end else begin
      if (aw_hs) begin
        aw_len_ring[aw_cnt%TrackDepth] <= awlen;
        aw_cnt                         <= aw_cnt + 1;
      end
      if (w_hs && wlast) begin
        w_beats_ring[w_cnt%TrackDepth] <= w_beat + 1;
        w_cnt                          <= w_cnt + 1;
        w_beat                         <= 0;
      end else if (w_hs) begin
        w_beat <= w_beat + 1;
      end
    end
  end

  a_wlast :
  assert property (!wlast_w_err_c)
  else
    fail("axi_wlast", $sformatf(
         "WLAST %0d on beat %0d of a burst of AWLEN %0d",
         $sampled(
           wlast
         ),
         $sampled(
           w_beat
         ),
         $sampled(
           w_len_c
         )
         ));
  a_wlast_count :
  assert property (!wlast_aw_err_c)
  else
    fail("axi_wlast", $sformatf(
         "W beats before the AW (AWLEN %0d) do not match its length", $sampled(awlen)));

  // ---------------------------------------------------------------------------------------------
  // Responses (slave side): per-ID tables of outstanding bursts, oldest first
  // ---------------------------------------------------------------------------------------------
  logic [7:0] rd_len_tab[NumIds][RdDepth];  // ARLEN of the outstanding reads of an ID
  int unsigned rd_id_cnt[NumIds];
  int unsigned rd_id_rp[NumIds];
  int unsigned rd_id_wp[NumIds];
  int unsigned rd_beat[NumIds];  // beats of the oldest read of an ID so far
  int unsigned wr_idx_tab[NumIds][WrDepth];  // AW numbers of the outstanding writes
  int unsigned wr_id_cnt[NumIds];
  int unsigned wr_id_rp[NumIds];
  int unsigned wr_id_wp[NumIds];

  always_comb begin
    r_stray_c = r_hs && rd_id_cnt[rid] == 0;
    rlast_err_c = r_hs && rd_id_cnt[rid] != 0 &&
        (rlast != (rd_beat[rid] == int'(rd_len_tab[rid][rd_id_rp[rid]])));
    // A B needs a write of its ID outstanding whose W burst has completed.
    b_stray_c = b_hs && (wr_id_cnt[bid] == 0 || wr_idx_tab[bid][wr_id_rp[bid]] >= w_cnt);
  end

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      for (int i = 0; i < NumIds; i++) begin
        rd_id_cnt[i] <= 0;
        rd_id_rp[i]  <= 0;
        rd_id_wp[i]  <= 0;
        rd_beat[i]   <= 0;
        wr_id_cnt[i] <= 0;
        wr_id_rp[i]  <= 0;
        wr_id_wp[i]  <= 0;
      end
    end else begin
      // Reads: an AR and the last R of the same ID at one edge both count.
      if (ar_hs && rd_id_cnt[arid] < RdDepth) begin
        rd_len_tab[arid][rd_id_wp[arid]] <= arlen;
        rd_id_wp[arid]                   <= (rd_id_wp[arid] + 1) % RdDepth;
      end
      if (r_hs && !r_stray_c) begin
        if (rlast) begin
          rd_id_rp[rid] <= (rd_id_rp[rid] + 1) % RdDepth;
          rd_beat[rid]  <= 0;
        end else begin
          rd_beat[rid] <= rd_beat[rid] + 1;
        end
      end
      for (int i = 0; i < NumIds; i++) begin
        rd_id_cnt[i] <= rd_id_cnt[i] + int'(ar_hs && int'(arid) == i && rd_id_cnt[i] < RdDepth) -
            int'(r_hs && !r_stray_c && rlast && int'(rid) == i);
        wr_id_cnt[i] <= wr_id_cnt[i] + int'(aw_hs && int'(awid) == i && wr_id_cnt[i] < WrDepth) -
            int'(b_hs && !b_stray_c && int'(bid) == i);
      end
      // Writes
      if (aw_hs && wr_id_cnt[awid] < WrDepth) begin
        wr_idx_tab[awid][wr_id_wp[awid]] <= aw_cnt;
        wr_id_wp[awid]                   <= (wr_id_wp[awid] + 1) % WrDepth;
      end
      if (b_hs && !b_stray_c) wr_id_rp[bid] <= (wr_id_rp[bid] + 1) % WrDepth;
    end
  end

  a_r_stray :
  assert property (!r_stray_c)
  else
    fail("axi_r_stray", $sformatf("R beat for ID %0d, which has no read outstanding", $sampled(rid)
         ));
  a_rlast :
  assert property (!rlast_err_c)
  else
    fail("axi_rlast", $sformatf(
         "RLAST %0d on beat %0d of a read of ID %0d",
         $sampled(
           rlast
         ),
         $sampled(
           rd_beat[rid]
         ),
         $sampled(
           rid
         )
         ));
  a_b_stray :
  assert property (!b_stray_c)
  else
    fail("axi_b_stray", $sformatf("B for ID %0d without a completed write of that ID", $sampled(bid)
         ));

  wire chk_unused = &{1'b0, wdata, wstrb, bresp, rdata, rresp, awcache, awprot, awqos, arcache,
                      arprot, arqos, 1'b0};

endmodule
