// fv_md_breg: belt block reads and window streaming of one list for mode decision's candidate
//   predictions (doc/md.rst, F: candidates, Belt reads and Interpolation).
// Function: a job names a block (origin 4 PX4, 4 PY4 inside the MB, w x h of 8 or 16) and its
//   MV; its integer window starts at WX = 16 MBX + 4 PX4 + (mv.x >> 2) - 2, WY likewise, and
//   its region is the partition cover of the window: (w + 8) x (h + 8) at RX = WX & ~3,
//   RY = WY & ~3. The fill engine takes a job when its region buffer (job number mod 2) is
//   free, issues NX x NY FV_RD_BLK-square block reads at offsets (8 i, 8 j) of the region on
//   md_rfc_brd (one a cycle while ready; blocks overlap where FV_RD_BLK > 8), so that no read
//   leaves the cover, and writes every response into the buffer (the next job's reads may
//   start before the current job's responses are in); the stream engine takes the
//   jobs in order once their buffer is full and sends window rows 0 .. h + 4 to the
//   interpolator, one a cycle: 21 samples from column WX - RX of region row WY - RY + i.
// Latency: reads start the cycle after the job transfer; the first row leaves the cycle after
//   the last response of the region; a job of height h streams h + 5 rows.
// Handshakes: md_br_job stream (ready from registers); md_rfc_brd request stream and in-order
//   responses of doc/interfaces.rst (no back-pressure on responses); the row output is a
//   valid pulse without back-pressure. Reset: rst_n resets state, counters and valids.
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
  md_br_job_w16,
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
  input wire md_br_job_w16;  // 1: 16 columns, 0: 8 columns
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

  localparam integer REG = 24;  // region side of a 16-sample job: 16 + 5 samples, 6 partitions
  localparam integer STEP = 8;  // offset between the block reads of a region
  localparam integer NCH = REG / STEP;  // 8-sample chunks of a region row (3)
  localparam integer NBM = (REG - FV_RD_BLK) / STEP + 1;  // reads per region side at most (2 / 3)
  localparam integer NL16_I = (REG - FV_RD_BLK) / STEP;  // last read index, 16-sample side
  localparam integer NL8_I = (REG - STEP - FV_RD_BLK) / STEP;  // the same, 8-sample side
  localparam [1:0] NL16 = NL16_I[1:0];  // 1 / 2
  localparam [1:0] NL8 = NL8_I[1:0];  // 0 / 1
  localparam integer PXW = FV_PIX_X_W;
  localparam integer PYW = FV_PIX_Y_W;
  localparam integer MVI_W = FV_MV_W - 2;  // integer part of an MV component

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (SB_W < 1) || (FV_RD_BLK % STEP != 0) || (FV_RD_BLK > 16) || (NBM > 3)) begin : g_bad_cfg
      $error("fv_md_breg: parameters out of range");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Region buffers: two, 24 rows x 24 bytes each; state per buffer
  // ---------------------------------------------------------------------------------------
  // Rows are registers of their own (g_buf / g_row), so that synthesis keeps no memory array;
  // row gr of buffer gb is at 32 gb + gr, entries 24..31 of a buffer are unused (zero)
  wire [REG*8-1:0] md_br_rb_w[0:63];
  reg [1:0] md_br_full_q;  // buffer b holds a complete region of a pending job
  reg [1:0] md_br_busy_q;  // buffer b is assigned to a job (filling, full or streaming)

  // Per-buffer job fields for the stream engine
  reg [4:0] md_br_oy_q[0:1];  // WY - RY + 0: first region row (0..3)
  reg [1:0] md_br_ox_q[0:1];  // WX - RX (0..3)
  reg md_br_h16_q[0:1];
  reg [3:0] md_br_frac_q[0:1];  // {xFrac, yFrac}
  reg [SB_W-1:0] md_br_sb_q[0:1];

  // ---------------------------------------------------------------------------------------
  // Fill engine: job, region origin, reads (i fastest), responses. The reads of the next job
  // may start while the responses of the current one are still outstanding: responses come in
  // request order, so they fill the buffers in job order (fb alternates), each buffer with its
  // own read counts.
  // ---------------------------------------------------------------------------------------
  reg md_br_fb_q;  // buffer of the next job to take
  reg md_br_rqb_q;  // requests of a job being issued
  reg [1:0] md_br_rq_i_q;  // read (i, j) being requested
  reg [1:0] md_br_rq_j_q;
  reg [1:0] md_br_qil_q;  // last read index across (NX - 1) and down (NY - 1), requests
  reg [1:0] md_br_qjl_q;
  reg md_br_rb_q;  // buffer of the next response
  reg [1:0] md_br_rs_i_q;  // read (i, j) of the next response
  reg [1:0] md_br_rs_j_q;
  reg [1:0] md_br_il_q[0:1];  // last read indices per buffer, responses
  reg [1:0] md_br_jl_q[0:1];
  reg md_br_list_q;
  reg signed [PXW-1:0] md_br_rx_q;  // region origin, pixels
  reg signed [PYW-1:0] md_br_ry_q;

  wire md_br_job_fire = md_br_job_valid && md_br_job_ready;
  assign md_br_job_ready = !md_br_rqb_q && !md_br_busy_q[md_br_fb_q];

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

  // Request of read (i, j): the block at pixel offset (8 i, 8 j) of the region
  wire signed [PXW-1:0] md_br_qx = md_br_rx_q + $signed({{(PXW - 5) {1'b0}}, md_br_rq_i_q, 3'd0});
  wire signed [PYW-1:0] md_br_qy = md_br_ry_q + $signed({{(PYW - 5) {1'b0}}, md_br_rq_j_q, 3'd0});
  wire md_br_rq_last = (md_br_rq_i_q == md_br_qil_q) && (md_br_rq_j_q == md_br_qjl_q);
  wire [1:0] md_br_ril = md_br_il_q[md_br_rb_q];
  wire [1:0] md_br_rjl = md_br_jl_q[md_br_rb_q];
  wire md_br_rs_last = (md_br_rs_i_q == md_br_ril) && (md_br_rs_j_q == md_br_rjl);

  assign md_rfc_brd_data = {md_br_qy[PYW-1:2], md_br_qx[PXW-1:2], md_br_list_q};
  // The region origin is a multiple of 4 pixels
  wire md_br_q_unused = &{1'b0, md_br_qx[1:0], md_br_qy[1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_br_fb_q       <= 1'b0;
      md_br_rqb_q      <= 1'b0;
      md_br_rq_i_q     <= 2'd0;
      md_br_rq_j_q     <= 2'd0;
      md_br_qil_q      <= 2'd0;
      md_br_qjl_q      <= 2'd0;
      md_br_rb_q       <= 1'b0;
      md_br_rs_i_q     <= 2'd0;
      md_br_rs_j_q     <= 2'd0;
      md_rfc_brd_valid <= 1'b0;
    end else begin
      // Requests
      if (md_br_job_fire) begin
        md_br_fb_q       <= !md_br_fb_q;
        md_br_rqb_q      <= 1'b1;
        md_br_rq_i_q     <= 2'd0;
        md_br_rq_j_q     <= 2'd0;
        md_br_qil_q      <= md_br_job_w16 ? NL16 : NL8;
        md_br_qjl_q      <= md_br_job_h16 ? NL16 : NL8;
        md_rfc_brd_valid <= 1'b1;
      end else if (md_rfc_brd_valid && md_rfc_brd_ready) begin
        if (md_br_rq_i_q == md_br_qil_q) begin
          md_br_rq_i_q <= 2'd0;
          md_br_rq_j_q <= md_br_rq_j_q + 2'd1;
        end else begin
          md_br_rq_i_q <= md_br_rq_i_q + 2'd1;
        end
        if (md_br_rq_last) begin
          md_rfc_brd_valid <= 1'b0;
          md_br_rqb_q      <= 1'b0;
        end
      end
      // Responses (every response belongs to the oldest job with reads outstanding)
      if (md_rfc_brd_rvalid) begin
        if (md_br_rs_last) begin
          md_br_rs_i_q <= 2'd0;
          md_br_rs_j_q <= 2'd0;
          md_br_rb_q   <= !md_br_rb_q;
        end else if (md_br_rs_i_q == md_br_ril) begin
          md_br_rs_i_q <= 2'd0;
          md_br_rs_j_q <= md_br_rs_j_q + 2'd1;
        end else begin
          md_br_rs_i_q <= md_br_rs_i_q + 2'd1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_br_il_q[0] <= 2'd0;
      md_br_il_q[1] <= 2'd0;
      md_br_jl_q[0] <= 2'd0;
      md_br_jl_q[1] <= 2'd0;
    end else if (md_br_job_fire) begin
      md_br_il_q[md_br_fb_q] <= md_br_job_w16 ? NL16 : NL8;
      md_br_jl_q[md_br_fb_q] <= md_br_job_h16 ? NL16 : NL8;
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

  // Responses into the buffer: read (i, j) covers region rows 8 j .. 8 j + FV_RD_BLK - 1 and
  // chunks i .. i + FV_RD_BLK / 8 - 1; overlapping reads write the same reference samples.
  // Each 8-sample chunk c of row r takes, from the one read that covers it, its block row
  // r - 8 j, chunk c - i (an AND-OR selection over the at most NBM x NBM reads).
  wire md_br_wr = md_rfc_brd_rvalid;
  genvar gb;
  genvar gr;
  genvar gc;
  genvar gi;
  genvar gj;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_buf
      for (gr = 0; gr < 32; gr = gr + 1) begin : g_row
        if (gr < REG) begin : g_used
          wire [REG*8-1:0] row_w;
          for (gc = 0; gc < NCH; gc = gc + 1) begin : g_chunk
            wire [NBM*NBM-1:0] hit;
            wire [       63:0] term    [0:NBM*NBM-1];
            reg  [       63:0] chunk_q;
            wire [       63:0] sel;
            for (gj = 0; gj < NBM; gj = gj + 1) begin : g_j
              for (gi = 0; gi < NBM; gi = gi + 1) begin : g_i
                localparam integer DR = gr - STEP * gj;  // block row
                localparam integer DC = gc - gi;  // block chunk
                if ((DR >= 0) && (DR < FV_RD_BLK) && (DC >= 0) && (DC < FV_RD_BLK / STEP))
                begin : g_cov
                  assign hit[NBM*gj+gi] = (md_br_rs_j_q == gj) && (md_br_rs_i_q == gi);
                  assign term[NBM*gj+gi] = {64{hit[NBM*gj+gi]}} &
                      md_rfc_brd_rdata[(FV_RD_BLK*DR+STEP*DC)*8+:64];
                end else begin : g_none
                  assign hit[NBM*gj+gi]  = 1'b0;
                  assign term[NBM*gj+gi] = 64'd0;
                end
              end
            end
            if (NBM == 2) begin : g_or2
              assign sel = term[0] | term[1] | term[2] | term[3];
            end else begin : g_or3
              assign sel = term[0] | term[1] | term[2] | term[3] | term[4] | term[5] | term[6] |
                  term[7] | term[8];
            end
            always @(posedge clk) begin
              if (md_br_wr && (md_br_rb_q == gb) && (|hit)) begin
                chunk_q <= sel;
              end
            end
            assign row_w[64*gc+:64] = chunk_q;
          end
          assign md_br_rb_w[gb*32+gr] = row_w;
        end else begin : g_unused
          assign md_br_rb_w[gb*32+gr] = {REG * 8{1'b0}};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stream engine: jobs in order, rows 0 .. h + 4 of the window
  // ---------------------------------------------------------------------------------------
  reg md_br_sbuf_q;  // buffer of the next job to stream
  reg md_br_strm_q;  // streaming
  reg [4:0] md_br_row_q;  // window row being sent
  wire md_br_sstart = !md_br_strm_q && md_br_full_q[md_br_sbuf_q];
  wire [4:0] md_br_last;
  // The next job's rows follow the current job's last row without a gap when its buffer is full
  wire md_br_snext = md_br_strm_q && (md_br_row_q == md_br_last) && md_br_full_q[!md_br_sbuf_q];
  assign md_br_last = md_br_h16_q[md_br_sbuf_q] ? 5'd20 : 5'd12;
  wire md_br_fill_done = md_rfc_brd_rvalid && md_br_rs_last;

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
          md_br_strm_q <= md_br_snext;
          md_br_row_q  <= 5'd0;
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
        md_br_full_q[md_br_rb_q] <= 1'b1;
      end
      if (md_br_sstart) begin
        md_br_full_q[md_br_sbuf_q] <= 1'b0;
      end
      if (md_br_snext) begin
        md_br_full_q[!md_br_sbuf_q] <= 1'b0;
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
