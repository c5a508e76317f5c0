// fv_ime_stair: pairs of one stair that lie inside the window's bounding box, split into the two
//   reads of the stair (doc/algorithms-me.rst, stair-shaped loads; doc/ime.rst, load schedule).
// Function: stair e (relative index: pair j of the stair is partition column klo + e + j of the
//   box, pair row m0 + j) holds the pairs j with jb_lo <= j <= jb_hi (box rows) and
//   0 <= e + j <= kb - 1 (box columns). Of its n pairs the upper read takes the first
//   ceil(n / 2) (smaller j), the lower read the rest; a count of zero means no read.
// Latency: combinational. Handshakes: none.
module fv_ime_stair #(
  parameter integer EW = 9,  // stair index width, signed
  parameter integer PW = 5   // pair index and count width, unsigned
) (
  input  wire [EW-1:0] e,      // stair, relative to the box's first partition column
  input  wire [  PW:0] kb,     // partition columns of the box
  input  wire [PW-1:0] jb_lo,  // first pair inside the box rows
  input  wire [PW-1:0] jb_hi,  // last pair inside the box rows
  output wire [PW-1:0] up_j,   // first pair of the upper read
  output wire [PW-1:0] up_n,   // pairs of the upper read
  output wire [PW-1:0] lo_j,   // first pair of the lower read
  output wire [PW-1:0] lo_n    // pairs of the lower read
);

  localparam integer IW = EW + 2;  // signed intermediate width (covers EW and PW + 2)

  generate
    if (IW < PW + 3) begin : g_bad_par
      $error("fv_ime_stair: EW must be at least PW + 1");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate

  wire signed [IW-1:0] st_e = $signed({{2{e[EW-1]}}, e});
  wire signed [IW-1:0] st_jblo = $signed({{(IW - PW) {1'b0}}, jb_lo});
  wire signed [IW-1:0] st_jbhi = $signed({{(IW - PW) {1'b0}}, jb_hi});
  wire signed [IW-1:0] st_kb = $signed({{(IW - PW - 1) {1'b0}}, kb});
  wire signed [IW-1:0] st_cl = -st_e;  // first pair inside the box columns
  wire signed [IW-1:0] st_ch = st_kb - 1 - st_e;  // last pair inside the box columns
  wire signed [IW-1:0] st_jl = (st_cl > st_jblo) ? st_cl : st_jblo;
  wire signed [IW-1:0] st_jh = (st_ch < st_jbhi) ? st_ch : st_jbhi;
  wire signed [IW-1:0] st_n = st_jh - st_jl + 1;
  wire                 st_any = (st_n > 0);
  wire        [PW-1:0] st_nn = st_any ? st_n[PW-1:0] : {PW{1'b0}};
  wire        [PW-1:0] st_nu = (st_nn + {{(PW - 1) {1'b0}}, 1'b1}) >> 1;

  assign up_j = st_any ? st_jl[PW-1:0] : {PW{1'b0}};
  assign up_n = st_nu;
  assign lo_j = up_j + st_nu;
  assign lo_n = st_nn - st_nu;

endmodule
