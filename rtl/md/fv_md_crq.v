// fv_md_crq: chroma reference reads and chroma prediction of slot 0 for the skip test (doc/
//   md.rst, F: candidates, Chroma reference for the skip test).
// Function: at md_cq_start the distinct MVs of each used list are found (A = the MV of
//   quadrant 0, B = the first other MV; direct motion has at most two per list): up to four
//   requests, each with the mask of the quadrants its MV serves. Requests go out on md_mc_crd
//   in the order L0 A, L0 B, L1 A, L1 B (CX = 8 MBX + (mv.x >> 3), CY likewise); the nine beats
//   of each response (request order) stream straight into fv_md_cmc, whose output rows carry
//   the request's mask and the bi flag to the prediction store.
// Latency: first request the cycle after the start; a chroma row 2 cycles after beat r + 1.
// Handshakes: md_mc_crd request stream (valid and data from registers), responses without
//   back-pressure; md_cq_nreq is valid from the cycle after the start until the next start.
// Reset: rst_n clears the pending requests and responses, the beat counter and the valids.
module fv_md_crq #(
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
  clk,
  rst_n,
  md_cq_start,
  md_cq_tag,
  md_cq_mbx,
  md_cq_mby,
  md_cq_use,
  md_cq_mv,
  md_cq_nreq,
  md_mc_crd_valid,
  md_mc_crd_ready,
  md_mc_crd_data,
  md_mc_crd_rvalid,
  md_mc_crd_rdata,
  md_cq_row_valid,
  md_cq_row_idx,
  md_cq_row_cb,
  md_cq_row_cr,
  md_cq_row_mask,
  md_cq_row_bi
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

  localparam integer CW = FV_PIX_X_W - 1;  // signed chroma coordinate of a request
  localparam integer CRQ_W = 1 + FV_TAG_W + 2 * CW;  // request: LIST, TAG, CX, CY
  localparam integer NR = 4;  // request entries: L0 A, L0 B, L1 A, L1 B
  localparam integer AW = 16;  // coordinate arithmetic width
  localparam [3:0] BEAT_LAST = 4'd8;  // nine beats per request

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (CW + 1 > AW)) begin : g_bad_cfg
      $error("fv_md_crq: configuration parameters out of range");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Start: the MB and the slot-0 motion (element 2q + l)
  input wire md_cq_start;  // new slot-0 motion (one cycle)
  input wire [FV_TAG_W-1:0] md_cq_tag;  // frame tag
  input wire [FV_MBX_W-1:0] md_cq_mbx;  // MB column
  input wire [FV_MBY_W-1:0] md_cq_mby;  // MB row
  input wire [1:0] md_cq_use;  // list l is used
  input wire [8*FV_MV2_W-1:0] md_cq_mv;  // MV of element 2q + l
  output reg [2:0] md_cq_nreq;  // requests of the MB, 0..4
  // Chroma reference read port (mc)
  output reg md_mc_crd_valid;  // request offered
  input wire md_mc_crd_ready;  // request taken
  output reg [CRQ_W-1:0] md_mc_crd_data;  // LIST, TAG, CX, CY
  input wire md_mc_crd_rvalid;  // response beat
  input wire [143:0] md_mc_crd_rdata;  // Cb samples 0..8 at [71:0], Cr at [143:72]
  // Chroma rows to the prediction store
  output wire md_cq_row_valid;  // a chroma row
  output reg [2:0] md_cq_row_idx;  // chroma row 0..7
  output wire [63:0] md_cq_row_cb;  // Cb samples x = 0..7
  output wire [63:0] md_cq_row_cr;  // Cr samples x = 0..7
  output wire [3:0] md_cq_row_mask;  // quadrants served by the row's MV
  output wire md_cq_row_bi;  // both lists used

  // ---------------------------------------------------------------------------------------
  // Request entries, formed at the start
  // ---------------------------------------------------------------------------------------
  reg [FV_MV2_W-1:0] md_cq_emv_q[0:NR-1];  // MV of entry e
  reg [3:0] md_cq_emask_q[0:NR-1];  // quadrants of entry e
  reg [NR-1:0] md_cq_sendp_q;  // entry still to be sent
  reg [NR-1:0] md_cq_rspp_q;  // entry still to be received
  reg md_cq_bi_q;
  reg [FV_TAG_W-1:0] md_cq_tag_q;
  reg [FV_MBX_W-1:0] md_cq_mbx_q;
  reg [FV_MBY_W-1:0] md_cq_mby_q;

  reg [FV_MV2_W-1:0] md_cq_nmv[0:NR-1];
  reg [3:0] md_cq_nmask[0:NR-1];
  reg [NR-1:0] md_cq_nvld;
  integer kl;
  integer kq;

  always @* begin
    for (kl = 0; kl < 2; kl = kl + 1) begin
      md_cq_nmv[2*kl]     = md_cq_mv[kl*FV_MV2_W+:FV_MV2_W];
      md_cq_nmv[2*kl+1]   = md_cq_mv[kl*FV_MV2_W+:FV_MV2_W];
      md_cq_nmask[2*kl]   = 4'b0001;
      md_cq_nmask[2*kl+1] = 4'b0000;
      for (kq = 3; kq >= 1; kq = kq - 1) begin
        if (md_cq_mv[(2*kq+kl)*FV_MV2_W+:FV_MV2_W] != md_cq_mv[kl*FV_MV2_W+:FV_MV2_W]) begin
          md_cq_nmv[2*kl+1] = md_cq_mv[(2*kq+kl)*FV_MV2_W+:FV_MV2_W];
        end
      end
      for (kq = 1; kq < 4; kq = kq + 1) begin
        if (md_cq_mv[(2*kq+kl)*FV_MV2_W+:FV_MV2_W] == md_cq_mv[kl*FV_MV2_W+:FV_MV2_W]) begin
          md_cq_nmask[2*kl][kq] = 1'b1;
        end else begin
          md_cq_nmask[2*kl+1][kq] = 1'b1;
        end
      end
      md_cq_nvld[2*kl]   = md_cq_use[kl];
      md_cq_nvld[2*kl+1] = md_cq_use[kl] && (md_cq_nmask[2*kl+1] != 4'b0000);
    end
  end

  integer ke;  // entry index of the start registers
  always @(posedge clk) begin
    if (md_cq_start) begin
      for (ke = 0; ke < NR; ke = ke + 1) begin
        md_cq_emv_q[ke]   <= md_cq_nmv[ke];
        md_cq_emask_q[ke] <= md_cq_nmask[ke];
      end
      md_cq_bi_q  <= (md_cq_use == 2'b11);
      md_cq_tag_q <= md_cq_tag;
      md_cq_mbx_q <= md_cq_mbx;
      md_cq_mby_q <= md_cq_mby;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_nreq <= 3'd0;
    end else if (md_cq_start) begin
      md_cq_nreq <= {2'b00, md_cq_nvld[0]} + {2'b00, md_cq_nvld[1]} + {2'b00, md_cq_nvld[2]} +
          {2'b00, md_cq_nvld[3]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request stream: the lowest pending entry loads the offer register
  // ---------------------------------------------------------------------------------------
  reg     [1:0] md_cq_snext;  // lowest entry still to be sent
  integer       ks_e;
  always @* begin
    md_cq_snext = 2'd0;
    for (ks_e = NR - 1; ks_e >= 0; ks_e = ks_e - 1) begin
      if (md_cq_sendp_q[ks_e]) begin
        md_cq_snext = ks_e[1:0];
      end
    end
  end

  wire md_cq_take = md_mc_crd_valid && md_mc_crd_ready;
  wire md_cq_load = (!md_mc_crd_valid || md_cq_take) && (md_cq_sendp_q != {NR{1'b0}}) &&
      !md_cq_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_sendp_q   <= {NR{1'b0}};
      md_mc_crd_valid <= 1'b0;
    end else begin
      if (md_cq_start) begin
        md_cq_sendp_q <= md_cq_nvld;
      end else if (md_cq_load) begin
        md_cq_sendp_q[md_cq_snext] <= 1'b0;
      end
      if (md_cq_load) begin
        md_mc_crd_valid <= 1'b1;
      end else if (md_cq_take) begin
        md_mc_crd_valid <= 1'b0;
      end
    end
  end

  // CX = 8 MBX + (mv.x >> 3), CY = 8 MBY + (mv.y >> 3), in AW-bit two's complement
  wire [FV_MV2_W-1:0] md_cq_smv = md_cq_emv_q[md_cq_snext];
  wire signed [AW-1:0] md_cq_cx = $signed(
    {{(AW - FV_MBX_W - 3) {1'b0}}, md_cq_mbx_q, 3'd0}
  ) + ($signed(
    {{(AW - FV_MV_W) {md_cq_smv[FV_MV_W-1]}}, md_cq_smv[FV_MV_W-1:0]}
  ) >>> 3);
  wire signed [AW-1:0] md_cq_cy = $signed(
    {{(AW - FV_MBY_W - 3) {1'b0}}, md_cq_mby_q, 3'd0}
  ) + ($signed(
    {{(AW - FV_MV_W) {md_cq_smv[FV_MV2_W-1]}}, md_cq_smv[FV_MV2_W-1:FV_MV_W]}
  ) >>> 3);

  always @(posedge clk) begin
    if (md_cq_load) begin
      md_mc_crd_data <= {md_cq_cy[CW-1:0], md_cq_cx[CW-1:0], md_cq_tag_q, md_cq_snext[1]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Responses: nine beats of the lowest entry still to be received, into fv_md_cmc
  // ---------------------------------------------------------------------------------------
  reg     [1:0] md_cq_rcur;  // entry being received
  integer       kr_e;
  always @* begin
    md_cq_rcur = 2'd0;
    for (kr_e = NR - 1; kr_e >= 0; kr_e = kr_e - 1) begin
      if (md_cq_rspp_q[kr_e]) begin
        md_cq_rcur = kr_e[1:0];
      end
    end
  end

  reg [3:0] md_cq_beat_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_rspp_q <= {NR{1'b0}};
      md_cq_beat_q <= 4'd0;
    end else begin
      if (md_cq_start) begin
        md_cq_rspp_q <= md_cq_nvld;
        md_cq_beat_q <= 4'd0;
      end else if (md_mc_crd_rvalid) begin
        if (md_cq_beat_q == BEAT_LAST) begin
          md_cq_beat_q             <= 4'd0;
          md_cq_rspp_q[md_cq_rcur] <= 1'b0;
        end else begin
          md_cq_beat_q <= md_cq_beat_q + 4'd1;
        end
      end
    end
  end

  wire [FV_MV2_W-1:0] md_cq_rmv = md_cq_emv_q[md_cq_rcur];
  wire [         4:0] md_cq_out_sb;

  fv_md_cmc #(
    .SB_W(5)
  ) u_cmc (
    .clk             (clk),
    .rst_n           (rst_n),
    .md_cmc_row_valid(md_mc_crd_rvalid),
    .md_cmc_row_first(md_cq_beat_q == 4'd0),
    .md_cmc_row_data (md_mc_crd_rdata),
    .md_cmc_row_xfrac(md_cq_rmv[2:0]),
    .md_cmc_row_yfrac(md_cq_rmv[FV_MV_W+:3]),
    .md_cmc_row_sb   ({md_cq_bi_q, md_cq_emask_q[md_cq_rcur]}),
    .md_cmc_out_valid(md_cq_row_valid),
    .md_cmc_out_cb   (md_cq_row_cb),
    .md_cmc_out_cr   (md_cq_row_cr),
    .md_cmc_out_sb   (md_cq_out_sb)
  );

  wire unused_cq = |{md_cq_cx[AW-1:CW], md_cq_cy[AW-1:CW], md_cq_rmv};

  assign md_cq_row_mask = md_cq_out_sb[3:0];
  assign md_cq_row_bi   = md_cq_out_sb[4];

  // Row index of the output: eight rows per request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_row_idx <= 3'd0;
    end else if (md_cq_start) begin
      md_cq_row_idx <= 3'd0;
    end else if (md_cq_row_valid) begin
      md_cq_row_idx <= md_cq_row_idx + 3'd1;
    end
  end

endmodule
