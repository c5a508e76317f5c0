// fv_md_skip: skip test of one MB (doc/algorithms-coding.rst, P_Skip, skip test; B_Skip): with
//   the exact luma and chroma prediction of the skip or direct motion, quantize the residual of
//   the 16 luma 4x4 blocks (all 16 positions, inter rounding, QP), the AC of the eight chroma
//   blocks and the two 2x2 chroma DC blocks (inter rounding, QPc); the test passes when every
//   level is zero.
// Function: cycles 1..24 feed one block a cycle (luma raster blocks 0..15, Cb 0..3, Cr 0..3):
//   residual register, fv_tq_fwd4, fv_tq_quant (4x4 mode for luma, AC mode for chroma); the DC
//   terms of each chroma component go through fv_tq_had2 and a second fv_tq_quant in DC mode;
//   an OR over every level output. QP / 6, QP % 6 and the chroma QP come from fv_tq_qp_tab at
//   the start.
// Latency: start transfer in cycle 0; md_sk_done_valid in cycle 34 with the result. The next
//   start is accepted in cycle 35. Source and prediction must be held from the start to done.
// Handshakes: md_sk_start_valid/ready stream (ready from the state register); md_sk_done_* is an
//   event. Reset: rst_n resets state, counter and valids; data registers load with enables.
module fv_md_skip (
  // Clock and reset
  input  wire              clk,                // clock
  input  wire              rst_n,              // reset, active low, asynchronous
  // Start
  input  wire              md_sk_start_valid,  // MB offered
  output wire              md_sk_start_ready,  // unit free
  input  wire [       5:0] md_sk_start_qp,     // QP_row
  input  wire [       4:0] md_sk_start_cqpo,   // chroma_qp_index_offset, two's complement
  // Source and prediction, FV_SRCW layout (word w at [128 w +: 128]), held until done
  input  wire [24*128-1:0] md_sk_src,          // source
  input  wire [24*128-1:0] md_sk_pred,         // prediction of the skip or direct motion
  // Result
  output reg               md_sk_done_valid,   // result event (one cycle)
  output reg               md_sk_done_pass     // 1: every level is zero
);

  localparam integer TW = 6;  // schedule counter
  localparam [TW-1:0] T_FEED_LAST = 6'd24;  // last block fed
  localparam [TW-1:0] T_DONE = 6'd33;  // last level output; done event in the next cycle
  localparam ST_IDLE = 1'b0;
  localparam ST_RUN = 1'b1;

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  reg           md_sk_st_q;
  reg  [TW-1:0] md_sk_t_q;
  wire          md_sk_start = md_sk_start_valid && md_sk_start_ready;
  wire          md_sk_run = (md_sk_st_q == ST_RUN);

  assign md_sk_start_ready = (md_sk_st_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sk_st_q <= ST_IDLE;
      md_sk_t_q  <= {TW{1'b0}};
    end else begin
      if (md_sk_start) begin
        md_sk_st_q <= ST_RUN;
        md_sk_t_q  <= 6'd1;
      end else if (md_sk_run && (md_sk_t_q == T_DONE)) begin
        md_sk_st_q <= ST_IDLE;
      end else if (md_sk_run) begin
        md_sk_t_q <= md_sk_t_q + 6'd1;
      end
    end
  end

  // Quantizer parameters of the MB
  wire [3:0] md_sk_q6y;
  wire [2:0] md_sk_r6y;
  wire [5:0] md_sk_qpc;
  wire [3:0] md_sk_q6c;
  wire [2:0] md_sk_r6c;
  reg  [3:0] md_sk_q6y_q;
  reg  [2:0] md_sk_r6y_q;
  reg  [3:0] md_sk_q6c_q;
  reg  [2:0] md_sk_r6c_q;

  fv_tq_qp_tab u_qp_tab (
    .tq_qp  (md_sk_start_qp),
    .tq_cqpo(md_sk_start_cqpo),
    .tq_q6_y(md_sk_q6y),
    .tq_r6_y(md_sk_r6y),
    .tq_qpc (md_sk_qpc),
    .tq_q6_c(md_sk_q6c),
    .tq_r6_c(md_sk_r6c)
  );

  // QPc itself is not needed: its QP / 6 and QP % 6 are
  wire md_sk_qpc_unused = &{1'b0, md_sk_qpc};

  always @(posedge clk) begin
    if (md_sk_start) begin
      md_sk_q6y_q <= md_sk_q6y;
      md_sk_r6y_q <= md_sk_r6y;
      md_sk_q6c_q <= md_sk_q6c;
      md_sk_r6c_q <= md_sk_r6c;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Residual of block e = t - 1: luma raster block (e % 4, e / 4); chroma e = 16 + 4c + b
  // ---------------------------------------------------------------------------------------
  wire               md_sk_feed = md_sk_run && (md_sk_t_q <= T_FEED_LAST);
  wire    [  TW-1:0] md_sk_e = md_sk_t_q - 6'd1;
  wire               md_sk_e_chroma = md_sk_e[4];
  // Block indices stop at 23
  wire               md_sk_e_unused = &{1'b0, md_sk_e[TW-1:5]};

  reg     [16*9-1:0] md_sk_res_nxt;
  integer            kj;
  integer            ki;
  always @* begin
    for (kj = 0; kj < 4; kj = kj + 1) begin
      for (ki = 0; ki < 4; ki = ki + 1) begin : g_res
        reg [7:0] s;
        reg [7:0] p;
        if (md_sk_e_chroma) begin
          // Cb at byte 256 + 8 y + x, Cr at 320 + 8 y + x (8x8 rasters in words 16..23)
          s = md_sk_src[{2'b10, md_sk_e[2], md_sk_e[1], kj[1:0], md_sk_e[0], ki[1:0], 3'd0} +: 8];
          p = md_sk_pred[{2'b10, md_sk_e[2], md_sk_e[1], kj[1:0], md_sk_e[0], ki[1:0], 3'd0} +: 8];
        end else begin
          // luma at byte 16 y + x
          s = md_sk_src[{1'b0, md_sk_e[3:2], kj[1:0], md_sk_e[1:0], ki[1:0], 3'd0} +: 8];
          p = md_sk_pred[{1'b0, md_sk_e[3:2], kj[1:0], md_sk_e[1:0], ki[1:0], 3'd0} +: 8];
        end
        md_sk_res_nxt[(4*kj+ki)*9 +: 9] = {1'b0, s} - {1'b0, p};
      end
    end
  end

  reg            md_sk_res_v;
  reg [16*9-1:0] md_sk_res_q;
  reg            md_sk_res_sb;  // chroma block

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sk_res_v <= 1'b0;
    end else begin
      md_sk_res_v <= md_sk_feed;
    end
  end

  always @(posedge clk) begin
    if (md_sk_feed) begin
      md_sk_res_q  <= md_sk_res_nxt;
      md_sk_res_sb <= md_sk_e_chroma;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Forward transform and quantization of the blocks
  // ---------------------------------------------------------------------------------------
  wire             md_sk_w_v;
  wire [16*15-1:0] md_sk_w;
  wire             md_sk_w_sb;
  wire [16*16-1:0] md_sk_w16;

  fv_tq_fwd4 #(
    .IW  (9),
    .SB_W(1)
  ) u_fwd4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (md_sk_res_v),
    .tq_in_res   (md_sk_res_q),
    .tq_in_sb    (md_sk_res_sb),
    .tq_out_valid(md_sk_w_v),
    .tq_out_coef (md_sk_w),
    .tq_out_sb   (md_sk_w_sb)
  );

  genvar gl;
  generate
    for (gl = 0; gl < 16; gl = gl + 1) begin : g_ext
      assign md_sk_w16[gl*16 +: 16] = {md_sk_w[gl*15+14], md_sk_w[gl*15 +: 15]};
    end
  endgenerate

  wire             md_sk_l_v;
  wire [16*16-1:0] md_sk_l;
  wire             md_sk_l_sb;

  fv_tq_quant #(
    .IW  (16),
    .LW  (16),
    .SB_W(1)
  ) u_quant (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (md_sk_w_v),
    .tq_in_coef  (md_sk_w16),
    .tq_in_q6    (md_sk_w_sb ? md_sk_q6c_q : md_sk_q6y_q),
    .tq_in_r6    (md_sk_w_sb ? md_sk_r6c_q : md_sk_r6y_q),
    .tq_in_intra (1'b0),
    .tq_in_dc    (1'b0),
    .tq_in_ac    (md_sk_w_sb),
    .tq_in_zero  (1'b0),
    .tq_in_sb    (1'b0),
    .tq_out_valid(md_sk_l_v),
    .tq_out_level(md_sk_l),
    .tq_out_sb   (md_sk_l_sb)
  );

  // ---------------------------------------------------------------------------------------
  // Chroma DC: the DC terms of the four blocks of a component, 2x2 Hadamard, DC quantizer
  // ---------------------------------------------------------------------------------------
  reg [4*15-1:0] md_sk_dc_q;
  reg [     1:0] md_sk_dc_cnt_q;
  reg            md_sk_dc_v_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sk_dc_cnt_q <= 2'd0;
      md_sk_dc_v_q   <= 1'b0;
    end else begin
      md_sk_dc_v_q <= md_sk_w_v && md_sk_w_sb && (md_sk_dc_cnt_q == 2'd3);
      if (md_sk_start) begin
        md_sk_dc_cnt_q <= 2'd0;
      end else if (md_sk_w_v && md_sk_w_sb) begin
        md_sk_dc_cnt_q <= md_sk_dc_cnt_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (md_sk_w_v && md_sk_w_sb) begin
      case (md_sk_dc_cnt_q)
        2'd0:    md_sk_dc_q[0*15 +: 15] <= md_sk_w[0 +: 15];
        2'd1:    md_sk_dc_q[1*15 +: 15] <= md_sk_w[0 +: 15];
        2'd2:    md_sk_dc_q[2*15 +: 15] <= md_sk_w[0 +: 15];
        default: md_sk_dc_q[3*15 +: 15] <= md_sk_w[0 +: 15];
      endcase
    end
  end

  wire            md_sk_yc_v;
  wire [4*17-1:0] md_sk_yc;
  wire            md_sk_yc_sb;

  fv_tq_had2 #(
    .IW  (15),
    .SB_W(1)
  ) u_had2 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (md_sk_dc_v_q),
    .tq_in_data  (md_sk_dc_q),
    .tq_in_sb    (1'b0),
    .tq_out_valid(md_sk_yc_v),
    .tq_out_data (md_sk_yc),
    .tq_out_sb   (md_sk_yc_sb)
  );

  wire             md_sk_ld_v;
  wire [16*16-1:0] md_sk_ld;
  wire             md_sk_ld_sb;

  fv_tq_quant #(
    .IW  (17),
    .LW  (16),
    .SB_W(1)
  ) u_quant_dc (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (md_sk_yc_v),
    .tq_in_coef  ({{12 * 17{1'b0}}, md_sk_yc}),
    .tq_in_q6    (md_sk_q6c_q),
    .tq_in_r6    (md_sk_r6c_q),
    .tq_in_intra (1'b0),
    .tq_in_dc    (1'b1),
    .tq_in_ac    (1'b0),
    .tq_in_zero  (1'b0),
    .tq_in_sb    (1'b0),
    .tq_out_valid(md_sk_ld_v),
    .tq_out_level(md_sk_ld),
    .tq_out_sb   (md_sk_ld_sb)
  );

  // The sidebands are not used; DC lanes 4..15 are zero inputs
  wire md_sk_sb_unused = &{1'b0, md_sk_l_sb, md_sk_yc_sb, md_sk_ld_sb, md_sk_ld[16*16-1:4*16]};

  // ---------------------------------------------------------------------------------------
  // Result: OR of every level
  // ---------------------------------------------------------------------------------------
  reg  md_sk_nz_q;

  always @(posedge clk) begin
    if (md_sk_start) begin
      md_sk_nz_q <= 1'b0;
    end else if ((md_sk_l_v && (|md_sk_l)) || (md_sk_ld_v && (|md_sk_ld[4*16-1:0]))) begin
      md_sk_nz_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sk_done_valid <= 1'b0;
    end else begin
      md_sk_done_valid <= md_sk_run && (md_sk_t_q == T_DONE);
    end
  end

  always @(posedge clk) begin
    if (md_sk_run && (md_sk_t_q == T_DONE)) begin
      md_sk_done_pass <= !(md_sk_nz_q || (md_sk_l_v && (|md_sk_l)) ||
        (md_sk_ld_v && (|md_sk_ld[4*16-1:0])));
    end
  end

endmodule
