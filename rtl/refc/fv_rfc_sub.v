// fv_rfc_sub: companion subsampled store with the coarse-search read port (doc/belt.rst,
// companion subsampled store; doc/algorithms-me.rst, stair-shaped loads; doc/refc.rst).
// Function: FV_SUB_BANKS 1R1W banks (fv_ram_1r1w) of 48-bit words (4 x 2 subsampled pixels).
//   A tile of the fill writer is averaged (16 fv_rfc_avg) and written as two words, upper and
//   lower half, into bank z mod FV_SUB_BANKS at word rows 2 tr and 2 tr + 1 of column set
//   z / FV_SUB_BANKS. A read of FV_SRD_PARTS consecutive tile columns from SPX (element k at
//   word row SPY[k] - 2 BTOP) maps SPX to ring-position bits from the left bound of the lease
//   segment (z0 = z(L) + SPX - L), sends element k to bank (z0 + k) mod FV_SUB_BANKS (a
//   rotation, never a bank conflict) and rotates the words back into element order. An
//   element outside the live columns L .. H (H: rightmost lease column granted) is not read
//   and is zero.
// Latency: a read transferred at edge t gives its rvalid pulse and data in the cycle after
//   edge t (bank addresses are formed in the request cycle). Tile write: the upper word is
//   written at the third edge after fil_tw_valid rises, the lower word and sub_tw_done at the
//   fourth.
// Handshakes: ime_rfc_srd_ready is constant high (the banks serve every cycle); rvalid
//   pulses without back-pressure; fil_tw_valid held until sub_tw_done. A fill never writes a
//   word that a read addresses at the same edge (leases; asserted by the RAM checker).
module fv_rfc_sub #(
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
  ime_rfc_srd_valid,
  ime_rfc_srd_ready,
  ime_rfc_srd_data,
  ime_rfc_srd_rvalid,
  ime_rfc_srd_rdata,
  lse_lcol,
  lse_rcol,
  lse_lz,
  lse_btop,
  lse_kind_b,
  fil_tw_valid,
  fil_tw_kb,
  fil_tw_list,
  fil_tw_z,
  fil_tw_tr,
  fil_tw_tile,
  sub_tw_done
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
  localparam integer RFC_ZW = FV_SUB_POS_W;  // low bits of the ring position
  localparam integer NS = FV_SUB_BANKS;
  localparam integer LS = FV_SUB_BANK_LOG2;
  localparam integer LCS = FV_SUB_COLSET_LOG2;
  localparam integer AW = FV_SUB_BANK_AW;
  localparam integer SYW = FV_SPY_W;
  localparam integer WW = FV_SUB_WORD_W;
  localparam [AW-1:0] L1_BASE = FV_SUB_B_L1_BASE[AW-1:0];

  // Sequence of a tile write
  localparam [2:0] SW_IDLE = 3'd0;  // wait for a tile
  localparam [2:0] SW_AVG1 = 3'd1;  // averager stage 1
  localparam [2:0] SW_WRHI = 3'd2;  // averages ready: write the upper word
  localparam [2:0] SW_WRLO = 3'd3;  // write the lower word, done
  localparam [2:0] SW_WAIT = 3'd4;  // until the writer removes the tile

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Coarse-search reads
  input wire ime_rfc_srd_valid;  // request offered
  output wire ime_rfc_srd_ready;  // request taken (always)
  input wire [FV_SRQ_W-1:0] ime_rfc_srd_data;  // LIST, SPX, SPY[k]
  output wire ime_rfc_srd_rvalid;  // response strobe
  output wire [FV_SRD_W-1:0] ime_rfc_srd_rdata;  // element k at [48 k +: 48]
  // Read context of the lease segment
  input wire [RFC_CW-1:0] lse_lcol;  // left-bound tile column L
  input wire [RFC_CW-1:0] lse_rcol;  // rightmost lease column H granted in the segment
  input wire [RFC_ZW-1:0] lse_lz;  // its ring-position bits
  input wire [FV_NLIST*RFC_YW-1:0] lse_btop;  // belt tops
  input wire lse_kind_b;  // B frame
  // Tile write
  input wire fil_tw_valid;  // tile offered
  input wire fil_tw_kb;  // B frame
  input wire fil_tw_list;  // belt
  input wire [RFC_ZW-1:0] fil_tw_z;  // ring-position bits of the column
  input wire [RFC_TRW-1:0] fil_tw_tr;  // belt tile row
  input wire [2047:0] fil_tw_tile;  // tile, stable while offered
  output wire sub_tw_done;  // pulse: lower word written

  generate
    if (FV_BELT_CFG_OK != 1) begin : g_bad_belt
      $error("fv_rfc_sub: belt geometry of fv_belt.vh fails its checks");
    end
    if ((FV_SRD_PARTS != NS) || (FV_SPART_W != WW) || (AW < RFC_TRW + 1 + LCS)) begin : g_bad_sub
      $error("fv_rfc_sub: one read element per subsampled bank, words of 4 x 2 pixels");
    end
  endgenerate

  // ---------------------------------------------------------------- tile write
  reg [2:0] sub_wst_q;  // write sequence
  wire avg_start = fil_tw_valid && (sub_wst_q == SW_IDLE);
  wire [15:0] avg_ov;  // averager valid (the sequence counts the cycles instead)
  wire [5:0] avg_px[0:15];  // partition (i, j) of the tile at index 4 j + i

  genvar ga;
  generate
    for (ga = 0; ga < 16; ga = ga + 1) begin : g_avg
      wire [127:0] avg_blk;
      genvar gr;
      for (gr = 0; gr < 4; gr = gr + 1) begin : g_row
        assign avg_blk[32*gr+:32] = fil_tw_tile[128*(4*(ga/4)+gr)+32*(ga%4)+:32];
      end
      fv_rfc_avg u_avg (
        .clk          (clk),
        .rst_n        (rst_n),
        .avg_in_valid (avg_start),
        .avg_blk      (avg_blk),
        .avg_out_valid(avg_ov[ga]),
        .avg_out      (avg_px[ga])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_wst_q <= SW_IDLE;
    end else begin
      case (sub_wst_q)
        SW_IDLE: sub_wst_q <= avg_start ? SW_AVG1 : SW_IDLE;
        SW_AVG1: sub_wst_q <= SW_WRHI;
        SW_WRHI: sub_wst_q <= SW_WRLO;
        SW_WRLO: sub_wst_q <= SW_WAIT;
        default: sub_wst_q <= fil_tw_valid ? SW_WAIT : SW_IDLE;
      endcase
    end
  end

  // Word pixel (i, j) at bits 6 (4 j + i): upper word partitions 0..7, lower word 8..15
  wire [WW-1:0] sub_hi = {
    avg_px[7], avg_px[6], avg_px[5], avg_px[4], avg_px[3], avg_px[2], avg_px[1], avg_px[0]
  };
  wire [WW-1:0] sub_lo = {
    avg_px[15], avg_px[14], avg_px[13], avg_px[12], avg_px[11], avg_px[10], avg_px[9], avg_px[8]
  };

  // Write address: SBASE + (2 tr + half) * COLSETS + z / BANKS; bank z mod BANKS
  wire wr_cyc = (sub_wst_q == SW_WRHI) || (sub_wst_q == SW_WRLO);
  wire [LS-1:0] wr_bank = fil_tw_z[LS-1:0];
  wire [AW-1:0] wr_base = (fil_tw_kb && fil_tw_list) ? L1_BASE : {AW{1'b0}};
  wire [AW-1:0] wr_row = {{(AW - RFC_TRW - 1) {1'b0}}, fil_tw_tr, (sub_wst_q == SW_WRLO)};
  wire [AW-1:0] wr_cs = {{(AW + LS - RFC_ZW) {1'b0}}, fil_tw_z[RFC_ZW-1:LS]};
  wire [AW-1:0] wr_addr = wr_base + (wr_row << LCS) + wr_cs;
  wire [WW-1:0] wr_data = (sub_wst_q == SW_WRHI) ? sub_hi : sub_lo;

  assign sub_tw_done = (sub_wst_q == SW_WRLO);

  // ---------------------------------------------------------------- read (request cycle)
  wire rd_fire = ime_rfc_srd_valid;  // ready is constant high
  wire rd_list = ime_rfc_srd_data[FV_SRQ_LIST_LSB];
  wire [FV_SPX_W-1:0] rd_spx = ime_rfc_srd_data[FV_SRQ_SPX_LSB+:FV_SRQ_SPX_W];
  wire [RFC_YW-1:0] rd_btop = rd_list ? lse_btop[RFC_YW+:RFC_YW] : lse_btop[0+:RFC_YW];
  // z0 = z(L) + SPX - L (low bits of the ring position of element 0's tile column)
  wire [RFC_ZW-1:0] rd_z0 = lse_lz + rd_spx[RFC_ZW-1:0] - lse_lcol[RFC_ZW-1:0];
  wire [AW-1:0] rd_base = (lse_kind_b && rd_list) ? L1_BASE : {AW{1'b0}};
  wire [AW-1:0] rd_btop2 = {rd_btop[AW-2:0], 1'b0};  // 2 BTOP: word rows of BT
  // Elements outside the live columns L .. H are not read and return zero: element k is read
  // when -(SPX - L) <= k <= H - SPX
  wire [RFC_CW-1:0] rd_dl = rd_spx - lse_lcol;  // SPX - L, signed
  wire [RFC_CW-1:0] rd_dh = lse_rcol - rd_spx;  // H - SPX, signed
  wire [NS-1:0] rd_on;  // element k is read
  reg rd_v_q;  // response in this cycle
  reg [LS-1:0] rd_rot_q;  // z0 mod BANKS of the response
  reg [NS-1:0] rd_on_q;  // elements of the response that were read
  wire [WW-1:0] sub_rd[0:NS-1];  // read data per bank

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_v_q <= 1'b0;
    end else begin
      rd_v_q <= rd_fire;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_rot_q <= rd_z0[LS-1:0];
      rd_on_q  <= rd_on;
    end
  end

  // Rows of the request's elements
  wire [SYW-1:0] rd_spy[0:NS-1];
  genvar gk;
  generate
    for (gk = 0; gk < NS; gk = gk + 1) begin : g_spy
      localparam [RFC_CW-1:0] KC = gk[RFC_CW-1:0];
      wire [RFC_CW-1:0] dlk = rd_dl + KC;  // SPX + k - L
      wire [RFC_CW-1:0] dhk = rd_dh - KC;  // H - (SPX + k)
      assign rd_spy[gk] = ime_rfc_srd_data[FV_SRQ_SPY_LSB+gk*SYW+:SYW];
      assign rd_on[gk]  = !dlk[RFC_CW-1] && !dhk[RFC_CW-1];
    end
  endgenerate

  // Bank b serves element k = (b - z0) mod BANKS, column set (z0 + k) / BANKS
  genvar gb;
  generate
    for (gb = 0; gb < NS; gb = gb + 1) begin : g_bank
      wire [    LS-1:0] kk = gb[LS-1:0] - rd_z0[LS-1:0];
      wire [RFC_ZW-1:0] zk = rd_z0 + {{(RFC_ZW - LS) {1'b0}}, kk};
      wire [    AW-1:0] cs = {{(AW + LS - RFC_ZW) {1'b0}}, zk[RFC_ZW-1:LS]};
      wire [   SYW-1:0] spy = rd_spy[kk];
      wire [    AW-1:0] wrow = spy[AW-1:0] - rd_btop2;  // word row (Y - BT) / 8
      wire [    AW-1:0] addr = rd_base + (wrow << LCS) + cs;
      wire [    WW-1:0] rdata;
      wire              rd_unused = &{1'b0, zk, spy};
      fv_ram_1r1w #(
        .WIDTH (WW),
        .DEPTH (FV_SUB_BANK_DEPTH),
        .ADDR_W(AW)
      ) u_ram (
        .clk    (clk),
        .wr_en  (wr_cyc && (wr_bank == gb[LS-1:0])),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_fire && rd_on[kk]),
        .rd_addr(addr),
        .rd_data(rdata)
      );
      assign sub_rd[gb] = rdata;
    end
  endgenerate

  // ---------------------------------------------------------------- response
  // Element k comes from bank (z0 + k) mod BANKS
  genvar ge;
  generate
    for (ge = 0; ge < NS; ge = ge + 1) begin : g_elem
      wire [LS-1:0] eb = rd_rot_q + ge[LS-1:0];
      assign ime_rfc_srd_rdata[WW*ge+:WW] = rd_on_q[ge] ? sub_rd[eb] : {WW{1'b0}};
    end
  endgenerate

  assign ime_rfc_srd_ready  = 1'b1;
  assign ime_rfc_srd_rvalid = rd_v_q;

  // The averagers' valid outputs are implied by the write sequence; high tile-top bits of
  // the belt top do not reach the word row
  wire sub_unused = &{1'b0, avg_ov, rd_btop[RFC_YW-1:AW-1]};

endmodule
