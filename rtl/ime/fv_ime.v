// fv_ime: coarse integer search unit (stage 2): predictor, search center, lease, subsampled
//   search of the P rhombus or the two B rectangles, best two candidates per list
//   (doc/algorithms-me.rst, coarse search; doc/ime.rst is this unit's page).
// Function: the front end (fv_ime_fe) takes the next MB from src, queries the 16x16 predictor
//   (again after the scoreboard wait when FIN is 0), acquires the lease and forms the clamped
//   center and scan constants of each list; the scan engine (fv_ime_scan, fv_ime_sarr, NPE
//   fv_ime_pe, fv_ime_tree) takes a prepared MB once the previous record is in the output
//   register. I-frame MBs take no query, lease or scan and pass with LUSE = 0.
// Latency: from the scan's first step to the cycle ime_rfn_rec_valid rises, both included, a P
//   MB takes (7 + SRD_LAT) + 9 + E + (8 + log2 NPE) cycles, a B MB (7 + SRD_LAT) + 9 + E per
//   list plus the same tail (E: evaluation cycles, doc/ime.rst, cycle count), when every read
//   request is taken at once; the MB interval is the same.
// Handshakes: streams src_ime_mb, ime_nbr_pq, ime_nbr_pr, ime_rfc_lease, ime_rfc_srd and
//   ime_rfn_rec as doc/interfaces.rst; srd responses SRD_LAT cycles after each transfer.
// Reset: rst_n resets control (states, valids, counters); datapath registers load with enables.
module fv_ime #(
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
  parameter integer SRD_LAT          = 1        // subsampled read latency of rfc, cycles (1 .. 8)
) (
  clk,
  rst_n,
  sch_ftab,
  sch_ftab_vld,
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
  ime_rfc_srd_valid,
  ime_rfc_srd_ready,
  ime_rfc_srd_data,
  ime_rfc_srd_rvalid,
  ime_rfc_srd_rdata,
  ime_rfn_rec_valid,
  ime_rfn_rec_ready,
  ime_rfn_rec_data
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

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t FV_FTB_W +: FV_FTB_W]
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid (not read: an MB's entry is valid)
  // Source queue: subsampled current MB
  input wire src_ime_mb_valid;  // MB offered
  output wire src_ime_mb_ready;  // front end idle
  input wire [FV_SUBMB_W-1:0] src_ime_mb_data;  // FV_SUBMB record
  // Neighbor scoreboard and predictor query
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_me_nxt;  // ME-final count per tag
  output wire ime_nbr_pq_valid;  // predictor query
  input wire ime_nbr_pq_ready;
  output wire [FV_MBH_W-1:0] ime_nbr_pq_data;  // MB header
  input wire ime_nbr_pr_valid;  // predictor response
  output wire ime_nbr_pr_ready;
  input wire [FV_NPR_W-1:0] ime_nbr_pr_data;  // FV_NPR record
  // Lease acquire
  output wire ime_rfc_lease_valid;  // acquire
  input wire ime_rfc_lease_ready;  // granted
  output wire [FV_LSQ_W-1:0] ime_rfc_lease_data;  // FV_LSQ record
  // Subsampled store read port
  output wire ime_rfc_srd_valid;  // request
  input wire ime_rfc_srd_ready;
  output wire [FV_SRQ_W-1:0] ime_rfc_srd_data;  // FV_SRQ record
  input wire ime_rfc_srd_rvalid;  // response, SRD_LAT cycles after the request transfer
  input wire [FV_SRD_W-1:0] ime_rfc_srd_rdata;  // element k at [48 k +: 48]
  // Coarse search to refinement
  output wire ime_rfn_rec_valid;  // record offered
  input wire ime_rfn_rec_ready;
  output wire [FV_IRC_W-1:0] ime_rfn_rec_data;  // FV_IRC record

  // ---------------------------------------------------------------------------------------------
  // Geometry and widths
  // ---------------------------------------------------------------------------------------------
  localparam integer NPE = CFG_IME_CAND;  // candidates per cycle
  localparam integer LNPE = FV_SUB_BANK_LOG2;
  localparam integer SX = CFG_P_SR_X / 4;  // ranges in grid units
  localparam integer SY = CFG_P_SR_Y / 4;
  localparam integer SXB = CFG_B_SR_X / 4;
  localparam integer SYB = CFG_B_SR_Y / 4;
  localparam integer GW = FV_MV_W - 4;  // signed grid MV component
  localparam integer AW = 14;  // signed absolute grid coordinate
  localparam integer EW = 9;  // signed stair index
  localparam integer PW = $clog2(SY + 4);  // pair index (pairs 0 .. SY + 2) and counts
  localparam integer NP = SY + 3;  // row pairs of the shift array
  localparam integer NR = 2 * SY + 4;  // shift array rows
  localparam integer CW = FV_COST_W;
  localparam integer DW = 16;  // |mvd.x| + |mvd.y|
  localparam integer KW = 1 + CW + DW + 2 * GW;  // candidate key
  localparam integer PE_LAT = 6;  // fv_ime_pe
  localparam integer CURW = FV_SUBMB_SUB_N * FV_SUBMB_SUB_W;  // subsampled current MB
  localparam integer PMVW = FV_NPR_PMV_N * FV_NPR_PMV_W;  // predictors of both lists
  localparam integer LAMW = 11;  // LAMBDA[QP]
  localparam integer TAPW = 10 * FV_SUB_PIX_W;  // one shift-array row: ten pixels
  localparam [KW-1:0] KEY_NONE = {KW{1'b1}};

  // Elaboration checks (doc/algorithms-me.rst, conventions; doc/ime.rst, parameters)
  generate
    if (CFG_P_SR_X != 2 * CFG_P_SR_Y || CFG_B_SR_X != 2 * CFG_B_SR_Y || CFG_P_SR_X % 4 != 0 ||
        CFG_P_SR_Y % 4 != 0 || CFG_B_SR_X % 4 != 0 || CFG_B_SR_Y % 4 != 0 ||
        (1 << LNPE) != NPE || NPE != FV_SUB_BANKS || FV_SPART_W != FV_SUB_WORD_W ||
        FV_SUB_WORD_W != 48 || FV_BELT_CFG_OK != 1 || FV_MBX_W > 10 || FV_MBY_W > 10 ||
        FV_MV2_W != 28 || FV_COST_W != 20 || SRD_LAT < 1 || SRD_LAT > 8) begin : g_bad_cfg
      $error("fv_ime: configuration violates the coarse-search constraints");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Front end: MB entry, frame entry, predictor query, lease, center and scan constants
  // ---------------------------------------------------------------------------------------------
  wire                     fe_rdy;
  wire                     fe_take;  // the scan engine takes the prepared MB
  wire                     fe_ifr;
  wire                     fe_bfr;
  wire [     FV_MBH_W-1:0] fe_mbh;
  wire [FV_SRC_SLOT_W-1:0] fe_slot;
  wire [         CURW-1:0] fe_cur;
  wire [         PMVW-1:0] fe_pmv;
  wire [         LAMW-1:0] fe_lam;
  wire [              2:0] fe_state;
  wire [         2*GW-1:0] cs_gx;
  wire [         2*GW-1:0] cs_gy;
  wire [              1:0] cs_par;
  wire [         2*AW-1:0] cs_m0;
  wire [         2*AW-1:0] cs_klo;
  wire [     2*(PW+1)-1:0] cs_kb;
  wire [         2*PW-1:0] cs_jblo;
  wire [         2*PW-1:0] cs_jbhi;
  wire [         2*EW-1:0] cs_e0;
  wire [              7:0] cs_w4;
  wire [         2*PW-1:0] cs_upj;
  wire [         2*PW-1:0] cs_upn;
  wire [         2*PW-1:0] cs_loj;
  wire [         2*PW-1:0] cs_lon;
  wire [         2*AW-1:0] cs_llo;
  wire [         2*AW-1:0] cs_lhi;
  wire [         2*AW-1:0] cs_ylo;
  wire [         2*AW-1:0] cs_yhi;
  wire [         2*AW-1:0] cs_uspx;
  wire [       2*LNPE-1:0] cs_urot;
  wire [         2*AW-1:0] cs_uyb;
  wire [         2*NP-1:0] cs_umsk;
  wire [         2*AW-1:0] cs_lspx;
  wire [       2*LNPE-1:0] cs_lrot;
  wire [         2*AW-1:0] cs_lyb;
  wire [         2*NP-1:0] cs_lmsk;

  fv_ime_fe #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .P_SR_X          (CFG_P_SR_X),
    .P_SR_Y          (CFG_P_SR_Y),
    .B_SR_X          (CFG_B_SR_X),
    .B_SR_Y          (CFG_B_SR_Y),
    .IME_CAND        (CFG_IME_CAND),
    .RFC_BANKS       (CFG_RFC_BANKS),
    .BELT_BYTES      (CFG_BELT_BYTES),
    .P_BELT_ROWS     (CFG_P_BELT_ROWS),
    .P_BELT_COLS     (CFG_P_BELT_COLS),
    .B_BELT_ROWS     (CFG_B_BELT_ROWS),
    .B_BELT_COLS     (CFG_B_BELT_COLS),
    .GROUP_ROWS      (CFG_GROUP_ROWS),
    .GROUP_SKEW      (CFG_GROUP_SKEW),
    .ROWS_IN_TURN    (CFG_ROWS_IN_TURN),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .AXI_ID_W        (CFG_AXI_ID_W),
    .MAX_RD_OUT      (CFG_MAX_RD_OUT),
    .MAX_WR_OUT      (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT),
    .FME_EN          (CFG_FME_EN),
    .GW              (GW),
    .AW              (AW),
    .EW              (EW),
    .PW              (PW)
  ) u_fe (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (sch_ftab),
    .src_ime_mb_valid   (src_ime_mb_valid),
    .src_ime_mb_ready   (src_ime_mb_ready),
    .src_ime_mb_data    (src_ime_mb_data),
    .nbr_sb_me_nxt      (nbr_sb_me_nxt),
    .ime_nbr_pq_valid   (ime_nbr_pq_valid),
    .ime_nbr_pq_ready   (ime_nbr_pq_ready),
    .ime_nbr_pq_data    (ime_nbr_pq_data),
    .ime_nbr_pr_valid   (ime_nbr_pr_valid),
    .ime_nbr_pr_ready   (ime_nbr_pr_ready),
    .ime_nbr_pr_data    (ime_nbr_pr_data),
    .ime_rfc_lease_valid(ime_rfc_lease_valid),
    .ime_rfc_lease_ready(ime_rfc_lease_ready),
    .ime_rfc_lease_data (ime_rfc_lease_data),
    .rdy                (fe_rdy),
    .take               (fe_take),
    .mb_ifr             (fe_ifr),
    .mb_bfr             (fe_bfr),
    .mb_mbh             (fe_mbh),
    .mb_slot            (fe_slot),
    .mb_cur             (fe_cur),
    .mb_pmv             (fe_pmv),
    .mb_lambda          (fe_lam),
    .lc_gx              (cs_gx),
    .lc_gy              (cs_gy),
    .lc_par             (cs_par),
    .lc_m0              (cs_m0),
    .lc_klo             (cs_klo),
    .lc_kb              (cs_kb),
    .lc_jblo            (cs_jblo),
    .lc_jbhi            (cs_jbhi),
    .lc_e0              (cs_e0),
    .lc_w4              (cs_w4),
    .lc_upj             (cs_upj),
    .lc_upn             (cs_upn),
    .lc_loj             (cs_loj),
    .lc_lon             (cs_lon),
    .lc_llo             (cs_llo),
    .lc_lhi             (cs_lhi),
    .lc_ylo             (cs_ylo),
    .lc_yhi             (cs_yhi),
    .lc_uspx            (cs_uspx),
    .lc_urot            (cs_urot),
    .lc_uyb             (cs_uyb),
    .lc_umsk            (cs_umsk),
    .lc_lspx            (cs_lspx),
    .lc_lrot            (cs_lrot),
    .lc_lyb             (cs_lyb),
    .lc_lmsk            (cs_lmsk),
    .state              (fe_state)
  );

  // ---------------------------------------------------------------------------------------------
  // Scan engine: MB registers, scan controller, shift array, PEs, comparator tree
  // ---------------------------------------------------------------------------------------------
  localparam [1:0] EN_IDLE = 2'd0;  // waiting for a prepared MB
  localparam [1:0] EN_SCAN = 2'd1;  // scanning
  localparam [1:0] EN_TAIL = 2'd2;  // pipeline tail after the last evaluation cycle
  localparam [1:0] EN_OUT = 2'd3;  // record waiting for the output register

  reg  [              1:0] en_st_q;
  reg  [     FV_MBH_W-1:0] en_mbh_q;
  reg  [FV_SRC_SLOT_W-1:0] en_slot_q;
  reg  [         CURW-1:0] en_cur_q;
  reg  [         PMVW-1:0] en_pmv_q;
  reg  [         2*GW-1:0] en_gx_q;
  reg  [         2*GW-1:0] en_gy_q;
  reg  [         LAMW-1:0] en_lam_q;
  wire [   FV_FTYPE_W-1:0] en_ft = en_mbh_q[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire                     en_bfr = (en_ft == FV_FTYPE_B);
  wire                     en_pfr = (en_ft == FV_FTYPE_P);
  wire                     sc_busy;
  wire                     sc_done;
  wire                     sc_list;
  wire                     tr_fin;  // the running pair of tr_finl is final
  wire                     tr_finl;
  wire                     en_fin = tr_fin && (tr_finl == en_bfr);  // the MB's last list is final
  wire                     out_free;  // output register empty or emptied at this edge
  wire                     en_load;  // load the record into the output register

  assign fe_take = fe_rdy && (en_st_q == EN_IDLE) && !sc_busy;
  assign en_load = ((en_st_q == EN_TAIL) && en_fin && out_free) ||
                   ((en_st_q == EN_OUT) && out_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_st_q <= EN_IDLE;
    end else begin
      case (en_st_q)
        EN_IDLE: if (fe_take) en_st_q <= fe_ifr ? EN_OUT : EN_SCAN;
        EN_SCAN: if (sc_done) en_st_q <= EN_TAIL;
        EN_TAIL: if (en_fin) en_st_q <= out_free ? EN_IDLE : EN_OUT;
        default: if (out_free) en_st_q <= EN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fe_take) begin
      en_mbh_q  <= fe_mbh;
      en_slot_q <= fe_slot;
      en_cur_q  <= fe_cur;
      en_pmv_q  <= fe_pmv;
      en_gx_q   <= cs_gx;
      en_gy_q   <= cs_gy;
      en_lam_q  <= fe_lam;
    end
  end

  // Scan controller
  wire [    NPE-1:0] ev_act;
  wire [  2*NPE-1:0] ev_idx;
  wire [ NPE*GW-1:0] ev_gu;
  wire [ NPE*GW-1:0] ev_gv;
  wire               tr_ev;
  wire               tr_first;
  wire               tr_last;
  wire               sa_wr_en;
  wire [        1:0] sa_wr_slot;
  wire [   LNPE-1:0] sa_wr_rot;
  wire [     NP-1:0] sa_wr_pair_en;
  wire               sa_step;
  wire [        3:0] sa_qb;
  wire               sa_par;
  wire [NR*TAPW-1:0] sa_view;

  fv_ime_scan #(
    .NPE    (NPE),
    .LNPE   (LNPE),
    .SY     (SY),
    .SX     (SX),
    .SXB    (SXB),
    .SYB    (SYB),
    .GW     (GW),
    .AW     (AW),
    .EW     (EW),
    .PW     (PW),
    .SPX_W  (FV_SRQ_SPX_W),
    .SPY_W  (FV_SRQ_SPY_W),
    .SRQ_W  (FV_SRQ_W),
    .SRD_LAT(SRD_LAT)
  ) u_scan (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (fe_take && !fe_ifr),
    .st_bfr    (fe_bfr),
    .lc_gx     (cs_gx),
    .lc_gy     (cs_gy),
    .lc_par    (cs_par),
    .lc_m0     (cs_m0),
    .lc_klo    (cs_klo),
    .lc_kb     (cs_kb),
    .lc_jblo   (cs_jblo),
    .lc_jbhi   (cs_jbhi),
    .lc_e0     (cs_e0),
    .lc_w4     (cs_w4),
    .lc_upj    (cs_upj),
    .lc_upn    (cs_upn),
    .lc_loj    (cs_loj),
    .lc_lon    (cs_lon),
    .lc_llo    (cs_llo),
    .lc_lhi    (cs_lhi),
    .lc_ylo    (cs_ylo),
    .lc_yhi    (cs_yhi),
    .lc_uspx   (cs_uspx),
    .lc_urot   (cs_urot),
    .lc_uyb    (cs_uyb),
    .lc_umsk   (cs_umsk),
    .lc_lspx   (cs_lspx),
    .lc_lrot   (cs_lrot),
    .lc_lyb    (cs_lyb),
    .lc_lmsk   (cs_lmsk),
    .busy      (sc_busy),
    .done      (sc_done),
    .list      (sc_list),
    .req_valid (ime_rfc_srd_valid),
    .req_ready (ime_rfc_srd_ready),
    .req_data  (ime_rfc_srd_data),
    .rvalid    (ime_rfc_srd_rvalid),
    .wr_en     (sa_wr_en),
    .wr_slot   (sa_wr_slot),
    .wr_rot    (sa_wr_rot),
    .wr_pair_en(sa_wr_pair_en),
    .step      (sa_step),
    .qb        (sa_qb),
    .par       (sa_par),
    .ev_act    (ev_act),
    .ev_idx    (ev_idx),
    .ev_gu     (ev_gu),
    .ev_gv     (ev_gv),
    .tr_ev     (tr_ev),
    .tr_first  (tr_first),
    .tr_last   (tr_last)
  );

  fv_ime_sarr #(
    .NPE (NPE),
    .LNPE(LNPE),
    .SY  (SY)
  ) u_sarr (
    .clk       (clk),
    .wr_en     (sa_wr_en),
    .wr_slot   (sa_wr_slot),
    .wr_rot    (sa_wr_rot),
    .wr_pair_en(sa_wr_pair_en),
    .wr_data   (ime_rfc_srd_rdata),
    .step      (sa_step),
    .qb        (sa_qb),
    .par       (sa_par),
    .view      (sa_view)
  );

  // Processing elements
  wire [NPE*KW-1:0] pe_keys;
  genvar p;
  generate
    for (p = 0; p < NPE; p = p + 1) begin : g_pe
      fv_ime_pe #(
        .NPE (NPE),
        .SY  (SY),
        .PIDX(p),
        .GW  (GW),
        .KW  (KW)
      ) u_pe (
        .clk    (clk),
        .rst_n  (rst_n),
        .ev_act (ev_act[p]),
        .ev_idx (ev_idx[2*p+:2]),
        .ev_gu  (ev_gu[GW*p+:GW]),
        .ev_gv  (ev_gv[GW*p+:GW]),
        .ev_list(sc_list),
        .pmv    (en_pmv_q),
        .lambda (en_lam_q),
        .cur    (en_cur_q),
        .view   (sa_view),
        .key_out(pe_keys[KW*p+:KW])
      );
    end
  endgenerate

  wire [4*KW-1:0] tr_best;

  fv_ime_tree #(
    .NPE   (NPE),
    .LNPE  (LNPE),
    .KW    (KW),
    .PE_LAT(PE_LAT)
  ) u_tree (
    .clk     (clk),
    .rst_n   (rst_n),
    .ev      (tr_ev),
    .ev_list (sc_list),
    .ev_first(tr_first),
    .ev_last (tr_last),
    .keys    (pe_keys),
    .best    (tr_best),
    .fin     (tr_fin),
    .fin_list(tr_finl)
  );

  // ---------------------------------------------------------------------------------------------
  // Record to refinement (output register)
  // ---------------------------------------------------------------------------------------------
  reg                 rec_valid_q;
  reg  [FV_IRC_W-1:0] rec_data_q;
  wire [FV_IRC_W-1:0] rec_nxt;
  wire [FV_NLIST-1:0] rec_luse = {en_bfr, en_bfr || en_pfr};
  localparam [3:0] MV_FRAC0 = 4'd0;  // grid units to quarter-pel: four zero bits

  assign out_free                                = !rec_valid_q || ime_rfn_rec_ready;

  assign rec_nxt[FV_IRC_MBH_LSB+:FV_IRC_MBH_W]   = en_mbh_q;
  assign rec_nxt[FV_IRC_SLOT_LSB+:FV_IRC_SLOT_W] = en_slot_q;
  assign rec_nxt[FV_IRC_LUSE_LSB+:FV_IRC_LUSE_W] = rec_luse;
  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_rec
      wire [GW-1:0] gx = en_gx_q[GW*l+:GW];
      wire [GW-1:0] gy = en_gy_q[GW*l+:GW];
      assign rec_nxt[FV_IRC_PMV_LSB+l*FV_IRC_PMV_W+:FV_IRC_PMV_W] =
          rec_luse[l] ? en_pmv_q[FV_MV2_W*l+:FV_MV2_W] : {FV_IRC_PMV_W{1'b0}};
      assign rec_nxt[FV_IRC_CTR_LSB+l*FV_IRC_CTR_W+:FV_IRC_CTR_W] =
          rec_luse[l] ? {gy, MV_FRAC0, gx, MV_FRAC0} : {FV_IRC_CTR_W{1'b0}};
    end
    for (p = 0; p < 4; p = p + 1) begin : g_cand
      // BEST2 is empty only for a window of one candidate: it then repeats BEST1.
      wire [KW-1:0] kraw = tr_best[KW*p+:KW];
      wire [KW-1:0] kbst = tr_best[KW*(p&2)+:KW];
      wire [KW-1:0] key = ((p % 2 == 1) && (kraw == KEY_NONE)) ? kbst : kraw;
      wire          cuse = rec_luse[p/2];
      wire [GW-1:0] kgv = {~key[2*GW-1], key[2*GW-2:GW]};
      wire [GW-1:0] kgu = {~key[GW-1], key[GW-2:0]};
      assign rec_nxt[FV_IRC_CVLD_LSB+p*FV_IRC_CVLD_W+:FV_IRC_CVLD_W] = cuse;
      assign rec_nxt[FV_IRC_CMV_LSB+p*FV_IRC_CMV_W+:FV_IRC_CMV_W] =
          cuse ? {kgv, MV_FRAC0, kgu, MV_FRAC0} : {FV_IRC_CMV_W{1'b0}};
      assign rec_nxt[FV_IRC_CCOST_LSB+p*FV_IRC_CCOST_W+:FV_IRC_CCOST_W] =
          cuse ? key[KW-2-:CW] : {CW{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_valid_q <= 1'b0;
    else if (en_load) rec_valid_q <= 1'b1;
    else if (ime_rfn_rec_ready) rec_valid_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (en_load) rec_data_q <= rec_nxt;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign ime_rfn_rec_valid = rec_valid_q;
  assign ime_rfn_rec_data  = rec_data_q;

  wire ime_unused = &{1'b0, sch_ftab_vld, fe_state, CFG_FME_EN};

endmodule
