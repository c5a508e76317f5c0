// fv_rfc_lease: lease bookkeeping of the belt (doc/belt.rst, leases, bounds; doc/refc.rst).
// Function: MB commands of P and B frames queue (pending queue, coding order) with their
//   segment sequence number, belt tops and bottom-row and segment-end flags; I-frame commands
//   are dropped. The acquire of the queue head is granted when its lease columns are complete
//   (entry rule, from the fill writer's segment count and bound) and fewer than
//   FV_LEASE_DEPTH leases are held; the granted MB moves to the held queue. A release pops the
//   held queue: a bottom-row MB moves the left bound one position, the segment's last MB moves
//   it to the next segment's base (FT positions). lse_adv reports the positions freed.
//   The read context (left-bound column, slot and ring-position bits, belt tops, kind, the
//   rightmost lease column granted in the segment) serves the read ports.
// Latency: lease_ready is combinational from registers; a release updates the bound at the
//   next edge.
// Handshakes: sch_rfc_mbc and ime_rfc_lease valid/ready (ready from registers only);
//   mc_rfc_rel is an event. Acquires arrive in coding order (asserted by the checker).
module fv_rfc_lease #(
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
  sch_ftab,
  sch_rfc_mbc_valid,
  sch_rfc_mbc_ready,
  sch_rfc_mbc_data,
  ime_rfc_lease_valid,
  ime_rfc_lease_ready,
  ime_rfc_lease_data,
  mc_rfc_rel_valid,
  mc_rfc_rel_data,
  fil_seq,
  fil_rdone,
  fch_ring_rst,
  lse_adv,
  lse_lcol,
  lse_rcol,
  lse_lslot,
  lse_lz,
  lse_btop,
  lse_kind_b,
  lse_held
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
  localparam integer RFC_CW = FV_SPX_W;  // signed tile column (units of 16 pixels)
  localparam integer RFC_YW = FV_BTOP_W;  // signed tile row of the frame (units of 16 rows)
  localparam integer RFC_SW = FV_BELT_SLOT_W;  // physical slot
  localparam integer RFC_ZW = FV_SUB_POS_W;  // low bits of the ring position
  localparam integer RFC_LDW = 5;  // leases held, 0 .. FV_LEASE_DEPTH
  localparam integer XW = FV_MBX_W;
  localparam integer P_2K_I = 2 * FV_BELT_P_K;  // entry rule: R + K > MBX + 2K
  localparam integer B_2K_I = 2 * FV_BELT_B_K;
  localparam [XW:0] P_2K = P_2K_I[XW:0];
  localparam [XW:0] B_2K = B_2K_I[XW:0];
  localparam [RFC_SW:0] P_FT = FV_BELT_P_FT[RFC_SW:0];
  localparam [RFC_SW:0] B_FT = FV_BELT_B_FT[RFC_SW:0];
  localparam [RFC_SW:0] P_NTC = FV_BELT_P_TC[RFC_SW:0];
  localparam [RFC_SW:0] B_NTC = FV_BELT_B_TC[RFC_SW:0];
  localparam [RFC_CW-1:0] P_KC = FV_BELT_P_K[RFC_CW-1:0];
  localparam [RFC_CW-1:0] B_KC = FV_BELT_B_K[RFC_CW-1:0];
  localparam [RFC_LDW-1:0] LDEPTH = FV_LEASE_DEPTH[RFC_LDW-1:0];

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  // MB commands
  input wire sch_rfc_mbc_valid;  // command offered
  output wire sch_rfc_mbc_ready;  // command accepted
  input wire [FV_MBH_W-1:0] sch_rfc_mbc_data;  // MB header
  // Lease acquire and release
  input wire ime_rfc_lease_valid;  // acquire offered
  output wire ime_rfc_lease_ready;  // acquire granted
  input wire [FV_LSQ_W-1:0] ime_rfc_lease_data;  // TAG, POS, MBX, MBY
  input wire mc_rfc_rel_valid;  // release event
  input wire [FV_LSR_W-1:0] mc_rfc_rel_data;  // TAG, POS
  // Fill writer progress
  input wire [3:0] fil_seq;  // segments completed (mod 16)
  input wire [FV_MBX_W:0] fil_rdone;  // columns complete, from -K
  // Ring restart at a change of frame kind (fetch side, with no lease held)
  input wire fch_ring_rst;  // position of the bound to 0
  // Left bound and read context
  output wire [RFC_SW:0] lse_adv;  // ring positions freed this cycle
  output wire [RFC_CW-1:0] lse_lcol;  // left-bound tile column L
  output wire [RFC_CW-1:0] lse_rcol;  // rightmost lease column H granted in the segment
  output wire [RFC_SW-1:0] lse_lslot;  // its physical slot
  output wire [RFC_ZW-1:0] lse_lz;  // its ring-position bits
  output wire [FV_NLIST*RFC_YW-1:0] lse_btop;  // belt tops of the lease segment
  output wire lse_kind_b;  // lease segment is a B frame
  output wire [RFC_LDW-1:0] lse_held;  // leases held

  // Pending and held entries: TAG, POS, MBX, kind B, bottom row, segment end, sequence, tops
  localparam integer PE_TAG_LSB = 0;
  localparam integer PE_POS_LSB = PE_TAG_LSB + FV_TAG_W;
  localparam integer PE_MBX_LSB = PE_POS_LSB + FV_POS_W;
  localparam integer PE_KB_LSB = PE_MBX_LSB + FV_MBX_W;
  localparam integer PE_BOT_LSB = PE_KB_LSB + 1;
  localparam integer PE_END_LSB = PE_BOT_LSB + 1;
  localparam integer PE_SEQ_LSB = PE_END_LSB + 1;
  localparam integer PE_TOP_LSB = PE_SEQ_LSB + 4;
  localparam integer PE_W = PE_TOP_LSB + FV_NLIST * RFC_YW;
  localparam integer HE_W = PE_SEQ_LSB;  // held entry: TAG .. segment end
  localparam integer PEND_DEPTH = 8;  // MB commands received and not yet granted

  // ---------------------------------------------------------------- MB command intake
  wire    [       FV_TAG_W-1:0] mbc_tag = sch_rfc_mbc_data[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire    [     FV_FTYPE_W-1:0] mbc_ft = sch_rfc_mbc_data[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire    [       FV_MBX_W-1:0] mbc_mbx = sch_rfc_mbc_data[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire    [       FV_MBY_W-1:0] mbc_mby = sch_rfc_mbc_data[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  wire    [       FV_POS_W-1:0] mbc_pos = sch_rfc_mbc_data[FV_MBH_POS_LSB+:FV_MBH_POS_W];
  wire    [      FV_GROW_W-1:0] mbc_grow = sch_rfc_mbc_data[FV_MBH_GROW_LSB+:FV_MBH_GROW_W];
  wire    [       FV_MBF_N-1:0] mbc_flg = sch_rfc_mbc_data[FV_MBH_FLG_LSB+:FV_MBH_FLG_W];
  wire    [FV_NLIST*RFC_YW-1:0] mbc_top = sch_rfc_mbc_data[FV_MBH_BTOP_LSB+:FV_NLIST*RFC_YW];
  reg     [       FV_FTB_W-1:0] mbc_ftb;  // table entry of the command's tag (4:1 multiplexer)
  integer                       t;
  always @(*) begin
    mbc_ftb = {FV_FTB_W{1'b0}};
    for (t = 0; t < FV_TAG_N; t = t + 1) begin
      if (mbc_tag == t[FV_TAG_W-1:0]) begin
        mbc_ftb = sch_ftab[t*FV_FTB_W+:FV_FTB_W];
      end
    end
  end
  wire [FV_MBY_W-1:0] mbc_hm1 = mbc_ftb[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W];
  wire mbc_inter = (mbc_ft != FV_FTYPE_I);
  // Segment: a group (wavefront) or one MB row (rows in turn); its bottom row is the group's
  // last row, or the row itself.
  wire mbc_first = (CFG_ROWS_IN_TURN != 0) ? mbc_flg[FV_MBF_ROW_FIRST] : mbc_flg[FV_MBF_GRP_FIRST];
  wire mbc_bot = (CFG_ROWS_IN_TURN != 0) || (mbc_grow == {FV_GROW_W{1'b1}}) || (mbc_mby == mbc_hm1);
  wire mbc_end = (CFG_ROWS_IN_TURN != 0) ? mbc_flg[FV_MBF_ROW_LAST] : mbc_flg[FV_MBF_GRP_LAST];
  reg [3:0] lse_mseq_q;  // sequence number of the latest command's segment
  wire [3:0] mbc_seq = mbc_first ? lse_mseq_q + 4'd1 : lse_mseq_q;
  wire pq_in_ready;
  wire mbc_fire = sch_rfc_mbc_valid && sch_rfc_mbc_ready;
  wire [PE_W-1:0] mbc_entry = {
    mbc_top, mbc_seq, mbc_end, mbc_bot, (mbc_ft == FV_FTYPE_B), mbc_mbx, mbc_pos, mbc_tag
  };

  assign sch_rfc_mbc_ready = pq_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lse_mseq_q <= 4'd15;  // the first segment gets number 0
    end else if (mbc_fire && mbc_inter) begin
      lse_mseq_q <= mbc_seq;
    end
  end

  wire            pq_valid;
  wire [PE_W-1:0] pq_data;
  wire [     4:0] pq_level;
  wire            lse_grant;

  fv_fifo_sync #(
    .WIDTH  (PE_W),
    .DEPTH  (PEND_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(5)
  ) u_pend_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sch_rfc_mbc_valid && mbc_inter),
    .in_ready (pq_in_ready),
    .in_data  (mbc_entry),
    .out_valid(pq_valid),
    .out_ready(lse_grant),
    .out_data (pq_data),
    .level    (pq_level)
  );

  // ---------------------------------------------------------------- entry rule and grant
  wire [FV_MBX_W-1:0] pq_mbx = pq_data[PE_MBX_LSB+:FV_MBX_W];
  wire                pq_kb = pq_data[PE_KB_LSB];
  wire [         3:0] pq_seq = pq_data[PE_SEQ_LSB+:4];
  wire [         3:0] pq_age = fil_seq - pq_seq;  // segments completed since the MB's
  // R > MBX + K, with fil_rdone = R + K: fil_rdone > MBX + 2K
  wire [  FV_MBX_W:0] pq_need = {1'b0, pq_mbx} + (pq_kb ? B_2K : P_2K);
  // (1 .. 7: the MB's segment is complete; 8 .. 15: it has not started; at most five
  // segments are queued or in progress, so the difference never aliases)
  wire                pq_cols = (pq_age == 4'd0) ? (fil_rdone > pq_need) : !pq_age[3];
  wire                hq_in_ready;
  wire [ RFC_LDW-1:0] hq_level;

  assign ime_rfc_lease_ready = pq_valid && pq_cols && (hq_level < LDEPTH) && hq_in_ready;
  assign lse_grant           = ime_rfc_lease_valid && ime_rfc_lease_ready;

  // ---------------------------------------------------------------- held leases
  wire            hq_valid;
  wire [HE_W-1:0] hq_data;

  fv_fifo_sync #(
    .WIDTH  (HE_W),
    .DEPTH  (FV_LEASE_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(RFC_LDW)
  ) u_held_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (lse_grant),
    .in_ready (hq_in_ready),
    .in_data  (pq_data[HE_W-1:0]),
    .out_valid(hq_valid),
    .out_ready(mc_rfc_rel_valid),
    .out_data (hq_data),
    .level    (hq_level)
  );

  assign lse_held = hq_level;

  // ---------------------------------------------------------------- left bound
  wire hq_kb = hq_data[PE_KB_LSB];
  wire hq_bot = hq_data[PE_BOT_LSB];
  wire hq_end = hq_data[PE_END_LSB];
  wire rel_bot = mc_rfc_rel_valid && hq_valid && hq_bot;
  wire [RFC_SW:0] rel_ft = hq_kb ? B_FT : P_FT;
  wire [RFC_SW:0] rel_ntc = hq_kb ? B_NTC : P_NTC;
  wire [    RFC_SW:0] rel_adv = !rel_bot ? {(RFC_SW + 1) {1'b0}} :
                                hq_end ? rel_ft : {{RFC_SW{1'b0}}, 1'b1};
  reg [RFC_SW-1:0] lse_lslot_q;  // slot of the left-bound position
  reg [RFC_ZW-1:0] lse_lz_q;  // its ring-position bits
  reg [FV_MBX_W:0] lse_xb_q;  // released MBs of the bottom row of the lease segment
  reg [FV_NLIST*RFC_YW-1:0] lse_btop_q;  // belt tops of the segment of the latest grant
  reg lse_kb_q;  // its kind
  reg [RFC_CW-1:0] lse_rcol_q;  // largest MBX + K granted in the lease segment
  reg [3:0] lse_gseq_q;  // segment number of the latest grant
  // Last lease column of the head (a narrow add); in the wavefront a later grant can lie left
  // of an earlier one of the same segment, so H keeps the maximum
  wire [RFC_CW-1:0] pq_rcol = {{(RFC_CW - FV_MBX_W) {1'b0}}, pq_mbx} + (pq_kb ? B_KC : P_KC);
  wire pq_rnew = (pq_seq != lse_gseq_q) || (pq_rcol > lse_rcol_q);
  wire [RFC_SW:0] slot_sum = {1'b0, lse_lslot_q} + rel_adv;
  wire [RFC_SW:0] slot_wrap = (slot_sum >= rel_ntc) ? slot_sum - rel_ntc : slot_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lse_lslot_q <= {RFC_SW{1'b0}};
      lse_lz_q    <= {RFC_ZW{1'b0}};
      lse_xb_q    <= {(FV_MBX_W + 1) {1'b0}};
      lse_btop_q  <= {(FV_NLIST * RFC_YW) {1'b0}};
      lse_kb_q    <= 1'b0;
      lse_rcol_q  <= {RFC_CW{1'b0}};
      lse_gseq_q  <= 4'd15;
    end else begin
      if (fch_ring_rst) begin
        lse_lslot_q <= {RFC_SW{1'b0}};
        lse_lz_q    <= {RFC_ZW{1'b0}};
      end else if (rel_bot) begin
        lse_lslot_q <= slot_wrap[RFC_SW-1:0];
        lse_lz_q    <= lse_lz_q + rel_adv[RFC_ZW-1:0];
      end
      if (rel_bot) begin
        lse_xb_q <= hq_end ? {(FV_MBX_W + 1) {1'b0}} : lse_xb_q + 1'b1;
      end
      if (lse_grant) begin
        lse_btop_q <= pq_data[PE_TOP_LSB+:FV_NLIST*RFC_YW];
        lse_kb_q   <= pq_kb;
        lse_gseq_q <= pq_seq;
      end
      if (lse_grant && pq_rnew) begin
        lse_rcol_q <= pq_rcol;
      end
    end
  end

  assign lse_adv    = rel_adv;
  assign lse_lcol   = {{(RFC_CW - FV_MBX_W - 1) {1'b0}}, lse_xb_q} - (lse_kb_q ? B_KC : P_KC);
  assign lse_rcol   = lse_rcol_q;
  assign lse_lslot  = lse_lslot_q;
  assign lse_lz     = lse_lz_q;
  assign lse_btop   = lse_btop_q;
  assign lse_kind_b = lse_kb_q;

  // Fields read by the checker only
  // (the acquire and release records are compared with the queues by the bound checker; the
  // MB header and the table entry supply only the fields above)
  wire lse_unused = &{
    1'b0, ime_rfc_lease_data, mc_rfc_rel_data, pq_level, mbc_fire, sch_rfc_mbc_data, mbc_ftb,
    slot_wrap
  };

endmodule
