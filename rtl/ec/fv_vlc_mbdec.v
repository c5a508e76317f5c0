// fv_vlc_mbdec: syntax values of the MB being coded, for fv_vlc_mb's sequencer.
// Function: combinational decode of the FV_TVH header: mb_type (Tables 7-11, 7-13, 7-14),
//   the ue(v) code of the value the sequencer selects (mb_skip_run, mb_type, sub_mb_type of
//   quadrant dec_cnt, intra_chroma_pred_mode, coded_block_pattern codeNum of Table 9-4, or the
//   se(v) of the next mvd component), the mvd components in use, the residual blocks in coding
//   order and, for the lowest block still to code, its number, kind, total_coeff and nC
//   (clause 9.2.1, from the header's NNZ, NA, NB and AVL), the coded Intra4x4 mode dec_cnt.
// Latency: none (no state); the outputs are registered by fv_vlc_mb. Handshakes: none.
module fv_vlc_mbdec #(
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
  dec_hdr,
  dec_sel,
  dec_run,
  dec_cnt,
  dec_mvd_mask,
  dec_blk_mask,
  dec_ue_code,
  dec_ue_len,
  dec_mvd_init,
  dec_mvd_h,
  dec_blk_init,
  dec_blk_h,
  dec_blk_b,
  dec_blk_cdc,
  dec_blk_ac,
  dec_blk_nnz,
  dec_blk_nc,
  dec_i4c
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

  // Inputs from the sequencer
  input wire [FV_TVH_W-1:0] dec_hdr;  // header of the MB being coded
  input wire [2:0] dec_sel;  // value to code: SEL_* below
  input wire [15:0] dec_run;  // mb_skip_run value
  input wire [4:0] dec_cnt;  // quadrant (sub_mb_type) or block (Intra4x4 mode)
  input wire [15:0] dec_mvd_mask;  // mvd components still to code (l*8 + k*2 + c)
  input wire [26:0] dec_blk_mask;  // residual blocks still to code (coding order)
  // Syntax values
  output wire [31:0] dec_ue_code;  // ue(v) / se(v) code of the selected value
  output wire [5:0] dec_ue_len;  // its length
  output wire [15:0] dec_mvd_init;  // mvd components the MB codes
  output wire [15:0] dec_mvd_h;  // next mvd component, one-hot
  output wire [26:0] dec_blk_init;  // residual blocks the MB codes
  output wire [26:0] dec_blk_h;  // next block, one-hot in coding order
  output wire [4:0] dec_blk_b;  // its coefficient block number FV_CBLK_*
  output wire dec_blk_cdc;  // it is a chroma DC block
  output wire dec_blk_ac;  // it codes 15 coefficients
  output wire [4:0] dec_blk_nnz;  // its total_coeff
  output wire [4:0] dec_blk_nc;  // its nC
  output wire [3:0] dec_i4c;  // coded Intra4x4 mode of block dec_cnt

  // Value selectors (fv_vlc_mb drives dec_sel with these)
  localparam [2:0] SEL_RUN = 3'd0;
  localparam [2:0] SEL_TYPE = 3'd1;
  localparam [2:0] SEL_SUB = 3'd2;
  localparam [2:0] SEL_CIM = 3'd3;
  localparam [2:0] SEL_CBP = 3'd4;
  // any other value: SEL_MVD (3'd5), the next mvd component's se(v)

  // Log-depth helpers
  function [31:0] lo_onehot32;  // lowest set bit
    input [31:0] x;
    begin
      lo_onehot32 = x & (~x + 32'd1);
    end
  endfunction

  function [4:0] onehot_pos32;
    input [31:0] oh;
    begin
      onehot_pos32[0] = |(oh & 32'hAAAAAAAA);
      onehot_pos32[1] = |(oh & 32'hCCCCCCCC);
      onehot_pos32[2] = |(oh & 32'hF0F0F0F0);
      onehot_pos32[3] = |(oh & 32'hFF00FF00);
      onehot_pos32[4] = |(oh & 32'hFFFF0000);
    end
  endfunction

  // Header fields
  wire [FV_TVH_W-1:0] h = dec_hdr;
  wire [FV_MBH_W-1:0] mbh = h[FV_TVH_MBH_LSB +: FV_MBH_W];
  wire [FV_FTYPE_W-1:0] m_ft = mbh[FV_MBH_FT_LSB +: FV_MBH_FT_W];
  wire [FV_AVL_W-1:0] m_avl = mbh[FV_MBH_AVL_LSB +: FV_MBH_AVL_W];
  wire [FV_MBK_W-1:0] m_mbk = h[FV_TVH_MBK_LSB +: FV_TVH_MBK_W];
  wire [FV_PT_W-1:0] m_pt = h[FV_TVH_PT_LSB +: FV_TVH_PT_W];
  wire [FV_I16M_W-1:0] m_i16m = h[FV_TVH_I16M_LSB +: FV_TVH_I16M_W];
  wire [FV_CIM_W-1:0] m_cim = h[FV_TVH_CIM_LSB +: FV_TVH_CIM_W];
  wire [5:0] m_cbp = h[FV_TVH_CBP_LSB +: FV_TVH_CBP_W];
  wire [3:0] m_cbpl = m_cbp[3:0];
  wire [1:0] m_cbpc = m_cbp[5:4];
  wire m_pcm = (m_mbk == FV_MBK_IPCM);
  wire m_i4 = (m_mbk == FV_MBK_I4);
  wire m_i16 = (m_mbk == FV_MBK_I16);
  wire m_intra = m_i4 || m_i16 || m_pcm;

  // Header arrays (constant part selects; indexed by logic below)
  wire [FV_PD_W-1:0] hd_pd[0:3];  // prediction direction of partition k
  wire [4:0] hd_nnz[0:31];  // total_coeff of coefficient block b
  wire [4:0] hd_na[0:7];  // left neighbor total_coeff, FV_NNR order
  wire [4:0] hd_nb[0:7];  // upper neighbor total_coeff, FV_NNR order
  wire [3:0] hd_i4c[0:15];  // coded Intra4x4 mode of block k
  wire [FV_MVD_W-1:0] hd_mvd[0:15];  // mvd component l*8 + k*2 + c

  genvar ga;
  generate
    for (ga = 0; ga < 4; ga = ga + 1) begin : g_pd
      assign hd_pd[ga] = h[FV_TVH_PD_LSB + ga * FV_TVH_PD_W +: FV_TVH_PD_W];
    end
    for (ga = 0; ga < 32; ga = ga + 1) begin : g_nnz
      if (ga < FV_NCBLK) begin : g_blk
        assign hd_nnz[ga] = h[FV_TVH_NNZ_LSB + ga * FV_TVH_NNZ_W +: FV_TVH_NNZ_W];
      end else begin : g_none
        assign hd_nnz[ga] = 5'd0;
      end
    end
    for (ga = 0; ga < 8; ga = ga + 1) begin : g_nab
      assign hd_na[ga] = h[FV_TVH_NA_LSB + ga * FV_TVH_NA_W +: FV_TVH_NA_W];
      assign hd_nb[ga] = h[FV_TVH_NB_LSB + ga * FV_TVH_NB_W +: FV_TVH_NB_W];
    end
    for (ga = 0; ga < 16; ga = ga + 1) begin : g_i4
      assign hd_i4c[ga] = h[FV_TVH_I4C_LSB + ga * FV_TVH_I4C_W +: FV_TVH_I4C_W];
      // component ga: list ga/8, partition (ga/2)%4, x (even) or y (odd); element 2k + l
      assign hd_mvd[ga] = h[FV_TVH_MVD_LSB + (2 * ((ga / 2) % 4) + ga / 8) * FV_TVH_MVD_W +
                            (ga % 2) * FV_MVD_W +: FV_MVD_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // mb_type (Tables 7-11, 7-13, 7-14)
  // ---------------------------------------------------------------------------------------
  reg [5:0] ival;  // I-slice mb_type of an intra MB
  reg [5:0] mbtype;
  reg [3:0] bpair;  // B 16x8 / 8x16 direction pair index

  always @(*) begin
    ival = m_pcm ? 6'd25 :
           m_i16 ? (6'd1 + {4'd0, m_i16m} + {2'd0, m_cbpc, 2'd0} +
                    ((m_cbpl != 4'd0) ? 6'd12 : 6'd0)) : 6'd0;
    case ({
      hd_pd[0], hd_pd[1]
    })
      {FV_PD_L0, FV_PD_L0} : bpair = 4'd0;
      {FV_PD_L1, FV_PD_L1} : bpair = 4'd1;
      {FV_PD_L0, FV_PD_L1} : bpair = 4'd2;
      {FV_PD_L1, FV_PD_L0} : bpair = 4'd3;
      {FV_PD_L0, FV_PD_BI} : bpair = 4'd4;
      {FV_PD_L1, FV_PD_BI} : bpair = 4'd5;
      {FV_PD_BI, FV_PD_L0} : bpair = 4'd6;
      {FV_PD_BI, FV_PD_L1} : bpair = 4'd7;
      default:               bpair = 4'd8;
    endcase
    if (m_ft == FV_FTYPE_I) begin
      mbtype = ival;
    end else if (m_ft == FV_FTYPE_P) begin
      mbtype = m_intra ? (ival + 6'd5) : {4'd0, m_pt};
    end else begin
      if (m_intra) mbtype = ival + 6'd23;
      else if (m_mbk == FV_MBK_B_DIRECT) mbtype = 6'd0;
      else if (m_pt == FV_PT_16X16) mbtype = {4'd0, hd_pd[0]} + 6'd1;
      else if (m_pt == FV_PT_8X8) mbtype = 6'd22;
      else mbtype = 6'd4 + {1'b0, bpair, 1'b0} + ((m_pt == FV_PT_8X16) ? 6'd1 : 6'd0);
    end
  end

  // coded_block_pattern codeNum (Table 9-4)
  wire [5:0] cbp_code;

  fv_vlc_cbpt u_cbpt (
    .cbpt_intra(m_i4),
    .cbpt_cbp  (m_cbp),
    .cbpt_code (cbp_code)
  );

  // sub_mb_type of quadrant cnt (P_8x8: P_L0_8x8 = 0)
  wire [1:0] sub_k;
  assign sub_k = (m_mbk == FV_MBK_B_INTER) ? sub_type(hd_pd[dec_cnt[1:0]]) : 2'd0;

  // Value coded by ue(v)/se(v) in this state
  reg  [        16:0] ue_k;  // codeNum
  reg  [        31:0] ue_code;
  reg  [         5:0] ue_len;
  wire [        31:0] mvd_h;
  wire [         4:0] mvd_i;
  wire [FV_MVD_W-1:0] mvd_v;  // component being coded
  wire [        16:0] mvd_abs2;

  assign mvd_h    = lo_onehot32({16'd0, dec_mvd_mask});
  assign mvd_i    = onehot_pos32(mvd_h);
  assign mvd_v    = hd_mvd[mvd_i[3:0]];
  assign mvd_abs2 = mvd_v[FV_MVD_W-1] ? ({1'b0, ~mvd_v, 1'b0} + 17'd2) : ({1'b0, mvd_v, 1'b0});

  always @(*) begin
    case (dec_sel)
      SEL_RUN: ue_k = {1'b0, dec_run};
      SEL_TYPE: ue_k = {11'd0, mbtype};
      SEL_SUB: ue_k = {15'd0, sub_k};
      SEL_CIM: ue_k = {15'd0, m_cim};
      SEL_CBP: ue_k = {11'd0, cbp_code};
      // se(v): 2v - 1 for v > 0, -2v otherwise
      default:
      ue_k = mvd_v[FV_MVD_W-1] ? mvd_abs2 :
                      ((mvd_v == {FV_MVD_W{1'b0}}) ? 17'd0 : (mvd_abs2 - 17'd1));
    endcase
  end

  // ue(v): code = k + 1 in 2 floor(log2(k + 1)) + 1 bits
  wire [17:0] ue_v = {1'b0, ue_k} + 18'd1;
  wire [31:0] ue_hi;  // highest set bit of ue_v
  reg  [31:0] ue_q;
  always @(*) begin
    ue_q    = {14'd0, ue_v};
    ue_q    = ue_q | (ue_q >> 1);
    ue_q    = ue_q | (ue_q >> 2);
    ue_q    = ue_q | (ue_q >> 4);
    ue_q    = ue_q | (ue_q >> 8);
    ue_q    = ue_q | (ue_q >> 16);
    ue_code = {14'd0, ue_v};
    ue_len  = {onehot_pos32(ue_hi), 1'b1};
  end
  assign ue_hi = {14'd0, ue_v} & ~(ue_q >> 1);

  function [1:0] sub_type;  // B sub_mb_type of an 8x8 direction
    input [FV_PD_W-1:0] pd;
    begin
      sub_type = (pd == FV_PD_DIRECT) ? 2'd0 : (pd + 2'd1);
    end
  endfunction

  // mvd components used by the MB's partitions, in coding order
  wire [15:0] mvd_init;
  wire [ 3:0] mvd_part;  // partitions of the MB's type
  assign mvd_part = (m_pt == FV_PT_16X16) ? 4'b0001 : (m_pt == FV_PT_8X8) ? 4'b1111 : 4'b0011;
  generate
    for (ga = 0; ga < 4; ga = ga + 1) begin : g_mvd_use
      wire use_l0 = mvd_part[ga] && ((m_mbk == FV_MBK_P_INTER) || (hd_pd[ga] == FV_PD_L0) ||
                                     (hd_pd[ga] == FV_PD_BI));
      wire use_l1 = mvd_part[ga] && (m_mbk == FV_MBK_B_INTER) &&
                    ((hd_pd[ga] == FV_PD_L1) || (hd_pd[ga] == FV_PD_BI));
      assign mvd_init[2*ga +: 2]   = {2{use_l0}};
      assign mvd_init[8+2*ga +: 2] = {2{use_l1}};
    end
  endgenerate

  // Residual blocks in coding order (ord): 0 Intra16x16 DC, 1..16 luma blkIdx 0..15, 17 Cb DC,
  // 18 Cr DC, 19..22 Cb AC, 23..26 Cr AC; ord and FV_CBLK_* agree except the first 17.
  reg     [26:0] blk_init;
  integer        bk;
  always @(*) begin
    blk_init[0] = m_i16;
    for (bk = 0; bk < 16; bk = bk + 1) blk_init[1+bk] = m_cbpl[bk/4];
    blk_init[17] = (m_cbpc != 2'd0);
    blk_init[18] = (m_cbpc != 2'd0);
    for (bk = 19; bk < 27; bk = bk + 1) blk_init[bk] = (m_cbpc == 2'd2);
  end

  wire [31:0] blk_h = lo_onehot32({5'd0, dec_blk_mask});
  wire [ 4:0] blk_ord = onehot_pos32(blk_h);
  wire [ 4:0] blk_b = (blk_ord == 5'd0) ? 5'd16 : (blk_ord <= 5'd16) ? (blk_ord - 5'd1) : blk_ord;
  wire        blk_cdc = (blk_b == 5'd17) || (blk_b == 5'd18);
  wire        blk_ac = (m_i16 && (blk_b < 5'd16)) || (blk_b > 5'd18);
  wire [ 4:0] blk_nnz = hd_nnz[blk_b];

  // nC of the current block (clause 9.2.1): left (A) and upper (B) neighbor blocks
  reg  [ 4:0] n_a;
  reg  [ 4:0] n_b;
  reg         n_av_a;
  reg         n_av_b;
  reg  [ 5:0] n_sum;
  reg  [ 4:0] blk_nc;
  wire [ 1:0] bx;  // block column in its component
  wire [ 1:0] by;  // block row in its component
  wire [ 4:0] idx_l;  // luma4x4BlkIdx of the left block inside the MB
  wire [ 4:0] idx_u;  // luma4x4BlkIdx of the upper block inside the MB
  wire [ 4:0] cac_d = (blk_b >= 5'd23) ? (blk_b - 5'd23) : (blk_b - 5'd19);
  wire        cac_x = cac_d[0];  // chroma4x4BlkIdx column
  wire        cac_y = cac_d[1];  // chroma4x4BlkIdx row
  // luma (the Intra16x16 DC block uses block 0's neighbors) or chroma AC position
  assign bx    = (blk_b == 5'd16) ? 2'd0 : (blk_b < 5'd16) ? {blk_b[2], blk_b[0]} : {1'b0, cac_x};
  assign by    = (blk_b == 5'd16) ? 2'd0 : (blk_b < 5'd16) ? {blk_b[3], blk_b[1]} : {1'b0, cac_y};
  assign idx_l = luma_idx(bx - 2'd1, by);
  assign idx_u = luma_idx(bx, by - 2'd1);
  always @(*) begin
    n_a    = 5'd0;
    n_b    = 5'd0;
    n_av_a = 1'b0;
    n_av_b = 1'b0;
    if (blk_b <= 5'd16) begin
      if (bx != 2'd0) begin
        n_av_a = 1'b1;
        n_a    = hd_nnz[idx_l];
      end else begin
        n_av_a = m_avl[FV_AVL_A];
        n_a    = hd_na[{1'b0, by}];
      end
      if (by != 2'd0) begin
        n_av_b = 1'b1;
        n_b    = hd_nnz[idx_u];
      end else begin
        n_av_b = m_avl[FV_AVL_B];
        n_b    = hd_nb[{1'b0, bx}];
      end
    end else if (blk_b >= 5'd19) begin
      // chroma AC: Cb blocks 19..22, Cr blocks 23..26, 2x2 raster per component
      if (bx != 2'd0) begin
        n_av_a = 1'b1;
        n_a    = hd_nnz[blk_b - 5'd1];
      end else begin
        n_av_a = m_avl[FV_AVL_A];
        n_a    = hd_na[{1'b1, blk_b >= 5'd23, by[0]}];
      end
      if (by != 2'd0) begin
        n_av_b = 1'b1;
        n_b    = hd_nnz[blk_b - 5'd2];
      end else begin
        n_av_b = m_avl[FV_AVL_B];
        n_b    = hd_nb[{1'b1, blk_b >= 5'd23, bx[0]}];
      end
    end
    n_sum  = {1'b0, n_a} + {1'b0, n_b} + 6'd1;
    blk_nc = (n_av_a && n_av_b) ? n_sum[5:1] : n_av_a ? n_a : n_av_b ? n_b : 5'd0;
  end

  function [4:0] luma_idx;  // luma4x4BlkIdx of block (x, y)
    input [1:0] x;
    input [1:0] y;
    begin
      luma_idx = {1'b0, y[1], x[1], y[0], x[0]};
    end
  endfunction



  assign dec_ue_code  = ue_code;
  assign dec_ue_len   = ue_len;
  assign dec_mvd_init = mvd_init;
  assign dec_mvd_h    = mvd_h[15:0];
  assign dec_blk_init = blk_init;
  assign dec_blk_h    = blk_h[26:0];
  assign dec_blk_b    = blk_b;
  assign dec_blk_cdc  = blk_cdc;
  assign dec_blk_ac   = blk_ac;
  assign dec_blk_nnz  = blk_nnz;
  assign dec_blk_nc   = blk_nc;
  assign dec_i4c      = hd_i4c[dec_cnt[3:0]];

  // Deliberately unread: header fields coded elsewhere (MBH apart from FT and AVL; SPT: 8x8
  // only; REF: one reference per list), the high bits of one-hot and sum vectors
  wire unused_dec = |{mbh, m_avl, mvd_h[31:16], blk_h[31:27], mvd_i[4], n_sum[0], cac_d,
                      h[FV_TVH_SPT_LSB +: FV_TVH_SPT_N * FV_TVH_SPT_W],
                      h[FV_TVH_REF_LSB +: FV_TVH_REF_N * FV_TVH_REF_W], dec_cnt[4]};

endmodule
