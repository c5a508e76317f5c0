// fv_tq_blk4: block pipeline for one 4x4 block with 16 coded positions (Intra4x4 and inter
//   luma): residual -> levels and reconstructed samples, one block per cycle.
// Function: W = forward transform of the residual; levels by fv_tq_quant (intra or inter
//   rounding, QP); d by fv_tq_dequant (4x4 mode); r by fv_tq_inv4; reconstruction
//   Clip1(pred + r) (doc/algorithms-coding.rst, Transform and quantization). The prediction
//   travels with the block in a delay line, so the caller presents it with the residual.
// Latency: levels 5 cycles after the input (fwd4 2 + quant 3); reconstruction 12 cycles after
//   the input (+ dequant 2 + inv4 4 + reconstruction 1). This is the block latency of the
//   serial Intra4x4 loop of mode decision. Fully pipelined: a block may enter every cycle.
// Handshakes: tq_in_valid qualifies the input; tq_lvl_valid and tq_rec_valid the outputs;
//   tq_in_sb travels to both outputs. No back-pressure.
// Reset: rst_n clears the valid pipelines; data registers load with valid only.
module fv_tq_blk4 #(
  parameter integer SB_W = 1  // sideband width
) (
  // Clock and reset
  input  wire             clk,           // clock
  input  wire             rst_n,         // reset, active low, asynchronous
  // Input block
  input  wire             tq_in_valid,   // block present
  input  wire [ 16*9-1:0] tq_in_res,     // residual source - prediction, 9 bits signed
  input  wire [ 16*8-1:0] tq_in_pred,    // prediction samples
  input  wire [      5:0] tq_in_qp,      // QP of the block (QP_row for luma)
  input  wire             tq_in_intra,   // 1: intra rounding
  input  wire [ SB_W-1:0] tq_in_sb,      // sideband
  // Levels, position order (element 4i+j), 16 bits signed each
  output wire             tq_lvl_valid,  // levels present (5 cycles after the input)
  output wire [16*16-1:0] tq_lvl_data,   // levels
  output wire [ SB_W-1:0] tq_lvl_sb,     // sideband
  // Reconstructed samples, row-major
  output wire             tq_rec_valid,  // reconstruction present (12 cycles after)
  output wire [ 16*8-1:0] tq_rec_data,   // Clip1(pred + r)
  output wire [ SB_W-1:0] tq_rec_sb      // sideband
);

  localparam integer CW = 15;  // coefficient width after fwd4
  localparam integer LW = 16;  // level width
  localparam integer DW = 18;  // scaled coefficient width
  localparam integer RW = DW - 2;  // residual width after inv4
  localparam integer QS_W = 4 + 3 + 1;  // q6, r6, intra
  localparam integer PRED_LAT = 11;  // input to the reconstruction stage input

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_tq_blk4: SB_W must be at least 1");
    end
  endgenerate

  wire [          3:0] tq_q6_s0;
  wire [          2:0] tq_r6_s0;
  wire [          5:0] tq_qpc_unused;
  wire [          3:0] tq_q6c_unused;
  wire [          2:0] tq_r6c_unused;
  wire                 tq_fwd_valid;
  wire [    16*CW-1:0] tq_fwd_coef;
  wire [SB_W+QS_W-1:0] tq_fwd_sb;
  wire [    16*16-1:0] tq_fwd_coef16;
  wire [ SB_W+4+3-1:0] tq_q_sb;
  wire                 tq_dq_valid;
  wire [    16*DW-1:0] tq_dq_coef;
  wire [     SB_W-1:0] tq_dq_sb;
  wire [    16*18-1:0] tq_lvl18;
  wire                 tq_inv_valid;
  wire [    16*RW-1:0] tq_inv_res;
  wire [     SB_W-1:0] tq_inv_sb;
  reg  [     16*8-1:0] tq_pred_dl      [0:PRED_LAT-1];  // prediction delay line
  reg                  tq_rec_valid_s1;
  reg  [     16*8-1:0] tq_rec_s1;
  reg  [     SB_W-1:0] tq_rec_sb_s1;

  fv_tq_qp_tab u_qp_tab (
    .tq_qp  (tq_in_qp),
    .tq_cqpo(5'd0),
    .tq_q6_y(tq_q6_s0),
    .tq_r6_y(tq_r6_s0),
    .tq_qpc (tq_qpc_unused),
    .tq_q6_c(tq_q6c_unused),
    .tq_r6_c(tq_r6c_unused)
  );

  fv_tq_fwd4 #(
    .IW  (9),
    .SB_W(SB_W + QS_W)
  ) u_fwd4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_in_valid),
    .tq_in_res   (tq_in_res),
    .tq_in_sb    ({tq_in_sb, tq_q6_s0, tq_r6_s0, tq_in_intra}),
    .tq_out_valid(tq_fwd_valid),
    .tq_out_coef (tq_fwd_coef),
    .tq_out_sb   (tq_fwd_sb)
  );

  genvar gl;
  generate
    for (gl = 0; gl < 16; gl = gl + 1) begin : g_ext
      assign tq_fwd_coef16[gl*16 +: 16] = {tq_fwd_coef[gl*CW+CW-1], tq_fwd_coef[gl*CW +: CW]};
      assign tq_lvl18[gl*18 +: 18]      = {{2{tq_lvl_data[gl*16+15]}}, tq_lvl_data[gl*16 +: 16]};
    end
  endgenerate

  fv_tq_quant #(
    .IW  (16),
    .LW  (LW),
    .SB_W(SB_W + 7)
  ) u_quant (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_fwd_valid),
    .tq_in_coef  (tq_fwd_coef16),
    .tq_in_q6    (tq_fwd_sb[7:4]),
    .tq_in_r6    (tq_fwd_sb[3:1]),
    .tq_in_intra (tq_fwd_sb[0]),
    .tq_in_dc    (1'b0),
    .tq_in_ac    (1'b0),
    .tq_in_zero  (1'b0),
    .tq_in_sb    (tq_fwd_sb[SB_W+QS_W-1:1]),
    .tq_out_valid(tq_lvl_valid),
    .tq_out_level(tq_lvl_data),
    .tq_out_sb   (tq_q_sb)
  );

  assign tq_lvl_sb = tq_q_sb[SB_W+6:7];

  fv_tq_dequant #(
    .IW  (18),
    .OW  (DW),
    .SB_W(SB_W)
  ) u_dequant (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_lvl_valid),
    .tq_in_coef  (tq_lvl18),
    .tq_in_q6    (tq_q_sb[6:3]),
    .tq_in_r6    (tq_q_sb[2:0]),
    .tq_in_mode  (2'd0),
    .tq_in_sb    (tq_q_sb[SB_W+6:7]),
    .tq_out_valid(tq_dq_valid),
    .tq_out_coef (tq_dq_coef),
    .tq_out_sb   (tq_dq_sb)
  );

  fv_tq_inv4 #(
    .IW  (DW),
    .SB_W(SB_W)
  ) u_inv4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_dq_valid),
    .tq_in_coef  (tq_dq_coef),
    .tq_in_sb    (tq_dq_sb),
    .tq_out_valid(tq_inv_valid),
    .tq_out_res  (tq_inv_res),
    .tq_out_sb   (tq_inv_sb)
  );

  // Chroma outputs of the QP table are not used by a luma block pipeline
  wire    tq_qpc_all_unused = &{1'b0, tq_qpc_unused, tq_q6c_unused, tq_r6c_unused};

  // Prediction delay line: shifts every cycle, so the prediction of a block reaches the
  // reconstruction stage in the same cycle as its residual (PRED_LAT cycles after input)
  integer kd;
  always @(posedge clk) begin
    tq_pred_dl[0] <= tq_in_pred;
    for (kd = 1; kd < PRED_LAT; kd = kd + 1) begin
      tq_pred_dl[kd] <= tq_pred_dl[kd-1];
    end
  end

  // Reconstruction: Clip1(pred + r)
  reg     [16*8-1:0] tq_rec_nxt;
  integer            kr;
  always @* begin
    for (kr = 0; kr < 16; kr = kr + 1) begin : g_rec
      reg signed [RW:0] sum;
      sum = $signed({{(RW - 8) {1'b0}}, 1'b0, tq_pred_dl[PRED_LAT-1][kr*8 +: 8]}) +
        $signed({tq_inv_res[kr*RW+RW-1], tq_inv_res[kr*RW +: RW]});
      tq_rec_nxt[kr*8 +: 8] = (sum < 0) ? 8'd0 : (sum > 255) ? 8'd255 : sum[7:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_rec_valid_s1 <= 1'b0;
    end else begin
      tq_rec_valid_s1 <= tq_inv_valid;
    end
  end

  always @(posedge clk) begin
    if (tq_inv_valid) begin
      tq_rec_s1    <= tq_rec_nxt;
      tq_rec_sb_s1 <= tq_inv_sb;
    end
  end

  assign tq_rec_valid = tq_rec_valid_s1;
  assign tq_rec_data  = tq_rec_s1;
  assign tq_rec_sb    = tq_rec_sb_s1;

endmodule
