// fv_md_breg: belt block reads and window streaming of one list for mode decision's candidate
//   predictions (doc/md.rst, F: candidates, Belt reads and Interpolation).
// Function: a job names a block (origin 4 PX4, 4 PY4 inside the MB, height 8 or 16) and its MV;
//   its integer window starts at WX = 16 MBX + 4 PX4 + (mv.x >> 2) - 2, WY likewise, and its
//   region is the 32x32 block at RX = WX & ~3, RY = WY & ~3. The fill engine takes a job when
//   the job's region buffer (job number mod 2) is free, issues the (32 / FV_RD_BLK)^2 block
//   reads of the region on md_rfc_brd (one a cycle while ready) and writes every response into
//   the buffer; the stream engine takes the jobs in order once their buffer is full and sends
//   window rows 0 .. h + 4 to the interpolator, one a cycle: 21 samples from column WX - RX of
//   region row WY - RY + i. A job's buffer is free again after its last row.
// Latency: reads start the cycle after the job transfer; the first row leaves the cycle after
//   the last response of the region; a job of height h streams h + 5 rows.
// Handshakes: md_br_job stream (ready from registers); md_rfc_brd request stream and in-order
//   responses of doc/interfaces.rst (no back-pressure on responses); the row output is a
//   valid pulse without back-pressure. Reset: rst_n resets state, counters and valids; data
//   registers load with enables.
module fv_md_breg #(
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
  parameter integer FME_EN           = 1,
  parameter integer SB_W             = 1        // job sideband width
) (
  clk,
  rst_n,
  md_br_job_valid,
  md_br_job_ready,
  md_br_job_list,
  md_br_job_mbx,
  md_br_job_mby,
  md_br_job_px4,
  md_br_job_py4,
  md_br_job_h16,
  md_br_job_mv,
  md_br_job_sb,
  md_rfc_brd_valid,
  md_rfc_brd_ready,
  md_rfc_brd_data,
  md_rfc_brd_rvalid,
  md_rfc_brd_rdata,
  md_br_row_valid,
  md_br_row_first,
  md_br_row_data,
  md_br_row_xfrac,
  md_br_row_yfrac,
  md_br_row_sb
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

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Jobs
  input wire md_br_job_valid;  // job offered
  output wire md_br_job_ready;  // fill engine free
  input wire md_br_job_list;  // belt list of the reads
  input wire [FV_MBX_W-1:0] md_br_job_mbx;  // MB column
  input wire [FV_MBY_W-1:0] md_br_job_mby;  // MB row
  input wire [1:0] md_br_job_px4;  // block origin inside the MB, 4-pixel units
  input wire [1:0] md_br_job_py4;
  input wire md_br_job_h16;  // 1: 16 rows, 0: 8 rows
  input wire [FV_MV2_W-1:0] md_br_job_mv;  // quarter-pel MV (MC-reachable)
  input wire [SB_W-1:0] md_br_job_sb;  // sideband
  // Belt block reads (rfc)
  output reg md_rfc_brd_valid;  // request offered
  input wire md_rfc_brd_ready;  // request taken
  output wire [FV_BRQ_W-1:0] md_rfc_brd_data;  // FV_BRQ
  input wire md_rfc_brd_rvalid;  // response
  input wire [FV_BRD_W-1:0] md_rfc_brd_rdata;  // block, pixel (i, j) at [8 (FV_RD_BLK j + i)]
  // Window rows to the interpolator
  output reg md_br_row_valid;  // a window row
  output reg md_br_row_first;  // row 0 of a job
  output reg [21*8-1:0] md_br_row_data;  // 21 samples
  output reg [1:0] md_br_row_xfrac;  // mv.x & 3
  output reg [1:0] md_br_row_yfrac;  // mv.y & 3
  output reg [SB_W-1:0] md_br_row_sb;  // sideband

  localparam integer REG = 32;  // region side
  localparam integer NBS = REG / FV_RD_BLK;  // blocks per region side (2 / 4)
  localparam integer NB = NBS * NBS;  // block reads per region (4 / 16)
  localparam integer NB_W = $clog2(NB);  // 2 / 4
  localparam integer NBS_W = $clog2(NBS);  // 1 / 2
  localparam integer BLK_W = $clog2(FV_RD_BLK);  // 4 / 3
  localparam integer PXW = FV_PIX_X_W;
  localparam integer PYW = FV_PIX_Y_W;
  localparam integer NB_M1 = NB - 1;
  localparam [NB_W:0] NB_LAST = NB_M1[NB_W:0];  // count of the last block of a region
  localparam integer MVI_W = FV_MV_W - 2;  // integer part of an MV component

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (SB_W < 1)) begin : g_bad_cfg
      $error("fv_md_breg: parameters out of range");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Region buffers: two, 32 rows x 32 bytes each; state per buffer
  // ---------------------------------------------------------------------------------------
  // Rows are registers of their own (g_buf / g_row), so that synthesis keeps no memory array
  wire [REG*8-1:0] md_br_rb_w[0:2*REG-1];  // row gr of buffer gb at 32 gb + gr
  reg [1:0] md_br_full_q;  // buffer b holds a complete region of a pending job
  reg [1:0] md_br_busy_q;  // buffer b is assigned to a job (filling, full or streaming)

  // Per-buffer job fields for the stream engine
  reg [4:0] md_br_oy_q[0:1];  // WY - RY + 0: first region row (0..3)
  reg [1:0] md_br_ox_q[0:1];  // WX - RX (0..3)
  reg md_br_h16_q[0:1];
  reg [3:0] md_br_frac_q[0:1];  // {xFrac, yFrac}
  reg [SB_W-1:0] md_br_sb_q[0:1];

  // ---------------------------------------------------------------------------------------
  // Fill engine: job, region origin, reads, responses
  // ---------------------------------------------------------------------------------------
  reg md_br_fb_q;  // buffer of the next job to fill
  reg md_br_filling_q;  // reads or responses of a job outstanding
  reg [NB_W:0] md_br_rq_cnt_q;  // requests issued for the job
  reg [NB_W:0] md_br_rs_cnt_q;  // responses received for the job
  reg md_br_list_q;
  reg signed [PXW-1:0] md_br_rx_q;  // region origin, pixels
  reg signed [PYW-1:0] md_br_ry_q;

  wire md_br_job_fire = md_br_job_valid && md_br_job_ready;
  assign md_br_job_ready = !md_br_filling_q && !md_br_busy_q[md_br_fb_q];

  // Window origin of the job
  wire signed [FV_MV_W-1:0] md_br_mvx = $signed(md_br_job_mv[FV_MV_X_LSB +: FV_MV_W]);
  wire signed [FV_MV_W-1:0] md_br_mvy = $signed(md_br_job_mv[FV_MV_Y_LSB +: FV_MV_W]);
  // Integer parts in the pixel-coordinate widths: sign-extended, or (sensor-node, where the
  // coordinates are narrower than an MV) truncated, which keeps every MC-reachable value
  wire signed [    PXW-1:0] md_br_ix;
  wire signed [    PYW-1:0] md_br_iy;
  generate
    if (PXW >= MVI_W) begin : g_ix_ext
      assign md_br_ix = $signed({{(PXW - MVI_W) {md_br_mvx[FV_MV_W-1]}}, md_br_mvx[FV_MV_W-1:2]});
    end else begin : g_ix_cut
      assign md_br_ix = $signed(md_br_mvx[PXW+1:2]);
    end
    if (PYW >= MVI_W) begin : g_iy_ext
      assign md_br_iy = $signed({{(PYW - MVI_W) {md_br_mvy[FV_MV_W-1]}}, md_br_mvy[FV_MV_W-1:2]});
    end else begin : g_iy_cut
      assign md_br_iy = $signed(md_br_mvy[PYW+1:2]);
    end
  endgenerate
  // The fraction bits go with the job; the bits above a narrower coordinate are sign copies
  wire md_br_mv_unused = &{1'b0, md_br_mvx, md_br_mvy};

  wire signed [PXW-1:0] md_br_wx = $signed(
    {{(PXW - FV_MBX_W - 4) {1'b0}}, md_br_job_mbx, md_br_job_px4, 2'b00}
  ) + md_br_ix - $signed(
    {{(PXW - 3) {1'b0}}, 3'd2}
  );
  wire signed [PYW-1:0] md_br_wy = $signed(
    {{(PYW - FV_MBY_W - 4) {1'b0}}, md_br_job_mby, md_br_job_py4, 2'b00}
  ) + md_br_iy - $signed(
    {{(PYW - 3) {1'b0}}, 3'd2}
  );

  // Request of block (i, j) of the region: i = the low NBS_W bits of the count, j the high ones
  wire [NB_W-1:0] md_br_rq_k = md_br_rq_cnt_q[NB_W-1:0];
  wire [NB_W-1:0] md_br_rs_k = md_br_rs_cnt_q[NB_W-1:0];
  wire [NBS_W-1:0] md_br_rq_i = md_br_rq_k[NBS_W-1:0];
  wire [NBS_W-1:0] md_br_rq_j = md_br_rq_k[NB_W-1:NBS_W];
  wire [NBS_W-1:0] md_br_rs_i = md_br_rs_k[NBS_W-1:0];
  wire [NBS_W-1:0] md_br_rs_j = md_br_rs_k[NB_W-1:NBS_W];
  wire signed [PXW-1:0] md_br_qx = md_br_rx_q + $signed(
    {{(PXW - NBS_W - BLK_W) {1'b0}}, md_br_rq_i, {BLK_W{1'b0}}}
  );
  wire signed [PYW-1:0] md_br_qy = md_br_ry_q + $signed(
    {{(PYW - NBS_W - BLK_W) {1'b0}}, md_br_rq_j, {BLK_W{1'b0}}}
  );

  assign md_rfc_brd_data = {md_br_qy[PYW-1:2], md_br_qx[PXW-1:2], md_br_list_q};
  // The region origin is a multiple of 4 pixels
  wire md_br_q_unused = &{1'b0, md_br_qx[1:0], md_br_qy[1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_br_fb_q       <= 1'b0;
      md_br_filling_q  <= 1'b0;
      md_br_rq_cnt_q   <= {(NB_W + 1) {1'b0}};
      md_br_rs_cnt_q   <= {(NB_W + 1) {1'b0}};
      md_rfc_brd_valid <= 1'b0;
    end else begin
      if (md_br_job_fire) begin
        md_br_filling_q  <= 1'b1;
        md_br_rq_cnt_q   <= {(NB_W + 1) {1'b0}};
        md_br_rs_cnt_q   <= {(NB_W + 1) {1'b0}};
        md_rfc_brd_valid <= 1'b1;
      end else begin
        if (md_rfc_brd_valid && md_rfc_brd_ready) begin
          md_br_rq_cnt_q <= md_br_rq_cnt_q + 1'b1;
          if (md_br_rq_cnt_q == NB_LAST) begin
            md_rfc_brd_valid <= 1'b0;
          end
        end
        if (md_br_filling_q && md_rfc_brd_rvalid) begin
          md_br_rs_cnt_q <= md_br_rs_cnt_q + 1'b1;
          if (md_br_rs_cnt_q == NB_LAST) begin
            md_br_filling_q <= 1'b0;
            md_br_fb_q      <= !md_br_fb_q;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (md_br_job_fire) begin
      md_br_list_q             <= md_br_job_list;
      md_br_rx_q               <= $signed({md_br_wx[PXW-1:2], 2'b00});
      md_br_ry_q               <= $signed({md_br_wy[PYW-1:2], 2'b00});
      md_br_oy_q[md_br_fb_q]   <= {3'd0, md_br_wy[1:0]};
      md_br_ox_q[md_br_fb_q]   <= md_br_wx[1:0];
      md_br_h16_q[md_br_fb_q]  <= md_br_job_h16;
      md_br_frac_q[md_br_fb_q] <= {md_br_job_mv[FV_MV_X_LSB +: 2], md_br_job_mv[FV_MV_Y_LSB +: 2]};
      md_br_sb_q[md_br_fb_q]   <= md_br_job_sb;
    end
  end

  // Responses into the buffer: block (i, j) covers rows FV_RD_BLK j .., columns FV_RD_BLK i ..
  genvar gb;
  genvar gr;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_buf
      for (gr = 0; gr < REG; gr = gr + 1) begin : g_row
        localparam integer GJI = gr / FV_RD_BLK;  // block row of region row gr
        localparam [NBS_W-1:0] GJ = GJI[NBS_W-1:0];
        reg [REG*8-1:0] row_q;
        always @(posedge clk) begin
          if (md_br_filling_q && md_rfc_brd_rvalid && (md_br_fb_q == gb) &&
              (md_br_rs_j == GJ)) begin
            row_q[{
              md_br_rs_i, {(BLK_W + 3) {1'b0}}
            } +: FV_RD_BLK*8] <= md_rfc_brd_rdata[(gr%FV_RD_BLK)*FV_RD_BLK*8 +: FV_RD_BLK*8];
          end
        end
        assign md_br_rb_w[gb*REG+gr] = row_q;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stream engine: jobs in order, rows 0 .. h + 4 of the window
  // ---------------------------------------------------------------------------------------
  reg        md_br_sbuf_q;  // buffer of the next job to stream
  reg        md_br_strm_q;  // streaming
  reg  [4:0] md_br_row_q;  // window row being sent
  wire       md_br_sstart = !md_br_strm_q && md_br_full_q[md_br_sbuf_q];
  wire [4:0] md_br_last = md_br_h16_q[md_br_sbuf_q] ? 5'd20 : 5'd12;
  wire       md_br_fill_done = md_br_filling_q && md_rfc_brd_rvalid && (md_br_rs_cnt_q == NB_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_br_sbuf_q <= 1'b0;
      md_br_strm_q <= 1'b0;
      md_br_row_q  <= 5'd0;
      md_br_full_q <= 2'b00;
      md_br_busy_q <= 2'b00;
    end else begin
      if (md_br_sstart) begin
        md_br_strm_q <= 1'b1;
        md_br_row_q  <= 5'd0;
      end else if (md_br_strm_q) begin
        if (md_br_row_q == md_br_last) begin
          md_br_strm_q <= 1'b0;
          md_br_sbuf_q <= !md_br_sbuf_q;
        end else begin
          md_br_row_q <= md_br_row_q + 5'd1;
        end
      end
      // Buffer states: busy from the job transfer to the last row; full from the last
      // response to the start of the streaming
      if (md_br_job_fire) begin
        md_br_busy_q[md_br_fb_q] <= 1'b1;
      end
      if (md_br_fill_done) begin
        md_br_full_q[md_br_fb_q] <= 1'b1;
      end
      if (md_br_sstart) begin
        md_br_full_q[md_br_sbuf_q] <= 1'b0;
      end
      if (md_br_strm_q && (md_br_row_q == md_br_last)) begin
        md_br_busy_q[md_br_sbuf_q] <= 1'b0;
      end
    end
  end

  // Row output: region row oy + i, 21 samples from column ox
  wire [      4:0] md_br_rr = md_br_oy_q[md_br_sbuf_q] + md_br_row_q;
  wire [REG*8-1:0] md_br_rowbits = md_br_rb_w[{md_br_sbuf_q, md_br_rr}];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_br_row_valid <= 1'b0;
    end else begin
      md_br_row_valid <= md_br_strm_q;
    end
  end

  always @(posedge clk) begin
    if (md_br_strm_q) begin
      md_br_row_first <= (md_br_row_q == 5'd0);
      md_br_row_data  <= md_br_rowbits[{3'd0, md_br_ox_q[md_br_sbuf_q], 3'd0} +: 21*8];
      md_br_row_xfrac <= md_br_frac_q[md_br_sbuf_q][3:2];
      md_br_row_yfrac <= md_br_frac_q[md_br_sbuf_q][1:0];
      md_br_row_sb    <= md_br_sb_q[md_br_sbuf_q];
    end
  end

endmodule
