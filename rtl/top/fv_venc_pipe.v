// fv_venc_pipe: the MB pipeline of fv_venc (doc/architecture.rst, pipeline stages): reference
//   cache fv_rfc, coarse search fv_ime, refinement fv_rfn, fractional search fv_fme, mode
//   decision fv_md, neighbor context fv_nbr, motion compensation fv_mc, reconstruction
//   fv_tq_mb, deblocking fv_dbf, CAVLC fv_vlc and the NAL packer fv_nal, wired to each other as
//   doc/interfaces.rst states.
// Function: structure only; no logic of its own. Mode decision fv_md (stage 5) sits between
//   fme and tq; mc (stage 6a) observes md's header stream to tq and serves md's chroma reads.
// Latency: that of the units (their pages); the pipe adds no register.
// Handshakes: every interface as doc/interfaces.rst (MB command, group-start event, source
//   queue, belt read ports, lease, stage handoffs, neighbor context, row staging, rate
//   control, memory-port clients, abort and done events).
// Reset: rst_n (active low, asynchronous) goes to every unit unchanged.
module fv_venc_pipe #(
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
  // Clock and reset
  clk,
  rst_n,
  // Frame-parameter table and abort (sch)
  sch_ftab,
  sch_ftab_vld,
  sch_abort,
  // Register copies read by the packer (sch)
  sch_reg_ch_en,
  sch_reg_stg_cnt,
  sch_reg_bs_base,
  sch_reg_bs_size,
  sch_reg_bs_rd_ptr,
  sch_reg_bs_size_wr,
  // MB commands and group-start event (sch to rfc and nbr)
  sch_rfc_mbc_valid,
  sch_rfc_mbc_ready,
  sch_rfc_mbc_data,
  sch_nbr_mbc_valid,
  sch_nbr_mbc_ready,
  sch_nbr_mbc_data,
  sch_rfc_grp_valid,
  sch_rfc_grp_ready,
  sch_rfc_grp_data,
  // Source queue outputs (src to ime and rfn)
  src_ime_mb_valid,
  src_ime_mb_ready,
  src_ime_mb_data,
  src_rfn_rd_en,
  src_rfn_rd_slot,
  src_rfn_rd_addr,
  src_rfn_rd_data,
  src_rfn_rel_valid,
  src_rfn_rel_slot,
  // Coded sizes (vlc to rc)
  vlc_rc_sz_valid,
  vlc_rc_sz_data,
  // Reports to sch
  nbr_sch_mot_valid,
  nbr_sch_mot_data,
  dbf_sch_done_valid,
  dbf_sch_done_tag,
  nbr_sch_done_valid,
  nbr_sch_done_tag,
  vlc_sch_ovf_valid,
  vlc_sch_ovf_tag,
  nal_sch_free_valid,
  nal_sch_free_ch,
  nal_sch_free_slot,
  nal_sch_sdn_valid,
  nal_sch_sdn_ready,
  nal_sch_sdn_data,
  nal_sch_stall_valid,
  nal_sch_stall_ch,
  rfc_sch_fill_valid,
  rfc_sch_fill_tag,
  // Memory-port client fill (rfc)
  fill_mem_ar_valid,
  fill_mem_ar_ready,
  fill_mem_ar_data,
  mem_fill_r_valid,
  mem_fill_r_ready,
  mem_fill_r_data,
  mem_fill_r_last,
  mem_fill_r_resp,
  // Memory-port client cfetch (mc)
  cfetch_mem_ar_valid,
  cfetch_mem_ar_ready,
  cfetch_mem_ar_data,
  mem_cfetch_r_valid,
  mem_cfetch_r_ready,
  mem_cfetch_r_data,
  mem_cfetch_r_last,
  mem_cfetch_r_resp,
  // Memory-port client colr (nbr)
  colr_mem_ar_valid,
  colr_mem_ar_ready,
  colr_mem_ar_data,
  mem_colr_r_valid,
  mem_colr_r_ready,
  mem_colr_r_data,
  mem_colr_r_last,
  mem_colr_r_resp,
  // Memory-port client colw (nbr)
  colw_mem_aw_valid,
  colw_mem_aw_ready,
  colw_mem_aw_data,
  colw_mem_w_valid,
  colw_mem_w_ready,
  colw_mem_w_data,
  colw_mem_w_strb,
  colw_mem_w_last,
  mem_colw_b_valid,
  mem_colw_b_resp,
  // Memory-port client recw (dbf)
  recw_mem_aw_valid,
  recw_mem_aw_ready,
  recw_mem_aw_data,
  recw_mem_w_valid,
  recw_mem_w_ready,
  recw_mem_w_data,
  recw_mem_w_strb,
  recw_mem_w_last,
  mem_recw_b_valid,
  mem_recw_b_resp,
  // Memory-port client dbsv (dbf)
  dbsv_mem_ar_valid,
  dbsv_mem_ar_ready,
  dbsv_mem_ar_data,
  mem_dbsv_r_valid,
  mem_dbsv_r_ready,
  mem_dbsv_r_data,
  mem_dbsv_r_last,
  mem_dbsv_r_resp,
  dbsv_mem_aw_valid,
  dbsv_mem_aw_ready,
  dbsv_mem_aw_data,
  dbsv_mem_w_valid,
  dbsv_mem_w_ready,
  dbsv_mem_w_data,
  dbsv_mem_w_strb,
  dbsv_mem_w_last,
  mem_dbsv_b_valid,
  mem_dbsv_b_resp,
  // Memory-port client stgw (vlc)
  stgw_mem_aw_valid,
  stgw_mem_aw_ready,
  stgw_mem_aw_data,
  stgw_mem_w_valid,
  stgw_mem_w_ready,
  stgw_mem_w_data,
  stgw_mem_w_strb,
  stgw_mem_w_last,
  mem_stgw_b_valid,
  mem_stgw_b_resp,
  // Memory-port client stgr (nal)
  stgr_mem_ar_valid,
  stgr_mem_ar_ready,
  stgr_mem_ar_data,
  mem_stgr_r_valid,
  mem_stgr_r_ready,
  mem_stgr_r_data,
  mem_stgr_r_last,
  mem_stgr_r_resp,
  // Memory-port client bsw (nal)
  bsw_mem_aw_valid,
  bsw_mem_aw_ready,
  bsw_mem_aw_data,
  bsw_mem_w_valid,
  bsw_mem_w_ready,
  bsw_mem_w_data,
  bsw_mem_w_strb,
  bsw_mem_w_last,
  mem_bsw_b_valid,
  mem_bsw_b_resp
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

  // Subsampled read latency of rfc in cycles (doc/refc.rst: rvalid in the cycle after the
  // request's transfer), the value ime's scan schedule is built for
  localparam integer RFC_SRD_LAT = 1;
  // md to mc chroma read port (doc/interfaces.rst, chroma reads for mode decision; its widths
  // are not in fv_if.vh): request LIST, TAG, CX, CY; nine response beats of 9 Cb and 9 Cr
  localparam integer MD_MC_CRQ_W = 1 + FV_TAG_W + 2 * (FV_PIX_X_W - 1);
  localparam integer MD_MC_CRD_W = 144;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks (fv_venc checks the configuration; these are the pipe's own). A failing
  // check reports with $error and instantiates a module that does not exist, so that
  // elaboration stops in every tool.
  // ---------------------------------------------------------------------------------------------
  generate
    if (FME_EN != 0 && FME_EN != 1) begin : g_bad_fme_en
      $error("fv_venc_pipe: FME_EN must be 0 or 1");
      fv_venc_pipe_illegal_parameter u_stop ();
    end
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_venc_pipe: configuration check FV_CFG_ERR of fv_cfg_derived.vh failed");
      fv_venc_pipe_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------------------------
  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // unit reset, active low, asynchronous (hard or soft reset)
  // Frame-parameter table and abort (sch)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t FV_FTB_W +: FV_FTB_W]
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // bit t: entry t valid
  input wire [FV_TAG_N-1:0] sch_abort;  // bit t: frame of tag t aborted
  // Register copies read by the packer (sch)
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN
  input wire [NUM_CH*5-1:0] sch_reg_stg_cnt;  // CH_STG_SLOT_CNT.COUNT
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_bs_base;  // CH_BS_BASE, byte address
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_size;  // CH_BS_SIZE, bytes
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_rd_ptr;  // CH_BS_RD_PTR
  input wire [NUM_CH-1:0] sch_reg_bs_size_wr;  // pulse: CH_BS_SIZE written
  // MB commands and group-start event (sch to rfc and nbr)
  input wire sch_rfc_mbc_valid;  // MB command offered to rfc
  output wire sch_rfc_mbc_ready;  // rfc takes it
  input wire [FV_MBH_W-1:0] sch_rfc_mbc_data;  // FV_MBH record
  input wire sch_nbr_mbc_valid;  // MB command offered to nbr
  output wire sch_nbr_mbc_ready;  // nbr takes it
  input wire [FV_MBH_W-1:0] sch_nbr_mbc_data;  // FV_MBH record
  input wire sch_rfc_grp_valid;  // group-start event offered
  output wire sch_rfc_grp_ready;  // rfc takes it
  input wire [FV_GRP_W-1:0] sch_rfc_grp_data;  // FV_GRP record
  // Source queue outputs (src to ime and rfn)
  input wire src_ime_mb_valid;  // subsampled MB offered
  output wire src_ime_mb_ready;  // ime takes it
  input wire [FV_SUBMB_W-1:0] src_ime_mb_data;  // FV_SUBMB record
  output wire src_rfn_rd_en;  // slot read strobe
  output wire [FV_SRC_SLOT_W-1:0] src_rfn_rd_slot;  // slot
  output wire [FV_SRCW_AW-1:0] src_rfn_rd_addr;  // word, FV_SRCW layout
  input wire [FV_BUF_W-1:0] src_rfn_rd_data;  // word, FV_SRC_RD_LAT cycles after rd_en
  output wire src_rfn_rel_valid;  // event: rfn has copied the slot
  output wire [FV_SRC_SLOT_W-1:0] src_rfn_rel_slot;  // slot released
  // Coded sizes (vlc to rc)
  output wire vlc_rc_sz_valid;  // event: one MB's coded size, coding order
  output wire [FV_RCS_W-1:0] vlc_rc_sz_data;  // FV_RCS record
  // Reports to sch
  output wire nbr_sch_mot_valid;  // event: coding-final motion of a P or B MB
  output wire [FV_MOT_W-1:0] nbr_sch_mot_data;  // FV_MOT record
  output wire dbf_sch_done_valid;  // event: tile and save writes of the run answered
  output wire [FV_TAG_W-1:0] dbf_sch_done_tag;  // the run's tag
  output wire nbr_sch_done_valid;  // event: colocated writes of the run answered
  output wire [FV_TAG_W-1:0] nbr_sch_done_tag;  // the run's tag
  output wire vlc_sch_ovf_valid;  // event: staging slot overflow
  output wire [FV_TAG_W-1:0] vlc_sch_ovf_tag;  // its frame tag
  output wire nal_sch_free_valid;  // event: staging slot freed
  output wire [FV_CH_W-1:0] nal_sch_free_ch;  // its channel
  output wire [FV_STG_SLOT_W-1:0] nal_sch_free_slot;  // the slot
  output wire nal_sch_sdn_valid;  // slice done offered
  input wire nal_sch_sdn_ready;  // sch takes it
  output wire [FV_SDN_W-1:0] nal_sch_sdn_data;  // FV_SDN record
  output wire nal_sch_stall_valid;  // event: the channel's bitstream ring is full
  output wire [FV_CH_W-1:0] nal_sch_stall_ch;  // that channel
  output wire rfc_sch_fill_valid;  // event: one 256-byte reference tile read issued
  output wire [FV_TAG_W-1:0] rfc_sch_fill_tag;  // its frame tag
  // Memory-port client fill (rfc)
  output wire fill_mem_ar_valid;  // read request offered
  input wire fill_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] fill_mem_ar_data;  // FV_MRQ record
  input wire mem_fill_r_valid;  // read beat offered
  output wire mem_fill_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_fill_r_data;  // beat data
  input wire mem_fill_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_fill_r_resp;  // response (FV_MRSP_*)
  // Memory-port client cfetch (mc)
  output wire cfetch_mem_ar_valid;  // read request offered
  input wire cfetch_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] cfetch_mem_ar_data;  // FV_MRQ record
  input wire mem_cfetch_r_valid;  // read beat offered
  output wire mem_cfetch_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_cfetch_r_data;  // beat data
  input wire mem_cfetch_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_cfetch_r_resp;  // response (FV_MRSP_*)
  // Memory-port client colr (nbr)
  output wire colr_mem_ar_valid;  // read request offered
  input wire colr_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] colr_mem_ar_data;  // FV_MRQ record
  input wire mem_colr_r_valid;  // read beat offered
  output wire mem_colr_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_colr_r_data;  // beat data
  input wire mem_colr_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_colr_r_resp;  // response (FV_MRSP_*)
  // Memory-port client colw (nbr)
  output wire colw_mem_aw_valid;  // write request offered
  input wire colw_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] colw_mem_aw_data;  // FV_MRQ record
  output wire colw_mem_w_valid;  // write beat offered
  input wire colw_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] colw_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] colw_mem_w_strb;  // byte strobes
  output wire colw_mem_w_last;  // last beat of the burst
  input wire mem_colw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_colw_b_resp;  // response (FV_MRSP_*)
  // Memory-port client recw (dbf)
  output wire recw_mem_aw_valid;  // write request offered
  input wire recw_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] recw_mem_aw_data;  // FV_MRQ record
  output wire recw_mem_w_valid;  // write beat offered
  input wire recw_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] recw_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] recw_mem_w_strb;  // byte strobes
  output wire recw_mem_w_last;  // last beat of the burst
  input wire mem_recw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_recw_b_resp;  // response (FV_MRSP_*)
  // Memory-port client dbsv (dbf)
  output wire dbsv_mem_ar_valid;  // read request offered
  input wire dbsv_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] dbsv_mem_ar_data;  // FV_MRQ record
  input wire mem_dbsv_r_valid;  // read beat offered
  output wire mem_dbsv_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_dbsv_r_data;  // beat data
  input wire mem_dbsv_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_dbsv_r_resp;  // response (FV_MRSP_*)
  output wire dbsv_mem_aw_valid;  // write request offered
  input wire dbsv_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] dbsv_mem_aw_data;  // FV_MRQ record
  output wire dbsv_mem_w_valid;  // write beat offered
  input wire dbsv_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] dbsv_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] dbsv_mem_w_strb;  // byte strobes
  output wire dbsv_mem_w_last;  // last beat of the burst
  input wire mem_dbsv_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_dbsv_b_resp;  // response (FV_MRSP_*)
  // Memory-port client stgw (vlc)
  output wire stgw_mem_aw_valid;  // write request offered
  input wire stgw_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] stgw_mem_aw_data;  // FV_MRQ record
  output wire stgw_mem_w_valid;  // write beat offered
  input wire stgw_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] stgw_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] stgw_mem_w_strb;  // byte strobes
  output wire stgw_mem_w_last;  // last beat of the burst
  input wire mem_stgw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_stgw_b_resp;  // response (FV_MRSP_*)
  // Memory-port client stgr (nal)
  output wire stgr_mem_ar_valid;  // read request offered
  input wire stgr_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] stgr_mem_ar_data;  // FV_MRQ record
  input wire mem_stgr_r_valid;  // read beat offered
  output wire mem_stgr_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_stgr_r_data;  // beat data
  input wire mem_stgr_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_stgr_r_resp;  // response (FV_MRSP_*)
  // Memory-port client bsw (nal)
  output wire bsw_mem_aw_valid;  // write request offered
  input wire bsw_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] bsw_mem_aw_data;  // FV_MRQ record
  output wire bsw_mem_w_valid;  // write beat offered
  input wire bsw_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] bsw_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] bsw_mem_w_strb;  // byte strobes
  output wire bsw_mem_w_last;  // last beat of the burst
  input wire mem_bsw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_bsw_b_resp;  // response (FV_MRSP_*)

  // ---------------------------------------------------------------------------------------------
  // Nets between the units, by interface (doc/interfaces.rst)
  // ---------------------------------------------------------------------------------------------
  // Lease interface and subsampled reads (ime and rfc), release (mc to rfc)
  wire                             ime_rfc_lease_valid;
  wire                             ime_rfc_lease_ready;
  wire [             FV_LSQ_W-1:0] ime_rfc_lease_data;
  wire                             ime_rfc_srd_valid;
  wire                             ime_rfc_srd_ready;
  wire [             FV_SRQ_W-1:0] ime_rfc_srd_data;
  wire                             ime_rfc_srd_rvalid;
  wire [             FV_SRD_W-1:0] ime_rfc_srd_rdata;
  wire                             mc_rfc_rel_valid;
  wire [             FV_LSR_W-1:0] mc_rfc_rel_data;
  wire                             rfc_idle;  // rfc holds no lease and no fill
  // Block reads (rfn, md and mc to rfc)
  wire                             rfn_rfc_brd_valid;
  wire                             rfn_rfc_brd_ready;
  wire [             FV_BRQ_W-1:0] rfn_rfc_brd_data;
  wire                             rfn_rfc_brd_rvalid;
  wire [             FV_BRD_W-1:0] rfn_rfc_brd_rdata;
  wire                             md_rfc_brd_valid;
  wire                             md_rfc_brd_ready;
  wire [             FV_BRQ_W-1:0] md_rfc_brd_data;
  wire                             md_rfc_brd_rvalid;
  wire [             FV_BRD_W-1:0] md_rfc_brd_rdata;
  wire                             mc_rfc_brd_valid;
  wire                             mc_rfc_brd_ready;
  wire [             FV_BRQ_W-1:0] mc_rfc_brd_data;
  wire                             mc_rfc_brd_rvalid;
  wire [             FV_BRD_W-1:0] mc_rfc_brd_rdata;
  // Neighbor scoreboard and 16x16 predictor (nbr and ime)
  wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_me_nxt;
  wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;
  wire                             ime_nbr_pq_valid;
  wire                             ime_nbr_pq_ready;
  wire [             FV_MBH_W-1:0] ime_nbr_pq_data;
  wire                             ime_nbr_pr_valid;
  wire                             ime_nbr_pr_ready;
  wire [             FV_NPR_W-1:0] ime_nbr_pr_data;
  // Coarse search to refinement (ime to rfn)
  wire                             ime_rfn_rec_valid;
  wire                             ime_rfn_rec_ready;
  wire [             FV_IRC_W-1:0] ime_rfn_rec_data;
  // Refinement to fractional (rfn to fme)
  wire                             rfn_fme_wr_en;
  wire                             rfn_fme_wr_half;
  wire [            FV_RFB_AW-1:0] rfn_fme_wr_addr;
  wire [             FV_BUF_W-1:0] rfn_fme_wr_data;
  wire                             rfn_fme_bw_en;
  wire                             rfn_fme_bw_half;
  wire [            FV_RFG_AW-1:0] rfn_fme_bw_addr;
  wire [             FV_BRD_W-1:0] rfn_fme_bw_data;
  wire                             rfn_fme_rw_en;
  wire                             rfn_fme_rw_half;
  wire [            FV_RFR_AW-1:0] rfn_fme_rw_addr;
  wire [             FV_RFR_W-1:0] rfn_fme_rw_data;
  wire                             rfn_fme_hdr_valid;
  wire                             rfn_fme_hdr_ready;
  wire [             FV_RFH_W-1:0] rfn_fme_hdr_data;
  wire                             rfn_fme_rel;
  // Fractional to mode decision (fme to md)
  wire                             fme_md_wr_en;
  wire                             fme_md_wr_half;
  wire [            FV_FMB_AW-1:0] fme_md_wr_addr;
  wire [             FV_BUF_W-1:0] fme_md_wr_data;
  wire                             fme_md_rw_en;
  wire                             fme_md_rw_half;
  wire [            FV_FMR_AW-1:0] fme_md_rw_addr;
  wire [             FV_FMR_W-1:0] fme_md_rw_data;
  wire                             fme_md_hdr_valid;
  wire                             fme_md_hdr_ready;
  wire [             FV_FMH_W-1:0] fme_md_hdr_data;
  wire                             fme_md_rel;
  // Neighbor context of mode decision (md and nbr)
  wire                             md_nbr_cq_valid;
  wire                             md_nbr_cq_ready;
  wire [             FV_MBH_W-1:0] md_nbr_cq_data;
  wire                             md_nbr_cr_valid;
  wire                             md_nbr_cr_ready;
  wire [             FV_NCR_W-1:0] md_nbr_cr_data;
  wire                             md_nbr_mq_valid;
  wire                             md_nbr_mq_ready;
  wire [             FV_NMQ_W-1:0] md_nbr_mq_data;
  wire                             md_nbr_mr_valid;
  wire                             md_nbr_mr_ready;
  wire [             FV_NMR_W-1:0] md_nbr_mr_data;
  wire                             md_nbr_wm_valid;
  wire                             md_nbr_wm_ready;
  wire [             FV_NWM_W-1:0] md_nbr_wm_data;
  // Mode decision to reconstruction (md to tq; mc observes the header stream)
  wire                             md_tq_wr_en;
  wire                             md_tq_wr_half;
  wire [            FV_MDB_AW-1:0] md_tq_wr_addr;
  wire [             FV_BUF_W-1:0] md_tq_wr_data;
  wire                             md_tq_hdr_valid;
  wire                             md_tq_hdr_ready;
  wire [             FV_MDR_W-1:0] md_tq_hdr_data;
  wire                             md_tq_rel;
  // Chroma reads for mode decision (md to mc)
  wire                             md_mc_crd_valid;
  wire                             md_mc_crd_ready;
  wire [          MD_MC_CRQ_W-1:0] md_mc_crd_data;
  wire                             md_mc_crd_rvalid;
  wire [          MD_MC_CRD_W-1:0] md_mc_crd_rdata;
  // Motion-compensated prediction (mc to tq, stage 6a to 6b, doc/tq.rst)
  wire                             mc_tq_wr_en;
  wire                             mc_tq_wr_half;
  wire [           FV_SRCW_AW-1:0] mc_tq_wr_addr;
  wire [             FV_BUF_W-1:0] mc_tq_wr_data;
  wire                             mc_tq_hdr_valid;
  wire                             mc_tq_hdr_ready;
  wire [             FV_MBH_W-1:0] mc_tq_hdr_data;
  wire                             mc_tq_rel;
  // Neighbor total_coeff and coding-final write-back (tq and nbr)
  wire                             tq_nbr_nq_valid;
  wire                             tq_nbr_nq_ready;
  wire [             FV_MBH_W-1:0] tq_nbr_nq_data;
  wire                             tq_nbr_nr_valid;
  wire                             tq_nbr_nr_ready;
  wire [             FV_NNR_W-1:0] tq_nbr_nr_data;
  wire                             tq_nbr_wc_valid;
  wire                             tq_nbr_wc_ready;
  wire [             FV_NWC_W-1:0] tq_nbr_wc_data;
  // Reconstruction to CAVLC (tq to vlc)
  wire                             tq_vlc_wr_en;
  wire                             tq_vlc_wr_half;
  wire [            FV_TVB_AW-1:0] tq_vlc_wr_addr;
  wire [             FV_BUF_W-1:0] tq_vlc_wr_data;
  wire                             tq_vlc_hdr_valid;
  wire                             tq_vlc_hdr_ready;
  wire [             FV_TVH_W-1:0] tq_vlc_hdr_data;
  wire                             tq_vlc_rel;
  // Reconstruction to deblocking (tq to dbf)
  wire                             tq_dbf_wr_en;
  wire                             tq_dbf_wr_half;
  wire [            FV_TDB_AW-1:0] tq_dbf_wr_addr;
  wire [             FV_BUF_W-1:0] tq_dbf_wr_data;
  wire                             tq_dbf_hdr_valid;
  wire                             tq_dbf_hdr_ready;
  wire [             FV_TDH_W-1:0] tq_dbf_hdr_data;
  wire                             tq_dbf_rel;
  // Row records (vlc to nal)
  wire                             vlc_nal_row_valid;
  wire                             vlc_nal_row_ready;
  wire [            FV_ROWR_W-1:0] vlc_nal_row_data;

  // ---------------------------------------------------------------------------------------------
  // Sliding reference cache (doc/refc.rst): MB commands and group-start events from sch, leases
  // and subsampled reads of ime, block reads of rfn, md and mc, release of mc, client fill.
  // ---------------------------------------------------------------------------------------------
  fv_rfc #(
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
  ) u_rfc (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (sch_ftab),
    .sch_ftab_vld       (sch_ftab_vld),
    .sch_abort          (sch_abort),
    .sch_rfc_mbc_valid  (sch_rfc_mbc_valid),
    .sch_rfc_mbc_ready  (sch_rfc_mbc_ready),
    .sch_rfc_mbc_data   (sch_rfc_mbc_data),
    .sch_rfc_grp_valid  (sch_rfc_grp_valid),
    .sch_rfc_grp_ready  (sch_rfc_grp_ready),
    .sch_rfc_grp_data   (sch_rfc_grp_data),
    .ime_rfc_lease_valid(ime_rfc_lease_valid),
    .ime_rfc_lease_ready(ime_rfc_lease_ready),
    .ime_rfc_lease_data (ime_rfc_lease_data),
    .mc_rfc_rel_valid   (mc_rfc_rel_valid),
    .mc_rfc_rel_data    (mc_rfc_rel_data),
    .ime_rfc_srd_valid  (ime_rfc_srd_valid),
    .ime_rfc_srd_ready  (ime_rfc_srd_ready),
    .ime_rfc_srd_data   (ime_rfc_srd_data),
    .ime_rfc_srd_rvalid (ime_rfc_srd_rvalid),
    .ime_rfc_srd_rdata  (ime_rfc_srd_rdata),
    .rfn_rfc_brd_valid  (rfn_rfc_brd_valid),
    .rfn_rfc_brd_ready  (rfn_rfc_brd_ready),
    .rfn_rfc_brd_data   (rfn_rfc_brd_data),
    .rfn_rfc_brd_rvalid (rfn_rfc_brd_rvalid),
    .rfn_rfc_brd_rdata  (rfn_rfc_brd_rdata),
    .md_rfc_brd_valid   (md_rfc_brd_valid),
    .md_rfc_brd_ready   (md_rfc_brd_ready),
    .md_rfc_brd_data    (md_rfc_brd_data),
    .md_rfc_brd_rvalid  (md_rfc_brd_rvalid),
    .md_rfc_brd_rdata   (md_rfc_brd_rdata),
    .mc_rfc_brd_valid   (mc_rfc_brd_valid),
    .mc_rfc_brd_ready   (mc_rfc_brd_ready),
    .mc_rfc_brd_data    (mc_rfc_brd_data),
    .mc_rfc_brd_rvalid  (mc_rfc_brd_rvalid),
    .mc_rfc_brd_rdata   (mc_rfc_brd_rdata),
    .fill_mem_ar_valid  (fill_mem_ar_valid),
    .fill_mem_ar_ready  (fill_mem_ar_ready),
    .fill_mem_ar_data   (fill_mem_ar_data),
    .mem_fill_r_valid   (mem_fill_r_valid),
    .mem_fill_r_ready   (mem_fill_r_ready),
    .mem_fill_r_data    (mem_fill_r_data),
    .mem_fill_r_last    (mem_fill_r_last),
    .mem_fill_r_resp    (mem_fill_r_resp),
    .rfc_sch_fill_valid (rfc_sch_fill_valid),
    .rfc_sch_fill_tag   (rfc_sch_fill_tag),
    .rfc_idle           (rfc_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Coarse integer search (stage 2, doc/ime.rst): subsampled MB from src, predictor from nbr,
  // lease and subsampled reads on rfc, record to rfn.
  // ---------------------------------------------------------------------------------------------
  fv_ime #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN),
    .SRD_LAT         (RFC_SRD_LAT)
  ) u_ime (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (sch_ftab),
    .sch_ftab_vld       (sch_ftab_vld),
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
    .ime_rfc_srd_valid  (ime_rfc_srd_valid),
    .ime_rfc_srd_ready  (ime_rfc_srd_ready),
    .ime_rfc_srd_data   (ime_rfc_srd_data),
    .ime_rfc_srd_rvalid (ime_rfc_srd_rvalid),
    .ime_rfc_srd_rdata  (ime_rfc_srd_rdata),
    .ime_rfn_rec_valid  (ime_rfn_rec_valid),
    .ime_rfn_rec_ready  (ime_rfn_rec_ready),
    .ime_rfn_rec_data   (ime_rfn_rec_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Refinement (stage 3, doc/fme.rst): record from ime, source slot reads and release on src,
  // block reads on rfc, handoff to fme.
  // ---------------------------------------------------------------------------------------------
  fv_rfn #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_rfn (
    .clk               (clk),
    .rst_n             (rst_n),
    .ime_rfn_rec_valid (ime_rfn_rec_valid),
    .ime_rfn_rec_ready (ime_rfn_rec_ready),
    .ime_rfn_rec_data  (ime_rfn_rec_data),
    .src_rfn_rd_en     (src_rfn_rd_en),
    .src_rfn_rd_slot   (src_rfn_rd_slot),
    .src_rfn_rd_addr   (src_rfn_rd_addr),
    .src_rfn_rd_data   (src_rfn_rd_data),
    .src_rfn_rel_valid (src_rfn_rel_valid),
    .src_rfn_rel_slot  (src_rfn_rel_slot),
    .rfn_rfc_brd_valid (rfn_rfc_brd_valid),
    .rfn_rfc_brd_ready (rfn_rfc_brd_ready),
    .rfn_rfc_brd_data  (rfn_rfc_brd_data),
    .rfn_rfc_brd_rvalid(rfn_rfc_brd_rvalid),
    .rfn_rfc_brd_rdata (rfn_rfc_brd_rdata),
    .rfn_fme_wr_en     (rfn_fme_wr_en),
    .rfn_fme_wr_half   (rfn_fme_wr_half),
    .rfn_fme_wr_addr   (rfn_fme_wr_addr),
    .rfn_fme_wr_data   (rfn_fme_wr_data),
    .rfn_fme_bw_en     (rfn_fme_bw_en),
    .rfn_fme_bw_half   (rfn_fme_bw_half),
    .rfn_fme_bw_addr   (rfn_fme_bw_addr),
    .rfn_fme_bw_data   (rfn_fme_bw_data),
    .rfn_fme_rw_en     (rfn_fme_rw_en),
    .rfn_fme_rw_half   (rfn_fme_rw_half),
    .rfn_fme_rw_addr   (rfn_fme_rw_addr),
    .rfn_fme_rw_data   (rfn_fme_rw_data),
    .rfn_fme_hdr_valid (rfn_fme_hdr_valid),
    .rfn_fme_hdr_ready (rfn_fme_hdr_ready),
    .rfn_fme_hdr_data  (rfn_fme_hdr_data),
    .rfn_fme_rel       (rfn_fme_rel)
  );

  // ---------------------------------------------------------------------------------------------
  // Fractional search (stage 4, doc/fme.rst): handoff from rfn, handoff to md. With the frame's
  // FME field 0 it passes the refinement results on (FME_ON = 0 bypass).
  // ---------------------------------------------------------------------------------------------
  fv_fme #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_fme (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_ftab         (sch_ftab),
    .sch_ftab_vld     (sch_ftab_vld),
    .rfn_fme_bw_en    (rfn_fme_bw_en),
    .rfn_fme_bw_half  (rfn_fme_bw_half),
    .rfn_fme_bw_addr  (rfn_fme_bw_addr),
    .rfn_fme_bw_data  (rfn_fme_bw_data),
    .rfn_fme_wr_en    (rfn_fme_wr_en),
    .rfn_fme_wr_half  (rfn_fme_wr_half),
    .rfn_fme_wr_addr  (rfn_fme_wr_addr),
    .rfn_fme_wr_data  (rfn_fme_wr_data),
    .rfn_fme_rw_en    (rfn_fme_rw_en),
    .rfn_fme_rw_half  (rfn_fme_rw_half),
    .rfn_fme_rw_addr  (rfn_fme_rw_addr),
    .rfn_fme_rw_data  (rfn_fme_rw_data),
    .rfn_fme_hdr_valid(rfn_fme_hdr_valid),
    .rfn_fme_hdr_ready(rfn_fme_hdr_ready),
    .rfn_fme_hdr_data (rfn_fme_hdr_data),
    .rfn_fme_rel      (rfn_fme_rel),
    .fme_md_wr_en     (fme_md_wr_en),
    .fme_md_wr_half   (fme_md_wr_half),
    .fme_md_wr_addr   (fme_md_wr_addr),
    .fme_md_wr_data   (fme_md_wr_data),
    .fme_md_rw_en     (fme_md_rw_en),
    .fme_md_rw_half   (fme_md_rw_half),
    .fme_md_rw_addr   (fme_md_rw_addr),
    .fme_md_rw_data   (fme_md_rw_data),
    .fme_md_hdr_valid (fme_md_hdr_valid),
    .fme_md_hdr_ready (fme_md_hdr_ready),
    .fme_md_hdr_data  (fme_md_hdr_data),
    .fme_md_rel       (fme_md_rel)
  );

  // ---------------------------------------------------------------------------------------------
  // Mode decision (stage 5, doc/md.rst): handoff from fme, context, MVP and write-back on nbr,
  // belt reads on rfc, chroma reads on mc, handoff to tq.
  // ---------------------------------------------------------------------------------------------
  fv_md #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_md (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_ftab         (sch_ftab),
    .sch_ftab_vld     (sch_ftab_vld),
    .fme_md_wr_en     (fme_md_wr_en),
    .fme_md_wr_half   (fme_md_wr_half),
    .fme_md_wr_addr   (fme_md_wr_addr),
    .fme_md_wr_data   (fme_md_wr_data),
    .fme_md_rw_en     (fme_md_rw_en),
    .fme_md_rw_half   (fme_md_rw_half),
    .fme_md_rw_addr   (fme_md_rw_addr),
    .fme_md_rw_data   (fme_md_rw_data),
    .fme_md_hdr_valid (fme_md_hdr_valid),
    .fme_md_hdr_ready (fme_md_hdr_ready),
    .fme_md_hdr_data  (fme_md_hdr_data),
    .fme_md_rel       (fme_md_rel),
    .nbr_sb_cf_nxt    (nbr_sb_cf_nxt),
    .md_nbr_cq_valid  (md_nbr_cq_valid),
    .md_nbr_cq_ready  (md_nbr_cq_ready),
    .md_nbr_cq_data   (md_nbr_cq_data),
    .md_nbr_cr_valid  (md_nbr_cr_valid),
    .md_nbr_cr_ready  (md_nbr_cr_ready),
    .md_nbr_cr_data   (md_nbr_cr_data),
    .md_nbr_mq_valid  (md_nbr_mq_valid),
    .md_nbr_mq_ready  (md_nbr_mq_ready),
    .md_nbr_mq_data   (md_nbr_mq_data),
    .md_nbr_mr_valid  (md_nbr_mr_valid),
    .md_nbr_mr_ready  (md_nbr_mr_ready),
    .md_nbr_mr_data   (md_nbr_mr_data),
    .md_nbr_wm_valid  (md_nbr_wm_valid),
    .md_nbr_wm_ready  (md_nbr_wm_ready),
    .md_nbr_wm_data   (md_nbr_wm_data),
    .md_rfc_brd_valid (md_rfc_brd_valid),
    .md_rfc_brd_ready (md_rfc_brd_ready),
    .md_rfc_brd_data  (md_rfc_brd_data),
    .md_rfc_brd_rvalid(md_rfc_brd_rvalid),
    .md_rfc_brd_rdata (md_rfc_brd_rdata),
    .md_mc_crd_valid  (md_mc_crd_valid),
    .md_mc_crd_ready  (md_mc_crd_ready),
    .md_mc_crd_data   (md_mc_crd_data),
    .md_mc_crd_rvalid (md_mc_crd_rvalid),
    .md_mc_crd_rdata  (md_mc_crd_rdata),
    .md_tq_wr_en      (md_tq_wr_en),
    .md_tq_wr_half    (md_tq_wr_half),
    .md_tq_wr_addr    (md_tq_wr_addr),
    .md_tq_wr_data    (md_tq_wr_data),
    .md_tq_hdr_valid  (md_tq_hdr_valid),
    .md_tq_hdr_ready  (md_tq_hdr_ready),
    .md_tq_hdr_data   (md_tq_hdr_data),
    .md_tq_rel        (md_tq_rel)
  );

  // ---------------------------------------------------------------------------------------------
  // Neighbor context and MV prediction (doc/nbr.rst): MB commands from sch, queries of ime, md
  // and tq, write-backs of md and tq, scoreboard counters, motion and done reports to sch,
  // clients colr and colw.
  // ---------------------------------------------------------------------------------------------
  fv_nbr #(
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
  ) u_nbr (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_ftab          (sch_ftab),
    .sch_ftab_vld      (sch_ftab_vld),
    .sch_nbr_mbc_valid (sch_nbr_mbc_valid),
    .sch_nbr_mbc_ready (sch_nbr_mbc_ready),
    .sch_nbr_mbc_data  (sch_nbr_mbc_data),
    .ime_nbr_pq_valid  (ime_nbr_pq_valid),
    .ime_nbr_pq_ready  (ime_nbr_pq_ready),
    .ime_nbr_pq_data   (ime_nbr_pq_data),
    .ime_nbr_pr_valid  (ime_nbr_pr_valid),
    .ime_nbr_pr_ready  (ime_nbr_pr_ready),
    .ime_nbr_pr_data   (ime_nbr_pr_data),
    .md_nbr_cq_valid   (md_nbr_cq_valid),
    .md_nbr_cq_ready   (md_nbr_cq_ready),
    .md_nbr_cq_data    (md_nbr_cq_data),
    .md_nbr_cr_valid   (md_nbr_cr_valid),
    .md_nbr_cr_ready   (md_nbr_cr_ready),
    .md_nbr_cr_data    (md_nbr_cr_data),
    .md_nbr_mq_valid   (md_nbr_mq_valid),
    .md_nbr_mq_ready   (md_nbr_mq_ready),
    .md_nbr_mq_data    (md_nbr_mq_data),
    .md_nbr_mr_valid   (md_nbr_mr_valid),
    .md_nbr_mr_ready   (md_nbr_mr_ready),
    .md_nbr_mr_data    (md_nbr_mr_data),
    .tq_nbr_nq_valid   (tq_nbr_nq_valid),
    .tq_nbr_nq_ready   (tq_nbr_nq_ready),
    .tq_nbr_nq_data    (tq_nbr_nq_data),
    .tq_nbr_nr_valid   (tq_nbr_nr_valid),
    .tq_nbr_nr_ready   (tq_nbr_nr_ready),
    .tq_nbr_nr_data    (tq_nbr_nr_data),
    .md_nbr_wm_valid   (md_nbr_wm_valid),
    .md_nbr_wm_ready   (md_nbr_wm_ready),
    .md_nbr_wm_data    (md_nbr_wm_data),
    .tq_nbr_wc_valid   (tq_nbr_wc_valid),
    .tq_nbr_wc_ready   (tq_nbr_wc_ready),
    .tq_nbr_wc_data    (tq_nbr_wc_data),
    .nbr_sb_me_nxt     (nbr_sb_me_nxt),
    .nbr_sb_cf_nxt     (nbr_sb_cf_nxt),
    .nbr_sch_mot_valid (nbr_sch_mot_valid),
    .nbr_sch_mot_data  (nbr_sch_mot_data),
    .nbr_sch_done_valid(nbr_sch_done_valid),
    .nbr_sch_done_tag  (nbr_sch_done_tag),
    .colr_mem_ar_valid (colr_mem_ar_valid),
    .colr_mem_ar_ready (colr_mem_ar_ready),
    .colr_mem_ar_data  (colr_mem_ar_data),
    .mem_colr_r_valid  (mem_colr_r_valid),
    .mem_colr_r_ready  (mem_colr_r_ready),
    .mem_colr_r_data   (mem_colr_r_data),
    .mem_colr_r_last   (mem_colr_r_last),
    .mem_colr_r_resp   (mem_colr_r_resp),
    .colw_mem_aw_valid (colw_mem_aw_valid),
    .colw_mem_aw_ready (colw_mem_aw_ready),
    .colw_mem_aw_data  (colw_mem_aw_data),
    .colw_mem_w_valid  (colw_mem_w_valid),
    .colw_mem_w_ready  (colw_mem_w_ready),
    .colw_mem_w_data   (colw_mem_w_data),
    .colw_mem_w_strb   (colw_mem_w_strb),
    .colw_mem_w_last   (colw_mem_w_last),
    .mem_colw_b_valid  (mem_colw_b_valid),
    .mem_colw_b_resp   (mem_colw_b_resp)
  );

  // ---------------------------------------------------------------------------------------------
  // Motion compensation (stage 6a of tq, doc/mc.rst): observes md's header stream to tq, luma
  // block reads and lease release on rfc, client cfetch, chroma reads of md, prediction to tq.
  // ---------------------------------------------------------------------------------------------
  fv_mc #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_mc (
    .clk                (clk),
    .rst_n              (rst_n),
    .md_tq_hdr_valid    (md_tq_hdr_valid),
    .md_tq_hdr_ready    (md_tq_hdr_ready),
    .md_tq_hdr_data     (md_tq_hdr_data),
    .sch_ftab           (sch_ftab),
    .sch_ftab_vld       (sch_ftab_vld),
    .mc_rfc_brd_valid   (mc_rfc_brd_valid),
    .mc_rfc_brd_ready   (mc_rfc_brd_ready),
    .mc_rfc_brd_data    (mc_rfc_brd_data),
    .mc_rfc_brd_rvalid  (mc_rfc_brd_rvalid),
    .mc_rfc_brd_rdata   (mc_rfc_brd_rdata),
    .mc_rfc_rel_valid   (mc_rfc_rel_valid),
    .mc_rfc_rel_data    (mc_rfc_rel_data),
    .cfetch_mem_ar_valid(cfetch_mem_ar_valid),
    .cfetch_mem_ar_ready(cfetch_mem_ar_ready),
    .cfetch_mem_ar_data (cfetch_mem_ar_data),
    .mem_cfetch_r_valid (mem_cfetch_r_valid),
    .mem_cfetch_r_ready (mem_cfetch_r_ready),
    .mem_cfetch_r_data  (mem_cfetch_r_data),
    .mem_cfetch_r_last  (mem_cfetch_r_last),
    .mem_cfetch_r_resp  (mem_cfetch_r_resp),
    .mc_tq_wr_en        (mc_tq_wr_en),
    .mc_tq_wr_half      (mc_tq_wr_half),
    .mc_tq_wr_addr      (mc_tq_wr_addr),
    .mc_tq_wr_data      (mc_tq_wr_data),
    .mc_tq_hdr_valid    (mc_tq_hdr_valid),
    .mc_tq_hdr_ready    (mc_tq_hdr_ready),
    .mc_tq_hdr_data     (mc_tq_hdr_data),
    .mc_tq_rel          (mc_tq_rel),
    .md_mc_crd_valid    (md_mc_crd_valid),
    .md_mc_crd_ready    (md_mc_crd_ready),
    .md_mc_crd_data     (md_mc_crd_data),
    .md_mc_crd_rvalid   (md_mc_crd_rvalid),
    .md_mc_crd_rdata    (md_mc_crd_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Transform, quantization and reconstruction (stage 6b, doc/tq.rst): handoffs from md and mc,
  // total_coeff query and coding-final write-back on nbr, handoffs to vlc and dbf.
  // ---------------------------------------------------------------------------------------------
  fv_tq_mb #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_tq (
    .clk             (clk),
    .rst_n           (rst_n),
    .md_tq_wr_en     (md_tq_wr_en),
    .md_tq_wr_half   (md_tq_wr_half),
    .md_tq_wr_addr   (md_tq_wr_addr),
    .md_tq_wr_data   (md_tq_wr_data),
    .md_tq_hdr_valid (md_tq_hdr_valid),
    .md_tq_hdr_ready (md_tq_hdr_ready),
    .md_tq_hdr_data  (md_tq_hdr_data),
    .md_tq_rel       (md_tq_rel),
    .mc_tq_wr_en     (mc_tq_wr_en),
    .mc_tq_wr_half   (mc_tq_wr_half),
    .mc_tq_wr_addr   (mc_tq_wr_addr),
    .mc_tq_wr_data   (mc_tq_wr_data),
    .mc_tq_hdr_valid (mc_tq_hdr_valid),
    .mc_tq_hdr_ready (mc_tq_hdr_ready),
    .mc_tq_hdr_data  (mc_tq_hdr_data),
    .mc_tq_rel       (mc_tq_rel),
    .sch_ftab        (sch_ftab),
    .sch_ftab_vld    (sch_ftab_vld),
    .nbr_sb_cf_nxt   (nbr_sb_cf_nxt),
    .tq_nbr_nq_valid (tq_nbr_nq_valid),
    .tq_nbr_nq_ready (tq_nbr_nq_ready),
    .tq_nbr_nq_data  (tq_nbr_nq_data),
    .tq_nbr_nr_valid (tq_nbr_nr_valid),
    .tq_nbr_nr_ready (tq_nbr_nr_ready),
    .tq_nbr_nr_data  (tq_nbr_nr_data),
    .tq_nbr_wc_valid (tq_nbr_wc_valid),
    .tq_nbr_wc_ready (tq_nbr_wc_ready),
    .tq_nbr_wc_data  (tq_nbr_wc_data),
    .tq_vlc_wr_en    (tq_vlc_wr_en),
    .tq_vlc_wr_half  (tq_vlc_wr_half),
    .tq_vlc_wr_addr  (tq_vlc_wr_addr),
    .tq_vlc_wr_data  (tq_vlc_wr_data),
    .tq_vlc_hdr_valid(tq_vlc_hdr_valid),
    .tq_vlc_hdr_ready(tq_vlc_hdr_ready),
    .tq_vlc_hdr_data (tq_vlc_hdr_data),
    .tq_vlc_rel      (tq_vlc_rel),
    .tq_dbf_wr_en    (tq_dbf_wr_en),
    .tq_dbf_wr_half  (tq_dbf_wr_half),
    .tq_dbf_wr_addr  (tq_dbf_wr_addr),
    .tq_dbf_wr_data  (tq_dbf_wr_data),
    .tq_dbf_hdr_valid(tq_dbf_hdr_valid),
    .tq_dbf_hdr_ready(tq_dbf_hdr_ready),
    .tq_dbf_hdr_data (tq_dbf_hdr_data),
    .tq_dbf_rel      (tq_dbf_rel)
  );

  // ---------------------------------------------------------------------------------------------
  // Deblocking filter (doc/dbf.rst): handoff from tq, clients recw and dbsv, run-done event.
  // ---------------------------------------------------------------------------------------------
  fv_dbf #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_dbf (
    .clk               (clk),
    .rst_n             (rst_n),
    .tq_dbf_wr_en      (tq_dbf_wr_en),
    .tq_dbf_wr_half    (tq_dbf_wr_half),
    .tq_dbf_wr_addr    (tq_dbf_wr_addr),
    .tq_dbf_wr_data    (tq_dbf_wr_data),
    .tq_dbf_hdr_valid  (tq_dbf_hdr_valid),
    .tq_dbf_hdr_ready  (tq_dbf_hdr_ready),
    .tq_dbf_hdr_data   (tq_dbf_hdr_data),
    .tq_dbf_rel        (tq_dbf_rel),
    .sch_ftab          (sch_ftab),
    .sch_ftab_vld      (sch_ftab_vld),
    .recw_mem_aw_valid (recw_mem_aw_valid),
    .recw_mem_aw_ready (recw_mem_aw_ready),
    .recw_mem_aw_data  (recw_mem_aw_data),
    .recw_mem_w_valid  (recw_mem_w_valid),
    .recw_mem_w_ready  (recw_mem_w_ready),
    .recw_mem_w_data   (recw_mem_w_data),
    .recw_mem_w_strb   (recw_mem_w_strb),
    .recw_mem_w_last   (recw_mem_w_last),
    .mem_recw_b_valid  (mem_recw_b_valid),
    .mem_recw_b_resp   (mem_recw_b_resp),
    .dbsv_mem_ar_valid (dbsv_mem_ar_valid),
    .dbsv_mem_ar_ready (dbsv_mem_ar_ready),
    .dbsv_mem_ar_data  (dbsv_mem_ar_data),
    .mem_dbsv_r_valid  (mem_dbsv_r_valid),
    .mem_dbsv_r_ready  (mem_dbsv_r_ready),
    .mem_dbsv_r_data   (mem_dbsv_r_data),
    .mem_dbsv_r_last   (mem_dbsv_r_last),
    .mem_dbsv_r_resp   (mem_dbsv_r_resp),
    .dbsv_mem_aw_valid (dbsv_mem_aw_valid),
    .dbsv_mem_aw_ready (dbsv_mem_aw_ready),
    .dbsv_mem_aw_data  (dbsv_mem_aw_data),
    .dbsv_mem_w_valid  (dbsv_mem_w_valid),
    .dbsv_mem_w_ready  (dbsv_mem_w_ready),
    .dbsv_mem_w_data   (dbsv_mem_w_data),
    .dbsv_mem_w_strb   (dbsv_mem_w_strb),
    .dbsv_mem_w_last   (dbsv_mem_w_last),
    .mem_dbsv_b_valid  (mem_dbsv_b_valid),
    .mem_dbsv_b_resp   (mem_dbsv_b_resp),
    .dbf_sch_done_valid(dbf_sch_done_valid),
    .dbf_sch_done_tag  (dbf_sch_done_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // CAVLC coder (doc/ec.rst): handoff from tq, client stgw, row records to nal, sizes to rc,
  // staging overflow to sch.
  // ---------------------------------------------------------------------------------------------
  fv_vlc #(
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
  ) u_vlc (
    .clk              (clk),
    .rst_n            (rst_n),
    .tq_vlc_wr_en     (tq_vlc_wr_en),
    .tq_vlc_wr_half   (tq_vlc_wr_half),
    .tq_vlc_wr_addr   (tq_vlc_wr_addr),
    .tq_vlc_wr_data   (tq_vlc_wr_data),
    .tq_vlc_hdr_valid (tq_vlc_hdr_valid),
    .tq_vlc_hdr_ready (tq_vlc_hdr_ready),
    .tq_vlc_hdr_data  (tq_vlc_hdr_data),
    .tq_vlc_rel       (tq_vlc_rel),
    .sch_ftab         (sch_ftab),
    .sch_ftab_vld     (sch_ftab_vld),
    .sch_reg_ch_en    (sch_reg_ch_en),
    .stgw_mem_aw_valid(stgw_mem_aw_valid),
    .stgw_mem_aw_ready(stgw_mem_aw_ready),
    .stgw_mem_aw_data (stgw_mem_aw_data),
    .stgw_mem_w_valid (stgw_mem_w_valid),
    .stgw_mem_w_ready (stgw_mem_w_ready),
    .stgw_mem_w_data  (stgw_mem_w_data),
    .stgw_mem_w_strb  (stgw_mem_w_strb),
    .stgw_mem_w_last  (stgw_mem_w_last),
    .mem_stgw_b_valid (mem_stgw_b_valid),
    .mem_stgw_b_resp  (mem_stgw_b_resp),
    .vlc_nal_row_valid(vlc_nal_row_valid),
    .vlc_nal_row_ready(vlc_nal_row_ready),
    .vlc_nal_row_data (vlc_nal_row_data),
    .vlc_rc_sz_valid  (vlc_rc_sz_valid),
    .vlc_rc_sz_data   (vlc_rc_sz_data),
    .vlc_sch_ovf_valid(vlc_sch_ovf_valid),
    .vlc_sch_ovf_tag  (vlc_sch_ovf_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // NAL packer (doc/ec.rst): row records from vlc, clients stgr and bsw, slot-free, slice-done
  // and ring-stall reports to sch.
  // ---------------------------------------------------------------------------------------------
  fv_nal #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_nal (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (sch_ftab),
    .sch_ftab_vld       (sch_ftab_vld),
    .sch_abort          (sch_abort),
    .sch_reg_ch_en      (sch_reg_ch_en),
    .sch_reg_stg_cnt    (sch_reg_stg_cnt),
    .sch_reg_bs_base    (sch_reg_bs_base),
    .sch_reg_bs_size    (sch_reg_bs_size),
    .sch_reg_bs_rd_ptr  (sch_reg_bs_rd_ptr),
    .sch_reg_bs_size_wr (sch_reg_bs_size_wr),
    .vlc_nal_row_valid  (vlc_nal_row_valid),
    .vlc_nal_row_ready  (vlc_nal_row_ready),
    .vlc_nal_row_data   (vlc_nal_row_data),
    .nal_sch_free_valid (nal_sch_free_valid),
    .nal_sch_free_ch    (nal_sch_free_ch),
    .nal_sch_free_slot  (nal_sch_free_slot),
    .nal_sch_sdn_valid  (nal_sch_sdn_valid),
    .nal_sch_sdn_ready  (nal_sch_sdn_ready),
    .nal_sch_sdn_data   (nal_sch_sdn_data),
    .nal_sch_stall_valid(nal_sch_stall_valid),
    .nal_sch_stall_ch   (nal_sch_stall_ch),
    .stgr_mem_ar_valid  (stgr_mem_ar_valid),
    .stgr_mem_ar_ready  (stgr_mem_ar_ready),
    .stgr_mem_ar_data   (stgr_mem_ar_data),
    .mem_stgr_r_valid   (mem_stgr_r_valid),
    .mem_stgr_r_ready   (mem_stgr_r_ready),
    .mem_stgr_r_data    (mem_stgr_r_data),
    .mem_stgr_r_last    (mem_stgr_r_last),
    .mem_stgr_r_resp    (mem_stgr_r_resp),
    .bsw_mem_aw_valid   (bsw_mem_aw_valid),
    .bsw_mem_aw_ready   (bsw_mem_aw_ready),
    .bsw_mem_aw_data    (bsw_mem_aw_data),
    .bsw_mem_w_valid    (bsw_mem_w_valid),
    .bsw_mem_w_ready    (bsw_mem_w_ready),
    .bsw_mem_w_data     (bsw_mem_w_data),
    .bsw_mem_w_strb     (bsw_mem_w_strb),
    .bsw_mem_w_last     (bsw_mem_w_last),
    .mem_bsw_b_valid    (mem_bsw_b_valid),
    .mem_bsw_b_resp     (mem_bsw_b_resp)
  );

  // Not read: doc/refc.rst gives rfc this idle level, doc/interfaces.rst names no reader
  wire pipe_unused = &{1'b0, rfc_idle};

endmodule
