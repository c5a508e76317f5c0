// fv_tq_mb: stage-6 MB datapath: transform, quantization, reconstruction, CAVLC size bound and
//   I_PCM fallback for one MB at a time (doc/tq.rst gives the schedule and the buffers).
// Function: reads the source and prediction (intra: md's buffer; inter: the mc prediction
//   buffer) of the MB, forward pass (residual, fwd4, quant of the 24 blocks and of the luma
//   and chroma DC blocks after their Hadamards, levels to the level store, bounds by
//   fv_tq_bits), copy of the levels in scan order into vlc's buffer, decision (fv_tq_bound),
//   inverse pass (dequant, DC substitution, inv4, Clip1(pred + r), or the source for I_PCM)
//   into dbf's buffer, then the headers to vlc and dbf and the coding-final write-back to nbr.
// Latency: fixed schedule of TQ_C_END + 1 = 105 cycles from the start of the MB to the
//   headers, plus the handshake cycles; one MB every 110 cycles or so (budget 200).
// Handshakes: ping-pong handoffs md_tq_* and mc_tq_* (buffers instanced here), tq_vlc_* and
//   tq_dbf_* (buffers in vlc and dbf) as doc/interfaces.rst (Stage handoff); streams
//   tq_nbr_nq/nr/wc; the start waits for the coding-final scoreboard (nbr_sb_cf_nxt).
// Reset: rst_n resets control (states, counters, valids, halves, free counts); datapath
//   registers load with enables.
module fv_tq_mb #(
  parameter integer NUM_CH           = 8,
  parameter integer MAX_WIDTH        = 4096,
  parameter integer MAX_HEIGHT       = 2304,
  parameter integer P_SR_X           = 128,
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,
  parameter integer RFC_BANKS        = 16,
  parameter integer BELT_BYTES       = 131072,
  parameter integer P_BELT_ROWS      = 256,
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,
  parameter integer GROUP_SKEW       = 2,
  parameter integer ROWS_IN_TURN     = 0,
  parameter integer AXI_DATA_W       = 128,
  parameter integer AXI_ADDR_W       = 40,
  parameter integer AXI_ID_W         = 4,
  parameter integer MAX_RD_OUT       = 32,
  parameter integer MAX_WR_OUT       = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN           = 1
) (
  clk,
  rst_n,
  md_tq_wr_en,
  md_tq_wr_half,
  md_tq_wr_addr,
  md_tq_wr_data,
  md_tq_hdr_valid,
  md_tq_hdr_ready,
  md_tq_hdr_data,
  md_tq_rel,
  mc_tq_wr_en,
  mc_tq_wr_half,
  mc_tq_wr_addr,
  mc_tq_wr_data,
  mc_tq_hdr_valid,
  mc_tq_hdr_ready,
  mc_tq_hdr_data,
  mc_tq_rel,
  sch_ftab,
  sch_ftab_vld,
  nbr_sb_cf_nxt,
  tq_nbr_nq_valid,
  tq_nbr_nq_ready,
  tq_nbr_nq_data,
  tq_nbr_nr_valid,
  tq_nbr_nr_ready,
  tq_nbr_nr_data,
  tq_nbr_wc_valid,
  tq_nbr_wc_ready,
  tq_nbr_wc_data,
  tq_vlc_wr_en,
  tq_vlc_wr_half,
  tq_vlc_wr_addr,
  tq_vlc_wr_data,
  tq_vlc_hdr_valid,
  tq_vlc_hdr_ready,
  tq_vlc_hdr_data,
  tq_vlc_rel,
  tq_dbf_wr_en,
  tq_dbf_wr_half,
  tq_dbf_wr_addr,
  tq_dbf_wr_data,
  tq_dbf_hdr_valid,
  tq_dbf_hdr_ready,
  tq_dbf_hdr_data,
  tq_dbf_rel
);

  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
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
  localparam integer CFG_FME_EN = FME_EN;

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // md to tq handoff (buffer instanced here)
  input wire md_tq_wr_en;  // buffer write strobe
  input wire md_tq_wr_half;  // half written
  input wire [FV_MDB_AW-1:0] md_tq_wr_addr;  // word, FV_MDB map
  input wire [FV_BUF_W-1:0] md_tq_wr_data;  // 16 bytes
  input wire md_tq_hdr_valid;  // header (FV_MDR) offered
  output wire md_tq_hdr_ready;  // tq takes the header
  input wire [FV_MDR_W-1:0] md_tq_hdr_data;  // FV_MDR record
  output wire md_tq_rel;  // pulse: oldest half released
  // mc to tq inter prediction handoff (buffer instanced here, FV_SRCW layout)
  input wire mc_tq_wr_en;  // buffer write strobe
  input wire mc_tq_wr_half;  // half written
  input wire [FV_SRCW_AW-1:0] mc_tq_wr_addr;  // word, FV_SRCW layout
  input wire [FV_BUF_W-1:0] mc_tq_wr_data;  // 16 prediction bytes
  input wire mc_tq_hdr_valid;  // prediction of the next inter MB
  output wire mc_tq_hdr_ready;  // tq takes it
  input wire [FV_MBH_W-1:0] mc_tq_hdr_data;  // MB header of the prediction
  output wire mc_tq_rel;  // pulse: oldest half released
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid bits
  // Coding-final scoreboard
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // 1 + POS of the latest write-back
  // Neighbor total_coeff query and response, coding-final write-back (nbr)
  output wire tq_nbr_nq_valid;  // query offered
  input wire tq_nbr_nq_ready;  // nbr takes the query
  output wire [FV_MBH_W-1:0] tq_nbr_nq_data;  // MB header
  input wire tq_nbr_nr_valid;  // response offered
  output wire tq_nbr_nr_ready;  // tq takes the response
  input wire [FV_NNR_W-1:0] tq_nbr_nr_data;  // FV_NNR record
  output wire tq_nbr_wc_valid;  // write-back offered
  input wire tq_nbr_wc_ready;  // nbr takes the write-back
  output wire [FV_NWC_W-1:0] tq_nbr_wc_data;  // FV_NWC record
  // tq to vlc handoff (buffer in vlc)
  output wire tq_vlc_wr_en;  // buffer write strobe
  output wire tq_vlc_wr_half;  // half written
  output wire [FV_TVB_AW-1:0] tq_vlc_wr_addr;  // word, FV_TVB map
  output wire [FV_BUF_W-1:0] tq_vlc_wr_data;  // 8 levels or 16 PCM samples
  output wire tq_vlc_hdr_valid;  // header offered
  input wire tq_vlc_hdr_ready;  // vlc takes the header
  output wire [FV_TVH_W-1:0] tq_vlc_hdr_data;  // FV_TVH record
  input wire tq_vlc_rel;  // pulse: vlc released a half
  // tq to dbf handoff (buffer in dbf)
  output wire tq_dbf_wr_en;  // buffer write strobe
  output wire tq_dbf_wr_half;  // half written
  output wire [FV_TDB_AW-1:0] tq_dbf_wr_addr;  // word, FV_TDB map
  output wire [FV_BUF_W-1:0] tq_dbf_wr_data;  // 16 reconstructed bytes
  output wire tq_dbf_hdr_valid;  // header offered
  input wire tq_dbf_hdr_ready;  // dbf takes the header
  output wire [FV_TDH_W-1:0] tq_dbf_hdr_data;  // FV_TDH record
  input wire tq_dbf_rel;  // pulse: dbf released a half

  // Elaboration-time checks
  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_tq_mb: configuration constraint violated (FV_CFG_ERR)");
    end
    if ((P_SR_X < 1) || (P_SR_Y < 1) || (B_SR_X < 1) || (B_SR_Y < 1)) begin : g_bad_sr
      $error("fv_tq_mb: search ranges must be positive");
    end
  endgenerate


  localparam [6:0] TQ_C_END = 7'd104;  // last cycle of the MB schedule (fv_tq_mbdp)

  // Control states
  localparam [2:0] ST_IDLE = 3'd0;  // waiting for an md header and two free output halves
  localparam [2:0] ST_WAIT = 3'd1;  // waiting for the scoreboard and the inter prediction
  localparam [2:0] ST_RUN = 3'd2;  // fixed schedule, tq_cyc 0..TQ_C_END
  localparam [2:0] ST_NNR = 3'd3;  // waiting for the neighbor total_coeff response
  localparam [2:0] ST_OUT = 3'd4;  // headers to vlc and dbf, write-back to nbr

  reg     [               2:0] tq_st_q;
  reg     [               6:0] tq_cyc_q;
  reg     [      FV_MDR_W-1:0] tq_mdr_q;  // header of the MB in process
  reg                          tq_carrier_q;  // the MB is its row's carrier candidate
  reg     [CFG_GROUP_ROWS-1:0] tq_pend_q;  // per group row: carrier still to come
  reg                          tq_md_rh_q;  // md buffer half read
  reg                          tq_mc_rh_q;  // mc buffer half read
  reg                          tq_vlc_wh_q;  // vlc buffer half written
  reg                          tq_dbf_wh_q;  // dbf buffer half written
  reg     [               1:0] tq_vlc_free_q;  // vlc halves free
  reg     [               1:0] tq_dbf_free_q;  // dbf halves free
  reg                          tq_vlc_rel_q;  // release pulses, counted one cycle later
  reg                          tq_dbf_rel_q;
  reg                          tq_nq_valid_q;
  reg                          tq_nr_wait_q;  // response expected
  reg                          tq_nr_got_q;  // response captured
  reg     [      FV_NNR_W-1:0] tq_nnr_q;
  reg                          tq_vh_valid_q;
  reg                          tq_dh_valid_q;
  reg                          tq_wc_valid_q;
  reg                          tq_md_rel_q;
  reg                          tq_mc_rel_q;
  reg                          tq_pcm_q;  // decision, registered at the decision event
  reg     [               5:0] tq_cbp_q;
  reg     [               3:0] tq_mbk_q;
  reg     [               1:0] tq_pt_q;
  reg     [               7:0] tq_pd_q;

  // Fields of the MB in process
  wire    [      FV_MBH_W-1:0] tq_mbh = tq_mdr_q[FV_MDR_MBH_LSB +: FV_MBH_W];
  wire    [      FV_MBK_W-1:0] tq_mbk = tq_mdr_q[FV_MDR_MBK_LSB +: FV_MBK_W];
  wire    [      FV_TAG_W-1:0] tq_tag = tq_mbh[FV_MBH_TAG_LSB +: FV_MBH_TAG_W];
  wire    [     FV_GROW_W-1:0] tq_grow = tq_mbh[FV_MBH_GROW_LSB +: FV_MBH_GROW_W];
  wire                         tq_depv = tq_mbh[FV_MBH_DEPV_LSB];
  wire    [      FV_POS_W-1:0] tq_dep = tq_mbh[FV_MBH_DEP_LSB +: FV_MBH_DEP_W];
  reg     [        FV_POS_W:0] tq_cf_nxt;  // scoreboard entry of the MB's tag
  reg     [      FV_FTB_W-1:0] tq_ftb;  // frame-table entry of the MB's tag
  wire                         tq_need_mc = (tq_mbk >= FV_MBK_P_SKIP);

  // Tag multiplexers
  integer                      kt;
  always @* begin
    tq_cf_nxt = {(FV_POS_W + 1) {1'b0}};
    tq_ftb    = {FV_FTB_W{1'b0}};
    for (kt = 0; kt < FV_TAG_N; kt = kt + 1) begin
      if (tq_tag == kt[FV_TAG_W-1:0]) begin
        tq_cf_nxt = nbr_sb_cf_nxt[kt*(FV_POS_W+1) +: FV_POS_W+1];
        tq_ftb    = sch_ftab[kt*FV_FTB_W +: FV_FTB_W];
      end
    end
  end
  wire tq_sb_ok = !tq_depv || (tq_cf_nxt > {1'b0, tq_dep});

  // Carrier candidate of an arriving header: column 0 carries the QPD flag; a later column
  // inherits the pending flag of its group row (set while every earlier MB of the row fell
  // back to I_PCM)
  wire [FV_MBF_N-1:0] tq_in_flg = md_tq_hdr_data[FV_MDR_MBH_LSB + FV_MBH_FLG_LSB +: FV_MBH_FLG_W];
  wire [FV_GROW_W-1:0]    tq_in_grow =
    md_tq_hdr_data[FV_MDR_MBH_LSB + FV_MBH_GROW_LSB +: FV_MBH_GROW_W];
  wire tq_in_carrier = tq_in_flg[FV_MBF_ROW_FIRST] ? tq_in_flg[FV_MBF_QPD] : tq_pend_q[tq_in_grow];

  wire tq_md_fire = md_tq_hdr_valid && md_tq_hdr_ready;
  wire tq_go = (tq_st_q == ST_WAIT) && tq_sb_ok && (!tq_need_mc || mc_tq_hdr_valid);
  wire tq_run = (tq_st_q == ST_RUN);
  wire tq_vh_fire = tq_vlc_hdr_valid && tq_vlc_hdr_ready;
  wire tq_dh_fire = tq_dbf_hdr_valid && tq_dbf_hdr_ready;
  wire tq_wc_fire = tq_nbr_wc_valid && tq_nbr_wc_ready;
  wire tq_nr_fire = tq_nbr_nr_valid && tq_nbr_nr_ready;
  wire                    tq_out_done = (tq_st_q == ST_OUT) &&
                                        !(tq_vh_valid_q && !tq_vh_fire) &&
                                        !(tq_dh_valid_q && !tq_dh_fire) &&
                                        !(tq_wc_valid_q && !tq_wc_fire);

  assign md_tq_hdr_ready = (tq_st_q == ST_IDLE) && (tq_vlc_free_q != 2'd0) &&
                           (tq_dbf_free_q != 2'd0);
  assign mc_tq_hdr_ready = (tq_st_q == ST_WAIT) && tq_need_mc && tq_sb_ok;
  assign md_tq_rel = tq_md_rel_q;
  assign mc_tq_rel = tq_mc_rel_q;
  assign tq_nbr_nq_valid = tq_nq_valid_q;
  assign tq_nbr_nq_data = tq_mbh;
  assign tq_nbr_nr_ready = tq_nr_wait_q;

  // Next-state logic: MB sequence
  reg [2:0] tq_st_nxt;
  always @* begin
    tq_st_nxt = tq_st_q;
    case (tq_st_q)
      ST_IDLE: if (tq_md_fire) tq_st_nxt = ST_WAIT;
      ST_WAIT: if (tq_go) tq_st_nxt = ST_RUN;
      ST_RUN:  if (tq_cyc_q == TQ_C_END) tq_st_nxt = ST_NNR;
      ST_NNR:  if (tq_nr_got_q) tq_st_nxt = ST_OUT;
      ST_OUT:  if (tq_out_done) tq_st_nxt = ST_IDLE;
      default: tq_st_nxt = ST_IDLE;
    endcase
  end

  // Control registers: state, schedule counter, halves and free counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_st_q       <= ST_IDLE;
      tq_cyc_q      <= 7'd0;
      tq_md_rh_q    <= 1'b0;
      tq_mc_rh_q    <= 1'b0;
      tq_vlc_wh_q   <= 1'b0;
      tq_dbf_wh_q   <= 1'b0;
      tq_vlc_free_q <= 2'd2;
      tq_dbf_free_q <= 2'd2;
      tq_vlc_rel_q  <= 1'b0;
      tq_dbf_rel_q  <= 1'b0;
      tq_md_rel_q   <= 1'b0;
      tq_mc_rel_q   <= 1'b0;
    end else begin
      tq_st_q      <= tq_st_nxt;
      tq_cyc_q     <= tq_run ? (tq_cyc_q + 7'd1) : 7'd0;
      tq_vlc_rel_q <= tq_vlc_rel;
      tq_dbf_rel_q <= tq_dbf_rel;
      tq_md_rel_q  <= tq_out_done;
      tq_mc_rel_q  <= tq_out_done && tq_need_mc;
      if (tq_md_rel_q) tq_md_rh_q <= !tq_md_rh_q;
      if (tq_mc_rel_q) tq_mc_rh_q <= !tq_mc_rh_q;
      if (tq_vh_fire) tq_vlc_wh_q <= !tq_vlc_wh_q;
      if (tq_dh_fire) tq_dbf_wh_q <= !tq_dbf_wh_q;
      tq_vlc_free_q <= tq_vlc_free_q - {1'b0, tq_vh_fire} + {1'b0, tq_vlc_rel_q};
      tq_dbf_free_q <= tq_dbf_free_q - {1'b0, tq_dh_fire} + {1'b0, tq_dbf_rel_q};
    end
  end

  // Control registers: streams to and from nbr, vlc and dbf
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_nq_valid_q <= 1'b0;
      tq_nr_wait_q  <= 1'b0;
      tq_nr_got_q   <= 1'b0;
      tq_vh_valid_q <= 1'b0;
      tq_dh_valid_q <= 1'b0;
      tq_wc_valid_q <= 1'b0;
    end else begin
      if (tq_go) begin
        tq_nq_valid_q <= 1'b1;
        tq_nr_wait_q  <= 1'b1;
        tq_nr_got_q   <= 1'b0;
      end else begin
        if (tq_nbr_nq_ready) tq_nq_valid_q <= 1'b0;
        if (tq_nr_fire) begin
          tq_nr_wait_q <= 1'b0;
          tq_nr_got_q  <= 1'b1;
        end
      end
      if ((tq_st_q == ST_NNR) && tq_nr_got_q) begin
        tq_vh_valid_q <= 1'b1;
        tq_dh_valid_q <= 1'b1;
        tq_wc_valid_q <= 1'b1;
      end else begin
        if (tq_vh_fire) tq_vh_valid_q <= 1'b0;
        if (tq_dh_fire) tq_dh_valid_q <= 1'b0;
        if (tq_wc_fire) tq_wc_valid_q <= 1'b0;
      end
    end
  end

  // Control register: pending carrier per group row, updated at the decision
  wire       tq_dec_valid;
  wire       tq_dec_pcm;
  wire [5:0] tq_dec_cbp;
  wire [3:0] tq_dec_mbk;
  wire [1:0] tq_dec_pt;
  wire [7:0] tq_dec_pd;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_pend_q <= {CFG_GROUP_ROWS{1'b0}};
    end else if (tq_dec_valid) begin
      tq_pend_q[tq_grow] <= tq_carrier_q && tq_dec_pcm;
    end
  end

  // Datapath registers: header, carrier flag, response, decision
  always @(posedge clk) begin
    if (tq_md_fire) begin
      tq_mdr_q     <= md_tq_hdr_data;
      tq_carrier_q <= tq_in_carrier;
    end
    if (tq_nr_fire) begin
      tq_nnr_q <= tq_nbr_nr_data;
    end
    if (tq_dec_valid) begin
      tq_pcm_q <= tq_dec_pcm;
      tq_cbp_q <= tq_dec_cbp;
      tq_mbk_q <= tq_dec_pcm ? FV_MBK_IPCM : tq_dec_mbk;
      tq_pt_q  <= tq_dec_pt;
      tq_pd_q  <= tq_dec_pd;
    end
  end

  // Datapath
  wire [27*5-1:0] tq_nnz;
  wire [   127:0] tq_edge_by;
  wire [   127:0] tq_edge_ry;
  wire [    63:0] tq_edge_bcb;
  wire [    63:0] tq_edge_bcr;
  wire [    63:0] tq_edge_rcb;
  wire [    63:0] tq_edge_rcr;

  fv_tq_mbdp #(
    .MDB_AW (FV_MDB_AW),
    .SRCW_AW(FV_SRCW_AW),
    .TVB_AW (FV_TVB_AW),
    .TDB_AW (FV_TDB_AW)
  ) u_mbdp (
    .clk           (clk),
    .rst_n         (rst_n),
    .tq_run        (tq_run),
    .tq_cyc        (tq_cyc_q),
    .tq_mbk        (tq_mbk),
    .tq_ft         (tq_mbh[FV_MBH_FT_LSB +: FV_MBH_FT_W]),
    .tq_qp         (tq_mbh[FV_MBH_QP_LSB +: FV_MBH_QP_W]),
    .tq_cqpo       (tq_ftb[FV_FTB_CQPO_LSB +: FV_FTB_CQPO_W]),
    .tq_carrier    (tq_carrier_q),
    .tq_pt         (tq_mdr_q[FV_MDR_PT_LSB +: FV_MDR_PT_W]),
    .tq_pd         (tq_mdr_q[FV_MDR_PD_LSB +: FV_MDR_PD_N*FV_MDR_PD_W]),
    .tq_mvd        (tq_mdr_q[FV_MDR_MVD_LSB +: FV_MDR_MVD_N*FV_MDR_MVD_W]),
    .tq_i4c        (tq_mdr_q[FV_MDR_I4C_LSB +: FV_MDR_I4C_N*FV_MDR_I4C_W]),
    .tq_cim        (tq_mdr_q[FV_MDR_CIM_LSB +: FV_MDR_CIM_W]),
    .tq_i16m       (tq_mdr_q[FV_MDR_I16M_LSB +: FV_MDR_I16M_W]),
    .tq_md_half    (tq_md_rh_q),
    .tq_mc_half    (tq_mc_rh_q),
    .md_tq_wr_en   (md_tq_wr_en),
    .md_tq_wr_half (md_tq_wr_half),
    .md_tq_wr_addr (md_tq_wr_addr),
    .md_tq_wr_data (md_tq_wr_data),
    .mc_tq_wr_en   (mc_tq_wr_en),
    .mc_tq_wr_half (mc_tq_wr_half),
    .mc_tq_wr_addr (mc_tq_wr_addr),
    .mc_tq_wr_data (mc_tq_wr_data),
    .tq_tvb_wr_en  (tq_vlc_wr_en),
    .tq_tvb_wr_addr(tq_vlc_wr_addr),
    .tq_tvb_wr_data(tq_vlc_wr_data),
    .tq_tdb_wr_en  (tq_dbf_wr_en),
    .tq_tdb_wr_addr(tq_dbf_wr_addr),
    .tq_tdb_wr_data(tq_dbf_wr_data),
    .tq_dec_valid  (tq_dec_valid),
    .tq_dec_pcm    (tq_dec_pcm),
    .tq_dec_cbp    (tq_dec_cbp),
    .tq_dec_mbk    (tq_dec_mbk),
    .tq_dec_pt     (tq_dec_pt),
    .tq_dec_pd     (tq_dec_pd),
    .tq_nnz        (tq_nnz),
    .tq_edge_by    (tq_edge_by),
    .tq_edge_ry    (tq_edge_ry),
    .tq_edge_bcb   (tq_edge_bcb),
    .tq_edge_bcr   (tq_edge_bcr),
    .tq_edge_rcb   (tq_edge_rcb),
    .tq_edge_rcr   (tq_edge_rcr)
  );

  assign tq_vlc_wr_half = tq_vlc_wh_q;
  assign tq_dbf_wr_half = tq_dbf_wh_q;

  // Output records. The MB header carries FV_MBF_QPD for the row's actual carrier (the
  // candidate that did not fall back to I_PCM); every other field is md's.
  reg [FV_MBH_W-1:0] tq_mbh_out;
  always @* begin
    tq_mbh_out                              = tq_mbh;
    tq_mbh_out[FV_MBH_FLG_LSB + FV_MBF_QPD] = tq_carrier_q && !tq_pcm_q;
  end

  wire    [         4:0] tq_nnz16 = 5'd16;
  reg     [FV_TVH_W-1:0] tq_tvh;
  reg     [FV_TDH_W-1:0] tq_tdh;
  reg     [FV_NWC_W-1:0] tq_nwc;
  integer                kb;
  integer                kd;
  integer                kw;
  always @* begin
    tq_tvh = {FV_TVH_W{1'b0}};
    tq_tvh[FV_TVH_MBH_LSB +: FV_TVH_MBH_W] = tq_mbh_out;
    tq_tvh[FV_TVH_MBK_LSB +: FV_TVH_MBK_W] = tq_mbk_q;
    tq_tvh[FV_TVH_PT_LSB +: FV_TVH_PT_W] = tq_pt_q;
    tq_tvh[FV_TVH_PD_LSB +: FV_TVH_PD_N*FV_TVH_PD_W] = tq_pd_q;
    tq_tvh[FV_TVH_SPT_LSB +: FV_TVH_SPT_N*FV_TVH_SPT_W] =
      tq_mdr_q[FV_MDR_SPT_LSB +: FV_MDR_SPT_N*FV_MDR_SPT_W];
    tq_tvh[FV_TVH_REF_LSB +: FV_TVH_REF_N*FV_TVH_REF_W] =
      tq_mdr_q[FV_MDR_REF_LSB +: FV_MDR_REF_N*FV_MDR_REF_W];
    tq_tvh[FV_TVH_MVD_LSB +: FV_TVH_MVD_N*FV_TVH_MVD_W] =
      tq_mdr_q[FV_MDR_MVD_LSB +: FV_MDR_MVD_N*FV_MDR_MVD_W];
    tq_tvh[FV_TVH_I16M_LSB +: FV_TVH_I16M_W] = tq_mdr_q[FV_MDR_I16M_LSB +: FV_MDR_I16M_W];
    tq_tvh[FV_TVH_I4C_LSB +: FV_TVH_I4C_N*FV_TVH_I4C_W] =
      tq_mdr_q[FV_MDR_I4C_LSB +: FV_MDR_I4C_N*FV_MDR_I4C_W];
    tq_tvh[FV_TVH_CIM_LSB +: FV_TVH_CIM_W] = tq_mdr_q[FV_MDR_CIM_LSB +: FV_MDR_CIM_W];
    tq_tvh[FV_TVH_CBP_LSB +: FV_TVH_CBP_W] = tq_cbp_q;
    for (kb = 0; kb < FV_NCBLK; kb = kb + 1) begin
      tq_tvh[FV_TVH_NNZ_LSB + kb*FV_TVH_NNZ_W +: FV_TVH_NNZ_W] =
        tq_pcm_q ? tq_nnz16 : tq_nnz[kb*5 +: 5];
    end
    tq_tvh[FV_TVH_NA_LSB +: FV_TVH_NA_N*FV_TVH_NA_W] =
      tq_nnr_q[FV_NNR_NA_LSB +: FV_NNR_NA_N*FV_NNR_NA_W];
    tq_tvh[FV_TVH_NB_LSB +: FV_TVH_NB_N*FV_TVH_NB_W] =
      tq_nnr_q[FV_NNR_NB_LSB +: FV_NNR_NB_N*FV_NNR_NB_W];
  end

  always @* begin
    tq_tdh = {FV_TDH_W{1'b0}};
    tq_tdh[FV_TDH_MBH_LSB +: FV_TDH_MBH_W] = tq_mbh_out;
    tq_tdh[FV_TDH_MBK_LSB +: FV_TDH_MBK_W] = tq_mbk_q;
    tq_tdh[FV_TDH_REF_LSB +: FV_TDH_REF_N*FV_TDH_REF_W] =
      tq_mdr_q[FV_MDR_REF_LSB +: FV_MDR_REF_N*FV_MDR_REF_W];
    tq_tdh[FV_TDH_MV_LSB +: FV_TDH_MV_N*FV_TDH_MV_W] =
      tq_mdr_q[FV_MDR_MV_LSB +: FV_MDR_MV_N*FV_MDR_MV_W];
    for (kd = 0; kd < 16; kd = kd + 1) begin
      tq_tdh[FV_TDH_NZ_LSB + kd] = tq_pcm_q || (tq_nnz[kd*5 +: 5] != 5'd0);
    end
  end

  always @* begin
    tq_nwc                                 = {FV_NWC_W{1'b0}};
    tq_nwc[FV_NWC_MBH_LSB +: FV_NWC_MBH_W] = tq_mbh_out;
    tq_nwc[FV_NWC_PCM_LSB]                 = tq_pcm_q;
    for (kw = 0; kw < 16; kw = kw + 1) begin
      tq_nwc[FV_NWC_NNZ_LSB + (FV_NZ24_Y0 + kw)*FV_NWC_NNZ_W +: FV_NWC_NNZ_W] =
        tq_pcm_q ? tq_nnz16 : tq_nnz[(FV_CBLK_Y0 + kw)*5 +: 5];
    end
    for (kw = 0; kw < 4; kw = kw + 1) begin
      tq_nwc[FV_NWC_NNZ_LSB + (FV_NZ24_CB0 + kw)*FV_NWC_NNZ_W +: FV_NWC_NNZ_W] =
        tq_pcm_q ? tq_nnz16 : tq_nnz[(FV_CBLK_CB0 + kw)*5 +: 5];
      tq_nwc[FV_NWC_NNZ_LSB + (FV_NZ24_CR0 + kw)*FV_NWC_NNZ_W +: FV_NWC_NNZ_W] =
        tq_pcm_q ? tq_nnz16 : tq_nnz[(FV_CBLK_CR0 + kw)*5 +: 5];
    end
    tq_nwc[FV_NWC_EBY_LSB +: FV_NWC_EBY_N*FV_NWC_EBY_W]    = tq_edge_by;
    tq_nwc[FV_NWC_ERY_LSB +: FV_NWC_ERY_N*FV_NWC_ERY_W]    = tq_edge_ry;
    tq_nwc[FV_NWC_EBCB_LSB +: FV_NWC_EBCB_N*FV_NWC_EBCB_W] = tq_edge_bcb;
    tq_nwc[FV_NWC_EBCR_LSB +: FV_NWC_EBCR_N*FV_NWC_EBCR_W] = tq_edge_bcr;
    tq_nwc[FV_NWC_ERCB_LSB +: FV_NWC_ERCB_N*FV_NWC_ERCB_W] = tq_edge_rcb;
    tq_nwc[FV_NWC_ERCR_LSB +: FV_NWC_ERCR_N*FV_NWC_ERCR_W] = tq_edge_rcr;
  end

  assign tq_vlc_hdr_valid = tq_vh_valid_q;
  assign tq_vlc_hdr_data  = tq_tvh;
  assign tq_dbf_hdr_valid = tq_dh_valid_q;
  assign tq_dbf_hdr_data  = tq_tdh;
  assign tq_nbr_wc_valid  = tq_wc_valid_q;
  assign tq_nbr_wc_data   = tq_nwc;

  // Inputs read only in part: the frame table beyond CQPO, the valid bits (an MB's entry is
  // valid by construction while it is in flight), the mc header (order is implied by the
  // handoff; the checker compares it), and the search-range parameters (no use in tq)
  wire tq_in_unused = ^{sch_ftab_vld, mc_tq_hdr_data, tq_ftb, P_SR_X, P_SR_Y, B_SR_X, B_SR_Y,
                        CFG_FME_EN};

endmodule
