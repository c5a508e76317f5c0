// fv_mc_cfetch: chroma reference fetch of motion compensation (client CFETCH) into a two-half
//   chroma buffer (doc/mc.rst, Chroma fetch plan).
// Function: per inter MB (coding order) and per list l it uses, one region when every quadrant
//   uses l with one MV (9 x 9 chroma samples), else one region per quadrant using l (5 x 5).
//   A region's sample rows and columns are clamped to the coded picture; its clamped columns
//   lie in at most two tile columns (sides 0 and 1) and its rows in at most two tile rows, so
//   it is fetched as at most four bursts of whole 16-byte tile rows (Cb and Cr interleaved).
//   Row i of the region's clamped row range goes to buffer row rowbase + i of the MB's half,
//   side by side; rowbase = 20 l (+ 5 q for a quadrant region). r_ready is always high: every
//   beat has its place.
// Latency: five cycles of planning per region, then one burst request per cycle; cf_arrived
//   rises after the MB's last beat.
// Handshakes: cf_mb valid/ready (ready pulses when every burst of the MB is requested); the
//   CFETCH read request stream, shared with fv_mc_crd's bursts (crd_ar, taken in cycles the MB
//   plan does not load; their beats leave on crd_bt_*); cr_rel frees a half.
// Reset: rst_n resets control state, counters, valids and the arrival flags; RAMs have none.
module fv_mc_cfetch #(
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
  parameter integer FRAMES_IN_FLIGHT = 4,       // frames in the pipeline at once
  parameter integer FME_EN           = 1        // 1: fractional search built
) (
  clk,
  rst_n,
  cf_mb_valid,
  cf_mb_ready,
  cf_mb_tag,
  cf_mb_ch,
  cf_mb_mbx,
  cf_mb_mby,
  cf_mb_ref,
  cf_mb_mv,
  cf_mb_unif,
  cf_mb_wm1,
  cf_mb_hm1,
  cf_mb_refc,
  cfetch_mem_ar_valid,
  cfetch_mem_ar_ready,
  cfetch_mem_ar_data,
  mem_cfetch_r_valid,
  mem_cfetch_r_ready,
  mem_cfetch_r_data,
  mem_cfetch_r_last,
  mem_cfetch_r_resp,
  cf_arrived,
  cr_rel,
  cr_rd_en,
  cr_rd_addr,
  cr_rd_data,
  crd_ar_valid,
  crd_ar_ready,
  crd_ar_data,
  crd_ar_rt,
  crd_bt_valid,
  crd_bt_addr,
  crd_bt_part,
  crd_bt_side,
  crd_bt_last,
  crd_bt_data
);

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
  localparam integer CFG_FME_EN = FME_EN;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer BPR = 16 / FV_MEM_BEAT_B;  // beats per 16-byte tile row (1 / 2)
  localparam integer BPR_W = (BPR > 1) ? $clog2(BPR) : 1;
  localparam integer CB_ROWS = 40;  // buffer rows per half: 2 lists x 4 regions x 5 rows
  localparam integer CB_DEPTH = 2 * CB_ROWS;
  localparam integer CB_AW = 7;
  localparam [CB_AW-1:0] CB_HALF1 = 7'd40;  // first buffer row of half 1 (2 lists x 20 rows)
  localparam [5:0] CB_LIST1 = 6'd20;  // first row of list 1 in a half (4 regions x 5 rows)
  localparam integer RT_W = 1 + 1 + 6 + 1 + 1;  // route: half, side, first row, last, md
  localparam integer RT_DEPTH = 32;  // bursts in flight
  localparam integer CO_W = 16;  // signed chroma coordinate width

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // MB record (held until cf_mb_ready)
  input wire cf_mb_valid;  // record offered
  output wire cf_mb_ready;  // pulse: every burst of the MB requested
  input wire [FV_TAG_W-1:0] cf_mb_tag;  // frame tag
  input wire [FV_CH_W-1:0] cf_mb_ch;  // channel
  input wire [FV_MBX_W-1:0] cf_mb_mbx;  // MB column
  input wire [FV_MBY_W-1:0] cf_mb_mby;  // MB row
  input wire [8*FV_REFIDX_W-1:0] cf_mb_ref;  // REF[2q + l]
  input wire [8*FV_MV2_W-1:0] cf_mb_mv;  // MV[2q + l]
  input wire [1:0] cf_mb_unif;  // bit l: one region for list l
  input wire [FV_MBX_W-1:0] cf_mb_wm1;  // width in MBs minus 1
  input wire [FV_MBY_W-1:0] cf_mb_hm1;  // height in MBs minus 1
  input wire [2*FV_MEM_ADDR_W-1:0] cf_mb_refc;  // chroma tile base of L0, L1 (bytes)
  // Memory-port client CFETCH
  output wire cfetch_mem_ar_valid;  // read request offered
  input wire cfetch_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] cfetch_mem_ar_data;  // FV_MRQ record
  input wire mem_cfetch_r_valid;  // read beat
  output wire mem_cfetch_r_ready;  // always high
  input wire [FV_MEM_DATA_W-1:0] mem_cfetch_r_data;  // beat data
  input wire mem_cfetch_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_cfetch_r_resp;  // response (the frame's abort handles errors)
  // Chroma buffer to the chroma datapath
  output wire [1:0] cf_arrived;  // bit h: every beat of half h's MB is in the buffer
  input wire cr_rel;  // pulse: the chroma datapath releases its oldest half
  input wire cr_rd_en;  // buffer read
  input wire [CB_AW-1:0] cr_rd_addr;  // half * 40 + row
  output wire [2*128-1:0] cr_rd_data;  // side 0 row at [127:0], side 1 at [255:128]
  // Burst requests of fv_mc_crd (md's chroma reads) and their beats
  input wire crd_ar_valid;  // burst request offered
  output wire crd_ar_ready;  // taken when the MB plan does not load in the same cycle
  input wire [FV_MRQ_W-1:0] crd_ar_data;  // FV_MRQ record
  input wire [7:0] crd_ar_rt;  // side, last burst of the request, first buffer row
  output wire crd_bt_valid;  // beat of an fv_mc_crd burst
  output wire [5:0] crd_bt_addr;  // its buffer row
  output wire [BPR_W-1:0] crd_bt_part;  // beat part of the tile row
  output wire crd_bt_side;  // tile column side
  output wire crd_bt_last;  // last beat of the request
  output wire [FV_MEM_DATA_W-1:0] crd_bt_data;  // beat data

  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_mc_cfetch: configuration constraint violated (FV_CFG_ERR)");
    end
    if ((BPR != 1) && (BPR != 2)) begin : g_bad_bpr
      $error("fv_mc_cfetch: AXI data width must be 128 or 64 bits");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Planner
  // ---------------------------------------------------------------------------------------
  localparam [2:0] CF_IDLE = 3'd0;  // waiting for a record and a free half
  localparam [2:0] CF_P0 = 3'd1;  // region g: origin and far corner (or skip)
  localparam [2:0] CF_P1 = 3'd2;  // clamped column and row ranges
  localparam [2:0] CF_P2 = 3'd3;  // tile columns and rows, tile-row product
  localparam [2:0] CF_P3 = 3'd4;  // tile indices of the (up to) four bursts
  localparam [2:0] CF_ISSUE = 3'd5;  // burst b = 0..3
  localparam [2:0] CF_DONE = 3'd6;  // record finished

  reg     [2:0] cf_st_q;
  reg     [2:0] cf_g_q;  // region g = 4 l + q
  reg     [1:0] cf_b_q;  // burst b: side b[0], tile row b[1]
  reg           cf_wh_q;  // half written
  reg     [1:0] cf_free_q;  // free halves
  reg           cf_rel_q;  // release pulse, counted a cycle later
  reg           cf_done_q;

  wire          cf_l = cf_g_q[2];
  wire    [1:0] cf_q = cf_g_q[1:0];

  // Used regions of the record
  reg     [7:0] cf_used;
  integer       ui;
  always @* begin
    for (ui = 0; ui < 8; ui = ui + 1) begin
      if (cf_mb_unif[ui/4]) cf_used[ui] = ((ui % 4) == 0);
      else
        cf_used[ui] = (cf_mb_ref[(2*(ui%4) + ui/4)*FV_REFIDX_W +: FV_REFIDX_W] != FV_REFIDX_NONE);
    end
  end
  wire    [         7:0] cf_after = cf_used >> cf_g_q;  // used regions from g on
  wire                   cf_g_used = cf_after[0];
  wire                   cf_g_last = (cf_after[7:1] == 7'd0);

  // Region origin (chroma samples): 8 MBX + 4 (q mod 2) + (mvx >> 3), likewise y; n = 9 or 5
  reg     [FV_MV2_W-1:0] cf_mv;  // MV[2q + l] of region g
  integer                mi;
  always @* begin
    cf_mv = {FV_MV2_W{1'b0}};
    for (mi = 0; mi < 8; mi = mi + 1) begin
      if ({cf_q, cf_l} == mi[2:0]) cf_mv = cf_mb_mv[mi*FV_MV2_W +: FV_MV2_W];
    end
  end
  wire [FV_MV_W-1:0] cf_mvx = cf_mv[FV_MV_X_LSB +: FV_MV_W];
  wire [FV_MV_W-1:0] cf_mvy = cf_mv[FV_MV_Y_LSB +: FV_MV_W];
  wire cf_unif = cf_mb_unif[cf_l];
  wire [2:0] cf_qx = (cf_unif || !cf_q[0]) ? 3'd0 : 3'd4;
  wire [2:0] cf_qy = (cf_unif || !cf_q[1]) ? 3'd0 : 3'd4;
  wire [3:0] cf_nm1 = cf_unif ? 4'd8 : 4'd4;
  wire signed [CO_W-1:0] cf_x0 = $signed(
    {{(CO_W - FV_MBX_W - 3) {1'b0}}, cf_mb_mbx, cf_qx}
  ) + $signed(
    {{(CO_W - FV_MV_W + 3) {cf_mvx[FV_MV_W-1]}}, cf_mvx[FV_MV_W-1:3]}
  );
  wire signed [CO_W-1:0] cf_y0 = $signed(
    {{(CO_W - FV_MBY_W - 3) {1'b0}}, cf_mb_mby, cf_qy}
  ) + $signed(
    {{(CO_W - FV_MV_W + 3) {cf_mvy[FV_MV_W-1]}}, cf_mvy[FV_MV_W-1:3]}
  );

  reg signed [CO_W-1:0] cf_x0_q;
  reg signed [CO_W-1:0] cf_x1_q;
  reg signed [CO_W-1:0] cf_y0_q;
  reg signed [CO_W-1:0] cf_y1_q;
  reg [5:0] cf_rowbase_q;
  reg cf_last_q;  // region is the MB's last

  // Clamp to 0 .. 8 W - 1 (columns) and 0 .. 8 H - 1 (rows)
  wire [FV_MBX_W+2:0] cf_xmax = {cf_mb_wm1, 3'b111};
  wire [FV_MBY_W+2:0] cf_ymax = {cf_mb_hm1, 3'b111};
  function [CO_W-1:0] fv_clampc;
    input signed [CO_W-1:0] v;
    input [CO_W-1:0] vmax;
    begin
      if (v < 0) fv_clampc = {CO_W{1'b0}};
      else if (v > $signed(vmax)) fv_clampc = vmax;
      else fv_clampc = $unsigned(v);
    end
  endfunction

  reg  [FV_MBX_W+2:0] cf_xa_q;  // clamped first and last column
  reg  [FV_MBX_W+2:0] cf_xb_q;
  reg  [FV_MBY_W+2:0] cf_ya_q;  // clamped first and last row
  reg  [FV_MBY_W+2:0] cf_yb_q;
  wire [    CO_W-1:0] cf_xa_c = fv_clampc(cf_x0_q, {{(CO_W - FV_MBX_W - 3) {1'b0}}, cf_xmax});
  wire [    CO_W-1:0] cf_xb_c = fv_clampc(cf_x1_q, {{(CO_W - FV_MBX_W - 3) {1'b0}}, cf_xmax});
  wire [    CO_W-1:0] cf_ya_c = fv_clampc(cf_y0_q, {{(CO_W - FV_MBY_W - 3) {1'b0}}, cf_ymax});
  wire [    CO_W-1:0] cf_yb_c = fv_clampc(cf_y1_q, {{(CO_W - FV_MBY_W - 3) {1'b0}}, cf_ymax});

  // Tiles: product ty0 x W (one multiply per region, registered on both sides)
  localparam integer TI_W = FV_MBX_W + FV_MBY_W + 1;  // tile index width
  reg [TI_W-1:0] cf_prod_q;
  reg [FV_MBX_W-1:0] cf_tx0_q;
  reg [FV_MBX_W-1:0] cf_tx1_q;
  reg cf_two_x_q;  // region spans two tile columns
  reg cf_two_y_q;  // region spans two tile rows
  wire [FV_MBX_W-1:0] cf_tx0 = cf_xa_q[FV_MBX_W+2:3];
  wire [FV_MBX_W-1:0] cf_tx1 = cf_xb_q[FV_MBX_W+2:3];
  wire [FV_MBY_W-1:0] cf_ty0 = cf_ya_q[FV_MBY_W+2:3];
  wire [FV_MBY_W-1:0] cf_ty1 = cf_yb_q[FV_MBY_W+2:3];
  wire [FV_MBX_W:0] cf_w = {1'b0, cf_mb_wm1} + {{FV_MBX_W{1'b0}}, 1'b1};

  // Tile indices of the four bursts and their row ranges
  reg [TI_W-1:0] cf_tile_q[0:3];
  reg [3:0] cf_nrow_q[0:3];  // rows of burst b
  reg [2:0] cf_trow_q[0:3];  // first tile row (row mod 8) of burst b
  reg [5:0] cf_brow_q[0:3];  // first buffer row of burst b
  wire [TI_W-1:0] cf_row1 = cf_prod_q + {{(TI_W - FV_MBX_W - 1) {1'b0}}, cf_w};
  wire [         3:0] cf_n0 = cf_two_y_q ? (4'd8 - {1'b0, cf_ya_q[2:0]}) :
                                           ({1'b0, cf_yb_q[2:0]} - {1'b0, cf_ya_q[2:0]} + 4'd1);
  wire [3:0] cf_n1 = {1'b0, cf_yb_q[2:0]} + 4'd1;

  wire [    TI_W-1:0] cf_prod = {{(TI_W - FV_MBY_W) {1'b0}}, cf_ty0} *
                              {{(TI_W - FV_MBX_W - 1) {1'b0}}, cf_w};

  wire cf_start = (cf_st_q == CF_IDLE) && cf_mb_valid && !cf_done_q && (cf_free_q != 2'd0);

  // Burst existence and the request
  wire cf_b_exists = (!cf_b_q[0] || cf_two_x_q) && (!cf_b_q[1] || cf_two_y_q);
  wire cf_b_lastr = (cf_b_q == 2'd3) ||
                    ((cf_b_q == 2'd2) && !cf_two_x_q) ||
                    ((cf_b_q == 2'd1) && !cf_two_y_q) ||
                    ((cf_b_q == 2'd0) && !cf_two_x_q && !cf_two_y_q);
  reg cf_ar_v_q;
  reg [FV_MRQ_W-1:0] cf_ar_q;
  wire cf_ar_fire = cf_ar_v_q && cfetch_mem_ar_ready;
  wire rt_in_ready;
  wire                cf_load = (cf_st_q == CF_ISSUE) && cf_b_exists &&
                                (!cf_ar_v_q || cfetch_mem_ar_ready) && rt_in_ready;
  wire cf_b_step = (cf_st_q == CF_ISSUE) && (!cf_b_exists || cf_load);
  wire cf_b_end = cf_b_step && ((cf_b_q == 2'd3) || (cf_b_exists && cf_b_lastr));
  // md's chroma reads share the request register; the MB plan has priority
  assign crd_ar_ready = (!cf_ar_v_q || cfetch_mem_ar_ready) && rt_in_ready && !cf_load;
  wire       crd_load = crd_ar_valid && crd_ar_ready;

  // Next state
  reg  [2:0] cf_st_nxt;
  always @* begin
    cf_st_nxt = cf_st_q;
    case (cf_st_q)
      CF_IDLE:  if (cf_start) cf_st_nxt = CF_P0;
      CF_P0:    if (cf_g_used) cf_st_nxt = CF_P1;
      CF_P1:    cf_st_nxt = CF_P2;
      CF_P2:    cf_st_nxt = CF_P3;
      CF_P3:    cf_st_nxt = CF_ISSUE;
      CF_ISSUE: if (cf_b_end) cf_st_nxt = cf_last_q ? CF_DONE : CF_P0;
      default:  cf_st_nxt = CF_IDLE;
    endcase
  end

  // Control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_st_q   <= CF_IDLE;
      cf_g_q    <= 3'd0;
      cf_b_q    <= 2'd0;
      cf_wh_q   <= 1'b0;
      cf_free_q <= 2'd2;
      cf_rel_q  <= 1'b0;
      cf_done_q <= 1'b0;
      cf_ar_v_q <= 1'b0;
    end else begin
      cf_st_q   <= cf_st_nxt;
      cf_rel_q  <= cr_rel;
      cf_done_q <= (cf_st_q == CF_DONE);
      cf_free_q <= cf_free_q - {1'b0, cf_start} + {1'b0, cf_rel_q};
      if (cf_st_q == CF_DONE) cf_wh_q <= !cf_wh_q;
      if (cf_start) cf_g_q <= 3'd0;
      else if (cf_st_q == CF_P0 && !cf_g_used) cf_g_q <= cf_g_q + 3'd1;
      else if (cf_b_end) cf_g_q <= cf_g_q + 3'd1;
      if (cf_st_q == CF_P3) cf_b_q <= 2'd0;
      else if (cf_b_step) cf_b_q <= cf_b_q + 2'd1;
      if (cf_load || crd_load) cf_ar_v_q <= 1'b1;
      else if (cf_ar_fire) cf_ar_v_q <= 1'b0;
    end
  end

  // Planning datapath
  integer bi;
  always @(posedge clk) begin
    if ((cf_st_q == CF_P0) && cf_g_used) begin
      cf_x0_q <= cf_x0;
      cf_y0_q <= cf_y0;
      cf_x1_q <= cf_x0 + $signed({{(CO_W - 4) {1'b0}}, cf_nm1});
      cf_y1_q <= cf_y0 + $signed({{(CO_W - 4) {1'b0}}, cf_nm1});
      cf_rowbase_q <= (cf_l ? CB_LIST1 : 6'd0) +
                      (cf_unif ? 6'd0 : ({1'b0, cf_q, 2'b00} + {3'd0, cf_q}));
      cf_last_q <= cf_g_last;
    end
    if (cf_st_q == CF_P1) begin
      cf_xa_q <= cf_xa_c[FV_MBX_W+2:0];
      cf_xb_q <= cf_xb_c[FV_MBX_W+2:0];
      cf_ya_q <= cf_ya_c[FV_MBY_W+2:0];
      cf_yb_q <= cf_yb_c[FV_MBY_W+2:0];
    end
    if (cf_st_q == CF_P2) begin
      cf_prod_q  <= cf_prod;
      cf_tx0_q   <= cf_tx0;
      cf_tx1_q   <= cf_tx1;
      cf_two_x_q <= (cf_tx1 != cf_tx0);
      cf_two_y_q <= (cf_ty1 != cf_ty0);
    end
    if (cf_st_q == CF_P3) begin
      for (bi = 0; bi < 4; bi = bi + 1) begin
        cf_tile_q[bi] <= ((bi >= 2) ? cf_row1 : cf_prod_q) +
                         {{(TI_W - FV_MBX_W) {1'b0}}, ((bi % 2) == 1) ? cf_tx1_q : cf_tx0_q};
        cf_nrow_q[bi] <= (bi >= 2) ? cf_n1 : cf_n0;
        cf_trow_q[bi] <= (bi >= 2) ? 3'd0 : cf_ya_q[2:0];
        cf_brow_q[bi] <= cf_rowbase_q + ((bi >= 2) ? {2'b00, cf_n0} : 6'd0);
      end
    end
  end

  // Burst request: ADDR = REFC[l] + 128 tile + 16 row, LEN = rows x BPR - 1
  wire [FV_MEM_ADDR_W-1:0] cf_base = cf_l ? cf_mb_refc[FV_MEM_ADDR_W +: FV_MEM_ADDR_W] :
                                             cf_mb_refc[0 +: FV_MEM_ADDR_W];
  wire [FV_MEM_ADDR_W-1:0] cf_off = {
    {(FV_MEM_ADDR_W - TI_W - 7) {1'b0}}, cf_tile_q[cf_b_q], cf_trow_q[cf_b_q], 4'b0000
  };
  wire [5:0] cf_len6 = (BPR == 2) ? ({1'b0, cf_nrow_q[cf_b_q], 1'b0} - 6'd1) :
                                    ({2'b00, cf_nrow_q[cf_b_q]} - 6'd1);
  wire [FV_MEM_LEN_W-1:0] cf_len = cf_len6[FV_MEM_LEN_W-1:0];
  always @(posedge clk) begin
    if (cf_load) begin
      cf_ar_q[FV_MRQ_ADDR_LSB +: FV_MRQ_ADDR_W] <= cf_base + cf_off;
      cf_ar_q[FV_MRQ_LEN_LSB +: FV_MRQ_LEN_W]   <= cf_len;
      cf_ar_q[FV_MRQ_CH_LSB +: FV_MRQ_CH_W]     <= cf_mb_ch;
      cf_ar_q[FV_MRQ_TAG_LSB +: FV_MRQ_TAG_W]   <= cf_mb_tag;
      cf_ar_q[FV_MRQ_TAGV_LSB +: FV_MRQ_TAGV_W] <= 1'b1;
      cf_ar_q[FV_MRQ_CLI_LSB +: FV_MRQ_CLI_W]   <= FV_CLI_CFETCH;
    end else if (crd_load) begin
      cf_ar_q <= crd_ar_data;
    end
  end

  assign cfetch_mem_ar_valid = cf_ar_v_q;
  assign cfetch_mem_ar_data  = cf_ar_q;
  assign cf_mb_ready         = cf_done_q;

  // ---------------------------------------------------------------------------------------
  // Beat routing: one route entry per burst, pushed with its request
  // ---------------------------------------------------------------------------------------
  wire [RT_W-1:0] rt_in = cf_load ?
      {1'b0, cf_last_q && cf_b_lastr, cf_brow_q[cf_b_q], cf_b_q[0], cf_wh_q} :
      {1'b1, crd_ar_rt[6], crd_ar_rt[5:0], crd_ar_rt[7], 1'b0};
  wire rt_valid;
  wire [RT_W-1:0] rt_data;
  wire [5:0] rt_level;
  wire rt_pop = mem_cfetch_r_valid && mem_cfetch_r_last;

  fv_fifo_sync #(
    .WIDTH  (RT_W),
    .DEPTH  (RT_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(6)
  ) u_rt_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cf_load || crd_load),
    .in_ready (rt_in_ready),
    .in_data  (rt_in),
    .out_valid(rt_valid),
    .out_ready(rt_pop),
    .out_data (rt_data),
    .level    (rt_level)
  );

  wire       rt_half = rt_data[0];
  wire       rt_side = rt_data[1];
  wire [5:0] rt_row0 = rt_data[2 +: 6];
  wire       rt_lastmb = rt_data[8];
  wire       rt_md = rt_data[9];  // the burst is an fv_mc_crd burst
  reg  [3:0] rt_beat_q;  // beat within the burst

  reg  [1:0] cf_arr_q;
  reg        cf_rh_q;  // oldest half the chroma datapath holds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_beat_q <= 4'd0;
      cf_arr_q  <= 2'b00;
      cf_rh_q   <= 1'b0;
    end else begin
      if (mem_cfetch_r_valid) rt_beat_q <= mem_cfetch_r_last ? 4'd0 : (rt_beat_q + 4'd1);
      if (cf_rel_q) cf_rh_q <= !cf_rh_q;
      if (rt_pop && rt_lastmb && !rt_md) cf_arr_q[rt_half] <= 1'b1;
      if (cf_rel_q) cf_arr_q[cf_rh_q] <= 1'b0;
    end
  end
  assign cf_arrived         = cf_arr_q;
  assign mem_cfetch_r_ready = 1'b1;

  // Buffer RAMs: side s, beat part p (RAM 2 s + p at 64 bits); word = half * 40 + row
  wire [      3:0] rt_rowoff = (BPR == 2) ? {1'b0, rt_beat_q[3:1]} : rt_beat_q;
  wire [      5:0] rt_row = rt_row0 + {2'b00, rt_rowoff};
  wire [CB_AW-1:0] cb_waddr = (rt_half ? CB_HALF1 : {CB_AW{1'b0}}) + {1'b0, rt_row};
  wire [BPR_W-1:0] cb_wpart = (BPR == 2) ? rt_beat_q[0] : 1'b0;

  // Beats of fv_mc_crd bursts go to its buffer
  assign crd_bt_valid = mem_cfetch_r_valid && rt_md;
  assign crd_bt_addr  = rt_row;
  assign crd_bt_part  = cb_wpart;
  assign crd_bt_side  = rt_side;
  assign crd_bt_last  = mem_cfetch_r_last && rt_lastmb;
  assign crd_bt_data  = mem_cfetch_r_data;

  genvar gs;
  genvar gp;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_side
      for (gp = 0; gp < BPR; gp = gp + 1) begin : g_part
        fv_ram_1r1w #(
          .WIDTH (FV_MEM_DATA_W),
          .DEPTH (CB_DEPTH),
          .ADDR_W(CB_AW)
        ) u_ram (
          .clk(clk),
          .wr_en(mem_cfetch_r_valid && !rt_md && (rt_side == gs[0]) && (cb_wpart == gp[BPR_W-1:0])),
          .wr_addr(cb_waddr),
          .wr_data(mem_cfetch_r_data),
          .rd_en(cr_rd_en),
          .rd_addr(cr_rd_addr),
          .rd_data(cr_rd_data[gs*128 + gp*FV_MEM_DATA_W +: FV_MEM_DATA_W])
        );
      end
    end
  endgenerate

  // Error responses are the frame's abort (sch); the data of a failed burst is used as it is.
  // The route FIFO's valid equals "a beat may come"; its level is not needed.
  wire cf_unused = ^{mem_cfetch_r_resp, rt_valid, rt_level, cf_xa_c, cf_xb_c, cf_ya_c,
                     cf_xa_q[2:0], cf_xb_q[2:0], cf_len6[5],
                     cf_yb_c};

endmodule
