// fv_mc: motion compensation, stage 6a of the reconstruction unit (doc/mc.rst).
// Function: observes md's header stream to tq (md_tq_hdr, FV_MDR) and takes every header of a
//   P or B frame once, at the latest in its transfer cycle, into three 2-entry queues: luma
//   reads and lease release (every MB of a P or B frame), chroma fetch and chroma MC (inter
//   MBs). fv_mc_cfetch fetches the chroma reference tiles, fv_mc_lrd reads the luma blocks from
//   the belt and releases the lease, fv_mc_lflt and fv_mc_chroma interpolate, average Bi
//   predictions and write the MB's prediction into the mc to tq buffer half; then the MB
//   header (FV_MBH) is offered to fv_tq_mb. fv_mc_crd serves md's chroma reads (md_mc_crd)
//   through the same CFETCH client.
// Latency: the chroma fetch of an MB starts when md offers its header (the memory latency
//   runs while tq works on the previous MB); luma streams 13 cycles per quadrant and list, and
//   a half is written only after the previous header's transfer (doc/mc.rst, Cycles per MB).
// Handshakes: md_tq_hdr is observed only (valid, ready and data inputs); mc_tq ping-pong
//   handoff as producer (buffer in fv_tq_mb, free count 2 after reset); mc_rfc_brd read port;
//   mc_rfc_rel event; client CFETCH of the memory port; md_mc_crd read port (responses
//   without back-pressure).
// Reset: rst_n resets control state, counters and valids; datapath registers have enables.
module fv_mc #(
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
  clk,
  rst_n,
  md_tq_hdr_valid,
  md_tq_hdr_ready,
  md_tq_hdr_data,
  sch_ftab,
  sch_ftab_vld,
  mc_rfc_brd_valid,
  mc_rfc_brd_ready,
  mc_rfc_brd_data,
  mc_rfc_brd_rvalid,
  mc_rfc_brd_rdata,
  mc_rfc_rel_valid,
  mc_rfc_rel_data,
  cfetch_mem_ar_valid,
  cfetch_mem_ar_ready,
  cfetch_mem_ar_data,
  mem_cfetch_r_valid,
  mem_cfetch_r_ready,
  mem_cfetch_r_data,
  mem_cfetch_r_last,
  mem_cfetch_r_resp,
  mc_tq_wr_en,
  mc_tq_wr_half,
  mc_tq_wr_addr,
  mc_tq_wr_data,
  mc_tq_hdr_valid,
  mc_tq_hdr_ready,
  mc_tq_hdr_data,
  mc_tq_rel,
  md_mc_crd_valid,
  md_mc_crd_ready,
  md_mc_crd_data,
  md_mc_crd_rvalid,
  md_mc_crd_rdata
);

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

  // Captured record (one layout for the three queues): MBH, inter flag, REF, MV, uniform
  // region flags per list, frame size in MBs minus 1, chroma reference bases
  localparam integer CR_MBH_LSB = 0;
  localparam integer CR_INTER_LSB = CR_MBH_LSB + FV_MBH_W;
  localparam integer CR_REF_LSB = CR_INTER_LSB + 1;
  localparam integer CR_MV_LSB = CR_REF_LSB + 8 * FV_REFIDX_W;
  localparam integer CR_UNIF_LSB = CR_MV_LSB + 8 * FV_MV2_W;
  localparam integer CR_WM1_LSB = CR_UNIF_LSB + 2;
  localparam integer CR_HM1_LSB = CR_WM1_LSB + FV_MBX_W;
  localparam integer CR_REFC_LSB = CR_HM1_LSB + FV_MBY_W;
  localparam integer CR_W = CR_REFC_LSB + 2 * FV_MEM_ADDR_W;
  // md's chroma read request (LIST, TAG, CX, CY) and response beat (doc/mc.rst)
  localparam integer CRQ_W = 1 + FV_TAG_W + 2 * (FV_PIX_X_W - 1);
  localparam integer CRD_W = 144;
  localparam integer BPR_W = 1;  // beat part select of fv_mc_cfetch (1 bit in both configurations)

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // md to tq header stream (observed)
  input wire md_tq_hdr_valid;  // header offered by md
  input wire md_tq_hdr_ready;  // tq takes it
  input wire [FV_MDR_W-1:0] md_tq_hdr_data;  // FV_MDR record
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid bits
  // Belt block reads (luma MC)
  output wire mc_rfc_brd_valid;  // request offered
  input wire mc_rfc_brd_ready;  // rfc takes it
  output wire [FV_BRQ_W-1:0] mc_rfc_brd_data;  // FV_BRQ record
  input wire mc_rfc_brd_rvalid;  // response strobe
  input wire [FV_BRD_W-1:0] mc_rfc_brd_rdata;  // block pixels
  // Lease release
  output wire mc_rfc_rel_valid;  // event
  output wire [FV_LSR_W-1:0] mc_rfc_rel_data;  // FV_LSR record
  // Memory-port client CFETCH
  output wire cfetch_mem_ar_valid;  // read request offered
  input wire cfetch_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] cfetch_mem_ar_data;  // FV_MRQ record
  input wire mem_cfetch_r_valid;  // read beat
  output wire mem_cfetch_r_ready;  // beat taken (always)
  input wire [FV_MEM_DATA_W-1:0] mem_cfetch_r_data;  // beat data
  input wire mem_cfetch_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_cfetch_r_resp;  // response code
  // mc to tq handoff (buffer in fv_tq_mb, FV_SRCW layout)
  output wire mc_tq_wr_en;  // buffer write strobe
  output wire mc_tq_wr_half;  // half written
  output wire [FV_SRCW_AW-1:0] mc_tq_wr_addr;  // word
  output wire [FV_BUF_W-1:0] mc_tq_wr_data;  // 16 prediction bytes
  output wire mc_tq_hdr_valid;  // prediction header offered
  input wire mc_tq_hdr_ready;  // tq takes it
  output wire [FV_MBH_W-1:0] mc_tq_hdr_data;  // FV_MBH of the MB
  input wire mc_tq_rel;  // pulse: tq releases its oldest half
  // Chroma reads of md's skip test (served through CFETCH)
  input wire md_mc_crd_valid;  // request offered
  output wire md_mc_crd_ready;  // mc takes it
  input wire [CRQ_W-1:0] md_mc_crd_data;  // LIST, TAG, CX, CY
  output wire md_mc_crd_rvalid;  // response beat (nine per request, in order)
  output wire [CRD_W-1:0] md_mc_crd_rdata;  // Cb samples 0..8 at [71:0], Cr at [143:72]

  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_mc: configuration constraint violated (FV_CFG_ERR)");
    end
    if (FV_SRCW_AW != 5) begin : g_bad_aw
      $error("fv_mc: the prediction buffer map needs FV_SRCW_AW = 5");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Header capture
  // ---------------------------------------------------------------------------------------
  wire    [     FV_MBH_W-1:0] cp_mbh = md_tq_hdr_data[FV_MDR_MBH_LSB +: FV_MBH_W];
  wire    [     FV_MBK_W-1:0] cp_mbk = md_tq_hdr_data[FV_MDR_MBK_LSB +: FV_MBK_W];
  wire    [8*FV_REFIDX_W-1:0] cp_ref = md_tq_hdr_data[FV_MDR_REF_LSB +: 8*FV_REFIDX_W];
  wire    [   8*FV_MV2_W-1:0] cp_mv = md_tq_hdr_data[FV_MDR_MV_LSB +: 8*FV_MV2_W];
  wire    [     FV_TAG_W-1:0] cp_tag = cp_mbh[FV_MBH_TAG_LSB +: FV_MBH_TAG_W];
  wire    [   FV_FTYPE_W-1:0] cp_ft = cp_mbh[FV_MBH_FT_LSB +: FV_MBH_FT_W];
  wire                        cp_inter = (cp_mbk >= FV_MBK_P_SKIP);

  // Frame-table entry of the header's tag
  reg     [     FV_FTB_W-1:0] cp_ftb;
  integer                     kt;
  always @* begin
    cp_ftb = {FV_FTB_W{1'b0}};
    for (kt = 0; kt < FV_TAG_N; kt = kt + 1) begin
      if (cp_tag == kt[FV_TAG_W-1:0]) cp_ftb = sch_ftab[kt*FV_FTB_W +: FV_FTB_W];
    end
  end

  // Uniform list l: every quadrant uses l with the MV of quadrant 0
  reg     [1:0] cp_unif;
  integer       ul;
  integer       uq;
  always @* begin
    for (ul = 0; ul < 2; ul = ul + 1) begin
      cp_unif[ul] = 1'b1;
      for (uq = 0; uq < 4; uq = uq + 1) begin
        if ((cp_ref[(2*uq+ul)*FV_REFIDX_W +: FV_REFIDX_W] == FV_REFIDX_NONE) ||
            (cp_mv[(2*uq+ul)*FV_MV2_W +: FV_MV2_W] != cp_mv[ul*FV_MV2_W +: FV_MV2_W])) begin
          cp_unif[ul] = 1'b0;
        end
      end
    end
  end

  wire [CR_W-1:0] cp_rec = {
    cp_ftb[FV_FTB_REFC_LSB +: 2*FV_MEM_ADDR_W],
    cp_ftb[FV_FTB_MBHM1_LSB +: FV_MBY_W],
    cp_ftb[FV_FTB_MBWM1_LSB +: FV_MBX_W],
    cp_unif,
    cp_mv,
    cp_ref,
    cp_inter,
    cp_mbh
  };

  reg mc_seen_q;  // the offered header has been taken
  wire cp_fire = md_tq_hdr_valid && md_tq_hdr_ready;
  wire cp_new = md_tq_hdr_valid && !mc_seen_q;
  wire cp_pb = (cp_ft != FV_FTYPE_I);
  wire lq_in_ready;
  wire fq_in_ready;
  wire hq_in_ready;
  // Room is guaranteed (doc/mc.rst, header capture); the checker asserts it
  wire cp_take = cp_new && cp_pb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_seen_q <= 1'b0;
    end else begin
      if (cp_fire) mc_seen_q <= 1'b0;
      else if (cp_new) mc_seen_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------------------
  wire            lq_valid;
  wire            lq_ready;
  wire [CR_W-1:0] lq_data;
  wire [     1:0] lq_level;
  wire            fq_valid;
  wire            fq_ready;
  wire [CR_W-1:0] fq_data;
  wire [     1:0] fq_level;
  wire            hq_valid;
  wire            hq_ready;
  wire [CR_W-1:0] hq_data;
  wire [     1:0] hq_level;

  fv_fifo_sync #(
    .WIDTH  (CR_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_lq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cp_take),
    .in_ready (lq_in_ready),
    .in_data  (cp_rec),
    .out_valid(lq_valid),
    .out_ready(lq_ready),
    .out_data (lq_data),
    .level    (lq_level)
  );

  fv_fifo_sync #(
    .WIDTH  (CR_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_fq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cp_take && cp_inter),
    .in_ready (fq_in_ready),
    .in_data  (cp_rec),
    .out_valid(fq_valid),
    .out_ready(fq_ready),
    .out_data (fq_data),
    .level    (fq_level)
  );

  fv_fifo_sync #(
    .WIDTH  (CR_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_hq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cp_take && cp_inter),
    .in_ready (hq_in_ready),
    .in_data  (cp_rec),
    .out_valid(hq_valid),
    .out_ready(hq_ready),
    .out_data (hq_data),
    .level    (hq_level)
  );

  // ---------------------------------------------------------------------------------------
  // Output halves: claims, completion counts, header
  // ---------------------------------------------------------------------------------------
  wire                lr_start;
  wire                lr_claim;
  reg  [         1:0] mc_pend_q;  // claimed MBs whose header has not been transferred
  wire                lf_done;
  wire                cr_done;
  reg  [         1:0] mc_free_q;  // output halves not claimed
  reg                 mc_rel_q;  // tq's release, counted one cycle later
  reg  [         1:0] mc_tok_q;  // claimed MBs whose chroma words are not written yet
  reg  [         1:0] mc_ldone_q;  // MBs with luma written, header not sent
  reg  [         1:0] mc_cdone_q;  // MBs with chroma written, header not sent
  reg                 mc_hv_q;
  reg  [FV_MBH_W-1:0] mc_hd_q;
  wire                mc_hfire = mc_hv_q && mc_tq_hdr_ready;
  // A half may be claimed (written) only when it is the producer's write half of the handoff:
  // every earlier header transferred and a half free (doc/interfaces.rst, Stage handoff,
  // rules 2 and 3); lr_claim arrives one cycle after the streamer used it
  wire                mc_wr_ok = (mc_free_q != 2'd0) && (mc_pend_q == 2'd0) && !lr_claim;
  wire                mc_hload = !mc_hv_q && (mc_ldone_q != 2'd0) && (mc_cdone_q != 2'd0);
  wire                oh_valid;
  wire [FV_MBH_W-1:0] oh_data;
  wire [         2:0] oh_level;
  wire                oh_in_ready;

  // MBH of each started inter MB, in MB order (the luma queue head at the start)
  fv_fifo_sync #(
    .WIDTH  (FV_MBH_W),
    .DEPTH  (4),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_oh (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (lr_start),
    .in_ready (oh_in_ready),
    .in_data  (lq_data[CR_MBH_LSB +: FV_MBH_W]),
    .out_valid(oh_valid),
    .out_ready(mc_hload),
    .out_data (oh_data),
    .level    (oh_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_free_q  <= 2'd2;
      mc_rel_q   <= 1'b0;
      mc_tok_q   <= 2'd0;
      mc_pend_q  <= 2'd0;
      mc_ldone_q <= 2'd0;
      mc_cdone_q <= 2'd0;
      mc_hv_q    <= 1'b0;
    end else begin
      mc_rel_q   <= mc_tq_rel;
      mc_free_q  <= mc_free_q - {1'b0, lr_claim} + {1'b0, mc_rel_q};
      mc_tok_q   <= mc_tok_q + {1'b0, lr_claim} - {1'b0, cr_done};
      mc_pend_q  <= mc_pend_q + {1'b0, lr_claim} - {1'b0, mc_hfire};
      mc_ldone_q <= mc_ldone_q + {1'b0, lf_done} - {1'b0, mc_hload};
      mc_cdone_q <= mc_cdone_q + {1'b0, cr_done} - {1'b0, mc_hload};
      if (mc_hload) mc_hv_q <= 1'b1;
      else if (mc_hfire) mc_hv_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mc_hload) mc_hd_q <= oh_data;
  end

  assign mc_tq_hdr_valid = mc_hv_q;
  assign mc_tq_hdr_data  = mc_hd_q;

  // ---------------------------------------------------------------------------------------
  // Luma
  // ---------------------------------------------------------------------------------------
  wire [FV_MBH_W-1:0] lq_mbh = lq_data[CR_MBH_LSB +: FV_MBH_W];
  wire                lr_row_valid;
  wire [    13*8-1:0] lr_row_px;
  wire [        12:0] lr_row_sb;
  wire                lf_wr_en;
  wire                lf_wr_half;
  wire [         4:0] lf_wr_addr;
  wire [       127:0] lf_wr_data;

  fv_mc_lrd #(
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
  ) u_lrd (
    .clk              (clk),
    .rst_n            (rst_n),
    .lr_mb_valid      (lq_valid),
    .lr_mb_ready      (lq_ready),
    .lr_mb_tag        (lq_mbh[FV_MBH_TAG_LSB +: FV_MBH_TAG_W]),
    .lr_mb_pos        (lq_mbh[FV_MBH_POS_LSB +: FV_MBH_POS_W]),
    .lr_mb_mbx        (lq_mbh[FV_MBH_MBX_LSB +: FV_MBH_MBX_W]),
    .lr_mb_mby        (lq_mbh[FV_MBH_MBY_LSB +: FV_MBH_MBY_W]),
    .lr_mb_inter      (lq_data[CR_INTER_LSB]),
    .lr_mb_ref        (lq_data[CR_REF_LSB +: 8*FV_REFIDX_W]),
    .lr_mb_mv         (lq_data[CR_MV_LSB +: 8*FV_MV2_W]),
    .lr_start         (lr_start),
    .lr_wr_ok         (mc_wr_ok),
    .lr_claim         (lr_claim),
    .mc_rfc_brd_valid (mc_rfc_brd_valid),
    .mc_rfc_brd_ready (mc_rfc_brd_ready),
    .mc_rfc_brd_data  (mc_rfc_brd_data),
    .mc_rfc_brd_rvalid(mc_rfc_brd_rvalid),
    .mc_rfc_brd_rdata (mc_rfc_brd_rdata),
    .mc_rfc_rel_valid (mc_rfc_rel_valid),
    .mc_rfc_rel_data  (mc_rfc_rel_data),
    .lr_row_valid     (lr_row_valid),
    .lr_row_px        (lr_row_px),
    .lr_row_sb        (lr_row_sb)
  );

  fv_mc_lflt #(
    .SB_W(13)
  ) u_lflt (
    .clk        (clk),
    .rst_n      (rst_n),
    .lf_in_valid(lr_row_valid),
    .lf_in_px   (lr_row_px),
    .lf_in_sb   (lr_row_sb),
    .lf_wr_en   (lf_wr_en),
    .lf_wr_half (lf_wr_half),
    .lf_wr_addr (lf_wr_addr),
    .lf_wr_data (lf_wr_data),
    .lf_done    (lf_done)
  );

  // ---------------------------------------------------------------------------------------
  // Chroma
  // ---------------------------------------------------------------------------------------
  wire [     FV_MBH_W-1:0] fq_mbh = fq_data[CR_MBH_LSB +: FV_MBH_W];
  wire [     FV_MBH_W-1:0] hq_mbh = hq_data[CR_MBH_LSB +: FV_MBH_W];
  wire [              1:0] cf_arrived;
  wire                     cr_rel;
  wire                     cr_rd_en;
  wire [              6:0] cr_rd_addr;
  wire [            255:0] cr_rd_data;
  wire                     crd_ar_valid;
  wire                     crd_ar_ready;
  wire [     FV_MRQ_W-1:0] crd_ar_data;
  wire [              7:0] crd_ar_rt;
  wire                     crd_bt_valid;
  wire [              5:0] crd_bt_addr;
  wire [        BPR_W-1:0] crd_bt_part;
  wire                     crd_bt_side;
  wire                     crd_bt_last;
  wire [FV_MEM_DATA_W-1:0] crd_bt_data;
  wire                     cr_wr_req;
  wire                     cr_wr_half;
  wire [              4:0] cr_wr_addr;
  wire [            127:0] cr_wr_data;

  fv_mc_cfetch #(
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
  ) u_cfetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .cf_mb_valid        (fq_valid),
    .cf_mb_ready        (fq_ready),
    .cf_mb_tag          (fq_mbh[FV_MBH_TAG_LSB +: FV_MBH_TAG_W]),
    .cf_mb_ch           (fq_mbh[FV_MBH_CH_LSB +: FV_MBH_CH_W]),
    .cf_mb_mbx          (fq_mbh[FV_MBH_MBX_LSB +: FV_MBH_MBX_W]),
    .cf_mb_mby          (fq_mbh[FV_MBH_MBY_LSB +: FV_MBH_MBY_W]),
    .cf_mb_ref          (fq_data[CR_REF_LSB +: 8*FV_REFIDX_W]),
    .cf_mb_mv           (fq_data[CR_MV_LSB +: 8*FV_MV2_W]),
    .cf_mb_unif         (fq_data[CR_UNIF_LSB +: 2]),
    .cf_mb_wm1          (fq_data[CR_WM1_LSB +: FV_MBX_W]),
    .cf_mb_hm1          (fq_data[CR_HM1_LSB +: FV_MBY_W]),
    .cf_mb_refc         (fq_data[CR_REFC_LSB +: 2*FV_MEM_ADDR_W]),
    .cfetch_mem_ar_valid(cfetch_mem_ar_valid),
    .cfetch_mem_ar_ready(cfetch_mem_ar_ready),
    .cfetch_mem_ar_data (cfetch_mem_ar_data),
    .mem_cfetch_r_valid (mem_cfetch_r_valid),
    .mem_cfetch_r_ready (mem_cfetch_r_ready),
    .mem_cfetch_r_data  (mem_cfetch_r_data),
    .mem_cfetch_r_last  (mem_cfetch_r_last),
    .mem_cfetch_r_resp  (mem_cfetch_r_resp),
    .cf_arrived         (cf_arrived),
    .cr_rel             (cr_rel),
    .cr_rd_en           (cr_rd_en),
    .cr_rd_addr         (cr_rd_addr),
    .cr_rd_data         (cr_rd_data),
    .crd_ar_valid       (crd_ar_valid),
    .crd_ar_ready       (crd_ar_ready),
    .crd_ar_data        (crd_ar_data),
    .crd_ar_rt          (crd_ar_rt),
    .crd_bt_valid       (crd_bt_valid),
    .crd_bt_addr        (crd_bt_addr),
    .crd_bt_part        (crd_bt_part),
    .crd_bt_side        (crd_bt_side),
    .crd_bt_last        (crd_bt_last),
    .crd_bt_data        (crd_bt_data)
  );

  fv_mc_crd #(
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
  ) u_crd (
    .clk             (clk),
    .rst_n           (rst_n),
    .sch_ftab        (sch_ftab),
    .md_mc_crd_valid (md_mc_crd_valid),
    .md_mc_crd_ready (md_mc_crd_ready),
    .md_mc_crd_data  (md_mc_crd_data),
    .md_mc_crd_rvalid(md_mc_crd_rvalid),
    .md_mc_crd_rdata (md_mc_crd_rdata),
    .crd_ar_valid    (crd_ar_valid),
    .crd_ar_ready    (crd_ar_ready),
    .crd_ar_data     (crd_ar_data),
    .crd_ar_rt       (crd_ar_rt),
    .crd_bt_valid    (crd_bt_valid),
    .crd_bt_addr     (crd_bt_addr),
    .crd_bt_part     (crd_bt_part),
    .crd_bt_side     (crd_bt_side),
    .crd_bt_last     (crd_bt_last),
    .crd_bt_data     (crd_bt_data)
  );

  fv_mc_chroma #(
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
  ) u_chroma (
    .clk        (clk),
    .rst_n      (rst_n),
    .cr_mb_valid(hq_valid),
    .cr_mb_ready(hq_ready),
    .cr_mb_mbx  (hq_mbh[FV_MBH_MBX_LSB +: FV_MBH_MBX_W]),
    .cr_mb_mby  (hq_mbh[FV_MBH_MBY_LSB +: FV_MBH_MBY_W]),
    .cr_mb_ref  (hq_data[CR_REF_LSB +: 8*FV_REFIDX_W]),
    .cr_mb_mv   (hq_data[CR_MV_LSB +: 8*FV_MV2_W]),
    .cr_mb_unif (hq_data[CR_UNIF_LSB +: 2]),
    .cr_mb_wm1  (hq_data[CR_WM1_LSB +: FV_MBX_W]),
    .cr_mb_hm1  (hq_data[CR_HM1_LSB +: FV_MBY_W]),
    .cf_arrived (cf_arrived),
    .cr_rel     (cr_rel),
    .cr_rd_en   (cr_rd_en),
    .cr_rd_addr (cr_rd_addr),
    .cr_rd_data (cr_rd_data),
    .cr_wr_ok   (mc_tok_q != 2'd0),
    .cr_wr_req  (cr_wr_req),
    .cr_wr_gnt  (!lf_wr_en),
    .cr_wr_half (cr_wr_half),
    .cr_wr_addr (cr_wr_addr),
    .cr_wr_data (cr_wr_data),
    .cr_done    (cr_done)
  );

  // Write port: luma words first, chroma words in the cycles the luma path leaves free
  assign mc_tq_wr_en   = lf_wr_en || cr_wr_req;
  assign mc_tq_wr_half = lf_wr_en ? lf_wr_half : cr_wr_half;
  assign mc_tq_wr_addr = lf_wr_en ? lf_wr_addr : cr_wr_addr;
  assign mc_tq_wr_data = lf_wr_en ? lf_wr_data : cr_wr_data;

  // Queue room is guaranteed by the handoff order (checker); valid bits of the table are
  // implied by the MB being in flight; header fields mc does not need (PT, PD, SPT, MVD,
  // intra modes), queue levels and record fields a queue does not use
  wire mc_unused = ^{lq_in_ready, fq_in_ready, hq_in_ready, oh_in_ready, oh_valid, lq_level,
                     fq_level, hq_level, oh_level, sch_ftab_vld, md_tq_hdr_data,
                     lq_data[CR_W-1:CR_MV_LSB+8*FV_MV2_W], lq_mbh, fq_mbh, hq_mbh,
                     fq_data[CR_INTER_LSB], hq_data[CR_INTER_LSB],
                     hq_data[CR_W-1:CR_REFC_LSB], cp_ftb};

endmodule
