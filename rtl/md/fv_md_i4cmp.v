// fv_md_i4cmp: Intra4x4 mode choice of one block (doc/algorithms-coding.rst, Intra4x4 decision):
//   J4(m) = SATD4(m) + LR(QP, m == predIntra4x4PredMode ? 1 : 4) over the allowed modes; the
//   lowest J4 wins, the lower mode on equal J4.
// Function: stage 1 forms the nine costs (saturating at the cost width) and the 36 pairwise
//   comparisons J4(i) <= J4(j), i < j; stage 2 forms the one-hot winner (allowed, strictly
//   lower than every allowed lower mode, not higher than every allowed higher mode), selects the
//   winner's prediction and forms the residual source - prediction (9 bits) for fv_tq_blk4.
// Latency: 2 cycles from md_ic_in_valid to md_ic_out_valid; a block may enter every cycle.
//   md_ic_pred and md_ic_src belong to the block of stage 1 and are sampled one cycle after
//   md_ic_in_valid (the caller holds them).
// Handshakes: valid qualifies input and output; the sideband travels with the block.
// Reset: rst_n clears the valids; data registers load with valid only.
module fv_md_i4cmp #(
  parameter integer COST_W = 20,  // cost width (FV_COST_W)
  parameter integer SB_W   = 1    // sideband width
) (
  // Clock and reset
  input  wire              clk,              // clock
  input  wire              rst_n,            // reset, active low, asynchronous
  // Stage 1 input: costs
  input  wire              md_ic_in_valid,   // block present
  input  wire [  9*15-1:0] md_ic_in_satd,    // SATD4 of mode m at [15m +: 15]
  input  wire [       8:0] md_ic_in_mask,    // bit m: mode m allowed (bit 2 always set)
  input  wire [       3:0] md_ic_in_pmode,   // predIntra4x4PredMode
  input  wire [COST_W-1:0] md_ic_in_lr1,     // LR(QP, 1)
  input  wire [COST_W-1:0] md_ic_in_lr4,     // LR(QP, 4)
  input  wire [  SB_W-1:0] md_ic_in_sb,      // sideband
  // Stage 2 input: the same block's predictions and source, one cycle after md_ic_in_valid
  input  wire [9*16*8-1:0] md_ic_pred,       // prediction of mode m at [128m +: 128]
  input  wire [  16*8-1:0] md_ic_src,        // source samples
  // Output
  output reg               md_ic_out_valid,  // choice present, 2 cycles after the input
  output reg  [       3:0] md_ic_out_mode,   // chosen mode
  output reg  [COST_W-1:0] md_ic_out_cost,   // J4 of the chosen mode
  output reg  [  16*8-1:0] md_ic_out_pred,   // chosen prediction
  output reg  [  16*9-1:0] md_ic_out_res,    // residual source - prediction, 9 bits signed
  output reg  [  SB_W-1:0] md_ic_out_sb      // sideband
);

  localparam integer NM = 9;  // modes

  generate
    if ((COST_W < 16) || (SB_W < 1)) begin : g_bad_param
      $error("fv_md_i4cmp: COST_W must be at least 16 and SB_W at least 1");
    end
  endgenerate

  // Stage 1 registers
  reg                     md_ic_v_s1;
  reg     [NM*COST_W-1:0] md_ic_j_s1;
  reg     [       NM-1:0] md_ic_mask_s1;
  reg     [    NM*NM-1:0] md_ic_le_s1;  // bit NM i + j: J4(i) <= J4(j)
  reg     [     SB_W-1:0] md_ic_sb_s1;

  // Stage 1: costs with saturation
  reg     [NM*COST_W-1:0] md_ic_j_nxt;
  integer                 km;
  always @* begin
    for (km = 0; km < NM; km = km + 1) begin : g_cost
      reg [COST_W:0] sum;
      sum = {{(COST_W + 1 - 15) {1'b0}}, md_ic_in_satd[km*15 +: 15]} +
        {1'b0, (md_ic_in_pmode == km[3:0]) ? md_ic_in_lr1 : md_ic_in_lr4};
      md_ic_j_nxt[km*COST_W +: COST_W] = sum[COST_W] ? {COST_W{1'b1}} : sum[COST_W-1:0];
    end
  end

  // Stage 1: pairwise comparisons (the diagonal and the lower half are not used)
  reg     [NM*NM-1:0] md_ic_le_nxt;
  integer             ki;
  integer             kj;
  always @* begin
    md_ic_le_nxt = {NM * NM{1'b0}};
    for (ki = 0; ki < NM; ki = ki + 1) begin
      for (kj = ki + 1; kj < NM; kj = kj + 1) begin
        md_ic_le_nxt[NM*ki+kj] =
          (md_ic_j_nxt[ki*COST_W +: COST_W] <= md_ic_j_nxt[kj*COST_W +: COST_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ic_v_s1      <= 1'b0;
      md_ic_out_valid <= 1'b0;
    end else begin
      md_ic_v_s1      <= md_ic_in_valid;
      md_ic_out_valid <= md_ic_v_s1;
    end
  end

  always @(posedge clk) begin
    if (md_ic_in_valid) begin
      md_ic_j_s1    <= md_ic_j_nxt;
      md_ic_mask_s1 <= md_ic_in_mask;
      md_ic_le_s1   <= md_ic_le_nxt;
      md_ic_sb_s1   <= md_ic_in_sb;
    end
  end

  // Stage 2: one-hot winner. Mode i wins when allowed, when every allowed lower mode j has
  // J4(j) > J4(i) (not J4(j) <= J4(i)) and every allowed higher mode j has J4(i) <= J4(j).
  reg     [NM-1:0] md_ic_win_s1;
  integer          kw;
  integer          kv;
  always @* begin
    for (kw = 0; kw < NM; kw = kw + 1) begin
      md_ic_win_s1[kw] = md_ic_mask_s1[kw];
      for (kv = 0; kv < NM; kv = kv + 1) begin
        if ((kv < kw) && md_ic_mask_s1[kv] && md_ic_le_s1[NM*kv+kw]) begin
          md_ic_win_s1[kw] = 1'b0;
        end
        if ((kv > kw) && md_ic_mask_s1[kv] && !md_ic_le_s1[NM*kw+kv]) begin
          md_ic_win_s1[kw] = 1'b0;
        end
      end
    end
  end

  // Stage 2: one-hot multiplexers (AND-OR) of mode, cost and prediction; residual
  reg     [       3:0] md_ic_mode_sel;
  reg     [COST_W-1:0] md_ic_cost_sel;
  reg     [  16*8-1:0] md_ic_pred_sel;
  reg     [  16*9-1:0] md_ic_res_sel;
  integer              ks;
  always @* begin
    md_ic_mode_sel = 4'd0;
    md_ic_cost_sel = {COST_W{1'b0}};
    md_ic_pred_sel = {16 * 8{1'b0}};
    for (ks = 0; ks < NM; ks = ks + 1) begin
      md_ic_mode_sel = md_ic_mode_sel | (ks[3:0] & {4{md_ic_win_s1[ks]}});
      md_ic_cost_sel = md_ic_cost_sel |
        (md_ic_j_s1[ks*COST_W +: COST_W] & {COST_W{md_ic_win_s1[ks]}});
      md_ic_pred_sel = md_ic_pred_sel | (md_ic_pred[ks*128 +: 128] & {128{md_ic_win_s1[ks]}});
    end
    for (ks = 0; ks < 16; ks = ks + 1) begin
      md_ic_res_sel[ks*9 +: 9] = {1'b0, md_ic_src[ks*8 +: 8]} - {1'b0, md_ic_pred_sel[ks*8 +: 8]};
    end
  end

  always @(posedge clk) begin
    if (md_ic_v_s1) begin
      md_ic_out_mode <= md_ic_mode_sel;
      md_ic_out_cost <= md_ic_cost_sel;
      md_ic_out_pred <= md_ic_pred_sel;
      md_ic_out_res  <= md_ic_res_sel;
      md_ic_out_sb   <= md_ic_sb_s1;
    end
  end

endmodule
