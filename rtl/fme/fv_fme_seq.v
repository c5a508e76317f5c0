// fv_fme_seq: job sequencer of the fractional path (doc/fme.rst, job sequencer).
// Function: for one MB with FME_ON = 1: reads the source words (handed on as the FMB copy, luma
//   rows kept as the current MB) and the nine FV_RFR entries of each list, forms the direction
//   of every partition and list (fv_fme_dir, one per list) into the job table, then walks the
//   block tasks: per partition of a delivered type, per list, per 8x8 block one window and
//   five T planes; for a B MB then per partition and block the windows of both lists' results
//   and their source planes. Block windows come from fv_fme_win into a three-entry window queue
//   (credit counted, so the queue never overflows); the issue stage sends the planes of the
//   head window to the interpolation on consecutive cycles.
// Latency: reads in cycles 1 .. 24 after start; the job table is complete 14 cycles after
//   start; block tasks follow at one window per NR cycles (NR block rows of the window) and
//   five (main) or two (bi-prediction) issue cycles per window.
// Handshakes: start only while busy is low; the caller owns the input half until rd_last
//   (pulse after the last region-bank read). Result writes rt_wr_* fill the result table and
//   release the bi-prediction tasks of a partition. No back-pressure on the issue output.
// Reset: rst_n clears control state; the tables and windows load with enables.
module fv_fme_seq #(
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
  input  wire                                    st_b,         // B MB: both lists
  input  wire                                    st_rh,        // input half
  input  wire [                       MBX_W-1:0] st_mbx,       // MB column
  input  wire [                       MBY_W-1:0] st_mby,       // MB row
  input  wire [                      4*PX_W-1:0] st_rx,        // region r origin x at [PX_W r +:]
  input  wire [                      4*PY_W-1:0] st_ry,        // region r origin y
  output wire                                    busy,         // MB in work
  output reg                                     rd_last,      // last region-bank read done
  // Source RAM reads and the FMB copy
  output wire                                    src_rd_en,    // source RAM read
  output wire [                             5:0] src_rd_addr,  // {half, word}
  input  wire [                           127:0] src_rd_data,  // word, one cycle later
  output reg                                     cp_valid,     // FMB word cp_addr = cp_data
  output reg  [                             4:0] cp_addr,
  output reg  [                           127:0] cp_data,
  output reg                                     cp_last,      // with the last FMB word
  // Result RAM reads (both lists) and the entry zero writes
  output wire                                    res_rd_en,    // result RAMs read
  output wire [                             4:0] res_rd_addr,  // {half, pidx}
  input  wire [                             1:0] res_vld,      // entry VLD per list
  input  wire [                             3:0] res_reg,      // entry REG, list l at [2 l +: 2]
  input  wire [                            55:0] res_mv,       // entry MV, list l at [28 l +: 28]
  input  wire [                           319:0] res_nc,       // entry NC, list l at [160 l +:]
  output reg                                     zw_valid,     // FMR entry zw_pidx gets zero
  output reg  [                             3:0] zw_pidx,
  output reg  [                             8:0] vmask,        // VLD partitions of the MB
  output reg                                     mb_b,         // MB is B
  // Job table (list l, pidx p at element 9 l + p) and current MB
  output wire [                       18*28-1:0] jt_mv,        // 4 MI of the job
  output wire [                       18*72-1:0] jt_ofs,       // the 12 offsets (fv_fme_dir)
  output reg  [                        2048-1:0] cur_mb,       // luma row j at [128 j +: 128]
  // Result table writes (from the candidate choice)
  input  wire                                    rt_wr_en,     // result of job (rt_wr_l, p)
  input  wire                                    rt_wr_l,
  input  wire [                             3:0] rt_wr_p,
  input  wire [                             3:0] rt_wr_c,      // chosen candidate 0 .. 11
  // Region bank reads (all banks, one address)
  output wire                                    rb_rd_en,     // a bank read in progress
  output wire [                 (32/RD_BLK)-1:0] rb_bank_en,   // read enable per bank
  output wire [1+2+((RD_BLK == 16) ? 1 : 2)-1:0] rb_rd_addr,   // {half, region, block row}
  input  wire [ (32/RD_BLK)*RD_BLK*RD_BLK*8-1:0] rb_rd_data,
  // Plane issue to the interpolation
  output wire                                    is_valid,     // plane requested
  output wire [                     14*14*8-1:0] is_win,       // window
  output wire [                             1:0] is_ox,        // half-offset code of x
  output wire [                             1:0] is_oy,        // half-offset code of y
  output wire [                            12:0] is_tag        // FME_TG_* fields
);

  // Plane tag (is_tag): {bi, list, pidx, block, candidate (main) or plane k = 2 list + j (bi),
  // first block, last block} of the job (main) or partition (bi)
  localparam integer WT_W = 10;  // window tag: {bi, list, p, q, first, last}
  localparam integer WQ_W = 14 * 14 * 8 + WT_W;
  localparam [4:0] SQ_LAST = 5'd23;  // last source word
  localparam [4:0] SQ_NRES = 5'd9;  // result entries per list
  localparam [1:0] GP_IDLE = 2'd0;  // request generator phases
  localparam [1:0] GP_MAIN = 2'd1;
  localparam [1:0] GP_BI = 2'd2;
  localparam [1:0] GP_END = 2'd3;
  localparam [1:0] WQ_CRED = 2'd3;  // window queue capacity
  localparam [1:0] HO_M = 2'd0;  // half-offset codes of fv_fme_intp (-2, 0, +2)
  localparam [1:0] HO_Z = 2'd1;
  localparam [1:0] HO_P = 2'd2;
  localparam [15:0] GP_M3 = 16'd3;  // window margin, 3 pixels left of and above the block

  generate
    if ((RD_BLK != 16 && RD_BLK != 8) || PX_W < 6 || PY_W < 6 || PX_W > 16 || PY_W > 16 ||
        MBX_W > 12 || MBY_W > 12) begin : g_bad_cfg
      initial $fatal(1, "fv_fme_seq: unsupported parameters");
    end
  endgenerate

  // Blocks (quadrants) of partition p: count and the i-th quadrant (doc/algorithms-me.rst,
  // costs and final choice)
  function [2:0] pnblk;
    input [3:0] p;
    begin
      case (p)
        4'd0:                   pnblk = 3'd4;
        4'd1, 4'd2, 4'd3, 4'd4: pnblk = 3'd2;
        default:                pnblk = 3'd1;
      endcase
    end
  endfunction

  function [1:0] pquad;
    input [3:0] p;
    input [1:0] i;
    begin
      case (p)
        4'd0:    pquad = i;
        4'd1:    pquad = {1'b0, i[0]};
        4'd2:    pquad = {1'b1, i[0]};
        4'd3:    pquad = {i[0], 1'b0};
        4'd4:    pquad = {i[0], 1'b1};
        4'd5:    pquad = 2'd0;
        4'd6:    pquad = 2'd1;
        4'd7:    pquad = 2'd2;
        default: pquad = 2'd3;
      endcase
    end
  endfunction

  // Lowest set partition of a mask at or above p (9 when none)
  function [3:0] pnext;
    input [8:0] m;
    input [3:0] p;
    integer k;
    begin
      pnext = 4'd9;
      for (k = 8; k >= 0; k = k - 1) begin
        if (m[k] && (k[3:0] >= p)) pnext = k[3:0];
      end
    end
  endfunction

  // Half-offset code of a T offset component (-2, 0, +2 quarter pels)
  function [1:0] hcode;
    input [2:0] v;
    begin
      hcode = (v == 3'd0) ? HO_Z : (v[2] ? HO_M : HO_P);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // MB state and the start-phase reads
  // ---------------------------------------------------------------------------------------------
  reg               sq_run;  // source / result reads running
  reg  [       4:0] sq_k;
  reg               sq_rh;
  reg  [ MBX_W-1:0] sq_mbx;
  reg  [ MBY_W-1:0] sq_mby;
  reg  [4*PX_W-1:0] sq_rx;
  reg  [4*PY_W-1:0] sq_ry;
  reg               sq_v_s1;  // source word read at the previous edge
  reg               sq_r_s1;  // result entries read at the previous edge
  reg  [       4:0] sq_k_s1;
  reg               sq_busy;  // MB in work (start to rd_last)
  reg               dir_done;  // job table complete
  wire              sq_rd_last = sq_run && (sq_k == SQ_LAST);
  wire              dir_last;

  assign src_rd_en   = sq_run;
  assign src_rd_addr = {sq_rh, sq_k};
  assign res_rd_en   = sq_run && (sq_k < SQ_NRES);
  assign res_rd_addr = {sq_rh, sq_k[3:0]};
  assign busy        = sq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_run <= 1'b0;
      sq_k   <= 5'd0;
    end else if (start && !sq_busy) begin
      sq_run <= 1'b1;
      sq_k   <= 5'd0;
    end else if (sq_run) begin
      sq_run <= !sq_rd_last;
      sq_k   <= sq_k + 5'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rh  <= 1'b0;
      mb_b   <= 1'b0;
      sq_mbx <= {MBX_W{1'b0}};
      sq_mby <= {MBY_W{1'b0}};
      sq_rx  <= {(4 * PX_W) {1'b0}};
      sq_ry  <= {(4 * PY_W) {1'b0}};
    end else if (start && !sq_busy) begin
      sq_rh  <= st_rh;
      mb_b   <= st_b;
      sq_mbx <= st_mbx;
      sq_mby <= st_mby;
      sq_rx  <= st_rx;
      sq_ry  <= st_ry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_v_s1  <= 1'b0;
      sq_r_s1  <= 1'b0;
      sq_k_s1  <= 5'd0;
      cp_valid <= 1'b0;
      cp_last  <= 1'b0;
      zw_valid <= 1'b0;
    end else begin
      sq_v_s1  <= sq_run;
      sq_r_s1  <= res_rd_en;
      sq_k_s1  <= sq_k;
      cp_valid <= sq_v_s1;
      cp_last  <= sq_v_s1 && (sq_k_s1 == SQ_LAST);
      zw_valid <= sq_r_s1 && !res_vld[0];  // list 1 has the VLD bits of list 0
    end
  end

  // FMB copy, zero entries, current MB rows
  always @(posedge clk) begin
    if (sq_v_s1) begin
      cp_addr <= sq_k_s1;
      cp_data <= src_rd_data;
    end
    if (sq_r_s1) begin
      zw_pidx <= sq_k_s1[3:0];
    end
  end

  genvar gj;
  generate
    for (gj = 0; gj < 16; gj = gj + 1) begin : g_cur
      always @(posedge clk) begin
        if (sq_v_s1 && (sq_k_s1 == gj)) begin
          cur_mb[128*gj+:128] <= src_rd_data;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Job table: entries as read, directions three cycles later
  // ---------------------------------------------------------------------------------------------
  reg  [18*28-1:0] jt_mv_q;
  reg  [ 18*2-1:0] jt_reg;
  reg  [18*72-1:0] jt_ofs_q;
  reg  [ 18*4-1:0] rt_c;  // chosen candidate per job
  reg  [     17:0] rt_rdy;  // result of the job written
  wire [      1:0] dr_valid;
  wire [ 2*72-1:0] dr_ofs;
  wire [  2*4-1:0] dr_tag;
  assign jt_mv  = jt_mv_q;
  assign jt_ofs = jt_ofs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vmask <= 9'd0;
    end else if (sq_r_s1) begin
      vmask[sq_k_s1[3:0]] <= res_vld[0];
    end
  end

  genvar gl;
  generate
    for (gl = 0; gl < 2; gl = gl + 1) begin : g_dir
      wire [1:0] dr_d1;
      wire [1:0] dr_d2;
      wire       dr_axis;
      fv_fme_dir #(
        .TAG_W(4)
      ) u_dir (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (sq_r_s1),
        .in_nc     (res_nc[160*gl+:160]),
        .in_tag    (sq_k_s1[3:0]),
        .out_valid (dr_valid[gl]),
        .out_d1    (dr_d1),
        .out_d2    (dr_d2),
        .out_axis_y(dr_axis),
        .out_ofs   (dr_ofs[72*gl+:72]),
        .out_tag   (dr_tag[4*gl+:4])
      );
      wire dr_unused = ^{dr_d1, dr_d2, dr_axis};
    end
  endgenerate

  genvar ge;
  generate
    for (ge = 0; ge < 18; ge = ge + 1) begin : g_jt
      localparam integer ELI = ge / 9;
      localparam integer EPI = ge % 9;
      localparam [0:0] EL = ELI[0:0];
      localparam [3:0] EP = EPI[3:0];
      always @(posedge clk) begin
        if (sq_r_s1 && (sq_k_s1[3:0] == EP)) begin
          jt_mv_q[28*ge+:28] <= res_mv[28*ELI+:28];
          jt_reg[2*ge+:2]    <= res_reg[2*ELI+:2];
        end
        if (dr_valid[ELI] && (dr_tag[4*ELI+:4] == EP)) begin
          jt_ofs_q[72*ge+:72] <= dr_ofs[72*ELI+:72];
        end
        if (rt_wr_en && (rt_wr_l == EL) && (rt_wr_p == EP)) begin
          rt_c[4*ge+:4] <= rt_wr_c;
        end
      end
    end
  endgenerate

  assign dir_last = dr_valid[0] && (dr_tag[3:0] == 4'd8);

  // ---------------------------------------------------------------------------------------------
  // Request generator: block tasks in order, one window request per accepted cycle
  // ---------------------------------------------------------------------------------------------
  reg [1:0] gp_ph;  // phase
  reg [3:0] gp_p;  // partition
  reg gp_l;  // list (main) or side (bi)
  reg [1:0] gp_i;  // block within the partition
  reg [1:0] wq_cnt;  // windows requested and not yet issued
  wire wn_ready;
  wire wq_pop;
  wire [2:0] gp_nb = pnblk(gp_p);
  wire gp_lastblk = ({1'b0, gp_i} == gp_nb - 3'd1);
  wire [4:0] gp_e = gp_l ? ({1'b0, gp_p} + 5'd9) : {1'b0, gp_p};  // job table element
  wire [4:0] gp_e1 = {1'b0, gp_p} + 5'd9;  // list-1 element of the partition
  wire gp_task = (gp_ph == GP_MAIN) || ((gp_ph == GP_BI) && rt_rdy[{1'b0, gp_p}] && rt_rdy[gp_e1]);
  wire gp_req = gp_task && wn_ready && (wq_cnt != WQ_CRED);
  wire [3:0] gp_pn = pnext(vmask, gp_p + 4'd1);  // next partition
  wire [3:0] gp_p0 = pnext(vmask, 4'd0);  // first partition

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gp_ph <= GP_IDLE;
      gp_p  <= 4'd0;
      gp_l  <= 1'b0;
      gp_i  <= 2'd0;
    end else begin
      case (gp_ph)
        GP_IDLE: begin
          if (dir_done) begin
            gp_ph <= (gp_p0 == 4'd9) ? GP_END : GP_MAIN;
            gp_p  <= gp_p0;
            gp_l  <= 1'b0;
            gp_i  <= 2'd0;
          end
        end
        GP_MAIN: begin
          if (gp_req) begin
            // main order: blocks of list 0, then (B) of list 1, then the next partition
            if (!gp_lastblk) begin
              gp_i <= gp_i + 2'd1;
            end else if (mb_b && !gp_l) begin
              gp_i <= 2'd0;
              gp_l <= 1'b1;
            end else begin
              gp_i <= 2'd0;
              gp_l <= 1'b0;
              gp_p <= (gp_pn == 4'd9) ? gp_p0 : gp_pn;
              if (gp_pn == 4'd9) begin
                gp_ph <= mb_b ? GP_BI : GP_END;
              end
            end
          end
        end
        GP_BI: begin
          if (gp_req) begin
            // bi order: per block the list-0 window, then the list-1 window
            if (!gp_l) begin
              gp_l <= 1'b1;
            end else if (!gp_lastblk) begin
              gp_l <= 1'b0;
              gp_i <= gp_i + 2'd1;
            end else begin
              gp_l <= 1'b0;
              gp_i <= 2'd0;
              gp_p <= gp_pn;
              if (gp_pn == 4'd9) begin
                gp_ph <= GP_END;
              end
            end
          end
        end
        default: begin
          if (rd_last) begin
            gp_ph <= GP_IDLE;
          end
        end
      endcase
    end
  end

  // Window of the task: block quadrant q at (bx, by), integer MV MI of the job, region REG:
  // (u0, v0) = (X0 + MI.x + bx - 3 - RX, Y0 + MI.y + by - 3 - RY), 0 .. 17 and 0 .. 15 by the
  // region rule, so the low five bits of the coordinate difference are exact
  wire    [     1:0] gp_q = pquad(gp_p, gp_i);
  reg     [    27:0] gp_mv;
  reg     [     1:0] gp_reg;
  reg     [PX_W-1:0] gp_rx;
  reg     [PY_W-1:0] gp_ry;
  integer            ks;
  always @(*) begin
    gp_mv  = 28'd0;
    gp_reg = 2'd0;
    for (ks = 0; ks < 18; ks = ks + 1) begin
      if (gp_e == ks[4:0]) begin
        gp_mv  = jt_mv_q[28*ks+:28];
        gp_reg = jt_reg[2*ks+:2];
      end
    end
  end
  integer kr;
  always @(*) begin
    gp_rx = {PX_W{1'b0}};
    gp_ry = {PY_W{1'b0}};
    for (kr = 0; kr < 4; kr = kr + 1) begin
      if (gp_reg == kr[1:0]) begin
        gp_rx = sq_rx[PX_W*kr+:PX_W];
        gp_ry = sq_ry[PY_W*kr+:PY_W];
      end
    end
  end
  // (only the low five bits are used: the sums are formed modulo 2^16)
  wire [       15:0] gp_mix = {{4{gp_mv[13]}}, gp_mv[13:2]};
  wire [       15:0] gp_miy = {{4{gp_mv[27]}}, gp_mv[27:16]};
  wire [       15:0] gp_x0 = {{(12 - MBX_W) {1'b0}}, sq_mbx, 4'd0};
  wire [       15:0] gp_y0 = {{(12 - MBY_W) {1'b0}}, sq_mby, 4'd0};
  wire [       15:0] gp_bx = {12'd0, gp_q[0], 3'd0};
  wire [       15:0] gp_by = {12'd0, gp_q[1], 3'd0};
  wire [       15:0] gp_rx16 = {{(16 - PX_W) {1'b0}}, gp_rx};
  wire [       15:0] gp_ry16 = {{(16 - PY_W) {1'b0}}, gp_ry};
  wire [       15:0] gp_u = gp_x0 + gp_mix + gp_bx - gp_rx16 - GP_M3;
  wire [       15:0] gp_v = gp_y0 + gp_miy + gp_by - gp_ry16 - GP_M3;
  wire               gp_bi = (gp_ph == GP_BI);
  wire               gp_first = (gp_i == 2'd0);
  wire [   WT_W-1:0] gp_tag = {gp_bi, gp_l, gp_p, gp_q, gp_first, gp_lastblk};
  wire               gp_unused = ^{gp_u[15:5], gp_v[15:5], gp_mv[15:14], gp_mv[1:0]};

  wire               res_unused = res_vld[1];
  wire               wn_valid;
  wire [14*14*8-1:0] wn_win;
  wire [   WT_W-1:0] wn_tag;

  fv_fme_win #(
    .RD_BLK(RD_BLK),
    .TAG_W (WT_W)
  ) u_win (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (gp_req),
    .in_ready  (wn_ready),
    .in_half   (sq_rh),
    .in_reg    (gp_reg),
    .in_u0     (gp_u[4:0]),
    .in_v0     (gp_v[4:0]),
    .in_tag    (gp_tag),
    .rd_en     (rb_rd_en),
    .rd_bank_en(rb_bank_en),
    .rd_addr   (rb_rd_addr),
    .rd_data   (rb_rd_data),
    .out_valid (wn_valid),
    .out_win   (wn_win),
    .out_tag   (wn_tag)
  );

  // Window queue: capacity 3, credit counted at the request
  wire            wq_valid;
  wire [WQ_W-1:0] wq_data;
  wire            wq_in_ready;
  wire [     1:0] wq_level;

  fv_fifo_sync #(
    .WIDTH  (WQ_W),
    .DEPTH  (2),
    .OUT_REG(1),
    .LEVEL_W(2)
  ) u_wq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (wn_valid),
    .in_ready (wq_in_ready),
    .in_data  ({wn_tag, wn_win}),
    .out_valid(wq_valid),
    .out_ready(wq_pop),
    .out_data (wq_data),
    .level    (wq_level)
  );

  wire wq_unused = ^{wq_in_ready, wq_level};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_cnt <= 2'd0;
    end else begin
      wq_cnt <= wq_cnt + {1'b0, gp_req} - {1'b0, wq_pop};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Issue stage: planes of the head window on consecutive cycles
  // ---------------------------------------------------------------------------------------------
  wire    [WT_W-1:0] hd_tag = wq_data[WQ_W-1-:WT_W];
  wire               hd_bi = hd_tag[9];
  wire               hd_l = hd_tag[8];
  wire    [     3:0] hd_p = hd_tag[7:4];
  wire    [     1:0] hd_q = hd_tag[3:2];
  wire               hd_first = hd_tag[1];
  wire               hd_lastblk = hd_tag[0];
  wire    [     4:0] hd_e = hd_l ? ({1'b0, hd_p} + 5'd9) : {1'b0, hd_p};
  reg     [    71:0] hd_ofs;
  reg     [     3:0] hd_c;
  integer            kh;
  always @(*) begin
    hd_ofs = 72'd0;
    hd_c   = 4'd0;
    for (kh = 0; kh < 18; kh = kh + 1) begin
      if (hd_e == kh[4:0]) begin
        hd_ofs = jt_ofs_q[72*kh+:72];
        hd_c   = rt_c[4*kh+:4];
      end
    end
  end
  reg [2:0] is_k;  // plane of the head window
  // Q candidates 5 .. 11 take T sources (0, 1) (0, 3) (1, 4) (3, 4) (3, 2) (3, 1) (0, 2)
  reg [2:0] hd_sa;
  reg [2:0] hd_sb;
  always @(*) begin
    case (hd_c)
      4'd5:    {hd_sa, hd_sb} = {3'd0, 3'd1};
      4'd6:    {hd_sa, hd_sb} = {3'd0, 3'd3};
      4'd7:    {hd_sa, hd_sb} = {3'd1, 3'd4};
      4'd8:    {hd_sa, hd_sb} = {3'd3, 3'd4};
      4'd9:    {hd_sa, hd_sb} = {3'd3, 3'd2};
      4'd10:   {hd_sa, hd_sb} = {3'd3, 3'd1};
      4'd11:   {hd_sa, hd_sb} = {3'd0, 3'd2};
      default: {hd_sa, hd_sb} = {hd_c[2:0], hd_c[2:0]};
    endcase
  end
  wire    [2:0] is_t = hd_bi ? (is_k[0] ? hd_sb : hd_sa) : is_k;  // T offset index
  reg     [5:0] is_o;
  integer       ko;
  always @(*) begin
    is_o = 6'd0;
    for (ko = 0; ko < 5; ko = ko + 1) begin
      if (is_t == ko[2:0]) begin
        is_o = hd_ofs[6*ko+:6];
      end
    end
  end
  wire       is_end = hd_bi ? (is_k == 3'd1) : (is_k == 3'd4);
  wire [2:0] is_c = hd_bi ? {1'b0, hd_l, is_k[0]} : is_k;
  wire       hd_unused = hd_c[3];  // T candidates 0 .. 4 give their own index

  assign wq_pop   = wq_valid && is_end;
  assign is_valid = wq_valid;
  assign is_win   = wq_data[14*14*8-1:0];
  assign is_ox    = hcode(is_o[2:0]);
  assign is_oy    = hcode(is_o[5:3]);
  assign is_tag   = {hd_bi, hd_l, hd_p, hd_q, is_c, hd_first, hd_lastblk};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_k <= 3'd0;
    end else if (wq_valid) begin
      is_k <= is_end ? 3'd0 : (is_k + 3'd1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion of the reads, job table and result readiness
  // ---------------------------------------------------------------------------------------------
  // the last bank read is the last read of the input half; the RAM outputs hold their data
  wire [4:0] rt_wr_e = rt_wr_l ? ({1'b0, rt_wr_p} + 5'd9) : {1'b0, rt_wr_p};
  wire       rd_done = (gp_ph == GP_END) && !sq_run && !rb_rd_en && !rd_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_busy  <= 1'b0;
      dir_done <= 1'b0;
      rd_last  <= 1'b0;
      rt_rdy   <= 18'd0;
    end else begin
      rd_last <= rd_done && sq_busy;
      if (start && !sq_busy) begin
        sq_busy  <= 1'b1;
        dir_done <= 1'b0;
        rt_rdy   <= 18'd0;
      end else begin
        if (rd_last) begin
          sq_busy <= 1'b0;
        end
        if (dir_last) begin
          dir_done <= 1'b1;
        end else if (gp_ph == GP_IDLE) begin
          dir_done <= 1'b0;  // taken by the request generator
        end
        if (rt_wr_en) begin
          rt_rdy[rt_wr_e] <= 1'b1;
        end
      end
    end
  end

endmodule
