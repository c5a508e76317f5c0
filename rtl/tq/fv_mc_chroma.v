// fv_mc_chroma: chroma motion compensation of one inter MB: eighth-sample bilinear
//   interpolation per quadrant and list, default bi-prediction average, and the Cb and Cr
//   prediction words of the mc to tq buffer (doc/mc.rst, Chroma datapath).
// Function: for each job (quadrant q, list l with REF[2q + l] used, order 2q + l) computes the
//   4x4 Cb and Cr blocks at chroma (8 MBX + 4 (q mod 2), 8 MBY + 4 (q / 2)) with the luma MV as
//   an eighth-sample vector: sample columns and rows clamped to the coded picture, read from the
//   region fv_mc_cfetch fetched; ((8 - xF)(8 - yF) A + xF (8 - yF) B + (8 - xF) yF C + xF yF D
//   + 32) >> 6 as a horizontal then a vertical weighted sum (the same value). A Bi job pair is
//   averaged; the 8x8 Cb and Cr predictions are assembled and written as words 16..23.
// Latency: five row cycles per job (the three setup cycles of a job overlap the rows of the
//   previous one); the words follow the last job by about six cycles; eight write cycles (a
//   cycle the luma path writes does not count).
// Handshakes: cr_mb valid/ready (ready pulses when the MB is written); waits for cf_arrived of
//   its half; cr_rel releases the chroma buffer half after the last read; writes need cr_wr_ok
//   (the MB's output half is claimed) and go when cr_wr_gnt is high; cr_done with the last.
// Reset: rst_n resets control state, counters, valids and halves; datapath registers have
//   enables.
module fv_mc_chroma #(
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
  cr_mb_valid,
  cr_mb_ready,
  cr_mb_mbx,
  cr_mb_mby,
  cr_mb_ref,
  cr_mb_mv,
  cr_mb_unif,
  cr_mb_wm1,
  cr_mb_hm1,
  cf_arrived,
  cr_rel,
  cr_rd_en,
  cr_rd_addr,
  cr_rd_data,
  cr_wr_ok,
  cr_wr_req,
  cr_wr_gnt,
  cr_wr_half,
  cr_wr_addr,
  cr_wr_data,
  cr_done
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

  localparam integer CO_W = 16;  // signed chroma coordinate width
  localparam integer CB_AW = 7;
  localparam [CB_AW-1:0] CB_HALF1 = 7'd40;  // first buffer row of half 1 (2 lists x 20 rows)
  localparam [5:0] CB_LIST1 = 6'd20;  // first row of list 1 in a half (4 regions x 5 rows)
  localparam [1:0] MODE_SINGLE = 2'd0;
  localparam [1:0] MODE_BI0 = 2'd1;
  localparam [1:0] MODE_BI1 = 2'd2;

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // MB record (held until cr_mb_ready)
  input wire cr_mb_valid;  // record offered
  output wire cr_mb_ready;  // pulse: the MB's chroma words are written
  input wire [FV_MBX_W-1:0] cr_mb_mbx;  // MB column
  input wire [FV_MBY_W-1:0] cr_mb_mby;  // MB row
  input wire [8*FV_REFIDX_W-1:0] cr_mb_ref;  // REF[2q + l]
  input wire [8*FV_MV2_W-1:0] cr_mb_mv;  // MV[2q + l]
  input wire [1:0] cr_mb_unif;  // bit l: one region for list l
  input wire [FV_MBX_W-1:0] cr_mb_wm1;  // width in MBs minus 1
  input wire [FV_MBY_W-1:0] cr_mb_hm1;  // height in MBs minus 1
  // Chroma buffer (fv_mc_cfetch)
  input wire [1:0] cf_arrived;  // bit h: half h holds its MB
  output wire cr_rel;  // pulse: oldest half read completely
  output wire cr_rd_en;  // buffer read
  output wire [CB_AW-1:0] cr_rd_addr;  // half * 40 + row
  input wire [2*128-1:0] cr_rd_data;  // sides 0 and 1 of the row
  // Prediction write (mc to tq buffer, words 16..23)
  input wire cr_wr_ok;  // the MB's output half is claimed
  output wire cr_wr_req;  // a word is offered
  input wire cr_wr_gnt;  // the port is free this cycle
  output wire cr_wr_half;  // half written
  output wire [4:0] cr_wr_addr;  // word
  output wire [127:0] cr_wr_data;  // 16 prediction bytes
  output wire cr_done;  // pulse: last chroma word of the MB written

  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_mc_chroma: configuration constraint violated (FV_CFG_ERR)");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  // MB sequence
  localparam [1:0] CS_IDLE = 2'd0;  // record and its fetched half
  localparam [1:0] CS_JOBS = 2'd1;  // job setup and rows
  localparam [1:0] CS_WAIT = 2'd2;  // pipeline drains into the assembly registers
  localparam [1:0] CS_WR = 2'd3;  // eight words
  // Job setup, overlapped with the rows of the previous job
  localparam [2:0] SU_S1 = 3'd0;  // job j: positions (or skip an unused job)
  localparam [2:0] SU_S2 = 3'd1;  // clamped columns and rows
  localparam [2:0] SU_S3 = 3'd2;  // column selects and buffer rows
  localparam [2:0] SU_HOLD = 3'd3;  // setup complete, waiting for the row engine
  localparam [2:0] SU_END = 3'd4;  // no job left in the MB

  reg     [            1:0] cs_st_q;
  reg     [            2:0] su_st_q;
  reg     [            2:0] cs_job_q;  // job being set up
  reg     [            2:0] cs_w_q;  // word being written
  reg                       cs_rh_q;  // chroma buffer half read
  reg                       cs_wh_q;  // output half written
  reg                       cs_rel_q;
  reg                       cs_done_q;
  wire                      cs_asm_done;  // the last row of the MB entered the assembly registers
  // Row engine
  reg                       rn_act_q;  // a job's rows are being read
  reg     [            2:0] rn_k_q;  // row k = 0..4
  reg                       rn_last_q;  // the job is the MB's last

  wire    [            1:0] cs_q = cs_job_q[2:1];
  wire                      cs_l = cs_job_q[0];
  reg     [FV_REFIDX_W-1:0] cs_ref;  // REF and MV of job j, REF of the job's other list
  reg     [FV_REFIDX_W-1:0] cs_ref_o;
  reg     [   FV_MV2_W-1:0] cs_mv;
  integer                   ji;
  always @* begin
    cs_ref   = FV_REFIDX_NONE;
    cs_ref_o = FV_REFIDX_NONE;
    cs_mv    = {FV_MV2_W{1'b0}};
    for (ji = 0; ji < 8; ji = ji + 1) begin
      if (cs_job_q == ji[2:0]) begin
        cs_ref = cr_mb_ref[ji*FV_REFIDX_W +: FV_REFIDX_W];
        cs_mv  = cr_mb_mv[ji*FV_MV2_W +: FV_MV2_W];
      end
      if ({cs_q, !cs_l} == ji[2:0]) cs_ref_o = cr_mb_ref[ji*FV_REFIDX_W +: FV_REFIDX_W];
    end
  end
  wire [FV_REFIDX_W-1:0] cs_ref_q3l1 = cr_mb_ref[7*FV_REFIDX_W +: FV_REFIDX_W];
  wire cs_used = (cs_ref != FV_REFIDX_NONE);
  wire cs_bi = (cs_ref_o != FV_REFIDX_NONE);
  wire cs_last_job = (cs_q == 2'd3) && (cs_l || (cs_ref_q3l1 == FV_REFIDX_NONE));

  wire cs_start = (cs_st_q == CS_IDLE) && cr_mb_valid && !cs_done_q && cf_arrived[cs_rh_q];
  reg cs_last_q;  // the job in setup is the MB's last
  wire rn_take = (cs_st_q == CS_JOBS) && (su_st_q == SU_HOLD) && (!rn_act_q || (rn_k_q == 3'd4));
  wire rn_end = rn_act_q && (rn_k_q == 3'd4);
  wire cs_wr_fire = (cs_st_q == CS_WR) && cr_wr_ok && cr_wr_gnt;

  reg [1:0] cs_st_nxt;
  always @* begin
    cs_st_nxt = cs_st_q;
    case (cs_st_q)
      CS_IDLE: if (cs_start) cs_st_nxt = CS_JOBS;
      CS_JOBS: if (rn_end && rn_last_q && !rn_take) cs_st_nxt = CS_WAIT;
      CS_WAIT: if (cs_asm_done) cs_st_nxt = CS_WR;
      default: if (cs_wr_fire && (cs_w_q == 3'd7)) cs_st_nxt = CS_IDLE;
    endcase
  end

  reg [2:0] su_st_nxt;
  always @* begin
    su_st_nxt = su_st_q;
    case (su_st_q)
      SU_S1: begin
        if (cs_used) su_st_nxt = SU_S2;
        else if (cs_job_q == 3'd7) su_st_nxt = SU_END;
      end
      SU_S2:   su_st_nxt = SU_S3;
      SU_S3:   su_st_nxt = SU_HOLD;
      SU_HOLD: if (rn_take) su_st_nxt = cs_last_q ? SU_END : SU_S1;
      default: su_st_nxt = SU_END;
    endcase
    if (cs_start) su_st_nxt = SU_S1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_st_q   <= CS_IDLE;
      su_st_q   <= SU_END;
      cs_job_q  <= 3'd0;
      cs_w_q    <= 3'd0;
      cs_rh_q   <= 1'b0;
      cs_wh_q   <= 1'b0;
      cs_rel_q  <= 1'b0;
      cs_done_q <= 1'b0;
      rn_act_q  <= 1'b0;
      rn_k_q    <= 3'd0;
    end else begin
      cs_st_q   <= cs_st_nxt;
      su_st_q   <= su_st_nxt;
      cs_rel_q  <= rn_end && rn_last_q;
      cs_done_q <= cs_wr_fire && (cs_w_q == 3'd7);
      if (cs_rel_q) cs_rh_q <= !cs_rh_q;
      if (cs_done_q) cs_wh_q <= !cs_wh_q;
      if (cs_start) cs_job_q <= 3'd0;
      else if ((su_st_q == SU_S1) && !cs_used && (cs_job_q != 3'd7)) cs_job_q <= cs_job_q + 3'd1;
      else if (rn_take && !cs_last_q) cs_job_q <= cs_job_q + 3'd1;
      if (rn_take) begin
        rn_act_q <= 1'b1;
        rn_k_q   <= 3'd0;
      end else if (rn_act_q) begin
        rn_act_q <= !rn_end;
        rn_k_q   <= rn_k_q + 3'd1;
      end
      if (cs_start) cs_w_q <= 3'd0;
      else if (cs_wr_fire) cs_w_q <= cs_w_q + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job setup (three stages)
  // ---------------------------------------------------------------------------------------
  wire [FV_MV_W-1:0] cs_mvx = cs_mv[FV_MV_X_LSB +: FV_MV_W];
  wire [FV_MV_W-1:0] cs_mvy = cs_mv[FV_MV_Y_LSB +: FV_MV_W];
  wire cs_unif = cr_mb_unif[cs_l];
  wire signed [CO_W-1:0] cs_ix = $signed(
    {{(CO_W - FV_MV_W + 3) {cs_mvx[FV_MV_W-1]}}, cs_mvx[FV_MV_W-1:3]}
  );
  wire signed [CO_W-1:0] cs_iy = $signed(
    {{(CO_W - FV_MV_W + 3) {cs_mvy[FV_MV_W-1]}}, cs_mvy[FV_MV_W-1:3]}
  );
  wire signed [CO_W-1:0] cs_mbx8 = $signed({{(CO_W - FV_MBX_W - 3) {1'b0}}, cr_mb_mbx, 3'b000});
  wire signed [CO_W-1:0] cs_mby8 = $signed({{(CO_W - FV_MBY_W - 3) {1'b0}}, cr_mb_mby, 3'b000});
  wire signed [CO_W-1:0] cs_qx4 = cs_q[0] ? 16'sd4 : 16'sd0;
  wire signed [CO_W-1:0] cs_qy4 = cs_q[1] ? 16'sd4 : 16'sd0;

  reg signed [CO_W-1:0] s1_xr_q;  // region origin
  reg signed [CO_W-1:0] s1_yr_q;
  reg signed [CO_W-1:0] s1_xq_q;  // quadrant block origin
  reg signed [CO_W-1:0] s1_yq_q;
  reg [5:0] s1_rowbase_q;
  reg [2:0] s1_xf_q;
  reg [2:0] s1_yf_q;
  reg [1:0] s1_mode_q;
  reg [1:0] s1_quad_q;

  always @(posedge clk) begin
    if ((su_st_q == SU_S1) && cs_used) begin
      s1_xr_q <= cs_mbx8 + (cs_unif ? 16'sd0 : cs_qx4) + cs_ix;
      s1_yr_q <= cs_mby8 + (cs_unif ? 16'sd0 : cs_qy4) + cs_iy;
      s1_xq_q <= cs_mbx8 + cs_qx4 + cs_ix;
      s1_yq_q <= cs_mby8 + cs_qy4 + cs_iy;
      s1_rowbase_q <= (cs_l ? CB_LIST1 : 6'd0) +
                      (cs_unif ? 6'd0 : ({1'b0, cs_q, 2'b00} + {3'd0, cs_q}));
      s1_xf_q <= cs_mvx[2:0];
      s1_yf_q <= cs_mvy[2:0];
      s1_mode_q <= cs_bi ? (cs_l ? MODE_BI1 : MODE_BI0) : MODE_SINGLE;
      s1_quad_q <= cs_q;
      cs_last_q <= cs_last_job;
    end
  end

  // Clamp to 0 .. vmax
  function [CO_W-1:0] fv_clampc;
    input signed [CO_W-1:0] v;
    input [CO_W-1:0] vmax;
    begin
      if (v < 0) fv_clampc = {CO_W{1'b0}};
      else if (v > $signed(vmax)) fv_clampc = vmax;
      else fv_clampc = $unsigned(v);
    end
  endfunction

  wire [CO_W-1:0] cs_xmax = {{(CO_W - FV_MBX_W - 3) {1'b0}}, cr_mb_wm1, 3'b111};
  wire [CO_W-1:0] cs_ymax = {{(CO_W - FV_MBY_W - 3) {1'b0}}, cr_mb_hm1, 3'b111};

  reg [CO_W-1:0] s2_xr_q;  // clamped region origin column, rounded down to its tile
  reg [CO_W-1:0] s2_yr_q;  // clamped region first row
  reg [CO_W-1:0] s2_xc_q[0:4];  // clamped sample columns of the block
  reg [CO_W-1:0] s2_yc_q[0:4];  // clamped sample rows
  reg [3:0] s3_cc_q[0:4];  // column in the fetched 16-sample row
  reg [5:0] s3_row_q[0:4];  // buffer row of sample row k
  integer si;

  // Sample offsets 0..4 and the stage-3 differences (sample column within the fetched row,
  // buffer row)
  reg signed [CO_W-1:0] s2_off[0:4];
  reg [CO_W-1:0] s3_dx;
  reg [CO_W-1:0] s3_dy;
  reg [3:0] s3_cc_d[0:4];
  reg [5:0] s3_row_d[0:4];
  always @* begin
    for (si = 0; si < 5; si = si + 1) begin
      s2_off[si]   = $signed(si[CO_W-1:0]);
      s3_dx        = s2_xc_q[si] - s2_xr_q;
      s3_dy        = s2_yc_q[si] - s2_yr_q;
      s3_cc_d[si]  = s3_dx[3:0];
      s3_row_d[si] = s3_dy[5:0] + s1_rowbase_q;
    end
  end

  integer ti;
  always @(posedge clk) begin
    if (su_st_q == SU_S2) begin
      s2_xr_q <= fv_clampc(s1_xr_q, cs_xmax) & ~16'd7;
      s2_yr_q <= fv_clampc(s1_yr_q, cs_ymax);
      for (ti = 0; ti < 5; ti = ti + 1) begin
        s2_xc_q[ti] <= fv_clampc(s1_xq_q + s2_off[ti], cs_xmax);
        s2_yc_q[ti] <= fv_clampc(s1_yq_q + s2_off[ti], cs_ymax);
      end
    end
    if (su_st_q == SU_S3) begin
      for (ti = 0; ti < 5; ti = ti + 1) begin
        s3_cc_q[ti]  <= s3_cc_d[ti];
        s3_row_q[ti] <= s3_row_d[ti];
      end
    end
  end

  // Row engine copies of the job (setup moves on to the next job)
  reg     [3:0] rn_cc_q   [0:4];
  reg     [5:0] rn_row_q  [0:4];
  reg     [2:0] rn_xf_q;
  reg     [2:0] rn_yf_q;
  reg     [1:0] rn_mode_q;
  reg     [1:0] rn_quad_q;
  integer       ri;
  always @(posedge clk) begin
    if (rn_take) begin
      for (ri = 0; ri < 5; ri = ri + 1) begin
        rn_cc_q[ri]  <= s3_cc_q[ri];
        rn_row_q[ri] <= s3_row_q[ri];
      end
      rn_xf_q   <= s1_xf_q;
      rn_yf_q   <= s1_yf_q;
      rn_mode_q <= s1_mode_q;
      rn_quad_q <= s1_quad_q;
      rn_last_q <= cs_last_q;
    end
  end

  assign cr_rd_en   = rn_act_q;
  assign cr_rd_addr = (cs_rh_q ? CB_HALF1 : {CB_AW{1'b0}}) + {1'b0, rn_row_q[rn_k_q]};
  assign cr_rel     = cs_rel_q;

  // ---------------------------------------------------------------------------------------
  // Datapath: D sample select, H horizontal weights, V1 vertical products, V2 rounding
  // ---------------------------------------------------------------------------------------
  // Sideband: row k, quadrant, mode, last job, xF, yF
  reg           d_v_q;
  reg     [3:0] d_cc_q   [0:4];  // column selects of the row read (setup moves on)
  integer       dj;
  reg     [2:0] d_k_q;
  reg     [1:0] d_quad_q;
  reg     [1:0] d_mode_q;
  reg           d_last_q;
  reg     [2:0] d_xf_q;
  reg     [2:0] d_yf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_v_q <= 1'b0;
    end else begin
      d_v_q <= rn_act_q;
    end
  end

  always @(posedge clk) begin
    if (rn_act_q) begin
      for (dj = 0; dj < 5; dj = dj + 1) d_cc_q[dj] <= rn_cc_q[dj];
      d_k_q    <= rn_k_q;
      d_quad_q <= rn_quad_q;
      d_mode_q <= rn_mode_q;
      d_last_q <= rn_last_q;
      d_xf_q   <= rn_xf_q;
      d_yf_q   <= rn_yf_q;
    end
  end

  // Samples: column c of the 16-sample row at side c / 8, byte 2 (c mod 8) (+1 for Cr)
  reg     [5*8-1:0] d_cb;
  reg     [5*8-1:0] d_cr;
  integer           di;
  always @* begin
    for (di = 0; di < 5; di = di + 1) begin
      d_cb[8*di +: 8] = cr_rd_data[{d_cc_q[di], 1'b0, 3'b000} +: 8];
      d_cr[8*di +: 8] = cr_rd_data[{d_cc_q[di], 1'b1, 3'b000} +: 8];
    end
  end

  reg                h_v_q;
  reg     [     2:0] h_k_q;
  reg     [     1:0] h_quad_q;
  reg     [     1:0] h_mode_q;
  reg                h_last_q;
  reg     [     2:0] h_yf_q;
  reg     [8*11-1:0] h_sum_q;  // Cb lanes 0..3, Cr lanes 4..7: (8 - xF) A + xF B
  wire    [     3:0] d_wa = 4'd8 - {1'b0, d_xf_q};
  wire    [     3:0] d_wb = {1'b0, d_xf_q};
  integer            hi;

  // (8 - xF) A + xF B <= 8 x 255: 11 bits
  reg     [    11:0] h_pa;
  reg     [    11:0] h_pb;
  reg     [8*11-1:0] h_sum_d;
  always @* begin
    for (hi = 0; hi < 8; hi = hi + 1) begin
      if (hi < 4) begin
        h_pa = {4'd0, d_cb[8*hi +: 8]} * {8'd0, d_wa};
        h_pb = {4'd0, d_cb[8*hi+8 +: 8]} * {8'd0, d_wb};
      end else begin
        h_pa = {4'd0, d_cr[8*(hi-4) +: 8]} * {8'd0, d_wa};
        h_pb = {4'd0, d_cr[8*(hi-4)+8 +: 8]} * {8'd0, d_wb};
      end
      h_sum_d[11*hi +: 11] = h_pa[10:0] + h_pb[10:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_v_q <= 1'b0;
    end else begin
      h_v_q <= d_v_q;
    end
  end

  always @(posedge clk) begin
    if (d_v_q) begin
      h_sum_q  <= h_sum_d;
      h_k_q    <= d_k_q;
      h_quad_q <= d_quad_q;
      h_mode_q <= d_mode_q;
      h_last_q <= d_last_q;
      h_yf_q   <= d_yf_q;
    end
  end

  // Vertical: row r = k - 1 from rows k - 1 (held) and k
  reg     [8*11-1:0] v_prev_q;
  reg                v1_v_q;
  reg     [8*14-1:0] v1_pa_q;  // (8 - yF) x row r
  reg     [8*14-1:0] v1_pb_q;  // yF x row r + 1
  reg     [     1:0] v1_r_q;
  reg     [     1:0] v1_quad_q;
  reg     [     1:0] v1_mode_q;
  reg                v1_last_q;
  wire    [     3:0] h_wa = 4'd8 - {1'b0, h_yf_q};
  wire    [     3:0] h_wb = {1'b0, h_yf_q};
  wire               h_row_go = h_v_q && (h_k_q != 3'd0);
  integer            vi;

  // (8 - yF) x row r and yF x row r + 1, each <= 8 x 2040: 14 bits
  wire    [     2:0] h_km1 = h_k_q - 3'd1;
  reg     [    14:0] v_pa;
  reg     [    14:0] v_pb;
  reg     [8*14-1:0] v1_pa_d;
  reg     [8*14-1:0] v1_pb_d;
  always @* begin
    for (vi = 0; vi < 8; vi = vi + 1) begin
      v_pa                 = {4'd0, v_prev_q[11*vi +: 11]} * {11'd0, h_wa};
      v_pb                 = {4'd0, h_sum_q[11*vi +: 11]} * {11'd0, h_wb};
      v1_pa_d[14*vi +: 14] = v_pa[13:0];
      v1_pb_d[14*vi +: 14] = v_pb[13:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_v_q <= 1'b0;
    end else begin
      v1_v_q <= h_row_go;
    end
  end

  always @(posedge clk) begin
    if (h_v_q) v_prev_q <= h_sum_q;
    if (h_row_go) begin
      v1_pa_q   <= v1_pa_d;
      v1_pb_q   <= v1_pb_d;
      v1_r_q    <= h_km1[1:0];
      v1_quad_q <= h_quad_q;
      v1_mode_q <= h_mode_q;
      v1_last_q <= h_last_q;
    end
  end

  reg             v2_v_q;
  reg  [ 8*8-1:0] v2_px_q;  // Cb 0..3, Cr 0..3 of row r
  reg  [     1:0] v2_r_q;
  reg  [     1:0] v2_quad_q;
  reg  [     1:0] v2_mode_q;
  reg             v2_last_q;
  wire [8*14-1:0] v1_sum;
  genvar gv;
  generate
    for (gv = 0; gv < 8; gv = gv + 1) begin : g_vsum
      assign v1_sum[14*gv +: 14] = v1_pa_q[14*gv +: 14] + v1_pb_q[14*gv +: 14] + 14'd32;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_v_q <= 1'b0;
    end else begin
      v2_v_q <= v1_v_q;
    end
  end

  integer wi;
  always @(posedge clk) begin
    if (v1_v_q) begin
      for (wi = 0; wi < 8; wi = wi + 1) begin
        v2_px_q[8*wi +: 8] <= v1_sum[14*wi+6 +: 8];
      end
      v2_r_q    <= v1_r_q;
      v2_quad_q <= v1_quad_q;
      v2_mode_q <= v1_mode_q;
      v2_last_q <= v1_last_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bi average and assembly: Cb and Cr 8x8, sample (x, y) at byte 8 y + x
  // ---------------------------------------------------------------------------------------
  reg     [ 8*8-1:0] o_bi_hold[0:3];  // list-0 row r of a Bi quadrant
  reg     [64*8-1:0] o_cb_q;
  reg     [64*8-1:0] o_cr_q;
  reg     [ 8*8-1:0] o_res;
  reg     [     8:0] o_sum;
  reg                o_done_q;
  integer            oi;

  always @* begin
    for (oi = 0; oi < 8; oi = oi + 1) begin
      o_sum = {1'b0, o_bi_hold[v2_r_q][8*oi +: 8]} + {1'b0, v2_px_q[8*oi +: 8]} + 9'd1;
      if (v2_mode_q == MODE_BI1) begin
        o_res[8*oi +: 8] = o_sum[8:1];
      end else begin
        o_res[8*oi +: 8] = v2_px_q[8*oi +: 8];
      end
    end
  end

  wire       o_final = v2_v_q && ((v2_mode_q == MODE_SINGLE) || (v2_mode_q == MODE_BI1));
  wire [5:0] o_byte = {v2_quad_q[1], v2_r_q, v2_quad_q[0], 2'b00};  // 8 (4 qy + r) + 4 qx

  always @(posedge clk) begin
    if (v2_v_q && (v2_mode_q == MODE_BI0)) o_bi_hold[v2_r_q] <= v2_px_q;
    if (o_final) begin
      o_cb_q[8*o_byte +: 32] <= o_res[31:0];
      o_cr_q[8*o_byte +: 32] <= o_res[63:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_done_q <= 1'b0;
    end else begin
      o_done_q <= o_final && v2_last_q && (v2_r_q == 2'd3);
    end
  end
  assign cs_asm_done = o_done_q;

  // Words 16 + k (Cb rows 2k, 2k + 1) and 20 + k (Cr)
  assign cr_wr_req   = (cs_st_q == CS_WR) && cr_wr_ok;
  assign cr_wr_half  = cs_wh_q;
  assign cr_wr_addr  = {2'b10, cs_w_q};
  reg [127:0] cs_wdata;
  always @* begin
    case (cs_w_q)
      3'd0:    cs_wdata = o_cb_q[0*128 +: 128];
      3'd1:    cs_wdata = o_cb_q[1*128 +: 128];
      3'd2:    cs_wdata = o_cb_q[2*128 +: 128];
      3'd3:    cs_wdata = o_cb_q[3*128 +: 128];
      3'd4:    cs_wdata = o_cr_q[0*128 +: 128];
      3'd5:    cs_wdata = o_cr_q[1*128 +: 128];
      3'd6:    cs_wdata = o_cr_q[2*128 +: 128];
      default: cs_wdata = o_cr_q[3*128 +: 128];
    endcase
  end
  assign cr_wr_data = cs_wdata;
  assign cr_done    = cs_done_q;

  // High bits of bounded intermediates (the differences are 0..15 and 0..8, the products fit
  // their stated widths) and the rounding bit the average drops
  wire cr_unused = ^{s3_dx[CO_W-1:4], s3_dy[CO_W-1:6], h_pa[11], h_pb[11], h_km1[2], v_pa[14],
                     v_pb[14], o_sum[0]};
  assign cr_mb_ready = cs_done_q;

endmodule
