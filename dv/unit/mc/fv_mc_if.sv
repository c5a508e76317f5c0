// fv_mc_if: signals of fv_mc (doc/mc.rst, Ports of fv_mc; doc/interfaces.rst: mode decision to
// reconstruction, frame-parameter table lookup, belt read ports, lease interface, memory-port
// client interface, stage handoff) for the motion compensation testbench classes.
interface fv_mc_if;
  import fv_mc_ut_defs_pkg::*;
  // Mode decision's header stream to tq (driven by the md and tq models; mc observes it)
  logic                         md_valid;
  logic                         md_ready;
  logic [         FV_MDR_W-1:0] md_data;
  // Frame-parameter table
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [         FV_TAG_N-1:0] ftab_vld;
  // Belt block reads and the lease release
  logic                         brd_valid;
  logic                         brd_ready;
  logic [         FV_BRQ_W-1:0] brd_data;
  logic                         brd_rvalid;
  logic [         FV_BRD_W-1:0] brd_rdata;
  logic                         rel_valid;
  logic [         FV_LSR_W-1:0] rel_data;
  // Memory-port client CFETCH
  logic                         ar_valid;
  logic                         ar_ready;
  logic [         FV_MRQ_W-1:0] ar_data;
  logic                         r_valid;
  logic                         r_ready;
  logic [    FV_MEM_DATA_W-1:0] r_data;
  logic                         r_last;
  logic [        FV_MRSP_W-1:0] r_resp;
  // Prediction handoff to tq
  logic                         wr_en;
  logic                         wr_half;
  logic [       FV_SRCW_AW-1:0] wr_addr;
  logic [         FV_BUF_W-1:0] wr_data;
  logic                         hdr_valid;
  logic                         hdr_ready;
  logic [         FV_MBH_W-1:0] hdr_data;
  logic                         tq_rel;
  // md's chroma reads (not driven by this testbench: request valid held low)
  logic                         crd_valid;
  logic                         crd_ready;
  logic [            CRQ_W-1:0] crd_data;
  logic                         crd_rvalid;
  logic [            CRD_W-1:0] crd_rdata;
endinterface
