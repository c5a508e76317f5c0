// fv_dbf_bs: boundary strength of one 4-line edge segment between 4x4 luma blocks p and q
//   (clause 8.7.2.1, frame MBs, one reference picture per list).
// Function: 4 on an MB edge with an intra MB on either side, 3 on an internal edge of an intra
//   MB; 2 when either block has non-zero coefficients; 1 when the blocks use different sets of
//   prediction lists (each list has one picture, and the L0 and L1 pictures differ), or when a
//   used list's MVs differ by 4 or more quarter samples in x or y; else 0. A motion record is
//   the save-area layout of doc/formats.rst: [0] predFlagL0, [1] predFlagL1, [15:2] L0 MVX,
//   [29:16] L0 MVY, [43:30] L1 MVX, [57:44] L1 MVY. dbb_en = 0 gives 0 (edge not filtered).
// Latency: combinational (four 14-bit subtractions and compares; the caller registers bS).
// Handshakes: none.
module fv_dbf_bs (
  // Edge
  input  wire        dbb_en,       // edge filtered (filter*EdgeFlag)
  input  wire        dbb_mb_edge,  // 1: MB edge, 0: internal edge
  // Block p
  input  wire        dbb_intra_p,  // MB of p is intra (I_PCM included)
  input  wire        dbb_nz_p,     // p has non-zero coefficients
  input  wire [57:0] dbb_mot_p,    // motion record of p
  // Block q
  input  wire        dbb_intra_q,  // MB of q is intra
  input  wire        dbb_nz_q,     // q has non-zero coefficients
  input  wire [57:0] dbb_mot_q,    // motion record of q
  // Result
  output reg  [ 2:0] dbb_bs        // boundary strength 0..4
);

  // |a - b| >= 4 for two 14-bit two's complement components
  function automatic far4;
    input [13:0] a;
    input [13:0] b;
    reg [14:0] d;
    begin
      d    = {a[13], a} - {b[13], b};
      // d >= 4 or d <= -4
      far4 = d[14] ? (d < 15'h7ffd) : (d >= 15'd4);
    end
  endfunction

  wire [1:0] dbb_pf_p = dbb_mot_p[1:0];
  wire [1:0] dbb_pf_q = dbb_mot_q[1:0];
  wire dbb_far0 = far4(
    dbb_mot_p[15:2], dbb_mot_q[15:2]
  ) || far4(
    dbb_mot_p[29:16], dbb_mot_q[29:16]
  );
  wire dbb_far1 = far4(
    dbb_mot_p[43:30], dbb_mot_q[43:30]
  ) || far4(
    dbb_mot_p[57:44], dbb_mot_q[57:44]
  );
  wire dbb_mvs = (dbb_pf_p != dbb_pf_q) || (dbb_pf_p[0] && dbb_far0) || (dbb_pf_p[1] && dbb_far1);

  always @(*) begin
    if (!dbb_en) dbb_bs = 3'd0;
    else if (dbb_intra_p || dbb_intra_q) dbb_bs = dbb_mb_edge ? 3'd4 : 3'd3;
    else if (dbb_nz_p || dbb_nz_q) dbb_bs = 3'd2;
    else if (dbb_mvs) dbb_bs = 3'd1;
    else dbb_bs = 3'd0;
  end

endmodule
