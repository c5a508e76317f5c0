// fv_md_crq: chroma reference reads and the chroma prediction store of slot 0 for the skip
//   test (doc/md.rst, Chroma reference for the skip test; Context look-ahead and chroma reads).
// Function: a start (one per MB with a usable slot 0, in coding order, from fv_md_cla at the
//   MB's context response) takes the next of two store entries and finds the distinct MVs of
//   each used list (A = the MV of quadrant 0, B = the first other MV; direct motion has at most
//   two per list): up to four requests, each with the mask of the quadrants its MV serves, sent
//   on md_mc_crd in the order L0 A, L0 B, L1 A, L1 B (CX = 8 MBX + (mv.x >> 3), CY likewise).
//   Each sent request enters a request FIFO (entry, mask, fraction, bi); the nine beats of the
//   head request stream into fv_md_cmc, whose rows are written into its entry with the mask,
//   bi-predicted halves averaged (p0 + p1 + 1) >> 1 on the second write. F reads the oldest
//   entry (md_cq_done: eight rows per request written) and frees it with md_cq_rel.
// Latency: first request the cycle after the start; a chroma row written 3 cycles after beat
//   r + 1; md_cq_done the cycle after the entry's last row.
// Handshakes: md_mc_crd request stream (valid and data from registers), responses without
//   back-pressure; a start only while md_cq_idle (every request sent, next entry free).
// Reset: rst_n clears the entries, the pending requests, the FIFO, the beat counter and valids.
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
  md_cq_idle,
  md_mc_crd_valid,
  md_mc_crd_ready,
  md_mc_crd_data,
  md_mc_crd_rvalid,
  md_mc_crd_rdata,
  md_cq_done,
  md_cq_chroma,
  md_cq_rel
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
  localparam integer NR = 4;  // requests per MB: L0 A, L0 B, L1 A, L1 B
  localparam integer AW = 16;  // coordinate arithmetic width
  localparam [3:0] BEAT_LAST = 4'd8;  // nine beats per request
  localparam integer QD = 8;  // request FIFO depth: two entries of four requests
  localparam integer QW = 12;  // request FIFO record: {bi, yF, xF, mask, entry}

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (CW + 1 > AW)) begin : g_bad_cfg
      $error("fv_md_crq: configuration parameters out of range");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Start: the MB and its slot-0 motion (element 2q + l)
  input wire md_cq_start;  // slot 0 of the next MB is usable (one cycle)
  input wire [FV_TAG_W-1:0] md_cq_tag;  // frame tag
  input wire [FV_MBX_W-1:0] md_cq_mbx;  // MB column
  input wire [FV_MBY_W-1:0] md_cq_mby;  // MB row
  input wire [1:0] md_cq_use;  // list l is used
  input wire [8*FV_MV2_W-1:0] md_cq_mv;  // MV of element 2q + l
  output wire md_cq_idle;  // a start may come (no request left to send, next entry free)
  // Chroma reference read port (mc)
  output reg md_mc_crd_valid;  // request offered
  input wire md_mc_crd_ready;  // request taken
  output reg [CRQ_W-1:0] md_mc_crd_data;  // LIST, TAG, CX, CY
  input wire md_mc_crd_rvalid;  // response beat
  input wire [143:0] md_mc_crd_rdata;  // Cb samples 0..8 at [71:0], Cr at [143:72]
  // Oldest entry, read by F
  output wire md_cq_done;  // the oldest entry is taken and its chroma is complete
  output wire [8*128-1:0] md_cq_chroma;  // its FV_SRCW words 16..23
  input wire md_cq_rel;  // F frees the oldest entry (one cycle)

  // Per-sample rounded average of two 4-sample Cb and 4-sample Cr halves
  function automatic [63:0] avg8(input [63:0] a, input [63:0] b);
    integer k;
    begin
      avg8 = 64'd0;
      // (a + b + 1) >> 1 = (a >> 1) + (b >> 1) + (a[0] | b[0]), without a carry out of 8 bits
      for (k = 0; k < 8; k = k + 1) begin
        avg8[8*k+:8] = {1'b0, a[8*k+1+:7]} + {1'b0, b[8*k+1+:7]} + {7'd0, a[8*k] | b[8*k]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Entries: taken by a start (write pointer), freed by F (read pointer)
  // ---------------------------------------------------------------------------------------
  reg  [   1:0] md_cq_busy_q;  // entry e holds an MB
  reg           md_cq_wp_q;  // entry of the next start
  reg           md_cq_rp_q;  // oldest entry
  reg  [   2:0] md_cq_nreq_q                                   [0:1];  // requests of entry e
  reg  [   5:0] md_cq_rows_q                                   [0:1];  // rows written into entry e
  reg  [NR-1:0] md_cq_sendp_q;  // request still to be sent
  wire          md_cq_wr_valid;  // a chroma row from fv_md_cmc
  wire          md_cq_wr_e;  // its entry

  // Idle once every request of the MB has been transferred, so that they precede the next MB's
  // context query
  assign md_cq_idle = (md_cq_sendp_q == {NR{1'b0}}) && !md_mc_crd_valid &&
      !md_cq_busy_q[md_cq_wp_q];
  assign md_cq_done = md_cq_busy_q[md_cq_rp_q] &&
      (md_cq_rows_q[md_cq_rp_q] == {md_cq_nreq_q[md_cq_rp_q], 3'd0});

  // ---------------------------------------------------------------------------------------
  // Request list of the MB, formed at the start
  // ---------------------------------------------------------------------------------------
  reg [FV_MV2_W-1:0] md_cq_emv_q[0:NR-1];  // MV of request r
  reg [3:0] md_cq_emask_q[0:NR-1];  // quadrants of request r
  reg md_cq_bi_q;
  reg md_cq_se_q;  // entry of the requests being sent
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

  integer ke;  // request index of the start registers
  always @(posedge clk) begin
    if (md_cq_start) begin
      for (ke = 0; ke < NR; ke = ke + 1) begin
        md_cq_emv_q[ke]   <= md_cq_nmv[ke];
        md_cq_emask_q[ke] <= md_cq_nmask[ke];
      end
      md_cq_bi_q  <= (md_cq_use == 2'b11);
      md_cq_se_q  <= md_cq_wp_q;
      md_cq_tag_q <= md_cq_tag;
      md_cq_mbx_q <= md_cq_mbx;
      md_cq_mby_q <= md_cq_mby;
    end
  end

  // Entry state: taken at the start, rows counted, freed by F
  integer kn;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_busy_q <= 2'b00;
      md_cq_wp_q   <= 1'b0;
      md_cq_rp_q   <= 1'b0;
      for (kn = 0; kn < 2; kn = kn + 1) begin
        md_cq_nreq_q[kn] <= 3'd0;
        md_cq_rows_q[kn] <= 6'd0;
      end
    end else begin
      if (md_cq_start) begin
        md_cq_busy_q[md_cq_wp_q] <= 1'b1;
        md_cq_nreq_q[md_cq_wp_q] <= {2'b00, md_cq_nvld[0]} + {2'b00, md_cq_nvld[1]} +
            {2'b00, md_cq_nvld[2]} + {2'b00, md_cq_nvld[3]};
        md_cq_rows_q[md_cq_wp_q] <= 6'd0;
        md_cq_wp_q <= !md_cq_wp_q;
      end
      // A row is never written into the entry a start takes: the entry was free
      if (md_cq_wr_valid) begin
        md_cq_rows_q[md_cq_wr_e] <= md_cq_rows_q[md_cq_wr_e] + 6'd1;
      end
      if (md_cq_rel) begin
        md_cq_busy_q[md_cq_rp_q] <= 1'b0;
        md_cq_rp_q               <= !md_cq_rp_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request stream: the lowest pending request loads the offer register
  // ---------------------------------------------------------------------------------------
  reg     [1:0] md_cq_snext;  // lowest request still to be sent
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

  // Record of the request in the offer register: entry, mask, fraction, bi
  reg [QW-1:0] md_cq_orec_q;
  always @(posedge clk) begin
    if (md_cq_load) begin
      md_mc_crd_data <= {md_cq_cy[CW-1:0], md_cq_cx[CW-1:0], md_cq_tag_q, md_cq_snext[1]};
      md_cq_orec_q <= {
        md_cq_bi_q, md_cq_smv[FV_MV_W+:3], md_cq_smv[2:0], md_cq_emask_q[md_cq_snext], md_cq_se_q
      };
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request FIFO: pushed at the request transfer, popped at the ninth beat
  // ---------------------------------------------------------------------------------------
  reg  [QW-1:0] md_cq_fifo_q                                                [0:QD-1];
  reg  [   2:0] md_cq_fwp_q;
  reg  [   2:0] md_cq_frp_q;
  reg  [   3:0] md_cq_beat_q;
  wire          md_cq_pop = md_mc_crd_rvalid && (md_cq_beat_q == BEAT_LAST);

  always @(posedge clk) begin
    if (md_cq_take) begin
      md_cq_fifo_q[md_cq_fwp_q] <= md_cq_orec_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_fwp_q  <= 3'd0;
      md_cq_frp_q  <= 3'd0;
      md_cq_beat_q <= 4'd0;
    end else begin
      if (md_cq_take) begin
        md_cq_fwp_q <= md_cq_fwp_q + 3'd1;
      end
      if (md_mc_crd_rvalid) begin
        md_cq_beat_q <= (md_cq_beat_q == BEAT_LAST) ? 4'd0 : md_cq_beat_q + 4'd1;
      end
      if (md_cq_pop) begin
        md_cq_frp_q <= md_cq_frp_q + 3'd1;
      end
    end
  end

  // Head request: its beats go into fv_md_cmc with its fraction and sideband
  wire [QW-1:0] md_cq_head = md_cq_fifo_q[md_cq_frp_q];
  wire [   5:0] md_cq_out_sb;
  wire [  63:0] md_cq_row_cb;
  wire [  63:0] md_cq_row_cr;

  fv_md_cmc #(
    .SB_W(6)
  ) u_cmc (
    .clk             (clk),
    .rst_n           (rst_n),
    .md_cmc_row_valid(md_mc_crd_rvalid),
    .md_cmc_row_first(md_cq_beat_q == 4'd0),
    .md_cmc_row_data (md_mc_crd_rdata),
    .md_cmc_row_xfrac(md_cq_head[7:5]),
    .md_cmc_row_yfrac(md_cq_head[10:8]),
    .md_cmc_row_sb   ({md_cq_head[11], md_cq_head[4:0]}),
    .md_cmc_out_valid(md_cq_wr_valid),
    .md_cmc_out_cb   (md_cq_row_cb),
    .md_cmc_out_cr   (md_cq_row_cr),
    .md_cmc_out_sb   (md_cq_out_sb)
  );

  assign md_cq_wr_e = md_cq_out_sb[0];
  wire [3:0] md_cq_wr_mask = md_cq_out_sb[4:1];
  wire       md_cq_wr_bi = md_cq_out_sb[5];

  // Row of the output: eight rows per request, requests back to back
  reg  [2:0] md_cq_row_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cq_row_q <= 3'd0;
    end else if (md_cq_wr_valid) begin
      md_cq_row_q <= md_cq_row_q + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Chroma store: entry e, row j, half h (Cb and Cr together)
  // ---------------------------------------------------------------------------------------
  wire [2*8*128-1:0] md_cq_store;  // entry e at [1024 e +: 1024]
  genvar ge;
  genvar gc;
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_ent
      for (gc = 0; gc < 16; gc = gc + 1) begin : g_cu
        localparam integer CJ = gc / 2;
        localparam integer CH = gc % 2;
        localparam integer CQ = 2 * (CJ / 4) + CH;  // quadrant of the unit
        reg [63:0] q;  // Cb samples at [31:0], Cr at [63:32]
        reg flag_q;  // the first list of a bi-predicted half is stored
        wire        w = md_cq_wr_valid && (md_cq_wr_e == ge[0]) && (md_cq_row_q == CJ[2:0]) &&
            md_cq_wr_mask[CQ];
        wire [63:0] dn = {md_cq_row_cr[32*CH+:32], md_cq_row_cb[32*CH+:32]};
        wire [63:0] wd = (md_cq_wr_bi && flag_q) ? avg8(q, dn) : dn;
        always @(posedge clk) begin
          if (w) begin
            q <= wd;
          end
        end
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            flag_q <= 1'b0;
          end else if (md_cq_start && (md_cq_wp_q == ge[0])) begin
            flag_q <= 1'b0;
          end else if (w && md_cq_wr_bi) begin
            flag_q <= !flag_q;
          end
        end
        // FV_SRCW: word 16 + k holds Cb rows 2k (bytes 0..7) and 2k + 1; Cr at word 20 + k
        assign md_cq_store[1024*ge+128*(CJ/2)+64*(CJ%2)+32*CH+:32]     = q[31:0];
        assign md_cq_store[1024*ge+512+128*(CJ/2)+64*(CJ%2)+32*CH+:32] = q[63:32];
      end
    end
  endgenerate

  assign md_cq_chroma = md_cq_rp_q ? md_cq_store[1024+:1024] : md_cq_store[0+:1024];

  wire unused_cq = |{md_cq_cx[AW-1:CW], md_cq_cy[AW-1:CW]};

endmodule
