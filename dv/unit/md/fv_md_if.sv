// fv_md_if: signals of fv_md (doc/md.rst, Ports of fv_md; doc/interfaces.rst: fractional to
// mode decision, neighbor context interface, neighbor scoreboard, belt read ports, chroma reads
// for mode decision, mode decision to reconstruction, frame-parameter table lookup) for the
// mode-decision testbench classes.
interface fv_md_if;
  import fv_md_ut_defs_pkg::*;
  // Frame-parameter table
  logic [        FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [                 FV_TAG_N-1:0] ftab_vld;
  // fme to md handoff
  logic                                 fme_wr_en;
  logic                                 fme_wr_half;
  logic [                FV_FMB_AW-1:0] fme_wr_addr;
  logic [                 FV_BUF_W-1:0] fme_wr_data;
  logic                                 fme_rw_en;
  logic                                 fme_rw_half;
  logic [                FV_FMR_AW-1:0] fme_rw_addr;
  logic [                 FV_FMR_W-1:0] fme_rw_data;
  logic                                 fme_hdr_valid;
  logic                                 fme_hdr_ready;
  logic [                 FV_FMH_W-1:0] fme_hdr_data;
  logic                                 fme_rel;
  // Neighbor context: scoreboard, context, MVP, ME-final write-back
  logic [FV_TAG_N*(FV_POS_W + 1) - 1:0] sb_cf_nxt;
  logic                                 cq_valid;
  logic                                 cq_ready;
  logic [                 FV_MBH_W-1:0] cq_data;
  logic                                 cr_valid;
  logic                                 cr_ready;
  logic [                 FV_NCR_W-1:0] cr_data;
  logic                                 mq_valid;
  logic                                 mq_ready;
  logic [                 FV_NMQ_W-1:0] mq_data;
  logic                                 mr_valid;
  logic                                 mr_ready;
  logic [                 FV_NMR_W-1:0] mr_data;
  logic                                 wm_valid;
  logic                                 wm_ready;
  logic [                 FV_NWM_W-1:0] wm_data;
  // Belt block reads
  logic                                 brd_valid;
  logic                                 brd_ready;
  logic [                 FV_BRQ_W-1:0] brd_data;
  logic                                 brd_rvalid;
  logic [                 FV_BRD_W-1:0] brd_rdata;
  // Chroma reads through mc
  logic                                 crd_valid;
  logic                                 crd_ready;
  logic [                 MD_CRQ_W-1:0] crd_data;
  logic                                 crd_rvalid;
  logic [                 MD_CRD_W-1:0] crd_rdata;
  // md to tq handoff
  logic                                 tq_wr_en;
  logic                                 tq_wr_half;
  logic [                FV_MDB_AW-1:0] tq_wr_addr;
  logic [                 FV_BUF_W-1:0] tq_wr_data;
  logic                                 tq_hdr_valid;
  logic                                 tq_hdr_ready;
  logic [                 FV_MDR_W-1:0] tq_hdr_data;
  logic                                 tq_rel;
endinterface
