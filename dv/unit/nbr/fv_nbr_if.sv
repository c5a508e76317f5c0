// fv_nbr_if: signals of fv_nbr (doc/nbr.rst, ports; doc/interfaces.rst: frame-parameter table,
// MB command, neighbor context interface, neighbor scoreboard, memory-port clients colr and
// colw, frame done) for the neighbor-context testbench classes.
interface fv_nbr_if (
  input logic clk,
  input logic rst_n
);
  import fv_nbr_ut_defs_pkg::*;
  // Frame-parameter table
  logic [    FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [             FV_TAG_N-1:0] ftab_vld;
  // MB commands
  logic                             mbc_valid;
  logic                             mbc_ready;
  logic [             FV_MBH_W-1:0] mbc_data;
  // 16x16 predictor query and response (ime)
  logic                             pq_valid;
  logic                             pq_ready;
  logic [             FV_MBH_W-1:0] pq_data;
  logic                             pr_valid;
  logic                             pr_ready;
  logic [             FV_NPR_W-1:0] pr_data;
  // Context query and response (md)
  logic                             cq_valid;
  logic                             cq_ready;
  logic [             FV_MBH_W-1:0] cq_data;
  logic                             cr_valid;
  logic                             cr_ready;
  logic [             FV_NCR_W-1:0] cr_data;
  // MVP query and response (md)
  logic                             mq_valid;
  logic                             mq_ready;
  logic [             FV_NMQ_W-1:0] mq_data;
  logic                             mr_valid;
  logic                             mr_ready;
  logic [             FV_NMR_W-1:0] mr_data;
  // total_coeff query and response (tq)
  logic                             nq_valid;
  logic                             nq_ready;
  logic [             FV_MBH_W-1:0] nq_data;
  logic                             nr_valid;
  logic                             nr_ready;
  logic [             FV_NNR_W-1:0] nr_data;
  // Write-backs
  logic                             wm_valid;
  logic                             wm_ready;
  logic [             FV_NWM_W-1:0] wm_data;
  logic                             wc_valid;
  logic                             wc_ready;
  logic [             FV_NWC_W-1:0] wc_data;
  // Scoreboard, motion report, run done
  logic [FV_TAG_N*(FV_POS_W+1)-1:0] sb_me;
  logic [FV_TAG_N*(FV_POS_W+1)-1:0] sb_cf;
  logic                             mot_valid;
  logic [             FV_MOT_W-1:0] mot_data;
  logic                             done_valid;
  logic [             FV_TAG_W-1:0] done_tag;
  // Client colr
  logic                             ar_valid;
  logic                             ar_ready;
  logic [             FV_MRQ_W-1:0] ar_data;
  logic                             r_valid;
  logic                             r_ready;
  logic [        FV_MEM_DATA_W-1:0] r_data;
  logic                             r_last;
  logic [            FV_MRSP_W-1:0] r_resp;
  // Client colw
  logic                             aw_valid;
  logic                             aw_ready;
  logic [             FV_MRQ_W-1:0] aw_data;
  logic                             w_valid;
  logic                             w_ready;
  logic [        FV_MEM_DATA_W-1:0] w_data;
  logic [        FV_MEM_STRB_W-1:0] w_strb;
  logic                             w_last;
  logic                             b_valid;
  logic [            FV_MRSP_W-1:0] b_resp;
endinterface
