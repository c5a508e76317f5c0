// fv_fme_frac: fractional path of the fme unit (doc/fme.rst, fractional search).
// Function: one MB with FME_ON = 1 and LUSE not 00: the job sequencer (fv_fme_seq: reads,
//   directions, block windows, plane issue), the interpolation (fv_fme_intp), the LPT-DCT
//   (fv_fme_lpt, shared by the T planes and the bi-prediction planes), the candidate choice
//   (fv_fme_qsel) and, for B MBs, the bi-prediction (fv_fme_bi); writes the FMB copy and every
//   FV_FMR entry of the MB (zero for partitions of no delivered type) to the md half st_wh.
// Latency: see doc/fme.rst (fractional cycles per MB); rd_last pulses after the last read of
//   the input half, wr_last with the MB's last write.
// Handshakes: start only while busy is low; the caller owns the input half until rd_last and
//   the output half until wr_last. No back-pressure inside the path.
// Reset: rst_n clears control state; datapath registers have enables.
module fv_fme_frac #(
  parameter integer RD_BLK = 16,  // block read side FV_RD_BLK (16 or 8)
  parameter integer MBX_W  = 8,   // MB column width
  parameter integer MBY_W  = 8,   // MB row width
  parameter integer PX_W   = 14,  // pixel x coordinate width
  parameter integer PY_W   = 14   // pixel y coordinate width
) (
  // Clock and reset
  input  wire                                    clk,          // clock
  input  wire                                    rst_n,        // reset, active low, async
  // MB start
  input  wire                                    start,        // start an MB (busy low)
  input  wire                                    st_b,         // B MB
  input  wire                                    st_rh,        // input half
  input  wire                                    st_wh,        // output half
  input  wire [                       MBX_W-1:0] st_mbx,       // MB column
  input  wire [                       MBY_W-1:0] st_mby,       // MB row
  input  wire [                             5:0] st_qp,        // row QP
  input  wire [                            55:0] st_pmv,       // PMV of list l at [28 l +: 28]
  input  wire [                      4*PX_W-1:0] st_rx,        // region origins x
  input  wire [                      4*PY_W-1:0] st_ry,        // region origins y
  output reg                                     busy,         // MB in work
  output wire                                    rd_last,      // last read of the input half
  output reg                                     wr_last,      // with the MB's last write
  // Input RAM reads
  output wire                                    src_rd_en,
  output wire [                             5:0] src_rd_addr,
  input  wire [                           127:0] src_rd_data,
  output wire                                    res_rd_en,
  output wire [                             4:0] res_rd_addr,
  input  wire [                             1:0] res_vld,      // FV_RFR fields, list l
  input  wire [                             3:0] res_reg,
  input  wire [                            55:0] res_mv,
  input  wire [                           319:0] res_nc,
  output wire [                 (32/RD_BLK)-1:0] rb_rd_en,     // read enable per bank
  output wire [1+2+((RD_BLK == 16) ? 1 : 2)-1:0] rb_rd_addr,
  input  wire [ (32/RD_BLK)*RD_BLK*RD_BLK*8-1:0] rb_rd_data,
  // fme-to-md writes
  output reg                                     md_wr_en,     // FMB word
  output reg                                     md_wr_half,
  output reg  [                             4:0] md_wr_addr,
  output reg  [                           127:0] md_wr_data,
  output reg                                     md_rw_en,     // FMR entry fields
  output reg                                     md_rw_half,
  output reg  [                             3:0] md_rw_addr,
  output reg                                     md_rw_vld,
  output reg  [                             1:0] md_rw_pd,
  output reg  [                            55:0] md_rw_mv,     // list l at [28 l +: 28]
  output reg  [                            19:0] md_rw_cost
);

  localparam [1:0] PD_L0 = 2'd0;
  localparam integer TGW = 13;  // plane tag {bi, l, p, q, c, first, last}

  // ---------------------------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------------------------
  wire             sq_busy;
  wire             sq_rb_rd;  // a bank read in progress (checker only)
  wire             cp_valid;
  wire [      4:0] cp_addr;
  wire [    127:0] cp_data;
  wire             cp_last;
  wire             zw_valid;
  wire [      3:0] zw_pidx;
  wire [      8:0] vmask;
  wire             mb_b;
  wire [18*28-1:0] jt_mv;
  wire [18*72-1:0] jt_ofs;
  wire [   2047:0] cur_mb;
  wire             is_valid;
  wire [   1567:0] is_win;
  wire [      1:0] is_ox;
  wire [      1:0] is_oy;
  wire [  TGW-1:0] is_tag;
  wire             qs_valid;
  wire             qs_l;
  wire [      3:0] qs_p;
  wire [      3:0] qs_c;
  wire [     27:0] qs_mv;
  wire [     19:0] qs_cost;
  wire [     12:0] qs_mvc;
  wire             start_ok = start && !busy;

  fv_fme_seq #(
    .RD_BLK(RD_BLK),
    .MBX_W (MBX_W),
    .MBY_W (MBY_W),
    .PX_W  (PX_W),
    .PY_W  (PY_W)
  ) u_seq (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start_ok),
    .st_b       (st_b),
    .st_rh      (st_rh),
    .st_mbx     (st_mbx),
    .st_mby     (st_mby),
    .st_rx      (st_rx),
    .st_ry      (st_ry),
    .busy       (sq_busy),
    .rd_last    (rd_last),
    .src_rd_en  (src_rd_en),
    .src_rd_addr(src_rd_addr),
    .src_rd_data(src_rd_data),
    .cp_valid   (cp_valid),
    .cp_addr    (cp_addr),
    .cp_data    (cp_data),
    .cp_last    (cp_last),
    .res_rd_en  (res_rd_en),
    .res_rd_addr(res_rd_addr),
    .res_vld    (res_vld),
    .res_reg    (res_reg),
    .res_mv     (res_mv),
    .res_nc     (res_nc),
    .zw_valid   (zw_valid),
    .zw_pidx    (zw_pidx),
    .vmask      (vmask),
    .mb_b       (mb_b),
    .jt_mv      (jt_mv),
    .jt_ofs     (jt_ofs),
    .cur_mb     (cur_mb),
    .rt_wr_en   (qs_valid),
    .rt_wr_l    (qs_l),
    .rt_wr_p    (qs_p),
    .rt_wr_c    (qs_c),
    .rb_rd_en   (sq_rb_rd),
    .rb_bank_en (rb_rd_en),
    .rb_rd_addr (rb_rd_addr),
    .rb_rd_data (rb_rd_data),
    .is_valid   (is_valid),
    .is_win     (is_win),
    .is_ox      (is_ox),
    .is_oy      (is_oy),
    .is_tag     (is_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Interpolation, LPT-DCT
  // ---------------------------------------------------------------------------------------------
  wire           ip_valid;
  wire [  511:0] ip_plane;
  wire [TGW-1:0] ip_tag;

  fv_fme_intp #(
    .TAG_W(TGW)
  ) u_intp (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (is_valid),
    .in_win   (is_win),
    .in_ox    (is_ox),
    .in_oy    (is_oy),
    .in_tag   (is_tag),
    .out_valid(ip_valid),
    .out_plane(ip_plane),
    .out_tag  (ip_tag)
  );

  wire ip_bi = ip_tag[12];
  wire pr_valid;
  wire [511:0] pr_plane;
  wire [3:0] pr_p;
  wire [1:0] pr_q;
  wire pr_first;
  wire pr_last;
  // The bi-prediction planes follow every T plane of the MB through the interpolation, and
  // predBI leaves fv_fme_bi one cycle after a bi plane: the two LPT inputs never coincide.
  wire lp_in_valid = pr_valid || (ip_valid && !ip_bi);
  wire [511:0] lp_in_plane = pr_valid ? pr_plane : ip_plane;
  wire [TGW-1:0] lp_in_tag = pr_valid ? {1'b1, 1'b0, pr_p, pr_q, 3'd0, pr_first, pr_last} : ip_tag;
  wire [1:0] lp_q = lp_in_tag[6:5];
  reg [511:0] lp_cur;  // current block (bx, by) of quadrant lp_q

  integer ky;
  always @(*) begin
    for (ky = 0; ky < 8; ky = ky + 1) begin
      case (lp_q)
        2'd0:    lp_cur[64*ky+:64] = cur_mb[128*ky+:64];
        2'd1:    lp_cur[64*ky+:64] = cur_mb[128*ky+64+:64];
        2'd2:    lp_cur[64*ky+:64] = cur_mb[128*(ky+8)+:64];
        default: lp_cur[64*ky+:64] = cur_mb[128*(ky+8)+64+:64];
      endcase
    end
  end

  wire           lp_valid;
  wire [  239:0] lp_coef;
  wire [TGW-1:0] lp_tag;

  fv_fme_lpt #(
    .TAG_W(TGW)
  ) u_lpt (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (lp_in_valid),
    .in_cur   (lp_cur),
    .in_plane (lp_in_plane),
    .in_tag   (lp_in_tag),
    .out_valid(lp_valid),
    .out_coef (lp_coef),
    .out_tag  (lp_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Candidate choice and bi-prediction
  // ---------------------------------------------------------------------------------------------
  reg [ 5:0] mb_qp;
  reg [55:0] mb_pmv;
  reg        mb_wh;

  always @(posedge clk) begin
    if (start_ok) begin
      mb_qp  <= st_qp;
      mb_pmv <= st_pmv;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_wh <= 1'b0;
    end else if (start_ok) begin
      mb_wh <= st_wh;
    end
  end

  fv_fme_qsel u_qsel (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (lp_valid && !lp_tag[12]),
    .in_coef  (lp_coef),
    .in_c     (lp_tag[4:2]),
    .in_l     (lp_tag[11]),
    .in_p     (lp_tag[10:7]),
    .in_first (lp_tag[1]),
    .in_last  (lp_tag[0]),
    .jt_mv    (jt_mv),
    .jt_ofs   (jt_ofs),
    .pmv      (mb_pmv),
    .qp       (mb_qp),
    .out_valid(qs_valid),
    .out_l    (qs_l),
    .out_p    (qs_p),
    .out_c    (qs_c),
    .out_mv   (qs_mv),
    .out_cost (qs_cost),
    .out_mvc  (qs_mvc)
  );

  wire        bi_valid;
  wire [ 3:0] bi_p;
  wire [ 1:0] bi_pd;
  wire [27:0] bi_mv0;
  wire [27:0] bi_mv1;
  wire [19:0] bi_cost;

  fv_fme_bi u_bi (
    .clk      (clk),
    .rst_n    (rst_n),
    .rt_valid (qs_valid),
    .rt_l     (qs_l),
    .rt_p     (qs_p),
    .rt_mv    (qs_mv),
    .rt_cost  (qs_cost),
    .rt_mvc   (qs_mvc),
    .pl_valid (ip_valid && ip_bi),
    .pl_plane (ip_plane),
    .pl_k     (ip_tag[3:2]),
    .pl_p     (ip_tag[10:7]),
    .pl_q     (ip_tag[6:5]),
    .pl_first (ip_tag[1]),
    .pl_last  (ip_tag[0]),
    .pr_valid (pr_valid),
    .pr_plane (pr_plane),
    .pr_p     (pr_p),
    .pr_q     (pr_q),
    .pr_first (pr_first),
    .pr_last  (pr_last),
    .cf_valid (lp_valid && lp_tag[12]),
    .cf_coef  (lp_coef),
    .cf_p     (lp_tag[10:7]),
    .cf_first (lp_tag[1]),
    .cf_last  (lp_tag[0]),
    .out_valid(bi_valid),
    .out_p    (bi_p),
    .out_pd   (bi_pd),
    .out_mv0  (bi_mv0),
    .out_mv1  (bi_mv1),
    .out_cost (bi_cost)
  );

  wire tag_unused = ^{
    ip_tag[11], ip_tag[4], lp_tag[11], lp_tag[6:5], lp_tag[4:2], sq_busy, sq_rb_rd
  };

  // ---------------------------------------------------------------------------------------------
  // fme-to-md writes: FMB copy; FMR zero entries (start phase), P results, B directions
  // ---------------------------------------------------------------------------------------------
  wire p_res = qs_valid && !mb_b;
  wire rw_go = zw_valid || p_res || bi_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_wr_en <= 1'b0;
      md_rw_en <= 1'b0;
    end else begin
      md_wr_en <= cp_valid;
      md_rw_en <= rw_go;
    end
  end

  always @(posedge clk) begin
    if (cp_valid) begin
      md_wr_half <= mb_wh;
      md_wr_addr <= cp_addr;
      md_wr_data <= cp_data;
    end
  end

  always @(posedge clk) begin
    if (rw_go) begin
      md_rw_half <= mb_wh;
      if (zw_valid) begin
        md_rw_addr <= zw_pidx;
        md_rw_vld  <= 1'b0;
        md_rw_pd   <= PD_L0;
        md_rw_mv   <= 56'd0;
        md_rw_cost <= 20'd0;
      end else if (p_res) begin
        md_rw_addr <= qs_p;
        md_rw_vld  <= 1'b1;
        md_rw_pd   <= PD_L0;
        md_rw_mv   <= {28'd0, qs_mv};
        md_rw_cost <= qs_cost;
      end else begin
        md_rw_addr <= bi_p;
        md_rw_vld  <= 1'b1;
        md_rw_pd   <= bi_pd;
        md_rw_mv   <= {bi_mv1, bi_mv0};
        md_rw_cost <= bi_cost;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion: every result entry of a delivered partition written, the copy and the reads
  // done
  // ---------------------------------------------------------------------------------------------
  reg     [3:0] dn_res;  // result entries written
  reg           dn_cp;  // FMB copy written
  reg           dn_rd;  // reads of the input half done
  reg     [3:0] dn_np;  // delivered partitions of the MB
  wire          dn_all = dn_cp && dn_rd && (dn_res == dn_np) && !wr_last;

  integer       kn;
  always @(*) begin
    dn_np = 4'd0;
    for (kn = 0; kn < 9; kn = kn + 1) begin
      dn_np = dn_np + {3'd0, vmask[kn]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      wr_last <= 1'b0;
      dn_res  <= 4'd0;
      dn_cp   <= 1'b0;
      dn_rd   <= 1'b0;
    end else begin
      wr_last <= busy && dn_all;
      if (start_ok) begin
        busy   <= 1'b1;
        dn_res <= 4'd0;
        dn_cp  <= 1'b0;
        dn_rd  <= 1'b0;
      end else begin
        if (wr_last) begin
          busy <= 1'b0;
        end
        if (md_rw_en && md_rw_vld) begin
          dn_res <= dn_res + 4'd1;
        end
        if (md_wr_en && (md_wr_addr == 5'd23)) begin
          dn_cp <= 1'b1;
        end
        if (rd_last) begin
          dn_rd <= 1'b1;
        end
      end
    end
  end

  wire cp_unused = cp_last;

endmodule
