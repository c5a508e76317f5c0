// fv_dbf_filt: edge filtering of one MB on a block register array (doc/dbf.rst, filter).
// Function: holds the MB's 4x4 blocks (luma 4x4, Cb and Cr 2x2 each), the left MB's column
//   of blocks and the top MB's row of blocks, loaded row by row through the load ports. On
//   dbk_start it forms the thresholds (fv_dbf_par, three cycles), then runs 48 steps of one
//   4-line edge segment each: luma vertical edges x = 0, 4, 8, 12 (four segments each, top
//   down), Cb/Cr vertical edges x = 0, 4, luma horizontal edges y = 0, 4, 8, 12 (segments left
//   to right), Cb/Cr horizontal edges y = 0, 4. A step reads the p and q blocks, filters four
//   lines (fv_dbf_line) and writes the changed samples back three cycles later; steps that
//   touch the same block are four steps apart, so no step reads a block with a write pending.
//   Luma steps compute bS (fv_dbf_bs) and keep it; chroma steps reuse the bS of the luma edge
//   2e (chroma lines 2i, 2i + 1 of a segment take luma segment 2k + i).
// Latency: dbk_done pulses 3 + 48 + 3 = 54 cycles after dbk_start; the read ports show the
//   filtered samples from the cycle after dbk_done until the next load.
// Handshakes: dbk_start only while dbk_busy is low; loads only while dbk_busy is low.
// Reset: rst_n resets the step control; the block array and pipelines load with enables.
module fv_dbf_filt (
  // Clock and reset
  input  wire            clk,               // clock
  input  wire            rst_n,             // reset, active low, async
  // Load ports (one 16-byte word of the FV_TDB map layout each)
  input  wire            dbk_ld_cur_en,     // load a row of the current MB
  input  wire [     4:0] dbk_ld_cur_row,    // word: luma row 0..15, CbCr row 16..23
  input  wire [   127:0] dbk_ld_cur_data,   // the word
  input  wire            dbk_ld_left_en,    // load a row of the left MB (same word map)
  input  wire [     4:0] dbk_ld_left_row,   // word 0..23 (luma bytes 12..15, CbCr bytes 8..15)
  input  wire [   127:0] dbk_ld_left_data,  // the word
  input  wire            dbk_ld_top_en,     // load a row of the top MB
  input  wire [     2:0] dbk_ld_top_row,    // 0..3 luma rows 12..15, 4..5 CbCr rows 6..7
  input  wire [   127:0] dbk_ld_top_data,   // the word
  // MB parameters (stable from dbk_start to dbk_done)
  input  wire            dbk_fl,            // filterLeftMbEdgeFlag
  input  wire            dbk_ft,            // filterTopMbEdgeFlag
  input  wire            dbk_fi,            // filterInternalEdgesFlag
  input  wire [     5:0] dbk_qp_cur,        // qP of the MB (0 for I_PCM)
  input  wire [     5:0] dbk_qp_left,       // qP of the left MB
  input  wire [     5:0] dbk_qp_top,        // qP of the top MB
  input  wire [     4:0] dbk_cqpo,          // chroma_qp_index_offset
  input  wire [     3:0] dbk_aoff,          // slice_alpha_c0_offset_div2
  input  wire [     3:0] dbk_boff,          // slice_beta_offset_div2
  input  wire            dbk_intra_cur,     // the MB is intra
  input  wire            dbk_intra_left,    // the left MB is intra
  input  wire            dbk_intra_top,     // the top MB is intra
  input  wire [    15:0] dbk_nz_cur,        // bit 4 y4 + x4: block has non-zero coefficients
  input  wire [     3:0] dbk_nz_left,       // bit k: left MB block (12, 4k)
  input  wire [     3:0] dbk_nz_top,        // bit k: top MB block (4k, 12)
  input  wire [4*58-1:0] dbk_mot_cur,       // motion record of quadrant q at [58q +: 58]
  input  wire [2*58-1:0] dbk_mot_left,      // left MB quadrants 1 (slot 0) and 3 (slot 1)
  input  wire [2*58-1:0] dbk_mot_top,       // top MB quadrants 2 (slot 0) and 3 (slot 1)
  input  wire            dbk_sameref,       // the frame's L0 and L1 are one picture
  // Control
  input  wire            dbk_start,         // pulse: filter the loaded MB
  output wire            dbk_busy,          // filtering in progress
  output wire            dbk_done,          // pulse: filtering finished
  // Read ports (combinational, same word maps as the loads)
  input  wire [     4:0] dbk_rd_cur_row,    // word of the current MB
  output wire [   127:0] dbk_rd_cur_data,   // its samples
  input  wire [     4:0] dbk_rd_left_row,   // word of the left MB
  output wire [   127:0] dbk_rd_left_data,  // left samples in place, other bytes zero
  input  wire [     2:0] dbk_rd_top_row,    // word of the top MB
  output wire [   127:0] dbk_rd_top_data    // its samples (CbCr rows: the top blocks' rows)
);

  localparam integer NSTEP = 48;
  localparam integer CNT_W = 6;
  localparam [CNT_W-1:0] CNT_LAST = 6'd53;  // 3 threshold cycles, 48 steps, 3 drain cycles

  // ---------------------------------------------------------------- block array
  // Luma block (bx, by), bx and by in -1..3, at index 5 (by + 1) + bx + 1 (index 0 unused);
  // chroma block (bx, by) in -1..1 at 3 (by + 1) + bx + 1 (index 0 unused). Byte 4 r + c of a
  // block is its row r, column c.
  wire [25*128-1:0] dbk_lum_q;
  wire [ 9*128-1:0] dbk_cb_q;
  wire [ 9*128-1:0] dbk_cr_q;

  // ---------------------------------------------------------------- step control
  reg  [ CNT_W-1:0] dbk_cnt_q;
  reg               dbk_run_q;
  reg               dbk_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbk_cnt_q  <= {CNT_W{1'b0}};
      dbk_run_q  <= 1'b0;
      dbk_done_q <= 1'b0;
    end else begin
      dbk_done_q <= dbk_run_q && (dbk_cnt_q == CNT_LAST);
      if (dbk_start) begin
        dbk_run_q <= 1'b1;
        dbk_cnt_q <= {CNT_W{1'b0}};
      end else if (dbk_run_q) begin
        if (dbk_cnt_q == CNT_LAST) dbk_run_q <= 1'b0;
        dbk_cnt_q <= dbk_cnt_q + 6'd1;
      end
    end
  end

  assign dbk_busy = dbk_run_q;
  assign dbk_done = dbk_done_q;

  wire         dbk_par_en = dbk_start || (dbk_run_q && (dbk_cnt_q < 6'd2));

  wire [167:0] dbk_par;

  fv_dbf_par u_par (
    .clk        (clk),
    .dbp_en     (dbk_par_en),
    .dbp_qp_cur (dbk_qp_cur),
    .dbp_qp_left(dbk_qp_left),
    .dbp_qp_top (dbk_qp_top),
    .dbp_cqpo   (dbk_cqpo),
    .dbp_aoff   (dbk_aoff),
    .dbp_boff   (dbk_boff),
    .dbp_par    (dbk_par)
  );

  // ---------------------------------------------------------------- step decode (issue)
  // steps 0..15 luma V, 16..23 chroma V, 24..39 luma H, 40..47 chroma H; luma step: edge
  // e = s[3:2], segment k = s[1:0]; chroma step t: edge e = t[2], plane Cb/Cr = t[1], k = t[0].
  // The decode is formed from the next counter value and registered, so that the block
  // select of a step starts from registers.
  wire [CNT_W-1:0] dbk_cnt_nx = dbk_start ? {CNT_W{1'b0}} : (dbk_cnt_q + 6'd1);
  wire dbk_run_nx = dbk_start || (dbk_run_q && (dbk_cnt_q != CNT_LAST));
  wire [CNT_W-1:0] dbk_st_nx = dbk_cnt_nx - 6'd3;  // step 0..47 while issuing
  wire dbk_iss_nx = dbk_run_nx && (dbk_cnt_nx >= 6'd3) && (dbk_cnt_nx < 6'd3 + NSTEP[CNT_W-1:0]);
  wire [5:0] dbk_sl_nx = (dbk_st_nx >= 6'd24) ? dbk_st_nx - 6'd24 : dbk_st_nx;
  wire dbk_dir_nx = (dbk_st_nx >= 6'd24);
  wire dbk_chr_nx = (dbk_sl_nx >= 6'd16);
  wire [2:0] dbk_sc_nx = dbk_sl_nx[2:0];  // chroma: t = sl - 16 in bits [2:0]
  wire [1:0] dbk_e_nx = dbk_chr_nx ? {1'b0, dbk_sc_nx[2]} : dbk_sl_nx[3:2];
  wire [1:0] dbk_k_nx = dbk_chr_nx ? {1'b0, dbk_sc_nx[0]} : dbk_sl_nx[1:0];
  // block coordinates + 1 (0..4 luma, 0..2 chroma)
  wire [2:0] dbk_qx1 = {1'b0, (dbk_dir_nx ? dbk_k_nx : dbk_e_nx)} + 3'd1;
  wire [2:0] dbk_qy1 = {1'b0, (dbk_dir_nx ? dbk_e_nx : dbk_k_nx)} + 3'd1;
  wire [2:0] dbk_px1 = dbk_dir_nx ? dbk_qx1 : dbk_qx1 - 3'd1;
  wire [2:0] dbk_py1 = dbk_dir_nx ? dbk_qy1 - 3'd1 : dbk_qy1;
  // block index: 5 (y + 1) + x + 1 (luma), 3 (y + 1) + x + 1 (chroma)
  wire [4:0] dbk_pi_nx = dbk_chr_nx ?
    ({2'b0, dbk_py1} + {1'b0, dbk_py1, 1'b0} + {2'b0, dbk_px1}) :
    ({2'b0, dbk_py1} + {dbk_py1, 2'b0} + {2'b0, dbk_px1});
  wire [4:0] dbk_qi_nx = dbk_chr_nx ?
    ({2'b0, dbk_qy1} + {1'b0, dbk_qy1, 1'b0} + {2'b0, dbk_qx1}) :
    ({2'b0, dbk_qy1} + {dbk_qy1, 2'b0} + {2'b0, dbk_qx1});

  reg dbk_iss_q;  // a step issues in this cycle
  reg dbk_dir;  // 0 vertical edges, 1 horizontal edges
  reg dbk_chr;  // chroma step
  reg [1:0] dbk_e;  // edge
  reg [1:0] dbk_k;  // segment
  reg dbk_pcr;  // chroma plane: 0 Cb, 1 Cr
  reg [4:0] dbk_pi;  // p block index
  reg [4:0] dbk_qi;  // q block index

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dbk_iss_q <= 1'b0;
    else dbk_iss_q <= dbk_iss_nx;
  end

  always @(posedge clk) begin
    if (dbk_run_nx) begin
      dbk_dir <= dbk_dir_nx;
      dbk_chr <= dbk_chr_nx;
      dbk_e   <= dbk_e_nx;
      dbk_k   <= dbk_k_nx;
      dbk_pcr <= dbk_chr_nx && dbk_sc_nx[1];
      dbk_pi  <= dbk_pi_nx;
      dbk_qi  <= dbk_qi_nx;
    end
  end

  wire         dbk_iss = dbk_iss_q;

  // block select: arrays indexed by the registered block indices (binary multiplexers)
  wire [127:0] dbk_lum_a           [0:31];
  wire [127:0] dbk_cb_a            [0:15];
  wire [127:0] dbk_cr_a            [0:15];
  genvar ga;
  generate
    for (ga = 0; ga < 32; ga = ga + 1) begin : g_lum_a
      if ((ga >= 1) && (ga < 25)) begin : g_blk
        assign dbk_lum_a[ga] = dbk_lum_q[128*ga+:128];
      end else begin : g_none
        assign dbk_lum_a[ga] = 128'd0;
      end
    end
    for (ga = 0; ga < 16; ga = ga + 1) begin : g_chr_a
      if ((ga >= 1) && (ga < 9)) begin : g_blk
        assign dbk_cb_a[ga] = dbk_cb_q[128*ga+:128];
        assign dbk_cr_a[ga] = dbk_cr_q[128*ga+:128];
      end else begin : g_none
        assign dbk_cb_a[ga] = 128'd0;
        assign dbk_cr_a[ga] = 128'd0;
      end
    end
  endgenerate

  wire [127:0] dbk_pblk_c = dbk_pcr ? dbk_cr_a[dbk_pi[3:0]] : dbk_cb_a[dbk_pi[3:0]];
  wire [127:0] dbk_qblk_c = dbk_pcr ? dbk_cr_a[dbk_qi[3:0]] : dbk_cb_a[dbk_qi[3:0]];
  wire [127:0] dbk_pblk = dbk_chr ? dbk_pblk_c : dbk_lum_a[dbk_pi];
  wire [127:0] dbk_qblk = dbk_chr ? dbk_qblk_c : dbk_lum_a[dbk_qi];
  integer nb;
  integer np;

  // bS of the luma segment (luma steps)
  wire dbk_mbe = (dbk_e == 2'd0);
  wire [1:0] dbk_qx = dbk_dir ? dbk_k : dbk_e;
  wire [1:0] dbk_qy = dbk_dir ? dbk_e : dbk_k;
  wire [1:0] dbk_px = dbk_qx - {1'b0, !dbk_dir};
  wire [1:0] dbk_py = dbk_qy - {1'b0, dbk_dir};
  wire [1:0] dbk_qq = {dbk_qy[1], dbk_qx[1]};
  wire [1:0] dbk_pq = {dbk_py[1], dbk_px[1]};
  wire dbk_bs_en = dbk_mbe ? (dbk_dir ? dbk_ft : dbk_fl) : dbk_fi;
  wire dbk_intra_p = dbk_mbe ? (dbk_dir ? dbk_intra_top : dbk_intra_left) : dbk_intra_cur;
  wire dbk_nz_p = dbk_mbe ? (dbk_dir ? dbk_nz_top[dbk_k] : dbk_nz_left[dbk_k]) :
    dbk_nz_cur[{dbk_py, dbk_px}];
  function automatic [57:0] quad;
    input [4*58-1:0] mot;
    input [1:0] qd;
    begin
      case (qd)
        2'd0:    quad = mot[0+:58];
        2'd1:    quad = mot[58+:58];
        2'd2:    quad = mot[116+:58];
        default: quad = mot[174+:58];
      endcase
    end
  endfunction
  wire [57:0] dbk_mot_top_k = dbk_k[1] ? dbk_mot_top[58+:58] : dbk_mot_top[0+:58];
  wire [57:0] dbk_mot_left_k = dbk_k[1] ? dbk_mot_left[58+:58] : dbk_mot_left[0+:58];
  wire [57:0] dbk_mot_p = dbk_mbe ? (dbk_dir ? dbk_mot_top_k : dbk_mot_left_k) : quad(
    dbk_mot_cur, dbk_pq
  );
  wire [2:0] dbk_bs_seg;

  fv_dbf_bs u_bs (
    .dbb_en     (dbk_bs_en),
    .dbb_mb_edge(dbk_mbe),
    .dbb_sameref(dbk_sameref),
    .dbb_intra_p(dbk_intra_p),
    .dbb_nz_p   (dbk_nz_p),
    .dbb_mot_p  (dbk_mot_p),
    .dbb_intra_q(dbk_intra_cur),
    .dbb_nz_q   (dbk_nz_cur[{dbk_qy, dbk_qx}]),
    .dbb_mot_q  (quad(dbk_mot_cur, dbk_qq)),
    .dbb_bs     (dbk_bs_seg)
  );

  // bS store: entry 16 dir + 4 e + k of the luma segments
  reg [32*3-1:0] dbk_bs_q;
  always @(posedge clk) begin
    for (nb = 0; nb < 32; nb = nb + 1) begin
      if (dbk_iss && !dbk_chr && ({dbk_dir, dbk_e, dbk_k} == nb[4:0])) begin
        dbk_bs_q[3*nb+:3] <= dbk_bs_seg;
      end
    end
  end
  // chroma: luma edge 2e, segments 2k (lines 0, 1) and 2k + 1 (lines 2, 3)
  reg  [ 2:0] dbk_bs_c0;
  reg  [ 2:0] dbk_bs_c1;
  // thresholds of the step's class
  wire [ 2:0] dbk_cls = (dbk_chr ? 3'd3 : 3'd0) + (dbk_mbe ? {2'b0, dbk_dir} : 3'd2);
  reg  [27:0] dbk_prec;
  always @(*) begin
    dbk_bs_c0 = 3'd0;
    dbk_bs_c1 = 3'd0;
    dbk_prec  = 28'd0;
    for (np = 0; np < 32; np = np + 1) begin
      if ({dbk_dir, dbk_e[0], 1'b0, dbk_k[0], 1'b0} == np[4:0]) dbk_bs_c0 = dbk_bs_q[3*np+:3];
      if ({dbk_dir, dbk_e[0], 1'b0, dbk_k[0], 1'b1} == np[4:0]) dbk_bs_c1 = dbk_bs_q[3*np+:3];
    end
    for (np = 0; np < 6; np = np + 1) begin
      if (dbk_cls == np[2:0]) dbk_prec = dbk_par[28*np+:28];
    end
  end

  // ---------------------------------------------------------------- stage 0 registers
  reg [4*64-1:0] dbk_ln_s0;  // line i at [64i +: 64]: p3 p2 p1 p0 q0 q1 q2 q3, p3 at [7:0]
  reg [ 4*3-1:0] dbk_bs_s0;
  reg [ 4*5-1:0] dbk_tc0_s0;
  reg [     7:0] dbk_alpha_s0;
  reg [     4:0] dbk_beta_s0;
  reg            dbk_chr_s0;
  reg            dbk_vld_s0;
  reg [     1:0] dbk_meta_s0;  // {plane Cr, dir}
  reg [     4:0] dbk_pi_s0;
  reg [     4:0] dbk_qi_s0;

  function automatic [4:0] tc0_of;
    input [2:0] bs;
    input [14:0] tc0s;  // tC0 of bS 1, 2, 3 (bits 4:0, 9:5, 14:10)
    begin
      case (bs)
        3'd1:    tc0_of = tc0s[4:0];
        3'd2:    tc0_of = tc0s[9:5];
        3'd3:    tc0_of = tc0s[14:10];
        default: tc0_of = 5'd0;
      endcase
    end
  endfunction

  integer            i;
  integer            c;
  reg     [4*64-1:0] dbk_ln;
  reg     [ 4*3-1:0] dbk_bsl;
  integer            iw;
  integer            cw;
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        // p side: p3 (c = 0) farthest from the edge; q side: q0 (c = 0) at the edge
        dbk_ln[64*i+8*c+:8]    = dbk_dir ? dbk_pblk[8*(4*c+i)+:8] : dbk_pblk[8*(4*i+c)+:8];
        dbk_ln[64*i+32+8*c+:8] = dbk_dir ? dbk_qblk[8*(4*c+i)+:8] : dbk_qblk[8*(4*i+c)+:8];
      end
      dbk_bsl[3*i+:3] = !dbk_chr ? dbk_bs_seg : ((i < 2) ? dbk_bs_c0 : dbk_bs_c1);
    end
  end

  always @(posedge clk) begin
    if (dbk_run_q) begin
      dbk_ln_s0 <= dbk_ln;
      dbk_bs_s0 <= dbk_bsl;
      dbk_tc0_s0 <= {
        tc0_of(dbk_bsl[9+:3], dbk_prec[27:13]),
        tc0_of(dbk_bsl[6+:3], dbk_prec[27:13]),
        tc0_of(dbk_bsl[3+:3], dbk_prec[27:13]),
        tc0_of(dbk_bsl[0+:3], dbk_prec[27:13])
      };
      dbk_alpha_s0 <= dbk_prec[7:0];
      dbk_beta_s0 <= dbk_prec[12:8];
      dbk_chr_s0 <= dbk_chr;
      dbk_meta_s0 <= {dbk_pcr, dbk_dir};
      dbk_pi_s0 <= dbk_pi;
      dbk_qi_s0 <= dbk_qi;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dbk_vld_s0 <= 1'b0;
    else dbk_vld_s0 <= dbk_iss;
  end

  // ---------------------------------------------------------------- line filters
  wire [4*48-1:0] dbk_out;  // line i at [48i +: 48]: p2' p1' p0' q0' q1' q2', p2' at [7:0]

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_line
      fv_dbf_line u_line (
        .clk          (clk),
        .dbl_en       (dbk_run_q),
        .dbl_p3_s0    (dbk_ln_s0[64*g+0+:8]),
        .dbl_p2_s0    (dbk_ln_s0[64*g+8+:8]),
        .dbl_p1_s0    (dbk_ln_s0[64*g+16+:8]),
        .dbl_p0_s0    (dbk_ln_s0[64*g+24+:8]),
        .dbl_q0_s0    (dbk_ln_s0[64*g+32+:8]),
        .dbl_q1_s0    (dbk_ln_s0[64*g+40+:8]),
        .dbl_q2_s0    (dbk_ln_s0[64*g+48+:8]),
        .dbl_q3_s0    (dbk_ln_s0[64*g+56+:8]),
        .dbl_bs_s0    (dbk_bs_s0[3*g+:3]),
        .dbl_chroma_s0(dbk_chr_s0),
        .dbl_alpha_s0 (dbk_alpha_s0),
        .dbl_beta_s0  (dbk_beta_s0),
        .dbl_tc0_s0   (dbk_tc0_s0[5*g+:5]),
        .dbl_p2_s3    (dbk_out[48*g+0+:8]),
        .dbl_p1_s3    (dbk_out[48*g+8+:8]),
        .dbl_p0_s3    (dbk_out[48*g+16+:8]),
        .dbl_q0_s3    (dbk_out[48*g+24+:8]),
        .dbl_q1_s3    (dbk_out[48*g+32+:8]),
        .dbl_q2_s3    (dbk_out[48*g+40+:8])
      );
    end
  endgenerate

  // step metadata through the two filter register stages
  reg       dbk_vld_s1;
  reg       dbk_vld_s2;
  reg [1:0] dbk_meta_s1;
  reg [1:0] dbk_meta_s2;
  reg       dbk_chr_s1;
  reg       dbk_chr_s2;
  reg [4:0] dbk_pi_s1;
  reg [4:0] dbk_pi_s2;
  reg [4:0] dbk_qi_s1;
  reg [4:0] dbk_qi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbk_vld_s1 <= 1'b0;
      dbk_vld_s2 <= 1'b0;
    end else begin
      dbk_vld_s1 <= dbk_vld_s0;
      dbk_vld_s2 <= dbk_vld_s1;
    end
  end

  always @(posedge clk) begin
    if (dbk_run_q) begin
      dbk_meta_s1 <= dbk_meta_s0;
      dbk_meta_s2 <= dbk_meta_s1;
      dbk_chr_s1  <= dbk_chr_s0;
      dbk_chr_s2  <= dbk_chr_s1;
      dbk_pi_s1   <= dbk_pi_s0;
      dbk_pi_s2   <= dbk_pi_s1;
      dbk_qi_s1   <= dbk_qi_s0;
      dbk_qi_s2   <= dbk_qi_s1;
    end
  end

  // write-back images: p block columns (V) or rows (H) 1..3, q block 0..2
  wire         dbk_wdir = dbk_meta_s2[0];
  reg  [127:0] dbk_wp_img;
  reg  [127:0] dbk_wq_img;
  reg  [ 15:0] dbk_wp_msk;
  reg  [ 15:0] dbk_wq_msk;
  always @(*) begin
    dbk_wp_img = 128'd0;
    dbk_wq_img = 128'd0;
    dbk_wp_msk = 16'd0;
    dbk_wq_msk = 16'd0;
    for (iw = 0; iw < 4; iw = iw + 1) begin
      for (cw = 1; cw < 4; cw = cw + 1) begin
        // p side: cw = 1 p2', 2 p1', 3 p0'
        if (dbk_wdir) begin
          dbk_wp_img[8*(4*cw+iw)+:8] = dbk_out[48*iw+8*(cw-1)+:8];
          dbk_wp_msk[4*cw+iw]        = 1'b1;
        end else begin
          dbk_wp_img[8*(4*iw+cw)+:8] = dbk_out[48*iw+8*(cw-1)+:8];
          dbk_wp_msk[4*iw+cw]        = 1'b1;
        end
      end
      for (cw = 0; cw < 3; cw = cw + 1) begin
        // q side: cw = 0 q0', 1 q1', 2 q2'
        if (dbk_wdir) begin
          dbk_wq_img[8*(4*cw+iw)+:8] = dbk_out[48*iw+24+8*cw+:8];
          dbk_wq_msk[4*cw+iw]        = 1'b1;
        end else begin
          dbk_wq_img[8*(4*iw+cw)+:8] = dbk_out[48*iw+24+8*cw+:8];
          dbk_wq_msk[4*iw+cw]        = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- load images per block
  // current rows: luma word j -> blocks (bx, j >> 2); CbCr word 16 + j -> Cb/Cr (bx, j >> 2)
  wire       dbk_lc_luma = !dbk_ld_cur_row[4];
  wire [1:0] dbk_lc_by = dbk_lc_luma ? dbk_ld_cur_row[3:2] : {1'b0, dbk_ld_cur_row[2]};
  wire [1:0] dbk_lc_r = dbk_ld_cur_row[1:0];
  wire       dbk_ll_luma = !dbk_ld_left_row[4];
  wire [1:0] dbk_ll_by = dbk_ll_luma ? dbk_ld_left_row[3:2] : {1'b0, dbk_ld_left_row[2]};
  wire [1:0] dbk_ll_r = dbk_ld_left_row[1:0];
  wire       dbk_lt_luma = !dbk_ld_top_row[2];
  wire [1:0] dbk_lt_r = dbk_lt_luma ? dbk_ld_top_row[1:0] : {1'b1, dbk_ld_top_row[0]};

  // Each block takes the row loads of its kind (current, left or top MB) and the step
  // write-backs; loads and steps never overlap.
  generate
    for (g = 1; g < 25; g = g + 1) begin : g_lum
      localparam integer BX = (g % 5) - 1;
      localparam integer BY = (g / 5) - 1;
      reg     [127:0] img;
      reg     [ 15:0] msk;
      reg     [127:0] blk_q;  // the block's samples
      integer         rr;
      integer         bb;
      if ((BX >= 0) && (BY >= 0)) begin : g_cur
        always @(*) begin
          img = 128'd0;
          msk = 16'd0;
          for (rr = 0; rr < 4; rr = rr + 1) begin
            for (bb = 0; bb < 4; bb = bb + 1) begin
              if (dbk_ld_cur_en && dbk_lc_luma && (dbk_lc_by == BY[1:0]) &&
                  (dbk_lc_r == rr[1:0])) begin
                img[8*(4*rr+bb)+:8] = dbk_ld_cur_data[8*(4*BX+bb)+:8];
                msk[4*rr+bb]        = 1'b1;
              end
            end
          end
        end
      end else if (BX < 0) begin : g_left
        always @(*) begin
          img = 128'd0;
          msk = 16'd0;
          for (rr = 0; rr < 4; rr = rr + 1) begin
            for (bb = 0; bb < 4; bb = bb + 1) begin
              if (dbk_ld_left_en && dbk_ll_luma && (dbk_ll_by == BY[1:0]) &&
                  (dbk_ll_r == rr[1:0])) begin
                img[8*(4*rr+bb)+:8] = dbk_ld_left_data[8*(12+bb)+:8];
                msk[4*rr+bb]        = 1'b1;
              end
            end
          end
        end
      end else begin : g_top
        always @(*) begin
          img = 128'd0;
          msk = 16'd0;
          for (rr = 0; rr < 4; rr = rr + 1) begin
            for (bb = 0; bb < 4; bb = bb + 1) begin
              if (dbk_ld_top_en && dbk_lt_luma && (dbk_lt_r == rr[1:0])) begin
                img[8*(4*rr+bb)+:8] = dbk_ld_top_data[8*(4*BX+bb)+:8];
                msk[4*rr+bb]        = 1'b1;
              end
            end
          end
        end
      end

      wire    wp = dbk_vld_s2 && !dbk_chr_s2 && (dbk_pi_s2 == g);
      wire    wq = dbk_vld_s2 && !dbk_chr_s2 && (dbk_qi_s2 == g);
      integer m;
      always @(posedge clk) begin
        for (m = 0; m < 16; m = m + 1) begin
          if (msk[m]) blk_q[8*m+:8] <= img[8*m+:8];
          else if (wp && dbk_wp_msk[m]) blk_q[8*m+:8] <= dbk_wp_img[8*m+:8];
          else if (wq && dbk_wq_msk[m]) blk_q[8*m+:8] <= dbk_wq_img[8*m+:8];
        end
      end
      assign dbk_lum_q[128*g+:128] = blk_q;
    end

    // chroma: Cb of column x of a CbCr word at byte 2 x, Cr at 2 x + 1
    for (g = 1; g < 9; g = g + 1) begin : g_chr
      localparam integer BX = (g % 3) - 1;
      localparam integer BY = (g / 3) - 1;
      reg     [127:0] img_cb;
      reg     [127:0] img_cr;
      reg     [ 15:0] msk;
      reg     [127:0] cb_q;  // the Cb block's samples
      reg     [127:0] cr_q;  // the Cr block's samples
      integer         rr;
      integer         bb;
      if ((BX >= 0) && (BY >= 0)) begin : g_cur
        always @(*) begin
          img_cb = 128'd0;
          img_cr = 128'd0;
          msk    = 16'd0;
          for (rr = 0; rr < 4; rr = rr + 1) begin
            for (bb = 0; bb < 4; bb = bb + 1) begin
              if (dbk_ld_cur_en && !dbk_lc_luma && (dbk_lc_by == BY[1:0]) &&
                  (dbk_lc_r == rr[1:0])) begin
                img_cb[8*(4*rr+bb)+:8] = dbk_ld_cur_data[8*(2*(4*BX+bb))+:8];
                img_cr[8*(4*rr+bb)+:8] = dbk_ld_cur_data[8*(2*(4*BX+bb)+1)+:8];
                msk[4*rr+bb]           = 1'b1;
              end
            end
          end
        end
      end else if (BX < 0) begin : g_left
        always @(*) begin
          img_cb = 128'd0;
          img_cr = 128'd0;
          msk    = 16'd0;
          for (rr = 0; rr < 4; rr = rr + 1) begin
            for (bb = 0; bb < 4; bb = bb + 1) begin
              if (dbk_ld_left_en && !dbk_ll_luma && (dbk_ll_by == BY[1:0]) &&
                  (dbk_ll_r == rr[1:0])) begin
                img_cb[8*(4*rr+bb)+:8] = dbk_ld_left_data[8*(2*(4+bb))+:8];
                img_cr[8*(4*rr+bb)+:8] = dbk_ld_left_data[8*(2*(4+bb)+1)+:8];
                msk[4*rr+bb]           = 1'b1;
              end
            end
          end
        end
      end else begin : g_top
        always @(*) begin
          img_cb = 128'd0;
          img_cr = 128'd0;
          msk    = 16'd0;
          for (rr = 0; rr < 4; rr = rr + 1) begin
            for (bb = 0; bb < 4; bb = bb + 1) begin
              if (dbk_ld_top_en && !dbk_lt_luma && (dbk_lt_r == rr[1:0])) begin
                img_cb[8*(4*rr+bb)+:8] = dbk_ld_top_data[8*(2*(4*BX+bb))+:8];
                img_cr[8*(4*rr+bb)+:8] = dbk_ld_top_data[8*(2*(4*BX+bb)+1)+:8];
                msk[4*rr+bb]           = 1'b1;
              end
            end
          end
        end
      end

      wire    wp_cb = dbk_vld_s2 && dbk_chr_s2 && !dbk_meta_s2[1] && (dbk_pi_s2 == g);
      wire    wq_cb = dbk_vld_s2 && dbk_chr_s2 && !dbk_meta_s2[1] && (dbk_qi_s2 == g);
      wire    wp_cr = dbk_vld_s2 && dbk_chr_s2 && dbk_meta_s2[1] && (dbk_pi_s2 == g);
      wire    wq_cr = dbk_vld_s2 && dbk_chr_s2 && dbk_meta_s2[1] && (dbk_qi_s2 == g);
      integer m;
      always @(posedge clk) begin
        for (m = 0; m < 16; m = m + 1) begin
          if (msk[m]) cb_q[8*m+:8] <= img_cb[8*m+:8];
          else if (wp_cb && dbk_wp_msk[m]) cb_q[8*m+:8] <= dbk_wp_img[8*m+:8];
          else if (wq_cb && dbk_wq_msk[m]) cb_q[8*m+:8] <= dbk_wq_img[8*m+:8];
          if (msk[m]) cr_q[8*m+:8] <= img_cr[8*m+:8];
          else if (wp_cr && dbk_wp_msk[m]) cr_q[8*m+:8] <= dbk_wp_img[8*m+:8];
          else if (wq_cr && dbk_wq_msk[m]) cr_q[8*m+:8] <= dbk_wq_img[8*m+:8];
        end
      end
      assign dbk_cb_q[128*g+:128] = cb_q;
      assign dbk_cr_q[128*g+:128] = cr_q;
    end
  endgenerate

  // unused corner blocks (index 0): no step, load or read selects them
  assign dbk_lum_q[127:0] = 128'd0;
  assign dbk_cb_q[127:0]  = 128'd0;
  assign dbk_cr_q[127:0]  = 128'd0;

  // ---------------------------------------------------------------- read ports
  reg     [127:0] dbk_rc;
  reg     [127:0] dbk_rl;
  reg     [127:0] dbk_rt;
  integer         rx;
  integer         ry;
  integer         rw;
  integer         rc;
  always @(*) begin
    dbk_rc = 128'd0;
    dbk_rl = 128'd0;
    dbk_rt = 128'd0;
    rx     = 0;
    rc     = 0;
    for (ry = 0; ry < 4; ry = ry + 1) begin
      for (rw = 0; rw < 4; rw = rw + 1) begin
        // current MB, luma row 4 ry + rw; left MB, the same row
        if (!dbk_rd_cur_row[4] && (dbk_rd_cur_row[3:2] == ry[1:0]) &&
            (dbk_rd_cur_row[1:0] == rw[1:0])) begin
          for (rx = 0; rx < 4; rx = rx + 1) begin
            dbk_rc[32*rx+:32] = dbk_lum_q[128*(5*(ry+1)+rx+1)+32*rw+:32];
          end
        end
        if (!dbk_rd_left_row[4] && (dbk_rd_left_row[3:2] == ry[1:0]) &&
            (dbk_rd_left_row[1:0] == rw[1:0])) begin
          dbk_rl[96+:32] = dbk_lum_q[128*(5*(ry+1))+32*rw+:32];
        end
      end
    end
    for (ry = 0; ry < 2; ry = ry + 1) begin
      for (rw = 0; rw < 4; rw = rw + 1) begin
        // current MB, CbCr row 4 ry + rw; left MB, the same row
        if (dbk_rd_cur_row[4] && (dbk_rd_cur_row[2] == ry[0]) &&
            (dbk_rd_cur_row[1:0] == rw[1:0])) begin
          for (rx = 0; rx < 2; rx = rx + 1) begin
            for (rc = 0; rc < 4; rc = rc + 1) begin
              dbk_rc[8*(2*(4*rx+rc))+:8]   = dbk_cb_q[128*(3*(ry+1)+rx+1)+8*(4*rw+rc)+:8];
              dbk_rc[8*(2*(4*rx+rc)+1)+:8] = dbk_cr_q[128*(3*(ry+1)+rx+1)+8*(4*rw+rc)+:8];
            end
          end
        end
        if (dbk_rd_left_row[4] && (dbk_rd_left_row[2] == ry[0]) &&
            (dbk_rd_left_row[1:0] == rw[1:0])) begin
          for (rc = 0; rc < 4; rc = rc + 1) begin
            dbk_rl[8*(8+2*rc)+:8] = dbk_cb_q[128*(3*(ry+1))+8*(4*rw+rc)+:8];
            dbk_rl[8*(9+2*rc)+:8] = dbk_cr_q[128*(3*(ry+1))+8*(4*rw+rc)+:8];
          end
        end
      end
    end
    // top MB: luma rows 12..15 (read rows 0..3), CbCr rows 6, 7 (read rows 4, 5)
    for (rw = 0; rw < 4; rw = rw + 1) begin
      if (!dbk_rd_top_row[2] && (dbk_rd_top_row[1:0] == rw[1:0])) begin
        for (rx = 0; rx < 4; rx = rx + 1) dbk_rt[32*rx+:32] = dbk_lum_q[128*(1+rx)+32*rw+:32];
      end
    end
    for (rw = 0; rw < 2; rw = rw + 1) begin
      if (dbk_rd_top_row[2] && (dbk_rd_top_row[0] == rw[0])) begin
        for (rx = 0; rx < 2; rx = rx + 1) begin
          for (rc = 0; rc < 4; rc = rc + 1) begin
            dbk_rt[8*(2*(4*rx+rc))+:8]   = dbk_cb_q[128*(1+rx)+8*(4*(2+rw)+rc)+:8];
            dbk_rt[8*(2*(4*rx+rc)+1)+:8] = dbk_cr_q[128*(1+rx)+8*(4*(2+rw)+rc)+:8];
          end
        end
      end
    end
  end

  assign dbk_rd_cur_data  = dbk_rc;
  assign dbk_rd_left_data = dbk_rl;
  assign dbk_rd_top_data  = dbk_rt;

endmodule
