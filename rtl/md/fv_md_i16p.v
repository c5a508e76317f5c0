// fv_md_i16p: Intra16x16 prediction generator (clause 8.3.3 of the H.264 standard): modes
//   Vertical, Horizontal, DC and Plane of one MB from its 16 top, 16 left and top-left
//   neighbor samples, one 16x4 strip (rows 4s .. 4s + 3) a cycle.
// Function: a prep pulse registers the neighbors and availability and starts fv_md_plane; DC is
//   formed in two stages (four partial sums of eight, then the rounded mean of the available
//   sides, or 128); the plane lane terms b (x - 7) and A16 + c (y - 7) are registered in the
//   cycle after the plane constants. A generated strip is Clip1((A16 + c (y - 7) + b (x - 7))
//   >> 5) for Plane, the top row, the left column or DC for the other modes.
// Latency: md_i16_rdy rises 5 cycles after md_i16_prep_valid and stays high until the next
//   prep; a strip is output 1 cycle after md_i16_gen_valid (only while md_i16_rdy is high).
// Handshakes: valid pulses, no back-pressure; md_i16_mask (allowed modes) is valid from the
//   cycle after the prep. Reset: rst_n clears valids and md_i16_rdy; data load with enables.
module fv_md_i16p #(
  parameter integer SB_W = 1  // sideband width of a generated strip
) (
  // Clock and reset
  input  wire            clk,                  // clock
  input  wire            rst_n,                // reset, active low, asynchronous
  // Prep: neighbors of the MB
  input  wire            md_i16_prep_valid,    // new MB
  input  wire [16*8-1:0] md_i16_prep_top,      // p[x,-1], x = 0..15
  input  wire [16*8-1:0] md_i16_prep_left,     // p[-1,y], y = 0..15
  input  wire [     7:0] md_i16_prep_corner,   // p[-1,-1]
  input  wire            md_i16_prep_top_av,   // top available
  input  wire            md_i16_prep_left_av,  // left available
  input  wire            md_i16_prep_tl_av,    // top-left available
  output reg             md_i16_rdy,           // constants of the MB present
  output reg  [     3:0] md_i16_mask,          // bit m: mode m allowed
  // Generation
  input  wire            md_i16_gen_valid,     // generate a strip
  input  wire [     1:0] md_i16_gen_mode,      // mode FV_I16_*
  input  wire [     1:0] md_i16_gen_strip,     // strip s: rows 4s .. 4s + 3
  input  wire [SB_W-1:0] md_i16_gen_sb,        // sideband
  output reg             md_i16_out_valid,     // strip present, 1 cycle after the request
  output reg  [64*8-1:0] md_i16_out_pred,      // sample (x, y - 4s) at [8 (16 (y - 4s) + x) +: 8]
  output reg  [SB_W-1:0] md_i16_out_sb         // sideband
);

  `include "fv_defs.vh"

  localparam integer LW = 16;  // lane term width

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_i16p: SB_W must be at least 1");
    end
  endgenerate

  // Neighbors and availability of the MB
  reg [16*8-1:0] md_i16_top_q;
  reg [16*8-1:0] md_i16_left_q;
  reg            md_i16_tav_q;
  reg            md_i16_lav_q;

  always @(posedge clk) begin
    if (md_i16_prep_valid) begin
      md_i16_top_q <= md_i16_prep_top;
      md_i16_left_q <= md_i16_prep_left;
      md_i16_tav_q <= md_i16_prep_top_av;
      md_i16_lav_q <= md_i16_prep_left_av;
      md_i16_mask <= {
        md_i16_prep_top_av && md_i16_prep_left_av && md_i16_prep_tl_av,
        1'b1,
        md_i16_prep_left_av,
        md_i16_prep_top_av
      };
    end
  end

  // Readiness: plane constants and lane terms five cycles after the prep
  wire               md_i16_pl_v;
  wire signed [12:0] md_i16_pl_b;
  wire signed [12:0] md_i16_pl_c;
  wire        [14:0] md_i16_pl_a16;
  reg                md_i16_lane_v;

  fv_md_plane #(
    .N(16)
  ) u_plane (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_pl_in_valid (md_i16_prep_valid),
    .md_pl_in_top   (md_i16_prep_top),
    .md_pl_in_left  (md_i16_prep_left),
    .md_pl_in_corner(md_i16_prep_corner),
    .md_pl_out_valid(md_i16_pl_v),
    .md_pl_out_b    (md_i16_pl_b),
    .md_pl_out_c    (md_i16_pl_c),
    .md_pl_out_a16  (md_i16_pl_a16)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_i16_lane_v    <= 1'b0;
      md_i16_rdy       <= 1'b0;
      md_i16_out_valid <= 1'b0;
    end else begin
      md_i16_lane_v    <= md_i16_pl_v;
      md_i16_out_valid <= md_i16_gen_valid;
      if (md_i16_prep_valid) begin
        md_i16_rdy <= 1'b0;
      end else if (md_i16_lane_v) begin
        md_i16_rdy <= 1'b1;
      end
    end
  end

  // DC: four partial sums of eight samples, then the mean of the available sides
  reg     [10:0] md_i16_dcp_q   [0:3];
  reg     [ 7:0] md_i16_dc_q;
  reg            md_i16_dcp_v_q;
  integer        kq;
  integer        ks;
  reg     [10:0] md_i16_dcp_nxt [0:3];
  always @* begin
    for (kq = 0; kq < 4; kq = kq + 1) begin
      md_i16_dcp_nxt[kq] = 11'd0;
      for (ks = 0; ks < 8; ks = ks + 1) begin
        md_i16_dcp_nxt[kq] = md_i16_dcp_nxt[kq] + ((kq < 2) ?
          {3'd0, md_i16_prep_top[(8*kq+ks)*8 +: 8]} :
          {3'd0, md_i16_prep_left[(8*(kq-2)+ks)*8 +: 8]});
      end
    end
  end

  wire [12:0] md_i16_sum_t = {2'd0, md_i16_dcp_q[0]} + {2'd0, md_i16_dcp_q[1]} + 13'd8;
  wire [12:0] md_i16_sum_l = {2'd0, md_i16_dcp_q[2]} + {2'd0, md_i16_dcp_q[3]} + 13'd8;
  wire [13:0] md_i16_sum_tl = {1'b0, md_i16_sum_t} + {1'b0, md_i16_sum_l};  // + 16 in all
  // Low bits are shifted out; the sums are below 2^13 (32 x 255 + 16)
  wire md_i16_sum_unused = &{1'b0, md_i16_sum_t[3:0], md_i16_sum_l[3:0], md_i16_sum_tl[4:0],
                              md_i16_sum_t[12], md_i16_sum_l[12], md_i16_sum_tl[13]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_i16_dcp_v_q <= 1'b0;
    end else begin
      md_i16_dcp_v_q <= md_i16_prep_valid;
    end
  end

  always @(posedge clk) begin
    if (md_i16_prep_valid) begin
      md_i16_dcp_q[0] <= md_i16_dcp_nxt[0];
      md_i16_dcp_q[1] <= md_i16_dcp_nxt[1];
      md_i16_dcp_q[2] <= md_i16_dcp_nxt[2];
      md_i16_dcp_q[3] <= md_i16_dcp_nxt[3];
    end
    if (md_i16_dcp_v_q) begin
      if (md_i16_tav_q && md_i16_lav_q) begin
        md_i16_dc_q <= md_i16_sum_tl[12:5];
      end else if (md_i16_lav_q) begin
        md_i16_dc_q <= md_i16_sum_l[11:4];
      end else if (md_i16_tav_q) begin
        md_i16_dc_q <= md_i16_sum_t[11:4];
      end else begin
        md_i16_dc_q <= 8'd128;
      end
    end
  end

  // Plane lane terms: b (x - 7) per column, A16 + c (y - 7) per row
  reg signed  [LW-1:0] md_i16_bx_q                                                        [0:15];
  reg signed  [LW-1:0] md_i16_rb_q                                                        [0:15];
  wire signed [LW-1:0] md_i16_b16 = $signed({{(LW - 13) {md_i16_pl_b[12]}}, md_i16_pl_b});
  wire signed [LW-1:0] md_i16_c16 = $signed({{(LW - 13) {md_i16_pl_c[12]}}, md_i16_pl_c});
  wire signed [LW-1:0] md_i16_a16x = $signed({1'b0, md_i16_pl_a16});

  genvar gl;
  generate
    for (gl = 0; gl < 16; gl = gl + 1) begin : g_lane
      localparam signed [LW-1:0] OFS = gl - 7;
      always @(posedge clk) begin
        if (md_i16_pl_v) begin
          md_i16_bx_q[gl] <= md_i16_b16 * OFS;
          md_i16_rb_q[gl] <= md_i16_a16x + md_i16_c16 * OFS;
        end
      end
    end
  endgenerate

  // Generation of one strip
  reg     [64*8-1:0] md_i16_pred_nxt;
  integer            kx;
  integer            ky;
  always @* begin
    md_i16_pred_nxt = {64 * 8{1'b0}};
    for (ky = 0; ky < 4; ky = ky + 1) begin
      for (kx = 0; kx < 16; kx = kx + 1) begin : g_smp
        reg signed [LW-1:0] sum;
        reg signed [LW-1:0] shr;
        sum = md_i16_rb_q[{md_i16_gen_strip, ky[1:0]}] + md_i16_bx_q[kx];
        shr = sum >>> 5;
        case (md_i16_gen_mode)
          FV_I16_V: md_i16_pred_nxt[(16*ky+kx)*8 +: 8] = md_i16_top_q[kx*8 +: 8];
          FV_I16_H:
          md_i16_pred_nxt[(16*ky+kx)*8 +: 8] = md_i16_left_q[{
            md_i16_gen_strip, ky[1:0], 3'd0
          } +: 8];
          FV_I16_DC: md_i16_pred_nxt[(16*ky+kx)*8 +: 8] = md_i16_dc_q;
          default: begin
            md_i16_pred_nxt[(16*ky+kx)*8 +: 8] = shr[LW-1] ? 8'd0 :
              ((shr > 16'sd255) ? 8'd255 : shr[7:0]);
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (md_i16_gen_valid) begin
      md_i16_out_pred <= md_i16_pred_nxt;
      md_i16_out_sb   <= md_i16_gen_sb;
    end
  end

endmodule
