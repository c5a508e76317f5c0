// fv_md_dec: final mode decision of one MB (doc/algorithms-coding.rst, Final mode decision):
//   the skip kinds first, then the candidates in the fixed order (I slice: I16, I4; P slice:
//   the delivered types by partition type 16x16, 16x8, 8x16, 8x8, then I16, I4; B slice:
//   B_Direct_16x16, the delivered types by partition type (B_8x8 last), I16, I4), a later
//   candidate replacing the best only when its cost is strictly lower.
// Function: stage 1 orders the candidates into six positions (direct, the two delivered types
//   sorted by partition type, I16, I4; absent ones masked) and registers the 15 pairwise
//   comparisons J(i) <= J(j), i < j; stage 2 forms the one-hot winner (present, strictly lower
//   than every present earlier candidate, not higher than every present later one) and its
//   code. With skip set the winner is the skip kind.
// Latency: 2 cycles from md_dc_in_valid to md_dc_out_valid; fully pipelined.
// Handshakes: valid pulses, no back-pressure. Reset: rst_n clears the valids; data registers
//   load with enables.
module fv_md_dec (
  // Clock and reset
  input  wire        clk,              // clock
  input  wire        rst_n,            // reset, active low, asynchronous
  // Candidates of the MB
  input  wire        md_dc_in_valid,   // candidates present
  input  wire [ 1:0] md_dc_in_ft,      // frame type FV_FTYPE_*
  input  wire        md_dc_in_skip,    // the skip test passed (P_Skip or B_Skip)
  input  wire        md_dc_in_dir_v,   // B: direct motion usable (B_Direct_16x16 present)
  input  wire [19:0] md_dc_in_dir_j,   // J of B_Direct_16x16
  input  wire        md_dc_in_t0_v,    // delivered type 0 present
  input  wire [ 1:0] md_dc_in_t0_pt,   // its partition type FV_PT_*
  input  wire [19:0] md_dc_in_t0_j,    // its J
  input  wire        md_dc_in_t1_v,    // delivered type 1 present
  input  wire [ 1:0] md_dc_in_t1_pt,   // its partition type
  input  wire [19:0] md_dc_in_t1_j,    // its J
  input  wire [19:0] md_dc_in_i16_j,   // J_I16 (always present)
  input  wire        md_dc_in_i4_v,    // J_I4 present (the loop ran)
  input  wire [19:0] md_dc_in_i4_j,    // J_I4
  // Decision
  output reg         md_dc_out_valid,  // decision present, 2 cycles after the input
  output reg  [ 2:0] md_dc_out_win,    // MD_WIN_* code of the winner
  output reg  [19:0] md_dc_out_j       // its J (0 for a skip kind)
);

  `include "fv_defs.vh"

  // Winner codes
  localparam [2:0] MD_WIN_SKIP = 3'd0;  // P_Skip or B_Skip
  localparam [2:0] MD_WIN_DIR = 3'd1;  // B_Direct_16x16
  localparam [2:0] MD_WIN_T0 = 3'd2;  // delivered type 0
  localparam [2:0] MD_WIN_T1 = 3'd3;  // delivered type 1
  localparam [2:0] MD_WIN_I16 = 3'd4;  // Intra16x16
  localparam [2:0] MD_WIN_I4 = 3'd5;  // Intra4x4
  localparam integer NC = 5;  // ordered positions: direct, first type, second type, I16, I4

  // Stage 1: order, presence, pairwise comparisons
  wire md_dc_swap = md_dc_in_t0_v && md_dc_in_t1_v && (md_dc_in_t1_pt < md_dc_in_t0_pt);
  wire [NC-1:0] md_dc_pres = {
    md_dc_in_i4_v,
    1'b1,
    md_dc_swap ? md_dc_in_t0_v : md_dc_in_t1_v,
    md_dc_swap ? md_dc_in_t1_v : md_dc_in_t0_v,
    md_dc_in_dir_v && (md_dc_in_ft == FV_FTYPE_B)
  };
  wire [NC*20-1:0] md_dc_jv = {
    md_dc_in_i4_j,
    md_dc_in_i16_j,
    md_dc_swap ? md_dc_in_t0_j : md_dc_in_t1_j,
    md_dc_swap ? md_dc_in_t1_j : md_dc_in_t0_j,
    md_dc_in_dir_j
  };

  reg [NC*NC-1:0] md_dc_le_nxt;
  integer ki;
  integer kj;
  always @* begin
    md_dc_le_nxt = {NC * NC{1'b0}};
    for (ki = 0; ki < NC; ki = ki + 1) begin
      for (kj = ki + 1; kj < NC; kj = kj + 1) begin
        md_dc_le_nxt[NC*ki+kj] = (md_dc_jv[ki*20 +: 20] <= md_dc_jv[kj*20 +: 20]);
      end
    end
  end

  reg             md_dc_v_s1;
  reg             md_dc_skip_s1;
  reg             md_dc_swap_s1;
  reg [   NC-1:0] md_dc_pres_s1;
  reg [NC*NC-1:0] md_dc_le_s1;
  reg [NC*20-1:0] md_dc_jv_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_dc_v_s1      <= 1'b0;
      md_dc_out_valid <= 1'b0;
    end else begin
      md_dc_v_s1      <= md_dc_in_valid;
      md_dc_out_valid <= md_dc_v_s1;
    end
  end

  always @(posedge clk) begin
    if (md_dc_in_valid) begin
      md_dc_skip_s1 <= md_dc_in_skip && (md_dc_in_ft != FV_FTYPE_I);
      md_dc_swap_s1 <= md_dc_swap;
      md_dc_pres_s1 <= md_dc_pres;
      md_dc_le_s1   <= md_dc_le_nxt;
      md_dc_jv_s1   <= md_dc_jv;
    end
  end

  // Stage 2: one-hot winner of the ordered positions and its code
  reg     [NC-1:0] md_dc_win;
  integer          kw;
  integer          kv;
  always @* begin
    for (kw = 0; kw < NC; kw = kw + 1) begin
      md_dc_win[kw] = md_dc_pres_s1[kw];
      for (kv = 0; kv < NC; kv = kv + 1) begin
        if ((kv < kw) && md_dc_pres_s1[kv] && md_dc_le_s1[NC*kv+kw]) begin
          md_dc_win[kw] = 1'b0;
        end
        if ((kv > kw) && md_dc_pres_s1[kv] && !md_dc_le_s1[NC*kw+kv]) begin
          md_dc_win[kw] = 1'b0;
        end
      end
    end
  end

  reg     [ 2:0] md_dc_code;
  reg     [19:0] md_dc_jsel;
  integer        ks;
  always @* begin
    md_dc_code = MD_WIN_SKIP;
    md_dc_jsel = 20'd0;
    for (ks = 0; ks < NC; ks = ks + 1) begin
      md_dc_jsel = md_dc_jsel | (md_dc_jv_s1[ks*20 +: 20] & {20{md_dc_win[ks]}});
    end
    if (md_dc_win[0]) begin
      md_dc_code = MD_WIN_DIR;
    end else if (md_dc_win[1]) begin
      md_dc_code = md_dc_swap_s1 ? MD_WIN_T1 : MD_WIN_T0;
    end else if (md_dc_win[2]) begin
      md_dc_code = md_dc_swap_s1 ? MD_WIN_T0 : MD_WIN_T1;
    end else if (md_dc_win[3]) begin
      md_dc_code = MD_WIN_I16;
    end else if (md_dc_win[4]) begin
      md_dc_code = MD_WIN_I4;
    end
  end

  always @(posedge clk) begin
    if (md_dc_v_s1) begin
      md_dc_out_win <= md_dc_skip_s1 ? MD_WIN_SKIP : md_dc_code;
      md_dc_out_j   <= md_dc_skip_s1 ? 20'd0 : md_dc_jsel;
    end
  end

endmodule
