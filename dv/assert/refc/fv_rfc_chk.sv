// fv_rfc_chk: bound checker of fv_rfc (doc/refc.rst, Checker): the streams sch_rfc_mbc,
// sch_rfc_grp, ime_rfc_lease, ime_rfc_srd, the three block-read ports and fill_mem_ar/mem_fill_r
// (doc/interfaces.rst, Conventions); the subsampled response one cycle after each request;
// block responses only for requests taken; fill reads of one 256-byte tile with r_last on the
// final beat; leases granted to the oldest pending MB command and released in coding order; the
// fill rule (admitted positions never beyond the ring); the tile-write hold rule between the
// fill writer and the two stores; one-hot bank arbitration; every block read inside the live
// columns L .. H and the list's belt rows, per port, and every subsampled element row inside
// the list's belt rows (doc/interfaces.rst, Belt read ports), which keep the bank addresses
// inside the banks.
module fv_rfc_chk #(
  parameter int             MBH_W    = 8,
  parameter int             GRP_W    = 8,
  parameter int             LSQ_W    = 8,
  parameter int             LSR_W    = 8,
  parameter int             SRQ_W    = 8,
  parameter int             BRQ_W    = 8,
  parameter int             MRQ_W    = 8,
  parameter int             DATA_W   = 128,
  parameter int             TAG_W    = 2,
  parameter int             POS_W    = 16,
  parameter int             ADDR_LSB = 0,    // FV_MRQ_ADDR_LSB
  parameter int             LEN_LSB  = 40,   // FV_MRQ_LEN_LSB
  parameter int             LEN_W    = 5,    // FV_MRQ_LEN_W
  parameter int             CLI_LSB  = 48,   // FV_MRQ_CLI_LSB
  parameter int             CLI_W    = 4,    // FV_MRQ_CLI_W
  parameter int             TAGV_LSB = 47,   // FV_MRQ_TAGV_LSB
  parameter bit [CLI_W-1:0] CLI_FILL = 2,    // FV_CLI_FILL
  parameter int             BEATS    = 16,   // FV_TILE_Y_BEATS
  parameter int             P_NTC    = 32,   // FV_BELT_P_TC
  parameter int             B_NTC    = 25,   // FV_BELT_B_TC
  parameter int             SW       = 5,    // FV_BELT_SLOT_W
  parameter int             TRW      = 4,    // belt tile-row width
  parameter int             ZW       = 5,    // FV_SUB_POS_W
  parameter int             LDW      = 5,    // held-lease count width
  parameter int             LDEPTH   = 16,   // FV_LEASE_DEPTH
  parameter int             CW       = 10,   // FV_SPX_W: signed tile column
  parameter int             YW       = 9,    // FV_BTOP_W: signed belt top, tile rows
  parameter int             P_TR     = 16,   // FV_BELT_P_TR
  parameter int             B_TR     = 10,   // FV_BELT_B_TR
  parameter int             D        = 4,    // FV_BELT_BANK_DIM: partitions per block side
  parameter int             PX_LSB   = 1,    // FV_BRQ_PX_LSB
  parameter int             PX_W     = 12,   // FV_BRQ_PX_W
  parameter int             PY_LSB   = 13,   // FV_BRQ_PY_LSB
  parameter int             PY_W     = 11,   // FV_BRQ_PY_W
  parameter int             SPY_LSB  = 11,   // FV_SRQ_SPY_LSB
  parameter int             SPY_W    = 10,   // FV_SRQ_SPY_W
  parameter int             NSRD     = 16    // FV_SRD_PARTS
) (
  input logic                   clk,
  input logic                   rst_n,
  // MB commands and group-start events
  input logic                   sch_rfc_mbc_valid,
  input logic                   sch_rfc_mbc_ready,
  input logic [      MBH_W-1:0] sch_rfc_mbc_data,
  input logic                   sch_rfc_grp_valid,
  input logic                   sch_rfc_grp_ready,
  input logic [      GRP_W-1:0] sch_rfc_grp_data,
  // Leases
  input logic                   ime_rfc_lease_valid,
  input logic                   ime_rfc_lease_ready,
  input logic [      LSQ_W-1:0] ime_rfc_lease_data,
  input logic                   mc_rfc_rel_valid,
  input logic [      LSR_W-1:0] mc_rfc_rel_data,
  // Subsampled reads
  input logic                   ime_rfc_srd_valid,
  input logic                   ime_rfc_srd_ready,
  input logic [      SRQ_W-1:0] ime_rfc_srd_data,
  input logic                   ime_rfc_srd_rvalid,
  // Block reads (rfn, md, mc)
  input logic [            2:0] brd_valid,
  input logic [            2:0] brd_ready,
  input logic [      BRQ_W-1:0] rfn_brd_data,
  input logic [      BRQ_W-1:0] md_brd_data,
  input logic [      BRQ_W-1:0] mc_brd_data,
  input logic [            2:0] brd_rvalid,
  // Memory-port client FILL
  input logic                   fill_mem_ar_valid,
  input logic                   fill_mem_ar_ready,
  input logic [      MRQ_W-1:0] fill_mem_ar_data,
  input logic                   mem_fill_r_valid,
  input logic                   mem_fill_r_ready,
  input logic [     DATA_W-1:0] mem_fill_r_data,
  input logic                   mem_fill_r_last,
  input logic                   rfc_sch_fill_valid,
  // Internal state
  input logic                   pq_valid,             // pending queue head valid
  input logic [TAG_W+POS_W-1:0] pq_data,              // pending queue head: TAG, POS
  input logic                   hq_valid,             // held queue head valid
  input logic [TAG_W+POS_W-1:0] hq_data,              // held queue head (oldest lease): TAG, POS
  input logic [        LDW-1:0] hq_level,             // leases held
  input logic [           SW:0] fch_live,             // ring positions admitted and not freed
  input logic                   fch_kb,               // segment of the requester is a B frame
  input logic                   fch_busy,             // requester walks the columns of a segment
  input logic [            3:0] arb_gnt,              // bank arbitration grant
  input logic                   fil_tw_valid,         // tile offered to the stores
  input logic                   fil_tw_list,
  input logic [         SW-1:0] fil_tw_slot,
  input logic [         ZW-1:0] fil_tw_z,
  input logic [        TRW-1:0] fil_tw_tr,
  input logic [         2047:0] fil_tw_tile,
  input logic                   bnk_tw_done,
  input logic                   sub_tw_done,
  // Read context
  input logic [         CW-1:0] lse_lcol,             // left-bound tile column L
  input logic [         CW-1:0] lse_rcol,             // rightmost lease column H granted
  input logic [       2*YW-1:0] lse_btop,             // belt tops of the lease segment
  input logic                   lse_kind_b            // lease segment is a B frame
);

  wire        ls_fire = ime_rfc_lease_valid && ime_rfc_lease_ready;
  wire        srd_fire = ime_rfc_srd_valid && ime_rfc_srd_ready;
  wire  [2:0] brd_fire = brd_valid & brd_ready;
  wire        ar_fire = fill_mem_ar_valid && fill_mem_ar_ready;
  wire        r_fire = mem_fill_r_valid && mem_fill_r_ready;

  // Block responses outstanding per port, fill reads outstanding, beat of the current burst
  logic [4:0] brd_out_q                                               [3];
  logic [6:0] rd_out_q;
  logic [5:0] beat_q;
  logic       bdone_q;  // bank store done for the tile on offer
  logic       sdone_q;  // subsampled store done for the tile on offer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 3; p++) brd_out_q[p] <= '0;
      rd_out_q <= '0;
      beat_q   <= '0;
      bdone_q  <= 1'b0;
      sdone_q  <= 1'b0;
    end else begin
      for (int p = 0; p < 3; p++) begin
        brd_out_q[p] <= brd_out_q[p] + {4'd0, brd_fire[p]} - {4'd0, brd_rvalid[p]};
      end
      rd_out_q <= rd_out_q + {6'd0, ar_fire} - {6'd0, r_fire && mem_fill_r_last};
      if (r_fire) beat_q <= mem_fill_r_last ? '0 : beat_q + 1'b1;
      if (!fil_tw_valid) begin
        bdone_q <= 1'b0;
        sdone_q <= 1'b0;
      end else begin
        if (bnk_tw_done) bdone_q <= 1'b1;
        if (sub_tw_done) sdone_q <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      sch_rfc_mbc_valid,
      sch_rfc_mbc_ready,
      sch_rfc_grp_valid,
      sch_rfc_grp_ready,
      ime_rfc_lease_valid,
      ime_rfc_lease_ready,
      mc_rfc_rel_valid,
      ime_rfc_srd_valid,
      ime_rfc_srd_ready,
      ime_rfc_srd_rvalid,
      brd_valid,
      brd_ready,
      brd_rvalid,
      fill_mem_ar_valid,
      fill_mem_ar_ready,
      mem_fill_r_valid,
      mem_fill_r_ready,
      rfc_sch_fill_valid,
      pq_valid,
      hq_valid,
      hq_level,
      fch_live,
      arb_gnt,
      fil_tw_valid,
      bnk_tw_done,
      sub_tw_done
    }
  ));

  // Streams: valid and data held until the transfer (a violation by a neighbor unit is
  // reported here as well)
  a_mbc_hold :
  assert property (sch_rfc_mbc_valid && !sch_rfc_mbc_ready |=> sch_rfc_mbc_valid && $stable(
    sch_rfc_mbc_data
  ));
  a_grp_hold :
  assert property (sch_rfc_grp_valid && !sch_rfc_grp_ready |=> sch_rfc_grp_valid && $stable(
    sch_rfc_grp_data
  ));
  a_lease_hold :
  assert property (ime_rfc_lease_valid && !ime_rfc_lease_ready |=> ime_rfc_lease_valid && $stable(
    ime_rfc_lease_data
  ));
  a_srd_hold :
  assert property (ime_rfc_srd_valid && !ime_rfc_srd_ready |=> ime_rfc_srd_valid && $stable(
    ime_rfc_srd_data
  ));
  a_rfn_hold :
  assert property (brd_valid[0] && !brd_ready[0] |=> brd_valid[0] && $stable(rfn_brd_data));
  a_md_hold :
  assert property (brd_valid[1] && !brd_ready[1] |=> brd_valid[1] && $stable(md_brd_data));
  a_mc_hold :
  assert property (brd_valid[2] && !brd_ready[2] |=> brd_valid[2] && $stable(mc_brd_data));
  a_ar_hold :
  assert property (fill_mem_ar_valid && !fill_mem_ar_ready |=> fill_mem_ar_valid && $stable(
    fill_mem_ar_data
  ));
  a_r_hold :
  assert property (mem_fill_r_valid && !mem_fill_r_ready |=> mem_fill_r_valid && $stable(
    mem_fill_r_data
  ) && $stable(
    mem_fill_r_last
  ));

  // Subsampled reads: always ready, a response exactly one cycle after each request
  a_srd_ready :
  assert property (ime_rfc_srd_ready);
  a_srd_rsp_after_req :
  assert property (ime_rfc_srd_rvalid |-> $past(srd_fire));
  a_srd_req_gets_rsp :
  assert property (srd_fire |=> ime_rfc_srd_rvalid);

  // Block reads: a response only for a request taken, and at most one port per cycle
  a_brd_rsp_rfn :
  assert property (brd_rvalid[0] |-> (brd_out_q[0] != 5'd0));
  a_brd_rsp_md :
  assert property (brd_rvalid[1] |-> (brd_out_q[1] != 5'd0));
  a_brd_rsp_mc :
  assert property (brd_rvalid[2] |-> (brd_out_q[2] != 5'd0));
  a_brd_rsp_onehot :
  assert property ($onehot0(brd_rvalid));
  a_bank_gnt_onehot :
  assert property ($onehot0(arb_gnt));

  // Fill reads: one 256-byte tile, the FILL client, tagged; r_last on the final beat only;
  // data only for a read issued; one traffic event per read issued
  a_ar_shape :
  assert property (fill_mem_ar_valid |->
                   (fill_mem_ar_data[ADDR_LSB+:8] == 8'd0) &&
                   (fill_mem_ar_data[LEN_LSB+:LEN_W] == LEN_W'(BEATS - 1)) &&
                   (fill_mem_ar_data[CLI_LSB+:CLI_W] == CLI_FILL) &&
                   fill_mem_ar_data[TAGV_LSB]);
  a_r_last :
  assert property (r_fire |-> (mem_fill_r_last == (beat_q == 6'(BEATS - 1))));
  a_r_after_ar :
  assert property (mem_fill_r_valid |-> (rd_out_q != 7'd0));
  a_fill_event :
  assert property (rfc_sch_fill_valid == ar_fire);

  // Leases: granted to the oldest MB command without a lease (TAG, POS), fewer than LDEPTH
  // held; released in coding order, only while one is held
  a_lease_head :
  assert property (ls_fire |-> pq_valid && (ime_rfc_lease_data[0+:TAG_W+POS_W] == pq_data));
  a_lease_depth :
  assert property (ime_rfc_lease_ready |-> (hq_level < LDW'(LDEPTH)));
  a_release_held :
  assert property (mc_rfc_rel_valid |-> hq_valid);
  a_release_order :
  assert property (mc_rfc_rel_valid |-> (mc_rfc_rel_data[0+:TAG_W+POS_W] == hq_data));
  a_held_range :
  assert property (hq_level <= LDW'(LDEPTH));

  // Fill rule: positions admitted and not freed never exceed the ring of the segment's kind
  a_fill_rule :
  assert property (fch_busy |-> (fch_live <= (fch_kb ? (SW + 1)'(B_NTC) : (SW + 1)'(P_NTC))));
  a_fill_rule_any :
  assert property (fch_live <= (SW + 1)'(P_NTC > B_NTC ? P_NTC : B_NTC));

  // Tile write: the tile and its place stay unchanged until both stores are done; each store
  // reports done once per tile, only while the tile is on offer
  a_tw_hold :
  assert property (fil_tw_valid && !((bdone_q || bnk_tw_done) && (sdone_q || sub_tw_done)) |=>
                   fil_tw_valid && $stable(
    fil_tw_tile
  ) && $stable(
    fil_tw_slot
  ) && $stable(
    fil_tw_z
  ) && $stable(
    fil_tw_tr
  ) && $stable(
    fil_tw_list
  ));
  a_tw_bdone :
  assert property (bnk_tw_done |-> fil_tw_valid && !bdone_q);
  a_tw_sdone :
  assert property (sub_tw_done |-> fil_tw_valid && !sdone_q);

  // Block and subsampled reads inside the belt (doc/interfaces.rst: every read lies inside the
  // requesting MB's lease and the belt's rows). The unit knows the union of the held leases,
  // the live columns L .. H, and the belt tops of the lease segment; a read outside them would
  // address a column or tile row the bank mapping does not hold (an address out of range or a
  // slot of another column). The context at the request's transfer is the one its pipeline
  // uses: the requesting MB holds its lease until its reads have returned.
  function automatic bit blk_ok(logic [BRQ_W-1:0] q);
    int l = int'(q[0]);
    int px = int'($signed(q[PX_LSB+:PX_W]));
    int py = int'($signed(q[PY_LSB+:PY_W]));
    int lc = int'($signed(lse_lcol));
    int hc = int'($signed(lse_rcol));
    int bt = int'($signed(lse_btop[l*YW+:YW]));
    int tr = lse_kind_b ? B_TR : P_TR;
    if (l != 0 && !lse_kind_b) return 1'b0;
    return ((px >>> 2) >= lc) && (((px + D - 1) >>> 2) <= hc) && ((py >>> 2) >= bt) &&
      (((py + D - 1) >>> 2) <= bt + tr - 1);
  endfunction

  function automatic bit srd_rows_ok(logic [SRQ_W-1:0] q);
    int l = int'(q[0]);
    int bt = int'($signed(lse_btop[l*YW+:YW]));
    int tr = lse_kind_b ? B_TR : P_TR;
    if (l != 0 && !lse_kind_b) return 1'b0;
    for (int k = 0; k < NSRD; k++) begin
      int y = int'($signed(q[SPY_LSB+k*SPY_W+:SPY_W]));
      if (y < 2 * bt || y > 2 * (bt + tr) - 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string blk_text(logic [BRQ_W-1:0] q);
    int    l = int'(q[0]);
    int    px = int'($signed(q[PX_LSB+:PX_W]));
    int    py = int'($signed(q[PY_LSB+:PY_W]));
    int    lc = int'($signed(lse_lcol));
    int    hc = int'($signed(lse_rcol));
    int    bt = int'($signed(lse_btop[l*YW+:YW]));
    string k = lse_kind_b ? "B" : "P";
    return $sformatf(
      "L%0d PX %0d PY %0d outside columns %0d .. %0d or tile rows from %0d (%s)",
      l,
      px,
      py,
      lc,
      hc,
      bt,
      k
    );
  endfunction

  function automatic string srd_text();
    int b0 = int'($signed(lse_btop[0+:YW]));
    int b1 = int'($signed(lse_btop[YW+:YW]));
    return $sformatf("outside the belt rows (belt tops %0d, %0d tile rows)", b0, b1);
  endfunction

  a_brd_rfn_in_belt :
  assert property (brd_fire[0] |-> blk_ok(rfn_brd_data))
  else $error("rfn block read %s", blk_text(rfn_brd_data));
  a_brd_md_in_belt :
  assert property (brd_fire[1] |-> blk_ok(md_brd_data))
  else $error("md block read %s", blk_text(md_brd_data));
  a_brd_mc_in_belt :
  assert property (brd_fire[2] |-> blk_ok(mc_brd_data))
  else $error("mc block read %s", blk_text(mc_brd_data));
  a_srd_in_belt_rows :
  assert property (srd_fire |-> srd_rows_ok(ime_rfc_srd_data))
  else $error("subsampled read %s", srd_text());

endmodule
