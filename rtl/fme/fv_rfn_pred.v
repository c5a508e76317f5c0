// fv_rfn_pred: predictor candidate of a P MB (doc/algorithms-me.rst, refinement, candidates;
//   doc/fme.rst, window table): C2 = Clip3(CTR - (SRX, SRY), CTR + (SRX, SRY),
//   (PMV + 2) >> 2), the list-0 predictor rounded to full-pel (halves up) and clamped to the
//   coarse window's bounding box around the list-0 center.
// Function: computed on the record as it enters rfn's record FIFO, so that the window table
//   (fv_rfn_setup) at the FIFO head only compares and compacts.
// Latency: combinational (a 15-bit add and two 15-bit compares per component, in parallel).
// Handshakes: none.
module fv_rfn_pred #(
  parameter integer SRX = 128,  // P search range, full-pel
  parameter integer SRY = 64
) (
  input  wire [27:0] pmv0,  // list-0 predictor, quarter-pel, x at [13:0]
  input  wire [27:0] ctr0,  // list-0 center, full-pel in quarter-pel units
  output wire [23:0] pred   // C2, full-pel, x at [11:0], y at [23:12]
);

  localparam integer FW = 12;  // full-pel component
  localparam [13:0] SRX_W = SRX[13:0];  // ranges as operands
  localparam [13:0] SRY_W = SRY[13:0];

  // Elaboration check
  generate
    if (SRX <= 0 || SRY <= 0 || SRX > 1024 || SRY > 1024) begin : g_bad_range
      initial $fatal(1, "fv_rfn_pred: search range out of range");
    end
  endgenerate

  function automatic [FW-1:0] pred_clip;
    input [13:0] pmv;  // quarter-pel component
    input [FW-1:0] ctr;  // full-pel center component
    input [13:0] range;
    reg signed [14:0] r;
    reg signed [14:0] lo;
    reg signed [14:0] hi;
    begin
      r  = ($signed({pmv[13], pmv}) + 15'sd2) >>> 2;
      lo = $signed({{3{ctr[FW-1]}}, ctr}) - $signed({1'b0, range});
      hi = $signed({{3{ctr[FW-1]}}, ctr}) + $signed({1'b0, range});
      if (r < lo) pred_clip = lo[FW-1:0];
      else if (r > hi) pred_clip = hi[FW-1:0];
      else pred_clip = r[FW-1:0];
    end
  endfunction

  assign pred[FW-1:0]    = pred_clip(pmv0[13:0], ctr0[2+:FW], SRX_W);
  assign pred[2*FW-1:FW] = pred_clip(pmv0[27:14], ctr0[16+:FW], SRY_W);

  // Deliberately unread: the zero fraction bits and the top bits of the center
  wire pred_unused = &{1'b0, ctr0[1:0], ctr0[15:14]};

endmodule
