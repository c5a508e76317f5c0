// fv_vlc: CAVLC coder of the entropy unit: macroblock_layer sequencer (fv_vlc_mb), residual
//   coder (fv_vlc_res) and bit packer / row staging writer (fv_vlc_pack) in series.
// Function: codes each MB of the reconstruction-to-CAVLC handoff into the staging slot of its
//   row (doc/formats.rst, row staging slots), reports each MB's coded size to rate control,
//   each completed row to the NAL packer after the write responses of all its staging writes,
//   and a slot overflow to the scheduler.
// Latency: about 12 cycles from an element of fv_vlc_mb to its bits in the packer; a row is
//   reported after its header's write response. Throughput: one element per cycle in
//   fv_vlc_mb, one coefficient per cycle in fv_vlc_res, one pair per cycle in fv_vlc_pack.
// Handshakes: ping-pong handoff on tq_vlc_*; valid/ready streams on vlc_nal_row_* and the
//   memory-port client STGW (beat after its request); events on vlc_rc_sz_*, vlc_sch_ovf_*.
module fv_vlc #(
  parameter integer NUM_CH           = 8,       // channels
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts, each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frame tags
) (
  clk,
  rst_n,
  tq_vlc_wr_en,
  tq_vlc_wr_half,
  tq_vlc_wr_addr,
  tq_vlc_wr_data,
  tq_vlc_hdr_valid,
  tq_vlc_hdr_ready,
  tq_vlc_hdr_data,
  tq_vlc_rel,
  sch_ftab,
  sch_ftab_vld,
  sch_reg_ch_en,
  stgw_mem_aw_valid,
  stgw_mem_aw_ready,
  stgw_mem_aw_data,
  stgw_mem_w_valid,
  stgw_mem_w_ready,
  stgw_mem_w_data,
  stgw_mem_w_strb,
  stgw_mem_w_last,
  mem_stgw_b_valid,
  mem_stgw_b_resp,
  vlc_nal_row_valid,
  vlc_nal_row_ready,
  vlc_nal_row_data,
  vlc_rc_sz_valid,
  vlc_rc_sz_data,
  vlc_sch_ovf_valid,
  vlc_sch_ovf_tag
);

  // Configuration constants under their CFG_* names for the derived-value include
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

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, async
  // Reconstruction to CAVLC handoff (buffer in fv_vlc_mb)
  input wire tq_vlc_wr_en;  // buffer write strobe
  input wire tq_vlc_wr_half;  // half written
  input wire [FV_TVB_AW-1:0] tq_vlc_wr_addr;  // word in the half (FV_TVB)
  input wire [FV_BUF_W-1:0] tq_vlc_wr_data;  // 16 bytes
  input wire tq_vlc_hdr_valid;  // header offered
  output wire tq_vlc_hdr_ready;  // header taken
  input wire [FV_TVH_W-1:0] tq_vlc_hdr_data;  // FV_TVH record
  output wire tq_vlc_rel;  // pulse: oldest half released
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by frame tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid
  // Register copy
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN (rise: the channel's SEQ is 0)
  // Memory-port client STGW (writes only)
  output wire stgw_mem_aw_valid;  // write request offered
  input wire stgw_mem_aw_ready;  // request taken
  output wire [FV_MRQ_W-1:0] stgw_mem_aw_data;  // FV_MRQ record
  output wire stgw_mem_w_valid;  // beat offered
  input wire stgw_mem_w_ready;  // beat taken
  output wire [FV_MEM_DATA_W-1:0] stgw_mem_w_data;  // beat, little-endian
  output wire [FV_MEM_STRB_W-1:0] stgw_mem_w_strb;  // byte strobes
  output wire stgw_mem_w_last;  // last beat (single-beat bursts)
  input wire mem_stgw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_stgw_b_resp;  // response code (not used here)
  // Row done (to nal)
  output wire vlc_nal_row_valid;  // row record offered
  input wire vlc_nal_row_ready;  // record taken
  output wire [FV_ROWR_W-1:0] vlc_nal_row_data;  // FV_ROWR record
  // Coded sizes (to rc) and staging overflow (to sch)
  output wire vlc_rc_sz_valid;  // event: one MB's coded size
  output wire [FV_RCS_W-1:0] vlc_rc_sz_data;  // FV_RCS record
  output wire vlc_sch_ovf_valid;  // event: a row overflowed
  output wire [FV_TAG_W-1:0] vlc_sch_ovf_tag;  // its frame tag

  localparam integer TAG_W = 4;  // packer command width

  // fv_vlc_mb to fv_vlc_res
  wire                     el_valid;
  wire                     el_ready;
  wire                     el_raw;
  wire [             31:0] el_code;
  wire [              5:0] el_len;
  wire [        TAG_W-1:0] el_tag;
  wire [            255:0] el_lvl;
  wire [              4:0] el_nc;
  wire                     el_cdc;
  wire                     el_ac;
  // fv_vlc_res to fv_vlc_pack
  wire                     pr_valid;
  wire                     pr_ready;
  wire [             31:0] pr_code;
  wire [              5:0] pr_len;
  wire [        TAG_W-1:0] pr_tag;
  // Row records
  wire                     rb_valid;
  wire                     rb_ready;
  wire [FV_MEM_ADDR_W-1:0] rb_base;
  wire [             19:0] rb_size;
  wire [             19:0] rb_bofs;
  wire [      FV_CH_W-1:0] rb_ch;
  wire [     FV_TAG_W-1:0] rb_ftag;
  wire                     re_valid;
  wire                     re_ready;
  wire [      FV_CH_W-1:0] re_ch;
  wire [     FV_TAG_W-1:0] re_ftag;
  wire [              7:0] re_mby;
  wire [              3:0] re_slot;
  wire [             15:0] re_lead;
  wire [             15:0] re_trail;
  wire [             15:0] re_mbcnt;
  wire [              5:0] re_qp;
  wire [              5:0] re_endqp;
  wire                     re_carrier;
  wire [              4:0] re_flg;
  wire [             15:0] re_seq;
  // Packer outputs
  wire                     sz_valid;
  wire [             11:0] sz_bits;
  wire [             31:0] sz_arg;
  wire [FV_MEM_ADDR_W-1:0] mw_addr;
  wire [      FV_CH_W-1:0] mw_ch;
  wire [     FV_TAG_W-1:0] mw_ftag;
  wire [      FV_CH_W-1:0] rd_ch;
  wire [     FV_TAG_W-1:0] rd_ftag;
  wire [              7:0] rd_mby;
  wire [              3:0] rd_slot;
  wire [             22:0] rd_nbits;
  wire [             15:0] rd_lead;
  wire [             15:0] rd_trail;
  wire                     rd_qpdv;
  wire [             22:0] rd_qpdp;
  wire [             15:0] rd_pcmn;
  wire [              5:0] rd_qp;
  wire [              5:0] rd_endqp;
  wire [              4:0] rd_flg;
  wire                     rd_ovf;

  fv_vlc_mb #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_mb (
    .clk             (clk),
    .rst_n           (rst_n),
    .tq_vlc_wr_en    (tq_vlc_wr_en),
    .tq_vlc_wr_half  (tq_vlc_wr_half),
    .tq_vlc_wr_addr  (tq_vlc_wr_addr),
    .tq_vlc_wr_data  (tq_vlc_wr_data),
    .tq_vlc_hdr_valid(tq_vlc_hdr_valid),
    .tq_vlc_hdr_ready(tq_vlc_hdr_ready),
    .tq_vlc_hdr_data (tq_vlc_hdr_data),
    .tq_vlc_rel      (tq_vlc_rel),
    .sch_ftab        (sch_ftab),
    .sch_ftab_vld    (sch_ftab_vld),
    .sch_reg_ch_en   (sch_reg_ch_en),
    .vlc_el_valid    (el_valid),
    .vlc_el_ready    (el_ready),
    .vlc_el_raw      (el_raw),
    .vlc_el_code     (el_code),
    .vlc_el_len      (el_len),
    .vlc_el_tag      (el_tag),
    .vlc_el_lvl      (el_lvl),
    .vlc_el_nc       (el_nc),
    .vlc_el_cdc      (el_cdc),
    .vlc_el_ac       (el_ac),
    .vlc_rb_valid    (rb_valid),
    .vlc_rb_ready    (rb_ready),
    .vlc_rb_base     (rb_base),
    .vlc_rb_size     (rb_size),
    .vlc_rb_bofs     (rb_bofs),
    .vlc_rb_ch       (rb_ch),
    .vlc_rb_ftag     (rb_ftag),
    .vlc_re_valid    (re_valid),
    .vlc_re_ready    (re_ready),
    .vlc_re_ch       (re_ch),
    .vlc_re_ftag     (re_ftag),
    .vlc_re_mby      (re_mby),
    .vlc_re_slot     (re_slot),
    .vlc_re_lead     (re_lead),
    .vlc_re_trail    (re_trail),
    .vlc_re_mbcnt    (re_mbcnt),
    .vlc_re_qp       (re_qp),
    .vlc_re_endqp    (re_endqp),
    .vlc_re_carrier  (re_carrier),
    .vlc_re_flg      (re_flg),
    .vlc_re_seq      (re_seq)
  );

  fv_vlc_res #(
    .TAG_W(TAG_W)
  ) u_res (
    .clk          (clk),
    .rst_n        (rst_n),
    .vlc_in_valid (el_valid),
    .vlc_in_ready (el_ready),
    .vlc_in_raw   (el_raw),
    .vlc_in_code  (el_code),
    .vlc_in_len   (el_len),
    .vlc_in_tag   (el_tag),
    .vlc_in_lvl   (el_lvl),
    .vlc_in_nc    (el_nc),
    .vlc_in_cdc   (el_cdc),
    .vlc_in_ac    (el_ac),
    .vlc_out_valid(pr_valid),
    .vlc_out_ready(pr_ready),
    .vlc_out_code (pr_code),
    .vlc_out_len  (pr_len),
    .vlc_out_tag  (pr_tag)
  );

  fv_vlc_pack #(
    .DATA_W(FV_MEM_DATA_W),
    .ADDR_W(FV_MEM_ADDR_W),
    .CH_W  (FV_CH_W),
    .FTAG_W(FV_TAG_W),
    .TAG_W (TAG_W)
  ) u_pack (
    .clk             (clk),
    .rst_n           (rst_n),
    .vlc_pr_valid    (pr_valid),
    .vlc_pr_ready    (pr_ready),
    .vlc_pr_code     (pr_code),
    .vlc_pr_len      (pr_len),
    .vlc_pr_tag      (pr_tag),
    .vlc_rb_valid    (rb_valid),
    .vlc_rb_ready    (rb_ready),
    .vlc_rb_base     (rb_base),
    .vlc_rb_size     (rb_size),
    .vlc_rb_bofs     (rb_bofs),
    .vlc_rb_ch       (rb_ch),
    .vlc_rb_ftag     (rb_ftag),
    .vlc_re_valid    (re_valid),
    .vlc_re_ready    (re_ready),
    .vlc_re_ch       (re_ch),
    .vlc_re_ftag     (re_ftag),
    .vlc_re_mby      (re_mby),
    .vlc_re_slot     (re_slot),
    .vlc_re_lead     (re_lead),
    .vlc_re_trail    (re_trail),
    .vlc_re_mbcnt    (re_mbcnt),
    .vlc_re_qp       (re_qp),
    .vlc_re_endqp    (re_endqp),
    .vlc_re_carrier  (re_carrier),
    .vlc_re_flg      (re_flg),
    .vlc_re_seq      (re_seq),
    .vlc_sz_valid    (sz_valid),
    .vlc_sz_bits     (sz_bits),
    .vlc_sz_arg      (sz_arg),
    .vlc_ovf_valid   (vlc_sch_ovf_valid),
    .vlc_ovf_ftag    (vlc_sch_ovf_tag),
    .vlc_mw_req_valid(stgw_mem_aw_valid),
    .vlc_mw_req_ready(stgw_mem_aw_ready),
    .vlc_mw_req_addr (mw_addr),
    .vlc_mw_req_ch   (mw_ch),
    .vlc_mw_req_ftag (mw_ftag),
    .vlc_mw_dat_valid(stgw_mem_w_valid),
    .vlc_mw_dat_ready(stgw_mem_w_ready),
    .vlc_mw_dat_data (stgw_mem_w_data),
    .vlc_mw_dat_strb (stgw_mem_w_strb),
    .vlc_mw_rsp_valid(mem_stgw_b_valid),
    .vlc_rd_valid    (vlc_nal_row_valid),
    .vlc_rd_ready    (vlc_nal_row_ready),
    .vlc_rd_ch       (rd_ch),
    .vlc_rd_ftag     (rd_ftag),
    .vlc_rd_mby      (rd_mby),
    .vlc_rd_slot     (rd_slot),
    .vlc_rd_nbits    (rd_nbits),
    .vlc_rd_lead     (rd_lead),
    .vlc_rd_trail    (rd_trail),
    .vlc_rd_qpdv     (rd_qpdv),
    .vlc_rd_qpdp     (rd_qpdp),
    .vlc_rd_pcmn     (rd_pcmn),
    .vlc_rd_qp       (rd_qp),
    .vlc_rd_endqp    (rd_endqp),
    .vlc_rd_flg      (rd_flg),
    .vlc_rd_ovf      (rd_ovf)
  );

  // Memory-port request record: single-beat INCR write of client STGW
  assign stgw_mem_aw_data[FV_MRQ_ADDR_LSB +: FV_MRQ_ADDR_W]     = mw_addr;
  assign stgw_mem_aw_data[FV_MRQ_LEN_LSB +: FV_MRQ_LEN_W]       = {FV_MRQ_LEN_W{1'b0}};
  assign stgw_mem_aw_data[FV_MRQ_CH_LSB +: FV_MRQ_CH_W]         = mw_ch;
  assign stgw_mem_aw_data[FV_MRQ_TAG_LSB +: FV_MRQ_TAG_W]       = mw_ftag;
  assign stgw_mem_aw_data[FV_MRQ_TAGV_LSB +: FV_MRQ_TAGV_W]     = 1'b1;
  assign stgw_mem_aw_data[FV_MRQ_CLI_LSB +: FV_MRQ_CLI_W]       = FV_CLI_STGW;
  assign stgw_mem_w_last                                        = 1'b1;

  // Coded-size record: the MBEND argument is {tag at 24, channel at 16, position at 0}
  assign vlc_rc_sz_valid                                        = sz_valid;
  assign vlc_rc_sz_data[FV_RCS_TAG_LSB +: FV_RCS_TAG_W]         = sz_arg[24 +: FV_TAG_W];
  assign vlc_rc_sz_data[FV_RCS_CH_LSB +: FV_RCS_CH_W]           = sz_arg[16 +: FV_CH_W];
  assign vlc_rc_sz_data[FV_RCS_POS_LSB +: FV_RCS_POS_W]         = sz_arg[FV_POS_W-1:0];
  assign vlc_rc_sz_data[FV_RCS_BITS_LSB +: FV_RCS_BITS_W]       = sz_bits;

  // Row-done record
  assign vlc_nal_row_data[FV_ROWR_TAG_LSB +: FV_ROWR_TAG_W]     = rd_ftag;
  assign vlc_nal_row_data[FV_ROWR_CH_LSB +: FV_ROWR_CH_W]       = rd_ch;
  assign vlc_nal_row_data[FV_ROWR_MBY_LSB +: FV_ROWR_MBY_W]     = rd_mby[FV_MBY_W-1:0];
  assign vlc_nal_row_data[FV_ROWR_STG_LSB +: FV_ROWR_STG_W]     = rd_slot;
  assign vlc_nal_row_data[FV_ROWR_NBITS_LSB +: FV_ROWR_NBITS_W] = rd_nbits;
  assign vlc_nal_row_data[FV_ROWR_LEAD_LSB +: FV_ROWR_LEAD_W]   = rd_lead[FV_MBCNT_W-1:0];
  assign vlc_nal_row_data[FV_ROWR_TRAIL_LSB +: FV_ROWR_TRAIL_W] = rd_trail[FV_MBCNT_W-1:0];
  assign vlc_nal_row_data[FV_ROWR_CARR_LSB +: FV_ROWR_CARR_W]   = rd_qpdv;
  assign vlc_nal_row_data[FV_ROWR_QPDP_LSB +: FV_ROWR_QPDP_W]   = rd_qpdp;
  assign vlc_nal_row_data[FV_ROWR_PCMN_LSB +: FV_ROWR_PCMN_W]   = rd_pcmn[FV_MBCNT_W-1:0];
  assign vlc_nal_row_data[FV_ROWR_QP_LSB +: FV_ROWR_QP_W]       = rd_qp;
  assign vlc_nal_row_data[FV_ROWR_ENDQP_LSB +: FV_ROWR_ENDQP_W] = rd_endqp;
  assign vlc_nal_row_data[FV_ROWR_FLG_LSB +: FV_ROWR_FLG_W]     = {rd_ovf, rd_flg[FV_RWF_OVF-1:0]};

  // Deliberately unread: response codes (sch receives bus errors from mem), the high bits of
  // widened record fields (the values fit the record widths), the row-done sequence field
  wire unused_vlc = |{mem_stgw_b_resp, rd_mby, rd_lead, rd_trail, rd_pcmn, rd_flg[FV_RWF_OVF],
                      sz_arg};

endmodule
