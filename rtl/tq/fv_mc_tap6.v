// fv_mc_tap6: one 6-tap interpolation filter (1, -5, 20, 20, -5, 1) of the luma motion
//   compensation, unrounded (the intermediate b1, h1 or j1 of the standard's clause 8.4.2.2.1).
// Function: out_sum = e - 5 f + 20 g + 20 h - 5 i + j over six signed IN_W-bit taps, exact in
//   OUT_W = IN_W + 6 bits (the gain sum is 52 < 64).
// Latency: 3 cycles (pair sums; 20 a and c - 5 b; final add), one result per cycle.
// Handshakes: in_valid qualifies in_taps; out_valid follows it by 3 cycles. No back-pressure.
// Reset: rst_n clears the valid bits; the datapath registers load only with a valid input.
module fv_mc_tap6 #(
  parameter integer IN_W = 9  // signed tap width
) (
  // Clock and reset
  input  wire              clk,        // clock
  input  wire              rst_n,      // reset, active low, async
  // Taps
  input  wire              in_valid,   // taps valid
  input  wire [6*IN_W-1:0] in_taps,    // tap t (e..j) at [t*IN_W +: IN_W], signed
  // Result
  output wire              out_valid,  // result valid
  output wire [IN_W+6-1:0] out_sum     // signed unrounded filter output
);

  localparam integer OUT_W = IN_W + 6;

  generate
    if (IN_W < 2) begin : g_bad_w
      $error("fv_mc_tap6: IN_W must be at least 2");
    end
  endgenerate

  // Sign-extended taps
  wire signed [OUT_W-1:0] tap_e = $signed({{6{in_taps[1*IN_W-1]}}, in_taps[0*IN_W +: IN_W]});
  wire signed [OUT_W-1:0] tap_f = $signed({{6{in_taps[2*IN_W-1]}}, in_taps[1*IN_W +: IN_W]});
  wire signed [OUT_W-1:0] tap_g = $signed({{6{in_taps[3*IN_W-1]}}, in_taps[2*IN_W +: IN_W]});
  wire signed [OUT_W-1:0] tap_h = $signed({{6{in_taps[4*IN_W-1]}}, in_taps[3*IN_W +: IN_W]});
  wire signed [OUT_W-1:0] tap_i = $signed({{6{in_taps[5*IN_W-1]}}, in_taps[4*IN_W +: IN_W]});
  wire signed [OUT_W-1:0] tap_j = $signed({{6{in_taps[6*IN_W-1]}}, in_taps[5*IN_W +: IN_W]});

  reg                     tap_v_s1;
  reg                     tap_v_s2;
  reg                     tap_v_s3;
  reg signed  [OUT_W-1:0] tap_a_s1;  // g + h
  reg signed  [OUT_W-1:0] tap_b_s1;  // f + i
  reg signed  [OUT_W-1:0] tap_c_s1;  // e + j
  reg signed  [OUT_W-1:0] tap_p_s2;  // 20 (g + h)
  reg signed  [OUT_W-1:0] tap_q_s2;  // (e + j) - 5 (f + i)
  reg signed  [OUT_W-1:0] tap_sum_s3;

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_v_s1 <= 1'b0;
      tap_v_s2 <= 1'b0;
      tap_v_s3 <= 1'b0;
    end else begin
      tap_v_s1 <= in_valid;
      tap_v_s2 <= tap_v_s1;
      tap_v_s3 <= tap_v_s2;
    end
  end

  // Datapath: stage 1 pair sums, stage 2 constant products, stage 3 final sum
  always @(posedge clk) begin
    if (in_valid) begin
      tap_a_s1 <= tap_g + tap_h;
      tap_b_s1 <= tap_f + tap_i;
      tap_c_s1 <= tap_e + tap_j;
    end
    if (tap_v_s1) begin
      tap_p_s2 <= (tap_a_s1 <<< 4) + (tap_a_s1 <<< 2);
      tap_q_s2 <= tap_c_s1 - (tap_b_s1 <<< 2) - tap_b_s1;
    end
    if (tap_v_s2) begin
      tap_sum_s3 <= tap_p_s2 + tap_q_s2;
    end
  end

  assign out_valid = tap_v_s3;
  assign out_sum   = $unsigned(tap_sum_s3);

endmodule
