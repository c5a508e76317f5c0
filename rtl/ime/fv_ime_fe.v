// fv_ime_fe: front end of the coarse search (doc/ime.rst, front end): MB entry, frame entry,
//   16x16 predictor query with the scoreboard wait, lease acquire, then per list the clamped
//   search center (fv_ime_ctr) and the scan constants (fv_ime_setup).
// Function: takes one MB from src; for a P or B frame offers the predictor query and the lease
//   acquire at once; on a response with FIN = 0 waits until nbr_sb_me_nxt[TAG] > DEP and
//   queries again; with the predictor final and the lease granted it computes both lists'
//   centers and scan constants and holds the prepared MB until the scan engine takes it
//   (take). I-frame MBs take no query and no lease and are ready at once.
// Latency: response with FIN = 1 and lease held to rdy: 10 cycles (1 start, 3 center,
//   5 constants, 1 state); src transfer to the queries: 2 cycles.
// Handshakes: streams src_ime_mb, ime_nbr_pq, ime_nbr_pr and ime_rfc_lease of
//   doc/interfaces.rst (valid and data from registers, ready from the state register).
// Reset: rst_n resets the state and the valids; datapath registers load with enables.
module fv_ime_fe #(
  parameter integer NUM_CH           = 8,
  parameter integer MAX_WIDTH        = 4096,
  parameter integer MAX_HEIGHT       = 2304,
  parameter integer P_SR_X           = 128,
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,
  parameter integer RFC_BANKS        = 16,
  parameter integer BELT_BYTES       = 131072,
  parameter integer P_BELT_ROWS      = 256,
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,
  parameter integer GROUP_SKEW       = 2,
  parameter integer ROWS_IN_TURN     = 0,
  parameter integer AXI_DATA_W       = 128,
  parameter integer AXI_ADDR_W       = 40,
  parameter integer AXI_ID_W         = 4,
  parameter integer MAX_RD_OUT       = 32,
  parameter integer MAX_WR_OUT       = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN           = 1,
  parameter integer GW               = 10,      // signed grid component width
  parameter integer AW               = 14,      // signed absolute grid coordinate width
  parameter integer EW               = 9,       // signed stair index width
  parameter integer PW               = 5        // pair index width
) (
  clk,
  rst_n,
  sch_ftab,
  src_ime_mb_valid,
  src_ime_mb_ready,
  src_ime_mb_data,
  nbr_sb_me_nxt,
  ime_nbr_pq_valid,
  ime_nbr_pq_ready,
  ime_nbr_pq_data,
  ime_nbr_pr_valid,
  ime_nbr_pr_ready,
  ime_nbr_pr_data,
  ime_rfc_lease_valid,
  ime_rfc_lease_ready,
  ime_rfc_lease_data,
  rdy,
  take,
  mb_ifr,
  mb_bfr,
  mb_mbh,
  mb_slot,
  mb_cur,
  mb_pmv,
  mb_lambda,
  lc_gx,
  lc_gy,
  lc_par,
  lc_m0,
  lc_klo,
  lc_kb,
  lc_jblo,
  lc_jbhi,
  lc_e0,
  lc_w4,
  lc_upj,
  lc_upn,
  lc_loj,
  lc_lon,
  lc_llo,
  lc_lhi,
  lc_ylo,
  lc_yhi,
  lc_uspx,
  lc_urot,
  lc_uyb,
  lc_umsk,
  lc_lspx,
  lc_lrot,
  lc_lyb,
  lc_lmsk,
  state
);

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

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  localparam integer LNPE = FV_SUB_BANK_LOG2;  // log2 of the candidates per cycle
  localparam integer NP = CFG_P_SR_Y / 4 + 3;  // row pairs of the shift array
  localparam integer CURW = FV_SUBMB_SUB_N * FV_SUBMB_SUB_W;  // subsampled current MB
  localparam integer PMVW = FV_NPR_PMV_N * FV_NPR_PMV_W;  // predictors of both lists
  localparam integer LAMW = 11;  // LAMBDA[QP]

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t FV_FTB_W +: FV_FTB_W]
  // Source queue: subsampled current MB
  input wire src_ime_mb_valid;  // MB offered
  output wire src_ime_mb_ready;  // front end idle
  input wire [FV_SUBMB_W-1:0] src_ime_mb_data;  // FV_SUBMB record
  // Neighbor scoreboard and predictor query
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_me_nxt;  // ME-final count per tag
  output wire ime_nbr_pq_valid;  // predictor query
  input wire ime_nbr_pq_ready;  // query taken
  output wire [FV_MBH_W-1:0] ime_nbr_pq_data;  // MB header
  input wire ime_nbr_pr_valid;  // predictor response
  output wire ime_nbr_pr_ready;  // waiting for the response
  input wire [FV_NPR_W-1:0] ime_nbr_pr_data;  // FV_NPR record
  // Lease acquire
  output wire ime_rfc_lease_valid;  // acquire
  input wire ime_rfc_lease_ready;  // granted
  output wire [FV_LSQ_W-1:0] ime_rfc_lease_data;  // FV_LSQ record
  // Prepared MB (held from rdy until take)
  output wire rdy;  // an MB is prepared
  input wire take;  // the scan engine takes it (only while rdy)
  output wire mb_ifr;  // I frame: no search
  output wire mb_bfr;  // B frame: two lists
  output wire [FV_MBH_W-1:0] mb_mbh;  // MB header
  output wire [FV_SRC_SLOT_W-1:0] mb_slot;  // source slot
  output wire [CURW-1:0] mb_cur;  // subsampled current MB
  output wire [PMVW-1:0] mb_pmv;  // PMV[l] at [FV_MV2_W l +: FV_MV2_W]
  output wire [LAMW-1:0] mb_lambda;  // LAMBDA[QP]
  // Scan constants of both lists (fv_ime_setup), list l at element l
  output wire [2*GW-1:0] lc_gx;  // search center, grid units
  output wire [2*GW-1:0] lc_gy;
  output wire [1:0] lc_par;  // parity of array row 0
  output wire [2*AW-1:0] lc_m0;  // pair row of array row 0
  output wire [2*AW-1:0] lc_klo;  // first partition column of the box
  output wire [2*(PW+1)-1:0] lc_kb;  // partition columns of the box
  output wire [2*PW-1:0] lc_jblo;  // pairs of the box rows
  output wire [2*PW-1:0] lc_jbhi;
  output wire [2*EW-1:0] lc_e0;  // stair at the first step
  output wire [7:0] lc_w4;  // w mod 16 at the first step
  output wire [2*PW-1:0] lc_upj;  // pairs of the first stair
  output wire [2*PW-1:0] lc_upn;
  output wire [2*PW-1:0] lc_loj;
  output wire [2*PW-1:0] lc_lon;
  output wire [2*AW-1:0] lc_llo;  // lease element-0 columns relative to klo
  output wire [2*AW-1:0] lc_lhi;
  output wire [2*AW-1:0] lc_ylo;  // box pair rows, absolute
  output wire [2*AW-1:0] lc_yhi;
  output wire [2*AW-1:0] lc_uspx;  // descriptors of the first stair's reads
  output wire [2*LNPE-1:0] lc_urot;
  output wire [2*AW-1:0] lc_uyb;
  output wire [2*NP-1:0] lc_umsk;
  output wire [2*AW-1:0] lc_lspx;
  output wire [2*LNPE-1:0] lc_lrot;
  output wire [2*AW-1:0] lc_lyb;
  output wire [2*NP-1:0] lc_lmsk;
  // Checker side-band
  output wire [2:0] state;  // front-end state

  // ---------------------------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------------------------
  localparam [2:0] FE_IDLE = 3'd0;  // waiting for an MB
  localparam [2:0] FE_TAB = 3'd1;  // frame entry lookup
  localparam [2:0] FE_QRY = 3'd2;  // predictor query offered
  localparam [2:0] FE_RSP = 3'd3;  // waiting for the predictor
  localparam [2:0] FE_SBW = 3'd4;  // scoreboard wait after a response with FIN = 0
  localparam [2:0] FE_LSW = 3'd5;  // waiting for the lease
  localparam [2:0] FE_CTR = 3'd6;  // center and scan constants
  localparam [2:0] FE_RDY = 3'd7;  // prepared, waiting for the scan engine

  // Level classes of the level clamp: VMAX = 64 << class (doc/algorithms-me.rst, search center)
  localparam [1:0] VCLS_64 = 2'd0;  // level_idc 9 and 10
  localparam [1:0] VCLS_128 = 2'd1;  // 11 to 20
  localparam [1:0] VCLS_256 = 2'd2;  // 21 to 30
  localparam [1:0] VCLS_512 = 2'd3;  // 31 and above

  reg     [               2:0] fe_st_q;
  reg                          fe_pqv_q;  // predictor query valid
  reg                          fe_lsv_q;  // lease acquire valid
  reg                          fe_lsd_q;  // lease granted
  reg                          fe_cgo_q;  // center start pulse
  reg     [      FV_MBH_W-1:0] fe_mbh_q;
  reg     [ FV_SRC_SLOT_W-1:0] fe_slot_q;
  reg     [          CURW-1:0] fe_cur_q;
  reg     [      FV_MBX_W-1:0] fe_mbwm1_q;
  reg     [      FV_MBY_W-1:0] fe_mbhm1_q;
  reg     [               1:0] fe_vcls_q;
  reg     [          PMVW-1:0] fe_pmv_q;
  reg     [          LAMW-1:0] fe_lam_q;

  wire    [      FV_TAG_W-1:0] fe_tag = fe_mbh_q[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire    [    FV_FTYPE_W-1:0] fe_ft = fe_mbh_q[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire                         fe_bfr = (fe_ft == FV_FTYPE_B);
  wire                         fe_ifr = (fe_ft != FV_FTYPE_P) && !fe_bfr;
  reg     [      FV_FTB_W-1:0] fe_ent;  // frame entry of the MB's tag
  reg     [        FV_POS_W:0] fe_sbc;  // ME-final count of the MB's tag
  wire    [FV_FTB_LEVEL_W-1:0] fe_level = fe_ent[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W];
  wire                         fe_depv = fe_mbh_q[FV_MBH_DEPV_LSB];
  wire    [      FV_POS_W-1:0] fe_dep = fe_mbh_q[FV_MBH_DEP_LSB+:FV_MBH_DEP_W];
  wire                         fe_sb_ok = !fe_depv || (fe_sbc > {1'b0, fe_dep});
  wire                         fe_src_fire = src_ime_mb_valid && (fe_st_q == FE_IDLE);
  wire                         fe_pq_fire = fe_pqv_q && ime_nbr_pq_ready;
  wire                         fe_pr_fire = ime_nbr_pr_valid && (fe_st_q == FE_RSP);
  wire                         fe_pr_fin = ime_nbr_pr_data[FV_NPR_FIN_LSB];
  wire                         fe_ls_fire = fe_lsv_q && ime_rfc_lease_ready;
  wire                         fe_lease = fe_lsd_q || fe_ls_fire;  // lease held from this edge
  wire                         fe_set_v;  // scan constants of both lists ready
  wire    [          LAMW-1:0] fe_lam;

  // Tag selection: a FV_TAG_N:1 multiplexer over the table and the scoreboard counts
  integer                      kt;
  always @(*) begin
    fe_ent = sch_ftab[0+:FV_FTB_W];
    fe_sbc = nbr_sb_me_nxt[0+:FV_POS_W+1];
    for (kt = 1; kt < FV_TAG_N; kt = kt + 1) begin
      if (fe_tag == kt[FV_TAG_W-1:0]) begin
        fe_ent = sch_ftab[kt*FV_FTB_W+:FV_FTB_W];
        fe_sbc = nbr_sb_me_nxt[kt*(FV_POS_W+1)+:FV_POS_W+1];
      end
    end
  end

  // The center computation starts with the final predictor and the lease both present.
  wire fe_ctr_go = (fe_pr_fire && fe_pr_fin && fe_lease) || ((fe_st_q == FE_LSW) && fe_lease);

  // ---------------------------------------------------------------------------------------------
  // State and handshake registers (control)
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_st_q <= FE_IDLE;
    end else begin
      case (fe_st_q)
        FE_IDLE: if (fe_src_fire) fe_st_q <= FE_TAB;
        FE_TAB:  fe_st_q <= fe_ifr ? FE_RDY : FE_QRY;
        FE_QRY:  if (fe_pq_fire) fe_st_q <= FE_RSP;
        FE_RSP: begin
          if (fe_pr_fire) begin
            if (!fe_pr_fin) fe_st_q <= FE_SBW;
            else if (fe_lease) fe_st_q <= FE_CTR;
            else fe_st_q <= FE_LSW;
          end
        end
        FE_SBW:  if (fe_sb_ok) fe_st_q <= FE_QRY;
        FE_LSW:  if (fe_lease) fe_st_q <= FE_CTR;
        FE_CTR:  if (fe_set_v) fe_st_q <= FE_RDY;
        default: if (take) fe_st_q <= FE_IDLE;
      endcase
    end
  end

  // Predictor query valid: raised at the table lookup and after the scoreboard wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pqv_q <= 1'b0;
    end else if (fe_pq_fire) begin
      fe_pqv_q <= 1'b0;
    end else if (((fe_st_q == FE_TAB) && !fe_ifr) || ((fe_st_q == FE_SBW) && fe_sb_ok)) begin
      fe_pqv_q <= 1'b1;
    end
  end

  // Lease acquire valid and granted flag: one acquire per P or B MB
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_lsv_q <= 1'b0;
      fe_lsd_q <= 1'b0;
    end else if (fe_ls_fire) begin
      fe_lsv_q <= 1'b0;
      fe_lsd_q <= 1'b1;
    end else if ((fe_st_q == FE_TAB) && !fe_ifr) begin
      fe_lsv_q <= 1'b1;
      fe_lsd_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_cgo_q <= 1'b0;
    else fe_cgo_q <= fe_ctr_go;
  end

  // ---------------------------------------------------------------------------------------------
  // MB registers (datapath)
  // ---------------------------------------------------------------------------------------------
  fv_ime_lambda u_lambda (
    .qp    (fe_mbh_q[FV_MBH_QP_LSB+:FV_MBH_QP_W]),
    .lambda(fe_lam)
  );

  always @(posedge clk) begin
    if (fe_src_fire) begin
      fe_mbh_q  <= src_ime_mb_data[FV_SUBMB_MBH_LSB+:FV_SUBMB_MBH_W];
      fe_slot_q <= src_ime_mb_data[FV_SUBMB_SLOT_LSB+:FV_SUBMB_SLOT_W];
      fe_cur_q  <= src_ime_mb_data[FV_SUBMB_SUB_LSB+:CURW];
    end
    if (fe_st_q == FE_TAB) begin
      fe_mbwm1_q <= fe_ent[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W];
      fe_mbhm1_q <= fe_ent[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W];
      fe_vcls_q  <= (fe_level <= 8'd10) ? VCLS_64 : (fe_level <= 8'd20) ? VCLS_128 :
                    (fe_level <= 8'd30) ? VCLS_256 : VCLS_512;
      fe_lam_q <= fe_lam;
    end
    if (fe_pr_fire && fe_pr_fin) fe_pmv_q <= ime_nbr_pr_data[FV_NPR_PMV_LSB+:PMVW];
  end

  // ---------------------------------------------------------------------------------------------
  // Per list: center (3 cycles), then scan constants (5 cycles)
  // ---------------------------------------------------------------------------------------------
  wire [1:0] cs_ctr_v;
  wire [1:0] cs_set_v;

  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_list
      fv_ime_ctr #(
        .MBX_W    (FV_MBX_W),
        .MBY_W    (FV_MBY_W),
        .BTOP_W   (FV_BTOP_W),
        .GW       (GW),
        .P_SR_X   (CFG_P_SR_X),
        .P_SR_Y   (CFG_P_SR_Y),
        .B_SR_X   (CFG_B_SR_X),
        .B_SR_Y   (CFG_B_SR_Y),
        .P_CLAMP_X(FV_BELT_P_CLAMP_X),
        .P_CY_MIN (FV_BELT_P_CY_MIN),
        .P_CY_MAX (FV_BELT_P_CY_MAX),
        .B_CLAMP_X(FV_BELT_B_CLAMP_X),
        .B_CY_MIN (FV_BELT_B_CY_MIN),
        .B_CY_MAX (FV_BELT_B_CY_MAX)
      ) u_ctr (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fe_cgo_q),
        .in_bfr   (fe_bfr),
        .in_pmv   (fe_pmv_q[FV_MV2_W*l+:FV_MV2_W]),
        .in_mbx   (fe_mbh_q[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]),
        .in_mby   (fe_mbh_q[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]),
        .in_mbwm1 (fe_mbwm1_q),
        .in_mbhm1 (fe_mbhm1_q),
        .in_btop  (fe_mbh_q[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W]),
        .in_vcls  (fe_vcls_q),
        .out_valid(cs_ctr_v[l]),
        .out_gx   (lc_gx[GW*l+:GW]),
        .out_gy   (lc_gy[GW*l+:GW])
      );

      fv_ime_setup #(
        .MBX_W(FV_MBX_W),
        .MBY_W(FV_MBY_W),
        .GW   (GW),
        .AW   (AW),
        .EW   (EW),
        .PW   (PW),
        .SY   (CFG_P_SR_Y / 4),
        .SX   (CFG_P_SR_X / 4),
        .SXB  (CFG_B_SR_X / 4),
        .SYB  (CFG_B_SR_Y / 4),
        .LNPE (LNPE),
        .P_K  (FV_BELT_P_K),
        .B_K  (FV_BELT_B_K)
      ) u_setup (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cs_ctr_v[l]),
        .in_bfr   (fe_bfr),
        .in_mbx   (fe_mbh_q[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]),
        .in_mby   (fe_mbh_q[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]),
        .in_gx    (lc_gx[GW*l+:GW]),
        .in_gy    (lc_gy[GW*l+:GW]),
        .out_valid(cs_set_v[l]),
        .out_par  (lc_par[l]),
        .out_m0   (lc_m0[AW*l+:AW]),
        .out_klo  (lc_klo[AW*l+:AW]),
        .out_kb   (lc_kb[(PW+1)*l+:PW+1]),
        .out_jblo (lc_jblo[PW*l+:PW]),
        .out_jbhi (lc_jbhi[PW*l+:PW]),
        .out_e0   (lc_e0[EW*l+:EW]),
        .out_w4   (lc_w4[4*l+:4]),
        .out_upj  (lc_upj[PW*l+:PW]),
        .out_upn  (lc_upn[PW*l+:PW]),
        .out_loj  (lc_loj[PW*l+:PW]),
        .out_lon  (lc_lon[PW*l+:PW]),
        .out_llo  (lc_llo[AW*l+:AW]),
        .out_lhi  (lc_lhi[AW*l+:AW]),
        .out_ylo  (lc_ylo[AW*l+:AW]),
        .out_yhi  (lc_yhi[AW*l+:AW]),
        .out_uspx (lc_uspx[AW*l+:AW]),
        .out_urot (lc_urot[LNPE*l+:LNPE]),
        .out_uyb  (lc_uyb[AW*l+:AW]),
        .out_umsk (lc_umsk[NP*l+:NP]),
        .out_lspx (lc_lspx[AW*l+:AW]),
        .out_lrot (lc_lrot[LNPE*l+:LNPE]),
        .out_lyb  (lc_lyb[AW*l+:AW]),
        .out_lmsk (lc_lmsk[NP*l+:NP])
      );
    end
  endgenerate

  // Both lists run in lockstep; list 1 is computed in P frames too and left unused there.
  assign fe_set_v                                         = cs_set_v[0];

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign src_ime_mb_ready                                 = (fe_st_q == FE_IDLE);
  assign ime_nbr_pq_valid                                 = fe_pqv_q;
  assign ime_nbr_pq_data                                  = fe_mbh_q;
  assign ime_nbr_pr_ready                                 = (fe_st_q == FE_RSP);
  assign ime_rfc_lease_valid                              = fe_lsv_q;
  assign ime_rfc_lease_data[FV_LSQ_TAG_LSB+:FV_LSQ_TAG_W] = fe_tag;
  assign ime_rfc_lease_data[FV_LSQ_POS_LSB+:FV_LSQ_POS_W] = fe_mbh_q[FV_MBH_POS_LSB+:FV_MBH_POS_W];
  assign ime_rfc_lease_data[FV_LSQ_MBX_LSB+:FV_LSQ_MBX_W] = fe_mbh_q[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  assign ime_rfc_lease_data[FV_LSQ_MBY_LSB+:FV_LSQ_MBY_W] = fe_mbh_q[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  assign rdy                                              = (fe_st_q == FE_RDY);
  assign mb_ifr                                           = fe_ifr;
  assign mb_bfr                                           = fe_bfr;
  assign mb_mbh                                           = fe_mbh_q;
  assign mb_slot                                          = fe_slot_q;
  assign mb_cur                                           = fe_cur_q;
  assign mb_pmv                                           = fe_pmv_q;
  assign mb_lambda                                        = fe_lam_q;
  assign state                                            = fe_st_q;

  wire fe_unused = &{1'b0, cs_set_v[1], cs_ctr_v[1], src_ime_mb_data, sch_ftab, ime_nbr_pr_data,
                     nbr_sb_me_nxt, fe_ent, CFG_FME_EN};

endmodule
