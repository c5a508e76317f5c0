// fv_md_plane: the block constants of plane prediction (clause 8.3.3.4 for Intra16x16, clause
//   8.3.4.4 for chroma with ChromaArrayType 1) from the N top and N left neighbor samples and
//   the top-left sample p[-1,-1]:
//     H = sum over i < N/2 of (i + 1) (p[N/2 + i, -1] - p[N/2 - 2 - i, -1])   (V likewise)
//     b = (K H + 32) >> 6, c = (K V + 32) >> 6, A16 = 16 (p[-1, N-1] + p[N-1, -1]) + 16
//   with K = 5 for N = 16 and K = 34 for N = 8; pred[x, y] = Clip1((A16 + b (x - X0) + c (y - X0))
//   >> 5), X0 = N/2 - 1, is formed by the caller.
// Function: stage 1 the weighted differences (constant multiplies by 1..8) and A16; stage 2
//   partial sums of two (N = 8) or four (N = 16) terms; stage 3 H and V; stage 4 b and c (one
//   three-input add and the shift).
// Latency: 4 cycles from md_pl_in_valid to md_pl_out_valid; fully pipelined.
// Handshakes: valid qualifies input and output. Reset: rst_n clears the valids; data registers
//   load with valid only.
module fv_md_plane #(
  parameter integer N = 16  // block side: 16 (Intra16x16) or 8 (chroma)
) (
  // Clock and reset
  input  wire                 clk,              // clock
  input  wire                 rst_n,            // reset, active low, asynchronous
  // Neighbor samples
  input  wire                 md_pl_in_valid,   // samples present
  input  wire       [N*8-1:0] md_pl_in_top,     // p[x,-1] at [8x +: 8]
  input  wire       [N*8-1:0] md_pl_in_left,    // p[-1,y] at [8y +: 8]
  input  wire       [    7:0] md_pl_in_corner,  // p[-1,-1]
  // Constants
  output reg                  md_pl_out_valid,  // constants present, 4 cycles later
  output reg signed [   12:0] md_pl_out_b,      // b
  output reg signed [   12:0] md_pl_out_c,      // c
  output reg        [   14:0] md_pl_out_a16     // A16 = 16 (p[-1,N-1] + p[N-1,-1]) + 16
);

  localparam integer NH = N / 2;  // terms per sum
  localparam integer TW = 13;  // weighted difference, |(i + 1) d| <= 2,040
  localparam integer SW = 16;  // sums, |H| <= 9,180
  localparam integer KW = 20;  // K H + 32, |34 H| <= 86,700

  generate
    if ((N != 16) && (N != 8)) begin : g_bad_n
      $error("fv_md_plane: N must be 16 or 8");
    end
  endgenerate

  reg                 md_pl_v_s1;
  reg                 md_pl_v_s2;
  reg                 md_pl_v_s3;
  reg signed [TW-1:0] md_pl_th_s1    [0:NH-1];
  reg signed [TW-1:0] md_pl_tv_s1    [0:NH-1];
  reg        [  14:0] md_pl_a16_s1;
  reg        [  14:0] md_pl_a16_s2;
  reg        [  14:0] md_pl_a16_s3;
  reg signed [SW-1:0] md_pl_ph_s2    [   0:1];
  reg signed [SW-1:0] md_pl_pv_s2    [   0:1];
  reg signed [SW-1:0] md_pl_h_s3;
  reg signed [SW-1:0] md_pl_v_sum_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_pl_v_s1      <= 1'b0;
      md_pl_v_s2      <= 1'b0;
      md_pl_v_s3      <= 1'b0;
      md_pl_out_valid <= 1'b0;
    end else begin
      md_pl_v_s1      <= md_pl_in_valid;
      md_pl_v_s2      <= md_pl_v_s1;
      md_pl_v_s3      <= md_pl_v_s2;
      md_pl_out_valid <= md_pl_v_s3;
    end
  end

  // Stage 1: weighted differences; sample index -1 is the top-left sample
  genvar gi;
  generate
    for (gi = 0; gi < NH; gi = gi + 1) begin : g_term
      localparam signed [TW-1:0] WGT = gi + 1;
      wire [7:0] t_hi = md_pl_in_top[(NH+gi)*8 +: 8];
      wire       [7:0] t_lo = (NH - 2 - gi < 0) ? md_pl_in_corner :
        md_pl_in_top[((NH - 2 - gi < 0) ? 0 : (NH - 2 - gi))*8 +: 8];
      wire [7:0] l_hi = md_pl_in_left[(NH+gi)*8 +: 8];
      wire       [7:0] l_lo = (NH - 2 - gi < 0) ? md_pl_in_corner :
        md_pl_in_left[((NH - 2 - gi < 0) ? 0 : (NH - 2 - gi))*8 +: 8];
      wire signed [TW-1:0] d_t = $signed({5'd0, t_hi}) - $signed({5'd0, t_lo});
      wire signed [TW-1:0] d_l = $signed({5'd0, l_hi}) - $signed({5'd0, l_lo});
      always @(posedge clk) begin
        if (md_pl_in_valid) begin
          md_pl_th_s1[gi] <= d_t * WGT;
          md_pl_tv_s1[gi] <= d_l * WGT;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (md_pl_in_valid) begin
      md_pl_a16_s1 <= {3'd0, md_pl_in_left[(N-1)*8 +: 8], 4'd0} +
        {3'd0, md_pl_in_top[(N-1)*8 +: 8], 4'd0} + 15'd16;
    end
  end

  // p[N/2 - 1, -1] and p[-1, N/2 - 1] do not enter plane prediction
  wire md_pl_mid_unused = &{1'b0, md_pl_in_top[(NH-1)*8 +: 8], md_pl_in_left[(NH-1)*8 +: 8]};

  // Stage 2: two partial sums of NH / 2 terms each
  reg signed [SW-1:0] md_pl_ph_nxt[0:1];
  reg signed [SW-1:0] md_pl_pv_nxt[0:1];
  integer kp;
  integer kt;
  always @* begin
    for (kp = 0; kp < 2; kp = kp + 1) begin
      md_pl_ph_nxt[kp] = {SW{1'b0}};
      md_pl_pv_nxt[kp] = {SW{1'b0}};
      for (kt = 0; kt < NH / 2; kt = kt + 1) begin
        md_pl_ph_nxt[kp] = md_pl_ph_nxt[kp] +
          $signed({{(SW - TW) {md_pl_th_s1[kp*(NH/2)+kt][TW-1]}}, md_pl_th_s1[kp*(NH/2)+kt]});
        md_pl_pv_nxt[kp] = md_pl_pv_nxt[kp] +
          $signed({{(SW - TW) {md_pl_tv_s1[kp*(NH/2)+kt][TW-1]}}, md_pl_tv_s1[kp*(NH/2)+kt]});
      end
    end
  end

  always @(posedge clk) begin
    if (md_pl_v_s1) begin
      md_pl_ph_s2[0] <= md_pl_ph_nxt[0];
      md_pl_ph_s2[1] <= md_pl_ph_nxt[1];
      md_pl_pv_s2[0] <= md_pl_pv_nxt[0];
      md_pl_pv_s2[1] <= md_pl_pv_nxt[1];
      md_pl_a16_s2   <= md_pl_a16_s1;
    end
    // Stage 3: H and V
    if (md_pl_v_s2) begin
      md_pl_h_s3     <= md_pl_ph_s2[0] + md_pl_ph_s2[1];
      md_pl_v_sum_s3 <= md_pl_pv_s2[0] + md_pl_pv_s2[1];
      md_pl_a16_s3   <= md_pl_a16_s2;
    end
  end

  // Stage 4: b = (K H + 32) >> 6, K = 5 (4 + 1) or 34 (32 + 2), arithmetic shift
  wire signed [KW-1:0] md_pl_hx = $signed({{(KW - SW) {md_pl_h_s3[SW-1]}}, md_pl_h_s3});
  wire signed [KW-1:0] md_pl_vx = $signed({{(KW - SW) {md_pl_v_sum_s3[SW-1]}}, md_pl_v_sum_s3});
  wire signed [KW-1:0] md_pl_kh = (N == 16) ? ((md_pl_hx <<< 2) + md_pl_hx + 20'sd32) :
    ((md_pl_hx <<< 5) + (md_pl_hx <<< 1) + 20'sd32);
  wire signed [KW-1:0] md_pl_kv = (N == 16) ? ((md_pl_vx <<< 2) + md_pl_vx + 20'sd32) :
    ((md_pl_vx <<< 5) + (md_pl_vx <<< 1) + 20'sd32);
  wire signed [KW-1:0] md_pl_b_w = md_pl_kh >>> 6;
  wire signed [KW-1:0] md_pl_c_w = md_pl_kv >>> 6;
  // |b|, |c| <= 1,355: the bits above the 13-bit result are sign copies
  wire md_pl_bc_unused = &{1'b0, md_pl_b_w[KW-1:13], md_pl_c_w[KW-1:13]};

  always @(posedge clk) begin
    if (md_pl_v_s3) begin
      md_pl_out_b   <= $signed(md_pl_b_w[12:0]);
      md_pl_out_c   <= $signed(md_pl_c_w[12:0]);
      md_pl_out_a16 <= md_pl_a16_s3;
    end
  end

endmodule
