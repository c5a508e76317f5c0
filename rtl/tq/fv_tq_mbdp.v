// fv_tq_mbdp: datapath of fv_tq_mb on a fixed per-MB schedule (doc/tq.rst, MB schedule).
// Function: holds the md and mc input buffers (fv_ram_1r1w, half as the address MSB) and the
//   level store; forward pass (cycles 0..37): residual rows, 4x4 block emission from strip
//   registers, fv_tq_fwd4, fv_tq_quant of the 24 AC/4x4 blocks and of the luma DC (fv_tq_had4)
//   and chroma DC (fv_tq_had2) blocks, fv_tq_bits per block; copy of the levels in zig-zag
//   order into vlc's buffer (cycles 12..66); decision by fv_tq_bound (cycle 46); DC inverse
//   transforms and scaling (35..42); inverse pass (67..103): dequant, DC substitution,
//   fv_tq_inv4, Clip1(pred + r) per strip (the source for I_PCM) in fv_tq_mbinv, writes of
//   dbf's buffer and of the PCM samples into vlc's buffer, and the reconstructed edges.
// Latency: every event sits at a fixed cycle of tq_cyc (TQ_C_* below); tq_cyc runs 0..104 while
//   tq_run is high. The MB fields must be stable while tq_run is high.
// Handshakes: none (the caller owns the halves for the whole run); buffer write ports follow
//   the stage handoff rules of doc/interfaces.rst.
// Reset: rst_n clears the valid pipelines of the submodules and the decision event; data
//   registers load with enables.
module fv_tq_mbdp #(
  parameter integer MDB_AW  = 6,  // md to tq buffer word address (FV_MDB_AW)
  parameter integer SRCW_AW = 5,  // FV_SRCW word address (FV_SRCW_AW)
  parameter integer TVB_AW  = 6,  // tq to vlc buffer word address (FV_TVB_AW)
  parameter integer TDB_AW  = 5   // tq to dbf buffer word address (FV_TDB_AW)
) (
  // Clock and reset
  input  wire               clk,             // clock
  input  wire               rst_n,           // reset, active low, asynchronous
  // Schedule
  input  wire               tq_run,          // an MB is being processed
  input  wire [        6:0] tq_cyc,          // cycle of the MB schedule, 0..104
  // MB fields, stable while tq_run is high
  input  wire [        3:0] tq_mbk,          // decided kind FV_MBK_*
  input  wire [        1:0] tq_ft,           // frame type
  input  wire [        5:0] tq_qp,           // QP_row
  input  wire [        4:0] tq_cqpo,         // chroma_qp_index_offset of the frame
  input  wire               tq_carrier,      // the MB is its row's carrier
  input  wire [        1:0] tq_pt,           // partition type
  input  wire [        7:0] tq_pd,           // prediction directions
  input  wire [      239:0] tq_mvd,          // MVD elements
  input  wire [       63:0] tq_i4c,          // coded Intra4x4 modes
  input  wire [        1:0] tq_cim,          // intra chroma mode
  input  wire [        1:0] tq_i16m,         // Intra16x16 mode
  input  wire               tq_md_half,      // md buffer half being read
  input  wire               tq_mc_half,      // mc buffer half being read
  // md to tq buffer write port
  input  wire               md_tq_wr_en,     // write strobe
  input  wire               md_tq_wr_half,   // half
  input  wire [ MDB_AW-1:0] md_tq_wr_addr,   // word, FV_MDB map
  input  wire [      127:0] md_tq_wr_data,   // data
  // mc to tq buffer write port
  input  wire               mc_tq_wr_en,     // write strobe
  input  wire               mc_tq_wr_half,   // half
  input  wire [SRCW_AW-1:0] mc_tq_wr_addr,   // word, FV_SRCW layout
  input  wire [      127:0] mc_tq_wr_data,   // data
  // vlc buffer writes (half chosen by the caller)
  output wire               tq_tvb_wr_en,    // write strobe
  output wire [ TVB_AW-1:0] tq_tvb_wr_addr,  // word, FV_TVB map
  output wire [      127:0] tq_tvb_wr_data,  // data
  // dbf buffer writes (half chosen by the caller)
  output wire               tq_tdb_wr_en,    // write strobe
  output wire [ TDB_AW-1:0] tq_tdb_wr_addr,  // word, FV_TDB map
  output wire [      127:0] tq_tdb_wr_data,  // data
  // Decision (valid from the cycle after tq_dec_valid to the end of the MB)
  output wire               tq_dec_valid,    // event at cycle TQ_C_DEC
  output wire               tq_dec_pcm,      // I_PCM fallback (or I_PCM decided)
  output wire [        5:0] tq_dec_cbp,      // coded_block_pattern
  output wire [        3:0] tq_dec_mbk,      // kind after the carrier conversion
  output wire [        1:0] tq_dec_pt,       // partition type after the conversion
  output wire [        7:0] tq_dec_pd,       // prediction directions after the conversion
  // Per-block total_coeff, FV_CBLK_* order (5 bits each), valid after the decision
  output wire [   27*5-1:0] tq_nnz,          // TotalCoeff of the levels
  // Reconstructed edges, valid at the end of the MB
  output wire [      127:0] tq_edge_by,      // luma bottom row
  output wire [      127:0] tq_edge_ry,      // luma right column, top down
  output wire [       63:0] tq_edge_bcb,     // Cb bottom row
  output wire [       63:0] tq_edge_bcr,     // Cr bottom row
  output wire [       63:0] tq_edge_rcb,     // Cb right column
  output wire [       63:0] tq_edge_rcr      // Cr right column
);

  `include "fv_defs.vh"

  // Schedule (cycles of tq_cyc)
  localparam [6:0] TQ_C_FRD_END = 7'd23;  // forward reads 0..23
  localparam [6:0] TQ_C_EMIT0 = 7'd5;  // block emission 5..28
  localparam [6:0] TQ_C_HAD4F = 7'd28;  // luma DC Hadamard in
  localparam [6:0] TQ_C_HAD2CB = 7'd31;  // Cb DC Hadamard in
  localparam [6:0] TQ_C_HAD2CR = 7'd32;  // Cr DC Hadamard in
  localparam [6:0] TQ_C_QYDC = 7'd32;  // luma DC block quantized
  localparam [6:0] TQ_C_QCB = 7'd33;  // Cb DC block quantized
  localparam [6:0] TQ_C_QCR = 7'd34;  // Cr DC block quantized
  localparam [6:0] TQ_C_HAD4I = 7'd35;  // luma DC inverse Hadamard in
  localparam [6:0] TQ_C_HAD2ICB = 7'd36;  // Cb DC inverse Hadamard in
  localparam [6:0] TQ_C_HAD2ICR = 7'd37;  // Cr DC inverse Hadamard in
  localparam [6:0] TQ_C_COPY0 = 7'd12;  // level store read for the copy: 12 + 2k
  localparam [6:0] TQ_C_COPYW0 = 7'd13;  // vlc buffer writes 13..66
  localparam [6:0] TQ_C_COPYWE = 7'd66;
  localparam [6:0] TQ_C_FIN = 7'd45;  // all block bounds presented
  localparam [6:0] TQ_C_INV = 7'd67;  // inverse pass base T
  localparam [1:0] KIND_16 = 2'd0;
  localparam [1:0] KIND_15 = 2'd1;
  localparam [1:0] KIND_CDC = 2'd2;
  localparam [31:0] CBLK_YDC_U = FV_CBLK_YDC;
  localparam [31:0] CBLK_CBDC_U = FV_CBLK_CBDC;
  localparam [31:0] CBLK_CRDC_U = FV_CBLK_CRDC;
  localparam [4:0] CBLK_YDC = CBLK_YDC_U[4:0];
  localparam [4:0] CBLK_CBDC = CBLK_CBDC_U[4:0];
  localparam [4:0] CBLK_CRDC = CBLK_CRDC_U[4:0];

  // Frame zig-zag scan: raster position of scan index i (Table 8-13)
  localparam [63:0] ZIGZAG = {
    4'd15,
    4'd14,
    4'd11,
    4'd7,
    4'd10,
    4'd13,
    4'd12,
    4'd9,
    4'd6,
    4'd3,
    4'd2,
    4'd5,
    4'd8,
    4'd4,
    4'd1,
    4'd0
  };

  // Word of strip-order index i (0..23): luma strips s = 0..3 read rows 4s..4s+3; chroma
  // strips 4 and 5 read Cb rows, Cb rows, Cr rows, Cr rows (words 16, 17, 20, 21 / 18, 19,
  // 22, 23), so that a chroma strip holds Cb and Cr rows 0..3 or 4..7
  function automatic [4:0] strip_word;
    input [4:0] i;
    begin
      if (i < 5'd16) begin
        strip_word = i;
      end else begin
        strip_word = {2'b10, i[1], i[2], i[0]};
      end
    end
  endfunction

  // Coefficient block number of emission index e: luma raster (x = e % 4, y = e / 4) to
  // luma4x4BlkIdx; chroma strips Cb0 Cb1 Cr0 Cr1, Cb2 Cb3 Cr2 Cr3
  function automatic [4:0] cblk_of;
    input [4:0] e;
    begin
      if (e < 5'd16) begin
        cblk_of = {1'b0, e[3], e[1], e[2], e[0]};
      end else begin
        cblk_of = (e[1] ? 5'd23 : 5'd19) + {3'd0, e[2], e[0]};
      end
    end
  endfunction


  // ---------------------------------------------------------------------------------------
  // MB-level decode
  wire       tq_intra = (tq_mbk == FV_MBK_I4) || (tq_mbk == FV_MBK_I16) || (tq_mbk == FV_MBK_IPCM);
  wire       tq_i16 = (tq_mbk == FV_MBK_I16);
  wire       tq_skip = (tq_mbk == FV_MBK_P_SKIP) || (tq_mbk == FV_MBK_B_SKIP);
  wire [3:0] tq_q6_y_t;
  wire [2:0] tq_r6_y_t;
  wire [3:0] tq_q6_c_t;
  wire [2:0] tq_r6_c_t;
  wire [5:0] tq_qpc_unused;
  reg  [3:0] tq_q6_y;
  reg  [2:0] tq_r6_y;
  reg  [3:0] tq_q6_c;
  reg  [2:0] tq_r6_c;

  fv_tq_qp_tab u_qp_tab (
    .tq_qp  (tq_qp),
    .tq_cqpo(tq_cqpo),
    .tq_q6_y(tq_q6_y_t),
    .tq_r6_y(tq_r6_y_t),
    .tq_qpc (tq_qpc_unused),
    .tq_q6_c(tq_q6_c_t),
    .tq_r6_c(tq_r6_c_t)
  );

  // The QP tables sit behind the frame-table multiplexer; their outputs are registered at the
  // MB's cycle 0 so that the quantizer's multiplier starts from a register. The first block
  // reaches the quantizer at TQ_C_EMIT0 and the scaling at TQ_C_DQCB, both later.
  always @(posedge clk) begin
    if (tq_run && (tq_cyc == 7'd0)) begin
      tq_q6_y <= tq_q6_y_t;
      tq_r6_y <= tq_r6_y_t;
      tq_q6_c <= tq_q6_c_t;
      tq_r6_c <= tq_r6_c_t;
    end
  end

  // Inverse-pass relative cycle
  wire [  6:0] tq_icyc = tq_cyc - TQ_C_INV;
  wire         tq_ipass = tq_run && (tq_cyc >= TQ_C_INV);

  // ---------------------------------------------------------------------------------------
  // Input buffers: source, intra prediction (md), inter prediction (mc)
  wire         tq_md_src_we = md_tq_wr_en && (md_tq_wr_addr < 6'd24);
  wire         tq_md_pred_we = md_tq_wr_en && (md_tq_wr_addr >= 6'd24);
  wire [  5:0] tq_md_pred_wa = md_tq_wr_addr - 6'd24;
  wire         tq_frd = tq_run && (tq_cyc <= TQ_C_FRD_END);
  wire         tq_ird = tq_ipass && (tq_icyc >= 7'd7) && (tq_icyc <= 7'd30);
  wire [  6:0] tq_ird_idx7 = tq_icyc - 7'd7;
  wire [  4:0] tq_rd_idx = tq_frd ? tq_cyc[4:0] : tq_ird_idx7[4:0];
  wire [  4:0] tq_rd_word = strip_word(tq_rd_idx);
  wire         tq_rd_en = tq_frd || tq_ird;
  wire [127:0] tq_src_rdata;
  wire [127:0] tq_ipred_rdata;
  wire [127:0] tq_mcp_rdata;
  wire         tq_wa_unused = tq_md_pred_wa[5];

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (64),
    .ADDR_W(6)
  ) u_src_ram (
    .clk    (clk),
    .wr_en  (tq_md_src_we),
    .wr_addr({md_tq_wr_half, md_tq_wr_addr[4:0]}),
    .wr_data(md_tq_wr_data),
    .rd_en  (tq_rd_en),
    .rd_addr({tq_md_half, tq_rd_word}),
    .rd_data(tq_src_rdata)
  );

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (64),
    .ADDR_W(6)
  ) u_ipred_ram (
    .clk    (clk),
    .wr_en  (tq_md_pred_we),
    .wr_addr({md_tq_wr_half, tq_md_pred_wa[4:0]}),
    .wr_data(md_tq_wr_data),
    .rd_en  (tq_rd_en && tq_intra),
    .rd_addr({tq_md_half, tq_rd_word}),
    .rd_data(tq_ipred_rdata)
  );

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (64),
    .ADDR_W(6)
  ) u_mcp_ram (
    .clk    (clk),
    .wr_en  (mc_tq_wr_en),
    .wr_addr({mc_tq_wr_half, mc_tq_wr_addr}),
    .wr_data(mc_tq_wr_data),
    .rd_en  (tq_rd_en && !tq_intra),
    .rd_addr({tq_mc_half, tq_rd_word}),
    .rd_data(tq_mcp_rdata)
  );

  wire    [127:0] tq_pred_rdata = tq_intra ? tq_ipred_rdata : tq_mcp_rdata;

  // ---------------------------------------------------------------------------------------
  // Forward pass: residual rows into two strip buffers of four words (9 bits per sample)
  reg     [143:0] tq_fres_q                                                 [0:7];
  wire    [  6:0] tq_fcap_idx7 = tq_cyc - 7'd1;
  wire    [  4:0] tq_fcap_idx = tq_fcap_idx7[4:0];
  wire            tq_fcap = tq_run && (tq_cyc >= 7'd1) && (tq_cyc <= 7'd24);
  reg     [143:0] tq_fres_row;
  integer         kf;
  always @* begin
    for (kf = 0; kf < 16; kf = kf + 1) begin
      tq_fres_row[kf*9 +: 9] = {1'b0, tq_src_rdata[kf*8 +: 8]} - {1'b0, tq_pred_rdata[kf*8 +: 8]};
    end
  end

  always @(posedge clk) begin
    if (tq_fcap) begin
      tq_fres_q[{tq_fcap_idx[2], tq_fcap_idx[1:0]}] <= tq_fres_row;
    end
  end

  // Block emission: block b of strip s at cycle 5 + 4s + b
  wire    [  6:0] tq_emit_e7 = tq_cyc - TQ_C_EMIT0;
  wire    [  4:0] tq_emit_e = tq_emit_e7[4:0];
  wire            tq_emit = tq_run && (tq_cyc >= TQ_C_EMIT0) && (tq_cyc <= 7'd28);
  reg     [143:0] tq_emit_blk;
  integer         ke;
  always @* begin : p_emit
    reg [1:0] b;
    reg [2:0] base;
    reg [2:0] wsel;
    reg [3:0] lane;
    reg [1:0] r;
    reg [1:0] c;
    b    = tq_emit_e[1:0];
    base = {tq_emit_e[2], 2'b00};
    for (ke = 0; ke < 16; ke = ke + 1) begin
      r = ke[3:2];
      c = ke[1:0];
      if (tq_emit_e < 5'd16) begin
        wsel = base + {1'b0, r};
        lane = {b, c};
      end else begin
        wsel = base + {1'b0, b[1], r[1]};
        lane = {r[0], b[0], c};
      end
      tq_emit_blk[ke*9 +: 9] = tq_fres_q[wsel][{1'b0, lane, 3'b000} + {4'b0000, lane} +: 9];
    end
  end

  reg         tq_emit_valid_s1;
  reg [143:0] tq_emit_blk_s1;
  reg [  4:0] tq_emit_e_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_emit_valid_s1 <= 1'b0;
    end else begin
      tq_emit_valid_s1 <= tq_emit;
    end
  end
  always @(posedge clk) begin
    if (tq_emit) begin
      tq_emit_blk_s1 <= tq_emit_blk;
      tq_emit_e_s1   <= tq_emit_e;
    end
  end

  // Forward transform
  wire         tq_fwd_valid;
  wire [239:0] tq_fwd_coef;
  wire [  4:0] tq_fwd_e;

  fv_tq_fwd4 #(
    .IW  (9),
    .SB_W(5)
  ) u_fwd4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_emit_valid_s1),
    .tq_in_res   (tq_emit_blk_s1),
    .tq_in_sb    (tq_emit_e_s1),
    .tq_out_valid(tq_fwd_valid),
    .tq_out_coef (tq_fwd_coef),
    .tq_out_sb   (tq_fwd_e)
  );

  // DC terms: luma WD[e] for e < 16, chroma DC c[comp][blk]
  reg  [14:0] tq_wd_q                                              [0:15];
  reg  [14:0] tq_cdc_q                                             [ 0:7];  // Cb 0..3, Cr 4..7
  wire [ 2:0] tq_cdc_idx = {tq_fwd_e[1], tq_fwd_e[2], tq_fwd_e[0]};
  always @(posedge clk) begin
    if (tq_fwd_valid && !tq_fwd_e[4]) begin
      tq_wd_q[tq_fwd_e[3:0]] <= tq_fwd_coef[14:0];
    end
    if (tq_fwd_valid && tq_fwd_e[4]) begin
      tq_cdc_q[tq_cdc_idx] <= tq_fwd_coef[14:0];
    end
  end

  // Hadamards: forward luma DC at 28, inverse at 35; chroma forward at 31, 32, inverse 36, 37
  wire         tq_had4_fwd = (tq_cyc == TQ_C_HAD4F);
  wire         tq_had4_in = tq_run && (tq_had4_fwd || (tq_cyc == TQ_C_HAD4I));
  wire [255:0] tq_had4_din;
  wire         tq_had4_valid;
  wire [319:0] tq_had4_dout;
  wire         tq_had4_sb_unused;
  wire         tq_q_valid;
  wire [255:0] tq_q_level;
  wire [  6:0] tq_q_sb;  // {cblk, kind}
  genvar gh;
  generate
    for (gh = 0; gh < 16; gh = gh + 1) begin : g_had4_in
      assign tq_had4_din[gh*16 +: 16] = tq_had4_fwd ? {tq_wd_q[gh][14], tq_wd_q[gh]} :
                                                      tq_q_level[gh*16 +: 16];
    end
  endgenerate

  fv_tq_had4 #(
    .IW  (16),
    .SB_W(1)
  ) u_had4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_had4_in),
    .tq_in_fwd   (tq_had4_fwd),
    .tq_in_data  (tq_had4_din),
    .tq_in_sb    (1'b0),
    .tq_out_valid(tq_had4_valid),
    .tq_out_data (tq_had4_dout),
    .tq_out_sb   (tq_had4_sb_unused)
  );

  wire tq_had2_fcb = (tq_cyc == TQ_C_HAD2CB);
  wire tq_had2_fcr = (tq_cyc == TQ_C_HAD2CR);
  wire tq_had2_fwd = tq_had2_fcb || tq_had2_fcr;
  wire tq_had2_in = tq_run && (tq_had2_fwd || (tq_cyc == TQ_C_HAD2ICB) || (tq_cyc == TQ_C_HAD2ICR));
  wire [63:0] tq_had2_din;
  wire tq_had2_valid;
  wire [71:0] tq_had2_dout;
  wire tq_had2_sb_unused;
  generate
    for (gh = 0; gh < 4; gh = gh + 1) begin : g_had2_in
      wire [14:0] dcw = tq_had2_fcb ? tq_cdc_q[gh] : tq_cdc_q[4+gh];
      assign tq_had2_din[gh*16 +: 16] = tq_had2_fwd ? {dcw[14], dcw} : tq_q_level[gh*16 +: 16];
    end
  endgenerate

  fv_tq_had2 #(
    .IW  (16),
    .SB_W(1)
  ) u_had2 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_had2_in),
    .tq_in_data  (tq_had2_din),
    .tq_in_sb    (1'b0),
    .tq_out_valid(tq_had2_valid),
    .tq_out_data (tq_had2_dout),
    .tq_out_sb   (tq_had2_sb_unused)
  );

  // ---------------------------------------------------------------------------------------
  // Quantization: 4x4/AC blocks from fwd4 (cycles 8..31), DC blocks at 32, 33, 34. The DC
  // cycle flags are registers, decoded one cycle ahead (tq_cyc advances by one every cycle of
  // a run, from 0 to past TQ_C_QCR): they select the 256-bit quantizer input and its QP, and a
  // decode of the schedule counter in front of that select and the multiplier exceeds the
  // 2 ns cycle.
  reg tq_q_ydc;  // cycle TQ_C_QYDC of a run
  reg tq_q_cb;  // cycle TQ_C_QCB
  reg tq_q_cr;  // cycle TQ_C_QCR

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_q_ydc <= 1'b0;
      tq_q_cb  <= 1'b0;
      tq_q_cr  <= 1'b0;
    end else begin
      tq_q_ydc <= tq_run && (tq_cyc == TQ_C_QYDC - 7'd1);
      tq_q_cb  <= tq_run && (tq_cyc == TQ_C_QCB - 7'd1);
      tq_q_cr  <= tq_run && (tq_cyc == TQ_C_QCR - 7'd1);
    end
  end

  wire            tq_q_in = tq_fwd_valid || tq_q_ydc || tq_q_cb || tq_q_cr;
  wire            tq_q_chroma = tq_fwd_valid ? tq_fwd_e[4] : !tq_q_ydc;
  reg     [255:0] tq_q_din;
  reg     [  6:0] tq_q_sbin;
  integer         kq;
  always @* begin
    for (kq = 0; kq < 16; kq = kq + 1) begin
      if (tq_fwd_valid) begin
        tq_q_din[kq*16 +: 16] = {tq_fwd_coef[kq*15+14], tq_fwd_coef[kq*15 +: 15]};
      end else if (tq_q_ydc) begin
        tq_q_din[kq*16 +: 16] = tq_had4_dout[kq*20 +: 16];
      end else if (kq < 4) begin
        tq_q_din[kq*16 +: 16] = tq_had2_dout[kq*18 +: 16];
      end else begin
        tq_q_din[kq*16 +: 16] = 16'd0;
      end
    end
    if (tq_fwd_valid) begin
      tq_q_sbin = {cblk_of(tq_fwd_e), (tq_fwd_e[4] || tq_i16) ? KIND_15 : KIND_16};
    end else if (tq_q_ydc) begin
      tq_q_sbin = {CBLK_YDC, KIND_16};
    end else begin
      tq_q_sbin = {tq_q_cb ? CBLK_CBDC : CBLK_CRDC, KIND_CDC};
    end
  end

  fv_tq_quant #(
    .IW  (16),
    .LW  (16),
    .SB_W(7)
  ) u_quant (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_q_in),
    .tq_in_coef  (tq_q_din),
    .tq_in_q6    (tq_q_chroma ? tq_q6_c : tq_q6_y),
    .tq_in_r6    (tq_q_chroma ? tq_r6_c : tq_r6_y),
    .tq_in_intra (tq_intra),
    .tq_in_dc    (!tq_fwd_valid),
    .tq_in_ac    (tq_fwd_valid && (tq_fwd_e[4] || tq_i16)),
    .tq_in_zero  (tq_skip || (tq_q_ydc && !tq_i16)),
    .tq_in_sb    (tq_q_sbin),
    .tq_out_valid(tq_q_valid),
    .tq_out_level(tq_q_level),
    .tq_out_sb   (tq_q_sb)
  );

  // ---------------------------------------------------------------------------------------
  // Level store: one word per coefficient block (12 bits per position, raster order)
  reg     [191:0] tq_ls_wdata;
  integer         kl;
  always @* begin
    for (kl = 0; kl < 16; kl = kl + 1) begin
      tq_ls_wdata[kl*12 +: 12] = tq_q_level[kl*16 +: 12];
    end
  end
  wire [6:0] tq_copy_k7 = tq_cyc - TQ_C_COPY0;
  wire [4:0] tq_copy_k = tq_copy_k7[5:1];
  wire tq_copy_rd = tq_run && (tq_cyc >= TQ_C_COPY0) && (tq_cyc <= 7'd64) && !tq_copy_k7[0];
  wire [4:0] tq_copy_cblk = (tq_copy_k < 5'd24) ? cblk_of(
    tq_copy_k
  ) : (tq_copy_k == 5'd24) ? CBLK_YDC : (tq_copy_k == 5'd25) ? CBLK_CBDC : CBLK_CRDC;
  wire tq_ls_ird = tq_ipass && (tq_icyc <= 7'd23);
  wire [4:0] tq_ls_raddr = tq_ls_ird ? cblk_of(tq_icyc[4:0]) : tq_copy_cblk;
  wire [191:0] tq_ls_rdata;

  fv_ram_1r1w #(
    .WIDTH (192),
    .DEPTH (27),
    .ADDR_W(5)
  ) u_level_ram (
    .clk    (clk),
    .wr_en  (tq_q_valid),
    .wr_addr(tq_q_sb[6:2]),
    .wr_data(tq_ls_wdata),
    .rd_en  (tq_copy_rd || tq_ls_ird),
    .rd_addr(tq_ls_raddr),
    .rd_data(tq_ls_rdata)
  );

  // Copy to vlc's buffer in scan order: word 2b + c holds scan indices 8c..8c+7
  wire [6:0] tq_cw_j7 = tq_cyc - TQ_C_COPYW0;
  wire tq_cw_en = tq_run && (tq_cyc >= TQ_C_COPYW0) && (tq_cyc <= TQ_C_COPYWE);
  wire [4:0] tq_cw_k = tq_cw_j7[5:1];
  wire [4:0] tq_cw_cblk = (tq_cw_k < 5'd24) ? cblk_of(
    tq_cw_k
  ) : (tq_cw_k == 5'd24) ? CBLK_YDC : (tq_cw_k == 5'd25) ? CBLK_CBDC : CBLK_CRDC;
  wire tq_cw_cdc = (tq_cw_cblk == CBLK_CBDC) || (tq_cw_cblk == CBLK_CRDC);
  reg [127:0] tq_cw_data;
  integer kc;
  always @* begin : p_copy
    reg [3:0] si;
    reg [3:0] pos;
    for (kc = 0; kc < 8; kc = kc + 1) begin
      si = {tq_cw_j7[0], kc[2:0]};
      pos = tq_cw_cdc ? si : ZIGZAG[{si, 2'b00} +: 4];
      tq_cw_data[kc*16 +: 16] = {
        {4{tq_ls_rdata[{1'b0, pos, 3'b000} + {2'b00, pos, 2'b00} + 8'd11]}},
        tq_ls_rdata[{1'b0, pos, 3'b000} + {2'b00, pos, 2'b00} +: 12]
      };
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block bounds: levels in coding order
  reg     [255:0] tq_b_din;
  integer         kb;
  always @* begin : p_bits_in
    reg [3:0] pos;
    for (kb = 0; kb < 16; kb = kb + 1) begin
      pos = 4'd0;
      if (tq_q_sb[1:0] == KIND_CDC) begin
        tq_b_din[kb*16 +: 16] = (kb < 4) ? tq_q_level[kb*16 +: 16] : 16'd0;
      end else if (tq_q_sb[1:0] == KIND_15) begin
        pos                   = ZIGZAG[((kb + 1) % 16)*4 +: 4];
        tq_b_din[kb*16 +: 16] = (kb < 15) ? tq_q_level[{pos, 4'b0000} +: 16] : 16'd0;
      end else begin
        pos                   = ZIGZAG[kb*4 +: 4];
        tq_b_din[kb*16 +: 16] = tq_q_level[{pos, 4'b0000} +: 16];
      end
    end
  end

  wire       tq_b_valid;
  wire [9:0] tq_b_bits;
  wire [4:0] tq_b_tc;
  wire [4:0] tq_b_cblk;

  fv_tq_bits #(
    .LW  (16),
    .SB_W(5)
  ) u_bits (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (tq_q_valid),
    .tq_in_level (tq_b_din),
    .tq_in_kind  (tq_q_sb[1:0]),
    .tq_in_sb    (tq_q_sb[6:2]),
    .tq_out_valid(tq_b_valid),
    .tq_out_bits (tq_b_bits),
    .tq_out_tc   (tq_b_tc),
    .tq_out_sb   (tq_b_cblk)
  );

  wire [15:0] tq_dec_bits_unused;
  reg  [ 4:0] tq_tc_q            [0:26];
  always @(posedge clk) begin
    if (tq_b_valid) begin
      tq_tc_q[tq_b_cblk] <= tq_b_tc;
    end
  end

  fv_tq_bound u_bound (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_start    (tq_run && (tq_cyc == 7'd0)),
    .tq_mbk      (tq_mbk),
    .tq_ft       (tq_ft),
    .tq_pt       (tq_pt),
    .tq_pd       (tq_pd),
    .tq_mvd      (tq_mvd),
    .tq_i4c      (tq_i4c),
    .tq_cim      (tq_cim),
    .tq_i16m     (tq_i16m),
    .tq_carrier  (tq_carrier),
    .tq_blk_valid(tq_b_valid),
    .tq_blk_cblk (tq_b_cblk),
    .tq_blk_bits (tq_b_bits),
    .tq_blk_tc   (tq_b_tc),
    .tq_fin      (tq_run && (tq_cyc == TQ_C_FIN)),
    .tq_dec_valid(tq_dec_valid),
    .tq_dec_pcm  (tq_dec_pcm),
    .tq_dec_cbp  (tq_dec_cbp),
    .tq_dec_mbk  (tq_dec_mbk),
    .tq_dec_pt   (tq_dec_pt),
    .tq_dec_pd   (tq_dec_pd),
    .tq_dec_bits (tq_dec_bits_unused)
  );

  // ---------------------------------------------------------------------------------------
  // Inverse pass and the DC scaling jobs
  wire         tq_pw_en;
  wire [  4:0] tq_pw_idx;
  wire         tq_dw_en;
  wire [  4:0] tq_dw_j;
  wire [127:0] tq_dw_d;

  fv_tq_mbinv u_inv (
    .clk          (clk),
    .rst_n        (rst_n),
    .tq_run       (tq_run),
    .tq_cyc       (tq_cyc),
    .tq_i16       (tq_i16),
    .tq_q6_y      (tq_q6_y),
    .tq_r6_y      (tq_r6_y),
    .tq_q6_c      (tq_q6_c),
    .tq_r6_c      (tq_r6_c),
    .tq_dec_pcm   (tq_dec_pcm),
    .tq_ls_rdata  (tq_ls_rdata),
    .tq_had4_dout (tq_had4_dout),
    .tq_had2_dout (tq_had2_dout),
    .tq_src_rdata (tq_src_rdata),
    .tq_pred_rdata(tq_pred_rdata),
    .tq_pw_en     (tq_pw_en),
    .tq_pw_idx    (tq_pw_idx),
    .tq_dw_en     (tq_dw_en),
    .tq_dw_j      (tq_dw_j),
    .tq_dw_d      (tq_dw_d),
    .tq_edge_by   (tq_edge_by),
    .tq_edge_ry   (tq_edge_ry),
    .tq_edge_bcb  (tq_edge_bcb),
    .tq_edge_bcr  (tq_edge_bcr),
    .tq_edge_rcb  (tq_edge_rcb),
    .tq_edge_rcr  (tq_edge_rcr)
  );

  // vlc buffer: level copy, then the PCM samples (source words at their FV_SRCW addresses)
  assign tq_tvb_wr_en   = tq_cw_en || tq_pw_en;
  assign tq_tvb_wr_addr = tq_cw_en ? {tq_cw_cblk, tq_cw_j7[0]} : {1'b0, strip_word(tq_pw_idx)};
  assign tq_tvb_wr_data = tq_cw_en ? tq_cw_data : tq_src_rdata;
  assign tq_tdb_wr_en   = tq_dw_en;
  assign tq_tdb_wr_addr = tq_dw_j;
  assign tq_tdb_wr_data = tq_dw_d;

  genvar gn;
  generate
    for (gn = 0; gn < 27; gn = gn + 1) begin : g_nnz
      assign tq_nnz[gn*5 +: 5] = tq_tc_q[gn];
    end
  endgenerate

  // Index bits above the used range of the schedule arithmetic, and unused valids (the
  // fixed schedule already knows when each pipeline output is valid)
  wire tq_sched_unused = &{1'b0, tq_ird_idx7[6:5], tq_fcap_idx7[6:5], tq_fcap_idx[4:3],
                           tq_emit_e7[6:5], tq_copy_k7[6], tq_had4_valid, tq_had2_valid,
                           tq_cw_j7[6], tq_dec_bits_unused, tq_had4_sb_unused,
                           tq_had2_sb_unused, tq_qpc_unused, tq_wa_unused};

endmodule
