// fv_rfn_best: costs, neighbor-cost line and best position per partition and list of the
//   refinement (doc/algorithms-me.rst, best per partition, costs kept for fractional search;
//   doc/fme.rst, cost line and best-per-partition compare).
// Function: s6 forms COST_R = SAT(SAD + MVC) of the nine partitions and the tie-break tail
//   {distance, mv.y, mv.x with inverted sign bits}. The costs then run through a 13-entry line
//   (entry 0 = newest). Positions of a window enter on consecutive cycles in column order
//   (index p = 5 (dx + 3) + (dy + 2)), so when position p sits at entry 6 its eight neighbors
//   sit at fixed entries (p - 6 .. p + 6); a neighbor outside the window (from its dx, dy) reads
//   FV_COST_MAX. Entry 6 is compared with the running best of its list and partition by the
//   key {cost, tail}; a strictly lower key (or the first position of the list in the MB) takes
//   the position, its window index and the eight neighbor costs. Windows come in increasing
//   index, so an MV met again in a later window keeps the lower index (the key's last term).
// Latency: a position in the s5 registers is compared 7 cycles later; mb_done pulses in the
//   cycle after the compare of the MB's last position, when the best registers are final.
// Handshakes: none. Reset: rst_n clears the valid line and mb_done; others have enables.
module fv_rfn_best #(
  parameter integer INFO_W = 11  // position information (fv_rfn_arr layout)
) (
  // Clock and reset
  input  wire              clk,        // clock
  input  wire              rst_n,      // reset, active low, asynchronous
  // Position from the SAD tree and the MV-cost pipeline (s5)
  input  wire              vld_s5,     // a position
  input  wire [     143:0] sad_s5,     // partition SADs, PIDX at [16 PIDX +: 16]
  input  wire [      16:0] mvc_s5,     // MV cost
  input  wire [      15:0] dist_s5,    // |mvd.x| + |mvd.y|
  input  wire [      27:0] mv_s5,      // quarter-pel MV
  input  wire [INFO_W-1:0] info_s5,    // position information
  // Best positions, element e = 9 list + PIDX
  output wire [ 18*20-1:0] best_cost,  // COST_R at the best position
  output wire [ 18*28-1:0] best_mv,    // quarter-pel MV of the best position
  output wire [  18*2-1:0] best_n,     // owning window
  output wire [18*160-1:0] best_nc,    // neighbor costs, FV_NC_* order, 20 bits each
  output reg               mb_done     // the MB's last position has been compared
);

  // Position information layout (shared with fv_rfn_arr)
  localparam integer INF_DX = 0;  // dx + 3, 3 bits
  localparam integer INF_DY = 3;  // dy + 2, 3 bits
  localparam integer INF_N = 6;  // window index, 2 bits
  localparam integer INF_LIST = 8;  // list
  localparam integer INF_FIRST = 9;  // first position of its list in the MB
  localparam integer INF_LAST = 10;  // last position of the MB

  localparam integer COST_W = 20;
  localparam integer TAIL_W = 44;  // distance 16, mv.y 14, mv.x 14
  localparam integer KEY_W = COST_W + TAIL_W;
  localparam integer NP = 9;  // partitions
  localparam integer LINE_N = 13;  // cost line entries
  localparam integer CTR = 6;  // compared entry
  localparam [COST_W-1:0] COST_MAX = {COST_W{1'b1}};

  // Neighbor entries in FV_NC_* order: (-1,-1) p-6, (0,-1) p-1, (+1,-1) p+4, (-1,0) p-5,
  // (+1,0) p+5, (-1,+1) p-4, (0,+1) p+1, (+1,+1) p+6; entry = CTR - (offset)

  // Line registers: valid and information on entries 0..CTR, costs on all entries
  reg  [        CTR:0] ln_vld;
  reg  [   INFO_W-1:0] ln_info                       [     0:CTR];
  reg  [   TAIL_W-1:0] ln_tail                       [     0:CTR];
  reg  [NP*COST_W-1:0] ln_cost                       [0:LINE_N-1];
  wire                 ln_shift = vld_s5 | (|ln_vld);

  // s6: costs and tail of the incoming position
  wire [NP*COST_W-1:0] cost_d;
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_cost
      wire [17:0] sum = {2'b00, sad_s5[16*gp+:16]} + {1'b0, mvc_s5};
      assign cost_d[gp*COST_W+:COST_W] = {2'b00, sum};  // below 2^18: SAT never limits
    end
  endgenerate
  wire    [TAIL_W-1:0] tail_d = {dist_s5, ~mv_s5[27], mv_s5[26:14], ~mv_s5[13], mv_s5[12:0]};

  integer              k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ln_vld <= {(CTR + 1) {1'b0}};
    else if (ln_shift) ln_vld <= {ln_vld[CTR-1:0], vld_s5};
  end

  always @(posedge clk) begin
    if (ln_shift) begin
      ln_info[0] <= info_s5;
      ln_tail[0] <= tail_d;
      ln_cost[0] <= cost_d;
      for (k = 1; k <= CTR; k = k + 1) begin
        ln_info[k] <= ln_info[k-1];
        ln_tail[k] <= ln_tail[k-1];
      end
      for (k = 1; k < LINE_N; k = k + 1) ln_cost[k] <= ln_cost[k-1];
    end
  end

  // Compared entry
  wire c_vld = ln_vld[CTR];
  wire [INFO_W-1:0] c_info = ln_info[CTR];
  wire [TAIL_W-1:0] c_tail = ln_tail[CTR];
  wire [2:0] c_dx = c_info[INF_DX+:3];
  wire [2:0] c_dy = c_info[INF_DY+:3];
  wire c_list = c_info[INF_LIST];
  wire c_first = c_info[INF_FIRST];
  wire c_last = c_info[INF_LAST];

  // Neighbor availability inside the window, FV_NC_* order
  wire av_xm = (c_dx != 3'd0);
  wire av_xp = (c_dx != 3'd6);
  wire av_ym = (c_dy != 3'd0);
  wire av_yp = (c_dy != 3'd4);
  wire [7:0] nc_av = {
    av_xp & av_yp, av_yp, av_xm & av_yp, av_xp, av_xm, av_xp & av_ym, av_ym, av_xm & av_ym
  };

  // Best registers per list and partition, declared per element (plain registers: as one
  // array, synthesis would collect them into a memory larger than the flow accepts in flops)
  generate
    for (gp = 0; gp < 2 * NP; gp = gp + 1) begin : g_best
      localparam integer L = gp / NP;  // list
      localparam integer P = gp % NP;  // partition
      reg  [   KEY_W-1:0] bk_key;
      reg  [         1:0] bk_n;
      reg  [8*COST_W-1:0] bk_nc;
      wire [   KEY_W-1:0] cand = {ln_cost[CTR][P*COST_W+:COST_W], c_tail};
      wire                take = c_vld & (c_list == L[0]) & (c_first | (cand < bk_key));
      wire [8*COST_W-1:0] nc_d;
      genvar gn;
      for (gn = 0; gn < 8; gn = gn + 1) begin : g_nc
        localparam integer E = (gn == 0) ? 12 : (gn == 1) ? 7 : (gn == 2) ? 2 : (gn == 3) ? 11 :
          (gn == 4) ? 1 : (gn == 5) ? 10 : (gn == 6) ? 5 : 0;
        assign nc_d[gn*COST_W+:COST_W] = nc_av[gn] ? ln_cost[E][P*COST_W+:COST_W] : COST_MAX;
      end
      always @(posedge clk) begin
        if (take) begin
          bk_key <= cand;
          bk_n   <= c_info[INF_N+:2];
          bk_nc  <= nc_d;
        end
      end
      assign best_cost[gp*COST_W+:COST_W] = bk_key[KEY_W-1:TAIL_W];
      assign best_mv[gp*28+:28] = {~bk_key[27], bk_key[26:14], ~bk_key[13], bk_key[12:0]};
      assign best_n[gp*2+:2] = bk_n;
      assign best_nc[gp*8*COST_W+:8*COST_W] = bk_nc;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mb_done <= 1'b0;
    else mb_done <= c_vld & c_last;
  end

endmodule
