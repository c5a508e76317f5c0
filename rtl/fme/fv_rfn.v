// fv_rfn: refinement unit (stage 3, first half of the fme unit; doc/fme.rst, refinement).
// Function: takes the coarse-search record of an MB (two-entry FIFO), forms its windows
//   (fv_rfn_pred, fv_rfn_setup), claims a half of the rfn-to-fme buffer, copies the MB's source
//   slot into the half and the current-MB array, loads each window's 32 x 32 region from the
//   belt into the half and an aligned shadow (fv_rfn_load), evaluates the 35 positions of every
//   window at one per cycle (fv_rfn_arr, fv_rfn_tree, fv_rfn_mvc), keeps the best position and
//   its neighbor costs per partition and list (fv_rfn_best), filters the two partition types
//   and writes the result entries (fv_rfn_res), then hands the half over with the FV_RFH
//   header.
// Latency: from the admission of an MB with W windows to its header, about
//   26 + 35 W + 19 + (9 or 18) cycles with the belt answering at once (doc/fme.rst, cycles);
//   the MB interval in steady state is 35 W + 20 cycles when fme keeps a half free.
// Handshakes: ime_rfn_rec and rfn_fme_hdr streams and rfn_rfc_brd as doc/interfaces.rst; the
//   src_rfn read port and release event; rfn_fme_wr (source words), rfn_fme_bw (region blocks)
//   and rfn_fme_rw (result entries) buffer writes and rfn_fme_rel as the stage handoff, with
//   the producer rule of doc/fme.rst (the next half may be written while the free count is 2).
// Reset: rst_n resets control (states, valids, counters); datapath registers load with enables.
module fv_rfn #(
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
  parameter integer FME_EN           = 1
) (
  clk,
  rst_n,
  ime_rfn_rec_valid,
  ime_rfn_rec_ready,
  ime_rfn_rec_data,
  src_rfn_rd_en,
  src_rfn_rd_slot,
  src_rfn_rd_addr,
  src_rfn_rd_data,
  src_rfn_rel_valid,
  src_rfn_rel_slot,
  rfn_rfc_brd_valid,
  rfn_rfc_brd_ready,
  rfn_rfc_brd_data,
  rfn_rfc_brd_rvalid,
  rfn_rfc_brd_rdata,
  rfn_fme_wr_en,
  rfn_fme_wr_half,
  rfn_fme_wr_addr,
  rfn_fme_wr_data,
  rfn_fme_bw_en,
  rfn_fme_bw_half,
  rfn_fme_bw_addr,
  rfn_fme_bw_data,
  rfn_fme_rw_en,
  rfn_fme_rw_half,
  rfn_fme_rw_addr,
  rfn_fme_rw_data,
  rfn_fme_hdr_valid,
  rfn_fme_hdr_ready,
  rfn_fme_hdr_data,
  rfn_fme_rel
);

  // Configuration constants under their CFG_* names for the derived-value include; rfn reads
  // the size, search-range and bank values only.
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

  // Region block buffer of the rfn-to-fme handoff (doc/fme.rst, handoff; proposed for
  // fv_if.vh): words of one block read, region r block (bx, by) at r NB + NBS by + bx
  localparam integer RFN_BW_NBS = FV_REGION_SIDE / FV_RD_BLK;  // blocks per side (2 / 4)
  localparam integer RFN_BW_NB = RFN_BW_NBS * RFN_BW_NBS;  // blocks per region (4 / 16)
  localparam integer RFN_BW_AW = 6;  // word address (16 / 64 words per half)
  // Source buffer of the handoff: FV_SRCW layout from word 0 (proposed FV_RFB map)
  localparam integer RFN_SB_AW = FV_SRCW_AW;

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Coarse search to refinement
  input wire ime_rfn_rec_valid;  // record offered
  output wire ime_rfn_rec_ready;  // FIFO has room
  input wire [FV_IRC_W-1:0] ime_rfn_rec_data;  // FV_IRC record
  // Source queue read port and release
  output reg src_rfn_rd_en;  // slot read strobe
  output reg [FV_SRC_SLOT_W-1:0] src_rfn_rd_slot;  // slot
  output reg [FV_SRCW_AW-1:0] src_rfn_rd_addr;  // word, FV_SRCW layout
  input wire [FV_BUF_W-1:0] src_rfn_rd_data;  // word, FV_SRC_RD_LAT cycles after rd_en
  output reg src_rfn_rel_valid;  // event: slot copied
  output reg [FV_SRC_SLOT_W-1:0] src_rfn_rel_slot;  // slot released
  // Belt block reads
  output wire rfn_rfc_brd_valid;  // request
  input wire rfn_rfc_brd_ready;
  output wire [FV_BRQ_W-1:0] rfn_rfc_brd_data;  // FV_BRQ record
  input wire rfn_rfc_brd_rvalid;  // response, in request order
  input wire [FV_BRD_W-1:0] rfn_rfc_brd_rdata;  // pixel (i, j) at [8 (FV_RD_BLK j + i) +: 8]
  // Handoff to fme: source words
  output reg rfn_fme_wr_en;  // source buffer write strobe
  output reg rfn_fme_wr_half;  // half
  output reg [RFN_SB_AW-1:0] rfn_fme_wr_addr;  // word, FV_SRCW layout
  output reg [FV_BUF_W-1:0] rfn_fme_wr_data;  // 16 bytes
  // Handoff to fme: region blocks
  output wire rfn_fme_bw_en;  // region buffer write strobe
  output wire rfn_fme_bw_half;  // half
  output wire [RFN_BW_AW-1:0] rfn_fme_bw_addr;  // word r NB + NBS by + bx
  output wire [FV_BRD_W-1:0] rfn_fme_bw_data;  // one block, as read from the belt
  // Handoff to fme: result entries
  output wire rfn_fme_rw_en;  // result RAM write strobe
  output wire rfn_fme_rw_half;  // half
  output wire [FV_RFR_AW-1:0] rfn_fme_rw_addr;  // entry 9 l + PIDX
  output wire [FV_RFR_W-1:0] rfn_fme_rw_data;  // FV_RFR record
  // Handoff to fme: header and release
  output reg rfn_fme_hdr_valid;  // header offered
  input wire rfn_fme_hdr_ready;
  output reg [FV_RFH_W-1:0] rfn_fme_hdr_data;  // FV_RFH record
  input wire rfn_fme_rel;  // fme releases its oldest half

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  generate
    if (FV_CFG_ERR != 0 || (FV_RD_BLK != 16 && FV_RD_BLK != 8) || FV_NREGION != 4 ||
        FV_RFR_AW != 5 || 4 * RFN_BW_NB > (1 << RFN_BW_AW) || FV_MV_W != 14 ||
        FV_COST_W != 20 || FV_PIX_X_W != FV_PIX_Y_W || CFG_P_SR_X > 1024 ||
        CFG_P_SR_Y > 1024) begin : g_bad_cfg
      initial $fatal(1, "fv_rfn: unsupported configuration");
    end
  endgenerate

  localparam integer INFO_W = 11;  // position information word (fv_rfn_arr)

  // ---------------------------------------------------------------------------------------------
  // Record FIFO and field decode
  // ---------------------------------------------------------------------------------------------
  // The predictor candidate is formed as the record enters and stored beside it
  localparam integer RQ_W = FV_IRC_W + 24;
  wire [        23:0] in_pred;
  wire                rq_valid;  // record at the FIFO head
  wire                rq_pop;
  wire [    RQ_W-1:0] rq_entry;
  wire [FV_IRC_W-1:0] rq_data = rq_entry[FV_IRC_W-1:0];
  wire [        23:0] rq_pred = rq_entry[FV_IRC_W+:24];
  wire [         1:0] rq_level;

  fv_rfn_pred #(
    .SRX(CFG_P_SR_X),
    .SRY(CFG_P_SR_Y)
  ) u_pred (
    .pmv0(ime_rfn_rec_data[FV_IRC_PMV_LSB+:FV_IRC_PMV_W]),
    .ctr0(ime_rfn_rec_data[FV_IRC_CTR_LSB+:FV_IRC_CTR_W]),
    .pred(in_pred)
  );

  fv_fifo_sync #(
    .WIDTH  (RQ_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_recq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ime_rfn_rec_valid),
    .in_ready (ime_rfn_rec_ready),
    .in_data  ({in_pred, ime_rfn_rec_data}),
    .out_valid(rq_valid),
    .out_ready(rq_pop),
    .out_data (rq_entry),
    .level    (rq_level)
  );

  wire [     FV_MBH_W-1:0] rq_mbh = rq_data[FV_IRC_MBH_LSB+:FV_MBH_W];
  wire [FV_SRC_SLOT_W-1:0] rq_slot = rq_data[FV_IRC_SLOT_LSB+:FV_IRC_SLOT_W];
  wire [              1:0] rq_luse = rq_data[FV_IRC_LUSE_LSB+:FV_IRC_LUSE_W];
  wire [             55:0] rq_pmv = rq_data[FV_IRC_PMV_LSB+:2*FV_IRC_PMV_W];
  wire [              3:0] rq_cvld = rq_data[FV_IRC_CVLD_LSB+:4];
  wire [            111:0] rq_cmv = rq_data[FV_IRC_CMV_LSB+:4*FV_IRC_CMV_W];

  wire [              2:0] su_nwin;
  wire [              3:0] su_list;
  wire [             47:0] su_cx;
  wire [             47:0] su_cy;

  fv_rfn_setup u_setup (
    .luse    (rq_luse),
    .pred    (rq_pred),
    .cvld    (rq_cvld),
    .cmv     (rq_cmv),
    .nwin    (su_nwin),
    .win_list(su_list),
    .win_cx  (su_cx),
    .win_cy  (su_cy)
  );

  // ---------------------------------------------------------------------------------------------
  // MB contexts (admitted, header not yet transferred) and the handoff halves
  // ---------------------------------------------------------------------------------------------
  reg [FV_MBH_W-1:0] cx_mbh[0:1];
  reg [1:0] cx_luse[0:1];
  reg [55:0] cx_pmv[0:1];
  reg cx_half[0:1];
  reg [2:0] cx_nwin[0:1];
  reg [3:0] cx_list[0:1];
  reg [47:0] cx_cx[0:1];
  reg [47:0] cx_cy[0:1];
  reg [1:0] cx_cpdone;  // source copy done, per context (control)
  reg cx_wp;  // next context written
  reg cx_rp;  // oldest context
  reg [1:0] cx_cnt;  // contexts held
  reg [1:0] hf_free;  // free count of the handoff
  reg hf_wh;  // half of the next header

  wire ld_busy;  // loader has windows left
  reg cp_busy;  // source copy pending or running
  wire adm = rq_valid & (cx_cnt != 2'd2) & (hf_free > cx_cnt) & ~ld_busy & ~cp_busy;
  wire adm_half = (cx_cnt == 2'd0) ? hf_wh : ~hf_wh;
  wire hdr_fire = rfn_fme_hdr_valid & rfn_fme_hdr_ready;
  assign rq_pop = adm;

  wire [FV_MBH_QP_W-1:0] rq_qp = rq_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W];
  wire [   FV_MBX_W-1:0] rq_mbx = rq_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire [   FV_MBY_W-1:0] rq_mby = rq_mbh[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];

  always @(posedge clk) begin
    if (adm) begin
      cx_mbh[cx_wp]  <= rq_mbh;
      cx_luse[cx_wp] <= rq_luse;
      cx_pmv[cx_wp]  <= rq_pmv;
      cx_half[cx_wp] <= adm_half;
      cx_nwin[cx_wp] <= su_nwin;
      cx_list[cx_wp] <= su_list;
      cx_cx[cx_wp]   <= su_cx;
      cx_cy[cx_wp]   <= su_cy;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_wp   <= 1'b0;
      cx_rp   <= 1'b0;
      cx_cnt  <= 2'd0;
      hf_free <= 2'd2;
      hf_wh   <= 1'b0;
    end else begin
      if (adm) cx_wp <= ~cx_wp;
      if (hdr_fire) begin
        cx_rp <= ~cx_rp;
        hf_wh <= ~hf_wh;
      end
      cx_cnt  <= cx_cnt + {1'b0, adm} - {1'b0, hdr_fire};
      hf_free <= hf_free + {1'b0, rfn_fme_rel} - {1'b0, hdr_fire};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Source copy: 24 words into the handoff half, luma rows also into the current-MB array
  // ---------------------------------------------------------------------------------------------
  localparam [1:0] CP_IDLE = 2'd0;
  localparam [1:0] CP_WAIT = 2'd1;  // waits for the current-MB array
  localparam [1:0] CP_RUN = 2'd2;  // issuing reads
  localparam [1:0] CP_TAIL = 2'd3;  // last read data in flight

  reg  [           1:0] cp_st;
  reg  [           4:0] cp_a;  // next word read
  reg                   cp_cur;  // the MB has windows: fill the current-MB array
  reg                   cp_ctx;  // context of the MB
  reg                   cp_half;
  reg                   cp_dv;  // read data valid this cycle
  reg  [FV_SRCW_AW-1:0] cp_da;  // its word
  reg                   cur_busy;  // array holds an MB whose positions are not all issued
  reg                   cur_rdy;  // array holds the next MB to evaluate
  wire                  arr_last;  // the MB's last position issues (fv_rfn_arr)
  wire                  arr_last_s1;  // the same, one cycle later (unused here)
  wire                  cp_go = (cp_st == CP_WAIT) & (~cp_cur | ~cur_busy);
  wire                  cp_rd = (cp_st == CP_RUN);
  wire                  cp_end = cp_dv & (cp_da == FV_SRCW_N[FV_SRCW_AW-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_st             <= CP_IDLE;
      cp_busy           <= 1'b0;
      cp_a              <= 5'd0;
      cp_dv             <= 1'b0;
      src_rfn_rd_en     <= 1'b0;
      src_rfn_rel_valid <= 1'b0;
      cx_cpdone         <= 2'b00;
    end else begin
      src_rfn_rel_valid <= 1'b0;
      cp_dv             <= src_rfn_rd_en;
      src_rfn_rd_en     <= cp_rd;
      case (cp_st)
        CP_IDLE: begin
          cp_a <= 5'd0;
          if (adm) begin
            cp_st   <= CP_WAIT;
            cp_busy <= 1'b1;
          end
        end
        CP_WAIT: if (cp_go) cp_st <= CP_RUN;
        CP_RUN: begin
          cp_a <= cp_a + 5'd1;
          if (cp_a == FV_SRCW_N[4:0] - 5'd1) cp_st <= CP_TAIL;
        end
        default: begin
          if (cp_end) begin
            cp_st             <= CP_IDLE;
            cp_busy           <= 1'b0;
            src_rfn_rel_valid <= 1'b1;
          end
        end
      endcase
      if (adm) cx_cpdone[cx_wp] <= 1'b0;
      if (cp_end) cx_cpdone[cp_ctx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (adm) begin
      cp_cur           <= (su_nwin != 3'd0);
      cp_ctx           <= cx_wp;
      cp_half          <= adm_half;
      src_rfn_rd_slot  <= rq_slot;
      src_rfn_rel_slot <= rq_slot;
    end
    if (cp_rd) src_rfn_rd_addr <= cp_a[FV_SRCW_AW-1:0];
    if (src_rfn_rd_en) cp_da <= src_rfn_rd_addr;
  end

  // Source words to the handoff, one cycle after the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rfn_fme_wr_en <= 1'b0;
    else rfn_fme_wr_en <= cp_dv;
  end

  always @(posedge clk) begin
    if (cp_dv) begin
      rfn_fme_wr_half <= cp_half;
      rfn_fme_wr_addr <= cp_da;
      rfn_fme_wr_data <= src_rfn_rd_data;
    end
  end

  wire cur_we = cp_dv & cp_cur & (cp_da < 5'd16);
  wire cur_full = cur_we & (cp_da == 5'd15);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_busy <= 1'b0;
      cur_rdy  <= 1'b0;
    end else begin
      if (cp_go && cp_cur) cur_busy <= 1'b1;
      else if (arr_last) cur_busy <= 1'b0;
      if (cur_full) cur_rdy <= 1'b1;
      else if (arr_last) cur_rdy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Region loads
  // ---------------------------------------------------------------------------------------------
  wire          shd_full;
  wire          shd_take;
  wire [3519:0] shd_data;
  wire [  11:0] shd_cx;
  wire [  11:0] shd_cy;
  wire          shd_list;
  wire [   1:0] shd_n;
  wire          shd_first_mb;
  wire          shd_last_mb;
  wire          shd_first_list;
  wire [  27:0] shd_pmv;
  wire [   5:0] shd_qp;

  fv_rfn_load #(
    .BLK  (FV_RD_BLK),
    .BRD_W(FV_BRD_W),
    .BRQ_W(FV_BRQ_W),
    .PPX_W(FV_PPX_W),
    .PPY_W(FV_PPY_W),
    .MBX_W(FV_MBX_W),
    .MBY_W(FV_MBY_W),
    .BWA_W(RFN_BW_AW)
  ) u_load (
    .clk           (clk),
    .rst_n         (rst_n),
    .st_valid      (adm),
    .st_nwin       (su_nwin),
    .st_list       (su_list),
    .st_cx         (su_cx),
    .st_cy         (su_cy),
    .st_mbx        (rq_mbx),
    .st_mby        (rq_mby),
    .st_pmv        (rq_pmv),
    .st_qp         (rq_qp),
    .st_half       (adm_half),
    .ld_busy       (ld_busy),
    .brd_valid     (rfn_rfc_brd_valid),
    .brd_ready     (rfn_rfc_brd_ready),
    .brd_data      (rfn_rfc_brd_data),
    .brd_rvalid    (rfn_rfc_brd_rvalid),
    .brd_rdata     (rfn_rfc_brd_rdata),
    .bw_en         (rfn_fme_bw_en),
    .bw_half       (rfn_fme_bw_half),
    .bw_addr       (rfn_fme_bw_addr),
    .bw_data       (rfn_fme_bw_data),
    .shd_full      (shd_full),
    .shd_take      (shd_take),
    .shd_data      (shd_data),
    .shd_cx        (shd_cx),
    .shd_cy        (shd_cy),
    .shd_list      (shd_list),
    .shd_n         (shd_n),
    .shd_first_mb  (shd_first_mb),
    .shd_last_mb   (shd_last_mb),
    .shd_first_list(shd_first_list),
    .shd_pmv       (shd_pmv),
    .shd_qp        (shd_qp)
  );

  // ---------------------------------------------------------------------------------------------
  // Evaluation: array, SAD tree, MV cost, best per partition
  // ---------------------------------------------------------------------------------------------
  reg               cmp_busy;  // positions of an MB issued, its filter not done
  wire              res_busy;
  wire              res_filt_done;
  wire              mb_ok = cur_rdy & ~cmp_busy & (~shd_list | ~res_busy);

  wire              vld_s1;
  wire [    2047:0] ad_s1;
  wire [      27:0] mv_s1;
  wire [      27:0] pmv_s1;
  wire [       5:0] qp_s1;
  wire [INFO_W-1:0] info_s1;

  fv_rfn_arr #(
    .INFO_W(INFO_W)
  ) u_arr (
    .clk           (clk),
    .rst_n         (rst_n),
    .shd_full      (shd_full),
    .shd_data      (shd_data),
    .shd_cx        (shd_cx),
    .shd_cy        (shd_cy),
    .shd_list      (shd_list),
    .shd_n         (shd_n),
    .shd_first_mb  (shd_first_mb),
    .shd_last_mb   (shd_last_mb),
    .shd_first_list(shd_first_list),
    .shd_pmv       (shd_pmv),
    .shd_qp        (shd_qp),
    .mb_ok         (mb_ok),
    .shd_take      (shd_take),
    .cur_we        (cur_we),
    .cur_row       (cp_da[3:0]),
    .cur_data      (src_rfn_rd_data),
    .vld_s1        (vld_s1),
    .ad_s1         (ad_s1),
    .mv_s1         (mv_s1),
    .pmv_s1        (pmv_s1),
    .qp_s1         (qp_s1),
    .info_s1       (info_s1),
    .last_issue    (arr_last),
    .last_s1       (arr_last_s1)
  );

  wire         tr_vld_s5;
  wire [143:0] sad_s5;

  fv_rfn_tree u_tree (
    .clk   (clk),
    .rst_n (rst_n),
    .vld_s1(vld_s1),
    .ad_s1 (ad_s1),
    .vld_s5(tr_vld_s5),
    .sad_s5(sad_s5)
  );

  wire              mc_vld_s5;
  wire [      27:0] mv_s5;
  wire [      16:0] mvc_s5;
  wire [      15:0] dist_s5;
  wire [INFO_W-1:0] info_s5;

  fv_rfn_mvc #(
    .INFO_W(INFO_W)
  ) u_mvc (
    .clk    (clk),
    .rst_n  (rst_n),
    .vld_s1 (vld_s1),
    .mv_s1  (mv_s1),
    .pmv_s1 (pmv_s1),
    .qp_s1  (qp_s1),
    .info_s1(info_s1),
    .vld_s5 (mc_vld_s5),
    .mv_s5  (mv_s5),
    .mvc_s5 (mvc_s5),
    .dist_s5(dist_s5),
    .info_s5(info_s5)
  );

  wire [ 18*20-1:0] best_cost;
  wire [ 18*28-1:0] best_mv;
  wire [  18*2-1:0] best_n;
  wire [18*160-1:0] best_nc;
  wire              best_done;

  fv_rfn_best #(
    .INFO_W(INFO_W)
  ) u_best (
    .clk      (clk),
    .rst_n    (rst_n),
    .vld_s5   (tr_vld_s5),
    .sad_s5   (sad_s5),
    .mvc_s5   (mvc_s5),
    .dist_s5  (dist_s5),
    .mv_s5    (mv_s5),
    .info_s5  (info_s5),
    .best_cost(best_cost),
    .best_mv  (best_mv),
    .best_n   (best_n),
    .best_nc  (best_nc),
    .mb_done  (best_done)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_busy <= 1'b0;
    else if (arr_last) cmp_busy <= 1'b1;
    else if (res_filt_done) cmp_busy <= 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Mode filter, result writes, header
  // ---------------------------------------------------------------------------------------------
  reg done_pend;  // an MB's compares are done, its results not yet started
  wire res_done;  // last result entry written
  reg hdr_wait;  // results written, header being formed
  wire [FV_MBX_W-1:0] hdr_mbx = cx_mbh[cx_rp][FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire [FV_MBY_W-1:0] hdr_mby = cx_mbh[cx_rp][FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  wire [15:0] hdr_mbx16 = {{(12 - FV_MBX_W) {1'b0}}, hdr_mbx, 4'd0};
  wire [15:0] hdr_mby16 = {{(12 - FV_MBY_W) {1'b0}}, hdr_mby, 4'd0};
  wire rp_nowin = (cx_nwin[cx_rp] == 3'd0);
  // The oldest context's results start once the previous header is out (done, hdr_wait and
  // hdr_valid cover the cycles from the last result write to the header transfer)
  wire               res_start = ~res_busy & ~res_done & ~hdr_wait & ~rfn_fme_hdr_valid &
    (cx_cnt != 2'd0) & cx_cpdone[cx_rp] & (rp_nowin | done_pend);
  wire [1:0] res_typ0;
  wire [1:0] res_typ1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_pend <= 1'b0;
    else if (best_done) done_pend <= 1'b1;
    else if (res_start && !rp_nowin) done_pend <= 1'b0;
  end

  fv_rfn_res #(
    .RFR_W   (FV_RFR_W),
    .VLD_LSB (FV_RFR_VLD_LSB),
    .REG_LSB (FV_RFR_REG_LSB),
    .MV_LSB  (FV_RFR_MV_LSB),
    .COST_LSB(FV_RFR_COST_LSB),
    .NC_LSB  (FV_RFR_NC_LSB)
  ) u_res (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (res_start),
    .st_b     (cx_luse[cx_rp][1]),
    .st_nowin (rp_nowin),
    .st_half  (cx_half[cx_rp]),
    .busy     (res_busy),
    .best_cost(best_cost),
    .best_mv  (best_mv),
    .best_n   (best_n),
    .best_nc  (best_nc),
    .rw_en    (rfn_fme_rw_en),
    .rw_half  (rfn_fme_rw_half),
    .rw_addr  (rfn_fme_rw_addr),
    .rw_data  (rfn_fme_rw_data),
    .filt_done(res_filt_done),
    .done     (res_done),
    .typ0     (res_typ0),
    .typ1     (res_typ1)
  );

  // Region origins 4 floor((16 MBX + C.x - 6) / 4), 4 floor((16 MBY + C.y - 5) / 4) in pixels,
  // formed on 16 bits and cut to the coordinate width (FV_PIX_X_W = FV_PIX_Y_W, checked above)
  wire [FV_PIX_X_W-1:0] rg_x [0:3];
  wire [FV_PIX_Y_W-1:0] rg_y [0:3];
  wire [          31:0] rg_hi[0:3];  // bits above the coordinate width
  genvar gw;
  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : g_rg
      wire [11:0] c_x = cx_cx[cx_rp][12*gw+:12];
      wire [11:0] c_y = cx_cy[cx_rp][12*gw+:12];
      wire [15:0] s_x = hdr_mbx16 + {{4{c_x[11]}}, c_x} - 16'd6;
      wire [15:0] s_y = hdr_mby16 + {{4{c_y[11]}}, c_y} - 16'd5;
      assign rg_x[gw]  = {s_x[FV_PIX_X_W-1:2], 2'b00};
      assign rg_y[gw]  = {s_y[FV_PIX_Y_W-1:2], 2'b00};
      assign rg_hi[gw] = {s_x, s_y};
    end
  endgenerate

  // Header record of the oldest context
  reg     [FV_RFH_W-1:0] hdr_d;
  integer                r;
  always @(*) begin
    hdr_d                                            = {FV_RFH_W{1'b0}};
    hdr_d[FV_RFH_MBH_LSB+:FV_MBH_W]                  = cx_mbh[cx_rp];
    hdr_d[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W]            = cx_luse[cx_rp];
    hdr_d[FV_RFH_TYP_LSB+:FV_RFH_TYP_W]              = res_typ0;
    hdr_d[FV_RFH_TYP_LSB+FV_RFH_TYP_W+:FV_RFH_TYP_W] = res_typ1;
    hdr_d[FV_RFH_PMV_LSB+:2*FV_RFH_PMV_W]            = cx_pmv[cx_rp];
    for (r = 0; r < FV_NREGION; r = r + 1) begin
      if (cx_nwin[cx_rp] > r[2:0]) begin  // unused regions stay zero
        hdr_d[FV_RFH_RVLD_LSB+r]                        = 1'b1;
        hdr_d[FV_RFH_RLST_LSB+r]                        = cx_list[cx_rp][r];
        hdr_d[FV_RFH_RX_LSB+r*FV_RFH_RX_W+:FV_RFH_RX_W] = rg_x[r];
        hdr_d[FV_RFH_RY_LSB+r*FV_RFH_RY_W+:FV_RFH_RY_W] = rg_y[r];
      end
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfn_fme_hdr_valid <= 1'b0;
      hdr_wait          <= 1'b0;
    end else begin
      hdr_wait <= res_done;
      if (hdr_wait) rfn_fme_hdr_valid <= 1'b1;
      else if (hdr_fire) rfn_fme_hdr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hdr_wait) rfn_fme_hdr_data <= hdr_d;
  end

  // Deliberately unread: FIFO level (the FIFO's own ready is used), parts of the MB header
  wire rfn_unused = &{
    1'b0,
    rq_level,
    mc_vld_s5,
    arr_last_s1,
    rg_hi[0],
    rg_hi[1],
    rg_hi[2],
    rg_hi[3],
    rq_data[FV_IRC_CTR_LSB+:FV_IRC_CTR_N*FV_IRC_CTR_W],
    ime_rfn_rec_data[FV_IRC_CTR_LSB+FV_IRC_CTR_W+:FV_IRC_CTR_W],
    rq_data[FV_IRC_CCOST_LSB+:FV_IRC_CCOST_N*FV_IRC_CCOST_W]
  };

endmodule
