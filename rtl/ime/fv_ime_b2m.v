// fv_ime_b2m: best-two merge of two ordered key pairs (combinational cell of the coarse search's
//   comparator tree and of its running best-two registers).
// Function: a1 <= a2 and b1 <= b2 (unsigned keys, lower wins); m1 is the lowest of the four and
//   m2 the lowest of the other three: m1 = min(a1, b1); m2 = min(a2, b1) when a1 < b1, else
//   min(a1, b2). The three comparisons run in parallel, followed by two levels of selection.
//   An empty slot is the all-ones key, which every valid key (top bit 0) beats; valid keys are
//   unique (doc/algorithms-me.rst, MV order and tie-breaks), so the result does not depend on
//   which input a candidate arrives on.
// Latency: combinational. Handshakes: none.
module fv_ime_b2m #(
  parameter integer KW = 57  // key width
) (
  // Input pairs, each ordered (first <= second)
  input  wire [KW-1:0] a1,  // best of pair a
  input  wire [KW-1:0] a2,  // second of pair a
  input  wire [KW-1:0] b1,  // best of pair b
  input  wire [KW-1:0] b2,  // second of pair b
  // Merged pair
  output wire [KW-1:0] m1,  // best of the four
  output wire [KW-1:0] m2   // second best of the four
);

  wire a1_lt_b1;  // pair a holds the overall best
  wire a2_lt_b1;  // second of a beats best of b
  wire a1_lt_b2;  // best of a beats second of b

  assign a1_lt_b1 = (a1 < b1);
  assign a2_lt_b1 = (a2 < b1);
  assign a1_lt_b2 = (a1 < b2);

  assign m1       = a1_lt_b1 ? a1 : b1;
  assign m2       = a1_lt_b1 ? (a2_lt_b1 ? a2 : b1) : (a1_lt_b2 ? a1 : b2);

endmodule
