// fv_md_fmot: motion of the inter candidate slots of mode decision's F sub-stage (doc/md.rst,
//   F: candidates, Candidate list): slot 0 = P_Skip (P) or direct (B) from the context
//   response, slots 1 and 2 = the delivered types TYP[0] and TYP[1] from the FMR entries.
// Function: per slot its PT, the PD and MV of each partition (element 2k + l), and its motion
//   per quadrant (REF[2q + l] = 0 for a used list, FV_REFIDX_NONE otherwise; MV[2q + l], zero
//   for an unused list) as the MVP queries and FV_MDR carry it; the MC-reachability request of
//   slot 0; slot 0's merged lists (one MV for the four quadrants) and its chroma requests.
//   Direct motion is kept as PT 8x8 with the direction of DREF in every quadrant.
// Latency: combinational from the held header, FMR entries and context (the caller's
//   registers); outputs are valid while the MB is present.
// Handshakes: none.
module fv_md_fmot #(
  parameter integer NUM_CH           = 8,
  parameter integer MAX_WIDTH        = 4096,
  parameter integer MAX_HEIGHT       = 2304,
  parameter integer P_SR_X           = 128,
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,
  parameter integer RFC_BANKS        = 16,
  parameter integer BELT_BYTES       = 131072,
  parameter integer P_BELT_ROWS      = 256,
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,
  parameter integer GROUP_SKEW       = 2,
  parameter integer ROWS_IN_TURN     = 0,
  parameter integer AXI_DATA_W       = 128,
  parameter integer AXI_ADDR_W       = 40,
  parameter integer AXI_ID_W         = 4,
  parameter integer MAX_RD_OUT       = 32,
  parameter integer MAX_WR_OUT       = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN           = 1
) (
  md_fm_ft,
  md_fm_hdr,
  md_fm_fmr,
  md_fm_ctx,
  md_fm_s0ok,
  md_fm_svalid,
  md_fm_spt,
  md_fm_spd,
  md_fm_smv,
  md_fm_qref,
  md_fm_qmv,
  md_fm_merge,
  md_fm_duse,
  md_fm_rc_mv,
  md_fm_rc_use
);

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
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  localparam integer MW = FV_MV2_W;
  localparam integer RW = FV_REFIDX_W;

  generate
    if ((FV_CFG_ERR != 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) || (FV_PD_L0 != 0) ||
        (FV_PD_L1 != 1)) begin : g_bad_cfg
      $error("fv_md_fmot: configuration parameters out of range");
    end
  endgenerate

  // Frame and MB
  input wire [FV_FTYPE_W-1:0] md_fm_ft;  // frame type
  input wire [FV_FMH_W-1:0] md_fm_hdr;  // FV_FMH
  input wire [FV_FMR_ENTRIES*FV_FMR_W-1:0] md_fm_fmr;  // FMR entry e
  input wire [FV_NCR_W-1:0] md_fm_ctx;  // FV_NCR
  input wire md_fm_s0ok;  // slot 0 is MC-reachable (from fv_md_reach)
  // Slots s = 0..2
  output reg [2:0] md_fm_svalid;  // slot s is a candidate
  output reg [3*FV_PT_W-1:0] md_fm_spt;  // PT of slot s
  output reg [3*4*FV_PD_W-1:0] md_fm_spd;  // PD of slot s, partition k
  output reg [3*8*MW-1:0] md_fm_smv;  // MV of slot s, element 2k + l
  output reg [3*8*RW-1:0] md_fm_qref;  // REF of slot s, element 2q + l
  output reg [3*8*MW-1:0] md_fm_qmv;  // MV of slot s, element 2q + l
  output reg [1:0] md_fm_merge;  // slot 0: list l has one MV for the four quadrants
  output reg [1:0] md_fm_duse;  // slot 0: list l is used (P: list 0)
  // MC-reachability request of slot 0
  output reg [8*MW-1:0] md_fm_rc_mv;  // MV of element 2q + l
  output reg [7:0] md_fm_rc_use;  // element tested

  // Partition k of the quadrant q for a PT
  function automatic [1:0] part_of(input [FV_PT_W-1:0] pt, input integer q);
    begin
      case (pt)
        FV_PT_16X16: part_of = 2'd0;
        FV_PT_16X8:  part_of = (q >= 2) ? 2'd1 : 2'd0;
        FV_PT_8X16:  part_of = q[0] ? 2'd1 : 2'd0;
        default:     part_of = q[1:0];
      endcase
    end
  endfunction

  // FMR entry of partition k for a PT (FV_PIDX_*)
  function automatic [3:0] pidx_of(input [FV_PT_W-1:0] pt, input [1:0] k);
    begin
      case (pt)
        FV_PT_16X16: pidx_of = 4'd0;
        FV_PT_16X8:  pidx_of = 4'd1 + {2'd0, k};
        FV_PT_8X16:  pidx_of = 4'd3 + {2'd0, k};
        default:     pidx_of = 4'd5 + {2'd0, k};
      endcase
    end
  endfunction

  wire md_fm_isb = (md_fm_ft == FV_FTYPE_B);
  wire md_fm_isp = (md_fm_ft == FV_FTYPE_P);
  wire [RW-1:0] md_fm_dref0 = md_fm_ctx[FV_NCR_DREF_LSB+:RW];
  wire [RW-1:0] md_fm_dref1 = md_fm_ctx[FV_NCR_DREF_LSB+RW+:RW];
  wire [MW-1:0] md_fm_skmv = md_fm_ctx[FV_NCR_SKMV_LSB+:MW];
  wire [1:0] md_fm_buse = {md_fm_dref1 != FV_REFIDX_NONE, md_fm_dref0 != FV_REFIDX_NONE};

  // Direction of the direct motion by its used lists
  wire [FV_PD_W-1:0] md_fm_dpd = (md_fm_buse == 2'b11) ? FV_PD_BI :
      (md_fm_buse == 2'b10) ? FV_PD_L1 : FV_PD_L0;

  // ---------------------------------------------------------------------------------------
  // Slot 0: reachability request, merged lists, motion
  // ---------------------------------------------------------------------------------------
  integer ke;
  integer ka_e;  // loop indices of the slot-0 block
  integer ka_l;
  integer ka_q;
  integer ks;
  integer kk;
  integer kp;  // entry index
  integer kq2;  // partition of a quadrant
  integer ks3;  // loop indices of the quadrant block
  integer kq3;
  integer kl3;
  always @* begin
    md_fm_rc_mv  = {8 * MW{1'b0}};
    md_fm_rc_use = 8'd0;
    md_fm_merge  = 2'b00;
    md_fm_duse   = 2'b00;
    ka_e         = 0;
    ka_l         = 0;
    ka_q         = 0;
    if (md_fm_isb) begin
      md_fm_rc_mv = md_fm_ctx[FV_NCR_DMV_LSB+:8*MW];
      for (ka_e = 0; ka_e < 8; ka_e = ka_e + 1) begin
        md_fm_rc_use[ka_e] = md_fm_buse[ka_e%2];
      end
      md_fm_duse = md_fm_buse;
      for (ka_l = 0; ka_l < 2; ka_l = ka_l + 1) begin
        md_fm_merge[ka_l] = 1'b1;
        for (ka_q = 1; ka_q < 4; ka_q = ka_q + 1) begin
          if (md_fm_ctx[FV_NCR_DMV_LSB+(2*ka_q+ka_l)*MW+:MW] !=
              md_fm_ctx[FV_NCR_DMV_LSB+ka_l*MW+:MW]) begin
            md_fm_merge[ka_l] = 1'b0;
          end
        end
      end
    end else if (md_fm_isp) begin
      md_fm_rc_mv[0+:MW] = md_fm_skmv;
      md_fm_rc_use[0]    = 1'b1;
      md_fm_duse         = 2'b01;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slots: PT, PD and MV per partition
  // ---------------------------------------------------------------------------------------
  reg [ FV_PT_W-1:0] md_fm_typ;
  reg [FV_FMR_W-1:0] md_fm_ent;
  always @* begin
    md_fm_svalid    = 3'b000;
    md_fm_spt       = {3 * FV_PT_W{1'b0}};
    md_fm_spd       = {3 * 4 * FV_PD_W{1'b0}};
    md_fm_smv       = {3 * 8 * MW{1'b0}};
    md_fm_typ       = {FV_PT_W{1'b0}};
    md_fm_ent       = {FV_FMR_W{1'b0}};
    ke              = 0;
    kk              = 0;
    ks              = 0;
    kp              = 0;
    // Slot 0
    md_fm_svalid[0] = (md_fm_isp || (md_fm_isb && (md_fm_buse != 2'b00))) && md_fm_s0ok;
    if (md_fm_isb) begin
      md_fm_spt[0+:FV_PT_W] = FV_PT_8X8;
      for (kk = 0; kk < 4; kk = kk + 1) begin
        md_fm_spd[kk*FV_PD_W+:FV_PD_W] = md_fm_dpd;
      end
      for (ke = 0; ke < 8; ke = ke + 1) begin
        if (md_fm_buse[ke%2]) begin
          md_fm_smv[ke*MW+:MW] = md_fm_ctx[FV_NCR_DMV_LSB+ke*MW+:MW];
        end
      end
    end else begin
      md_fm_spt[0+:FV_PT_W] = FV_PT_16X16;
      md_fm_smv[0+:MW]      = md_fm_skmv;
    end
    // Slots 1 and 2: the delivered types
    for (ks = 1; ks < 3; ks = ks + 1) begin
      md_fm_typ                      = md_fm_hdr[FV_FMH_TYP_LSB+(ks-1)*FV_PT_W+:FV_PT_W];
      md_fm_spt[ks*FV_PT_W+:FV_PT_W] = md_fm_typ;
      kp                             = $signed({28'd0, pidx_of(md_fm_typ, 2'd0)});
      md_fm_ent                      = md_fm_fmr[kp*FV_FMR_W+:FV_FMR_W];
      md_fm_svalid[ks]               = (md_fm_isp || md_fm_isb) && md_fm_ent[FV_FMR_VLD_LSB];
      for (kk = 0; kk < 4; kk = kk + 1) begin
        kp                                    = $signed({28'd0, pidx_of(md_fm_typ, kk[1:0])});
        md_fm_ent                             = md_fm_fmr[kp*FV_FMR_W+:FV_FMR_W];
        md_fm_spd[(4*ks+kk)*FV_PD_W+:FV_PD_W] = md_fm_ent[FV_FMR_PD_LSB+:FV_PD_W];
        md_fm_smv[(8*ks+2*kk)*MW+:2*MW]       = md_fm_ent[FV_FMR_MV_LSB+:2*MW];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Motion per quadrant of every slot (MVP queries, FV_MDR)
  // ---------------------------------------------------------------------------------------
  reg [FV_PT_W-1:0] md_fm_qpt;
  reg [        1:0] md_fm_qk;
  reg [FV_PD_W-1:0] md_fm_qpd;
  reg               md_fm_quse;
  always @* begin
    md_fm_qref = {3 * 8 * RW{1'b0}};
    md_fm_qmv  = {3 * 8 * MW{1'b0}};
    md_fm_qpt  = {FV_PT_W{1'b0}};
    md_fm_qk   = 2'd0;
    md_fm_qpd  = {FV_PD_W{1'b0}};
    md_fm_quse = 1'b0;
    kq3        = 0;
    kl3        = 0;
    kq2        = 0;
    for (ks3 = 0; ks3 < 3; ks3 = ks3 + 1) begin
      md_fm_qpt = md_fm_spt[ks3*FV_PT_W+:FV_PT_W];
      for (kq3 = 0; kq3 < 4; kq3 = kq3 + 1) begin
        md_fm_qk  = part_of(md_fm_qpt, kq3);
        kq2       = $signed({30'd0, md_fm_qk});
        md_fm_qpd = md_fm_spd[(4*ks3+kq2)*FV_PD_W+:FV_PD_W];
        for (kl3 = 0; kl3 < 2; kl3 = kl3 + 1) begin
          md_fm_quse = (md_fm_qpd == FV_PD_BI) || (md_fm_qpd == kl3[FV_PD_W-1:0]);
          md_fm_qref[(8*ks3+2*kq3+kl3)*RW+:RW] = md_fm_quse ? {RW{1'b0}} : FV_REFIDX_NONE;
          md_fm_qmv[(8*ks3+2*kq3+kl3)*MW+:MW] = md_fm_quse ?
              md_fm_smv[(8*ks3+2*kq2+kl3)*MW+:MW] : {MW{1'b0}};
        end
      end
    end
  end

  wire unused_fm = |{md_fm_hdr, md_fm_ctx, md_fm_fmr};

endmodule
