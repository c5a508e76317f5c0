// fv_rfn_setup: refinement candidates of one MB from its coarse-search record
//   (doc/algorithms-me.rst, refinement, candidates; doc/fme.rst, window table).
// Function: P (LUSE 01): C0 = BEST1, C1 = BEST2 (dropped when equal to C0), C2 = the
//   predictor candidate of fv_rfn_pred (dropped when equal to a kept C0 or C1). B (LUSE 11):
//   per list BEST1 and BEST2 (BEST2 dropped when equal to BEST1), list 0 first. I (LUSE 00):
//   none. A candidate whose CVLD bit is 0 is not refined. The kept candidates are numbered
//   n = 0, 1, ... in this order (the window index of the tie-break and the region index).
// Latency: combinational (12-bit equality compares, a 4-slot compaction); the result is
//   registered by the caller. Handshakes: none.
module fv_rfn_setup (
  // Coarse-search record fields
  input  wire [     1:0] luse,      // lists searched
  input  wire [    23:0] pred,      // predictor candidate C2 (fv_rfn_pred), x at [11:0]
  input  wire [     3:0] cvld,      // candidate 2 l + k valid
  input  wire [4*28-1:0] cmv,       // candidate 2 l + k, full-pel in quarter-pel units
  // Window table
  output wire [     2:0] nwin,      // windows, 0..4
  output wire [     3:0] win_list,  // list of window n at bit n
  output wire [4*12-1:0] win_cx,    // window n candidate, full-pel, at [12 n +: 12]
  output wire [4*12-1:0] win_cy
);

  localparam integer FW = 12;  // full-pel component

  // Full-pel candidates (quarter-pel values with two zero low bits)
  wire [FW-1:0] c_x[0:3];
  wire [FW-1:0] c_y[0:3];
  genvar gs;
  generate
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_cand
      assign c_x[gs] = cmv[28*gs+2+:FW];
      assign c_y[gs] = cmv[28*gs+16+:FW];
    end
  endgenerate

  wire [FW-1:0] pr_x = pred[FW-1:0];  // predictor candidate (fv_rfn_pred)
  wire [FW-1:0] pr_y = pred[2*FW-1:FW];

  wire          is_b = luse[1];
  wire          is_p = luse[0] & ~luse[1];
  wire          eq10 = (c_x[1] == c_x[0]) & (c_y[1] == c_y[0]);
  wire          eq32 = (c_x[3] == c_x[2]) & (c_y[3] == c_y[2]);
  wire          eqp0 = (pr_x == c_x[0]) & (pr_y == c_y[0]);
  wire          eqp1 = (pr_x == c_x[1]) & (pr_y == c_y[1]);

  // Slot enables: slot 2 is the predictor in P frames and list-1 BEST1 in B frames
  wire [   3:0] en;
  assign en[0] = (is_p | is_b) & cvld[0];
  assign en[1] = (is_p | is_b) & cvld[1] & ~(en[0] & eq10);
  assign en[2] = is_p ? ~(en[0] & eqp0) & ~(en[1] & eqp1) : (is_b & cvld[2]);
  assign en[3] = is_b & cvld[3] & ~(cvld[2] & eq32);

  wire [FW-1:0] s_x[0:3];
  wire [FW-1:0] s_y[0:3];
  assign s_x[0] = c_x[0];
  assign s_y[0] = c_y[0];
  assign s_x[1] = c_x[1];
  assign s_y[1] = c_y[1];
  assign s_x[2] = is_p ? pr_x : c_x[2];
  assign s_y[2] = is_p ? pr_y : c_y[2];
  assign s_x[3] = c_x[3];
  assign s_y[3] = c_y[3];
  wire [3:0] s_list = {is_b, is_b, 1'b0, 1'b0};

  // Compaction: slot s becomes window idx[s] = number of enabled slots before it
  wire [2:0] idx                               [0:4];
  assign idx[0] = 3'd0;
  generate
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_idx
      assign idx[gs+1] = idx[gs] + {2'b00, en[gs]};
    end
  endgenerate
  assign nwin = idx[4];

  genvar gw;
  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : g_win
      reg     [FW-1:0] wx;
      reg     [FW-1:0] wy;
      reg              wl;
      integer          s;
      always @(*) begin
        wx = {FW{1'b0}};
        wy = {FW{1'b0}};
        wl = 1'b0;
        for (s = 0; s < 4; s = s + 1) begin
          if (en[s] && idx[s] == gw[2:0]) begin
            wx = s_x[s];
            wy = s_y[s];
            wl = s_list[s];
          end
        end
      end
      assign win_cx[12*gw+:12] = wx;
      assign win_cy[12*gw+:12] = wy;
      assign win_list[gw]      = wl;
    end
  endgenerate

  // Deliberately unread: the zero fraction bits and the unused top bits of the full-pel values
  wire setup_unused = &{1'b0, cmv[1:0], cmv[15:14], cmv[29:28],
    cmv[43:42], cmv[57:56], cmv[71:70], cmv[85:84], cmv[99:98], cmv[111:110]};

endmodule
