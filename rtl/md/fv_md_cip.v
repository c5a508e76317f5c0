// fv_md_cip: intra chroma prediction generator of one component (clause 8.3.4 of the H.264
//   standard, ChromaArrayType 1): modes DC, Horizontal, Vertical and Plane of the 8x8 block from
//   its 8 top, 8 left and top-left neighbor samples, the whole block in one cycle.
// Function: a prep pulse registers the neighbors and availability and starts fv_md_plane; the
//   four DC values of clause 8.3.4.1 to 8.3.4.3 (per 4x4 block: both sums, or the top sum
//   first for block (4, 0), the left sum first for block (0, 4)) are registered in the next
//   cycle; the plane lane terms b (x - 3) and A16 + c (y - 3) one cycle after the plane
//   constants.
// Latency: md_cip_rdy rises 5 cycles after md_cip_prep_valid and stays high until the next
//   prep; a block is output 1 cycle after md_cip_gen_valid (only while md_cip_rdy is high).
// Handshakes: valid pulses, no back-pressure; md_cip_mask (allowed modes) is valid from the cycle
//   after the prep. Reset: rst_n clears valids and md_cip_rdy; data load with enables.
module fv_md_cip #(
  parameter integer SB_W = 1  // sideband width of a generated block
) (
  // Clock and reset
  input  wire            clk,                  // clock
  input  wire            rst_n,                // reset, active low, asynchronous
  // Prep: neighbors of the 8x8 block
  input  wire            md_cip_prep_valid,    // new MB
  input  wire [ 8*8-1:0] md_cip_prep_top,      // p[x,-1], x = 0..7
  input  wire [ 8*8-1:0] md_cip_prep_left,     // p[-1,y], y = 0..7
  input  wire [     7:0] md_cip_prep_corner,   // p[-1,-1]
  input  wire            md_cip_prep_top_av,   // top available
  input  wire            md_cip_prep_left_av,  // left available
  input  wire            md_cip_prep_tl_av,    // top-left available
  output reg             md_cip_rdy,           // constants of the MB present
  output reg  [     3:0] md_cip_mask,          // bit m: mode m allowed
  // Generation
  input  wire            md_cip_gen_valid,     // generate the block
  input  wire [     1:0] md_cip_gen_mode,      // mode FV_CIM_*
  input  wire [SB_W-1:0] md_cip_gen_sb,        // sideband
  output reg             md_cip_out_valid,     // block present, 1 cycle after the request
  output reg  [64*8-1:0] md_cip_out_pred,      // sample (x, y) at [8 (8 y + x) +: 8]
  output reg  [SB_W-1:0] md_cip_out_sb         // sideband
);

  `include "fv_defs.vh"

  localparam integer LW = 16;  // lane term width

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_cip: SB_W must be at least 1");
    end
  endgenerate

  reg [8*8-1:0] md_cip_top_q;
  reg [8*8-1:0] md_cip_left_q;
  reg           md_cip_tav_q;
  reg           md_cip_lav_q;
  reg           md_cip_dc_v_q;

  always @(posedge clk) begin
    if (md_cip_prep_valid) begin
      md_cip_top_q <= md_cip_prep_top;
      md_cip_left_q <= md_cip_prep_left;
      md_cip_tav_q <= md_cip_prep_top_av;
      md_cip_lav_q <= md_cip_prep_left_av;
      md_cip_mask <= {
        md_cip_prep_top_av && md_cip_prep_left_av && md_cip_prep_tl_av,
        md_cip_prep_top_av,
        md_cip_prep_left_av,
        1'b1
      };
    end
  end

  wire               md_cip_pl_v;
  wire signed [12:0] md_cip_pl_b;
  wire signed [12:0] md_cip_pl_c;
  wire        [14:0] md_cip_pl_a16;
  reg                md_cip_lane_v;

  fv_md_plane #(
    .N(8)
  ) u_plane (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_pl_in_valid (md_cip_prep_valid),
    .md_pl_in_top   (md_cip_prep_top),
    .md_pl_in_left  (md_cip_prep_left),
    .md_pl_in_corner(md_cip_prep_corner),
    .md_pl_out_valid(md_cip_pl_v),
    .md_pl_out_b    (md_cip_pl_b),
    .md_pl_out_c    (md_cip_pl_c),
    .md_pl_out_a16  (md_cip_pl_a16)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cip_lane_v    <= 1'b0;
      md_cip_dc_v_q    <= 1'b0;
      md_cip_rdy       <= 1'b0;
      md_cip_out_valid <= 1'b0;
    end else begin
      md_cip_lane_v    <= md_cip_pl_v;
      md_cip_dc_v_q    <= md_cip_prep_valid;
      md_cip_out_valid <= md_cip_gen_valid;
      if (md_cip_prep_valid) begin
        md_cip_rdy <= 1'b0;
      end else if (md_cip_lane_v) begin
        md_cip_rdy <= 1'b1;
      end
    end
  end

  // DC of the four 4x4 blocks (raster 0..3) from the registered neighbors
  wire [9:0] md_cip_st0 = {2'd0, md_cip_top_q[0 +: 8]} + {2'd0, md_cip_top_q[8 +: 8]} +
    {2'd0, md_cip_top_q[16 +: 8]} + {2'd0, md_cip_top_q[24 +: 8]};
  wire [9:0] md_cip_st1 = {2'd0, md_cip_top_q[32 +: 8]} + {2'd0, md_cip_top_q[40 +: 8]} +
    {2'd0, md_cip_top_q[48 +: 8]} + {2'd0, md_cip_top_q[56 +: 8]};
  wire [9:0] md_cip_sl0 = {2'd0, md_cip_left_q[0 +: 8]} + {2'd0, md_cip_left_q[8 +: 8]} +
    {2'd0, md_cip_left_q[16 +: 8]} + {2'd0, md_cip_left_q[24 +: 8]};
  wire [9:0] md_cip_sl1 = {2'd0, md_cip_left_q[32 +: 8]} + {2'd0, md_cip_left_q[40 +: 8]} +
    {2'd0, md_cip_left_q[48 +: 8]} + {2'd0, md_cip_left_q[56 +: 8]};

  // Rounded means: of both sums, of the top sum, of the left sum
  wire [10:0] md_cip_b00 = {1'b0, md_cip_st0} + {1'b0, md_cip_sl0} + 11'd4;
  wire [10:0] md_cip_b11 = {1'b0, md_cip_st1} + {1'b0, md_cip_sl1} + 11'd4;
  wire [9:0] md_cip_t0 = md_cip_st0 + 10'd2;
  wire [9:0] md_cip_t1 = md_cip_st1 + 10'd2;
  wire [9:0] md_cip_l0 = md_cip_sl0 + 10'd2;
  wire [9:0] md_cip_l1 = md_cip_sl1 + 10'd2;
  // The rounding bits are shifted out
  wire md_cip_mean_unused = &{1'b0, md_cip_b00[2:0], md_cip_b11[2:0], md_cip_t0[1:0],
                               md_cip_t1[1:0], md_cip_l0[1:0], md_cip_l1[1:0]};

  // DC of a block: the mean of both sums, or of one, or 128, in the block's order of preference
  function automatic [7:0] dc_of;
    input [7:0] both;  // mean of both sums
    input [7:0] mt;  // mean of the top sum
    input [7:0] ml;  // mean of the left sum
    input tav;
    input lav;
    input top_first;  // block (4, 0): the top sum before the left one
    input left_first;  // block (0, 4): the left sum before the top one
    begin
      if (tav && lav && !top_first && !left_first) begin
        dc_of = both;
      end else if (top_first && tav) begin
        dc_of = mt;
      end else if (lav) begin
        dc_of = ml;
      end else if (tav) begin
        dc_of = mt;
      end else begin
        dc_of = 8'd128;
      end
    end
  endfunction

  reg [7:0] md_cip_dc_q[0:3];

  always @(posedge clk) begin
    if (md_cip_dc_v_q) begin
      md_cip_dc_q[0] <= dc_of(
        md_cip_b00[10:3], md_cip_t0[9:2], md_cip_l0[9:2], md_cip_tav_q, md_cip_lav_q, 1'b0, 1'b0
      );
      md_cip_dc_q[1] <= dc_of(
        8'd0, md_cip_t1[9:2], md_cip_l0[9:2], md_cip_tav_q, md_cip_lav_q, 1'b1, 1'b0
      );
      md_cip_dc_q[2] <= dc_of(
        8'd0, md_cip_t0[9:2], md_cip_l1[9:2], md_cip_tav_q, md_cip_lav_q, 1'b0, 1'b1
      );
      md_cip_dc_q[3] <= dc_of(
        md_cip_b11[10:3], md_cip_t1[9:2], md_cip_l1[9:2], md_cip_tav_q, md_cip_lav_q, 1'b0, 1'b0
      );
    end
  end

  // Plane lane terms: b (x - 3) per column, A16 + c (y - 3) per row
  reg signed  [LW-1:0] md_cip_bx_q                                                        [0:7];
  reg signed  [LW-1:0] md_cip_rb_q                                                        [0:7];
  wire signed [LW-1:0] md_cip_b16 = $signed({{(LW - 13) {md_cip_pl_b[12]}}, md_cip_pl_b});
  wire signed [LW-1:0] md_cip_c16 = $signed({{(LW - 13) {md_cip_pl_c[12]}}, md_cip_pl_c});
  wire signed [LW-1:0] md_cip_a16x = $signed({1'b0, md_cip_pl_a16});

  genvar gl;
  generate
    for (gl = 0; gl < 8; gl = gl + 1) begin : g_lane
      localparam signed [LW-1:0] OFS = gl - 3;
      always @(posedge clk) begin
        if (md_cip_pl_v) begin
          md_cip_bx_q[gl] <= md_cip_b16 * OFS;
          md_cip_rb_q[gl] <= md_cip_a16x + md_cip_c16 * OFS;
        end
      end
    end
  endgenerate

  reg     [64*8-1:0] md_cip_pred_nxt;
  integer            kx;
  integer            ky;
  always @* begin
    md_cip_pred_nxt = {64 * 8{1'b0}};
    for (ky = 0; ky < 8; ky = ky + 1) begin
      for (kx = 0; kx < 8; kx = kx + 1) begin : g_smp
        reg signed [LW-1:0] sum;
        reg signed [LW-1:0] shr;
        sum = md_cip_rb_q[ky] + md_cip_bx_q[kx];
        shr = sum >>> 5;
        case (md_cip_gen_mode)
          FV_CIM_DC: md_cip_pred_nxt[(8*ky+kx)*8 +: 8] = md_cip_dc_q[2*(ky/4)+(kx/4)];
          FV_CIM_H:  md_cip_pred_nxt[(8*ky+kx)*8 +: 8] = md_cip_left_q[ky*8 +: 8];
          FV_CIM_V:  md_cip_pred_nxt[(8*ky+kx)*8 +: 8] = md_cip_top_q[kx*8 +: 8];
          default: begin
            md_cip_pred_nxt[(8*ky+kx)*8 +: 8] = shr[LW-1] ? 8'd0 :
              ((shr > 16'sd255) ? 8'd255 : shr[7:0]);
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (md_cip_gen_valid) begin
      md_cip_out_pred <= md_cip_pred_nxt;
      md_cip_out_sb   <= md_cip_gen_sb;
    end
  end

endmodule
