// fv_rfc_fill: fill writer of the belt (doc/belt.rst, fill order, boundary padding; doc/refc.rst).
// Function: takes the column commands of fv_rfc_fetch in order and assembles the column's
//   tiles one by one; each finished tile moves to the write buffer, which the bank and
//   subsampled stores write (fil_tw) while the next tile is assembled. Per belt (L0, then L1)
//   the tile rows come in the order tr_lo (read data), 0 .. tr_lo - 1 (pixel row 0 of tile
//   tr_lo), tr_lo + 1 .. TR - 1 (read data up to tr_hi, then pixel row 15 of tile tr_hi).
//   Column 0 is followed by the K left padding columns (pixel X = 0 of each belt row, kept
//   from column 0); a column right of the frame repeats pixel X = 16 W_mb - 1 of each row,
//   kept from column W_mb - 1. A column of an aborted frame writes zero tiles and takes no
//   data. When a column's last tile is written the column bound moves (fil_rdone = R + K);
//   after the segment's last column fil_seq counts the segment and fil_rdone restarts at 0.
// Latency: a tile from read data moves to the write buffer at the edge of its last beat and
//   the next tile's beats are taken from the next cycle, also across commands; a generated
//   tile moves once the write buffer is free, which it is again the cycle after both stores
//   reported done.
// Handshakes: fch_cmd and mem_fill_r valid/ready (the last beat of a tile waits for a free
//   write buffer); fil_tw_valid is held with the tile stable until both stores have pulsed
//   their done (bnk_tw_done, sub_tw_done), and is low for at least one cycle between tiles.
module fv_rfc_fill #(
  parameter integer NUM_CH           = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frames in the pipeline at once
) (
  clk,
  rst_n,
  fch_cmd_valid,
  fch_cmd_ready,
  fch_cmd_data,
  mem_fill_r_valid,
  mem_fill_r_ready,
  mem_fill_r_data,
  mem_fill_r_last,
  mem_fill_r_resp,
  fil_tw_valid,
  fil_tw_kb,
  fil_tw_list,
  fil_tw_slot,
  fil_tw_z,
  fil_tw_tr,
  fil_tw_tile,
  bnk_tw_done,
  sub_tw_done,
  fil_seq,
  fil_rdone,
  fil_idle
);

  // Configuration constants under their CFG_* names for the include files
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  // Geometry of the frame kinds (doc/belt.rst)
  localparam integer RFC_TRW = (FV_BELT_P_TR > 8) ? 4 : (FV_BELT_P_TR > 4) ? 3 : 2;  // tile row
  localparam integer RFC_SW = FV_BELT_SLOT_W;  // physical slot
  localparam integer RFC_ZW = FV_SUB_POS_W;  // low bits of the ring position
  localparam integer P_TRM_I = FV_BELT_P_TR - 1;
  localparam integer B_TRM_I = FV_BELT_B_TR - 1;
  localparam [RFC_TRW-1:0] P_TRM = P_TRM_I[RFC_TRW-1:0];
  localparam [RFC_TRW-1:0] B_TRM = B_TRM_I[RFC_TRW-1:0];
  localparam [FV_MBX_W:0] P_KX = FV_BELT_P_K[FV_MBX_W:0];
  localparam [FV_MBX_W:0] B_KX = FV_BELT_B_K[FV_MBX_W:0];
  localparam [RFC_SW:0] P_NTC = FV_BELT_P_TC[RFC_SW:0];
  localparam [RFC_SW:0] B_NTC = FV_BELT_B_TC[RFC_SW:0];
  localparam integer RFC_CMD_W = FV_MBX_W + 2 + 2 * RFC_SW + 2 * RFC_ZW + 4 * RFC_TRW + 6;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Column commands
  input wire fch_cmd_valid;  // command offered
  output wire fch_cmd_ready;  // command taken
  input wire [RFC_CMD_W-1:0] fch_cmd_data;  // column command
  // Fill read data
  input wire mem_fill_r_valid;  // beat offered
  output wire mem_fill_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_fill_r_data;  // 16 or 8 bytes of a tile, in order
  input wire mem_fill_r_last;  // last beat of the tile
  input wire [FV_MRSP_W-1:0] mem_fill_r_resp;  // response (data used as it is)
  // Tile write to the stores
  output wire fil_tw_valid;  // tile buffer holds a tile to write
  output wire fil_tw_kb;  // B frame
  output wire fil_tw_list;  // belt (0: P or L0, 1: L1)
  output wire [RFC_SW-1:0] fil_tw_slot;  // physical slot
  output wire [RFC_ZW-1:0] fil_tw_z;  // ring-position bits of the column
  output wire [RFC_TRW-1:0] fil_tw_tr;  // belt tile row
  output wire [2047:0] fil_tw_tile;  // 16x16 pixels, pixel (i, j) at byte 16 j + i
  input wire bnk_tw_done;  // bank store has written the tile
  input wire sub_tw_done;  // subsampled store has written the tile
  // Column bound
  output wire [3:0] fil_seq;  // segments completed, mod 16
  output wire [FV_MBX_W:0] fil_rdone;  // columns complete in the segment (R + K)
  output wire fil_idle;  // no command in progress
  // Column command (fetch to fill writer), field LSBs
  localparam integer CMD_KB = 0;  // B frame (two belts)
  localparam integer CMD_PADR = 1;  // column right of the frame: replicate X = 16 W_mb - 1
  localparam integer CMD_ZERO = 2;  // aborted frame: zero tiles, no data
  localparam integer CMD_FIRST = 3;  // column 0: its left padding columns follow it
  localparam integer CMD_LASTC = 4;  // column W_mb - 1: keeps the right edge
  localparam integer CMD_SEND = 5;  // last column of the segment
  localparam integer CMD_CPOS = 6;  // c + K
  localparam integer CMD_SLOT = CMD_CPOS + FV_MBX_W + 2;  // slot of the column
  localparam integer CMD_Z = CMD_SLOT + RFC_SW;  // its ring-position bits
  localparam integer CMD_BSLOT = CMD_Z + RFC_ZW;  // slot of column -K
  localparam integer CMD_BZ = CMD_BSLOT + RFC_SW;  // its ring-position bits
  localparam integer CMD_TRLO0 = CMD_BZ + RFC_ZW;  // L0 (P) belt tile rows inside the frame
  localparam integer CMD_TRHI0 = CMD_TRLO0 + RFC_TRW;
  localparam integer CMD_TRLO1 = CMD_TRHI0 + RFC_TRW;  // L1 belt tile rows inside the frame
  localparam integer CMD_TRHI1 = CMD_TRLO1 + RFC_TRW;

  localparam [1:0] A_IDLE = 2'd0;  // wait for a command
  localparam [1:0] A_RECV = 2'd1;  // collect a tile's beats
  localparam [1:0] A_GEN = 2'd2;  // build a padding or zero tile into the write buffer
  localparam [1:0] PH_V = 2'd0;  // the column's own tiles (with vertical padding)
  localparam [1:0] PH_L = 2'd1;  // left padding columns after column 0
  localparam [1:0] PH_R = 2'd2;  // a right padding column
  localparam [1:0] SRC_ROW0 = 2'd0;  // pixel row 0 of tile tr_lo
  localparam [1:0] SRC_ROW15 = 2'd1;  // pixel row 15 of tile tr_hi
  localparam [1:0] SRC_EDGE = 2'd2;  // kept edge column (left or right)
  localparam [1:0] SRC_ZERO = 2'd3;  // aborted frame
  localparam integer DW = FV_MEM_DATA_W;
  localparam integer BEATS = FV_TILE_Y_BEATS;
  localparam integer BW = (BEATS > 16) ? 5 : 4;  // beat counter
  localparam integer BEAT_LAST_I = BEATS - 1;
  localparam [BW-1:0] BEAT_LAST = BEAT_LAST_I[BW-1:0];
  localparam integer EN = (FV_BELT_P_TR > 2 * FV_BELT_B_TR) ? FV_BELT_P_TR : 2 * FV_BELT_B_TR;
  localparam integer EW = (EN > 16) ? 5 : (EN > 8) ? 4 : 3;  // edge register index
  localparam [EW-1:0] B_TRE = FV_BELT_B_TR[EW-1:0];  // edge index of L1's tile row 0

  // ---------------------------------------------------------------- assembly state
  reg [1:0] fil_st_q;  // assembly state
  reg [1:0] fil_ph_q;  // phase
  reg [RFC_CMD_W-1:0] fil_cmd_q;  // command in progress
  reg fil_l_q;  // belt of the current tile
  reg [RFC_TRW-1:0] fil_idx_q;  // tile index in the belt's column (order above)
  reg [FV_MBX_W:0] fil_pi_q;  // left padding column, 0 .. K - 1
  reg [BW-1:0] fil_beat_q;  // beat of the tile being received
  reg [2047:0] fil_ab_q;  // assembly buffer (beats of the tile being received)
  reg [127:0] fil_row0_q;  // pixel row 0 of the first in-frame tile
  reg [127:0] fil_row15_q;  // pixel row 15 of the last in-frame tile
  reg [127:0] fil_edl_q[0:EN-1];  // X = 0 of each belt row, per belt tile row
  reg [127:0] fil_edr_q[0:EN-1];  // X = 16 W_mb - 1 of each belt row
  // ---------------------------------------------------------------- write buffer
  reg fil_wb_q;  // write buffer holds a tile
  reg [2047:0] fil_wt_q;  // the tile
  reg fil_wkb_q;  // its kind
  reg fil_wl_q;  // its belt
  reg [RFC_SW-1:0] fil_wslot_q;  // its slot
  reg [RFC_ZW-1:0] fil_wz_q;  // its ring-position bits
  reg [RFC_TRW-1:0] fil_wtr_q;  // its belt tile row
  reg fil_wcol_q;  // last tile of its column command
  reg fil_wsend_q;  // ... and that column ends the segment
  reg [FV_MBX_W:0] fil_wcpos_q;  // position c + K of the column
  reg fil_bdone_q;  // bank store has written the buffered tile
  reg fil_sdone_q;  // subsampled store has written the buffered tile
  reg [3:0] fil_seq_q;  // segments completed
  reg [FV_MBX_W:0] fil_rdone_q;  // columns complete (R + K)

  wire c_kb = fil_cmd_q[CMD_KB];
  wire c_zero = fil_cmd_q[CMD_ZERO];
  wire c_first = fil_cmd_q[CMD_FIRST];
  wire c_lastc = fil_cmd_q[CMD_LASTC];
  wire c_send = fil_cmd_q[CMD_SEND];
  wire [FV_MBX_W+1:0] c_cpos = fil_cmd_q[CMD_CPOS+:FV_MBX_W+2];
  wire [RFC_SW-1:0] c_slot = fil_cmd_q[CMD_SLOT+:RFC_SW];
  wire [RFC_ZW-1:0] c_z = fil_cmd_q[CMD_Z+:RFC_ZW];
  wire [RFC_SW-1:0] c_bslot = fil_cmd_q[CMD_BSLOT+:RFC_SW];
  wire [RFC_ZW-1:0] c_bz = fil_cmd_q[CMD_BZ+:RFC_ZW];
  wire [  RFC_TRW-1:0] c_trlo = fil_l_q ? fil_cmd_q[CMD_TRLO1+:RFC_TRW] :
                                 fil_cmd_q[CMD_TRLO0+:RFC_TRW];
  wire [  RFC_TRW-1:0] c_trhi = fil_l_q ? fil_cmd_q[CMD_TRHI1+:RFC_TRW] :
                                 fil_cmd_q[CMD_TRHI0+:RFC_TRW];
  wire [RFC_TRW-1:0] c_trmax = c_kb ? B_TRM : P_TRM;
  wire [FV_MBX_W:0] c_k = c_kb ? B_KX : P_KX;
  wire [RFC_SW:0] c_ntc = c_kb ? B_NTC : P_NTC;

  // Belt tile row of the current tile: tr_lo first, then 0 .. tr_lo - 1, then tr_lo + 1 ..
  wire [  RFC_TRW-1:0] cur_tr = (fil_ph_q != PH_V) ? fil_idx_q :
                                (fil_idx_q == {RFC_TRW{1'b0}}) ? c_trlo :
                                (fil_idx_q <= c_trlo) ? fil_idx_q - 1'b1 : fil_idx_q;
  wire [          1:0] cur_src = c_zero ? SRC_ZERO : (fil_ph_q != PH_V) ? SRC_EDGE :
                                 (cur_tr < c_trlo) ? SRC_ROW0 : SRC_ROW15;
  // Slot and ring-position bits of the current tile's column
  wire [RFC_SW:0] pl_sum = {1'b0, c_bslot} + fil_pi_q[RFC_SW:0];
  wire [RFC_SW:0] pl_slot = (pl_sum >= c_ntc) ? pl_sum - c_ntc : pl_sum;
  wire [RFC_SW-1:0] cur_slot = (fil_ph_q == PH_L) ? pl_slot[RFC_SW-1:0] : c_slot;
  wire [RFC_ZW-1:0] cur_z = (fil_ph_q == PH_L) ? c_bz + fil_pi_q[RFC_ZW-1:0] : c_z;
  // Edge register index: belt tile row, L1 after L0's rows
  wire [       EW-1:0] cur_e = fil_l_q ? B_TRE + {{(EW - RFC_TRW) {1'b0}}, cur_tr} :
                                         {{(EW - RFC_TRW) {1'b0}}, cur_tr};

  wire last_tile = (fil_idx_q == c_trmax) && (fil_l_q == c_kb);
  wire last_pad = (fil_pi_q == c_k - 1'b1);
  // The current tile is the command's last (its column, and column 0's padding after it)
  wire                 cmd_last = last_tile &&
                                  ((fil_ph_q == PH_R) || ((fil_ph_q == PH_V) && !c_first) ||
                                   ((fil_ph_q == PH_L) && last_pad));
  wire r_last_beat = (fil_beat_q == BEAT_LAST);
  wire r_fire = mem_fill_r_valid && mem_fill_r_ready;
  // Hand-off of the current tile to the write buffer (which is free)
  wire hand_recv = r_fire && r_last_beat;
  wire hand_gen = (fil_st_q == A_GEN) && !fil_wb_q;
  wire hand = hand_recv || hand_gen;
  wire wr_done = fil_wb_q && (fil_bdone_q || bnk_tw_done) && (fil_sdone_q || sub_tw_done);

  // Source of the tile after the current one (taken at the hand-off edge, so that the beats
  // of consecutive tiles from read data follow each other without a gap): tile index 0 is
  // tr_lo, indices 1 .. tr_lo are above the frame, the others are read up to tr_hi
  wire [RFC_TRW-1:0] nxt_idx = (fil_idx_q != c_trmax) ? fil_idx_q + 1'b1 : {RFC_TRW{1'b0}};
  wire nxt_l = (fil_idx_q != c_trmax) ? fil_l_q : (!fil_l_q && c_kb);
  wire [  RFC_TRW-1:0] nxt_trlo = nxt_l ? fil_cmd_q[CMD_TRLO1+:RFC_TRW] :
                                  fil_cmd_q[CMD_TRLO0+:RFC_TRW];
  wire [  RFC_TRW-1:0] nxt_trhi = nxt_l ? fil_cmd_q[CMD_TRHI1+:RFC_TRW] :
                                  fil_cmd_q[CMD_TRHI0+:RFC_TRW];
  wire nxt_v = (fil_ph_q == PH_V) && !((fil_idx_q == c_trmax) && (fil_l_q == c_kb));
  wire                 nxt_recv = nxt_v && !c_zero &&
                                  ((nxt_idx == {RFC_TRW{1'b0}}) ? (nxt_trlo <= nxt_trhi) :
                                   ((nxt_idx > nxt_trlo) && (nxt_idx <= nxt_trhi)));
  // First tile of an offered command: L0's tile row tr_lo, read unless padding or aborted
  wire [RFC_TRW-1:0] new_trlo = fch_cmd_data[CMD_TRLO0+:RFC_TRW];
  wire [RFC_TRW-1:0] new_trhi = fch_cmd_data[CMD_TRHI0+:RFC_TRW];
  wire new_recv = !fch_cmd_data[CMD_PADR] && !fch_cmd_data[CMD_ZERO] && (new_trlo <= new_trhi);

  // The next command is taken in idle or at the hand-off of the previous command's last tile
  assign fch_cmd_ready    = (fil_st_q == A_IDLE) || (hand && cmd_last);
  // The last beat of a tile is taken only into a free write buffer (from registers only)
  assign mem_fill_r_ready = (fil_st_q == A_RECV) && (!r_last_beat || !fil_wb_q);

  // ---------------------------------------------------------------- tile being handed off
  reg     [2047:0] hand_tile;  // received tile with its last beat, or the generated tile
  integer          jh;  // row of the generated tile (combinational loop)
  integer          j;  // row of the kept edges (register loop)
  integer          b;  // beat of the assembly buffer
  always @(*) begin
    hand_tile              = fil_ab_q;
    hand_tile[2048-DW+:DW] = mem_fill_r_data;
    for (jh = 0; jh < 16; jh = jh + 1) begin
      if (fil_st_q == A_GEN) begin
        case (cur_src)
          SRC_ROW0:  hand_tile[128*jh+:128] = fil_row0_q;
          SRC_ROW15: hand_tile[128*jh+:128] = fil_row15_q;
          SRC_EDGE: begin
            if (fil_ph_q == PH_L) begin
              hand_tile[128*jh+:128] = {16{fil_edl_q[cur_e][8*jh+:8]}};
            end else begin
              hand_tile[128*jh+:128] = {16{fil_edr_q[cur_e][8*jh+:8]}};
            end
          end
          default:   hand_tile[128*jh+:128] = 128'd0;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------- assembly sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fil_st_q   <= A_IDLE;
      fil_ph_q   <= PH_V;
      fil_l_q    <= 1'b0;
      fil_idx_q  <= {RFC_TRW{1'b0}};
      fil_pi_q   <= {(FV_MBX_W + 1) {1'b0}};
      fil_beat_q <= {BW{1'b0}};
    end else begin
      if (fil_st_q == A_RECV) begin
        if (r_fire) begin
          fil_beat_q <= r_last_beat ? {BW{1'b0}} : fil_beat_q + 1'b1;
        end
      end
      // Next tile after a hand-off: tile rows, then the next belt, then the next padding
      // column; the command ends with its last tile
      if (hand && !cmd_last) begin
        fil_st_q  <= nxt_recv ? A_RECV : A_GEN;
        fil_idx_q <= nxt_idx;
        fil_l_q   <= nxt_l;
        if ((fil_idx_q == c_trmax) && (fil_l_q == c_kb)) begin
          if ((fil_ph_q == PH_V) && c_first) begin
            fil_ph_q <= PH_L;
          end else if (fil_ph_q == PH_L) begin
            fil_pi_q <= fil_pi_q + 1'b1;
          end
        end
      end else if (fch_cmd_valid && fch_cmd_ready) begin
        fil_ph_q  <= fch_cmd_data[CMD_PADR] ? PH_R : PH_V;
        fil_l_q   <= 1'b0;
        fil_idx_q <= {RFC_TRW{1'b0}};
        fil_pi_q  <= {(FV_MBX_W + 1) {1'b0}};
        fil_st_q  <= new_recv ? A_RECV : A_GEN;
      end else if (hand) begin
        fil_st_q <= A_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------- write buffer and bound
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fil_wb_q    <= 1'b0;
      fil_bdone_q <= 1'b0;
      fil_sdone_q <= 1'b0;
      fil_seq_q   <= 4'd0;
      fil_rdone_q <= {(FV_MBX_W + 1) {1'b0}};
    end else begin
      if (hand) begin
        fil_wb_q <= 1'b1;
      end else if (wr_done) begin
        fil_wb_q <= 1'b0;
      end
      if (wr_done) begin
        fil_bdone_q <= 1'b0;
        fil_sdone_q <= 1'b0;
      end else if (fil_wb_q) begin
        if (bnk_tw_done) begin
          fil_bdone_q <= 1'b1;
        end
        if (sub_tw_done) begin
          fil_sdone_q <= 1'b1;
        end
      end
      if (wr_done && fil_wcol_q) begin
        if (fil_wsend_q) begin
          fil_seq_q   <= fil_seq_q + 1'b1;
          fil_rdone_q <= {(FV_MBX_W + 1) {1'b0}};
        end else begin
          fil_rdone_q <= fil_wcpos_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- datapath registers
  always @(posedge clk) begin
    if (fch_cmd_valid && fch_cmd_ready) begin
      fil_cmd_q <= fch_cmd_data;
    end
    for (b = 0; b < BEATS - 1; b = b + 1) begin
      if (r_fire && (fil_beat_q == b[BW-1:0])) begin
        fil_ab_q[DW*b+:DW] <= mem_fill_r_data;
      end
    end
    if (hand) begin
      fil_wt_q    <= hand_tile;
      fil_wkb_q   <= c_kb;
      fil_wl_q    <= fil_l_q;
      fil_wslot_q <= cur_slot;
      fil_wz_q    <= cur_z;
      fil_wtr_q   <= cur_tr;
      fil_wcol_q  <= cmd_last;
      fil_wsend_q <= c_send;
      fil_wcpos_q <= c_cpos[FV_MBX_W:0];
    end
    // Padding sources, kept from the column's own tiles as they are handed off
    if (hand && (fil_ph_q == PH_V)) begin
      if (cur_tr == c_trlo) begin
        fil_row0_q <= hand_tile[127:0];
      end
      if (cur_tr == c_trhi) begin
        fil_row15_q <= hand_tile[2047:1920];
      end
      for (j = 0; j < 16; j = j + 1) begin
        if (c_first) begin
          fil_edl_q[cur_e][8*j+:8] <= hand_tile[128*j+:8];
        end
        if (c_lastc) begin
          fil_edr_q[cur_e][8*j+:8] <= hand_tile[128*j+120+:8];
        end
      end
    end
  end

  assign fil_tw_valid = fil_wb_q && !(fil_bdone_q && fil_sdone_q);
  assign fil_tw_kb    = fil_wkb_q;
  assign fil_tw_list  = fil_wl_q;
  assign fil_tw_slot  = fil_wslot_q;
  assign fil_tw_z     = fil_wz_q;
  assign fil_tw_tr    = fil_wtr_q;
  assign fil_tw_tile  = fil_wt_q;
  assign fil_seq      = fil_seq_q;
  assign fil_rdone    = fil_rdone_q;
  assign fil_idle     = (fil_st_q == A_IDLE) && !fil_wb_q;

  // The response code is not needed: an aborted frame's reads return zero data (FV_MRSP_DROP),
  // an errored read's data is written as it is and the frame is aborted by sch; r_last
  // coincides with the beat counter's last beat (asserted by the checker)
  wire fil_unused = &{1'b0, mem_fill_r_resp, mem_fill_r_last, c_cpos, pl_slot, fil_ab_q[2047-:DW]};

endmodule
