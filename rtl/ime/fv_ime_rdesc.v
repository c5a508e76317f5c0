// fv_ime_rdesc: descriptor of one subsampled read of a stair (doc/ime.rst, read requests):
//   first column, rotation, row of element 0 and pair mask of the read of pairs j .. j + n - 1.
// Function: the read covers partition columns klo + e + j .. klo + e + j + n - 1 of the box.
//   Its element 0 column SPX is that first column, moved left so that all NPE elements lie
//   inside the MB's lease when the lease is wide enough: SPX = klo + Max(llo, Min(e + j, lhi)),
//   with llo <= lhi the lowest and highest element-0 columns of the lease, relative to klo.
//   dl = e + j - (SPX - klo) (0 .. NPE - n) elements precede the first pair; rot = j - dl is
//   the pair of element 0 modulo NPE (the shift array rotates element k to pair rot + k); the
//   stair runs along the diagonal, so element k lies at pair row ybase + k with
//   ybase = m0 + j - dl. mask bit p is set for the pairs j .. j + n - 1.
// Latency: combinational. Handshakes: none.
module fv_ime_rdesc #(
  parameter integer AW   = 14,  // signed absolute grid coordinate width
  parameter integer EW   = 9,   // signed stair index width
  parameter integer PW   = 5,   // pair index and count width
  parameter integer LNPE = 4,   // log2 of the elements per read
  parameter integer NP   = 19   // row pairs of the shift array
) (
  // Read
  input  wire [  EW-1:0] e,      // stair, relative to the box's first partition column
  input  wire [  PW-1:0] j,      // first pair of the read
  input  wire [  PW-1:0] n,      // pairs of the read (0: no read)
  // Per-list constants of the MB
  input  wire [  AW-1:0] klo,    // first partition column of the box, absolute, signed
  input  wire [  AW-1:0] m0,     // pair row of array row 0, absolute, signed
  input  wire [  AW-1:0] llo,    // lowest element-0 column of the lease, relative to klo
  input  wire [  AW-1:0] lhi,    // highest element-0 column of the lease, relative to klo
  // Descriptor
  output wire [  AW-1:0] spx,    // partition column of element 0, absolute, signed
  output wire [LNPE-1:0] rot,    // pair of element 0, modulo NPE
  output wire [  AW-1:0] ybase,  // pair row of element 0 on the stair's diagonal, absolute
  output wire [  NP-1:0] mask    // pairs written by the response
);

  generate
    if (AW < EW + 2 || AW < PW + 2 || PW < LNPE || (1 << PW) < NP + 1) begin : g_bad_par
      $error("fv_ime_rdesc: inconsistent widths");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate

  wire signed [AW-1:0] rd_e = $signed({{(AW - EW) {e[EW-1]}}, e});
  wire signed [AW-1:0] rd_j = $signed({{(AW - PW) {1'b0}}, j});
  wire signed [AW-1:0] rd_llo = $signed(llo);
  wire signed [AW-1:0] rd_lhi = $signed(lhi);
  wire signed [AW-1:0] rd_fr = rd_e + rd_j;  // first column of the read, relative to klo
  wire signed [AW-1:0] rd_mj = $signed(m0) + rd_j;  // pair row of the first pair
  wire                 rd_below = (rd_fr < rd_llo);
  wire                 rd_above = (rd_fr > rd_lhi);
  wire signed [AW-1:0] rd_sr = rd_below ? rd_llo : (rd_above ? rd_lhi : rd_fr);
  wire signed [AW-1:0] rd_dl = rd_fr - rd_sr;  // 0 .. NPE - n

  assign spx   = $unsigned($signed(klo) + rd_sr);
  assign rot   = j[LNPE-1:0] - rd_dl[LNPE-1:0];
  assign ybase = $unsigned(rd_mj - rd_dl);

  wire [PW:0] rd_jend = {1'b0, j} + {1'b0, n};  // one past the last pair
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_mask
      assign mask[p] = ({1'b0, j} <= p) && (p < rd_jend);
    end
  endgenerate

  wire rd_unused = &{1'b0, rd_dl[AW-1:LNPE]};

endmodule
