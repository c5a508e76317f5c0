// fv_mem_port: memory port of Fulmar-VENC (unit top, core and AXI clock domains).
// Function: one port per internal client (doc/interfaces.rst, memory-port client interface;
//   client number = AXI ID), round-robin read and write arbitration, return buffers reserved
//   per burst, MAX_RD_OUT / MAX_WR_OUT outstanding limits, write slots reserved for RECW and
//   for STGW and BSW, per-channel token-bucket regulators, AxQOS from CH_QOS, local completion
//   of requests of aborted frames, bus-error reports to sch. fv_mem_xing crosses to the AXI
//   domain (fv_fifo_async for AR, AW, W, R, B), where fv_mem_axi drives the AXI4 master (INCR,
//   AxSIZE the bus width). doc/mem.rst gives the microarchitecture.
// Latency (idle port): client AR or AW transfer to the crossing FIFO write 2 core edges, then
//   2..3 AXI edges (pointer synchronizer) + 1 AXI edge to ARVALID or AWVALID; R transfer on AXI
//   to client r_valid 2..3 core edges (crossing) + 3 (return buffer); B transfer to b_valid
//   2..3 core edges + 1; read of an aborted frame: AR transfer to r_valid 2 core edges.
// Handshakes: client streams valid/ready, b_valid an event, mem_sch_err a stream, AXI4.
// Parameters are the configuration (CFG_* names without prefix) plus the buffer sizes below,
//   checked at elaboration.
module fv_mem_port #(
  parameter integer       NUM_CH           = 8,        // channels
  parameter integer       MAX_WIDTH        = 4096,     // configuration constants (fv_cfg_*.vh)
  parameter integer       MAX_HEIGHT       = 2304,
  parameter integer       P_SR_X           = 128,
  parameter integer       P_SR_Y           = 64,
  parameter integer       B_SR_X           = 64,
  parameter integer       B_SR_Y           = 32,
  parameter integer       IME_CAND         = 16,
  parameter integer       RFC_BANKS        = 16,
  parameter integer       BELT_BYTES       = 131072,
  parameter integer       P_BELT_ROWS      = 256,
  parameter integer       P_BELT_COLS      = 512,
  parameter integer       B_BELT_ROWS      = 160,
  parameter integer       B_BELT_COLS      = 400,
  parameter integer       GROUP_ROWS       = 4,
  parameter integer       GROUP_SKEW       = 2,
  parameter integer       ROWS_IN_TURN     = 0,
  parameter integer       AXI_DATA_W       = 128,      // AXI data bus, bits (64 or 128)
  parameter integer       AXI_ADDR_W       = 40,       // AXI address, bits
  parameter integer       AXI_ID_W         = 4,        // AXI ID, bits
  parameter integer       MAX_RD_OUT       = 32,       // reads outstanding
  parameter integer       MAX_WR_OUT       = 16,       // writes outstanding
  parameter integer       FRAMES_IN_FLIGHT = 4,        // frame tags
  parameter integer       RBUF_BEATS       = 32,       // return buffer per read client, beats
  parameter integer       RBUF_SRC_BEATS   = 64,       // return buffer of SRC, beats
  parameter integer       RBUF_FILL_BEATS  = 64,       // return buffer of FILL, beats
  parameter integer       RBUF_CF_BEATS    = 128,      // return buffer of CFETCH, beats
  parameter integer       ORD_DEPTH        = 16,       // bursts in flight per client
  parameter integer       XFIFO_DEPTH      = 8,        // R and W crossing FIFOs, entries
  parameter integer       XREQ_DEPTH       = 4,        // AR, AW and B crossing FIFOs, entries
  parameter         [3:0] AXI_CACHE        = 4'b0011,  // AxCACHE: normal non-cacheable bufferable
  parameter         [2:0] AXI_PROT         = 3'b010    // AxPROT: unprivileged, non-secure, data
) (
  // Core clock domain
  clk,
  rst_n,
  // AXI clock domain
  axi_clk,
  axi_rst_n,
  // Abort, tags in use and soft-reset drain (sch)
  sch_abort,
  sch_tag_vld,
  sch_drain,
  // Channel registers (sch register outputs, core domain)
  sch_reg_qos,
  sch_reg_rate,
  sch_reg_depth,
  sch_reg_depth_wr,
  // Bus-error reports (mem to sch)
  mem_sch_err_valid,
  mem_sch_err_ready,
  mem_sch_err_data,
  mem_sch_err_merged,
  // Status
  mem_idle,
  // Client desc (ID 0, R,W): sch: descriptor reads, status writes
  desc_mem_ar_valid,
  desc_mem_ar_ready,
  desc_mem_ar_data,
  mem_desc_r_valid,
  mem_desc_r_ready,
  mem_desc_r_data,
  mem_desc_r_last,
  mem_desc_r_resp,
  desc_mem_aw_valid,
  desc_mem_aw_ready,
  desc_mem_aw_data,
  desc_mem_w_valid,
  desc_mem_w_ready,
  desc_mem_w_data,
  desc_mem_w_strb,
  desc_mem_w_last,
  mem_desc_b_valid,
  mem_desc_b_resp,
  // Client src (ID 1, R): src: source rows
  src_mem_ar_valid,
  src_mem_ar_ready,
  src_mem_ar_data,
  mem_src_r_valid,
  mem_src_r_ready,
  mem_src_r_data,
  mem_src_r_last,
  mem_src_r_resp,
  // Client fill (ID 2, R): rfc: belt fill tiles
  fill_mem_ar_valid,
  fill_mem_ar_ready,
  fill_mem_ar_data,
  mem_fill_r_valid,
  mem_fill_r_ready,
  mem_fill_r_data,
  mem_fill_r_last,
  mem_fill_r_resp,
  // Client cfetch (ID 3, R): mc: chroma reference tiles
  cfetch_mem_ar_valid,
  cfetch_mem_ar_ready,
  cfetch_mem_ar_data,
  mem_cfetch_r_valid,
  mem_cfetch_r_ready,
  mem_cfetch_r_data,
  mem_cfetch_r_last,
  mem_cfetch_r_resp,
  // Client colr (ID 4, R): nbr: colocated reads
  colr_mem_ar_valid,
  colr_mem_ar_ready,
  colr_mem_ar_data,
  mem_colr_r_valid,
  mem_colr_r_ready,
  mem_colr_r_data,
  mem_colr_r_last,
  mem_colr_r_resp,
  // Client colw (ID 5, W): nbr: colocated writes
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
  // Client recw (ID 6, W): dbf: reconstructed tiles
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
  // Client dbsv (ID 7, R,W): dbf: deblocking save and restore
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
  // Client stgw (ID 8, W): vlc: row staging writes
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
  // Client stgr (ID 9, R): nal: row staging reads
  stgr_mem_ar_valid,
  stgr_mem_ar_ready,
  stgr_mem_ar_data,
  mem_stgr_r_valid,
  mem_stgr_r_ready,
  mem_stgr_r_data,
  mem_stgr_r_last,
  mem_stgr_r_resp,
  // Client bsw (ID 10, W): nal: bitstream ring writes
  bsw_mem_aw_valid,
  bsw_mem_aw_ready,
  bsw_mem_aw_data,
  bsw_mem_w_valid,
  bsw_mem_w_ready,
  bsw_mem_w_data,
  bsw_mem_w_strb,
  bsw_mem_w_last,
  mem_bsw_b_valid,
  mem_bsw_b_resp,
  // AXI4 master: write address channel
  m_axi_awid,
  m_axi_awaddr,
  m_axi_awlen,
  m_axi_awsize,
  m_axi_awburst,
  m_axi_awlock,
  m_axi_awcache,
  m_axi_awprot,
  m_axi_awqos,
  m_axi_awvalid,
  m_axi_awready,
  // AXI4 master: write data channel
  m_axi_wdata,
  m_axi_wstrb,
  m_axi_wlast,
  m_axi_wvalid,
  m_axi_wready,
  // AXI4 master: write response channel
  m_axi_bid,
  m_axi_bresp,
  m_axi_bvalid,
  m_axi_bready,
  // AXI4 master: read address channel
  m_axi_arid,
  m_axi_araddr,
  m_axi_arlen,
  m_axi_arsize,
  m_axi_arburst,
  m_axi_arlock,
  m_axi_arcache,
  m_axi_arprot,
  m_axi_arqos,
  m_axi_arvalid,
  m_axi_arready,
  // AXI4 master: read data channel
  m_axi_rid,
  m_axi_rdata,
  m_axi_rresp,
  m_axi_rlast,
  m_axi_rvalid,
  m_axi_rready
);

  // Configuration constants under their CFG_* names for the derived-value include. Most of
  // them size other units; the memory port reads the channel, tag and AXI values only.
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

  // Client sets (bit i = client number i, doc/interfaces.rst client list)
  localparam [FV_NUM_CLI-1:0] RD_MASK = (1 << FV_CLI_DESC) | (1 << FV_CLI_SRC) |
                                        (1 << FV_CLI_FILL) | (1 << FV_CLI_CFETCH) |
                                        (1 << FV_CLI_COLR) | (1 << FV_CLI_DBSV) |
                                        (1 << FV_CLI_STGR);
  localparam [FV_NUM_CLI-1:0] WR_MASK = (1 << FV_CLI_DESC) | (1 << FV_CLI_COLW) |
                                        (1 << FV_CLI_RECW) | (1 << FV_CLI_DBSV) |
                                        (1 << FV_CLI_STGW) | (1 << FV_CLI_BSW);
  localparam [FV_NUM_CLI-1:0] REC_MASK = (1 << FV_CLI_RECW);
  localparam [FV_NUM_CLI-1:0] BS_MASK = (1 << FV_CLI_STGW) | (1 << FV_CLI_BSW);
  localparam integer MAX_BURST = 1 << FV_MEM_LEN_W;  // beats of the longest burst
  localparam integer QOS_W = 4;
  localparam integer REQ_REC_W = QOS_W + AXI_ID_W + FV_MEM_LEN_W + FV_MEM_ADDR_W;
  localparam integer W_REC_W = 1 + FV_MEM_STRB_W + FV_MEM_DATA_W;
  localparam integer R_REC_W = AXI_ID_W + FV_MRSP_W + 1 + FV_MEM_DATA_W;
  localparam integer B_REC_W = AXI_ID_W + FV_MRSP_W;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks: each failing check reports its rule and instantiates a module that does
  // not exist, so that elaboration stops in every tool.
  // ---------------------------------------------------------------------------------------------
  generate
    if (NUM_CH < 1 || NUM_CH > 8) begin : g_bad_num_ch
      $error("fv_mem_port: NUM_CH must lie in 1..8");
      fv_mem_illegal_parameter u_stop ();
    end
    if (FRAMES_IN_FLIGHT != 4) begin : g_bad_frames
      $error("fv_mem_port: FRAMES_IN_FLIGHT must be 4 (2-bit frame tag)");
      fv_mem_illegal_parameter u_stop ();
    end
    if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : g_bad_data_w
      $error("fv_mem_port: AXI_DATA_W must be 64 or 128");
      fv_mem_illegal_parameter u_stop ();
    end
    if (AXI_ADDR_W < 32 || AXI_ADDR_W > 64) begin : g_bad_addr_w
      $error("fv_mem_port: AXI_ADDR_W must lie in 32..64");
      fv_mem_illegal_parameter u_stop ();
    end
    if (AXI_ID_W < FV_CLI_W) begin : g_bad_id_w
      $error("fv_mem_port: AXI_ID_W must hold every client number");
      fv_mem_illegal_parameter u_stop ();
    end
    if (MAX_RD_OUT < 1 || MAX_RD_OUT > 32) begin : g_bad_rd_out
      $error("fv_mem_port: MAX_RD_OUT must lie in 1..32");
      fv_mem_illegal_parameter u_stop ();
    end
    if (MAX_WR_OUT > 16 || MAX_WR_OUT < FV_WR_RSV_REC + FV_WR_RSV_BS + 1) begin : g_bad_wr_out
      $error("fv_mem_port: MAX_WR_OUT must lie in RSV_REC + RSV_BS + 1 .. 16");
      fv_mem_illegal_parameter u_stop ();
    end
    if (RBUF_BEATS < MAX_BURST || RBUF_SRC_BEATS < MAX_BURST || RBUF_FILL_BEATS < MAX_BURST ||
        (RBUF_BEATS & (RBUF_BEATS - 1)) != 0 || (RBUF_SRC_BEATS & (RBUF_SRC_BEATS - 1)) != 0 ||
        (RBUF_FILL_BEATS & (RBUF_FILL_BEATS - 1)) != 0 || RBUF_BEATS > 1024 ||
        RBUF_SRC_BEATS > 1024 || RBUF_FILL_BEATS > 1024 || RBUF_CF_BEATS < MAX_BURST ||
        (RBUF_CF_BEATS & (RBUF_CF_BEATS - 1)) != 0 || RBUF_CF_BEATS > 1024) begin : g_bad_rbuf
      $error("fv_mem_port: return buffers must be powers of two of 32..1024 beats");
      fv_mem_illegal_parameter u_stop ();
    end
    if (ORD_DEPTH < 2 || ORD_DEPTH > 64 || (ORD_DEPTH & (ORD_DEPTH - 1)) != 0) begin : g_bad_ord
      $error("fv_mem_port: ORD_DEPTH must be a power of two of 2..64");
      fv_mem_illegal_parameter u_stop ();
    end
    if (XFIFO_DEPTH < 8 || XFIFO_DEPTH > 64 || (XFIFO_DEPTH & (XFIFO_DEPTH - 1)) != 0 ||
        XREQ_DEPTH < 2 || XREQ_DEPTH > 64 ||
        (XREQ_DEPTH & (XREQ_DEPTH - 1)) != 0) begin : g_bad_xfifo
      $error("fv_mem_port: crossing FIFOs: XFIFO_DEPTH 8..64, XREQ_DEPTH 2..64, powers of two");
      fv_mem_illegal_parameter u_stop ();
    end
  endgenerate

  // Core clock domain
  input wire clk;  // core_clk
  input wire rst_n;  // core reset (synchronized)
  // AXI clock domain
  input wire axi_clk;  // axi_aclk
  input wire axi_rst_n;  // AXI reset (synchronized)
  // Abort, tags in use and soft-reset drain (sch)
  input wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  input wire [FV_TAG_N-1:0] sch_tag_vld;  // frame-parameter table entry t valid
  input wire sch_drain;  // CTRL.SOFT_RST pending: no new AXI request, WSTRB zero
  // Channel registers (sch register outputs, core domain)
  input wire [NUM_CH*4-1:0] sch_reg_qos;  // CH_QOS.AXQOS per channel
  input wire [NUM_CH*16-1:0] sch_reg_rate;  // CH_REG_RATE.RATE per channel
  input wire [NUM_CH*24-1:0] sch_reg_depth;  // CH_REG_DEPTH.DEPTH per channel
  input wire [NUM_CH-1:0] sch_reg_depth_wr;  // event: CH_REG_DEPTH written
  // Bus-error reports (mem to sch)
  output wire mem_sch_err_valid;  // report offered
  input wire mem_sch_err_ready;  // sch takes it
  output wire [FV_MERR_W-1:0] mem_sch_err_data;  // report record (FV_MERR)
  output wire [7:0] mem_sch_err_merged;  // errors merged into an earlier report (saturating)
  // Status
  output wire mem_idle;  // nothing queued or outstanding (registered)
  // Client desc (ID 0, R,W): sch: descriptor reads, status writes
  input wire desc_mem_ar_valid;  // read request valid
  output wire desc_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] desc_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_desc_r_valid;  // read beat valid
  input wire mem_desc_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_desc_r_data;  // read data
  output wire mem_desc_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_desc_r_resp;  // response (FV_MRSP_*)
  input wire desc_mem_aw_valid;  // write request valid
  output wire desc_mem_aw_ready;  // write request ready
  input wire [FV_MRQ_W-1:0] desc_mem_aw_data;  // write request record (FV_MRQ)
  input wire desc_mem_w_valid;  // write beat valid
  output wire desc_mem_w_ready;  // write beat ready
  input wire [FV_MEM_DATA_W-1:0] desc_mem_w_data;  // write data
  input wire [FV_MEM_STRB_W-1:0] desc_mem_w_strb;  // byte strobes
  input wire desc_mem_w_last;  // last beat of the burst
  output wire mem_desc_b_valid;  // event: write response
  output wire [FV_MRSP_W-1:0] mem_desc_b_resp;  // response (FV_MRSP_*)
  // Client src (ID 1, R): src: source rows
  input wire src_mem_ar_valid;  // read request valid
  output wire src_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] src_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_src_r_valid;  // read beat valid
  input wire mem_src_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_src_r_data;  // read data
  output wire mem_src_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_src_r_resp;  // response (FV_MRSP_*)
  // Client fill (ID 2, R): rfc: belt fill tiles
  input wire fill_mem_ar_valid;  // read request valid
  output wire fill_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] fill_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_fill_r_valid;  // read beat valid
  input wire mem_fill_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_fill_r_data;  // read data
  output wire mem_fill_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_fill_r_resp;  // response (FV_MRSP_*)
  // Client cfetch (ID 3, R): mc: chroma reference tiles
  input wire cfetch_mem_ar_valid;  // read request valid
  output wire cfetch_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] cfetch_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_cfetch_r_valid;  // read beat valid
  input wire mem_cfetch_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_cfetch_r_data;  // read data
  output wire mem_cfetch_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_cfetch_r_resp;  // response (FV_MRSP_*)
  // Client colr (ID 4, R): nbr: colocated reads
  input wire colr_mem_ar_valid;  // read request valid
  output wire colr_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] colr_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_colr_r_valid;  // read beat valid
  input wire mem_colr_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_colr_r_data;  // read data
  output wire mem_colr_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_colr_r_resp;  // response (FV_MRSP_*)
  // Client colw (ID 5, W): nbr: colocated writes
  input wire colw_mem_aw_valid;  // write request valid
  output wire colw_mem_aw_ready;  // write request ready
  input wire [FV_MRQ_W-1:0] colw_mem_aw_data;  // write request record (FV_MRQ)
  input wire colw_mem_w_valid;  // write beat valid
  output wire colw_mem_w_ready;  // write beat ready
  input wire [FV_MEM_DATA_W-1:0] colw_mem_w_data;  // write data
  input wire [FV_MEM_STRB_W-1:0] colw_mem_w_strb;  // byte strobes
  input wire colw_mem_w_last;  // last beat of the burst
  output wire mem_colw_b_valid;  // event: write response
  output wire [FV_MRSP_W-1:0] mem_colw_b_resp;  // response (FV_MRSP_*)
  // Client recw (ID 6, W): dbf: reconstructed tiles
  input wire recw_mem_aw_valid;  // write request valid
  output wire recw_mem_aw_ready;  // write request ready
  input wire [FV_MRQ_W-1:0] recw_mem_aw_data;  // write request record (FV_MRQ)
  input wire recw_mem_w_valid;  // write beat valid
  output wire recw_mem_w_ready;  // write beat ready
  input wire [FV_MEM_DATA_W-1:0] recw_mem_w_data;  // write data
  input wire [FV_MEM_STRB_W-1:0] recw_mem_w_strb;  // byte strobes
  input wire recw_mem_w_last;  // last beat of the burst
  output wire mem_recw_b_valid;  // event: write response
  output wire [FV_MRSP_W-1:0] mem_recw_b_resp;  // response (FV_MRSP_*)
  // Client dbsv (ID 7, R,W): dbf: deblocking save and restore
  input wire dbsv_mem_ar_valid;  // read request valid
  output wire dbsv_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] dbsv_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_dbsv_r_valid;  // read beat valid
  input wire mem_dbsv_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_dbsv_r_data;  // read data
  output wire mem_dbsv_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_dbsv_r_resp;  // response (FV_MRSP_*)
  input wire dbsv_mem_aw_valid;  // write request valid
  output wire dbsv_mem_aw_ready;  // write request ready
  input wire [FV_MRQ_W-1:0] dbsv_mem_aw_data;  // write request record (FV_MRQ)
  input wire dbsv_mem_w_valid;  // write beat valid
  output wire dbsv_mem_w_ready;  // write beat ready
  input wire [FV_MEM_DATA_W-1:0] dbsv_mem_w_data;  // write data
  input wire [FV_MEM_STRB_W-1:0] dbsv_mem_w_strb;  // byte strobes
  input wire dbsv_mem_w_last;  // last beat of the burst
  output wire mem_dbsv_b_valid;  // event: write response
  output wire [FV_MRSP_W-1:0] mem_dbsv_b_resp;  // response (FV_MRSP_*)
  // Client stgw (ID 8, W): vlc: row staging writes
  input wire stgw_mem_aw_valid;  // write request valid
  output wire stgw_mem_aw_ready;  // write request ready
  input wire [FV_MRQ_W-1:0] stgw_mem_aw_data;  // write request record (FV_MRQ)
  input wire stgw_mem_w_valid;  // write beat valid
  output wire stgw_mem_w_ready;  // write beat ready
  input wire [FV_MEM_DATA_W-1:0] stgw_mem_w_data;  // write data
  input wire [FV_MEM_STRB_W-1:0] stgw_mem_w_strb;  // byte strobes
  input wire stgw_mem_w_last;  // last beat of the burst
  output wire mem_stgw_b_valid;  // event: write response
  output wire [FV_MRSP_W-1:0] mem_stgw_b_resp;  // response (FV_MRSP_*)
  // Client stgr (ID 9, R): nal: row staging reads
  input wire stgr_mem_ar_valid;  // read request valid
  output wire stgr_mem_ar_ready;  // read request ready
  input wire [FV_MRQ_W-1:0] stgr_mem_ar_data;  // read request record (FV_MRQ)
  output wire mem_stgr_r_valid;  // read beat valid
  input wire mem_stgr_r_ready;  // read beat ready
  output wire [FV_MEM_DATA_W-1:0] mem_stgr_r_data;  // read data
  output wire mem_stgr_r_last;  // last beat of the burst
  output wire [FV_MRSP_W-1:0] mem_stgr_r_resp;  // response (FV_MRSP_*)
  // Client bsw (ID 10, W): nal: bitstream ring writes
  input wire bsw_mem_aw_valid;  // write request valid
  output wire bsw_mem_aw_ready;  // write request ready
  input wire [FV_MRQ_W-1:0] bsw_mem_aw_data;  // write request record (FV_MRQ)
  input wire bsw_mem_w_valid;  // write beat valid
  output wire bsw_mem_w_ready;  // write beat ready
  input wire [FV_MEM_DATA_W-1:0] bsw_mem_w_data;  // write data
  input wire [FV_MEM_STRB_W-1:0] bsw_mem_w_strb;  // byte strobes
  input wire bsw_mem_w_last;  // last beat of the burst
  output wire mem_bsw_b_valid;  // event: write response
  output wire [FV_MRSP_W-1:0] mem_bsw_b_resp;  // response (FV_MRSP_*)
  // AXI4 master: write address channel
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  // AXI4 master: write data channel
  output wire [AXI_DATA_W-1:0] m_axi_wdata;
  output wire [AXI_DATA_W/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  // AXI4 master: write response channel
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  // AXI4 master: read address channel
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  // AXI4 master: read data channel
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // ---------------------------------------------------------------------------------------------
  // Client ports packed by client number (element i at [i * W +: W]); clients without a read
  // or write port are tied off here and have no logic in fv_mem_core.
  // ---------------------------------------------------------------------------------------------
  wire [              FV_NUM_CLI-1:0] ar_valid;
  wire [              FV_NUM_CLI-1:0] ar_ready;
  wire [     FV_NUM_CLI*FV_MRQ_W-1:0] ar_rec;
  wire [              FV_NUM_CLI-1:0] r_valid;
  wire [              FV_NUM_CLI-1:0] r_ready;
  wire [FV_NUM_CLI*FV_MEM_DATA_W-1:0] r_data;
  wire [              FV_NUM_CLI-1:0] r_last;
  wire [    FV_NUM_CLI*FV_MRSP_W-1:0] r_resp;
  wire [              FV_NUM_CLI-1:0] aw_valid;
  wire [              FV_NUM_CLI-1:0] aw_ready;
  wire [     FV_NUM_CLI*FV_MRQ_W-1:0] aw_rec;
  wire [              FV_NUM_CLI-1:0] w_valid;
  wire [              FV_NUM_CLI-1:0] w_ready;
  wire [FV_NUM_CLI*FV_MEM_DATA_W-1:0] w_data;
  wire [FV_NUM_CLI*FV_MEM_STRB_W-1:0] w_strb;
  wire [              FV_NUM_CLI-1:0] w_last;
  wire [              FV_NUM_CLI-1:0] b_valid;
  wire [    FV_NUM_CLI*FV_MRSP_W-1:0] b_resp;

  assign ar_valid[0]                             = desc_mem_ar_valid;
  assign desc_mem_ar_ready                       = ar_ready[0];
  assign ar_rec[0*FV_MRQ_W+:FV_MRQ_W]            = desc_mem_ar_data;
  assign mem_desc_r_valid                        = r_valid[0];
  assign r_ready[0]                              = mem_desc_r_ready;
  assign mem_desc_r_data                         = r_data[0*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_desc_r_last                         = r_last[0];
  assign mem_desc_r_resp                         = r_resp[0*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[0]                             = desc_mem_aw_valid;
  assign desc_mem_aw_ready                       = aw_ready[0];
  assign aw_rec[0*FV_MRQ_W+:FV_MRQ_W]            = desc_mem_aw_data;
  assign w_valid[0]                              = desc_mem_w_valid;
  assign desc_mem_w_ready                        = w_ready[0];
  assign w_data[0*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = desc_mem_w_data;
  assign w_strb[0*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = desc_mem_w_strb;
  assign w_last[0]                               = desc_mem_w_last;
  assign mem_desc_b_valid                        = b_valid[0];
  assign mem_desc_b_resp                         = b_resp[0*FV_MRSP_W+:FV_MRSP_W];
  assign ar_valid[1]                             = src_mem_ar_valid;
  assign src_mem_ar_ready                        = ar_ready[1];
  assign ar_rec[1*FV_MRQ_W+:FV_MRQ_W]            = src_mem_ar_data;
  assign mem_src_r_valid                         = r_valid[1];
  assign r_ready[1]                              = mem_src_r_ready;
  assign mem_src_r_data                          = r_data[1*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_src_r_last                          = r_last[1];
  assign mem_src_r_resp                          = r_resp[1*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[1]                             = 1'b0;
  assign aw_rec[1*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign w_valid[1]                              = 1'b0;
  assign w_data[1*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = {FV_MEM_DATA_W{1'b0}};
  assign w_strb[1*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = {FV_MEM_STRB_W{1'b0}};
  assign w_last[1]                               = 1'b0;
  assign ar_valid[2]                             = fill_mem_ar_valid;
  assign fill_mem_ar_ready                       = ar_ready[2];
  assign ar_rec[2*FV_MRQ_W+:FV_MRQ_W]            = fill_mem_ar_data;
  assign mem_fill_r_valid                        = r_valid[2];
  assign r_ready[2]                              = mem_fill_r_ready;
  assign mem_fill_r_data                         = r_data[2*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_fill_r_last                         = r_last[2];
  assign mem_fill_r_resp                         = r_resp[2*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[2]                             = 1'b0;
  assign aw_rec[2*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign w_valid[2]                              = 1'b0;
  assign w_data[2*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = {FV_MEM_DATA_W{1'b0}};
  assign w_strb[2*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = {FV_MEM_STRB_W{1'b0}};
  assign w_last[2]                               = 1'b0;
  assign ar_valid[3]                             = cfetch_mem_ar_valid;
  assign cfetch_mem_ar_ready                     = ar_ready[3];
  assign ar_rec[3*FV_MRQ_W+:FV_MRQ_W]            = cfetch_mem_ar_data;
  assign mem_cfetch_r_valid                      = r_valid[3];
  assign r_ready[3]                              = mem_cfetch_r_ready;
  assign mem_cfetch_r_data                       = r_data[3*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_cfetch_r_last                       = r_last[3];
  assign mem_cfetch_r_resp                       = r_resp[3*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[3]                             = 1'b0;
  assign aw_rec[3*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign w_valid[3]                              = 1'b0;
  assign w_data[3*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = {FV_MEM_DATA_W{1'b0}};
  assign w_strb[3*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = {FV_MEM_STRB_W{1'b0}};
  assign w_last[3]                               = 1'b0;
  assign ar_valid[4]                             = colr_mem_ar_valid;
  assign colr_mem_ar_ready                       = ar_ready[4];
  assign ar_rec[4*FV_MRQ_W+:FV_MRQ_W]            = colr_mem_ar_data;
  assign mem_colr_r_valid                        = r_valid[4];
  assign r_ready[4]                              = mem_colr_r_ready;
  assign mem_colr_r_data                         = r_data[4*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_colr_r_last                         = r_last[4];
  assign mem_colr_r_resp                         = r_resp[4*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[4]                             = 1'b0;
  assign aw_rec[4*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign w_valid[4]                              = 1'b0;
  assign w_data[4*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = {FV_MEM_DATA_W{1'b0}};
  assign w_strb[4*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = {FV_MEM_STRB_W{1'b0}};
  assign w_last[4]                               = 1'b0;
  assign ar_valid[5]                             = 1'b0;
  assign ar_rec[5*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign r_ready[5]                              = 1'b0;
  assign aw_valid[5]                             = colw_mem_aw_valid;
  assign colw_mem_aw_ready                       = aw_ready[5];
  assign aw_rec[5*FV_MRQ_W+:FV_MRQ_W]            = colw_mem_aw_data;
  assign w_valid[5]                              = colw_mem_w_valid;
  assign colw_mem_w_ready                        = w_ready[5];
  assign w_data[5*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = colw_mem_w_data;
  assign w_strb[5*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = colw_mem_w_strb;
  assign w_last[5]                               = colw_mem_w_last;
  assign mem_colw_b_valid                        = b_valid[5];
  assign mem_colw_b_resp                         = b_resp[5*FV_MRSP_W+:FV_MRSP_W];
  assign ar_valid[6]                             = 1'b0;
  assign ar_rec[6*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign r_ready[6]                              = 1'b0;
  assign aw_valid[6]                             = recw_mem_aw_valid;
  assign recw_mem_aw_ready                       = aw_ready[6];
  assign aw_rec[6*FV_MRQ_W+:FV_MRQ_W]            = recw_mem_aw_data;
  assign w_valid[6]                              = recw_mem_w_valid;
  assign recw_mem_w_ready                        = w_ready[6];
  assign w_data[6*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = recw_mem_w_data;
  assign w_strb[6*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = recw_mem_w_strb;
  assign w_last[6]                               = recw_mem_w_last;
  assign mem_recw_b_valid                        = b_valid[6];
  assign mem_recw_b_resp                         = b_resp[6*FV_MRSP_W+:FV_MRSP_W];
  assign ar_valid[7]                             = dbsv_mem_ar_valid;
  assign dbsv_mem_ar_ready                       = ar_ready[7];
  assign ar_rec[7*FV_MRQ_W+:FV_MRQ_W]            = dbsv_mem_ar_data;
  assign mem_dbsv_r_valid                        = r_valid[7];
  assign r_ready[7]                              = mem_dbsv_r_ready;
  assign mem_dbsv_r_data                         = r_data[7*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_dbsv_r_last                         = r_last[7];
  assign mem_dbsv_r_resp                         = r_resp[7*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[7]                             = dbsv_mem_aw_valid;
  assign dbsv_mem_aw_ready                       = aw_ready[7];
  assign aw_rec[7*FV_MRQ_W+:FV_MRQ_W]            = dbsv_mem_aw_data;
  assign w_valid[7]                              = dbsv_mem_w_valid;
  assign dbsv_mem_w_ready                        = w_ready[7];
  assign w_data[7*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = dbsv_mem_w_data;
  assign w_strb[7*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = dbsv_mem_w_strb;
  assign w_last[7]                               = dbsv_mem_w_last;
  assign mem_dbsv_b_valid                        = b_valid[7];
  assign mem_dbsv_b_resp                         = b_resp[7*FV_MRSP_W+:FV_MRSP_W];
  assign ar_valid[8]                             = 1'b0;
  assign ar_rec[8*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign r_ready[8]                              = 1'b0;
  assign aw_valid[8]                             = stgw_mem_aw_valid;
  assign stgw_mem_aw_ready                       = aw_ready[8];
  assign aw_rec[8*FV_MRQ_W+:FV_MRQ_W]            = stgw_mem_aw_data;
  assign w_valid[8]                              = stgw_mem_w_valid;
  assign stgw_mem_w_ready                        = w_ready[8];
  assign w_data[8*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = stgw_mem_w_data;
  assign w_strb[8*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = stgw_mem_w_strb;
  assign w_last[8]                               = stgw_mem_w_last;
  assign mem_stgw_b_valid                        = b_valid[8];
  assign mem_stgw_b_resp                         = b_resp[8*FV_MRSP_W+:FV_MRSP_W];
  assign ar_valid[9]                             = stgr_mem_ar_valid;
  assign stgr_mem_ar_ready                       = ar_ready[9];
  assign ar_rec[9*FV_MRQ_W+:FV_MRQ_W]            = stgr_mem_ar_data;
  assign mem_stgr_r_valid                        = r_valid[9];
  assign r_ready[9]                              = mem_stgr_r_ready;
  assign mem_stgr_r_data                         = r_data[9*FV_MEM_DATA_W+:FV_MEM_DATA_W];
  assign mem_stgr_r_last                         = r_last[9];
  assign mem_stgr_r_resp                         = r_resp[9*FV_MRSP_W+:FV_MRSP_W];
  assign aw_valid[9]                             = 1'b0;
  assign aw_rec[9*FV_MRQ_W+:FV_MRQ_W]            = {FV_MRQ_W{1'b0}};
  assign w_valid[9]                              = 1'b0;
  assign w_data[9*FV_MEM_DATA_W+:FV_MEM_DATA_W]  = {FV_MEM_DATA_W{1'b0}};
  assign w_strb[9*FV_MEM_STRB_W+:FV_MEM_STRB_W]  = {FV_MEM_STRB_W{1'b0}};
  assign w_last[9]                               = 1'b0;
  assign ar_valid[10]                            = 1'b0;
  assign ar_rec[10*FV_MRQ_W+:FV_MRQ_W]           = {FV_MRQ_W{1'b0}};
  assign r_ready[10]                             = 1'b0;
  assign aw_valid[10]                            = bsw_mem_aw_valid;
  assign bsw_mem_aw_ready                        = aw_ready[10];
  assign aw_rec[10*FV_MRQ_W+:FV_MRQ_W]           = bsw_mem_aw_data;
  assign w_valid[10]                             = bsw_mem_w_valid;
  assign bsw_mem_w_ready                         = w_ready[10];
  assign w_data[10*FV_MEM_DATA_W+:FV_MEM_DATA_W] = bsw_mem_w_data;
  assign w_strb[10*FV_MEM_STRB_W+:FV_MEM_STRB_W] = bsw_mem_w_strb;
  assign w_last[10]                              = bsw_mem_w_last;
  assign mem_bsw_b_valid                         = b_valid[10];
  assign mem_bsw_b_resp                          = b_resp[10*FV_MRSP_W+:FV_MRSP_W];

  // Request record fields, unpacked per client. CLI is the port's constant (it equals the
  // client number, which the checker asserts) and is not read.
  wire [FV_NUM_CLI*FV_MEM_ADDR_W-1:0] ar_addr;
  wire [ FV_NUM_CLI*FV_MEM_LEN_W-1:0] ar_len;
  wire [      FV_NUM_CLI*FV_CH_W-1:0] ar_ch;
  wire [     FV_NUM_CLI*FV_TAG_W-1:0] ar_tag;
  wire [              FV_NUM_CLI-1:0] ar_tagv;
  wire [FV_NUM_CLI*FV_MEM_ADDR_W-1:0] aw_addr;
  wire [ FV_NUM_CLI*FV_MEM_LEN_W-1:0] aw_len;
  wire [      FV_NUM_CLI*FV_CH_W-1:0] aw_ch;
  wire [     FV_NUM_CLI*FV_TAG_W-1:0] aw_tag;
  wire [              FV_NUM_CLI-1:0] aw_tagv;

  genvar k;
  generate
    for (k = 0; k < FV_NUM_CLI; k = k + 1) begin : g_unpack
      assign ar_addr[k*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] =
          ar_rec[k*FV_MRQ_W+FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W];
      assign ar_len[k*FV_MEM_LEN_W+:FV_MEM_LEN_W] = ar_rec[k*FV_MRQ_W+FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W];
      assign ar_ch[k*FV_CH_W+:FV_CH_W] = ar_rec[k*FV_MRQ_W+FV_MRQ_CH_LSB+:FV_MRQ_CH_W];
      assign ar_tag[k*FV_TAG_W+:FV_TAG_W] = ar_rec[k*FV_MRQ_W+FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W];
      assign ar_tagv[k] = ar_rec[k*FV_MRQ_W+FV_MRQ_TAGV_LSB];
      assign aw_addr[k*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] =
          aw_rec[k*FV_MRQ_W+FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W];
      assign aw_len[k*FV_MEM_LEN_W+:FV_MEM_LEN_W] = aw_rec[k*FV_MRQ_W+FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W];
      assign aw_ch[k*FV_CH_W+:FV_CH_W] = aw_rec[k*FV_MRQ_W+FV_MRQ_CH_LSB+:FV_MRQ_CH_W];
      assign aw_tag[k*FV_TAG_W+:FV_TAG_W] = aw_rec[k*FV_MRQ_W+FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W];
      assign aw_tagv[k] = aw_rec[k*FV_MRQ_W+FV_MRQ_TAGV_LSB];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Core domain
  // ---------------------------------------------------------------------------------------------
  wire                     arq_valid;  // AR crossing FIFO, core (write) side
  wire                     arq_ready;
  wire [    REQ_REC_W-1:0] arq_data;
  wire                     awq_valid;  // AW crossing FIFO, core side
  wire                     awq_ready;
  wire [    REQ_REC_W-1:0] awq_data;
  wire                     wq_valid;  // W crossing FIFO, core side
  wire                     wq_ready;
  wire [      W_REC_W-1:0] wq_data;
  wire                     rq_valid;  // R crossing FIFO, core (read) side
  wire                     rq_ready;
  wire [      R_REC_W-1:0] rq_data;
  wire                     bq_valid;  // B crossing FIFO, core side
  wire                     bq_ready;
  wire [      B_REC_W-1:0] bq_data;
  wire [     FV_CLI_W-1:0] err_cli;  // error report fields
  wire [      FV_CH_W-1:0] err_ch;
  wire [     FV_TAG_W-1:0] err_tag;
  wire                     err_tagv;
  wire                     err_wr;
  wire [    FV_MRSP_W-1:0] err_resp;
  wire [FV_MEM_ADDR_W-1:0] err_addr;

  fv_mem_core #(
    .NCLI      (FV_NUM_CLI),
    .RD_MASK   (RD_MASK),
    .WR_MASK   (WR_MASK),
    .REC_MASK  (REC_MASK),
    .BS_MASK   (BS_MASK),
    .RBUF_BEATS(RBUF_BEATS),
    .RBUF_SRC  (RBUF_SRC_BEATS),
    .RBUF_FILL (RBUF_FILL_BEATS),
    .RBUF_CF   (RBUF_CF_BEATS),
    .SRC_ID    ({{(32 - FV_CLI_W) {1'b0}}, FV_CLI_SRC}),
    .FILL_ID   ({{(32 - FV_CLI_W) {1'b0}}, FV_CLI_FILL}),
    .CF_ID     ({{(32 - FV_CLI_W) {1'b0}}, FV_CLI_CFETCH}),
    .ORD_DEPTH (ORD_DEPTH),
    .ADDR_W    (FV_MEM_ADDR_W),
    .DATA_W    (FV_MEM_DATA_W),
    .LEN_W     (FV_MEM_LEN_W),
    .CH_W      (FV_CH_W),
    .NUM_CH    (NUM_CH),
    .TAG_N     (FV_TAG_N),
    .TAG_W     (FV_TAG_W),
    .ID_W      (AXI_ID_W),
    .CLI_W     (FV_CLI_W),
    .RSP_W     (FV_MRSP_W),
    .QOS_W     (QOS_W),
    .MAX_RD_OUT(MAX_RD_OUT),
    .MAX_WR_OUT(MAX_WR_OUT),
    .RSV_REC   (FV_WR_RSV_REC),
    .RSV_BS    (FV_WR_RSV_BS),
    .RATE_W    (16),
    .DEPTH_W   (24),
    .LOST_W    (8)
  ) u_core (
    .clk             (clk),
    .rst_n           (rst_n),
    .sch_abort       (sch_abort),
    .sch_tag_vld     (sch_tag_vld),
    .sch_drain       (sch_drain),
    .sch_reg_qos     (sch_reg_qos),
    .sch_reg_rate    (sch_reg_rate),
    .sch_reg_depth   (sch_reg_depth),
    .sch_reg_depth_wr(sch_reg_depth_wr),
    .ar_valid        (ar_valid),
    .ar_ready        (ar_ready),
    .ar_addr         (ar_addr),
    .ar_len          (ar_len),
    .ar_ch           (ar_ch),
    .ar_tag          (ar_tag),
    .ar_tagv         (ar_tagv),
    .r_valid         (r_valid),
    .r_ready         (r_ready),
    .r_data          (r_data),
    .r_last          (r_last),
    .r_resp          (r_resp),
    .aw_valid        (aw_valid),
    .aw_ready        (aw_ready),
    .aw_addr         (aw_addr),
    .aw_len          (aw_len),
    .aw_ch           (aw_ch),
    .aw_tag          (aw_tag),
    .aw_tagv         (aw_tagv),
    .w_valid         (w_valid),
    .w_ready         (w_ready),
    .w_data          (w_data),
    .w_strb          (w_strb),
    .b_valid         (b_valid),
    .b_resp          (b_resp),
    .err_valid       (mem_sch_err_valid),
    .err_ready       (mem_sch_err_ready),
    .err_cli         (err_cli),
    .err_ch          (err_ch),
    .err_tag         (err_tag),
    .err_tagv        (err_tagv),
    .err_wr          (err_wr),
    .err_resp        (err_resp),
    .err_addr        (err_addr),
    .err_merged      (mem_sch_err_merged),
    .idle            (mem_idle),
    .arq_valid       (arq_valid),
    .arq_ready       (arq_ready),
    .arq_data        (arq_data),
    .awq_valid       (awq_valid),
    .awq_ready       (awq_ready),
    .awq_data        (awq_data),
    .wq_valid        (wq_valid),
    .wq_ready        (wq_ready),
    .wq_data         (wq_data),
    .rq_valid        (rq_valid),
    .rq_ready        (rq_ready),
    .rq_data         (rq_data),
    .bq_valid        (bq_valid),
    .bq_ready        (bq_ready),
    .bq_data         (bq_data)
  );

  // Error record in the FV_MERR field order.
  assign mem_sch_err_data[FV_MERR_CLI_LSB+:FV_MERR_CLI_W]   = err_cli;
  assign mem_sch_err_data[FV_MERR_CH_LSB+:FV_MERR_CH_W]     = err_ch;
  assign mem_sch_err_data[FV_MERR_TAG_LSB+:FV_MERR_TAG_W]   = err_tag;
  assign mem_sch_err_data[FV_MERR_TAGV_LSB]                 = err_tagv;
  assign mem_sch_err_data[FV_MERR_WR_LSB]                   = err_wr;
  assign mem_sch_err_data[FV_MERR_RESP_LSB+:FV_MERR_RESP_W] = err_resp;
  assign mem_sch_err_data[FV_MERR_ADDR_LSB+:FV_MERR_ADDR_W] = err_addr;

  // ---------------------------------------------------------------------------------------------
  // Clock-domain crossings and AXI4 master
  // ---------------------------------------------------------------------------------------------
  fv_mem_xing #(
    .ADDR_W     (FV_MEM_ADDR_W),
    .DATA_W     (FV_MEM_DATA_W),
    .ID_W       (AXI_ID_W),
    .LEN_W      (FV_MEM_LEN_W),
    .QOS_W      (QOS_W),
    .RSP_W      (FV_MRSP_W),
    .XFIFO_DEPTH(XFIFO_DEPTH),
    .XREQ_DEPTH (XREQ_DEPTH),
    .AXI_CACHE  (AXI_CACHE),
    .AXI_PROT   (AXI_PROT)
  ) u_xing (
    .clk          (clk),
    .rst_n        (rst_n),
    .axi_clk      (axi_clk),
    .axi_rst_n    (axi_rst_n),
    .arq_valid    (arq_valid),
    .arq_ready    (arq_ready),
    .arq_data     (arq_data),
    .awq_valid    (awq_valid),
    .awq_ready    (awq_ready),
    .awq_data     (awq_data),
    .wq_valid     (wq_valid),
    .wq_ready     (wq_ready),
    .wq_data      (wq_data),
    .rq_valid     (rq_valid),
    .rq_ready     (rq_ready),
    .rq_data      (rq_data),
    .bq_valid     (bq_valid),
    .bq_ready     (bq_ready),
    .bq_data      (bq_data),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
  );

  // Read by the checker only: the client's w_last (the beat count ends a burst), the CLI field
  // of the request records; the packed outputs of client numbers
  // without a read or write port are constants.
  wire port_unused = &{1'b0, w_last, ar_ready, r_valid, r_data, r_last, r_resp, aw_ready,
                       w_ready, b_valid, b_resp, ar_rec, aw_rec, 1'b0};

endmodule
