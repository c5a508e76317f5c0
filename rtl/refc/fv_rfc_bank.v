// fv_rfc_bank: full-resolution belt store with its block read ports (doc/belt.rst, bank
// mapping and word layout; doc/refc.rst).
// Function: FV_BELT_BANKS one-port banks (fv_ram_sp) of 4x4 partitions, bank (px mod D) +
//   D (py mod D). Each cycle one access to all banks: a block read of rfn, md or mc, or one
//   word per bank of the fill writer's tile (one cycle at 16 banks, four at 4 banks), chosen
//   round-robin (fv_arb_rr). A read of the D x D partitions from (PX, PY) maps its tile
//   columns to slots from the left bound of the lease segment (slot = slot(L) + column - L,
//   one conditional wrap), its rows to belt tile rows with the list's belt top, reads one word
//   per bank and returns the words in spatial order (2-D cyclic shift by (PX, PY) mod D).
// Latency: a request transferred at edge t that wins arbitration in the next cycle gives its
//   rvalid pulse and data in the cycle after edge t + 6; each lost arbitration adds one cycle.
//   Responses of one port come in request order. Tile write: bnk_tw_done pulses in the cycle
//   of the tile's last bank write (at the earliest the fifth cycle after fil_tw_valid rises).
// Handshakes: *_brd valid/ready per port (skid buffers, ready from registers); *_brd_rvalid
//   pulses without back-pressure; fil_tw_valid held until bnk_tw_done.
module fv_rfc_bank #(
  parameter integer NUM_CH           = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frames in the pipeline at once
) (
  clk,
  rst_n,
  rfn_rfc_brd_valid,
  rfn_rfc_brd_ready,
  rfn_rfc_brd_data,
  rfn_rfc_brd_rvalid,
  rfn_rfc_brd_rdata,
  md_rfc_brd_valid,
  md_rfc_brd_ready,
  md_rfc_brd_data,
  md_rfc_brd_rvalid,
  md_rfc_brd_rdata,
  mc_rfc_brd_valid,
  mc_rfc_brd_ready,
  mc_rfc_brd_data,
  mc_rfc_brd_rvalid,
  mc_rfc_brd_rdata,
  lse_lcol,
  lse_lslot,
  lse_btop,
  lse_kind_b,
  fil_tw_valid,
  fil_tw_kb,
  fil_tw_list,
  fil_tw_slot,
  fil_tw_tr,
  fil_tw_tile,
  bnk_tw_done
);

  // Configuration constants under their CFG_* names for the include files
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  localparam integer RFC_TRW = (FV_BELT_P_TR > 8) ? 4 : (FV_BELT_P_TR > 4) ? 3 : 2;  // tile row
  localparam integer RFC_CW = FV_SPX_W;  // signed tile column (units of 16 pixels)
  localparam integer RFC_YW = FV_BTOP_W;  // signed tile row of the frame (units of 16 rows)
  localparam integer RFC_SW = FV_BELT_SLOT_W;  // physical slot
  localparam integer NB = FV_BELT_BANKS;
  localparam integer D = FV_BELT_BANK_DIM;
  localparam integer LD = (D == 4) ? 2 : 1;
  localparam integer PPB = FV_BELT_PPB;
  localparam integer AW = FV_BELT_BANK_AW;
  localparam integer CW = RFC_CW;
  localparam integer YW = RFC_YW;
  localparam integer SW = RFC_SW;
  localparam integer BLK = FV_RD_BLK;
  localparam integer WQW = 2;  // write cycle of a tile (0 .. PPB - 1)
  localparam [SW:0] P_NTC = FV_BELT_P_TC[SW:0];
  localparam [SW:0] B_NTC = FV_BELT_B_TC[SW:0];
  localparam [AW-1:0] P_TR_A = FV_BELT_P_TR[AW-1:0];
  localparam [AW-1:0] B_TR_A = FV_BELT_B_TR[AW-1:0];
  // L1 belt base in units of PPB words (slot * TR + tr units)
  localparam integer L1_TBASE_I = FV_BELT_B_L1_BASE / FV_BELT_PPB;
  localparam [AW-1:0] L1_TBASE = L1_TBASE_I[AW-1:0];
  localparam integer WQ_LAST_I = PPB - 1;
  localparam [WQW-1:0] WQ_LAST = WQ_LAST_I[WQW-1:0];
  localparam [1:0] PORT_RFN = 2'd0;
  localparam [1:0] PORT_MD = 2'd1;
  localparam [1:0] PORT_MC = 2'd2;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Refinement block reads
  input wire rfn_rfc_brd_valid;  // request offered
  output wire rfn_rfc_brd_ready;  // request taken
  input wire [FV_BRQ_W-1:0] rfn_rfc_brd_data;  // LIST, PX, PY
  output wire rfn_rfc_brd_rvalid;  // response strobe
  output wire [FV_BRD_W-1:0] rfn_rfc_brd_rdata;  // block, pixel (i, j) at 8 (BLK j + i)
  // Mode-decision block reads
  input wire md_rfc_brd_valid;  // request offered
  output wire md_rfc_brd_ready;  // request taken
  input wire [FV_BRQ_W-1:0] md_rfc_brd_data;  // LIST, PX, PY
  output wire md_rfc_brd_rvalid;  // response strobe
  output wire [FV_BRD_W-1:0] md_rfc_brd_rdata;  // block
  // Motion-compensation block reads
  input wire mc_rfc_brd_valid;  // request offered
  output wire mc_rfc_brd_ready;  // request taken
  input wire [FV_BRQ_W-1:0] mc_rfc_brd_data;  // LIST, PX, PY
  output wire mc_rfc_brd_rvalid;  // response strobe
  output wire [FV_BRD_W-1:0] mc_rfc_brd_rdata;  // block
  // Read context of the lease segment
  input wire [RFC_CW-1:0] lse_lcol;  // left-bound tile column L
  input wire [RFC_SW-1:0] lse_lslot;  // its slot
  input wire [FV_NLIST*RFC_YW-1:0] lse_btop;  // belt tops
  input wire lse_kind_b;  // B frame
  // Tile write
  input wire fil_tw_valid;  // tile offered
  input wire fil_tw_kb;  // B frame
  input wire fil_tw_list;  // belt
  input wire [RFC_SW-1:0] fil_tw_slot;  // slot
  input wire [RFC_TRW-1:0] fil_tw_tr;  // belt tile row
  input wire [2047:0] fil_tw_tile;  // tile, stable while offered
  output wire bnk_tw_done;  // pulse: last bank write of the tile

  wire [127:0] bank_rd[0:NB-1];  // read data per bank

  // Elaboration-time checks of the belt geometry
  generate
    if (FV_BELT_CFG_OK != 1) begin : g_bad_belt
      $error("fv_rfc_bank: belt geometry of fv_belt.vh fails its checks");
    end
    if ((FV_BRD_W != NB * 128) || (BLK != 4 * D) || (PPB > 4)) begin : g_bad_blk
      $error("fv_rfc_bank: block read width must be one word per bank");
    end
  endgenerate

  // ---------------------------------------------------------------- port skid buffers
  wire [         2:0] sk_valid;
  wire [         2:0] sk_pop;
  wire [FV_BRQ_W-1:0] sk_data  [0:2];

  fv_skid #(
    .WIDTH(FV_BRQ_W)
  ) u_rfn_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rfn_rfc_brd_valid),
    .in_ready (rfn_rfc_brd_ready),
    .in_data  (rfn_rfc_brd_data),
    .out_valid(sk_valid[0]),
    .out_ready(sk_pop[0]),
    .out_data (sk_data[0])
  );

  fv_skid #(
    .WIDTH(FV_BRQ_W)
  ) u_md_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (md_rfc_brd_valid),
    .in_ready (md_rfc_brd_ready),
    .in_data  (md_rfc_brd_data),
    .out_valid(sk_valid[1]),
    .out_ready(sk_pop[1]),
    .out_data (sk_data[1])
  );

  fv_skid #(
    .WIDTH(FV_BRQ_W)
  ) u_mc_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (mc_rfc_brd_valid),
    .in_ready (mc_rfc_brd_ready),
    .in_data  (mc_rfc_brd_data),
    .out_valid(sk_valid[2]),
    .out_ready(sk_pop[2]),
    .out_data (sk_data[2])
  );

  // ---------------------------------------------------------------- arbitration
  // Requester 0 is the fill writer, 1..3 the read ports rfn, md, mc; round-robin, so a
  // waiting requester is served after at most three other accesses.
  reg  [WQW-1:0] bnk_wq_q;  // bank write cycles of the current tile issued
  reg            bnk_wall_q;  // every bank write cycle of the current tile issued
  wire           wr_req = fil_tw_valid && !bnk_wall_q;
  wire [    3:0] arb_gnt;
  wire           arb_any = |arb_gnt;

  fv_arb_rr #(
    .N(4)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req ({sk_valid, wr_req}),
    .arb_gnt (arb_gnt),
    .arb_take(arb_any),
    .arb_lock(1'b0)
  );

  assign sk_pop = arb_gnt[3:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_wq_q   <= {WQW{1'b0}};
      bnk_wall_q <= 1'b0;
    end else if (!fil_tw_valid) begin
      bnk_wq_q   <= {WQW{1'b0}};
      bnk_wall_q <= 1'b0;
    end else if (arb_gnt[0]) begin
      bnk_wq_q   <= bnk_wq_q + 1'b1;
      bnk_wall_q <= (bnk_wq_q == WQ_LAST);
    end
  end

  // Granted read request
  wire [FV_BRQ_W-1:0] g_data = arb_gnt[1] ? sk_data[0] : arb_gnt[2] ? sk_data[1] : sk_data[2];
  wire [         1:0] g_port = arb_gnt[1] ? PORT_RFN : arb_gnt[2] ? PORT_MD : PORT_MC;
  wire                g_list = g_data[FV_BRQ_LIST_LSB];
  wire [FV_PPX_W-1:0] g_px = g_data[FV_BRQ_PX_LSB+:FV_BRQ_PX_W];
  wire [FV_PPY_W-1:0] g_py = g_data[FV_BRQ_PY_LSB+:FV_BRQ_PY_W];

  // ---------------------------------------------------------------- stage 1: request
  reg                 s1_v_q;  // stage holds an access
  reg                 s1_wr_q;  // access is a tile write
  reg  [         1:0] s1_port_q;  // read port
  reg                 s1_list_q;  // belt
  reg                 s1_kb_q;  // B frame
  reg  [      CW-1:0] s1_cx_q;  // tile column of PX
  reg  [      YW-1:0] s1_ty_q;  // frame tile row of PY
  reg  [         1:0] s1_ox_q;  // PX mod 4
  reg  [         1:0] s1_oy_q;  // PY mod 4
  reg  [     WQW-1:0] s1_wq_q;  // write cycle (word per bank and tile)
  reg  [      SW-1:0] s1_wslot_q;  // write slot
  reg  [ RFC_TRW-1:0] s1_wtr_q;  // write tile row

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v_q <= 1'b0;
    end else begin
      s1_v_q <= arb_any;
    end
  end

  always @(posedge clk) begin
    if (arb_any) begin
      s1_wr_q    <= arb_gnt[0];
      s1_port_q  <= g_port;
      s1_list_q  <= arb_gnt[0] ? fil_tw_list : g_list;
      s1_kb_q    <= arb_gnt[0] ? fil_tw_kb : lse_kind_b;
      s1_cx_q    <= g_px[FV_PPX_W-1:2];
      s1_ty_q    <= g_py[YW+1:2];
      s1_ox_q    <= g_px[1:0];
      s1_oy_q    <= g_py[1:0];
      s1_wq_q    <= bnk_wq_q;
      s1_wslot_q <= fil_tw_slot;
      s1_wtr_q   <= fil_tw_tr;
    end
  end

  // ---------------------------------------------------------------- stage 2: column and row
  // The left bound's column and slot are sampled in the same cycle, so a release that moves
  // the bound between two requests never mixes an old column with a new slot.
  reg            s2_v_q;
  reg            s2_wr_q;
  reg  [    1:0] s2_port_q;
  reg            s2_list_q;
  reg            s2_kb_q;
  reg  [   SW:0] s2_dc_q;  // column - L (0 .. NTC - 1 for a read inside the lease)
  reg  [ SW-1:0] s2_lslot_q;  // slot of L
  reg  [ YW-1:0] s2_tr_q;  // belt tile row of PY
  reg  [    1:0] s2_ox_q;
  reg  [    1:0] s2_oy_q;
  reg  [WQW-1:0] s2_wq_q;
  reg  [ SW-1:0] s2_wslot_q;
  wire [ YW-1:0] s1_btop = s1_list_q ? lse_btop[YW+:YW] : lse_btop[0+:YW];
  wire [ CW-1:0] s1_dc = s1_cx_q - lse_lcol;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_v_q <= 1'b0;
    end else begin
      s2_v_q <= s1_v_q;
    end
  end

  always @(posedge clk) begin
    if (s1_v_q) begin
      s2_wr_q    <= s1_wr_q;
      s2_port_q  <= s1_port_q;
      s2_list_q  <= s1_list_q;
      s2_kb_q    <= s1_kb_q;
      s2_dc_q    <= s1_dc[SW:0];
      s2_lslot_q <= lse_lslot;
      s2_tr_q    <= s1_wr_q ? {{(YW - RFC_TRW) {1'b0}}, s1_wtr_q} : s1_ty_q - s1_btop;
      s2_ox_q    <= s1_ox_q;
      s2_oy_q    <= s1_oy_q;
      s2_wq_q    <= s1_wq_q;
      s2_wslot_q <= s1_wslot_q;
    end
  end

  // ---------------------------------------------------------------- stage 3: slots
  reg                s3_v_q;
  reg                s3_wr_q;
  reg  [        1:0] s3_port_q;
  reg  [        1:0] s3_ox_q;
  reg  [        1:0] s3_oy_q;
  reg  [    WQW-1:0] s3_wq_q;
  reg                s3_kb_q;  // B frame (tile rows per column)
  reg                s3_l1_q;  // L1 belt of a B frame
  reg  [     SW-1:0] s3_p0_q;  // slot of the block's first column
  reg  [     SW-1:0] s3_p1_q;  // slot of the next column
  reg  [RFC_TRW-1:0] s3_tr0_q;  // belt tile row of the block's first row
  reg  [RFC_TRW-1:0] s3_tr1_q;  // the next tile row
  wire [       SW:0] s2_ntc = s2_kb_q ? B_NTC : P_NTC;
  wire [       SW:0] s2_psum = {1'b0, s2_lslot_q} + s2_dc_q;
  wire [       SW:0] s2_p0w = (s2_psum >= s2_ntc) ? s2_psum - s2_ntc : s2_psum;
  wire [     SW-1:0] s2_p0 = s2_wr_q ? s2_wslot_q : s2_p0w[SW-1:0];
  wire [     SW-1:0] s2_p1 = ({1'b0, s2_p0} == s2_ntc - 1'b1) ? {SW{1'b0}} : s2_p0 + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_v_q <= 1'b0;
    end else begin
      s3_v_q <= s2_v_q;
    end
  end

  always @(posedge clk) begin
    if (s2_v_q) begin
      s3_wr_q   <= s2_wr_q;
      s3_port_q <= s2_port_q;
      s3_ox_q   <= s2_ox_q;
      s3_oy_q   <= s2_oy_q;
      s3_wq_q   <= s2_wq_q;
      s3_kb_q   <= s2_kb_q;
      s3_l1_q   <= s2_kb_q && s2_list_q;
      s3_p0_q   <= s2_p0;
      s3_p1_q   <= s2_p1;
      s3_tr0_q  <= s2_tr_q[RFC_TRW-1:0];
      s3_tr1_q  <= s2_tr_q[RFC_TRW-1:0] + 1'b1;
    end
  end

  // ---------------------------------------------------------------- stage 4: bank access
  reg           s4_v_q;
  reg           s4_wr_q;
  reg [    1:0] s4_port_q;
  reg [    1:0] s4_ox_q;
  reg [    1:0] s4_oy_q;
  reg [WQW-1:0] s4_wq_q;
  reg [ AW-1:0] s4_addr_q [0:NB-1];  // word address per bank

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_v_q <= 1'b0;
    end else begin
      s4_v_q <= s3_v_q;
    end
  end

  always @(posedge clk) begin
    if (s3_v_q) begin
      s4_wr_q   <= s3_wr_q;
      s4_port_q <= s3_port_q;
      s4_ox_q   <= s3_ox_q;
      s4_oy_q   <= s3_oy_q;
      s4_wq_q   <= s3_wq_q;
    end
  end

  // BASE + slot * TR of the block's two columns (a constant multiply: a shift or one add)
  wire [AW-1:0] s3_base = s3_l1_q ? L1_TBASE : {AW{1'b0}};
  wire [AW-1:0] s3_p0a = {{(AW - SW) {1'b0}}, s3_p0_q};
  wire [AW-1:0] s3_p1a = {{(AW - SW) {1'b0}}, s3_p1_q};
  wire [AW-1:0] s3_pb0 = s3_base + (s3_kb_q ? s3_p0a * B_TR_A : s3_p0a * P_TR_A);
  wire [AW-1:0] s3_pb1 = s3_base + (s3_kb_q ? s3_p1a * B_TR_A : s3_p1a * P_TR_A);

  genvar gb;
  generate
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_bank
      localparam integer BX = gb % D;
      localparam integer BY = gb / D;
      localparam [LD-1:0] BXV = BX[LD-1:0];
      localparam [LD-1:0] BYV = BY[LD-1:0];
      // Partition of this bank in the block: offset (bank - origin) mod D in each axis
      wire [LD-1:0] offx = BXV - s3_ox_q[LD-1:0];
      wire [LD-1:0] offy = BYV - s3_oy_q[LD-1:0];
      // 4 (tile column step) + partition column in the tile, and the same for rows
      wire [2:0] sumx = {1'b0, s3_ox_q} + {{(3 - LD) {1'b0}}, offx};
      wire [2:0] sumy = {1'b0, s3_oy_q} + {{(3 - LD) {1'b0}}, offy};
      wire [AW-1:0] pb = sumx[2] ? s3_pb1 : s3_pb0;
      wire [RFC_TRW-1:0] tr = sumy[2] ? s3_tr1_q : s3_tr0_q;
      wire [WQW-1:0] rq = {sumy[1], sumx[1]};  // word in the tile and bank (4 banks)
      wire [WQW-1:0] q = s3_wr_q ? s3_wq_q : rq;
      // (slot * TR + tr) + BASE, in units of PPB words
      wire [     AW-1:0] tw = (s3_wr_q ? s3_pb0 : pb) +
                              {{(AW - RFC_TRW) {1'b0}}, s3_wr_q ? s3_tr0_q : tr};
      wire [AW-1:0] addr;
      wire sum_unused = &{1'b0, sumx, sumy};
      if (PPB == 1) begin : g_ppb1
        assign addr = tw;
        wire bank_unused = &{1'b0, q};
      end else begin : g_ppb4
        assign addr = {tw[AW-3:0], q};
        wire bank_unused = &{1'b0, tw[AW-1:AW-2]};
      end
      // Partition of the tile written into this bank at write cycle w: (BX, BY), or
      // (2 (w & 1) + BX, 2 (w >> 1) + BY) at 4 banks
      wire [127:0] wdata_w[0:PPB-1];
      wire [127:0] wdata;
      wire [127:0] rdata;
      genvar gw;
      genvar gj;
      for (gw = 0; gw < PPB; gw = gw + 1) begin : g_wcyc
        localparam integer TX = (PPB == 1) ? BX : 2 * (gw % 2) + BX;
        localparam integer TY = (PPB == 1) ? BY : 2 * (gw / 2) + BY;
        for (gj = 0; gj < 4; gj = gj + 1) begin : g_wrow
          assign wdata_w[gw][32*gj+:32] = fil_tw_tile[128*(4*TY+gj)+32*TX+:32];
        end
      end
      if (PPB == 1) begin : g_wd1
        assign wdata = wdata_w[0];
        wire wq_unused = &{1'b0, s4_wq_q};
      end else begin : g_wd4
        assign wdata = wdata_w[s4_wq_q];
      end
      always @(posedge clk) begin
        if (s3_v_q) begin
          s4_addr_q[gb] <= addr;
        end
      end
      fv_ram_sp #(
        .WIDTH (128),
        .DEPTH (FV_BELT_BANK_DEPTH),
        .ADDR_W(AW)
      ) u_ram (
        .clk      (clk),
        .ram_en   (s4_v_q),
        .ram_we   (s4_wr_q),
        .ram_addr (s4_addr_q[gb]),
        .ram_wdata(wdata),
        .ram_rdata(rdata)
      );
      assign bank_rd[gb] = rdata;
    end
  endgenerate

  assign bnk_tw_done = s4_v_q && s4_wr_q && (s4_wq_q == WQ_LAST);

  // ---------------------------------------------------------------- stage 5: read data
  reg                 s5_v_q;
  reg  [         1:0] s5_port_q;
  reg  [         1:0] s5_ox_q;
  reg  [         1:0] s5_oy_q;
  reg  [         2:0] s6_v_q;  // rvalid per port
  reg  [FV_BRD_W-1:0] s6_data_q;  // block in spatial order
  wire [FV_BRD_W-1:0] s5_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_v_q <= 1'b0;
      s6_v_q <= 3'd0;
    end else begin
      s5_v_q <= s4_v_q && !s4_wr_q;
      s6_v_q <= {3{s5_v_q}} & {s5_port_q == PORT_MC, s5_port_q == PORT_MD, s5_port_q == PORT_RFN};
    end
  end

  always @(posedge clk) begin
    if (s4_v_q && !s4_wr_q) begin
      s5_port_q <= s4_port_q;
      s5_ox_q   <= s4_ox_q;
      s5_oy_q   <= s4_oy_q;
    end
    if (s5_v_q) begin
      s6_data_q <= s5_block;
    end
  end

  // 2-D cyclic shift: block partition (sx, sy) is bank ((ox + sx) mod D, (oy + sy) mod D)
  genvar gs;
  generate
    for (gs = 0; gs < NB; gs = gs + 1) begin : g_shift
      localparam integer SX = gs % D;
      localparam integer SY = gs / D;
      localparam [LD-1:0] SXV = SX[LD-1:0];
      localparam [LD-1:0] SYV = SY[LD-1:0];
      wire [LD-1:0] bx = s5_ox_q[LD-1:0] + SXV;
      wire [LD-1:0] by = s5_oy_q[LD-1:0] + SYV;
      wire [ 127:0] word = bank_rd[{by, bx}];
      genvar gr;
      for (gr = 0; gr < 4; gr = gr + 1) begin : g_row
        assign s5_block[8*(BLK*(4*SY+gr)+4*SX)+:32] = word[32*gr+:32];
      end
    end
  endgenerate

  assign rfn_rfc_brd_rvalid = s6_v_q[0];
  assign md_rfc_brd_rvalid  = s6_v_q[1];
  assign mc_rfc_brd_rvalid  = s6_v_q[2];
  assign rfn_rfc_brd_rdata  = s6_data_q;
  assign md_rfc_brd_rdata   = s6_data_q;
  assign mc_rfc_brd_rdata   = s6_data_q;

  // Pixel-row bits of PY above the belt's tile-row range, column bits above the slot range
  // and the upper offset bits at 4 banks are not needed
  wire bnk_unused = &{1'b0, g_py, s1_dc, s2_tr_q, s2_p0w, s4_ox_q, s4_oy_q, s5_ox_q, s5_oy_q};

endmodule
