// fv_dbf_bs: boundary strength of one 4-line edge segment between 4x4 luma blocks p and q
//   (frame MBs, one reference picture per list; doc/algorithms-coding.rst, Deblocking).
// Function: 4 on an MB edge with an intra MB on either side, 3 on an internal edge of an intra
//   MB; 2 when either block has non-zero coefficients; else 1 or 0 from the motion, comparing
//   reference pictures, not lists. dbb_sameref = 0 (L0 and L1 two pictures): 1 when the
//   prediction flags differ, else when a used list's MVs differ by 4 or more quarter samples
//   in x or y. dbb_sameref = 1 (one picture in both lists): 1 when the numbers of MVs differ;
//   one MV each: their MVs compared whatever their lists; two MVs each: 1 only when both the
//   by-list pairing and the crossed pairing have a far pair. A motion record is the save-area
//   layout of doc/formats.rst: [0] predFlagL0, [1] predFlagL1, [15:2] L0 MVX, [29:16] L0 MVY,
//   [43:30] L1 MVX, [57:44] L1 MVY. dbb_en = 0 gives 0 (edge not filtered).
// Latency: combinational: eight 15-bit subtractions in parallel, each tested for a difference
//   outside -3..3 by its upper bits, then the selection (the caller registers bS).
// Handshakes: none.
module fv_dbf_bs (
  // Edge
  input  wire        dbb_en,       // edge filtered (filter*EdgeFlag)
  input  wire        dbb_mb_edge,  // 1: MB edge, 0: internal edge
  input  wire        dbb_sameref,  // the frame's L0 and L1 are one picture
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

  // |a - b| >= 4 for two 14-bit two's complement components: the 15-bit difference is outside
  // -3..3, that is neither bits 14:2 all zero (0..3) nor bits 14:2 all one with bits 1:0
  // nonzero (-3..-1)
  function automatic far_cmp;
    input [13:0] a;
    input [13:0] b;
    reg [14:0] d;
    begin
      d       = {a[13], a} - {b[13], b};
      far_cmp = !((d[14:2] == 13'd0) || ((&d[14:2]) && (d[1:0] != 2'd0)));
    end
  endfunction

  // MVs a and b ({y, x}, 28 bits) differ by 4 or more in either component
  function automatic farmv;
    input [27:0] a;
    input [27:0] b;
    begin
      farmv = far_cmp(a[13:0], b[13:0]) || far_cmp(a[27:14], b[27:14]);
    end
  endfunction

  wire [1:0] dbb_pf_p = dbb_mot_p[1:0];
  wire [1:0] dbb_pf_q = dbb_mot_q[1:0];
  wire [27:0] dbb_mv0_p = dbb_mot_p[29:2];
  wire [27:0] dbb_mv1_p = dbb_mot_p[57:30];
  wire [27:0] dbb_mv0_q = dbb_mot_q[29:2];
  wire [27:0] dbb_mv1_q = dbb_mot_q[57:30];

  // the four pairings of p's and q's MVs, formed in parallel
  wire dbb_far00 = farmv(dbb_mv0_p, dbb_mv0_q);
  wire dbb_far11 = farmv(dbb_mv1_p, dbb_mv1_q);
  wire dbb_far01 = farmv(dbb_mv0_p, dbb_mv1_q);
  wire dbb_far10 = farmv(dbb_mv1_p, dbb_mv0_q);

  // a block uses two MVs when both flags are set (an inter block has at least one)
  wire dbb_bi_p = dbb_pf_p[0] && dbb_pf_p[1];
  wire dbb_bi_q = dbb_pf_q[0] && dbb_pf_q[1];

  // two pictures: the flags name the pictures, MVs pair by list
  wire dbb_mv_two = (dbb_pf_p != dbb_pf_q) || (dbb_pf_p[0] && dbb_far00) ||
    (dbb_pf_p[1] && dbb_far11);

  // one picture: one MV each is compared whatever its list (selected by the two L0 flags)
  wire [1:0] dbb_l0_pq = {dbb_pf_p[0], dbb_pf_q[0]};
  reg dbb_far_one;
  always @(*) begin
    case (dbb_l0_pq)
      2'b11:   dbb_far_one = dbb_far00;
      2'b10:   dbb_far_one = dbb_far01;
      2'b01:   dbb_far_one = dbb_far10;
      default: dbb_far_one = dbb_far11;
    endcase
  end
  wire dbb_far_bi = (dbb_far00 || dbb_far11) && (dbb_far01 || dbb_far10);
  wire dbb_mv_one = (dbb_bi_p != dbb_bi_q) || (dbb_bi_p ? dbb_far_bi : dbb_far_one);

  wire dbb_mvs = dbb_sameref ? dbb_mv_one : dbb_mv_two;

  always @(*) begin
    if (!dbb_en) dbb_bs = 3'd0;
    else if (dbb_intra_p || dbb_intra_q) dbb_bs = dbb_mb_edge ? 3'd4 : 3'd3;
    else if (dbb_nz_p || dbb_nz_q) dbb_bs = 3'd2;
    else if (dbb_mvs) dbb_bs = 3'd1;
    else dbb_bs = 3'd0;
  end

endmodule
