// fv_tq_bound: macroblock_layer size bound and I_PCM fallback decision (doc/algorithms-coding.rst,
//   The I_PCM bound), coded_block_pattern, and the carrier conversion of skip types.
// Function: at tq_start the MB's decided type and syntax fields are presented (held stable
//   until tq_dec_valid). Header bits are computed in three stages: mb_type (len_ue), sub_mb_type,
//   prediction bits (Intra4x4 flags, intra_chroma_pred_mode, every used mvd component). The
//   per-block stream (BLK bits and TotalCoeff from fv_tq_bits) is accumulated per 8x8 quadrant,
//   luma DC, chroma DC and chroma AC. At tq_fin the coded_block_pattern follows from the
//   nonzero blocks (carrier: 0 becomes 16 for a non-Intra16x16 type), then BITS = header +
//   len_ue(cbp codeNum) + QPD (11 carrier, 1 otherwise) + coded blocks, and I_PCM = BITS > 3200.
//   A carrier P_Skip is converted to P_L0_16x16 (mvd from MVD[0]), a carrier B_Skip to
//   B_Direct_16x16; a non-carrier skip MB has no macroblock_layer and never falls back.
// Latency: tq_dec_valid 2 cycles after tq_fin; the header is ready 3 cycles after tq_start.
// Handshakes: tq_start, tq_blk_valid, tq_fin are one-cycle events of the MB schedule.
// Reset: rst_n clears tq_dec_valid; accumulators are cleared by tq_start.
module fv_tq_bound (
  // Clock and reset
  input  wire         clk,           // clock
  input  wire         rst_n,         // reset, active low, asynchronous
  // MB fields (stable from tq_start to tq_dec_valid)
  input  wire         tq_start,      // event: a new MB starts, clear the accumulators
  input  wire [  3:0] tq_mbk,        // decided MB kind FV_MBK_*
  input  wire [  1:0] tq_ft,         // frame (slice) type FV_FTYPE_*
  input  wire [  1:0] tq_pt,         // partition type FV_PT_*
  input  wire [  7:0] tq_pd,         // prediction direction of partition k at [2k +: 2]
  input  wire [239:0] tq_mvd,        // MVD element 2k+l at [30e +: 30], x low, y high
  input  wire [ 63:0] tq_i4c,        // coded Intra4x4 modes, bit 3 prev flag
  input  wire [  1:0] tq_cim,        // intra chroma mode
  input  wire [  1:0] tq_i16m,       // Intra16x16 mode
  input  wire         tq_carrier,    // the MB is its row's carrier
  // Block results
  input  wire         tq_blk_valid,  // event: one block's bound
  input  wire [  4:0] tq_blk_cblk,   // block number FV_CBLK_*
  input  wire [  9:0] tq_blk_bits,   // BLK
  input  wire [  4:0] tq_blk_tc,     // TotalCoeff
  input  wire         tq_fin,        // event: every block of the MB has been presented
  // Decision
  output wire         tq_dec_valid,  // event: decision valid (and held until the next start)
  output wire         tq_dec_pcm,    // 1: fall back to I_PCM
  output wire [  5:0] tq_dec_cbp,    // coded_block_pattern (0 for skip and I_PCM)
  output wire [  3:0] tq_dec_mbk,    // kind after the carrier conversion (before I_PCM)
  output wire [  1:0] tq_dec_pt,     // partition type after the conversion
  output wire [  7:0] tq_dec_pd,     // prediction directions after the conversion
  output wire [ 15:0] tq_dec_bits    // BITS (information; 0 for a non-carrier skip)
);

  `include "fv_defs.vh"

  localparam [31:0] CBLK_YDC_U = FV_CBLK_YDC;
  localparam [31:0] CBLK_CB0_U = FV_CBLK_CB0;
  localparam [31:0] BITS_MAX_U = FV_MB_BITS_MAX;
  localparam [4:0] CBLK_YDC = CBLK_YDC_U[4:0];
  localparam [4:0] CBLK_CB0 = CBLK_CB0_U[4:0];
  localparam [15:0] BITS_MAX = BITS_MAX_U[15:0];
  localparam [191:0] CBP_LEN_I4 = 192'h197979bb7b9b9bbb375959bb5b9b9bb9377979bb7b9b9995;
  localparam [191:0] CBP_LEN_IN = 192'h7b9999b99b9999959bbbbbbbbbbbbbb37997779579757531;

  // len_ue(k) = 2 floor(log2(k + 1)) + 1 for the small values of mb_type and the chroma mode
  function automatic [5:0] len_ue;
    input [5:0] k;
    reg     [6:0] kp;
    integer       b;
    begin
      kp     = {1'b0, k} + 7'd1;
      len_ue = 6'd1;
      for (b = 1; b < 7; b = b + 1) begin
        if (kp[b]) len_ue = {b[4:0], 1'b0} + 6'd1;
      end
    end
  endfunction

  // len_se(v) from |v|: 1 for v = 0, else 2 floor(log2 |v|) + 3 (codeNum 2v - 1 or -2v, so
  // codeNum + 1 = 2 |v| + (v < 0)); floor(log2) by a log-depth priority encoder
  function automatic [5:0] len_se_abs;
    input [14:0] a;  // |v|, at most 2^14
    reg [15:0] q;
    reg [15:0] h;
    reg [ 3:0] msb;
    begin
      q          = {1'b0, a};
      q          = q | (q >> 1);
      q          = q | (q >> 2);
      q          = q | (q >> 4);
      q          = q | (q >> 8);
      h          = {1'b0, a} & ~(q >> 1);
      msb[0]     = |(h & 16'hAAAA);
      msb[1]     = |(h & 16'hCCCC);
      msb[2]     = |(h & 16'hF0F0);
      msb[3]     = |(h & 16'hFF00);
      len_se_abs = (a == 15'd0) ? 6'd1 : ({1'b0, msb, 1'b0} + 6'd3);
    end
  endfunction

  // Index of a pair of partition directions in the order of Table 7-14
  function automatic [3:0] pair_idx;
    input [1:0] d0;
    input [1:0] d1;
    begin
      case ({
        d0, d1
      })
        {FV_PD_L0, FV_PD_L0} : pair_idx = 4'd0;
        {FV_PD_L1, FV_PD_L1} : pair_idx = 4'd1;
        {FV_PD_L0, FV_PD_L1} : pair_idx = 4'd2;
        {FV_PD_L1, FV_PD_L0} : pair_idx = 4'd3;
        {FV_PD_L0, FV_PD_BI} : pair_idx = 4'd4;
        {FV_PD_L1, FV_PD_BI} : pair_idx = 4'd5;
        {FV_PD_BI, FV_PD_L0} : pair_idx = 4'd6;
        {FV_PD_BI, FV_PD_L1} : pair_idx = 4'd7;
        default:               pair_idx = 4'd8;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Carrier conversion (combinational on the stable MB fields)
  wire tq_skip_in = (tq_mbk == FV_MBK_P_SKIP) || (tq_mbk == FV_MBK_B_SKIP);
  wire [3:0] tq_mbk_cv   = (tq_carrier && (tq_mbk == FV_MBK_P_SKIP)) ? FV_MBK_P_INTER :
                           (tq_carrier && (tq_mbk == FV_MBK_B_SKIP)) ? FV_MBK_B_DIRECT : tq_mbk;
  wire [1:0] tq_pt_cv = (tq_carrier && (tq_mbk == FV_MBK_P_SKIP)) ? FV_PT_16X16 : tq_pt;
  wire [7:0] tq_pd_cv = (tq_carrier && (tq_mbk == FV_MBK_P_SKIP)) ? {6'd0, FV_PD_L0} : tq_pd;
  wire tq_nolayer = tq_skip_in && !tq_carrier;
  wire tq_is_i16 = (tq_mbk_cv == FV_MBK_I16);
  wire tq_is_i4 = (tq_mbk_cv == FV_MBK_I4);
  wire tq_is_intra = tq_is_i16 || tq_is_i4;
  wire [5:0] tq_ibase = (tq_ft == FV_FTYPE_P) ? 6'd5 : (tq_ft == FV_FTYPE_B) ? 6'd23 : 6'd0;

  // ---------------------------------------------------------------------------------------
  // Header stage 1: per-element lengths
  reg [239:0] tq_abs_h1;  // |mvd| per used component (x, y of 8 elements), 0 if unused
  reg [6:0] tq_i4b_h1;  // Intra4x4 mode bits
  reg [5:0] tq_mbtl_h1;  // len_ue(mb_type) for every kind but Intra16x16
  reg [4:0] tq_subl_h1;  // sub_mb_type bits
  reg [5:0] tq_ciml_h1;  // len_ue(intra_chroma_pred_mode), intra only
  reg [239:0] h1_abs;
  reg [15:0] h1_used;  // component coded
  reg [15:0] tq_used_h1;
  reg [6:0] h1_i4b;
  reg [5:0] h1_mbt;
  reg [4:0] h1_subl;
  integer e1;
  always @* begin : p_h1
    reg [ 2:0] npart;
    reg [ 1:0] pdk;
    reg        used;
    reg [14:0] mx;
    reg [14:0] my;
    npart = (tq_pt_cv == FV_PT_16X16) ? 3'd1 : (tq_pt_cv == FV_PT_8X8) ? 3'd4 : 3'd2;
    for (e1 = 0; e1 < 8; e1 = e1 + 1) begin
      pdk = tq_pd_cv[2*(e1/2) +: 2];
      used = ((tq_mbk_cv == FV_MBK_P_INTER) || (tq_mbk_cv == FV_MBK_B_INTER)) &&
             ({1'b0, e1[2:1]} < npart) &&
             ((e1[0] == 1'b0) ? ((pdk == FV_PD_L0) || (pdk == FV_PD_BI)) :
                                ((pdk == FV_PD_L1) || (pdk == FV_PD_BI)));
      mx = tq_mvd[e1*30 +: 15];
      my = tq_mvd[e1*30+15 +: 15];
      h1_abs[e1*30 +: 15] = !used ? 15'd0 : mx[14] ? (~mx + 15'd1) : mx;
      h1_abs[e1*30+15 +: 15] = !used ? 15'd0 : my[14] ? (~my + 15'd1) : my;
      h1_used[2*e1] = used;
      h1_used[2*e1+1] = used;
    end
    h1_i4b = 7'd0;
    for (e1 = 0; e1 < 16; e1 = e1 + 1) begin
      h1_i4b = h1_i4b + (tq_i4c[e1*4+3] ? 7'd1 : 7'd4);
    end
    case (tq_mbk_cv)
      FV_MBK_I4:      h1_mbt = tq_ibase;
      FV_MBK_P_INTER: h1_mbt = {4'd0, tq_pt_cv};
      FV_MBK_B_INTER: begin
        if (tq_pt_cv == FV_PT_16X16) begin
          h1_mbt = {4'd0, tq_pd_cv[1:0]} + 6'd1;
        end else if (tq_pt_cv == FV_PT_8X8) begin
          h1_mbt = 6'd22;
        end else begin
          h1_mbt = 6'd4 + {1'b0, pair_idx(tq_pd_cv[1:0], tq_pd_cv[3:2]), 1'b0} +
            ((tq_pt_cv == FV_PT_8X16) ? 6'd1 : 6'd0);
        end
      end
      default:        h1_mbt = 6'd0;
    endcase
    h1_subl = 5'd0;
    for (e1 = 0; e1 < 4; e1 = e1 + 1) begin
      if ((tq_pt_cv == FV_PT_8X8) && (tq_mbk_cv == FV_MBK_P_INTER)) begin
        h1_subl = h1_subl + 5'd1;
      end else if ((tq_pt_cv == FV_PT_8X8) && (tq_mbk_cv == FV_MBK_B_INTER)) begin
        // sub_mb_type: direct 0, L0 1, L1 2, Bi 3
        case (tq_pd_cv[2*e1 +: 2])
          FV_PD_DIRECT: h1_subl = h1_subl + 5'd1;
          FV_PD_BI:     h1_subl = h1_subl + 5'd5;
          default:      h1_subl = h1_subl + 5'd3;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Header stage 2: len_se of every mvd component
  reg     [95:0] tq_mvdl_h2;  // 6 bits per component
  reg     [95:0] h2_mvdl;
  integer        e2;
  always @* begin
    for (e2 = 0; e2 < 16; e2 = e2 + 1) begin
      h2_mvdl[e2*6 +: 6] = tq_used_h1[e2] ? len_se_abs(tq_abs_h1[e2*15 +: 15]) : 6'd0;
    end
  end

  // Header stage 3: header bits except mb_type of Intra16x16, cbp and mb_qp_delta (adder tree)
  reg     [ 9:0] tq_hdr_h3;
  reg     [ 9:0] h3_sum;
  reg     [55:0] h3_s2;  // eight 7-bit pair sums
  reg     [31:0] h3_s4;  // four 8-bit sums
  reg     [17:0] h3_s8;  // two 9-bit sums
  integer        e3;
  always @* begin
    for (e3 = 0; e3 < 8; e3 = e3 + 1) begin
      h3_s2[e3*7 +: 7] = {1'b0, tq_mvdl_h2[e3*12 +: 6]} + {1'b0, tq_mvdl_h2[e3*12+6 +: 6]};
    end
    for (e3 = 0; e3 < 4; e3 = e3 + 1) begin
      h3_s4[e3*8 +: 8] = {1'b0, h3_s2[e3*14 +: 7]} + {1'b0, h3_s2[e3*14+7 +: 7]};
    end
    for (e3 = 0; e3 < 2; e3 = e3 + 1) begin
      h3_s8[e3*9 +: 9] = {1'b0, h3_s4[e3*16 +: 8]} + {1'b0, h3_s4[e3*16+8 +: 8]};
    end
    // mb_type of Intra16x16 depends on the cbp and is added at the end
    h3_sum = ((tq_is_i16 ? 10'd0 : {4'd0, tq_mbtl_h1}) + {5'd0, tq_subl_h1}) +
             ((tq_is_intra ? {4'd0, tq_ciml_h1} : 10'd0) + (tq_is_i4 ? {3'd0, tq_i4b_h1} : 10'd0)) +
             ({1'b0, h3_s8[8:0]} + {1'b0, h3_s8[17:9]});
  end

  // Header stage enables: stage n loads n - 1 cycles after tq_start (fields stable from then)
  reg [1:0] tq_hdr_en_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_hdr_en_q <= 2'b00;
    end else begin
      tq_hdr_en_q <= {tq_hdr_en_q[0], tq_start};
    end
  end

  always @(posedge clk) begin
    if (tq_start) begin
      tq_abs_h1  <= h1_abs;
      tq_used_h1 <= h1_used;
      tq_i4b_h1  <= h1_i4b;
      tq_mbtl_h1 <= len_ue(h1_mbt);
      tq_subl_h1 <= h1_subl;
      tq_ciml_h1 <= len_ue({4'd0, tq_cim});
    end
    if (tq_hdr_en_q[0]) begin
      tq_mvdl_h2 <= h2_mvdl;
    end
    if (tq_hdr_en_q[1]) begin
      tq_hdr_h3 <= h3_sum;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block accumulators
  reg [11:0] tq_qsum_q[0:3];  // luma bits per 8x8 quadrant
  reg [3:0] tq_qnz_q;  // luma quadrant has a nonzero level
  reg [9:0] tq_ydc_q;  // Intra16x16 DC block bits
  reg [10:0] tq_cdc_q;  // chroma DC blocks bits
  reg tq_cdcnz_q;
  reg [12:0] tq_cac_q;  // chroma AC blocks bits
  reg tq_cacnz_q;
  wire tq_blk_luma = (tq_blk_cblk < CBLK_YDC);
  wire [1:0] tq_blk_quad = tq_blk_cblk[3:2];
  wire tq_blk_nz = (tq_blk_tc != 5'd0);
  integer qa;
  always @(posedge clk) begin
    if (tq_start) begin
      for (qa = 0; qa < 4; qa = qa + 1) begin
        tq_qsum_q[qa] <= 12'd0;
      end
      tq_qnz_q   <= 4'd0;
      tq_ydc_q   <= 10'd0;
      tq_cdc_q   <= 11'd0;
      tq_cdcnz_q <= 1'b0;
      tq_cac_q   <= 13'd0;
      tq_cacnz_q <= 1'b0;
    end else if (tq_blk_valid) begin
      if (tq_blk_luma) begin
        tq_qsum_q[tq_blk_quad] <= tq_qsum_q[tq_blk_quad] + {2'd0, tq_blk_bits};
        tq_qnz_q[tq_blk_quad]  <= tq_qnz_q[tq_blk_quad] | tq_blk_nz;
      end else if (tq_blk_cblk == CBLK_YDC) begin
        tq_ydc_q <= tq_blk_bits;
      end else if (tq_blk_cblk < CBLK_CB0) begin
        tq_cdc_q   <= tq_cdc_q + {1'b0, tq_blk_bits};
        tq_cdcnz_q <= tq_cdcnz_q | tq_blk_nz;
      end else begin
        tq_cac_q   <= tq_cac_q + {3'd0, tq_blk_bits};
        tq_cacnz_q <= tq_cacnz_q | tq_blk_nz;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Final stage 1: coded_block_pattern and the bound's terms
  reg            tq_fin_f1;
  reg     [ 5:0] tq_cbp_f1;
  reg     [15:0] tq_fixed_f1;  // header, mb_type, cbp and mb_qp_delta bits
  reg     [15:0] tq_res_f1;  // coded residual blocks
  reg     [ 3:0] f1_cbpl;
  reg     [ 1:0] f1_cbpc;
  reg     [ 5:0] f1_cbp;
  reg     [ 5:0] f1_mbt16;
  reg     [15:0] f1_fixed;
  reg     [15:0] f1_res;
  reg     [13:0] f1_l16;
  integer        qf;
  always @* begin
    f1_l16 = {2'd0, tq_qsum_q[0]} + {2'd0, tq_qsum_q[1]} + {2'd0, tq_qsum_q[2]} +
             {2'd0, tq_qsum_q[3]};
    f1_cbpl = tq_is_i16 ? ((tq_qnz_q != 4'd0) ? 4'hf : 4'h0) : tq_qnz_q;
    f1_cbpc = tq_cacnz_q ? 2'd2 : tq_cdcnz_q ? 2'd1 : 2'd0;
    if (tq_carrier && !tq_is_i16 && (f1_cbpl == 4'd0) && (f1_cbpc == 2'd0)) begin
      f1_cbpc = 2'd1;
    end
    f1_cbp = {f1_cbpc, f1_cbpl};
    f1_mbt16 = tq_ibase + 6'd1 + {4'd0, tq_i16m} + {2'd0, f1_cbpc, 2'b00} +
               ((f1_cbpl == 4'hf) ? 6'd12 : 6'd0);
    f1_fixed = {6'd0, tq_hdr_h3};
    if (tq_is_i16) begin
      f1_fixed = f1_fixed + {10'd0, len_ue(f1_mbt16)};
    end else begin
      f1_fixed = f1_fixed + {12'd0, tq_is_i4 ? CBP_LEN_I4[4*f1_cbp +: 4] :
                                              CBP_LEN_IN[4*f1_cbp +: 4]};
    end
    if (tq_is_i16 || (f1_cbp != 6'd0)) begin
      f1_fixed = f1_fixed + (tq_carrier ? 16'd11 : 16'd1);
    end
    f1_res = 16'd0;
    for (qf = 0; qf < 4; qf = qf + 1) begin
      if (!tq_is_i16 && f1_cbpl[qf]) f1_res = f1_res + {4'd0, tq_qsum_q[qf]};
    end
    if (tq_is_i16) begin
      f1_res = {6'd0, tq_ydc_q} + ((f1_cbpl == 4'hf) ? {2'd0, f1_l16} : 16'd0);
    end
    if (f1_cbpc != 2'd0) f1_res = f1_res + {5'd0, tq_cdc_q};
    if (f1_cbpc == 2'd2) f1_res = f1_res + {3'd0, tq_cac_q};
  end

  // Final stage 2: BITS and the comparison
  reg         tq_dec_valid_q;
  reg         tq_pcm_q;
  reg  [ 5:0] tq_cbp_q;
  reg  [15:0] tq_bits_q;
  wire [15:0] tq_bits_f2 = tq_fixed_f1 + tq_res_f1;
  wire        tq_pcm_in = (tq_mbk == FV_MBK_IPCM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_fin_f1      <= 1'b0;
      tq_dec_valid_q <= 1'b0;
    end else begin
      tq_fin_f1      <= tq_fin;
      tq_dec_valid_q <= tq_fin_f1;
    end
  end

  always @(posedge clk) begin
    if (tq_fin) begin
      tq_cbp_f1   <= f1_cbp;
      tq_fixed_f1 <= f1_fixed;
      tq_res_f1   <= f1_res;
    end
    if (tq_fin_f1) begin
      tq_pcm_q  <= tq_pcm_in || (!tq_nolayer && (tq_bits_f2 > BITS_MAX));
      tq_cbp_q  <= (tq_nolayer || tq_pcm_in) ? 6'd0 : tq_cbp_f1;
      tq_bits_q <= tq_nolayer ? 16'd0 : tq_bits_f2;
    end
  end

  assign tq_dec_valid = tq_dec_valid_q;
  assign tq_dec_pcm   = tq_pcm_q;
  assign tq_dec_cbp   = tq_pcm_q ? 6'd0 : tq_cbp_q;
  assign tq_dec_mbk   = tq_mbk_cv;
  assign tq_dec_pt    = tq_pt_cv;
  assign tq_dec_pd    = tq_pd_cv;
  assign tq_dec_bits  = tq_bits_q;

endmodule
