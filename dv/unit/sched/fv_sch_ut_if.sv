// fv_sch_ut_if: every port of fv_sch_cmd as one interface, driven and sampled by the testbench
// classes (register copies, memory-port client desc, pipeline consumers and reports).
interface fv_sch_ut_if
  import fv_sch_ut_defs_pkg::*;
(
  input logic clk,
  input logic rst_n
);
  localparam int NCH = CFG_NUM_CH;
  localparam int AW = FV_MEM_ADDR_W;
  // Register copies
  logic                         reg_en;
  logic                         reg_fme_en;
  logic                         reg_soft_rst;
  logic [                 15:0] reg_tdiv;
  logic                         reg_tdiv_wr;
  logic [              NCH-1:0] reg_ch_en;
  logic [              NCH-1:0] reg_abort;
  logic [              NCH-1:0] reg_class;
  logic [              NCH-1:0] reg_late_skip;
  logic [            NCH*8-1:0] reg_quantum;
  logic [           NCH*AW-1:0] reg_desc_base;
  logic [           NCH*16-1:0] reg_desc_size;
  logic [              NCH-1:0] reg_desc_size_wr;
  logic [           NCH*16-1:0] reg_desc_head;
  logic [           NCH*AW-1:0] reg_stg_base;
  logic [  NCH*FV_STG_SZ_W-1:0] reg_stg_size;
  logic [            NCH*5-1:0] reg_stg_cnt;
  logic [           NCH*AW-1:0] reg_save_base;
  logic [            NCH*8-1:0] reg_level;
  logic [            NCH*5-1:0] reg_cqpo;
  logic [            NCH*2-1:0] reg_slice_h;
  logic [            NCH*2-1:0] reg_rcm;
  logic [    NCH*FV_RING_W-1:0] reg_bs_size;
  logic [              NCH-1:0] reg_bs_size_wr;
  logic [              NCH-1:0] reg_err_clr;
  // Core-domain register values
  logic [                 31:0] stat_tick;
  logic                         stat_idle;
  logic [           NCH*16-1:0] stat_tail;
  logic [              NCH-1:0] stat_busy;
  logic [              NCH-1:0] stat_need_idr;
  logic [              NCH-1:0] stat_ring_stall;
  logic [              NCH-1:0] stat_desc_empty;
  logic [              NCH-1:0] stat_preempted;
  logic [            NCH*8-1:0] stat_last_status;
  logic [           NCH*16-1:0] stat_last_desc;
  logic [    NCH*FV_RING_W-1:0] stat_bs_wr_ptr;
  logic [           NCH*AW-1:0] stat_err_addr;
  logic [            NCH*4-1:0] stat_err_cli;
  logic [            NCH*2-1:0] stat_err_resp;
  logic [              NCH-1:0] stat_err_wr;
  logic [              NCH-1:0] stat_err_vld;
  logic [           NCH*32-1:0] stat_ref_bytes;
  logic [           NCH*16-1:0] stat_dl_miss;
  // Interrupt cause records
  logic                         ev_valid;
  logic                         ev_ready;
  logic [          FV_CH_W-1:0] ev_ch;
  logic [                  5:0] ev_cause;
  // Memory port, client desc
  logic                         ar_valid;
  logic                         ar_ready;
  logic [         FV_MRQ_W-1:0] ar_data;
  logic                         r_valid;
  logic                         r_ready;
  logic [    FV_MEM_DATA_W-1:0] r_data;
  logic                         r_last;
  logic [        FV_MRSP_W-1:0] r_resp;
  logic                         aw_valid;
  logic                         aw_ready;
  logic [         FV_MRQ_W-1:0] aw_data;
  logic                         w_valid;
  logic                         w_ready;
  logic [    FV_MEM_DATA_W-1:0] w_data;
  logic [    FV_MEM_STRB_W-1:0] w_strb;
  logic                         w_last;
  logic                         b_valid;
  logic [        FV_MRSP_W-1:0] b_resp;
  logic                         err_valid;
  logic                         err_ready;
  logic [        FV_MERR_W-1:0] err_data;
  // Frame-parameter table and aborts
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [         FV_TAG_N-1:0] ftab_vld;
  logic [         FV_TAG_N-1:0] sch_abort;
  // MB commands: index 0 src, 1 rfc, 2 nbr
  logic                         mbc_valid        [3];
  logic                         mbc_ready        [3];
  logic [         FV_MBH_W-1:0] mbc_data         [3];
  // src would take two MB commands in a row
  logic                         src_room2;
  // Group-start event
  logic                         grp_valid;
  logic                         grp_ready;
  logic [         FV_GRP_W-1:0] grp_data;
  // Rate control
  logic                         rq_valid;
  logic                         rq_ready;
  logic [         FV_RCQ_W-1:0] rq_data;
  logic                         qp_valid;
  logic                         qp_ready;
  logic [          FV_QP_W-1:0] qp_data;
  // Reports
  logic                         mot_valid;
  logic [         FV_MOT_W-1:0] mot_data;
  logic                         dbf_done_valid;
  logic [         FV_TAG_W-1:0] dbf_done_tag;
  logic                         nbr_done_valid;
  logic [         FV_TAG_W-1:0] nbr_done_tag;
  logic                         ovf_valid;
  logic [         FV_TAG_W-1:0] ovf_tag;
  logic                         free_valid;
  logic [          FV_CH_W-1:0] free_ch;
  logic [    FV_STG_SLOT_W-1:0] free_slot;
  logic                         sdn_valid;
  logic                         sdn_ready;
  logic [         FV_SDN_W-1:0] sdn_data;
  logic                         stall_valid;
  logic [          FV_CH_W-1:0] stall_ch;
  logic                         fill_valid;
  logic [         FV_TAG_W-1:0] fill_tag;
endinterface
