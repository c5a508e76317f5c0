// fv_md_i4pred: the nine Intra4x4 predictions of one 4x4 block (clause 8.3.1.2 of the H.264
//   standard; doc/algorithms-coding.rst, Intra prediction) and the mask of the allowed modes.
// Function: from the 13 neighbor samples p[-1,-1], p[0..7,-1], p[-1,0..3] and their
//   availability. Unavailable top-right samples p[4..7,-1] are replaced by p[3,-1]. Allowed:
//   Vertical, Diagonal_Down_Left, Vertical_Left need top; Horizontal, Horizontal_Up need left;
//   Diagonal_Down_Right, Vertical_Right, Horizontal_Down need top, left and top-left; DC always
//   (its variant by clause 8.3.1.2.3). Predictions of modes that are not allowed are don't-care.
// Latency: combinational (at most two 10-bit adds and a shift behind the input multiplexers);
//   the caller registers the outputs.
// Handshakes: none.
// Layout: prediction of mode m, sample (x, y) at md_ip_pred[(16 m + 4 y + x) * 8 +: 8].
module fv_md_i4pred (
  // Neighbor samples
  input  wire [   8*8-1:0] md_ip_top,        // p[x,-1], x = 0..7 at [8x +: 8]
  input  wire [   4*8-1:0] md_ip_left,       // p[-1,y], y = 0..3 at [8y +: 8]
  input  wire [     8-1:0] md_ip_corner,     // p[-1,-1]
  // Availability
  input  wire              md_ip_top_av,     // p[0..3,-1] available
  input  wire              md_ip_tr_av,      // p[4..7,-1] available
  input  wire              md_ip_left_av,    // p[-1,0..3] available
  input  wire              md_ip_corner_av,  // p[-1,-1] available
  // Predictions and mask
  output reg  [9*16*8-1:0] md_ip_pred,       // nine predictions, mode-major
  output wire [       8:0] md_ip_mask        // bit m: mode m allowed
);

  `include "fv_defs.vh"

  // Edge array z: z[0..3] = p[-1,3..0], z[4] = p[-1,-1], z[5..12] = p[0..7,-1]
  reg     [7:0] z        [0:12];
  reg     [7:0] top_e    [ 0:7];  // top row with the top-right substitution
  reg     [7:0] lft      [ 0:3];
  reg     [7:0] md_ip_dc;
  integer       ke;

  // Two-tap and three-tap filters of clause 8.3.1.2, in 8 bits without carry-out:
  // (a + b + 1) >> 1 = (a >> 1) + (b >> 1) + (a[0] | b[0]), and
  // (a + 2b + c + 2) >> 2 = (floor((a + c) / 2) + b + 1) >> 1, with
  // floor((a + c) / 2) = (a >> 1) + (c >> 1) + (a[0] & c[0]).
  function automatic [7:0] f2;
    input [7:0] a;
    input [7:0] b;
    begin
      f2 = {1'b0, a[7:1]} + {1'b0, b[7:1]} + {7'd0, a[0] | b[0]};
    end
  endfunction

  function automatic [7:0] f3;
    input [7:0] a;
    input [7:0] b;
    input [7:0] c;
    reg [7:0] h;
    begin
      h  = {1'b0, a[7:1]} + {1'b0, c[7:1]} + {7'd0, a[0] & c[0]};
      f3 = f2(h, b);
    end
  endfunction

  always @* begin
    for (ke = 0; ke < 8; ke = ke + 1) begin
      top_e[ke] = ((ke >= 4) && !md_ip_tr_av) ? md_ip_top[3*8 +: 8] : md_ip_top[ke*8 +: 8];
    end
    for (ke = 0; ke < 4; ke = ke + 1) begin
      lft[ke] = md_ip_left[ke*8 +: 8];
      z[3-ke] = md_ip_left[ke*8 +: 8];
    end
    z[4] = md_ip_corner;
    for (ke = 0; ke < 8; ke = ke + 1) begin
      z[5+ke] = top_e[ke];
    end
  end

  // DC (clause 8.3.1.2.3)
  wire [9:0] md_ip_sum_t = {2'b00, md_ip_top[0 +: 8]} + {2'b00, md_ip_top[8 +: 8]} +
    {2'b00, md_ip_top[16 +: 8]} + {2'b00, md_ip_top[24 +: 8]};
  wire [9:0] md_ip_sum_l = {2'b00, md_ip_left[0 +: 8]} + {2'b00, md_ip_left[8 +: 8]} +
    {2'b00, md_ip_left[16 +: 8]} + {2'b00, md_ip_left[24 +: 8]};
  wire [10:0] md_ip_sum_tl = {1'b0, md_ip_sum_t} + {1'b0, md_ip_sum_l} + 11'd4;
  wire [9:0] md_ip_sum_t2 = md_ip_sum_t + 10'd2;
  wire [9:0] md_ip_sum_l2 = md_ip_sum_l + 10'd2;
  // Low bits of the DC sums are shifted out
  wire md_ip_dc_unused = &{1'b0, md_ip_sum_tl[2:0], md_ip_sum_t2[1:0], md_ip_sum_l2[1:0]};

  always @* begin
    if (md_ip_top_av && md_ip_left_av) begin
      md_ip_dc = md_ip_sum_tl[10:3];
    end else if (md_ip_left_av) begin
      md_ip_dc = md_ip_sum_l2[9:2];
    end else if (md_ip_top_av) begin
      md_ip_dc = md_ip_sum_t2[9:2];
    end else begin
      md_ip_dc = 8'd128;
    end
  end

  // Directional modes, per sample position (constant indices after elaboration)
  integer kx;
  integer ky;
  integer zv;
  integer zh;
  integer zu;
  always @* begin
    md_ip_pred = {9 * 16 * 8{1'b0}};
    for (ky = 0; ky < 4; ky = ky + 1) begin
      for (kx = 0; kx < 4; kx = kx + 1) begin
        // 0 Vertical, 1 Horizontal, 2 DC
        md_ip_pred[(16*0+4*ky+kx)*8 +: 8] = top_e[kx];
        md_ip_pred[(16*1+4*ky+kx)*8 +: 8] = lft[ky];
        md_ip_pred[(16*2+4*ky+kx)*8 +: 8] = md_ip_dc;
        // 3 Diagonal_Down_Left
        if ((kx == 3) && (ky == 3)) begin
          md_ip_pred[(16*3+4*ky+kx)*8 +: 8] = f3(top_e[6], top_e[7], top_e[7]);
        end else begin
          md_ip_pred[(16*3+4*ky+kx)*8 +: 8] = f3(top_e[kx+ky], top_e[kx+ky+1], top_e[kx+ky+2]);
        end
        // 4 Diagonal_Down_Right
        md_ip_pred[(16*4+4*ky+kx)*8 +: 8] = f3(z[3+kx-ky], z[4+kx-ky], z[5+kx-ky]);
        // 5 Vertical_Right
        zv                                = 2 * kx - ky;
        if ((zv >= 0) && ((zv % 2) == 0)) begin
          md_ip_pred[(16*5+4*ky+kx)*8 +: 8] = f2(z[4+kx-(ky/2)], z[5+kx-(ky/2)]);
        end else if (zv >= 0) begin
          md_ip_pred[(16*5+4*ky+kx)*8 +: 8] = f3(z[3+kx-(ky/2)], z[4+kx-(ky/2)], z[5+kx-(ky/2)]);
        end else if (zv == -1) begin
          md_ip_pred[(16*5+4*ky+kx)*8 +: 8] = f3(z[3], z[4], z[5]);
        end else begin
          md_ip_pred[(16*5+4*ky+kx)*8 +: 8] = f3(z[4-ky], z[5-ky], z[6-ky]);
        end
        // 6 Horizontal_Down
        zh = 2 * ky - kx;
        if ((zh >= 0) && ((zh % 2) == 0)) begin
          md_ip_pred[(16*6+4*ky+kx)*8 +: 8] = f2(z[4-ky+(kx/2)], z[3-ky+(kx/2)]);
        end else if (zh >= 0) begin
          md_ip_pred[(16*6+4*ky+kx)*8 +: 8] = f3(z[5-ky+(kx/2)], z[4-ky+(kx/2)], z[3-ky+(kx/2)]);
        end else if (zh == -1) begin
          md_ip_pred[(16*6+4*ky+kx)*8 +: 8] = f3(z[3], z[4], z[5]);
        end else begin
          md_ip_pred[(16*6+4*ky+kx)*8 +: 8] = f3(z[4+kx], z[3+kx], z[2+kx]);
        end
        // 7 Vertical_Left
        if ((ky % 2) == 0) begin
          md_ip_pred[(16*7+4*ky+kx)*8 +: 8] = f2(top_e[kx+(ky/2)], top_e[kx+(ky/2)+1]);
        end else begin
          md_ip_pred[(16*7+4*ky+kx)*8 +: 8] =
            f3(top_e[kx+(ky/2)], top_e[kx+(ky/2)+1], top_e[kx+(ky/2)+2]);
        end
        // 8 Horizontal_Up
        zu = kx + 2 * ky;
        if ((zu < 5) && ((zu % 2) == 0)) begin
          md_ip_pred[(16*8+4*ky+kx)*8 +: 8] = f2(lft[ky+(kx/2)], lft[ky+(kx/2)+1]);
        end else if (zu < 5) begin
          md_ip_pred[(16*8+4*ky+kx)*8 +: 8] =
            f3(lft[ky+(kx/2)], lft[ky+(kx/2)+1], lft[ky+(kx/2)+2]);
        end else if (zu == 5) begin
          md_ip_pred[(16*8+4*ky+kx)*8 +: 8] = f3(lft[2], lft[3], lft[3]);
        end else begin
          md_ip_pred[(16*8+4*ky+kx)*8 +: 8] = lft[3];
        end
      end
    end
  end

  // Allowed modes
  wire md_ip_tlc = md_ip_top_av && md_ip_left_av && md_ip_corner_av;
  assign md_ip_mask[FV_I4_V]   = md_ip_top_av;
  assign md_ip_mask[FV_I4_H]   = md_ip_left_av;
  assign md_ip_mask[FV_I4_DC]  = 1'b1;
  assign md_ip_mask[FV_I4_DDL] = md_ip_top_av;
  assign md_ip_mask[FV_I4_DDR] = md_ip_tlc;
  assign md_ip_mask[FV_I4_VR]  = md_ip_tlc;
  assign md_ip_mask[FV_I4_HD]  = md_ip_tlc;
  assign md_ip_mask[FV_I4_VL]  = md_ip_top_av;
  assign md_ip_mask[FV_I4_HU]  = md_ip_left_av;

endmodule
