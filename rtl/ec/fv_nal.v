// fv_nal: NAL packer of the entropy unit (doc/ec.rst, NAL packer).
// Function: takes the row-done records of fv_vlc, packs each channel's staged rows in slice
//   order into Annex B NAL units (SPS and PPS at the frame's first slice when the frame asks
//   for them, slice header, joined row data, emulation prevention, start codes) and writes
//   them into the channel's bitstream ring; then the slice-table record, the slice-done
//   report and the slot releases. Slices are admitted against ring space, so a full ring
//   stalls only its own channel (a slice larger than its ring holds the packer until its
//   frame's abort drops it). Structure: fv_nal_seq (row queues, choice, admission, slice
//   order) -> fv_nal_hdr / fv_nal_join (fields) -> fv_nal_bpk (NAL unit beats) -> fv_nal_ep
//   (ring-aligned beats) -> fv_nal_ring (client BSW) -> fv_nal_stab (slice table, sdn).
// Latency: row record to the first pair of its slice about 15 cycles plus the staging read
//   latency; last byte to the slice-done record: the ring's last write response, then the
//   record's write response.
// Throughput: one memory beat per cycle from the staging reads to the ring writes.
// Handshakes: valid/ready on vlc_nal_row (always ready), nal_sch_sdn, clients STGR (reads) and
//   BSW (writes, beats after their request); events nal_sch_free, nal_sch_stall.
module fv_nal #(
  parameter integer NUM_CH           = 8,     // channels
  parameter integer MAX_WIDTH        = 4096,  // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,  // coded height limit, luma pixels
  parameter integer AXI_DATA_W       = 128,   // AXI data width, bits
  parameter integer AXI_ADDR_W       = 40,    // AXI address width, bits
  parameter integer FRAMES_IN_FLIGHT = 4      // frame tags
) (
  clk,
  rst_n,
  sch_ftab,
  sch_ftab_vld,
  sch_abort,
  sch_reg_ch_en,
  sch_reg_stg_cnt,
  sch_reg_bs_base,
  sch_reg_bs_size,
  sch_reg_bs_rd_ptr,
  sch_reg_bs_size_wr,
  vlc_nal_row_valid,
  vlc_nal_row_ready,
  vlc_nal_row_data,
  nal_sch_free_valid,
  nal_sch_free_ch,
  nal_sch_free_slot,
  nal_sch_sdn_valid,
  nal_sch_sdn_ready,
  nal_sch_sdn_data,
  nal_sch_stall_valid,
  nal_sch_stall_ch,
  stgr_mem_ar_valid,
  stgr_mem_ar_ready,
  stgr_mem_ar_data,
  mem_stgr_r_valid,
  mem_stgr_r_ready,
  mem_stgr_r_data,
  mem_stgr_r_last,
  mem_stgr_r_resp,
  bsw_mem_aw_valid,
  bsw_mem_aw_ready,
  bsw_mem_aw_data,
  bsw_mem_w_valid,
  bsw_mem_w_ready,
  bsw_mem_w_data,
  bsw_mem_w_strb,
  bsw_mem_w_last,
  mem_bsw_b_valid,
  mem_bsw_b_resp
);

  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = 16;
  localparam integer CFG_P_SR_Y = 8;
  localparam integer CFG_B_SR_X = 8;
  localparam integer CFG_B_SR_Y = 4;
  localparam integer CFG_IME_CAND = 4;
  localparam integer CFG_RFC_BANKS = 4;
  localparam integer CFG_BELT_BYTES = 8192;
  localparam integer CFG_P_BELT_ROWS = 64;
  localparam integer CFG_P_BELT_COLS = 64;
  localparam integer CFG_B_BELT_ROWS = 32;
  localparam integer CFG_B_BELT_COLS = 64;
  localparam integer CFG_GROUP_ROWS = 4;
  localparam integer CFG_GROUP_SKEW = 2;
  localparam integer CFG_ROWS_IN_TURN = 0;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = 4;
  localparam integer CFG_MAX_RD_OUT = 4;
  localparam integer CFG_MAX_WR_OUT = 4;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer PCM_CAP = 4 * ((FV_MAX_MBW + 3) / 4);  // I_PCM point table entries

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table, abort
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by frame tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid (a row's entry is valid)
  input wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  // Register copies
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN
  input wire [NUM_CH*5-1:0] sch_reg_stg_cnt;  // CH_STG_SLOT_CNT.COUNT
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_bs_base;  // CH_BS_BASE, byte address
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_size;  // CH_BS_SIZE, bytes
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_rd_ptr;  // CH_BS_RD_PTR
  input wire [NUM_CH-1:0] sch_reg_bs_size_wr;  // pulse: CH_BS_SIZE written
  // Row done (from vlc)
  input wire vlc_nal_row_valid;  // row record offered
  output wire vlc_nal_row_ready;  // record taken
  input wire [FV_ROWR_W-1:0] vlc_nal_row_data;  // FV_ROWR record
  // Slot release, slice done, ring stall (to sch)
  output wire nal_sch_free_valid;  // event: staging slot freed
  output wire [FV_CH_W-1:0] nal_sch_free_ch;  // its channel
  output wire [FV_STG_SLOT_W-1:0] nal_sch_free_slot;  // the slot
  output wire nal_sch_sdn_valid;  // slice done offered
  input wire nal_sch_sdn_ready;  // taken
  output wire [FV_SDN_W-1:0] nal_sch_sdn_data;  // FV_SDN record
  output wire nal_sch_stall_valid;  // event: the channel waits for ring space
  output wire [FV_CH_W-1:0] nal_sch_stall_ch;  // that channel
  // Memory-port client STGR (reads)
  output wire stgr_mem_ar_valid;  // read request offered
  input wire stgr_mem_ar_ready;  // request taken
  output wire [FV_MRQ_W-1:0] stgr_mem_ar_data;  // FV_MRQ record
  input wire mem_stgr_r_valid;  // read beat offered
  output wire mem_stgr_r_ready;  // beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_stgr_r_data;  // beat, little-endian
  input wire mem_stgr_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_stgr_r_resp;  // response code
  // Memory-port client BSW (writes)
  output wire bsw_mem_aw_valid;  // write request offered
  input wire bsw_mem_aw_ready;  // request taken
  output wire [FV_MRQ_W-1:0] bsw_mem_aw_data;  // FV_MRQ record
  output wire bsw_mem_w_valid;  // beat offered
  input wire bsw_mem_w_ready;  // beat taken
  output wire [FV_MEM_DATA_W-1:0] bsw_mem_w_data;  // beat, little-endian
  output wire [FV_MEM_STRB_W-1:0] bsw_mem_w_strb;  // byte strobes
  output wire bsw_mem_w_last;  // last beat of the burst
  input wire mem_bsw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_bsw_b_resp;  // response code

  // Sequencer to joiner
  wire                     jb_valid;
  wire                     jb_ready;
  wire                     jb_end;
  wire [FV_MEM_ADDR_W-1:0] jb_addr;
  wire [             11:0] jb_body;
  wire [FV_ROW_BITS_W-1:0] jb_nbits;
  wire                     jb_carr;
  wire [FV_ROW_BITS_W-1:0] jb_qpdp;
  wire [   FV_MBCNT_W-1:0] jb_pcmn;
  wire                     jb_lead_on;
  wire [             14:0] jb_lead_v;
  wire [              5:0] jb_dqp;
  wire [      FV_CH_W-1:0] jb_ch;
  wire [     FV_TAG_W-1:0] jb_tag;
  wire                     jn_free_valid;
  wire                     jn_err_valid;
  // Sequencer to header generator
  wire                     hdr_rq_valid;
  wire                     hdr_rq_ready;
  wire [              1:0] hdr_rq_kind;
  wire [              7:0] hdr_rq_level;
  wire [              7:0] hdr_rq_wm1;
  wire [              7:0] hdr_rq_hm1;
  wire [             12:0] hdr_rq_cropw;
  wire [             11:0] hdr_rq_croph;
  wire [              4:0] hdr_rq_cqpo;
  wire [             15:0] hdr_rq_first_mb;
  wire [              1:0] hdr_rq_ftype;
  wire                     hdr_rq_idr;
  wire [              7:0] hdr_rq_fnum;
  wire [             15:0] hdr_rq_idr_id;
  wire [              7:0] hdr_rq_poc;
  wire [              5:0] hdr_rq_qp;
  wire [              1:0] hdr_rq_didc;
  wire [              3:0] hdr_rq_alpha;
  wire [              3:0] hdr_rq_beta;
  wire                     ph_hdr;
  // Pairs
  wire                     hdr_out_valid;
  wire                     hdr_out_ready;
  wire [             31:0] hdr_out_code;
  wire [              5:0] hdr_out_len;
  wire                     hdr_out_first;
  wire                     hdr_out_last;
  wire                     jp_valid;
  wire                     jp_ready;
  wire [FV_MEM_DATA_W-1:0] jp_code;
  wire [              7:0] jp_len;
  wire                     jp_align;
  wire                     jp_last;
  wire                     bpk_in_ready;
  wire [             31:0] hdr_left;  // header pair, left aligned
  // Beats
  wire                     bpk_out_valid;
  wire                     bpk_out_ready;
  wire [FV_MEM_DATA_W-1:0] bpk_out_data;
  wire [              4:0] bpk_out_nb;
  wire                     bpk_out_first;
  wire                     bpk_out_last;
  wire                     ep_out_valid;
  wire                     ep_out_ready;
  wire [FV_MEM_DATA_W-1:0] ep_out_data;
  wire [FV_MEM_STRB_W-1:0] ep_out_strb;
  wire [              4:0] ep_out_nb;
  wire                     ep_out_last;
  wire [              3:0] ring_st_lane;
  // Ring writer
  wire                     ring_st_valid;
  wire                     ring_st_ready;
  wire [      FV_CH_W-1:0] ring_st_ch;
  wire [     FV_TAG_W-1:0] ring_st_ftag;
  wire [FV_MEM_ADDR_W-1:0] ring_st_base;
  wire [    FV_RING_W-1:0] ring_st_size;
  wire                     ring_st_sps;
  wire                     seq_drop;
  wire                     ring_aw_valid;
  wire [FV_MEM_ADDR_W-1:0] ring_aw_addr;
  wire [              4:0] ring_aw_len;
  wire [      FV_CH_W-1:0] ring_aw_ch;
  wire [     FV_TAG_W-1:0] ring_aw_ftag;
  wire                     ring_w_valid;
  wire [FV_MEM_DATA_W-1:0] ring_w_data;
  wire [FV_MEM_STRB_W-1:0] ring_w_strb;
  wire                     ring_w_last;
  wire                     ring_sdn_valid;
  wire                     ring_sdn_ready;
  wire [      FV_CH_W-1:0] ring_sdn_ch;
  wire [     FV_TAG_W-1:0] ring_sdn_ftag;
  wire [    FV_RING_W-1:0] ring_sdn_wptr;
  wire                     ring_sdn_drop;  // the reported slice is discarded
  wire                     ring_stall_valid;
  wire [      FV_CH_W-1:0] ring_stall_ch;
  // Slice in progress, slice-done stage
  wire [      FV_CH_W-1:0] sl_ch;
  wire [     FV_TAG_W-1:0] sl_tag;
  wire [    FV_RING_W-1:0] sl_ofs;
  wire [             15:0] sl_k;
  wire [FV_MEM_ADDR_W-1:0] sl_stab;
  wire [             15:0] sl_stabn;
  wire [             15:0] sl_didx;
  wire [      FV_QP_W-1:0] sl_qp;
  wire                     sl_sps;
  wire                     sl_last;
  wire                     sl_rlast;
  wire [             15:0] sl_fmb;
  wire [             15:0] sl_mbs;
  wire                     dr_valid;
  wire                     dr_ready;
  wire [      FV_CH_W-1:0] dr_ch;
  wire [     FV_TAG_W-1:0] dr_tag;
  wire [    FV_RING_W-1:0] dr_wptr;
  wire                     sd_done_valid;
  wire [    FV_RING_W-1:0] sd_done_wptr;
  wire                     sd_done_drop;
  wire                     st_own;
  wire                     stab_undo;  // the reported slice's record was not written
  wire                     seq_stall_valid;  // admission stall event
  wire [      FV_CH_W-1:0] seq_stall_ch;
  wire                     st_aw_valid;
  wire [FV_MEM_ADDR_W-1:0] st_aw_addr;
  wire                     st_w_valid;
  wire [FV_MEM_DATA_W-1:0] st_w_data;
  wire                     st_w_last;
  wire [              4:0] stgr_len;
  wire [FV_MEM_ADDR_W-1:0] stgr_addr;
  wire [      FV_CH_W-1:0] stgr_ch;
  wire [     FV_TAG_W-1:0] stgr_tag;

  fv_nal_seq #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_seq (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (sch_ftab),
    .sch_abort          (sch_abort),
    .sch_reg_ch_en      (sch_reg_ch_en),
    .sch_reg_stg_cnt    (sch_reg_stg_cnt),
    .sch_reg_bs_base    (sch_reg_bs_base),
    .sch_reg_bs_size    (sch_reg_bs_size),
    .sch_reg_bs_rd_ptr  (sch_reg_bs_rd_ptr),
    .sch_reg_bs_size_wr (sch_reg_bs_size_wr),
    .vlc_nal_row_valid  (vlc_nal_row_valid),
    .vlc_nal_row_ready  (vlc_nal_row_ready),
    .vlc_nal_row_data   (vlc_nal_row_data),
    .jb_valid           (jb_valid),
    .jb_ready           (jb_ready),
    .jb_end             (jb_end),
    .jb_addr            (jb_addr),
    .jb_body            (jb_body),
    .jb_nbits           (jb_nbits),
    .jb_carr            (jb_carr),
    .jb_qpdp            (jb_qpdp),
    .jb_pcmn            (jb_pcmn),
    .jb_lead_on         (jb_lead_on),
    .jb_lead_v          (jb_lead_v),
    .jb_dqp             (jb_dqp),
    .jb_ch              (jb_ch),
    .jb_tag             (jb_tag),
    .jn_free_valid      (jn_free_valid),
    .jn_err_valid       (jn_err_valid),
    .hdr_rq_valid       (hdr_rq_valid),
    .hdr_rq_ready       (hdr_rq_ready),
    .hdr_rq_kind        (hdr_rq_kind),
    .hdr_rq_level       (hdr_rq_level),
    .hdr_rq_wm1         (hdr_rq_wm1),
    .hdr_rq_hm1         (hdr_rq_hm1),
    .hdr_rq_cropw       (hdr_rq_cropw),
    .hdr_rq_croph       (hdr_rq_croph),
    .hdr_rq_cqpo        (hdr_rq_cqpo),
    .hdr_rq_first_mb    (hdr_rq_first_mb),
    .hdr_rq_ftype       (hdr_rq_ftype),
    .hdr_rq_idr         (hdr_rq_idr),
    .hdr_rq_fnum        (hdr_rq_fnum),
    .hdr_rq_idr_id      (hdr_rq_idr_id),
    .hdr_rq_poc         (hdr_rq_poc),
    .hdr_rq_qp          (hdr_rq_qp),
    .hdr_rq_didc        (hdr_rq_didc),
    .hdr_rq_alpha       (hdr_rq_alpha),
    .hdr_rq_beta        (hdr_rq_beta),
    .hdr_idle           (hdr_rq_ready && !hdr_out_valid),
    .ph_hdr             (ph_hdr),
    .ring_st_valid      (ring_st_valid),
    .ring_st_ready      (ring_st_ready),
    .ring_st_ch         (ring_st_ch),
    .ring_st_ftag       (ring_st_ftag),
    .ring_st_base       (ring_st_base),
    .ring_st_size       (ring_st_size),
    .ring_drop          (seq_drop),
    .sl_ch              (sl_ch),
    .sl_tag             (sl_tag),
    .sl_ofs             (sl_ofs),
    .sl_k               (sl_k),
    .sl_stab            (sl_stab),
    .sl_stabn           (sl_stabn),
    .sl_didx            (sl_didx),
    .sl_qp              (sl_qp),
    .sl_sps             (sl_sps),
    .sl_last            (sl_last),
    .sl_rlast           (sl_rlast),
    .sl_fmb             (sl_fmb),
    .sl_mbs             (sl_mbs),
    .ring_st_sps        (ring_st_sps),
    .dr_valid           (dr_valid),
    .dr_ready           (dr_ready),
    .dr_ch              (dr_ch),
    .dr_tag             (dr_tag),
    .dr_wptr            (dr_wptr),
    .sd_done_valid      (sd_done_valid),
    .sd_done_wptr       (sd_done_wptr),
    .sd_done_drop       (sd_done_drop),
    .nal_sch_free_valid (nal_sch_free_valid),
    .nal_sch_free_ch    (nal_sch_free_ch),
    .nal_sch_free_slot  (nal_sch_free_slot),
    .nal_sch_stall_valid(seq_stall_valid),
    .nal_sch_stall_ch   (seq_stall_ch)
  );

  fv_nal_hdr u_hdr (
    .clk            (clk),
    .rst_n          (rst_n),
    .hdr_rq_valid   (hdr_rq_valid),
    .hdr_rq_ready   (hdr_rq_ready),
    .hdr_rq_kind    (hdr_rq_kind),
    .hdr_rq_level   (hdr_rq_level),
    .hdr_rq_wm1     (hdr_rq_wm1),
    .hdr_rq_hm1     (hdr_rq_hm1),
    .hdr_rq_cropw   (hdr_rq_cropw),
    .hdr_rq_croph   (hdr_rq_croph),
    .hdr_rq_cqpo    (hdr_rq_cqpo),
    .hdr_rq_first_mb(hdr_rq_first_mb),
    .hdr_rq_ftype   (hdr_rq_ftype),
    .hdr_rq_idr     (hdr_rq_idr),
    .hdr_rq_fnum    (hdr_rq_fnum),
    .hdr_rq_idr_id  (hdr_rq_idr_id),
    .hdr_rq_poc     (hdr_rq_poc),
    .hdr_rq_qp      (hdr_rq_qp),
    .hdr_rq_didc    (hdr_rq_didc),
    .hdr_rq_alpha   (hdr_rq_alpha),
    .hdr_rq_beta    (hdr_rq_beta),
    .hdr_out_valid  (hdr_out_valid),
    .hdr_out_ready  (hdr_out_ready),
    .hdr_out_code   (hdr_out_code),
    .hdr_out_len    (hdr_out_len),
    .hdr_out_first  (hdr_out_first),
    .hdr_out_last   (hdr_out_last)
  );

  fv_nal_join #(
    .DATA_W (FV_MEM_DATA_W),
    .ADDR_W (FV_MEM_ADDR_W),
    .CH_W   (FV_CH_W),
    .FTAG_W (FV_TAG_W),
    .BITS_W (FV_ROW_BITS_W),
    .PCMN_W (FV_MBCNT_W),
    .PCM_CAP(PCM_CAP)
  ) u_join (
    .clk          (clk),
    .rst_n        (rst_n),
    .jb_valid     (jb_valid),
    .jb_ready     (jb_ready),
    .jb_end       (jb_end),
    .jb_addr      (jb_addr),
    .jb_body      (jb_body),
    .jb_nbits     (jb_nbits),
    .jb_carr      (jb_carr),
    .jb_qpdp      (jb_qpdp),
    .jb_pcmn      (jb_pcmn),
    .jb_lead_on   (jb_lead_on),
    .jb_lead_v    (jb_lead_v),
    .jb_dqp       (jb_dqp),
    .jb_ch        (jb_ch),
    .jb_tag       (jb_tag),
    .jn_free_valid(jn_free_valid),
    .jn_err_valid (jn_err_valid),
    .ar_valid     (stgr_mem_ar_valid),
    .ar_ready     (stgr_mem_ar_ready),
    .ar_addr      (stgr_addr),
    .ar_len       (stgr_len),
    .ar_ch        (stgr_ch),
    .ar_tag       (stgr_tag),
    .r_valid      (mem_stgr_r_valid),
    .r_ready      (mem_stgr_r_ready),
    .r_data       (mem_stgr_r_data),
    .r_resp       (mem_stgr_r_resp),
    .jp_valid     (jp_valid),
    .jp_ready     (jp_ready),
    .jp_code      (jp_code),
    .jp_len       (jp_len),
    .jp_align     (jp_align),
    .jp_last      (jp_last)
  );

  assign stgr_mem_ar_data[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] = stgr_addr;
  assign stgr_mem_ar_data[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W] = stgr_len;
  assign stgr_mem_ar_data[FV_MRQ_CH_LSB+:FV_MRQ_CH_W] = stgr_ch;
  assign stgr_mem_ar_data[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W] = stgr_tag;
  assign stgr_mem_ar_data[FV_MRQ_TAGV_LSB+:FV_MRQ_TAGV_W] = 1'b1;
  assign stgr_mem_ar_data[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] = FV_CLI_STGR;

  // Pair source: the header generator during the slice's header, then the joiner
  assign hdr_out_ready = ph_hdr && bpk_in_ready;
  assign jp_ready = !ph_hdr && bpk_in_ready;

  // Header pairs (0..32 bits, right aligned) left aligned for the bit packer
  assign hdr_left = (hdr_out_len == 6'd0) ? 32'd0 : (hdr_out_code << (6'd32 - hdr_out_len));

  fv_nal_bpk #(
    .DATA_W(FV_MEM_DATA_W)
  ) u_bpk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bpk_in_valid (ph_hdr ? hdr_out_valid : jp_valid),
    .bpk_in_ready (bpk_in_ready),
    .bpk_in_code  (ph_hdr ? {hdr_left, {(FV_MEM_DATA_W - 32) {1'b0}}} : jp_code),
    .bpk_in_len   (ph_hdr ? {2'd0, hdr_out_len} : jp_len),
    .bpk_in_align (!ph_hdr && jp_align),
    .bpk_in_first (ph_hdr && hdr_out_first),
    .bpk_in_last  (ph_hdr ? hdr_out_last : jp_last),
    .bpk_out_valid(bpk_out_valid),
    .bpk_out_ready(bpk_out_ready),
    .bpk_out_data (bpk_out_data),
    .bpk_out_nb   (bpk_out_nb),
    .bpk_out_first(bpk_out_first),
    .bpk_out_last (bpk_out_last)
  );

  // NAL units left in the ring slice (SPS, PPS, slice), bytes of the ring slice
  reg  [ 1:0] nal_left;
  reg  [31:0] sl_len;
  reg         bsw_err;  // a ring write of the slice returned an error response
  wire        bt_take = bpk_out_valid && bpk_out_ready;
  wire        by_take = ep_out_valid && ep_out_ready;
  wire        st_take = ring_st_valid && ring_st_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nal_left <= 2'd0;
      bsw_err  <= 1'b0;
    end else begin
      if (st_take) nal_left <= ring_st_sps ? 2'd3 : 2'd1;
      else if (bt_take && bpk_out_last) nal_left <= nal_left - 2'd1;
      if (st_take) bsw_err <= 1'b0;
      else if (mem_bsw_b_valid && !st_own && (mem_bsw_b_resp != FV_MRSP_OKAY)) bsw_err <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (st_take) sl_len <= 32'd0;
    else if (by_take) sl_len <= sl_len + {27'd0, ep_out_nb};
  end

  // Emulation prevention, armed with the ring lane of the slice's first byte (the previous
  // slice has left the packer when the sequencer offers a ring slice start)
  fv_nal_ep #(
    .DATA_W(FV_MEM_DATA_W)
  ) u_ep (
    .clk         (clk),
    .rst_n       (rst_n),
    .ep_arm_valid(st_take),
    .ep_arm_lane (ring_st_lane),
    .ep_in_valid (bpk_out_valid),
    .ep_in_ready (bpk_out_ready),
    .ep_in_data  (bpk_out_data),
    .ep_in_nb    (bpk_out_nb),
    .ep_in_first (bpk_out_first),
    .ep_in_send  (bpk_out_last && (nal_left == 2'd1)),
    .ep_out_valid(ep_out_valid),
    .ep_out_ready(ep_out_ready),
    .ep_out_data (ep_out_data),
    .ep_out_strb (ep_out_strb),
    .ep_out_nb   (ep_out_nb),
    .ep_out_last (ep_out_last)
  );

  fv_nal_ring #(
    .NUM_CH(NUM_CH),
    .CH_W  (FV_CH_W),
    .FTAG_W(FV_TAG_W),
    .DATA_W(FV_MEM_DATA_W),
    .ADDR_W(FV_MEM_ADDR_W),
    .PTR_W (FV_RING_W)
  ) u_ring (
    .clk             (clk),
    .rst_n           (rst_n),
    .ring_rd_ptr     (sch_reg_bs_rd_ptr),
    .ring_size_wr    (sch_reg_bs_size_wr),
    .ring_st_valid   (ring_st_valid),
    .ring_st_ready   (ring_st_ready),
    .ring_st_ch      (ring_st_ch),
    .ring_st_ftag    (ring_st_ftag),
    .ring_st_base    (ring_st_base),
    .ring_st_size    (ring_st_size),
    .ring_st_lane    (ring_st_lane),
    .ring_in_valid   (ep_out_valid),
    .ring_in_ready   (ep_out_ready),
    .ring_in_data    (ep_out_data),
    .ring_in_strb    (ep_out_strb),
    .ring_in_nb      (ep_out_nb),
    .ring_in_last    (ep_out_last),
    .ring_drop       (seq_drop || bsw_err),
    .ring_undo       (stab_undo),
    .ring_aw_valid   (ring_aw_valid),
    .ring_aw_ready   (bsw_mem_aw_ready && !st_own),
    .ring_aw_addr    (ring_aw_addr),
    .ring_aw_len     (ring_aw_len),
    .ring_aw_ch      (ring_aw_ch),
    .ring_aw_ftag    (ring_aw_ftag),
    .ring_w_valid    (ring_w_valid),
    .ring_w_ready    (bsw_mem_w_ready && !st_own),
    .ring_w_data     (ring_w_data),
    .ring_w_strb     (ring_w_strb),
    .ring_w_last     (ring_w_last),
    .ring_b_valid    (mem_bsw_b_valid && !st_own),
    .ring_sdn_valid  (ring_sdn_valid),
    .ring_sdn_ready  (ring_sdn_ready),
    .ring_sdn_ch     (ring_sdn_ch),
    .ring_sdn_ftag   (ring_sdn_ftag),
    .ring_sdn_wptr   (ring_sdn_wptr),
    .ring_sdn_drop   (ring_sdn_drop),
    .ring_stall_valid(ring_stall_valid),
    .ring_stall_ch   (ring_stall_ch)
  );

  fv_nal_stab #(
    .DATA_W(FV_MEM_DATA_W),
    .ADDR_W(FV_MEM_ADDR_W),
    .CH_W  (FV_CH_W),
    .FTAG_W(FV_TAG_W),
    .PTR_W (FV_RING_W),
    .SDN_W (FV_SDN_W)
  ) u_stab (
    .clk              (clk),
    .rst_n            (rst_n),
    .sl_ch            (sl_ch),
    .sl_tag           (sl_tag),
    .sl_ofs           (sl_ofs),
    .sl_len           (sl_len),
    .sl_k             (sl_k),
    .sl_stab          (sl_stab),
    .sl_stabn         (sl_stabn),
    .sl_didx          (sl_didx),
    .sl_qp            (sl_qp),
    .sl_sps           (sl_sps),
    .sl_last          (sl_last),
    .sl_rlast         (sl_rlast),
    .sl_fmb           (sl_fmb),
    .sl_mbs           (sl_mbs),
    .rs_valid         (ring_sdn_valid),
    .rs_ready         (ring_sdn_ready),
    .rs_wptr          (ring_sdn_wptr),
    .rs_drop          (ring_sdn_drop),
    .dr_valid         (dr_valid),
    .dr_ready         (dr_ready),
    .dr_ch            (dr_ch),
    .dr_tag           (dr_tag),
    .dr_wptr          (dr_wptr),
    .st_own           (st_own),
    .st_aw_valid      (st_aw_valid),
    .st_aw_ready      (bsw_mem_aw_ready),
    .st_aw_addr       (st_aw_addr),
    .st_w_valid       (st_w_valid),
    .st_w_ready       (bsw_mem_w_ready),
    .st_w_data        (st_w_data),
    .st_w_last        (st_w_last),
    .st_b_valid       (mem_bsw_b_valid && st_own),
    .st_b_ok          (mem_bsw_b_resp == FV_MRSP_OKAY),
    .st_undo          (stab_undo),
    .nal_sch_sdn_valid(nal_sch_sdn_valid),
    .nal_sch_sdn_ready(nal_sch_sdn_ready),
    .nal_sch_sdn_data (nal_sch_sdn_data),
    .sd_done_valid    (sd_done_valid),
    .sd_done_wptr     (sd_done_wptr),
    .sd_done_drop     (sd_done_drop)
  );

  // Client BSW: the ring writer's bursts, or the slice-table record while st_own
  localparam integer REC_BEATS = 16 / FV_MEM_BEAT_B;  // beats of a slice-table record
  localparam [4:0] REC_LEN = REC_BEATS[4:0] - 5'd1;  // record beats - 1

  assign bsw_mem_aw_valid = st_own ? st_aw_valid : ring_aw_valid;
  assign bsw_mem_aw_data[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] = st_own ? st_aw_addr : ring_aw_addr;
  assign bsw_mem_aw_data[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W] = st_own ? REC_LEN : ring_aw_len;
  assign bsw_mem_aw_data[FV_MRQ_CH_LSB+:FV_MRQ_CH_W] = st_own ? sl_ch : ring_aw_ch;
  assign bsw_mem_aw_data[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W] = st_own ? sl_tag : ring_aw_ftag;
  assign bsw_mem_aw_data[FV_MRQ_TAGV_LSB+:FV_MRQ_TAGV_W] = 1'b1;
  assign bsw_mem_aw_data[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] = FV_CLI_BSW;
  assign bsw_mem_w_valid = st_own ? st_w_valid : ring_w_valid;
  assign bsw_mem_w_data = st_own ? st_w_data : ring_w_data;
  assign bsw_mem_w_strb = st_own ? {FV_MEM_STRB_W{1'b1}} : ring_w_strb;
  assign bsw_mem_w_last = st_own ? st_w_last : ring_w_last;

  // Ring stall: the sequencer's at admission (no slice in progress) or the ring writer's inside
  // a slice larger than the ring; the two never fall in the same cycle, since the sequencer
  // checks admission only while the ring writer holds no slice
  assign nal_sch_stall_valid = seq_stall_valid || ring_stall_valid;
  assign nal_sch_stall_ch = ring_stall_valid ? ring_stall_ch : seq_stall_ch;

  // Deliberately unread: table valid bits (a row's entry is valid while its rows are in the
  // packer), the burst-last flag (beats are counted), the ring's copies of the slice's channel
  // and tag
  wire unused_nal = |{sch_ftab_vld, mem_stgr_r_last, ring_sdn_ch, ring_sdn_ftag};

endmodule
