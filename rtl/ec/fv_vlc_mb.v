// fv_vlc_mb: macroblock_layer sequencer of the CAVLC coder (ITU-T Rec. H.264, clause 7.3.5).
// Function: takes each MB from reconstruction (FV_TVH header, FV_TVB ping-pong buffer held
//   here) and issues, one element per cycle in bitstream order, raw pairs and residual blocks
//   to fv_vlc_res: the row-context select, ROWBEG at a row's first MB, mb_skip_run between
//   coded MBs of a row (P, B slices), mb_type, I_PCM (alignment point, 384 samples),
//   sub_mb_type, Intra4x4 modes, intra_chroma_pred_mode, mvd (se), coded_block_pattern (me),
//   mb_qp_delta (0, or the carrier's insertion point), the coded residual blocks with their nC,
//   MBEND, and ROWEND at a row's last MB. Skipped MBs only count into the row's skip run.
//   Row records for fv_vlc_pack: row begin (slot address, size, body offset), row end (LEAD,
//   TRAIL, counts, QP, carrier, flags, sequence number). fv_vlc_mbdec decodes the values.
// Cycles: one per raw element; a residual block with TotalCoeff 0 one, a coded block three
//   (two buffer reads), a chroma DC block two; I_PCM 97; a row's first MB five more (slot
//   address by shift and add).
// Handshakes: ping-pong handoff (interfaces, stage handoff) on tq_vlc_*; valid/ready on the
//   element and record outputs, all driven from registers.
module fv_vlc_mb #(
  parameter integer NUM_CH           = 8,       // channels
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts, each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frame tags
) (
  clk,
  rst_n,
  tq_vlc_wr_en,
  tq_vlc_wr_half,
  tq_vlc_wr_addr,
  tq_vlc_wr_data,
  tq_vlc_hdr_valid,
  tq_vlc_hdr_ready,
  tq_vlc_hdr_data,
  tq_vlc_rel,
  sch_ftab,
  sch_ftab_vld,
  sch_reg_ch_en,
  vlc_el_valid,
  vlc_el_ready,
  vlc_el_raw,
  vlc_el_code,
  vlc_el_len,
  vlc_el_tag,
  vlc_el_lvl,
  vlc_el_nc,
  vlc_el_cdc,
  vlc_el_ac,
  vlc_rb_valid,
  vlc_rb_ready,
  vlc_rb_base,
  vlc_rb_size,
  vlc_rb_bofs,
  vlc_rb_ch,
  vlc_rb_ftag,
  vlc_re_valid,
  vlc_re_ready,
  vlc_re_ch,
  vlc_re_ftag,
  vlc_re_mby,
  vlc_re_slot,
  vlc_re_lead,
  vlc_re_trail,
  vlc_re_mbcnt,
  vlc_re_qp,
  vlc_re_endqp,
  vlc_re_carrier,
  vlc_re_flg,
  vlc_re_seq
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
  input wire rst_n;  // reset, active low, async
  // Reconstruction to CAVLC handoff (buffer write port header release)
  input wire tq_vlc_wr_en;  // buffer write strobe
  input wire tq_vlc_wr_half;  // half written
  input wire [5:0] tq_vlc_wr_addr;  // word in the half (FV_TVB)
  input wire [127:0] tq_vlc_wr_data;  // 16 bytes
  input wire tq_vlc_hdr_valid;  // header offered
  output wire tq_vlc_hdr_ready;  // header taken
  input wire [FV_TVH_W-1:0] tq_vlc_hdr_data;  // FV_TVH record
  output reg tq_vlc_rel;  // pulse: oldest half released
  // Frame-parameter table (sch)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by frame tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid
  // Register copy (sch): CH_CTRL.EN; its rising edge sets the channel's SEQ to 0
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN
  // Elements (to fv_vlc_res)
  output reg vlc_el_valid;  // element offered
  input wire vlc_el_ready;  // element taken
  output reg vlc_el_raw;  // 1: raw pair, 0: block
  output reg [31:0] vlc_el_code;  // raw: code or argument
  output reg [5:0] vlc_el_len;  // raw: length
  output reg [3:0] vlc_el_tag;  // raw: packer command
  output reg [255:0] vlc_el_lvl;  // block: levels, coded order
  output reg [4:0] vlc_el_nc;  // block: nC
  output reg vlc_el_cdc;  // block: chroma DC
  output reg vlc_el_ac;  // block: 15 coefficients
  // Row-begin record (to fv_vlc_pack)
  output reg vlc_rb_valid;  // record offered
  input wire vlc_rb_ready;  // record taken
  output reg [FV_MEM_ADDR_W-1:0] vlc_rb_base;  // slot address
  output reg [19:0] vlc_rb_size;  // slot size, bytes
  output reg [19:0] vlc_rb_bofs;  // body offset, bytes
  output reg [FV_CH_W-1:0] vlc_rb_ch;  // channel
  output reg [FV_TAG_W-1:0] vlc_rb_ftag;  // frame tag
  // Row-end record (to fv_vlc_pack)
  output reg vlc_re_valid;  // record offered
  input wire vlc_re_ready;  // record taken
  output reg [FV_CH_W-1:0] vlc_re_ch;  // channel
  output reg [FV_TAG_W-1:0] vlc_re_ftag;  // frame tag
  output reg [7:0] vlc_re_mby;  // MB row
  output reg [3:0] vlc_re_slot;  // staging slot
  output reg [15:0] vlc_re_lead;  // LEAD_SKIP
  output reg [15:0] vlc_re_trail;  // TRAIL_SKIP
  output reg [15:0] vlc_re_mbcnt;  // MB_COUNT
  output reg [5:0] vlc_re_qp;  // ROW_QP
  output reg [5:0] vlc_re_endqp;  // END_QP
  output reg vlc_re_carrier;  // the row has a carrier
  output reg [4:0] vlc_re_flg;  // FV_RWF_* flags
  output reg [15:0] vlc_re_seq;  // row sequence of the channel

  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_vlc_mb: configuration constraint violated (FV_CFG_ERR)");
    end
    if ((FV_TVB_AW != 6) || (FV_BUF_W != 128) || (GROUP_ROWS != 4)) begin : g_bad_buf
      $error("fv_vlc_mb: the reconstruction-to-CAVLC buffer map is 64 words of 128 bits");
    end
  endgenerate

  // Packer commands (fv_vlc_pack)
  localparam [3:0] PK_DATA = 4'd0;
  localparam [3:0] PK_MBSEL = 4'd1;
  localparam [3:0] PK_ROWBEG = 4'd2;
  localparam [3:0] PK_QPD = 4'd3;
  localparam [3:0] PK_ALIGN = 4'd4;
  localparam [3:0] PK_ROWEND = 4'd5;
  localparam [3:0] PK_DATA_NC = 4'd6;
  localparam [3:0] PK_MBEND = 4'd7;

  // Sequencer states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_SEL = 5'd1;
  localparam [4:0] S_RBADD = 5'd2;  // slot offset: shift and add, 4 cycles
  localparam [4:0] S_RBEG = 5'd3;
  localparam [4:0] S_BODY = 5'd4;
  localparam [4:0] S_RUN = 5'd5;
  localparam [4:0] S_TYPE = 5'd6;
  localparam [4:0] S_ALIGN = 5'd7;
  localparam [4:0] S_PCM = 5'd8;
  localparam [4:0] S_SUB = 5'd9;
  localparam [4:0] S_I4 = 5'd10;
  localparam [4:0] S_CIM = 5'd11;
  localparam [4:0] S_MVD = 5'd12;
  localparam [4:0] S_CBP = 5'd13;
  localparam [4:0] S_QPD = 5'd14;
  localparam [4:0] S_BLK = 5'd15;
  localparam [4:0] S_MBEND = 5'd16;
  localparam [4:0] S_REND = 5'd17;
  localparam [4:0] S_REL = 5'd18;

  // Helpers


  // ---------------------------------------------------------------------------------------
  // Handoff: buffer, header FIFO (one entry per owned half), read half
  // ---------------------------------------------------------------------------------------
  wire                hq_valid;
  wire                hq_pop;
  wire [FV_TVH_W-1:0] h;  // header of the MB being coded
  wire [         1:0] hq_level;
  reg                 rh;  // half being read
  reg                 rd_en;
  reg  [         5:0] rd_word;
  wire [       127:0] rd_data;

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (128),
    .ADDR_W(7)
  ) u_buf (
    .clk    (clk),
    .wr_en  (tq_vlc_wr_en),
    .wr_addr({tq_vlc_wr_half, tq_vlc_wr_addr}),
    .wr_data(tq_vlc_wr_data),
    .rd_en  (rd_en),
    .rd_addr({rh, rd_word}),
    .rd_data(rd_data)
  );

  fv_fifo_sync #(
    .WIDTH  (FV_TVH_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_hq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (tq_vlc_hdr_valid),
    .in_ready (tq_vlc_hdr_ready),
    .in_data  (tq_vlc_hdr_data),
    .out_valid(hq_valid),
    .out_ready(hq_pop),
    .out_data (h),
    .level    (hq_level)
  );

  // Header fields
  wire [  FV_MBH_W-1:0] mbh = h[FV_TVH_MBH_LSB +: FV_MBH_W];
  wire [  FV_TAG_W-1:0] m_tag = mbh[FV_MBH_TAG_LSB +: FV_MBH_TAG_W];
  wire [   FV_CH_W-1:0] m_ch = mbh[FV_MBH_CH_LSB +: FV_MBH_CH_W];
  wire [FV_FTYPE_W-1:0] m_ft = mbh[FV_MBH_FT_LSB +: FV_MBH_FT_W];
  wire [  FV_MBY_W-1:0] m_mby = mbh[FV_MBH_MBY_LSB +: FV_MBH_MBY_W];
  wire [  FV_POS_W-1:0] m_pos = mbh[FV_MBH_POS_LSB +: FV_MBH_POS_W];
  wire [           1:0] m_grow = mbh[FV_MBH_GROW_LSB +: 2];
  wire [  FV_MBF_N-1:0] m_flg = mbh[FV_MBH_FLG_LSB +: FV_MBH_FLG_W];
  wire [   FV_QP_W-1:0] m_qp = mbh[FV_MBH_QP_LSB +: FV_MBH_QP_W];
  wire [           3:0] m_stg = mbh[FV_MBH_STG_LSB +: FV_MBH_STG_W];
  wire [  FV_MBK_W-1:0] m_mbk = h[FV_TVH_MBK_LSB +: FV_TVH_MBK_W];
  wire [   FV_PT_W-1:0] m_pt = h[FV_TVH_PT_LSB +: FV_TVH_PT_W];
  wire [           5:0] m_cbp = h[FV_TVH_CBP_LSB +: FV_TVH_CBP_W];



  // Frame-parameter table entry of the MB's tag
  wire [  FV_FTB_W-1:0] hd_ftb                                      [0:FV_TAG_N-1];
  genvar ga;
  generate
    for (ga = 0; ga < FV_TAG_N; ga = ga + 1) begin : g_ftb
      assign hd_ftb[ga] = sch_ftab[ga*FV_FTB_W+:FV_FTB_W];
    end
  endgenerate
  wire [FV_FTB_W-1:0] ftb = hd_ftb[m_tag];
  wire [FV_MEM_ADDR_W-1:0] f_stgb = ftb[FV_FTB_STGB_LSB +: FV_FTB_STGB_W];
  wire [19:0] f_stgsz = ftb[FV_FTB_STGSZ_LSB +: FV_FTB_STGSZ_W];
  wire [FV_MBX_W-1:0] f_wm1 = ftb[FV_FTB_MBWM1_LSB +: FV_FTB_MBWM1_W];
  wire [15:0] f_mbcnt = {{(16 - FV_MBX_W) {1'b0}}, f_wm1} + 16'd1;

  // MB kind classes
  wire m_skip = (m_mbk == FV_MBK_P_SKIP) || (m_mbk == FV_MBK_B_SKIP);
  wire m_pcm = (m_mbk == FV_MBK_IPCM);
  wire m_i4 = (m_mbk == FV_MBK_I4);
  wire m_i16 = (m_mbk == FV_MBK_I16);
  wire m_inter = (m_mbk == FV_MBK_P_INTER) || (m_mbk == FV_MBK_B_INTER);
  wire m_8x8 = m_inter && (m_pt == FV_PT_8X8);

  // ---------------------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------------------
  reg [4:0] st;
  reg [4:0] cnt;  // I4 block, sub-MB, PCM word, slot-add step
  reg [1:0] sub;  // PCM: 32-bit lane of the word
  reg [15:0] mvd_mask;  // mvd components still to code (l*8 + k*2 + c)
  reg [26:0] blk_mask;  // residual blocks still to code (coding order)
  reg [1:0] blk_ph;  // block phase: 0 decide, 1 low word, 2 high word
  reg [127:0] blk_lo;  // low word of the block being read
  reg [23:0] rb_acc;  // slot offset = slot x slot size
  reg mb_carrier;  // the MB is its row's carrier
  wire el_free;
  reg emit;  // load the element register this cycle
  reg e_raw;
  reg [31:0] e_code;
  reg [5:0] e_len;
  reg [3:0] e_tag;
  reg [255:0] e_lvl;
  reg [4:0] e_nc;
  reg [1:0] e_blk;  // {cdc, ac}

  // Per group-row state
  reg rw_coded[0:3];  // a coded MB has been seen in the row
  reg [15:0] rw_run[0:3];  // skipped MBs since the last coded MB
  reg [15:0] rw_lead[0:3];
  reg rw_cneed[0:3];  // the row needs a carrier
  reg rw_cdone[0:3];  // the carrier has been coded
  reg [15:0] seq_q[0:NUM_CH-1];
  reg [NUM_CH-1:0] en_q;  // CH_CTRL.EN one cycle ago

  assign el_free = !vlc_el_valid || vlc_el_ready;
  assign hq_pop  = (st == S_REL);

  // Syntax values of the MB (combinational decode)
  wire [31:0] ue_code;
  wire [ 5:0] ue_len;
  wire [15:0] mvd_init;
  wire [15:0] mvd_h;
  wire [26:0] blk_init;
  wire [26:0] blk_h;
  wire [ 4:0] blk_b;
  wire        blk_cdc;
  wire        blk_ac;
  wire [ 4:0] blk_nnz;
  wire [ 4:0] blk_nc;
  wire [ 3:0] i4c;
  reg  [ 2:0] dec_sel;

  always @(*) begin
    case (st)
      S_RUN:   dec_sel = 3'd0;
      S_TYPE:  dec_sel = 3'd1;
      S_SUB:   dec_sel = 3'd2;
      S_CIM:   dec_sel = 3'd3;
      S_CBP:   dec_sel = 3'd4;
      default: dec_sel = 3'd5;
    endcase
  end

  fv_vlc_mbdec #(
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
  ) u_dec (
    .dec_hdr     (h),
    .dec_sel     (dec_sel),
    .dec_run     (rw_run[m_grow]),
    .dec_cnt     (cnt),
    .dec_mvd_mask(mvd_mask),
    .dec_blk_mask(blk_mask),
    .dec_ue_code (ue_code),
    .dec_ue_len  (ue_len),
    .dec_mvd_init(mvd_init),
    .dec_mvd_h   (mvd_h),
    .dec_blk_init(blk_init),
    .dec_blk_h   (blk_h),
    .dec_blk_b   (blk_b),
    .dec_blk_cdc (blk_cdc),
    .dec_blk_ac  (blk_ac),
    .dec_blk_nnz (blk_nnz),
    .dec_blk_nc  (blk_nc),
    .dec_i4c     (i4c)
  );

  wire [31:0] pcm_word;  // I_PCM: next four samples, first at the MSB
  wire [31:0] mbend_word;  // MBEND argument
  assign pcm_word   = pcm_lane(rd_data, sub);
  assign mbend_word = mbend_arg(m_tag, m_ch, m_pos);

  // ---------------------------------------------------------------------------------------
  // Sequencer: one step per cycle; emit loads the element register
  // ---------------------------------------------------------------------------------------
  always @(*) begin
    emit    = 1'b0;
    e_raw   = 1'b1;
    e_code  = 32'd0;
    e_len   = 6'd0;
    e_tag   = PK_DATA;
    e_lvl   = 256'd0;
    e_nc    = 5'd0;
    e_blk   = 2'd0;
    rd_en   = 1'b0;
    rd_word = 6'd0;
    case (st)
      S_SEL: begin
        emit   = el_free;
        e_tag  = PK_MBSEL;
        e_code = {30'd0, m_grow};
      end
      S_RBEG: begin
        emit  = el_free && !vlc_rb_valid;
        e_tag = PK_ROWBEG;
      end
      S_RUN: begin
        emit   = el_free;
        e_tag  = PK_DATA_NC;
        e_code = ue_code;
        e_len  = ue_len;
      end
      S_TYPE, S_SUB, S_CIM, S_CBP, S_MVD: begin
        emit   = el_free && ((st != S_MVD) || (mvd_mask != 16'd0));
        e_code = ue_code;
        e_len  = ue_len;
      end
      S_ALIGN: begin
        emit    = el_free;
        e_tag   = PK_ALIGN;
        rd_en   = el_free;
        rd_word = 6'd0;
      end
      S_PCM: begin
        emit    = el_free;
        e_code  = pcm_word;
        e_len   = 6'd32;
        rd_en   = el_free && (sub == 2'd3) && (cnt != 5'd23);
        rd_word = {1'b0, cnt} + 6'd1;
      end
      S_I4: begin
        emit   = el_free;
        e_code = {28'd0, i4c};
        e_len  = i4c >= 4'd8 ? 6'd1 : 6'd4;
        if (i4c >= 4'd8) e_code = 32'd1;
      end
      S_QPD: begin
        emit   = el_free;
        e_tag  = mb_carrier ? PK_QPD : PK_DATA;
        e_code = mb_carrier ? 32'd0 : 32'd1;
        e_len  = mb_carrier ? 6'd0 : 6'd1;
      end
      S_BLK: begin
        e_raw = 1'b0;
        e_nc  = blk_nc;
        e_blk = {blk_cdc, blk_ac};
        if (blk_mask != 27'd0) begin
          if (blk_ph == 2'd0) begin
            if (blk_nnz == 5'd0) begin
              emit = el_free;
            end else begin
              rd_en   = 1'b1;
              rd_word = {blk_b, 1'b0};
            end
          end else if (blk_ph == 2'd1) begin
            if (blk_cdc) begin
              emit  = el_free;
              e_lvl = {128'd0, rd_data};
            end else begin
              rd_en   = 1'b1;
              rd_word = {blk_b, 1'b1};
            end
          end else begin
            emit  = el_free;
            e_lvl = blk_ac ? {16'd0, rd_data, blk_lo[127:16]} : {rd_data, blk_lo};
          end
        end
      end
      S_MBEND: begin
        emit   = el_free;
        e_tag  = PK_MBEND;
        e_code = mbend_word;
      end
      S_REND: begin
        emit  = el_free && !vlc_re_valid;
        e_tag = PK_ROWEND;
      end
      default: begin
        emit = 1'b0;
      end
    endcase
  end

  function [31:0] pcm_lane;  // samples in stream order, first at MSB
    input [127:0] w;
    input [1:0] l;
    reg [31:0] x;
    begin
      case (l)
        2'd0:    x = w[31:0];
        2'd1:    x = w[63:32];
        2'd2:    x = w[95:64];
        default: x = w[127:96];
      endcase
      pcm_lane = {x[7:0], x[15:8], x[23:16], x[31:24]};
    end
  endfunction


  function [31:0] mbend_arg;  // MBEND argument: {tag, channel, position}
    input [FV_TAG_W-1:0] t;
    input [FV_CH_W-1:0] c;
    input [FV_POS_W-1:0] p;
    begin
      mbend_arg                 = 32'd0;
      mbend_arg[FV_POS_W-1:0]   = p;
      mbend_arg[16 +: FV_CH_W]  = c;
      mbend_arg[24 +: FV_TAG_W] = t;
    end
  endfunction

  // Element register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vlc_el_valid <= 1'b0;
    else if (el_free) vlc_el_valid <= emit;
  end

  always @(posedge clk) begin
    if (emit) begin
      vlc_el_raw  <= e_raw;
      vlc_el_code <= e_code;
      vlc_el_len  <= e_len;
      vlc_el_tag  <= e_tag;
      vlc_el_lvl  <= e_lvl;
      vlc_el_nc   <= e_nc;
      vlc_el_cdc  <= e_blk[1];
      vlc_el_ac   <= e_blk[0];
    end
  end

  // State transitions
  wire row_first = m_flg[FV_MBF_ROW_FIRST];
  wire row_last = m_flg[FV_MBF_ROW_LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st         <= S_IDLE;
      tq_vlc_rel <= 1'b0;
      rh         <= 1'b0;
    end else begin
      tq_vlc_rel <= 1'b0;
      case (st)
        S_IDLE:  if (hq_valid) st <= S_SEL;
        S_SEL:   if (emit) st <= row_first ? S_RBADD : S_BODY;
        S_RBADD: if (cnt == 5'd3) st <= S_RBEG;
        S_RBEG:  if (emit) st <= S_BODY;
        S_BODY: begin
          if (m_skip) st <= S_MBEND;
          else if ((m_ft != FV_FTYPE_I) && rw_coded[m_grow]) st <= S_RUN;
          else st <= S_TYPE;
        end
        S_RUN:   if (emit) st <= S_TYPE;
        S_TYPE: begin
          if (emit) begin
            if (m_pcm) st <= S_ALIGN;
            else if (m_8x8) st <= S_SUB;
            else if (m_i4) st <= S_I4;
            else if (m_i16) st <= S_CIM;
            else if (m_inter) st <= S_MVD;
            else st <= S_CBP;
          end
        end
        S_ALIGN: if (emit) st <= S_PCM;
        S_PCM:   if (emit && (sub == 2'd3) && (cnt == 5'd23)) st <= S_MBEND;
        S_SUB:   if (emit && (cnt == 5'd3)) st <= S_MVD;
        S_I4:    if (emit && (cnt == 5'd15)) st <= S_CIM;
        S_CIM:   if (emit) st <= m_i16 ? S_QPD : S_CBP;
        S_MVD: begin
          if (mvd_mask == 16'd0) st <= S_CBP;
          else if (emit && (mvd_mask == mvd_h)) st <= S_CBP;
        end
        S_CBP:   if (emit) st <= (m_cbp != 6'd0) ? S_QPD : S_MBEND;
        S_QPD:   if (emit) st <= S_BLK;
        S_BLK:   if (blk_mask == 27'd0) st <= S_MBEND;
        S_MBEND: if (emit) st <= row_last ? S_REND : S_REL;
        S_REND:  if (emit) st <= S_REL;
        default: begin
          // S_REL: release the half and take the next header
          st         <= S_IDLE;
          tq_vlc_rel <= 1'b1;
          rh         <= ~rh;
        end
      endcase
    end
  end

  // Counters and masks
  always @(posedge clk) begin
    case (st)
      S_SEL: begin
        cnt    <= 5'd0;
        rb_acc <= 24'd0;
      end
      S_RBADD: begin
        if (m_stg[cnt[1:0]]) rb_acc <= rb_acc + ({4'd0, f_stgsz} << cnt[1:0]);
        cnt <= cnt + 5'd1;
      end
      S_TYPE: begin
        cnt      <= 5'd0;
        sub      <= 2'd0;
        mvd_mask <= mvd_init;
      end
      S_PCM: begin
        if (emit) begin
          sub <= sub + 2'd1;
          if (sub == 2'd3) cnt <= cnt + 5'd1;
        end
      end
      S_SUB, S_I4: if (emit) cnt <= cnt + 5'd1;
      S_MVD:       if (emit) mvd_mask <= mvd_mask & ~mvd_h;
      S_QPD: begin
        blk_mask <= blk_init;
        blk_ph   <= 2'd0;
      end
      S_BLK: begin
        if (blk_mask != 27'd0) begin
          if (emit) begin
            blk_mask <= blk_mask & ~blk_h;
            blk_ph   <= 2'd0;
          end else if (blk_ph == 2'd0) begin
            if (blk_nnz != 5'd0) blk_ph <= 2'd1;
          end else if (blk_ph == 2'd1) begin
            if (!blk_cdc) begin
              blk_lo <= rd_data;
              blk_ph <= 2'd2;
            end
          end
        end
      end
      default: begin
        cnt <= cnt;
      end
    endcase
  end

  // Row state and the carrier
  integer ri;
  always @(posedge clk) begin
    if ((st == S_SEL) && emit && row_first) begin
      rw_coded[m_grow] <= 1'b0;
      rw_run[m_grow]   <= 16'd0;
      rw_lead[m_grow]  <= 16'd0;
      rw_cneed[m_grow] <= !m_flg[FV_MBF_SLC_ROW0];
      rw_cdone[m_grow] <= 1'b0;
    end
    if (st == S_BODY) begin
      if (m_skip) begin
        rw_run[m_grow] <= rw_run[m_grow] + 16'd1;
      end else begin
        if (!rw_coded[m_grow]) begin
          rw_lead[m_grow] <= rw_run[m_grow];
          rw_run[m_grow]  <= 16'd0;
        end
        rw_coded[m_grow] <= 1'b1;
        if (!m_pcm && rw_cneed[m_grow] && !rw_cdone[m_grow]) rw_cdone[m_grow] <= 1'b1;
        mb_carrier <= !m_pcm && rw_cneed[m_grow] && !rw_cdone[m_grow];
      end
    end
    if ((st == S_RUN) && emit) rw_run[m_grow] <= 16'd0;
  end

  // Row records
  wire [19:0] f_bofs = 20'd32 + {({{(16 - FV_MBX_W) {1'b0}}, f_wm1} + 16'd4) >> 2, 4'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlc_rb_valid <= 1'b0;
      vlc_re_valid <= 1'b0;
      for (ri = 0; ri < NUM_CH; ri = ri + 1) seq_q[ri] <= 16'd0;
      en_q <= {NUM_CH{1'b0}};
    end else begin
      en_q <= sch_reg_ch_en;
      if ((st == S_RBEG) && emit) vlc_rb_valid <= 1'b1;
      else if (vlc_rb_ready) vlc_rb_valid <= 1'b0;
      if ((st == S_REND) && emit) begin
        vlc_re_valid <= 1'b1;
        seq_q[m_ch]  <= seq_q[m_ch] + 16'd1;
      end else if (vlc_re_ready) begin
        vlc_re_valid <= 1'b0;
      end
      // A rise of CH_CTRL.EN (no frame of the channel in flight) restarts the row counter
      for (ri = 0; ri < NUM_CH; ri = ri + 1) begin
        if (sch_reg_ch_en[ri] && !en_q[ri]) seq_q[ri] <= 16'd0;
      end
    end
  end

  always @(posedge clk) begin
    if ((st == S_RBEG) && emit) begin
      vlc_rb_base <= f_stgb + {{(FV_MEM_ADDR_W - 24) {1'b0}}, rb_acc};
      vlc_rb_size <= f_stgsz;
      vlc_rb_bofs <= f_bofs;
      vlc_rb_ch   <= m_ch;
      vlc_rb_ftag <= m_tag;
    end
    if ((st == S_REND) && emit) begin
      vlc_re_ch <= m_ch;
      vlc_re_ftag <= m_tag;
      vlc_re_mby <= {{(8 - FV_MBY_W) {1'b0}}, m_mby};
      vlc_re_slot <= m_stg;
      vlc_re_lead <= rw_coded[m_grow] ? rw_lead[m_grow] : rw_run[m_grow];
      vlc_re_trail <= rw_coded[m_grow] ? rw_run[m_grow] : 16'd0;
      vlc_re_mbcnt <= f_mbcnt;
      vlc_re_qp <= m_qp;
      vlc_re_endqp <= m_qp;
      vlc_re_carrier <= rw_cdone[m_grow];
      vlc_re_flg <= {
        1'b0,
        m_flg[FV_MBF_RUN_LAST],
        m_flg[FV_MBF_FRM_LAST],
        m_flg[FV_MBF_SLC_LAST],
        m_flg[FV_MBF_SLC_ROW0]
      };
      vlc_re_seq <= seq_q[m_ch];
    end
  end

  // Deliberately unread: FIFO level, table valid bits (the entry is valid while its MBs are in
  // the pipeline), header fields coded elsewhere (SPT: 8x8 only; REF: one reference per list)
  // the header fields that fv_vlc_mbdec decodes
  wire unused_mb = |{hq_level, sch_ftab_vld, mbh, ftb, h};

endmodule
