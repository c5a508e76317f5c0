// fv_md_intra: Intra16x16 and chroma intra decisions of one MB (doc/algorithms-coding.rst,
//   Intra16x16 decision and Chroma intra decision; doc/md.rst, F: candidates):
//     D16(m) = SATD16(source - pred16(m)), m16 = lowest D16 (lower mode on ties),
//     J_I16 = D16(m16) + LR(QP, len_ue(mbt_I16(m16))),
//     Jc(m) = SATD(Cb) + SATD(Cr) + LR(QP, len_ue(m)), the chroma mode = lowest Jc (lower on ties),
//   over the allowed modes; then the prediction words of m16 and of the chroma mode.
// Function: fixed schedule from the start transfer (cycle 0): prediction generators fv_md_i16p
//   and two fv_md_cip (Cb, Cr) prepared in cycle 0 and ready in cycle 5; cycles 5..20 generate
//   the 16x4 strips of the four luma modes, cycles 21..28 the 8x8 Cb and Cr blocks of the four
//   chroma modes (disallowed modes are generated and ignored); four fv_md_satd4 give the SATD of
//   four 4x4 blocks a cycle, summed and accumulated per mode (cycle 34 holds the last);
//   cycle 35 compares D16 and forms Jc, cycle 36 J_I16 and the chroma choice; cycles 37..62
//   regenerate the chosen predictions and write them (16 luma words, 4 Cb, 4 Cr words in the
//   FV_SRCW layout); md_in_done_valid in cycle 63.
// Latency: 63 cycles from the start transfer to the done event; the next start is accepted in
//   cycle 64 at the earliest. The source and context must be held from the start through done.
// Handshakes: md_in_start_valid/ready stream (ready from the state register); md_in_wr_* and
//   md_in_done_* are events without back-pressure.
// Reset: rst_n resets the state, counter and valids; datapath registers load with enables.
module fv_md_intra (
  // Clock and reset
  input  wire              clk,                // clock
  input  wire              rst_n,              // reset, active low, asynchronous
  // Start: QP, frame type, availability and the context edges of doc/interfaces.rst FV_NCR
  input  wire              md_in_start_valid,  // MB offered
  output wire              md_in_start_ready,  // unit free
  input  wire [       5:0] md_in_start_qp,     // QP_row
  input  wire [       1:0] md_in_start_ft,     // frame type FV_FTYPE_*
  input  wire [       3:0] md_in_start_avl,    // neighbor availability FV_AVL_* bits
  input  wire [  16*8-1:0] md_in_start_top,    // TOP: B bottom row, luma
  input  wire [  16*8-1:0] md_in_start_lft,    // LFT: A right column, luma
  input  wire [       7:0] md_in_start_tly,    // TLY: D bottom-right luma
  input  wire [   8*8-1:0] md_in_start_tcb,    // TCB: B bottom row, Cb
  input  wire [   8*8-1:0] md_in_start_tcr,    // TCR: B bottom row, Cr
  input  wire [   8*8-1:0] md_in_start_lcb,    // LCB: A right column, Cb
  input  wire [   8*8-1:0] md_in_start_lcr,    // LCR: A right column, Cr
  input  wire [       7:0] md_in_start_tlcb,   // TLCB: D bottom-right Cb
  input  wire [       7:0] md_in_start_tlcr,   // TLCR: D bottom-right Cr
  // Source of the MB, FV_SRCW layout (word w at [128 w +: 128]), held until done
  input  wire [24*128-1:0] md_in_src,
  // Prediction words of the chosen modes, FV_SRCW word index (luma 0..15, Cb 16..19, Cr 20..23)
  output reg               md_in_wr_en,        // write strobe
  output reg  [       4:0] md_in_wr_addr,      // word index
  output reg  [     127:0] md_in_wr_data,      // word
  // Result
  output reg               md_in_done_valid,   // decisions and writes complete (one cycle)
  output reg  [      19:0] md_in_done_j16,     // J_I16
  output reg  [       1:0] md_in_done_m16,     // chosen Intra16x16 mode
  output reg  [       1:0] md_in_done_cim      // chosen chroma mode
);

  `include "fv_defs.vh"

  localparam integer CW = FV_COST_W;
  localparam integer TW = 7;  // schedule counter
  // Schedule (cycles from the start transfer)
  localparam [TW-1:0] T_GEN_Y = 7'd5;  // first luma strip generated
  localparam [TW-1:0] T_GEN_C = 7'd21;  // first chroma block generated
  localparam [TW-1:0] T_GEN_E = 7'd29;  // one past the last generation
  localparam [TW-1:0] T_CMP = 7'd35;  // D16 compare, Jc sums
  localparam [TW-1:0] T_JI16 = 7'd36;  // J_I16, chroma compare
  localparam [TW-1:0] T_WR_Y = 7'd37;  // luma strip regeneration (every 4 cycles, 4 strips)
  localparam [TW-1:0] T_WR_C = 7'd53;  // chroma regeneration
  localparam [TW-1:0] T_DONE = 7'd62;  // last write; done event in the next cycle
  // States
  localparam ST_IDLE = 1'b0;
  localparam ST_RUN = 1'b1;

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  reg           md_in_st_q;
  reg  [TW-1:0] md_in_t_q;
  wire          md_in_start = md_in_start_valid && md_in_start_ready;
  wire          md_in_run = (md_in_st_q == ST_RUN);

  assign md_in_start_ready = (md_in_st_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_in_st_q       <= ST_IDLE;
      md_in_t_q        <= {TW{1'b0}};
      md_in_done_valid <= 1'b0;
    end else begin
      md_in_done_valid <= md_in_run && (md_in_t_q == T_DONE);
      if (md_in_start) begin
        md_in_st_q <= ST_RUN;
        md_in_t_q  <= 7'd1;
      end else if (md_in_run && (md_in_t_q == T_DONE)) begin
        md_in_st_q <= ST_IDLE;
      end else if (md_in_run) begin
        md_in_t_q <= md_in_t_q + 7'd1;
      end
    end
  end

  reg [1:0] md_in_ft_q;

  always @(posedge clk) begin
    if (md_in_start) begin
      md_in_ft_q <= md_in_start_ft;
    end
  end

  // Rate terms LR(QP, k) for k = 1, 3, 5, 7, 9 (every mode-bit length used here)
  wire [5*CW-1:0] md_in_lr;
  wire [     4:0] md_in_lr_v;

  genvar gr;
  generate
    for (gr = 0; gr < 5; gr = gr + 1) begin : g_lr
      localparam [3:0] BITS = 2 * gr + 1;
      fv_md_lr #(
        .R_W   (4),
        .COST_W(CW)
      ) u_lr (
        .clk            (clk),
        .rst_n          (rst_n),
        .md_lr_in_valid (md_in_start),
        .md_lr_in_qp    (md_in_start_qp),
        .md_lr_in_bits  (BITS),
        .md_lr_out_valid(md_in_lr_v[gr]),
        .md_lr_out_cost (md_in_lr[gr*CW +: CW])
      );
    end
  endgenerate

  // The LR results are read from their registers from cycle 35 on
  wire md_in_lr_unused = &{1'b0, md_in_lr_v};

  // ---------------------------------------------------------------------------------------
  // Prediction generators
  // ---------------------------------------------------------------------------------------
  wire md_in_av_a = md_in_start_avl[FV_AVL_A];
  wire md_in_av_b = md_in_start_avl[FV_AVL_B];
  wire md_in_av_d = md_in_start_avl[FV_AVL_D];
  // Generation requests: search slots, then the regeneration of the chosen modes
  wire md_in_gy_srch = md_in_run && (md_in_t_q >= T_GEN_Y) && (md_in_t_q < T_GEN_C);
  wire md_in_gc_srch = md_in_run && (md_in_t_q >= T_GEN_C) && (md_in_t_q < T_GEN_E);
  wire [TW-1:0] md_in_ty = md_in_t_q - T_GEN_Y;
  wire [TW-1:0] md_in_tc = md_in_t_q - T_GEN_C;
  wire [TW-1:0] md_in_tw = md_in_t_q - T_WR_Y;
  wire       md_in_gy_wr = md_in_run && (md_in_t_q >= T_WR_Y) && (md_in_t_q < T_WR_C) &&
    (md_in_tw[1:0] == 2'd0);
  wire md_in_gc_wr = md_in_run && (md_in_t_q == T_WR_C);
  reg [1:0] md_in_m16_q;
  reg [1:0] md_in_cim_q;
  // Only the low bits of the slot offsets select a mode and strip
  wire md_in_t_unused = &{1'b0, md_in_ty[TW-1:4], md_in_tc[TW-1:3], md_in_tw[TW-1:4]};

  wire md_in_y_rdy;
  wire [3:0] md_in_y_mask;
  wire md_in_y_v;
  wire [64*8-1:0] md_in_y_pred;
  wire [1:0] md_in_y_sb;
  wire md_in_cb_rdy;
  wire [3:0] md_in_cb_mask;
  wire md_in_cb_v;
  wire [64*8-1:0] md_in_cb_pred;
  wire [2:0] md_in_cb_sb;
  wire md_in_cr_rdy;
  wire [3:0] md_in_cr_mask;
  wire md_in_cr_v;
  wire [64*8-1:0] md_in_cr_pred;
  wire [2:0] md_in_cr_sb;

  fv_md_i16p #(
    .SB_W(2)
  ) u_i16p (
    .clk                (clk),
    .rst_n              (rst_n),
    .md_i16_prep_valid  (md_in_start),
    .md_i16_prep_top    (md_in_start_top),
    .md_i16_prep_left   (md_in_start_lft),
    .md_i16_prep_corner (md_in_start_tly),
    .md_i16_prep_top_av (md_in_av_b),
    .md_i16_prep_left_av(md_in_av_a),
    .md_i16_prep_tl_av  (md_in_av_d),
    .md_i16_rdy         (md_in_y_rdy),
    .md_i16_mask        (md_in_y_mask),
    .md_i16_gen_valid   (md_in_gy_srch || md_in_gy_wr),
    .md_i16_gen_mode    (md_in_gy_srch ? md_in_ty[3:2] : md_in_m16_q),
    .md_i16_gen_strip   (md_in_gy_srch ? md_in_ty[1:0] : md_in_tw[3:2]),
    .md_i16_gen_sb      ({md_in_gy_srch, 1'b0}),
    .md_i16_out_valid   (md_in_y_v),
    .md_i16_out_pred    (md_in_y_pred),
    .md_i16_out_sb      (md_in_y_sb)
  );

  // Chroma: search slots alternate Cb (even) and Cr (odd) for modes 0..3
  fv_md_cip #(
    .SB_W(3)
  ) u_cip_cb (
    .clk                (clk),
    .rst_n              (rst_n),
    .md_cip_prep_valid  (md_in_start),
    .md_cip_prep_top    (md_in_start_tcb),
    .md_cip_prep_left   (md_in_start_lcb),
    .md_cip_prep_corner (md_in_start_tlcb),
    .md_cip_prep_top_av (md_in_av_b),
    .md_cip_prep_left_av(md_in_av_a),
    .md_cip_prep_tl_av  (md_in_av_d),
    .md_cip_rdy         (md_in_cb_rdy),
    .md_cip_mask        (md_in_cb_mask),
    .md_cip_gen_valid   ((md_in_gc_srch && !md_in_tc[0]) || md_in_gc_wr),
    .md_cip_gen_mode    (md_in_gc_srch ? md_in_tc[2:1] : md_in_cim_q),
    .md_cip_gen_sb      ({md_in_gc_srch, md_in_tc[2:1]}),
    .md_cip_out_valid   (md_in_cb_v),
    .md_cip_out_pred    (md_in_cb_pred),
    .md_cip_out_sb      (md_in_cb_sb)
  );

  fv_md_cip #(
    .SB_W(3)
  ) u_cip_cr (
    .clk                (clk),
    .rst_n              (rst_n),
    .md_cip_prep_valid  (md_in_start),
    .md_cip_prep_top    (md_in_start_tcr),
    .md_cip_prep_left   (md_in_start_lcr),
    .md_cip_prep_corner (md_in_start_tlcr),
    .md_cip_prep_top_av (md_in_av_b),
    .md_cip_prep_left_av(md_in_av_a),
    .md_cip_prep_tl_av  (md_in_av_d),
    .md_cip_rdy         (md_in_cr_rdy),
    .md_cip_mask        (md_in_cr_mask),
    .md_cip_gen_valid   ((md_in_gc_srch && md_in_tc[0]) || md_in_gc_wr),
    .md_cip_gen_mode    (md_in_gc_srch ? md_in_tc[2:1] : md_in_cim_q),
    .md_cip_gen_sb      ({md_in_gc_srch, md_in_tc[2:1]}),
    .md_cip_out_valid   (md_in_cr_v),
    .md_cip_out_pred    (md_in_cr_pred),
    .md_cip_out_sb      (md_in_cr_sb)
  );

  // The generators are ready from cycle 5 by construction of the schedule; Cr's mask equals
  // Cb's (the same availability)
  wire md_in_gen_unused = &{1'b0, md_in_y_rdy, md_in_cb_rdy, md_in_cr_rdy, md_in_cr_mask,
                            md_in_y_sb[0], md_in_cr_sb};

  // ---------------------------------------------------------------------------------------
  // SATD of four 4x4 blocks a cycle: a luma strip (blocks side by side) or a chroma 8x8 block
  // (blocks in raster order); sideband {chroma, mode}
  // ---------------------------------------------------------------------------------------
  reg [TW-1:0] md_in_sl_t_q;  // schedule cycle of the generation that produced the outputs
  wire          md_in_sd_in_v = (md_in_y_v && md_in_y_sb[1]) || (md_in_cb_v && md_in_cb_sb[2]) ||
    (md_in_cr_v && md_in_cr_sb[2]);
  wire md_in_sd_chroma = !(md_in_y_v && md_in_y_sb[1]);
  wire md_in_sd_cr = md_in_cr_v;
  wire [TW-1:0] md_in_sl_ty = md_in_sl_t_q - T_GEN_Y;
  wire [TW-1:0] md_in_sl_tc = md_in_sl_t_q - T_GEN_C;
  wire [1:0] md_in_sd_mode = md_in_sd_chroma ? md_in_sl_tc[2:1] : md_in_sl_ty[3:2];
  wire [1:0] md_in_sd_strip = md_in_sl_ty[1:0];
  // Only the low bits of the slot offsets select a mode and strip
  wire md_in_sl_unused = &{1'b0, md_in_sl_ty[TW-1:4], md_in_sl_tc[TW-1:3], md_in_sl_tc[0],
                           md_in_cb_sb[1:0]};

  always @(posedge clk) begin
    if (md_in_run) begin
      md_in_sl_t_q <= md_in_t_q;
    end
  end

  reg     [4*128-1:0] md_in_sd_src;
  reg     [4*128-1:0] md_in_sd_pred;
  integer             kb;
  integer             kr;
  always @* begin
    for (kb = 0; kb < 4; kb = kb + 1) begin
      for (kr = 0; kr < 4; kr = kr + 1) begin
        if (md_in_sd_chroma) begin
          // 8x8 raster: block kb at (4 (kb % 2), 4 (kb / 2)), row kr
          md_in_sd_src[kb*128+kr*32 +: 32] = md_in_sd_cr ?
            md_in_src[(20*16+8*(4*(kb/2)+kr)+4*(kb%2))*8 +: 32] :
            md_in_src[(16*16+8*(4*(kb/2)+kr)+4*(kb%2))*8 +: 32];
          md_in_sd_pred[kb*128+kr*32 +: 32] = md_in_sd_cr ?
            md_in_cr_pred[(8*(4*(kb/2)+kr)+4*(kb%2))*8 +: 32] :
            md_in_cb_pred[(8*(4*(kb/2)+kr)+4*(kb%2))*8 +: 32];
        end else begin
          // 16x4 strip: block kb at columns 4 kb .. 4 kb + 3
          md_in_sd_src[kb*128+kr*32 +: 32] = md_in_src[{
            1'b0, md_in_sd_strip, kr[1:0], kb[1:0], 5'd0
          } +: 32];
          md_in_sd_pred[kb*128+kr*32 +: 32] = md_in_y_pred[(16*kr+4*kb)*8 +: 32];
        end
      end
    end
  end

  wire [4*15-1:0] md_in_sd_satd;
  wire [     3:0] md_in_sd_ov;
  wire [ 4*3-1:0] md_in_sd_osb;

  genvar gs;
  generate
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_satd
      fv_md_satd4 #(
        .SB_W(3)
      ) u_satd4 (
        .clk            (clk),
        .rst_n          (rst_n),
        .md_sd_in_valid (md_in_sd_in_v),
        .md_sd_in_src   (md_in_sd_src[gs*128 +: 128]),
        .md_sd_in_pred  (md_in_sd_pred[gs*128 +: 128]),
        .md_sd_in_sb    ({md_in_sd_chroma, md_in_sd_mode}),
        .md_sd_out_valid(md_in_sd_ov[gs]),
        .md_sd_out_satd (md_in_sd_satd[gs*15 +: 15]),
        .md_sd_out_sb   (md_in_sd_osb[gs*3 +: 3])
      );
    end
  endgenerate

  // Units 1..3 run in lockstep with unit 0
  wire        md_in_sd_unused = &{1'b0, md_in_sd_ov[3:1], md_in_sd_osb[11:3]};

  // Sum of the four SATD4, then accumulation per mode
  reg         md_in_s4_v_q;
  reg  [16:0] md_in_s4_q;
  reg  [ 2:0] md_in_s4_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_in_s4_v_q <= 1'b0;
    end else begin
      md_in_s4_v_q <= md_in_sd_ov[0];
    end
  end

  always @(posedge clk) begin
    if (md_in_sd_ov[0]) begin
      md_in_s4_q <= {2'd0, md_in_sd_satd[0 +: 15]} + {2'd0, md_in_sd_satd[15 +: 15]} +
        {2'd0, md_in_sd_satd[30 +: 15]} + {2'd0, md_in_sd_satd[45 +: 15]};
      md_in_s4_sb_q <= md_in_sd_osb[2:0];
    end
  end

  // Accumulators: D16 per luma mode, SATD(Cb) + SATD(Cr) per chroma mode (both below 2^20)
  reg     [CW-1:0] md_in_acc_y_q[0:3];
  reg     [CW-1:0] md_in_acc_c_q[0:3];
  integer          ka;

  always @(posedge clk) begin
    if (md_in_start) begin
      for (ka = 0; ka < 4; ka = ka + 1) begin
        md_in_acc_y_q[ka] <= {CW{1'b0}};
        md_in_acc_c_q[ka] <= {CW{1'b0}};
      end
    end else if (md_in_s4_v_q) begin
      if (md_in_s4_sb_q[2]) begin
        md_in_acc_c_q[md_in_s4_sb_q[1:0]] <= md_in_acc_c_q[md_in_s4_sb_q[1:0]] +
          {{(CW - 17) {1'b0}}, md_in_s4_q};
      end else begin
        md_in_acc_y_q[md_in_s4_sb_q[1:0]] <= md_in_acc_y_q[md_in_s4_sb_q[1:0]] +
          {{(CW - 17) {1'b0}}, md_in_s4_q};
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------------------
  // Lowest of four allowed costs, the lower index on ties
  function automatic [1:0] arg_min4;
    input [4*CW-1:0] j;
    input [3:0] mask;
    reg     [   1:0] best;
    reg     [CW-1:0] bestj;
    reg              have;
    integer          ki;
    begin
      best  = 2'd0;
      bestj = {CW{1'b0}};
      have  = 1'b0;
      for (ki = 0; ki < 4; ki = ki + 1) begin
        if (mask[ki] && (!have || (j[ki*CW +: CW] < bestj))) begin
          best  = ki[1:0];
          bestj = j[ki*CW +: CW];
          have  = 1'b1;
        end
      end
      arg_min4 = best;
    end
  endfunction

  // LR index of len_ue(mbt_I16(m)): I: 3, 3, 5, 5 bits; P: 5, 7, 7, 7; B: 9 (index (k - 1) / 2)
  function automatic [2:0] i16_lr_idx;
    input [1:0] ft;
    input [1:0] m;
    begin
      if (ft == FV_FTYPE_B) begin
        i16_lr_idx = 3'd4;
      end else if (ft == FV_FTYPE_P) begin
        i16_lr_idx = (m == 2'd0) ? 3'd2 : 3'd3;
      end else begin
        i16_lr_idx = m[1] ? 3'd2 : 3'd1;
      end
    end
  endfunction

  // Saturating cost sum
  function automatic [CW-1:0] add_sat;
    input [CW-1:0] a;
    input [CW-1:0] b;
    reg [CW:0] s;
    begin
      s       = {1'b0, a} + {1'b0, b};
      add_sat = s[CW] ? {CW{1'b1}} : s[CW-1:0];
    end
  endfunction

  reg [CW-1:0] md_in_d16_q;
  reg [4*CW-1:0] md_in_jc_q;
  wire [4*CW-1:0] md_in_accy_flat = {
    md_in_acc_y_q[3], md_in_acc_y_q[2], md_in_acc_y_q[1], md_in_acc_y_q[0]
  };
  wire [1:0] md_in_m16_nxt = arg_min4(md_in_accy_flat, md_in_y_mask);
  wire [1:0] md_in_cim_nxt = arg_min4(md_in_jc_q, md_in_cb_mask);
  wire [2:0] md_in_lri = i16_lr_idx(md_in_ft_q, md_in_m16_q);
  reg [CW-1:0] md_in_lr_sel;
  always @* begin
    case (md_in_lri)
      3'd1:    md_in_lr_sel = md_in_lr[1*CW +: CW];
      3'd2:    md_in_lr_sel = md_in_lr[2*CW +: CW];
      3'd3:    md_in_lr_sel = md_in_lr[3*CW +: CW];
      default: md_in_lr_sel = md_in_lr[4*CW +: CW];
    endcase
  end

  always @(posedge clk) begin
    if (md_in_run && (md_in_t_q == T_CMP)) begin
      md_in_m16_q            <= md_in_m16_nxt;
      md_in_d16_q            <= md_in_acc_y_q[md_in_m16_nxt];
      // Jc(m) = SATD + LR(QP, len_ue(m)): len_ue 1, 3, 3, 5
      md_in_jc_q[0*CW +: CW] <= add_sat(md_in_acc_c_q[0], md_in_lr[0*CW +: CW]);
      md_in_jc_q[1*CW +: CW] <= add_sat(md_in_acc_c_q[1], md_in_lr[1*CW +: CW]);
      md_in_jc_q[2*CW +: CW] <= add_sat(md_in_acc_c_q[2], md_in_lr[1*CW +: CW]);
      md_in_jc_q[3*CW +: CW] <= add_sat(md_in_acc_c_q[3], md_in_lr[2*CW +: CW]);
    end
    if (md_in_run && (md_in_t_q == T_JI16)) begin
      md_in_cim_q    <= md_in_cim_nxt;
      md_in_done_j16 <= add_sat(md_in_d16_q, md_in_lr_sel);
    end
    if (md_in_run && (md_in_t_q == T_DONE)) begin
      md_in_done_m16 <= md_in_m16_q;
      md_in_done_cim <= md_in_cim_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Writes of the chosen predictions: luma strip s in cycles 38 + 4 s .. 41 + 4 s (row by
  // row), Cb words in 54..57, Cr words in 58..61
  // ---------------------------------------------------------------------------------------
  wire [TW-1:0] md_in_tyw = md_in_t_q - (T_WR_Y + 7'd1);
  wire [TW-1:0] md_in_tcw = md_in_t_q - (T_WR_C + 7'd1);
  // Only the low bits select a row and word
  wire          md_in_w_unused = &{1'b0, md_in_tyw[TW-1:4], md_in_tcw[TW-1:3]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_in_wr_en <= 1'b0;
    end else begin
      md_in_wr_en <= md_in_run && (md_in_t_q > T_WR_Y) && (md_in_t_q < T_DONE);
    end
  end

  always @(posedge clk) begin
    if (md_in_run && (md_in_t_q > T_WR_Y) && (md_in_t_q <= T_WR_C)) begin
      md_in_wr_addr <= {1'b0, md_in_tyw[3:0]};
      md_in_wr_data <= md_in_y_pred[{md_in_tyw[1:0], 7'd0} +: 128];
    end else if (md_in_run && (md_in_t_q > T_WR_C) && (md_in_t_q < T_DONE)) begin
      md_in_wr_addr <= 5'd16 + {2'd0, md_in_tcw[2:0]};
      md_in_wr_data <= md_in_tcw[2] ? md_in_cr_pred[{md_in_tcw[1:0], 7'd0} +: 128] :
        md_in_cb_pred[{md_in_tcw[1:0], 7'd0} +: 128];
    end
  end

endmodule
