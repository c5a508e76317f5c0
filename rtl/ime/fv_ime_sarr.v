// fv_ime_sarr: coarse-search reference storage: four stair slots of 4x2 subsampled words and the
//   shift array of rows (doc/algorithms-me.rst, shift array and stair-shaped loads; doc/ime.rst).
// Function: a stair slot holds one 48-bit word per row pair j (pair j covers the absolute
//   subsampled rows of array rows 2j - par and 2j + 1 - par); stair d of a window uses slot
//   d mod 4. A read response (wr_en) is rotated by wr_rot so that response element e lands on
//   pair wr_rot + e, and the pairs of wr_pair_en take it. At a step every row shifts left by
//   one and takes at tap 9 the pixel of its pair's word in the slot and column given by qb:
//   bottom rows of a pair slot qb[3:2], pixel qb[1:0]; top rows qt = qb - 2 (a top row reaches
//   a partition two steps after the row below it). view is the array's next state (its D input):
//   in the cycle of a step the PEs see the array after that step, otherwise the array itself.
// Latency: a word written at an edge is shifted in from the next cycle on. Handshakes: none (the
//   scan controller never writes a slot that the array still reads). Reset: none (datapath).
module fv_ime_sarr #(
  parameter integer NPE  = 16,  // elements per read response, a power of two
  parameter integer LNPE = 4,   // log2(NPE)
  parameter integer SY   = 16   // P vertical range, grid units (array rows 0 .. 2 SY + 3)
) (
  // Clock
  input  wire                   clk,         // clock
  // Slot write (read response)
  input  wire                   wr_en,       // write the enabled pairs of slot wr_slot
  input  wire [            1:0] wr_slot,     // stair slot
  input  wire [       LNPE-1:0] wr_rot,      // first pair of the response, mod NPE
  input  wire [         SY+2:0] wr_pair_en,  // bit j: pair j is written
  input  wire [     NPE*48-1:0] wr_data,     // response elements, element e at [48 e +: 48]
  // Step
  input  wire                   step,        // shift every row by one
  input  wire [            3:0] qb,          // slot (bits 3:2) and pixel (1:0) of bottom rows
  input  wire                   par,         // array row 0 is the bottom row of pair 0
  // After-step view: row i tap k at [6 (10 i + k) +: 6]
  output wire [(2*SY+4)*60-1:0] view
);

  localparam integer NR = 2 * SY + 4;  // array rows
  localparam integer NP = SY + 3;  // row pairs

  // Response rotation: level r rotates by 2^r elements when bit r of wr_rot is set, so that
  // element e ends at position (e + wr_rot) mod NPE; pair j takes position j mod NPE.
  wire [NPE*48-1:0] sa_rot[0:LNPE];
  assign sa_rot[0] = wr_data;
  genvar r;
  generate
    for (r = 0; r < LNPE; r = r + 1) begin : g_rot
      localparam integer SH = (1 << r) * 48;
      wire [NPE*48-1:0] rotl = {sa_rot[r][NPE*48-SH-1:0], sa_rot[r][NPE*48-1-:SH]};
      assign sa_rot[r+1] = wr_rot[r] ? rotl : sa_rot[r];
    end
  endgenerate

  // Stair slots: slot s pair j at [48 (NP s + j) +: 48]; pixel (i, h) of a word at 6 (4 h + i).
  reg     [4*NP*48-1:0] sa_word_q;
  integer               ws;
  integer               wj;

  always @(posedge clk) begin
    for (ws = 0; ws < 4; ws = ws + 1) begin
      for (wj = 0; wj < NP; wj = wj + 1) begin
        if (wr_en && (wr_slot == ws[1:0]) && wr_pair_en[wj]) begin
          sa_word_q[(NP*ws+wj)*48+:48] <= sa_rot[LNPE][(wj%NPE)*48+:48];
        end
      end
    end
  end

  // Next pixel of each pair: bottom row (h = 1) and top row (h = 0).
  wire [     3:0] sa_qt = qb - 4'd2;
  wire [NP*6-1:0] sa_bot;  // pair j at [6 j +: 6]
  wire [NP*6-1:0] sa_top;
  genvar j, i;
  generate
    for (j = 0; j < NP; j = j + 1) begin : g_next
      reg     [47:0] wb;  // word of the bottom row's slot
      reg     [47:0] wt;  // word of the top row's slot
      reg     [ 5:0] pb;
      reg     [ 5:0] pt;
      integer        ks;
      always @(*) begin
        wb = sa_word_q[j*48+:48];
        wt = sa_word_q[j*48+:48];
        for (ks = 1; ks < 4; ks = ks + 1) begin
          if (qb[3:2] == ks[1:0]) wb = sa_word_q[(NP*ks+j)*48+:48];
          if (sa_qt[3:2] == ks[1:0]) wt = sa_word_q[(NP*ks+j)*48+:48];
        end
        pb = wb[24+:6];
        pt = wt[0+:6];
        for (ks = 1; ks < 4; ks = ks + 1) begin
          if (qb[1:0] == ks[1:0]) pb = wb[(4+ks)*6+:6];
          if (sa_qt[1:0] == ks[1:0]) pt = wt[ks*6+:6];
        end
      end
      assign sa_bot[j*6+:6] = pb;
      assign sa_top[j*6+:6] = pt;
    end
  endgenerate

  // The bottom row of the last pair lies below the array for either parity.
  wire sa_unused = &{1'b0, sa_bot[(NP-1)*6+:6]};

  // Array rows: ten pixels each, tap k at [6 k +: 6].
  generate
    for (i = 0; i < NR; i = i + 1) begin : g_row
      // Pixel source for par = 0 (pair i / 2, half i mod 2) and par = 1 (pair (i + 1) / 2).
      wire [5:0] src0;
      wire [5:0] src1;
      if (i % 2 == 1) begin : g_odd
        assign src0 = sa_bot[(i/2)*6+:6];
        assign src1 = sa_top[((i+1)/2)*6+:6];
      end else begin : g_even
        assign src0 = sa_top[(i/2)*6+:6];
        assign src1 = sa_bot[(i/2)*6+:6];
      end
      reg  [59:0] row_q;  // taps 0..9
      wire [ 5:0] pix = par ? src1 : src0;
      wire [59:0] nxt = {pix, row_q[59:6]};
      always @(posedge clk) begin
        if (step) row_q <= nxt;
      end
      assign view[i*60+:60] = step ? nxt : row_q;
    end
  endgenerate

endmodule
