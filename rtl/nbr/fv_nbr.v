// fv_nbr: neighbor context and motion-vector prediction (doc/nbr.rst; interfaces of
//   doc/interfaces.rst, neighbor context interface and neighbor scoreboard).
// Function: keeps the bottom data of each MB column and the left and diagonal data of each
//   group row (fv_nbr_store), answers the 16x16 predictor, context, MVP and total_coeff
//   queries (fv_nbr_qry with fv_nbr_mvp: clause 8.4.1.3, P_Skip of clause 8.4.1.1, spatial
//   direct of clause 8.4.1.2.2), publishes the ME-final and coding-final scoreboard counters
//   and the motion reports, reads the colocated records of B frames (fv_nbr_colr) and writes
//   those of I and P frames with the run-done events (fv_nbr_colw).
// Latency: query transfer at edge t, response valid from edge t + 4 at the earliest;
//   write-back transfer at edge t, applied and published at edge t + 2.
// Handshakes: every stream valid/ready with valid, data and ready from registers; the
//   scoreboard counters are registers; nbr_sch_mot and nbr_sch_done are one-cycle events;
//   the memory clients follow doc/interfaces.rst (mem_colr_r_ready is constant 1).
// Reset: rst_n (active low, asynchronous) clears all control state; storage is not reset and
//   is read only for available neighbors.
module fv_nbr #(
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
  parameter integer FRAMES_IN_FLIGHT = 4
) (
  clk,
  rst_n,
  sch_ftab,
  sch_ftab_vld,
  sch_nbr_mbc_valid,
  sch_nbr_mbc_ready,
  sch_nbr_mbc_data,
  ime_nbr_pq_valid,
  ime_nbr_pq_ready,
  ime_nbr_pq_data,
  ime_nbr_pr_valid,
  ime_nbr_pr_ready,
  ime_nbr_pr_data,
  md_nbr_cq_valid,
  md_nbr_cq_ready,
  md_nbr_cq_data,
  md_nbr_cr_valid,
  md_nbr_cr_ready,
  md_nbr_cr_data,
  md_nbr_mq_valid,
  md_nbr_mq_ready,
  md_nbr_mq_data,
  md_nbr_mr_valid,
  md_nbr_mr_ready,
  md_nbr_mr_data,
  tq_nbr_nq_valid,
  tq_nbr_nq_ready,
  tq_nbr_nq_data,
  tq_nbr_nr_valid,
  tq_nbr_nr_ready,
  tq_nbr_nr_data,
  md_nbr_wm_valid,
  md_nbr_wm_ready,
  md_nbr_wm_data,
  tq_nbr_wc_valid,
  tq_nbr_wc_ready,
  tq_nbr_wc_data,
  nbr_sb_me_nxt,
  nbr_sb_cf_nxt,
  nbr_sch_mot_valid,
  nbr_sch_mot_data,
  nbr_sch_done_valid,
  nbr_sch_done_tag,
  colr_mem_ar_valid,
  colr_mem_ar_ready,
  colr_mem_ar_data,
  mem_colr_r_valid,
  mem_colr_r_ready,
  mem_colr_r_data,
  mem_colr_r_last,
  mem_colr_r_resp,
  colw_mem_aw_valid,
  colw_mem_aw_ready,
  colw_mem_aw_data,
  colw_mem_w_valid,
  colw_mem_w_ready,
  colw_mem_w_data,
  colw_mem_w_strb,
  colw_mem_w_last,
  mem_colw_b_valid,
  mem_colw_b_resp
);

  // Configuration constants under their CFG_* names for the derived-value include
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

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Frame-parameter table (sch)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t * FV_FTB_W +: FV_FTB_W]
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // bit t: entry t valid (bound checker only)
  // MB commands (sch)
  input wire sch_nbr_mbc_valid;  // command offered
  output wire sch_nbr_mbc_ready;  // nbr takes it
  input wire [FV_MBH_W-1:0] sch_nbr_mbc_data;  // MB header
  // 16x16 predictor query and response (ime)
  input wire ime_nbr_pq_valid;  // query offered
  output wire ime_nbr_pq_ready;  // nbr takes it
  input wire [FV_MBH_W-1:0] ime_nbr_pq_data;  // MB header
  output wire ime_nbr_pr_valid;  // response offered
  input wire ime_nbr_pr_ready;  // ime takes it
  output wire [FV_NPR_W-1:0] ime_nbr_pr_data;  // record FV_NPR
  // Context query and response (md)
  input wire md_nbr_cq_valid;  // query offered
  output wire md_nbr_cq_ready;  // nbr takes it
  input wire [FV_MBH_W-1:0] md_nbr_cq_data;  // MB header
  output wire md_nbr_cr_valid;  // response offered
  input wire md_nbr_cr_ready;  // md takes it
  output wire [FV_NCR_W-1:0] md_nbr_cr_data;  // record FV_NCR
  // MVP query and response (md)
  input wire md_nbr_mq_valid;  // query offered
  output wire md_nbr_mq_ready;  // nbr takes it
  input wire [FV_NMQ_W-1:0] md_nbr_mq_data;  // record FV_NMQ
  output wire md_nbr_mr_valid;  // response offered
  input wire md_nbr_mr_ready;  // md takes it
  output wire [FV_NMR_W-1:0] md_nbr_mr_data;  // record FV_NMR
  // total_coeff query and response (tq)
  input wire tq_nbr_nq_valid;  // query offered
  output wire tq_nbr_nq_ready;  // nbr takes it
  input wire [FV_MBH_W-1:0] tq_nbr_nq_data;  // MB header
  output wire tq_nbr_nr_valid;  // response offered
  input wire tq_nbr_nr_ready;  // tq takes it
  output wire [FV_NNR_W-1:0] tq_nbr_nr_data;  // record FV_NNR
  // Write-backs (md, tq)
  input wire md_nbr_wm_valid;  // ME-final write-back offered
  output wire md_nbr_wm_ready;  // nbr takes it
  input wire [FV_NWM_W-1:0] md_nbr_wm_data;  // record FV_NWM
  input wire tq_nbr_wc_valid;  // coding-final write-back offered
  output wire tq_nbr_wc_ready;  // nbr takes it
  input wire [FV_NWC_W-1:0] tq_nbr_wc_data;  // record FV_NWC
  // Scoreboard (ime, md, tq)
  output wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_me_nxt;  // 1 + POS of the latest ME-final
  output wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // 1 + POS of the latest coding-final
  // Motion reports and run done (sch)
  output wire nbr_sch_mot_valid;  // event: coding-final write-back of a P or B frame
  output wire [FV_MOT_W-1:0] nbr_sch_mot_data;  // record FV_MOT
  output wire nbr_sch_done_valid;  // event: all colocated writes of the run acknowledged
  output wire [FV_TAG_W-1:0] nbr_sch_done_tag;  // the run's tag
  // Client colr (mem)
  output wire colr_mem_ar_valid;  // read request offered
  input wire colr_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] colr_mem_ar_data;  // request record FV_MRQ
  input wire mem_colr_r_valid;  // read beat
  output wire mem_colr_r_ready;  // constant 1
  input wire [FV_MEM_DATA_W-1:0] mem_colr_r_data;  // beat data
  input wire mem_colr_r_last;  // last beat
  input wire [FV_MRSP_W-1:0] mem_colr_r_resp;  // response code (bound checker only)
  // Client colw (mem)
  output wire colw_mem_aw_valid;  // write request offered
  input wire colw_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] colw_mem_aw_data;  // request record FV_MRQ
  output wire colw_mem_w_valid;  // data beat offered
  input wire colw_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] colw_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] colw_mem_w_strb;  // byte strobes, all ones
  output wire colw_mem_w_last;  // last beat
  input wire mem_colw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_colw_b_resp;  // response code

  // Storage fields and internal hand-offs (widths of fv_nbr_store)
  localparam integer EL_W = FV_REFIDX_W + FV_MV2_W;

  wire                   str_busy;  // a write-back owns the storage
  wire                   str_rd_en;  // query read of the storage
  wire [   FV_MBX_W-1:0] str_rd_mbx;
  wire [  FV_GROW_W-1:0] str_rd_grow;
  wire [     4*EL_W-1:0] str_a_mot;
  wire [ 4*FV_I4M_W-1:0] str_a_i4m;
  wire                   str_a_pcm;
  wire [ 8*FV_NNZ_W-1:0] str_a_nnz;
  wire [16*FV_PIX_W-1:0] str_a_ey;
  wire [ 8*FV_PIX_W-1:0] str_a_ecb;
  wire [ 8*FV_PIX_W-1:0] str_a_ecr;
  wire [     4*EL_W-1:0] str_b_mot;
  wire [ 4*FV_I4M_W-1:0] str_b_i4m;
  wire                   str_b_pcm;
  wire [ 8*FV_NNZ_W-1:0] str_b_nnz;
  wire [16*FV_PIX_W-1:0] str_b_ey;
  wire [ 8*FV_PIX_W-1:0] str_b_ecb;
  wire [ 8*FV_PIX_W-1:0] str_b_ecr;
  wire [     2*EL_W-1:0] str_c_mot;
  wire                   str_c_pcm;
  wire [ 4*FV_PIX_W-1:0] str_c_ey;
  wire [     2*EL_W-1:0] str_d_mot;
  wire                   str_d_pcm;
  wire [   FV_PIX_W-1:0] str_d_y;
  wire [   FV_PIX_W-1:0] str_d_cb;
  wire [   FV_PIX_W-1:0] str_d_cr;
  wire                   str_cw_room;  // colocated record FIFO has room
  wire                   str_cw_valid;  // coding-final write-back applied
  wire [   FV_MBH_W-1:0] str_cw_mbh;
  wire [          127:0] str_cw_rec;
  wire                   str_mfo_valid;  // ME-final FIFO head (bound checker)
  wire [   FV_TAG_W-1:0] str_mfo_tag;
  wire [   FV_POS_W-1:0] str_mfo_pos;
  wire                   col_head_ok;  // colocated head record filled
  wire                   col_pop;  // colocated head popped
  wire [          127:0] col_rdata;  // popped record
  wire [   FV_TAG_W-1:0] col_head_tag;  // head slot identity (bound checker)
  wire [   FV_POS_W-1:0] col_head_pos;
  wire [            3:0] qry_gnt;  // query grant (bound checker)
  wire [ FV_TAG_N*4-1:0] cw_out_cnt;  // outstanding colocated writes per tag (checker)

  fv_nbr_store #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_store (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_nbr_wm_valid  (md_nbr_wm_valid),
    .md_nbr_wm_ready  (md_nbr_wm_ready),
    .md_nbr_wm_data   (md_nbr_wm_data),
    .tq_nbr_wc_valid  (tq_nbr_wc_valid),
    .tq_nbr_wc_ready  (tq_nbr_wc_ready),
    .tq_nbr_wc_data   (tq_nbr_wc_data),
    .nbr_sb_me_nxt    (nbr_sb_me_nxt),
    .nbr_sb_cf_nxt    (nbr_sb_cf_nxt),
    .nbr_sch_mot_valid(nbr_sch_mot_valid),
    .nbr_sch_mot_data (nbr_sch_mot_data),
    .str_busy         (str_busy),
    .str_rd_en        (str_rd_en),
    .str_rd_mbx       (str_rd_mbx),
    .str_rd_grow      (str_rd_grow),
    .str_a_mot        (str_a_mot),
    .str_a_i4m        (str_a_i4m),
    .str_a_pcm        (str_a_pcm),
    .str_a_nnz        (str_a_nnz),
    .str_a_ey         (str_a_ey),
    .str_a_ecb        (str_a_ecb),
    .str_a_ecr        (str_a_ecr),
    .str_b_mot        (str_b_mot),
    .str_b_i4m        (str_b_i4m),
    .str_b_pcm        (str_b_pcm),
    .str_b_nnz        (str_b_nnz),
    .str_b_ey         (str_b_ey),
    .str_b_ecb        (str_b_ecb),
    .str_b_ecr        (str_b_ecr),
    .str_c_mot        (str_c_mot),
    .str_c_pcm        (str_c_pcm),
    .str_c_ey         (str_c_ey),
    .str_d_mot        (str_d_mot),
    .str_d_pcm        (str_d_pcm),
    .str_d_y          (str_d_y),
    .str_d_cb         (str_d_cb),
    .str_d_cr         (str_d_cr),
    .str_cw_room      (str_cw_room),
    .str_cw_valid     (str_cw_valid),
    .str_cw_mbh       (str_cw_mbh),
    .str_cw_rec       (str_cw_rec),
    .str_mfo_valid    (str_mfo_valid),
    .str_mfo_tag      (str_mfo_tag),
    .str_mfo_pos      (str_mfo_pos)
  );

  fv_nbr_qry #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_qry (
    .clk             (clk),
    .rst_n           (rst_n),
    .ime_nbr_pq_valid(ime_nbr_pq_valid),
    .ime_nbr_pq_ready(ime_nbr_pq_ready),
    .ime_nbr_pq_data (ime_nbr_pq_data),
    .ime_nbr_pr_valid(ime_nbr_pr_valid),
    .ime_nbr_pr_ready(ime_nbr_pr_ready),
    .ime_nbr_pr_data (ime_nbr_pr_data),
    .md_nbr_cq_valid (md_nbr_cq_valid),
    .md_nbr_cq_ready (md_nbr_cq_ready),
    .md_nbr_cq_data  (md_nbr_cq_data),
    .md_nbr_cr_valid (md_nbr_cr_valid),
    .md_nbr_cr_ready (md_nbr_cr_ready),
    .md_nbr_cr_data  (md_nbr_cr_data),
    .md_nbr_mq_valid (md_nbr_mq_valid),
    .md_nbr_mq_ready (md_nbr_mq_ready),
    .md_nbr_mq_data  (md_nbr_mq_data),
    .md_nbr_mr_valid (md_nbr_mr_valid),
    .md_nbr_mr_ready (md_nbr_mr_ready),
    .md_nbr_mr_data  (md_nbr_mr_data),
    .tq_nbr_nq_valid (tq_nbr_nq_valid),
    .tq_nbr_nq_ready (tq_nbr_nq_ready),
    .tq_nbr_nq_data  (tq_nbr_nq_data),
    .tq_nbr_nr_valid (tq_nbr_nr_valid),
    .tq_nbr_nr_ready (tq_nbr_nr_ready),
    .tq_nbr_nr_data  (tq_nbr_nr_data),
    .nbr_sb_me_nxt   (nbr_sb_me_nxt),
    .nbr_sb_cf_nxt   (nbr_sb_cf_nxt),
    .str_busy        (str_busy),
    .str_rd_en       (str_rd_en),
    .str_rd_mbx      (str_rd_mbx),
    .str_rd_grow     (str_rd_grow),
    .str_a_mot       (str_a_mot),
    .str_a_i4m       (str_a_i4m),
    .str_a_pcm       (str_a_pcm),
    .str_a_nnz       (str_a_nnz),
    .str_a_ey        (str_a_ey),
    .str_a_ecb       (str_a_ecb),
    .str_a_ecr       (str_a_ecr),
    .str_b_mot       (str_b_mot),
    .str_b_i4m       (str_b_i4m),
    .str_b_pcm       (str_b_pcm),
    .str_b_nnz       (str_b_nnz),
    .str_b_ey        (str_b_ey),
    .str_b_ecb       (str_b_ecb),
    .str_b_ecr       (str_b_ecr),
    .str_c_mot       (str_c_mot),
    .str_c_pcm       (str_c_pcm),
    .str_c_ey        (str_c_ey),
    .str_d_mot       (str_d_mot),
    .str_d_pcm       (str_d_pcm),
    .str_d_y         (str_d_y),
    .str_d_cb        (str_d_cb),
    .str_d_cr        (str_d_cr),
    .col_head_ok     (col_head_ok),
    .col_pop         (col_pop),
    .col_rdata       (col_rdata),
    .qry_gnt         (qry_gnt)
  );

  fv_nbr_colr #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_colr (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_ftab         (sch_ftab),
    .sch_nbr_mbc_valid(sch_nbr_mbc_valid),
    .sch_nbr_mbc_ready(sch_nbr_mbc_ready),
    .sch_nbr_mbc_data (sch_nbr_mbc_data),
    .colr_mem_ar_valid(colr_mem_ar_valid),
    .colr_mem_ar_ready(colr_mem_ar_ready),
    .colr_mem_ar_data (colr_mem_ar_data),
    .mem_colr_r_valid (mem_colr_r_valid),
    .mem_colr_r_ready (mem_colr_r_ready),
    .mem_colr_r_data  (mem_colr_r_data),
    .mem_colr_r_last  (mem_colr_r_last),
    .col_head_ok      (col_head_ok),
    .col_pop          (col_pop),
    .col_rdata        (col_rdata),
    .col_head_tag     (col_head_tag),
    .col_head_pos     (col_head_pos)
  );

  fv_nbr_colw #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_colw (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_ftab          (sch_ftab),
    .str_cw_room       (str_cw_room),
    .str_cw_valid      (str_cw_valid),
    .str_cw_mbh        (str_cw_mbh),
    .str_cw_rec        (str_cw_rec),
    .colw_mem_aw_valid (colw_mem_aw_valid),
    .colw_mem_aw_ready (colw_mem_aw_ready),
    .colw_mem_aw_data  (colw_mem_aw_data),
    .colw_mem_w_valid  (colw_mem_w_valid),
    .colw_mem_w_ready  (colw_mem_w_ready),
    .colw_mem_w_data   (colw_mem_w_data),
    .colw_mem_w_strb   (colw_mem_w_strb),
    .colw_mem_w_last   (colw_mem_w_last),
    .mem_colw_b_valid  (mem_colw_b_valid),
    .mem_colw_b_resp   (mem_colw_b_resp),
    .nbr_sch_done_valid(nbr_sch_done_valid),
    .nbr_sch_done_tag  (nbr_sch_done_tag),
    .cw_out_cnt        (cw_out_cnt)
  );

  // Read by the bound checker only: table valid bits, read response codes (aborted and failed
  // reads are processed like any other, doc/architecture.rst, error handling) and the
  // internal signals the checker compares
  wire unused_top = ^{sch_ftab_vld, mem_colr_r_resp, str_mfo_valid, str_mfo_tag, str_mfo_pos,
                      col_head_tag, col_head_pos, qry_gnt, cw_out_cnt};

endmodule
