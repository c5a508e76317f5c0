// fv_md_i4loop: the serial Intra4x4 loop of mode decision (doc/algorithms-coding.rst, Intra4x4
//   decision; doc/md.rst, L: Intra4x4 loop): for each 4x4 block in dependency order the nine
//   predictions from reconstructed neighbors, SATD4 of each, J4 with the mode rate, the choice,
//   and the block's reconstruction by fv_tq_blk4, forwarded to the blocks that follow.
// Function: a fixed issue table (iss_lc): each block issues 19 cycles after the latest issue
//   of the blocks it depends on, at most one block a cycle; neighbor samples come from line
//   registers loaded from the context (taken in loop cycle 5, which waits for md_i4_ctx_valid)
//   and written by each reconstruction, forwarded to the block issued in the cycle it arrives.
//   J_I4 is the saturating sum of the 16 J4 plus LR(QP, len_ue(mb_type of I_NxN)).
// Latency: start accepted in cycle 0; block 0 issued in cycle 6, the last block in cycle 180,
//   after which the loop accepts the next start (interval 181 cycles); md_i4_done_valid in
//   cycle 188 (loop cycles; cycle 5 lasts until the context is valid). Per block: issue 1,
//   SATD4 4, compare and select 2, fv_tq_blk4 12 (= 19).
// Handshakes: md_i4_start_valid/ready is a stream (ready from the state register only);
//   md_i4_ctx_valid a level; the source read returns the row one cycle after md_i4_src_rd_en;
//   md_i4_blk_valid and md_i4_done_valid are one-cycle events without back-pressure.
// Reset: rst_n resets the state, counters and valids; datapath registers load with enables.
module fv_md_i4loop (
  // Clock and reset
  input  wire            clk,                // clock
  input  wire            rst_n,              // reset, active low, asynchronous
  // Start of an MB: its QP, slice type and context (doc/interfaces.rst, FV_NCR fields)
  input  wire            md_i4_start_valid,  // MB offered
  output wire            md_i4_start_ready,  // loop free
  input  wire [     5:0] md_i4_start_qp,     // QP_row
  input  wire [     1:0] md_i4_start_ft,     // frame type FV_FTYPE_*
  input  wire [     3:0] md_i4_start_avl,    // neighbor availability FV_AVL_* bits
  // Context of the started MB, taken in loop cycle 5 (the loop waits there until it is valid)
  input  wire            md_i4_ctx_valid,    // the context below belongs to the started MB
  input  wire [16*8-1:0] md_i4_ctx_top,      // B bottom row, luma (TOP)
  input  wire [ 4*8-1:0] md_i4_ctx_trt,      // C bottom row, first 4 luma (TRT)
  input  wire [   8-1:0] md_i4_ctx_tly,      // D bottom-right luma (TLY)
  input  wire [16*8-1:0] md_i4_ctx_lft,      // A right column, luma, top down (LFT)
  input  wire [ 4*4-1:0] md_i4_ctx_i4a,      // A right-column Intra4x4 modes, top down
  input  wire [ 4*4-1:0] md_i4_ctx_i4b,      // B bottom-row Intra4x4 modes, left to right
  // Source rows of the MB (FLB luma words 0..15)
  output reg             md_i4_src_rd_en,    // read strobe
  output reg  [     3:0] md_i4_src_rd_row,   // luma row
  input  wire [ 128-1:0] md_i4_src_rd_data,  // row, byte x = sample x, 1 cycle after
  // Chosen block event (compare output)
  output wire            md_i4_blk_valid,    // a block's mode is chosen
  output wire [     3:0] md_i4_blk_idx,      // its luma4x4BlkIdx
  output wire [     3:0] md_i4_blk_mode,     // its Intra4x4PredMode
  output wire [16*8-1:0] md_i4_blk_pred,     // its prediction, sample (x, y) at 4y + x
  // MB result event
  output reg             md_i4_done_valid,   // the 16th block is chosen (one cycle)
  output reg  [    19:0] md_i4_done_cost,    // J_I4
  // Running sum: LR(QP, len_ue(mbt)) plus the J4 of the blocks chosen so far (from the
  // cycle after each block event of the MB; it only grows)
  output wire [    19:0] md_i4_acc_cost,
  output reg  [16*4-1:0] md_i4_done_i4m,     // Intra4x4PredMode, luma4x4BlkIdx order
  output reg  [16*4-1:0] md_i4_done_i4c      // coded modes (FV_I4C), luma4x4BlkIdx order
);

  `include "fv_defs.vh"

  // Loop states
  localparam [1:0] ST_IDLE = 2'd0;  // free; accepts a start
  localparam [1:0] ST_RUN = 2'd1;  // loop cycles 1 .. LC_LAST
  localparam integer LC_W = 8;  // loop cycle counter
  localparam [LC_W-1:0] LC_LAST = 8'd180;  // issue cycle of the last block
  localparam [LC_W-1:0] LC_CTX = 8'd5;  // the context is taken here (block 0 issues next)
  // Sideband of fv_tq_blk4: epoch and block position
  localparam integer TSB_W = 5;
  localparam integer NBLK = 16;

  // Issue schedule, block ordinal k = 0..15 (doc/md.rst, L: Intra4x4 loop): loop cycle of the
  // issue, position {y, x}, and whether the block is the first of a pair issued in
  // consecutive cycles (its source rows are read four cycles earlier than the second's).
  // Each issue is 19 cycles after the latest issue of the blocks it depends on.
  function automatic [LC_W-1:0] iss_lc;
    input [3:0] k;
    begin
      case (k)
        4'd0:    iss_lc = 8'd6;
        4'd1:    iss_lc = 8'd25;
        4'd2:    iss_lc = 8'd44;
        4'd3:    iss_lc = 8'd45;
        4'd4:    iss_lc = 8'd63;
        4'd5:    iss_lc = 8'd64;
        4'd6:    iss_lc = 8'd83;
        4'd7:    iss_lc = 8'd84;
        4'd8:    iss_lc = 8'd102;
        4'd9:    iss_lc = 8'd103;
        4'd10:   iss_lc = 8'd122;
        4'd11:   iss_lc = 8'd123;
        4'd12:   iss_lc = 8'd141;
        4'd13:   iss_lc = 8'd142;
        4'd14:   iss_lc = 8'd161;
        default: iss_lc = 8'd180;
      endcase
    end
  endfunction

  function automatic [3:0] iss_pos;
    input [3:0] k;
    begin
      case (k)
        4'd0:    iss_pos = 4'b00_00;
        4'd1:    iss_pos = 4'b00_01;
        4'd2:    iss_pos = 4'b00_10;
        4'd3:    iss_pos = 4'b01_00;
        4'd4:    iss_pos = 4'b00_11;
        4'd5:    iss_pos = 4'b01_01;
        4'd6:    iss_pos = 4'b01_10;
        4'd7:    iss_pos = 4'b10_00;
        4'd8:    iss_pos = 4'b01_11;
        4'd9:    iss_pos = 4'b10_01;
        4'd10:   iss_pos = 4'b10_10;
        4'd11:   iss_pos = 4'b11_00;
        4'd12:   iss_pos = 4'b10_11;
        4'd13:   iss_pos = 4'b11_01;
        4'd14:   iss_pos = 4'b11_10;
        default: iss_pos = 4'b11_11;
      endcase
    end
  endfunction

  function automatic iss_first;
    input [3:0] k;
    begin
      iss_first = (k >= 4'd2) && (k <= 4'd12) && !k[0];
    end
  endfunction

  // luma4x4BlkIdx of position {y, x}
  function automatic [3:0] blk_idx;
    input [3:0] p;
    begin
      blk_idx = {p[3], p[1], p[2], p[0]};
    end
  endfunction

  // Top-right availability inside the MB (the top-right block precedes in luma4x4BlkIdx
  // order): positions (0,1), (2,1), (0,2), (1,2), (2,2), (0,3), (2,3)
  function automatic tr_inside;
    input [3:0] p;
    begin
      case (p)
        4'b01_00, 4'b01_10, 4'b10_00, 4'b10_01, 4'b10_10, 4'b11_00, 4'b11_10: tr_inside = 1'b1;
        default:                                                              tr_inside = 1'b0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Control: state, phase, step, epoch
  // ---------------------------------------------------------------------------------------
  reg  [     1:0] md_i4_st_q;
  reg  [LC_W-1:0] md_i4_lc_q;
  reg             md_i4_epoch_q;
  wire            md_i4_start = md_i4_start_valid && md_i4_start_ready;
  wire            md_i4_run = (md_i4_st_q == ST_RUN);
  // Cycle 5 waits for the context; block 0's source rows (cycles 1..4) are already read
  wire            md_i4_at_ctx = md_i4_run && (md_i4_lc_q == LC_CTX);
  wire            md_i4_ctx_take = md_i4_at_ctx && md_i4_ctx_valid;

  assign md_i4_start_ready = (md_i4_st_q == ST_IDLE);

  reg [     1:0] md_i4_st_nxt;
  reg [LC_W-1:0] md_i4_lc_nxt;
  always @* begin
    md_i4_st_nxt = md_i4_st_q;
    md_i4_lc_nxt = md_i4_lc_q;
    case (md_i4_st_q)
      ST_IDLE: begin
        if (md_i4_start_valid) begin
          md_i4_st_nxt = ST_RUN;
          md_i4_lc_nxt = 8'd1;
        end
      end
      ST_RUN: begin
        if (md_i4_lc_q == LC_LAST) begin
          md_i4_st_nxt = ST_IDLE;
        end else if (!md_i4_at_ctx || md_i4_ctx_valid) begin
          md_i4_lc_nxt = md_i4_lc_q + 8'd1;
        end
      end
      default: md_i4_st_nxt = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_i4_st_q    <= ST_IDLE;
      md_i4_lc_q    <= {LC_W{1'b0}};
      md_i4_epoch_q <= 1'b0;
    end else begin
      md_i4_st_q <= md_i4_st_nxt;
      md_i4_lc_q <= md_i4_lc_nxt;
      if (md_i4_start) begin
        md_i4_epoch_q <= ~md_i4_epoch_q;
      end
    end
  end

  // Issue and source-read decode of the loop cycle: block k issues at iss_lc(k); its four
  // source rows are read at iss_lc(k) - 9 .. - 6 (first of a pair) or - 5 .. - 2 (others)
  reg                md_i4_iss;
  reg                md_i4_ioff;  // issue register set: ordinal parity
  reg     [     3:0] md_i4_ipos;
  reg                md_i4_rd;
  reg                md_i4_rd_off;
  reg     [     3:0] md_i4_rd_pos;
  reg     [     1:0] md_i4_rd_k;
  reg     [LC_W-1:0] md_i4_rd_base;
  reg     [LC_W-1:0] md_i4_rd_d;
  integer            ko;
  always @* begin
    md_i4_iss     = 1'b0;
    md_i4_ioff    = 1'b0;
    md_i4_ipos    = 4'd0;
    md_i4_rd      = 1'b0;
    md_i4_rd_off  = 1'b0;
    md_i4_rd_pos  = 4'd0;
    md_i4_rd_k    = 2'd0;
    md_i4_rd_base = {LC_W{1'b0}};
    md_i4_rd_d    = {LC_W{1'b0}};
    for (ko = 0; ko < NBLK; ko = ko + 1) begin
      if (md_i4_run && (md_i4_lc_q == iss_lc(ko[3:0]))) begin
        md_i4_iss  = 1'b1;
        md_i4_ioff = ko[0];
        md_i4_ipos = iss_pos(ko[3:0]);
      end
      md_i4_rd_base = iss_lc(ko[3:0]) - (iss_first(ko[3:0]) ? 8'd9 : 8'd5);
      md_i4_rd_d    = md_i4_lc_q - md_i4_rd_base;
      if (md_i4_run && (md_i4_lc_q >= md_i4_rd_base) && (md_i4_rd_d < 8'd4)) begin
        md_i4_rd     = 1'b1;
        md_i4_rd_off = ko[0];
        md_i4_rd_pos = iss_pos(ko[3:0]);
        md_i4_rd_k   = md_i4_rd_d[1:0];
      end
    end
  end


  // ---------------------------------------------------------------------------------------
  // MB constants: QP, availability, context modes, LR(QP, 1), LR(QP, 4), LR(QP, len_ue(mbt))
  // ---------------------------------------------------------------------------------------
  reg [5:0] md_i4_qp_q;
  reg [3:0] md_i4_avl_q;
  reg [4*4-1:0] md_i4_i4a_q;
  reg [4*4-1:0] md_i4_i4b_q;
  wire [FV_COST_W-1:0] md_i4_lr1;
  wire [FV_COST_W-1:0] md_i4_lr4;
  wire [FV_COST_W-1:0] md_i4_lrm;
  wire md_i4_lr1_v;
  wire md_i4_lr4_v;
  wire md_i4_lrm_v;
  // len_ue(mb_type of I_NxN): codeNum 0 (I slice) 1 bit, 5 (P) 5 bits, 23 (B) 9 bits
  wire [3:0] md_i4_mbt_bits = (md_i4_start_ft == FV_FTYPE_P) ? 4'd5 :
    (md_i4_start_ft == FV_FTYPE_B) ? 4'd9 : 4'd1;

  always @(posedge clk) begin
    if (md_i4_start) begin
      md_i4_qp_q  <= md_i4_start_qp;
      md_i4_avl_q <= md_i4_start_avl;
    end
    if (md_i4_ctx_take) begin
      md_i4_i4a_q <= md_i4_ctx_i4a;
      md_i4_i4b_q <= md_i4_ctx_i4b;
    end
  end

  fv_md_lr #(
    .R_W   (4),
    .COST_W(FV_COST_W)
  ) u_lr1 (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_i4_start),
    .md_lr_in_qp    (md_i4_start_qp),
    .md_lr_in_bits  (4'd1),
    .md_lr_out_valid(md_i4_lr1_v),
    .md_lr_out_cost (md_i4_lr1)
  );

  fv_md_lr #(
    .R_W   (4),
    .COST_W(FV_COST_W)
  ) u_lr4 (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_i4_start),
    .md_lr_in_qp    (md_i4_start_qp),
    .md_lr_in_bits  (4'd4),
    .md_lr_out_valid(md_i4_lr4_v),
    .md_lr_out_cost (md_i4_lr4)
  );

  fv_md_lr #(
    .R_W   (4),
    .COST_W(FV_COST_W)
  ) u_lrm (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_i4_start),
    .md_lr_in_qp    (md_i4_start_qp),
    .md_lr_in_bits  (md_i4_mbt_bits),
    .md_lr_out_valid(md_i4_lrm_v),
    .md_lr_out_cost (md_i4_lrm)
  );

  // The LR results are read from their registers long after the start (first use in cycle 12)
  wire md_i4_lr_unused = &{1'b0, md_i4_lr1_v, md_i4_lr4_v, md_i4_lrm_v};

  // ---------------------------------------------------------------------------------------
  // Source strips: four rows of the block of each offset, read during the previous step
  // ---------------------------------------------------------------------------------------
  reg md_i4_rd_v_q;  // a row read was issued in the previous cycle
  reg md_i4_rd_off_q;  // its offset
  reg [1:0] md_i4_rd_k_q;  // its row within the block
  reg [1:0] md_i4_rd_x_q;  // its block column
  reg [127:0] md_i4_srcq_q[0:1];  // source strip per offset: sample (x, y) at 4y + x

  always @* begin
    md_i4_src_rd_en  = md_i4_rd;
    md_i4_src_rd_row = {md_i4_rd_pos[3:2], md_i4_rd_k};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_i4_rd_v_q <= 1'b0;
    end else begin
      md_i4_rd_v_q <= md_i4_src_rd_en;
    end
  end

  always @(posedge clk) begin
    if (md_i4_src_rd_en) begin
      md_i4_rd_off_q <= md_i4_rd_off;
      md_i4_rd_k_q   <= md_i4_rd_k;
      md_i4_rd_x_q   <= md_i4_rd_pos[1:0];
    end
    if (md_i4_rd_v_q) begin
      md_i4_srcq_q[md_i4_rd_off_q][{
        md_i4_rd_k_q, 5'd0
      } +: 32] <= md_i4_src_rd_data[{
        md_i4_rd_x_q, 5'd0
      } +: 32];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reconstruction from fv_tq_blk4 and the neighbor line registers
  // ---------------------------------------------------------------------------------------
  wire                md_i4_rec_valid;
  wire    [ 16*8-1:0] md_i4_rec_data;
  wire    [TSB_W-1:0] md_i4_rec_sb;
  wire                md_i4_rec_wr = md_i4_rec_valid && (md_i4_rec_sb[4] == md_i4_epoch_q);
  wire    [      1:0] md_i4_rec_x = md_i4_rec_sb[1:0];
  wire    [      1:0] md_i4_rec_y = md_i4_rec_sb[3:2];
  // position of the block whose top-left sample is this block's bottom-right: (x + 1, y + 1)
  wire    [      3:0] md_i4_rec_pd = md_i4_rec_sb[3:0] + 4'd5;

  reg     [ 20*8-1:0] md_i4_topl_q;  // row above each block column, 16 + 4 top-right
  reg     [ 16*8-1:0] md_i4_leftl_q;  // column left of each block row
  reg     [ 16*8-1:0] md_i4_corn_q;  // top-left sample of each block, position 4y + x
  reg     [ 20*8-1:0] md_i4_topl_nxt;
  reg     [ 16*8-1:0] md_i4_leftl_nxt;
  reg     [ 16*8-1:0] md_i4_corn_nxt;
  integer             kl;

  // Next state of the line registers: the context when taken, else the arriving
  // reconstruction (of this MB: its first one comes after block 0's issue, after the take).
  // The issue stage reads these next-state values, which forwards a reconstruction to the
  // block issued in the cycle it arrives.
  always @* begin
    md_i4_topl_nxt  = md_i4_topl_q;
    md_i4_leftl_nxt = md_i4_leftl_q;
    md_i4_corn_nxt  = md_i4_corn_q;
    kl              = 0;
    if (md_i4_ctx_take) begin
      md_i4_topl_nxt         = {md_i4_ctx_trt, md_i4_ctx_top};
      md_i4_leftl_nxt        = md_i4_ctx_lft;
      md_i4_corn_nxt[0 +: 8] = md_i4_ctx_tly;
      for (kl = 1; kl < 4; kl = kl + 1) begin
        md_i4_corn_nxt[kl*8 +: 8]     = md_i4_ctx_top[(4*kl-1)*8 +: 8];  // (x, 0)
        md_i4_corn_nxt[(4*kl)*8 +: 8] = md_i4_ctx_lft[(4*kl-1)*8 +: 8];  // (0, y)
      end
    end else if (md_i4_rec_wr) begin
      md_i4_topl_nxt[{1'b0, md_i4_rec_x, 5'd0} +: 32] = md_i4_rec_data[12*8 +: 32];  // bottom row
      for (kl = 0; kl < 4; kl = kl + 1) begin
        md_i4_leftl_nxt[{md_i4_rec_y, kl[1:0], 3'd0} +: 8] = md_i4_rec_data[(4*kl+3)*8 +: 8];
      end
      if ((md_i4_rec_x != 2'd3) && (md_i4_rec_y != 2'd3)) begin
        md_i4_corn_nxt[{md_i4_rec_pd, 3'd0} +: 8] = md_i4_rec_data[15*8 +: 8];
      end
    end
  end

  always @(posedge clk) begin
    if (md_i4_ctx_take || md_i4_rec_wr) begin
      md_i4_topl_q  <= md_i4_topl_nxt;
      md_i4_leftl_q <= md_i4_leftl_nxt;
      md_i4_corn_q  <= md_i4_corn_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Issue: neighbors, availability, predicted mode, the nine predictions
  // ---------------------------------------------------------------------------------------
  wire [1:0] md_i4_ix = md_i4_ipos[1:0];
  wire [1:0] md_i4_iy = md_i4_ipos[3:2];
  wire md_i4_av_a = md_i4_avl_q[FV_AVL_A];
  wire md_i4_av_b = md_i4_avl_q[FV_AVL_B];
  wire md_i4_av_c = md_i4_avl_q[FV_AVL_C];
  wire md_i4_av_d = md_i4_avl_q[FV_AVL_D];

  wire md_i4_top_av = (md_i4_iy != 2'd0) || md_i4_av_b;
  wire md_i4_left_av = (md_i4_ix != 2'd0) || md_i4_av_a;
  wire       md_i4_corner_av = ((md_i4_ix != 2'd0) && (md_i4_iy != 2'd0)) ||
    ((md_i4_ix == 2'd0) && (md_i4_iy == 2'd0) && md_i4_av_d) ||
    ((md_i4_ix != 2'd0) && (md_i4_iy == 2'd0) && md_i4_av_b) ||
    ((md_i4_ix == 2'd0) && (md_i4_iy != 2'd0) && md_i4_av_a);
  wire       md_i4_tr_av = (md_i4_iy == 2'd0) ?
    ((md_i4_ix == 2'd3) ? md_i4_av_c : md_i4_av_b) : tr_inside(
    md_i4_ipos
  );

  wire [8*8-1:0] md_i4_n_top = md_i4_topl_nxt[{1'b0, md_i4_ix, 5'd0} +: 64];
  wire [4*8-1:0] md_i4_n_left = md_i4_leftl_nxt[{md_i4_iy, 5'd0} +: 32];
  wire [8-1:0] md_i4_n_corner = md_i4_corn_nxt[{md_i4_ipos, 3'd0} +: 8];

  // Chosen modes of this MB's blocks (position 4y + x) and coded modes
  reg [16*4-1:0] md_i4_modes_q;
  reg [16*4-1:0] md_i4_i4c_q;

  // predIntra4x4PredMode (clause 8.3.1.1); A is position - 1, B position - 4 inside the MB
  wire [3:0] md_i4_ipos_a = md_i4_ipos - 4'd1;
  wire [3:0] md_i4_ipos_b = md_i4_ipos - 4'd4;
  wire [3:0] md_i4_mode_a = (md_i4_ix != 2'd0) ? md_i4_modes_q[{md_i4_ipos_a, 2'd0} +: 4] :
    md_i4_i4a_q[{md_i4_iy, 2'd0} +: 4];
  wire [3:0] md_i4_mode_b = (md_i4_iy != 2'd0) ? md_i4_modes_q[{md_i4_ipos_b, 2'd0} +: 4] :
    md_i4_i4b_q[{md_i4_ix, 2'd0} +: 4];
  wire md_i4_dcpf = ((md_i4_ix == 2'd0) && !md_i4_av_a) || ((md_i4_iy == 2'd0) && !md_i4_av_b);
  wire [3:0] md_i4_pmode = md_i4_dcpf ? FV_I4_DC :
    ((md_i4_mode_a < md_i4_mode_b) ? md_i4_mode_a : md_i4_mode_b);

  wire [9*16*8-1:0] md_i4_pred9;
  wire [8:0] md_i4_mask9;

  fv_md_i4pred u_pred (
    .md_ip_top      (md_i4_n_top),
    .md_ip_left     (md_i4_n_left),
    .md_ip_corner   (md_i4_n_corner),
    .md_ip_top_av   (md_i4_top_av),
    .md_ip_tr_av    (md_i4_tr_av),
    .md_ip_left_av  (md_i4_left_av),
    .md_ip_corner_av(md_i4_corner_av),
    .md_ip_pred     (md_i4_pred9),
    .md_ip_mask     (md_i4_mask9)
  );

  // Issue registers, one set per offset, held until the offset's next issue (19 cycles)
  reg [   9*16*8-1:0] md_i4_p_pred_q [0:1];
  reg [          8:0] md_i4_p_mask_q [0:1];
  reg [      128-1:0] md_i4_p_src_q  [0:1];
  reg [          3:0] md_i4_p_pmode_q[0:1];
  reg [          3:0] md_i4_p_pos_q  [0:1];
  reg [          5:0] md_i4_p_qp_q   [0:1];
  reg [FV_COST_W-1:0] md_i4_p_lr1_q  [0:1];
  reg [FV_COST_W-1:0] md_i4_p_lr4_q  [0:1];
  reg                 md_i4_p_ep_q   [0:1];

  always @(posedge clk) begin
    if (md_i4_iss) begin
      md_i4_p_pred_q[md_i4_ioff]  <= md_i4_pred9;
      md_i4_p_mask_q[md_i4_ioff]  <= md_i4_mask9;
      md_i4_p_src_q[md_i4_ioff]   <= md_i4_srcq_q[md_i4_ioff];
      md_i4_p_pmode_q[md_i4_ioff] <= md_i4_pmode;
      md_i4_p_pos_q[md_i4_ioff]   <= md_i4_ipos;
      md_i4_p_qp_q[md_i4_ioff]    <= md_i4_qp_q;
      md_i4_p_lr1_q[md_i4_ioff]   <= md_i4_lr1;
      md_i4_p_lr4_q[md_i4_ioff]   <= md_i4_lr4;
      md_i4_p_ep_q[md_i4_ioff]    <= md_i4_epoch_q;
    end
  end

  reg md_i4_iss_q;  // a block was issued in the previous cycle
  reg md_i4_ioff_q;  // its offset

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_i4_iss_q <= 1'b0;
    end else begin
      md_i4_iss_q <= md_i4_iss;
    end
  end

  always @(posedge clk) begin
    if (md_i4_iss) begin
      md_i4_ioff_q <= md_i4_ioff;
    end
  end

  // ---------------------------------------------------------------------------------------
  // SATD4 of the nine modes
  // ---------------------------------------------------------------------------------------
  wire [9*15-1:0] md_i4_satd9;
  wire [     8:0] md_i4_sd_v;
  wire [     8:0] md_i4_sd_off;

  genvar gm;
  generate
    for (gm = 0; gm < 9; gm = gm + 1) begin : g_satd
      fv_md_satd4 #(
        .SB_W(1)
      ) u_satd4 (
        .clk            (clk),
        .rst_n          (rst_n),
        .md_sd_in_valid (md_i4_iss_q),
        .md_sd_in_src   (md_i4_p_src_q[md_i4_ioff_q]),
        .md_sd_in_pred  (md_i4_p_pred_q[md_i4_ioff_q][gm*128 +: 128]),
        .md_sd_in_sb    (md_i4_ioff_q),
        .md_sd_out_valid(md_i4_sd_v[gm]),
        .md_sd_out_satd (md_i4_satd9[gm*15 +: 15]),
        .md_sd_out_sb   (md_i4_sd_off[gm])
      );
    end
  endgenerate

  // Units 1..8 run in lockstep with unit 0, whose valid and sideband are used
  wire                 md_i4_sd_unused = &{1'b0, md_i4_sd_v[8:1], md_i4_sd_off[8:1]};
  wire                 md_i4_c_off = md_i4_sd_off[0];

  // ---------------------------------------------------------------------------------------
  // Compare and select
  // ---------------------------------------------------------------------------------------
  reg                  md_i4_c1_off_q;  // offset of the block in compare stage 1
  wire                 md_i4_cv;
  wire [          3:0] md_i4_cmode;
  wire [FV_COST_W-1:0] md_i4_ccost;
  wire [     16*8-1:0] md_i4_cpred;
  wire [     16*9-1:0] md_i4_cres;
  wire                 md_i4_coff;

  always @(posedge clk) begin
    if (md_i4_sd_v[0]) begin
      md_i4_c1_off_q <= md_i4_c_off;
    end
  end

  fv_md_i4cmp #(
    .COST_W(FV_COST_W),
    .SB_W  (1)
  ) u_cmp (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_ic_in_valid (md_i4_sd_v[0]),
    .md_ic_in_satd  (md_i4_satd9),
    .md_ic_in_mask  (md_i4_p_mask_q[md_i4_c_off]),
    .md_ic_in_pmode (md_i4_p_pmode_q[md_i4_c_off]),
    .md_ic_in_lr1   (md_i4_p_lr1_q[md_i4_c_off]),
    .md_ic_in_lr4   (md_i4_p_lr4_q[md_i4_c_off]),
    .md_ic_in_sb    (md_i4_c_off),
    .md_ic_pred     (md_i4_p_pred_q[md_i4_c1_off_q]),
    .md_ic_src      (md_i4_p_src_q[md_i4_c1_off_q]),
    .md_ic_out_valid(md_i4_cv),
    .md_ic_out_mode (md_i4_cmode),
    .md_ic_out_cost (md_i4_ccost),
    .md_ic_out_pred (md_i4_cpred),
    .md_ic_out_res  (md_i4_cres),
    .md_ic_out_sb   (md_i4_coff)
  );

  wire [3:0] md_i4_cpos = md_i4_p_pos_q[md_i4_coff];
  wire [3:0] md_i4_cpm = md_i4_p_pmode_q[md_i4_coff];
  wire       md_i4_cfirst = (md_i4_cpos == 4'd0);
  wire       md_i4_clast = (md_i4_cpos == 4'd15);

  assign md_i4_blk_valid = md_i4_cv;
  assign md_i4_blk_idx   = blk_idx(md_i4_cpos);
  assign md_i4_blk_mode  = md_i4_cmode;
  assign md_i4_blk_pred  = md_i4_cpred;

  // ---------------------------------------------------------------------------------------
  // Reconstruction of the chosen block (intra rounding, QP_row)
  // ---------------------------------------------------------------------------------------
  wire             md_i4_lvl_valid;
  wire [16*16-1:0] md_i4_lvl_data;
  wire [TSB_W-1:0] md_i4_lvl_sb;

  fv_tq_blk4 #(
    .SB_W(TSB_W)
  ) u_blk4 (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (md_i4_cv),
    .tq_in_res   (md_i4_cres),
    .tq_in_pred  (md_i4_cpred),
    .tq_in_qp    (md_i4_p_qp_q[md_i4_coff]),
    .tq_in_intra (1'b1),
    .tq_in_sb    ({md_i4_p_ep_q[md_i4_coff], md_i4_cpos}),
    .tq_lvl_valid(md_i4_lvl_valid),
    .tq_lvl_data (md_i4_lvl_data),
    .tq_lvl_sb   (md_i4_lvl_sb),
    .tq_rec_valid(md_i4_rec_valid),
    .tq_rec_data (md_i4_rec_data),
    .tq_rec_sb   (md_i4_rec_sb)
  );

  // The levels are recomputed by reconstruction (tq); md uses only the reconstructed samples
  wire            md_i4_lvl_unused = &{1'b0, md_i4_lvl_valid, md_i4_lvl_data, md_i4_lvl_sb};

  // ---------------------------------------------------------------------------------------
  // Modes, coded modes, J_I4
  // ---------------------------------------------------------------------------------------
  wire [     3:0] md_i4_rem = (md_i4_cmode < md_i4_cpm) ? md_i4_cmode : md_i4_cmode - 4'd1;
  wire [     3:0] md_i4_code = (md_i4_cmode == md_i4_cpm) ? 4'b1000 : {1'b0, md_i4_rem[2:0]};
  // rem_intra4x4_pred_mode is at most 7
  wire            md_i4_rem_unused = &{1'b0, md_i4_rem[3]};

  reg  [16*4-1:0] md_i4_modes_nxt;
  reg  [16*4-1:0] md_i4_i4c_nxt;
  always @* begin
    md_i4_modes_nxt                          = md_i4_modes_q;
    md_i4_i4c_nxt                            = md_i4_i4c_q;
    md_i4_modes_nxt[{md_i4_cpos, 2'd0} +: 4] = md_i4_cmode;
    md_i4_i4c_nxt[{md_i4_cpos, 2'd0} +: 4]   = md_i4_code;
  end

  reg [FV_COST_W-1:0] md_i4_jsum_q;
  assign md_i4_acc_cost = md_i4_jsum_q;
  wire [FV_COST_W-1:0] md_i4_jbase = md_i4_cfirst ? md_i4_lrm : md_i4_jsum_q;
  wire [FV_COST_W:0] md_i4_jadd = {1'b0, md_i4_jbase} + {1'b0, md_i4_ccost};
  wire [FV_COST_W-1:0] md_i4_jsum_nxt = md_i4_jadd[FV_COST_W] ? FV_COST_MAX :
    md_i4_jadd[FV_COST_W-1:0];

  always @(posedge clk) begin
    if (md_i4_cv) begin
      md_i4_modes_q <= md_i4_modes_nxt;
      md_i4_i4c_q   <= md_i4_i4c_nxt;
      md_i4_jsum_q  <= md_i4_jsum_nxt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_i4_done_valid <= 1'b0;
    end else begin
      md_i4_done_valid <= md_i4_cv && md_i4_clast;
    end
  end

  integer kd;
  always @(posedge clk) begin
    if (md_i4_cv && md_i4_clast) begin
      md_i4_done_cost <= md_i4_jsum_nxt;
      for (kd = 0; kd < 16; kd = kd + 1) begin
        md_i4_done_i4m[blk_idx(kd[3:0])*4 +: 4] <= md_i4_modes_nxt[kd*4 +: 4];
        md_i4_done_i4c[blk_idx(kd[3:0])*4 +: 4] <= md_i4_i4c_nxt[kd*4 +: 4];
      end
    end
  end

endmodule
