// fv_rfn_load: region loader of the refinement (doc/fme.rst, region loads).
// Function: for each window n of an MB (in order) it reads the 32 x 32 partition-aligned region
//   of doc/interfaces.rst (RX = 4 floor((16 MBX + C.x - 6) / 4), RY likewise with C.y - 5) as
//   NB = (32 / BLK)^2 block reads of BLK x BLK pixels in raster order, and forwards every
//   response to fme's region buffer (block write port, word n NB + k). The same response
//   writes, at fixed positions, a 25 x 23 shadow of region columns 3..27 and rows 3..25; after
//   the last response the shadow shifts up by oy = (C.y - 5) & 3 and left by ox = (C.x - 6) & 3
//   (one step per cycle), which leaves the 22 x 20 SAD window of the candidate at its origin.
//   The next window's reads start once fv_rfn_arr has taken the shadow.
// Latency: NB request cycles, the belt read latency, then ox + oy + 1 cycles to shd_full.
// Handshakes: st_valid starts an MB (only while ld_busy is low); rfn_rfc_brd as doc/interfaces
//   .rst (valid from a register, request held until ready); responses in order without
//   back-pressure; shd_full/shd_take.
// Reset: rst_n clears the state, the request valid and shd_full; the rest has enables.
module fv_rfn_load #(
  parameter integer BLK   = 16,    // block read side, pixels (FV_RD_BLK: 16 or 8)
  parameter integer BRD_W = 2048,  // block read data (FV_BRD_W)
  parameter integer BRQ_W = 25,    // block request (FV_BRQ_W): list, PX, PY
  parameter integer PPX_W = 12,    // signed partition column (FV_PPX_W)
  parameter integer PPY_W = 12,    // signed partition row (FV_PPY_W)
  parameter integer MBX_W = 8,     // MB column (FV_MBX_W)
  parameter integer MBY_W = 8,     // MB row (FV_MBY_W)
  parameter integer BWA_W = 6      // region block word address
) (
  // Clock and reset
  input  wire             clk,             // clock
  input  wire             rst_n,           // reset, active low, asynchronous
  // MB start (window table of fv_rfn_setup)
  input  wire             st_valid,        // start an MB
  input  wire [      2:0] st_nwin,         // windows, 0..4
  input  wire [      3:0] st_list,         // list of window n at bit n
  input  wire [ 4*12-1:0] st_cx,           // candidate n, full-pel, at [12 n +: 12]
  input  wire [ 4*12-1:0] st_cy,
  input  wire [MBX_W-1:0] st_mbx,          // MB column
  input  wire [MBY_W-1:0] st_mby,          // MB row
  input  wire [     55:0] st_pmv,          // predictor of list l at [28 l +: 28]
  input  wire [      5:0] st_qp,           // row QP
  input  wire             st_half,         // fme buffer half of the MB
  output wire             ld_busy,         // windows of the MB still to load
  // Belt block reads
  output reg              brd_valid,       // request
  input  wire             brd_ready,
  output wire [BRQ_W-1:0] brd_data,        // FV_BRQ record
  input  wire             brd_rvalid,      // response
  input  wire [BRD_W-1:0] brd_rdata,       // block pixel (i, j) at [8 (BLK j + i) +: 8]
  // Region block writes into fme's buffer
  output wire             bw_en,           // write strobe
  output wire             bw_half,         // half
  output wire [BWA_W-1:0] bw_addr,         // word n NB + k
  output wire [BRD_W-1:0] bw_data,         // the block as read
  // Aligned window to fv_rfn_arr
  output reg              shd_full,        // a window is ready
  input  wire             shd_take,        // taken
  output wire [   3519:0] shd_data,        // pixel (c, r) at [8 (22 r + c) +: 8]
  output reg  [     11:0] shd_cx,          // candidate
  output reg  [     11:0] shd_cy,
  output reg              shd_list,        // list
  output reg  [      1:0] shd_n,           // window index
  output reg              shd_first_mb,    // first window of the MB
  output reg              shd_last_mb,     // last window of the MB
  output reg              shd_first_list,  // first window of its list
  output reg  [     27:0] shd_pmv,         // predictor of the list
  output reg  [      5:0] shd_qp           // row QP
);

  localparam integer NBS = 32 / BLK;  // blocks per region side
  localparam integer NB = NBS * NBS;  // blocks per region
  localparam integer LNBS = (NBS == 2) ? 1 : 2;
  localparam integer LSTEP = (BLK == 16) ? 2 : 1;  // log2 of the partitions per block side
  localparam integer SW = 25;  // shadow width (region columns 3..27)
  localparam integer SH = 23;  // shadow height (region rows 3..25)
  localparam integer PXW = PPX_W + 2;  // pixel coordinate widths
  localparam integer PYW = PPY_W + 2;

  // Elaboration checks
  generate
    if ((BLK != 16 && BLK != 8) || BRD_W != 8 * BLK * BLK || BRQ_W != 1 + PPX_W + PPY_W ||
        (NB > 16) || (4 * NB > (1 << BWA_W))) begin : g_bad_param
      initial $fatal(1, "fv_rfn_load: inconsistent parameters");
    end
  endgenerate

  // States
  localparam [1:0] LD_IDLE = 2'd0;  // no MB
  localparam [1:0] LD_WAIT = 2'd1;  // window n waits for the shadow
  localparam [1:0] LD_LOAD = 2'd2;  // reads of window n
  localparam [1:0] LD_ALIGN = 2'd3;  // shifting the shadow

  reg [      1:0] ld_st;
  reg [      2:0] ld_win;  // window being loaded
  reg [      4:0] ld_rq;  // requests issued
  reg [      4:0] ld_rs;  // responses received
  reg [      1:0] ld_sx;  // left shifts to do
  reg [      1:0] ld_sy;  // up shifts to do
  // MB table (datapath)
  reg [      2:0] mb_nwin;
  reg [      3:0] mb_list;
  reg [     11:0] mb_cxa                                [0:3];  // window n candidate
  reg [     11:0] mb_cya                                [0:3];
  reg [MBX_W-1:0] mb_mbx;
  reg [MBY_W-1:0] mb_mby;
  reg [     55:0] mb_pmv;
  reg [      5:0] mb_qp;
  reg             mb_half;
  // Window registers (datapath)
  reg [PPX_W-1:0] wn_px;  // region origin, partitions
  reg [PPY_W-1:0] wn_py;
  reg [      1:0] wn_ox;  // window offset in the region
  reg [      1:0] wn_oy;

  assign ld_busy = (ld_st != LD_IDLE);

  // Window n geometry
  wire [   11:0] w_cx = mb_cxa[ld_win[1:0]];
  wire [   11:0] w_cy = mb_cya[ld_win[1:0]];
  wire           w_list = mb_list[ld_win[1:0]];
  // Region origin in pixels, formed on 16 bits and cut to the coordinate width
  wire [   15:0] w_x16 = {{(12 - MBX_W) {1'b0}}, mb_mbx, 4'd0} + {{4{w_cx[11]}}, w_cx} - 16'd6;
  wire [   15:0] w_y16 = {{(12 - MBY_W) {1'b0}}, mb_mby, 4'd0} + {{4{w_cy[11]}}, w_cy} - 16'd5;
  wire [PXW-1:0] w_x0 = w_x16[PXW-1:0];
  wire [PYW-1:0] w_y0 = w_y16[PYW-1:0];
  wire           w_first_list = (ld_win == 3'd0) | (w_list != mb_list[ld_win[1:0]-2'd1]);
  wire           w_last = (ld_win + 3'd1 == mb_nwin);
  wire           ld_go = (ld_st == LD_WAIT) & ~shd_full;
  wire           rq_fire = brd_valid & brd_ready;
  wire           rs_last = brd_rvalid & (ld_rs == NB[4:0] - 5'd1);
  wire           al_done = (ld_st == LD_ALIGN) & (ld_sx == 2'd0) & (ld_sy == 2'd0);

  // State
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_st  <= LD_IDLE;
      ld_win <= 3'd0;
    end else begin
      case (ld_st)
        LD_IDLE: begin
          if (st_valid && st_nwin != 3'd0) ld_st <= LD_WAIT;
          ld_win <= 3'd0;
        end
        LD_WAIT: if (ld_go) ld_st <= LD_LOAD;
        LD_LOAD: if (rs_last) ld_st <= LD_ALIGN;
        default: begin
          if (al_done) begin
            ld_st  <= w_last ? LD_IDLE : LD_WAIT;
            ld_win <= ld_win + 3'd1;
          end
        end
      endcase
    end
  end

  // Request and response counters, request valid, shift counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brd_valid <= 1'b0;
      ld_rq     <= 5'd0;
      ld_rs     <= 5'd0;
      ld_sx     <= 2'd0;
      ld_sy     <= 2'd0;
    end else begin
      if (ld_go) begin
        brd_valid <= 1'b1;
        ld_rq     <= 5'd0;
        ld_rs     <= 5'd0;
      end else begin
        if (rq_fire) begin
          ld_rq <= ld_rq + 5'd1;
          if (ld_rq == NB[4:0] - 5'd1) brd_valid <= 1'b0;
        end
        if (brd_rvalid) ld_rs <= ld_rs + 5'd1;
      end
      if (rs_last) begin
        ld_sx <= wn_ox;
        ld_sy <= wn_oy;
      end else if (ld_st == LD_ALIGN) begin
        if (ld_sy != 2'd0) ld_sy <= ld_sy - 2'd1;
        else if (ld_sx != 2'd0) ld_sx <= ld_sx - 2'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) shd_full <= 1'b0;
    else if (al_done) shd_full <= 1'b1;
    else if (shd_take) shd_full <= 1'b0;
  end

  // MB table
  integer i;
  always @(posedge clk) begin
    if (st_valid && ld_st == LD_IDLE) begin
      mb_nwin <= st_nwin;
      mb_list <= st_list;
      for (i = 0; i < 4; i = i + 1) begin
        mb_cxa[i] <= st_cx[12*i+:12];
        mb_cya[i] <= st_cy[12*i+:12];
      end
      mb_mbx  <= st_mbx;
      mb_mby  <= st_mby;
      mb_pmv  <= st_pmv;
      mb_qp   <= st_qp;
      mb_half <= st_half;
    end
  end

  // Window registers and the information handed on with the shadow
  always @(posedge clk) begin
    if (ld_go) begin
      wn_px          <= w_x0[PXW-1:2];
      wn_py          <= w_y0[PYW-1:2];
      wn_ox          <= w_x0[1:0];
      wn_oy          <= w_y0[1:0];
      shd_cx         <= w_cx;
      shd_cy         <= w_cy;
      shd_list       <= w_list;
      shd_n          <= ld_win[1:0];
      shd_first_mb   <= (ld_win == 3'd0);
      shd_last_mb    <= w_last;
      shd_first_list <= w_first_list;
      shd_pmv        <= w_list ? mb_pmv[55:28] : mb_pmv[27:0];
      shd_qp         <= mb_qp;
    end
  end

  // Block requests in raster order of the region's blocks
  wire [ LNBS-1:0] rq_bx = ld_rq[LNBS-1:0];
  wire [ LNBS-1:0] rq_by = ld_rq[2*LNBS-1:LNBS];
  wire [PPX_W-1:0] rq_px = wn_px + {{(PPX_W - LNBS - LSTEP) {1'b0}}, rq_bx, {LSTEP{1'b0}}};
  wire [PPY_W-1:0] rq_py = wn_py + {{(PPY_W - LNBS - LSTEP) {1'b0}}, rq_by, {LSTEP{1'b0}}};
  assign brd_data = {rq_py, rq_px, shd_list};

  // Region block writes
  assign bw_en    = brd_rvalid;
  assign bw_half  = mb_half;
  assign bw_addr  = {{(BWA_W - 2 - 2 * LNBS) {1'b0}}, shd_n, ld_rs[2*LNBS-1:0]};
  assign bw_data  = brd_rdata;

  // Shadow: write at fixed positions, then shift up, then left
  reg  [8*SW*SH-1:0] shd;
  wire               sh_up = (ld_st == LD_ALIGN) & (ld_sy != 2'd0);
  wire               sh_left = (ld_st == LD_ALIGN) & (ld_sy == 2'd0) & (ld_sx != 2'd0);
  genvar gr;
  genvar gc;
  generate
    for (gr = 0; gr < SH; gr = gr + 1) begin : g_r
      for (gc = 0; gc < SW; gc = gc + 1) begin : g_c
        localparam integer RR = gr + 3;  // region row and column
        localparam integer RC = gc + 3;
        localparam integer KB = (RR / BLK) * NBS + (RC / BLK);  // block index
        localparam integer PB = BLK * (RR % BLK) + (RC % BLK);  // pixel in the block
        wire       wr = brd_rvalid & (ld_rs == KB[4:0]);
        wire [7:0] up_px;
        wire [7:0] left_px;
        if (gr < SH - 1) begin : g_up
          assign up_px = shd[8*(SW*(gr+1)+gc)+:8];
        end else begin : g_up0
          assign up_px = 8'd0;
        end
        if (gc < SW - 1) begin : g_left
          assign left_px = shd[8*(SW*gr+gc+1)+:8];
        end else begin : g_left0
          assign left_px = 8'd0;
        end
        always @(posedge clk) begin
          if (wr) shd[8*(SW*gr+gc)+:8] <= brd_rdata[8*PB+:8];
          else if (sh_up) shd[8*(SW*gr+gc)+:8] <= up_px;
          else if (sh_left) shd[8*(SW*gr+gc)+:8] <= left_px;
        end
        if (gr < 20 && gc < 22) begin : g_out
          assign shd_data[8*(22*gr+gc)+:8] = shd[8*(SW*gr+gc)+:8];
        end
      end
    end
  endgenerate

  // Deliberately unread: the coordinate bits above the frame's coordinate width
  wire load_unused = &{1'b0, w_x16, w_y16};

endmodule
