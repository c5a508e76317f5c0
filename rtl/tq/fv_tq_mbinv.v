// fv_tq_mbinv: inverse pass of the MB datapath (part of fv_tq_mbdp, same fixed schedule).
// Function: DC scaling jobs at cycles 38 (Cb), 39 (luma), 40 (Cr) from the inverse Hadamard
//   outputs of fv_tq_mbdp; inverse pass from T = 67: level-store words of block e at T + 1 + e
//   into fv_tq_dequant (4x4), DC substitution (Intra16x16 luma, chroma), fv_tq_inv4, residual
//   strips, prediction strip (the source for I_PCM), reconstruction Clip1(pred + r) of strip s
//   at T + 12 + 4s, dbf buffer words at T + 13 .. T + 36, reconstructed edges, and the cycles
//   of the PCM sample writes into vlc's buffer.
// Latency: fixed schedule of tq_cyc (doc/tq.rst, MB schedule); inputs are the registered RAM
//   outputs and pipeline outputs of fv_tq_mbdp at their scheduled cycles.
// Handshakes: none. Reset: rst_n clears the valid pipelines of the submodules; data registers
//   load with enables.
module fv_tq_mbinv (
  // Clock and reset
  input  wire         clk,            // clock
  input  wire         rst_n,          // reset, active low, asynchronous
  // Schedule and MB fields
  input  wire         tq_run,         // an MB is being processed
  input  wire [  6:0] tq_cyc,         // cycle of the MB schedule
  input  wire         tq_i16,         // Intra16x16 MB
  input  wire [  3:0] tq_q6_y,        // QP / 6
  input  wire [  2:0] tq_r6_y,        // QP % 6
  input  wire [  3:0] tq_q6_c,        // QPc / 6
  input  wire [  2:0] tq_r6_c,        // QPc % 6
  input  wire         tq_dec_pcm,     // I_PCM decision (valid from cycle 48)
  // Datapath inputs from fv_tq_mbdp
  input  wire [191:0] tq_ls_rdata,    // level store read data
  input  wire [319:0] tq_had4_dout,   // fv_tq_had4 output (luma DC inverse at 39)
  input  wire [ 71:0] tq_had2_dout,   // fv_tq_had2 output (Cb DC at 38, Cr DC from 39)
  input  wire [127:0] tq_src_rdata,   // source word read data
  input  wire [127:0] tq_pred_rdata,  // prediction word read data
  // PCM sample writes into vlc's buffer
  output wire         tq_pw_en,       // write the source word of strip-order index tq_pw_idx
  output wire [  4:0] tq_pw_idx,      // strip-order index of the word
  // dbf buffer writes
  output wire         tq_dw_en,       // write strobe
  output wire [  4:0] tq_dw_j,        // word, FV_TDB map
  output wire [127:0] tq_dw_d,        // reconstructed bytes
  // Reconstructed edges
  output wire [127:0] tq_edge_by,     // luma bottom row
  output wire [127:0] tq_edge_ry,     // luma right column, top down
  output wire [ 63:0] tq_edge_bcb,    // Cb bottom row
  output wire [ 63:0] tq_edge_bcr,    // Cr bottom row
  output wire [ 63:0] tq_edge_rcb,    // Cb right column
  output wire [ 63:0] tq_edge_rcr     // Cr right column
);

  localparam [6:0] TQ_C_DQCB = 7'd38;  // Cb DC scaling in
  localparam [6:0] TQ_C_DQY = 7'd39;  // luma DC scaling in
  localparam [6:0] TQ_C_DQCR = 7'd40;  // Cr DC scaling in
  localparam [6:0] TQ_C_INV = 7'd67;  // inverse pass base T
  localparam [4:0] SB_DQ_CB = 5'd24;  // dequant sideband of the DC jobs
  localparam [4:0] SB_DQ_Y = 5'd25;
  localparam [4:0] SB_DQ_CR = 5'd26;
  localparam [1:0] DQ_4X4 = 2'd0;
  localparam [1:0] DQ_LDC = 2'd1;
  localparam [1:0] DQ_CDC = 2'd2;

  // Clip1 of prediction plus residual
  function automatic [7:0] clip1;
    input [7:0] p;
    input [9:0] r;  // residual, saturated to 10 bits signed
    reg signed [10:0] s;
    begin
      s     = $signed({3'b000, p}) + $signed({r[9], r});
      clip1 = (s < 11'sd0) ? 8'd0 : (s > 11'sd255) ? 8'd255 : s[7:0];
    end
  endfunction

  // Inverse-pass relative cycle
  wire [6:0] tq_icyc = tq_cyc - TQ_C_INV;
  wire tq_ipass = tq_run && (tq_cyc >= TQ_C_INV);

  // ---------------------------------------------------------------------------------------
  // Dequantization: DC jobs at 38 (Cb), 39 (luma), 40 (Cr); inverse pass at T + 1 .. T + 24
  wire tq_dq_ipass = tq_ipass && (tq_icyc >= 7'd1) && (tq_icyc <= 7'd24);
  wire [6:0] tq_dq_e7 = tq_icyc - 7'd1;
  wire tq_dq_jcb = tq_run && (tq_cyc == TQ_C_DQCB);
  wire tq_dq_jy = tq_run && (tq_cyc == TQ_C_DQY);
  wire tq_dq_jcr = tq_run && (tq_cyc == TQ_C_DQCR);
  wire tq_dq_in = tq_dq_ipass || tq_dq_jcb || tq_dq_jy || tq_dq_jcr;
  wire tq_dq_chr = tq_dq_ipass ? tq_dq_e7[4] : !tq_dq_jy;
  wire [1:0] tq_dq_mode = tq_dq_ipass ? DQ_4X4 : tq_dq_jy ? DQ_LDC : DQ_CDC;
  wire [4:0]   tq_dq_sbin  = tq_dq_ipass ? tq_dq_e7[4:0] :
                             tq_dq_jy ? SB_DQ_Y : tq_dq_jcb ? SB_DQ_CB : SB_DQ_CR;
  reg [287:0] tq_dq_din;
  integer kd;
  always @* begin
    for (kd = 0; kd < 16; kd = kd + 1) begin
      if (tq_dq_ipass) begin
        tq_dq_din[kd*18 +: 18] = {{6{tq_ls_rdata[kd*12+11]}}, tq_ls_rdata[kd*12 +: 12]};
      end else if (tq_dq_jy) begin
        tq_dq_din[kd*18 +: 18] = tq_had4_dout[kd*20 +: 18];
      end else if (kd < 4) begin
        tq_dq_din[kd*18 +: 18] = tq_had2_dout[kd*18 +: 18];
      end else begin
        tq_dq_din[kd*18 +: 18] = 18'd0;
      end
    end
  end

  wire         tq_dq_valid;
  wire [287:0] tq_dq_dout;
  wire [  4:0] tq_dq_sb;

  fv_tq_dequant #(
    .IW  (18),
    .OW  (18),
    .SB_W(5)
  ) u_dequant (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_dq_in),
    .tq_in_coef  (tq_dq_din),
    .tq_in_q6    (tq_dq_chr ? tq_q6_c : tq_q6_y),
    .tq_in_r6    (tq_dq_chr ? tq_r6_c : tq_r6_y),
    .tq_in_mode  (tq_dq_mode),
    .tq_in_sb    (tq_dq_sbin),
    .tq_out_valid(tq_dq_valid),
    .tq_out_coef (tq_dq_dout),
    .tq_out_sb   (tq_dq_sb)
  );

  // Dequantized DC values
  reg     [17:0] tq_dcy_q[0:15];
  reg     [17:0] tq_dcc_q[ 0:7];  // Cb 0..3, Cr 4..7
  integer        kx;
  always @(posedge clk) begin
    if (tq_dq_valid && (tq_dq_sb == SB_DQ_Y)) begin
      for (kx = 0; kx < 16; kx = kx + 1) begin
        tq_dcy_q[kx] <= tq_dq_dout[kx*18 +: 18];
      end
    end
    if (tq_dq_valid && ((tq_dq_sb == SB_DQ_CB) || (tq_dq_sb == SB_DQ_CR))) begin
      for (kx = 0; kx < 4; kx = kx + 1) begin
        tq_dcc_q[{tq_dq_sb == SB_DQ_CR, kx[1:0]}] <= tq_dq_dout[kx*18 +: 18];
      end
    end
  end

  // DC substitution and inverse transform (blocks of the inverse pass only)
  wire         tq_inv_in = tq_dq_valid && (tq_dq_sb < 5'd24);
  wire [  2:0] tq_inv_ci = {tq_dq_sb[1], tq_dq_sb[2], tq_dq_sb[0]};
  wire         tq_inv_dcs = tq_dq_sb[4] || tq_i16;
  wire [ 17:0] tq_inv_dc = tq_dq_sb[4] ? tq_dcc_q[tq_inv_ci] : tq_dcy_q[tq_dq_sb[3:0]];
  wire [287:0] tq_inv_din = {tq_dq_dout[287:18], tq_inv_dcs ? tq_inv_dc : tq_dq_dout[17:0]};
  wire         tq_inv_valid;
  wire [255:0] tq_inv_res;
  wire [  4:0] tq_inv_e;

  fv_tq_inv4 #(
    .IW  (18),
    .SB_W(5)
  ) u_inv4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_inv_in),
    .tq_in_coef  (tq_inv_din),
    .tq_in_sb    (tq_dq_sb),
    .tq_out_valid(tq_inv_valid),
    .tq_out_res  (tq_inv_res),
    .tq_out_sb   (tq_inv_e)
  );

  // Residual strips (two buffers of four blocks, 10 bits saturated per sample: Clip1 of
  // pred + r is unchanged by the saturation since pred lies in 0..255)
  reg     [159:0] tq_ires_q   [0:7];
  reg     [159:0] tq_ires_sat;
  integer         ks;
  always @* begin : p_sat
    reg [15:0] r;
    for (ks = 0; ks < 16; ks = ks + 1) begin
      r = tq_inv_res[ks*16 +: 16];
      if ((r[15:9] == 7'h00) || (r[15:9] == 7'h7f)) begin
        tq_ires_sat[ks*10 +: 10] = r[9:0];
      end else begin
        tq_ires_sat[ks*10 +: 10] = r[15] ? 10'h200 : 10'h1ff;
      end
    end
  end
  always @(posedge clk) begin
    if (tq_inv_valid) begin
      tq_ires_q[tq_inv_e[2:0]] <= tq_ires_sat;
    end
  end

  // Prediction strip (or source for I_PCM): words read at T + 7 + 4s + k, data at T + 8 + ...
  reg  [127:0] tq_pst_q                                                      [0:3];
  wire         tq_pcap = tq_ipass && (tq_icyc >= 7'd8) && (tq_icyc <= 7'd31);
  wire [  6:0] tq_pcap_i7 = tq_icyc - 7'd8;
  always @(posedge clk) begin
    if (tq_pcap) begin
      tq_pst_q[tq_pcap_i7[1:0]] <= tq_dec_pcm ? tq_src_rdata : tq_pred_rdata;
    end
  end

  // Reconstruction of strip s at T + 12 + 4s
  wire tq_rec = tq_ipass && (tq_icyc >= 7'd12) && (tq_icyc <= 7'd32) && (tq_icyc[1:0] == 2'b00);
  wire [6:0] tq_rec_s7 = tq_icyc - 7'd12;
  wire [2:0] tq_rec_s = tq_rec_s7[4:2];
  reg [127:0] tq_rec_w[0:3];
  integer kr;
  integer kk;
  always @* begin : p_rec
    reg [2:0] rb;
    reg [9:0] rv;
    reg [7:0] pv;
    reg [2:0] bsel;
    reg [3:0] el;
    for (kk = 0; kk < 4; kk = kk + 1) begin
      for (kr = 0; kr < 16; kr = kr + 1) begin
        if (tq_rec_s < 3'd4) begin
          // luma: word kk (row), lane kr: block kr / 4, element 4 kk + kr % 4
          pv   = tq_pst_q[kk][kr*8 +: 8];
          bsel = {tq_rec_s[0], kr[3:2]};
          el   = {kk[1:0], kr[1:0]};
        end else begin
          // chroma row kk: byte kr = 2x + comp; x = kr / 2
          pv   = tq_pst_q[{kr[0], kk[1]}][{kk[0], kr[3:1], 3'b000} +: 8];
          bsel = {tq_rec_s[0], kr[0], kr[3]};
          el   = {kk[1:0], kr[2:1]};
        end
        rb = bsel;
        rv = tq_dec_pcm ? 10'd0 : tq_ires_q[rb][{1'b0, el, 3'b000} + {3'b000, el, 1'b0} +: 10];
        tq_rec_w[kk][kr*8 +: 8] = clip1(pv, rv);
      end
    end
  end

  reg     [127:0] tq_ost_q[0:3];
  integer         ko;
  always @(posedge clk) begin
    if (tq_rec) begin
      for (ko = 0; ko < 4; ko = ko + 1) begin
        tq_ost_q[ko] <= tq_rec_w[ko];
      end
    end
  end

  // dbf buffer writes at T + 13 .. T + 36: word j = 4s + k
  wire [6:0] tq_dw_j7 = tq_icyc - 7'd13;
  assign tq_dw_en = tq_ipass && (tq_icyc >= 7'd13) && (tq_icyc <= 7'd36);
  assign tq_dw_j  = tq_dw_j7[4:0];
  assign tq_dw_d  = tq_ost_q[tq_dw_j[1:0]];

  // Reconstructed edges
  reg     [127:0] tq_eby_q;
  reg     [127:0] tq_ery_q;
  reg     [ 63:0] tq_ebcb_q;
  reg     [ 63:0] tq_ebcr_q;
  reg     [ 63:0] tq_ercb_q;
  reg     [ 63:0] tq_ercr_q;
  integer         kg;
  always @(posedge clk) begin
    if (tq_dw_en && !tq_dw_j[4]) begin
      tq_ery_q[{tq_dw_j[3:0], 3'b000} +: 8] <= tq_dw_d[127:120];
      if (tq_dw_j[3:0] == 4'd15) tq_eby_q <= tq_dw_d;
    end
    if (tq_dw_en && tq_dw_j[4]) begin
      tq_ercb_q[{tq_dw_j[2:0], 3'b000} +: 8] <= tq_dw_d[119:112];
      tq_ercr_q[{tq_dw_j[2:0], 3'b000} +: 8] <= tq_dw_d[127:120];
      if (tq_dw_j[2:0] == 3'd7) begin
        for (kg = 0; kg < 8; kg = kg + 1) begin
          tq_ebcb_q[kg*8 +: 8] <= tq_dw_d[kg*16 +: 8];
          tq_ebcr_q[kg*8 +: 8] <= tq_dw_d[kg*16+8 +: 8];
        end
      end
    end
  end

  assign tq_pw_en  = tq_pcap && tq_dec_pcm;
  assign tq_pw_idx = tq_pcap_i7[4:0];

  // Index bits above the used range of the schedule arithmetic
  wire tq_inv_unused = &{1'b0, tq_dq_e7[6:5], tq_inv_e[4:3], tq_pcap_i7[6:5], tq_rec_s7[6:5],
                         tq_rec_s7[1:0], tq_dw_j7[6:5]};

  assign tq_edge_by  = tq_eby_q;
  assign tq_edge_ry  = tq_ery_q;
  assign tq_edge_bcb = tq_ebcb_q;
  assign tq_edge_bcr = tq_ebcr_q;
  assign tq_edge_rcb = tq_ercb_q;
  assign tq_edge_rcr = tq_ercr_q;

endmodule
